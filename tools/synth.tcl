# gatesyn script: synth.tcl ROOT OUT TOP SDC LIST [NAME=VALUE..]
# libraries, barred cells and threads come from SYN_SLOW_LIBS, SYN_MACRO_LIBS,
# SYN_DONT_USE and SYN_THREADS, which tools/synth.sh checks before the run
lassign $argv root out top sdc list
set params [lrange $argv 5 end]

# standard cells first: the macro Liberty files are in ns, and the first library sets the unit
foreach lib $::env(SYN_SLOW_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYN_DONT_USE)
set_thread_count $::env(SYN_THREADS)

# file list, one path a line from the repository root
set files {}
set channel [open $list]
foreach line [split [read $channel] \n] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[string index $line 0] in {- +}} {
    error "$list: options are not read from a file list: $line"
  }
  lappend files $root/$line
}
close $channel

# the list alone gives the design, so a file it lacks fails the run
set options [list -top $top -include $root/rtl]
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files

# registers keep the polarity of the source, for the equivalence check
set_design_rules -same_polarity
read_sdc $sdc
# the netlist is built for 92% of the period, so that paths the build leaves just fast enough
# still meet the full period once the whole design's loads are on them; timing is reported
# against the constraints' period
set_layout_estimate -figures {aim 0.92}
synthesize

write_netlist $out/synth.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 20 > $out/estimate.txt
report_memories > $out/memories.txt

# every failing endpoint, of data and reset pins alike
report_checks -path_count 2000000 -slack_max 0 -format end > $out/failing.txt

# before placement only data pins are timed, because the reset nets are not buffered yet
set async {}
foreach pin [all_registers -async_pins] {
  dict set async [get_full_name $pin] 1
}
set ends [concat [all_registers -data_pins] [all_outputs]]
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq "input" && ![get_property $pin is_register_clock]} {
      lappend ends $pin
    }
  }
}
set count 0
set worst 1e30
set total 0.0
set failing 0
foreach pin $ends {
  if {[dict exists $async [get_full_name $pin]]} {
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  incr count
  if {$slack < $worst} {
    set worst $slack
  }
  if {$slack < 0} {
    set total [expr {$total + $slack}]
    incr failing
  }
}
set channel [open $out/async.txt w]
puts $channel [join [dict keys $async] \n]
close $channel
set channel [open $out/timing.txt w]
puts $channel "data_endpoints $count"
puts $channel "data_failing $failing"
puts $channel "data_worst_slack $worst"
puts $channel "data_total_negative_slack $total"
close $channel

# every endpoint of a path between two clocks, with its slack against the crossing bounds
set channel [open $out/crossings.txt w]
foreach from [all_clocks] {
  foreach to [all_clocks] {
    if {$from eq $to} {
      continue
    }
    report_checks -from $from -to $to -path_count 100000 -format end > $out/crossing.tmp
    set part [open $out/crossing.tmp]
    puts $channel "crossing [get_name $from] [get_name $to]"
    puts -nonewline $channel [read $part]
    close $part
    file delete $out/crossing.tmp
  }
}
close $channel

# the worst path of each failing group of registers, by name without bit and cell
set seen {}
set worst_ends {}
set channel [open $out/failing.txt]
set lines [split [read $channel] \n]
close $channel
foreach line $lines {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  if {[dict exists $async $end]} {
    continue
  }
  regsub -all {\[[0-9]+\]|\$\S*|/\S*$} $end {} end_group
  regsub -all {\[[0-9]+\]|\$\S*|/\S*$} $start {} start_group
  set key "$start_group -> $end_group"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  set object [get_ports -quiet $end]
  if {![llength $object]} {
    set object [get_pins $end]
  }
  lappend worst_ends {*}$object
}
if {[llength $worst_ends]} {
  report_checks -to $worst_ends -path_count [llength $worst_ends] > $out/paths.txt
} else {
  set channel [open $out/paths.txt w]
  close $channel
}
