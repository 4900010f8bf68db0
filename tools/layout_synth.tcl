# gatesyn script: layout_synth.tcl ROOT OUT TOP SDC LIST [NAME=VALUE..]
# as synth.tcl, for one layout run: the netlist keeps the stages that guide the equivalence check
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

set options [list -top $top -include $root/rtl]
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files

set_design_rules -same_polarity
read_sdc $sdc
set_layout_estimate -figures {aim 0.92}
synthesize -stages $out/stages

write_netlist $out/synth.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
