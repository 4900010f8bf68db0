# Blocks M5 over the pin column of every register-file macro, so that the router reaches those
# pins along M4 from outside the macro. The fakeregfile abstracts put their M4 supply straps
# 0.024 um from the pin column, and a via dropped from M5 onto a pin breaks the M4 spacing to
# the strap.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set reach [$block micronsToDbu 0.048]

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
  if {$column eq ""} {
    continue
  }
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 [expr {$column - $reach}] [$box yMin] \
    [expr {$column + $reach}] [$box yMax]
  puts "macro_pins: M5 blocked over the pins of [$inst getName]"
}
