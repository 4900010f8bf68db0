rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_async_fifo.sv
rtl/prim/csh_handshake_sync.sv
dv/unit/prim_reset/tb_prim_reset.sv
