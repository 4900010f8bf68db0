rtl/csh_pkg.sv
dv/netlist/csh_gnss_netlist_top.sv
