# times are in ps, the unit of the standard-cell libraries
set core_period 1745.5
set band_period 24437.9

# latest port delays, as shares of the period of the port's clock
set top_io_share 0.30
set unit_io_share 0.20
set band_io_share 0.40

# earliest port delays in ps; a negative output delay is the receiver's hold time
set core_in_min 50
set band_in_min 1000
set out_min -20

# loads and drivers of the ports, in fF: the SoC and the front end sit 100 um of signal wire
# (0.173 fF per um) and a register input away, and a neighbouring unit 20 um
set top_load 18
set band_load 18
set unit_load 4
set top_driver {BUFx4_ASAP7_75t_R Y}
set band_driver {BUFx4_ASAP7_75t_R Y}
set unit_driver {BUFx4_ASAP7_75t_R Y}

# the block's own ports on the core clock; any other port is a unit boundary
set top_ports {s_axil_* m_axi_* event_mark_i pps_o irq_o rst_ni}

# bits per band of each band port, to find the band of a bit of a vector
array set band_width {band_valid_i 1 band_rst_ni 1 band_i_i 8 band_q_i 8 band_agc_o 6}

# clocks
create_clock -name core_clk -period $core_period [get_ports clk_i]

foreach port [get_ports -quiet band_clk_i*] {
  set band 0
  regexp {\[([0-9]+)\]} [get_full_name $port] -> band
  create_clock -name band_clk$band -period $band_period $port
}

# The band clocks come from the core clock's reference with an unknown phase. They are not
# made asynchronous groups, because a clock group would cut the crossings below before their
# delay bounds could time them. Each crossing has its own bound, and a path between the clocks
# that no bound names is timed by its clock edges and fails.

# port delays
proc port_budget {port} {
  global top_ports band_width
  set name [get_full_name $port]
  set base $name
  set bit 0
  regexp {^([^\[]+)\[([0-9]+)\]$} $name -> base bit
  if {[info exists band_width($base)]} {
    return [list band_clk[expr {$bit / $band_width($base)}] band]
  }
  foreach pattern $top_ports {
    if {[string match $pattern $base]} {
      return {core_clk top}
    }
  }
  return {core_clk unit}
}

foreach port [all_inputs -no_clocks] {
  lassign [port_budget $port] clock kind
  set period [expr {$kind eq "band" ? $band_period : $core_period}]
  set_input_delay -clock $clock -max [expr {[set ${kind}_io_share] * $period}] $port
  set_input_delay -clock $clock -min [expr {$kind eq "band" ? $band_in_min : $core_in_min}] $port
  lassign [set ${kind}_driver] cell pin
  set_driving_cell -lib_cell $cell -pin $pin $port
}

foreach port [all_outputs] {
  lassign [port_budget $port] clock kind
  set period [expr {$kind eq "band" ? $band_period : $core_period}]
  set_output_delay -clock $clock -max [expr {[set ${kind}_io_share] * $period}] $port
  set_output_delay -clock $clock -min $out_min $port
  set_load [set ${kind}_load] $port
}

# crossings
# reset synchronizers assert at once and release through their own two flops
set reset_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match *_rst_sync.* [get_full_name $pin]]} {
    lappend reset_pins $pin
  }
}
if {[llength $reset_pins]} {
  set_false_path -to $reset_pins
}

# Every crossing is bounded by a maximum delay that leaves out clock latency, from the
# launching register's clock pin to the capturing register's data pin. Hold between the
# clocks has no meaning, so it is cut on the same paths.
proc data_pins {cells} {
  set pins {}
  foreach cell $cells {
    lappend pins {*}[get_pins [get_full_name $cell]/D]
  }
  return $pins
}

set pointer_bound [expr {$core_period / 2}]
set sync_bound $core_period
set entry_bound [expr {2 * $core_period}]
set word_bound $band_period

# The read pointer can step on consecutive core cycles, so its Gray bits must land within a
# core period of each other. Each bit is bounded from the same launching edge, so half a
# period of delay leaves the other half for the clock tree skew of both sides.
set pointer_pins [data_pins [get_cells -quiet -hierarchical *_ptr_sync.meta_q*]]
if {[llength $pointer_pins]} {
  set_max_delay -ignore_clock_latency $pointer_bound -to $pointer_pins
  set_false_path -hold -to $pointer_pins
}

# flags, toggles and the event mark into the other synchronizers
set sync_cells {}
foreach cell [get_cells -quiet -hierarchical *_sync.meta_q*] {
  set name [get_full_name $cell]
  if {![string match *_ptr_sync.* $name] && ![string match *_rst_sync.* $name]} {
    lappend sync_cells $cell
  }
}
set sync_pins [data_pins $sync_cells]
if {[llength $sync_pins]} {
  set_max_delay -ignore_clock_latency $sync_bound -to $sync_pins
  set_false_path -hold -to $sync_pins
}

# The core takes an entry at the third core edge after the first flop of the write pointer's
# synchronizer has taken the new pointer. Two periods are bounded, and one is kept for the
# clock latencies that the bound leaves out.
set fifo_cells [get_cells -quiet -hierarchical *u_fifo.mem_q*]
if {[llength $fifo_cells]} {
  set_max_delay -ignore_clock_latency $entry_bound -from $fifo_cells -to [get_clocks core_clk]
  set_false_path -hold -from $fifo_cells -to [get_clocks core_clk]
}

# The band side takes the handshake word at the third band edge after the first flop of the
# toggle's synchronizer has taken the toggle. One band period is bounded, and two are kept
# for the clock latencies.
set handshake_cells [get_cells -quiet -hierarchical *.src_data_q*]
if {[llength $handshake_cells]} {
  set word_ends [data_pins [get_cells -hierarchical *.dst_data_q*]]
  set_max_delay -ignore_clock_latency $word_bound -from $handshake_cells -to $word_ends
  set_false_path -hold -from $handshake_cells -to $word_ends
}
