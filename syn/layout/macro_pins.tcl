# Moves every register-file macro whose pin column lies on an M5 track by half an M5 pitch.
# The fakeregfile abstracts put their M4 supply straps 0.024 um from the pin column, so a via
# dropped from M5 onto a pin breaks the M4 spacing to the strap, and the router takes such a
# via whenever the pin sits on an M5 track. Off the track it reaches the pin along M4.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set tracks [[$block findTrackGrid $m5] getGridX]
set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match fakeregfile_* [$master getName]]} {
    continue
  }
  set column ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      set column [expr {([$pin xMin] + [$pin xMax]) / 2}]
      break
    }
  }
  if {$column eq "" || [lsearch -exact -integer $tracks $column] < 0} {
    continue
  }
  set shift [expr {$pitch / 2}]
  if {[[$inst getBBox] xMax] + $shift > [$core xMax]} {
    set shift [expr {-$shift}]
  }
  # the macro placer locks what it places
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_pins: [$inst getName] moved by $shift, its pins were on an M5 track"
}
