+incdir+rtl
rtl/csh_pkg.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/csh_chan_mgr.sv
dv/unit/chan_handoff/tb_chan_handoff.sv
