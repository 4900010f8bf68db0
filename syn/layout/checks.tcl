# Writes reports/6_layout_checks.rpt after the final report, with the routed parasitics
# loaded: the nets left without wires and the worst setup and hold slack of each clock
# at each corner. The report reader takes its figures from this file alone.
set out [open $::env(REPORTS_DIR)/6_layout_checks.rpt w]

# nets of two or more pins that have no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $out "unrouted_net [$net getName]"
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"

# worst slack by capturing clock, or none where a clock captures nothing
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner -to $clock -group_path_count 1]
      set worst none
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      puts $out "slack $corner $name $check $worst"
    }
  }
}
close $out

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
