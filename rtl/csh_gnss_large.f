rtl/csh_pkg.sv
rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_handshake_sync.sv
rtl/prim/csh_async_fifo.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/prim/csh_clock_gate.sv
rtl/csh_gnss.sv
