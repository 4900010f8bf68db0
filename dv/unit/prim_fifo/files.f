rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_async_fifo.sv
dv/unit/prim_fifo/tb_prim_fifo.sv
