rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_handshake_sync.sv
dv/unit/prim_sync/tb_prim_sync.sv
