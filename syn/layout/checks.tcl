# Writes reports/6_layout_checks.rpt after the final report, with the routed parasitics
# loaded: the nets left without wires and the worst setup and hold slack of each clock
# at each corner, and that of the paths between each two clocks. The report reader takes its
# figures from this file alone.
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
# worst slack of the paths launched by one clock and captured by another, under the
# crossing bounds of the constraints
foreach corner $::env(CORNERS) {
  foreach from [all_clocks] {
    foreach to [all_clocks] {
      if {$from eq $to} {
        continue
      }
      set paths [find_timing_paths -path_delay max -corner $corner -from $from -to $to \
        -group_path_count 1]
      set worst none
      foreach path $paths {
        set slack [get_property $path slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      puts $out "crossing $corner [get_name $from] [get_name $to] $worst"
    }
  }
}
close $out

foreach corner $::env(CORNERS) {
  set report $::env(REPORTS_DIR)/6_crossings_$corner.rpt
  set channel [open $report w]
  close $channel
  foreach from [all_clocks] {
    foreach to [all_clocks] {
      if {$from ne $to} {
        report_checks -path_delay max -corner $corner -from $from -to $to -format end \
          -group_path_count 100000 -digits 1 >> $report
      }
    }
  }
  report_clock_skew -setup -corner $corner -digits 1 > $::env(REPORTS_DIR)/6_clock_skew_$corner.rpt
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded -digits 1 \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
