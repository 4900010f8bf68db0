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

# the block's own ports on the core clock; any other port is a unit boundary
set top_ports {s_axil_* m_axi_* event_mark_i pps_o irq_o rst_ni}

# bits per band of each band port, to find the band of a bit of a vector
array set band_width {band_valid_i 1 band_rst_ni 1 band_i_i 8 band_q_i 8 band_agc_o 6}

# clocks
create_clock -name core_clk -period $core_period [get_ports clk_i]

set groups [list -group core_clk]
foreach port [get_ports -quiet band_clk_i*] {
  set band 0
  regexp {\[([0-9]+)\]} [get_full_name $port] -> band
  create_clock -name band_clk$band -period $band_period $port
  lappend groups -group band_clk$band
}

# the band clocks come from the core clock's reference but with an unknown phase
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous {*}$groups
}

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
}

foreach port [all_outputs] {
  lassign [port_budget $port] clock kind
  set period [expr {$kind eq "band" ? $band_period : $core_period}]
  set_output_delay -clock $clock -max [expr {[set ${kind}_io_share] * $period}] $port
  set_output_delay -clock $clock -min $out_min $port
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

# the first flop of a two-flop synchronizer takes an asynchronous or Gray-coded input
set sync_cells [get_cells -quiet -hierarchical *_sync.meta_q*]
if {[llength $sync_cells]} {
  set_false_path -to $sync_cells
}

# the handshake word is held from the request toggle until the acknowledge returns
set handshake_cells [get_cells -quiet -hierarchical *.src_data_q*]
if {[llength $handshake_cells]} {
  set_false_path -from $handshake_cells -to [get_cells -hierarchical *.dst_data_q*]
}

# a FIFO entry is read only after its write pointer has crossed the synchronizer
set fifo_cells [get_cells -quiet -hierarchical *u_fifo.mem_q*]
if {[llength $fifo_cells]} {
  set_false_path -from $fifo_cells -to [get_clocks core_clk]
}
