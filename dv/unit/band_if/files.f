+incdir+rtl
rtl/csh_pkg.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_rst_sync.sv
rtl/prim/csh_async_fifo.sv
rtl/prim/csh_handshake_sync.sv
rtl/csh_band_if_pkg.sv
rtl/csh_band_stats.sv
rtl/csh_band_regs.sv
rtl/csh_band_agc.sv
rtl/csh_band_if.sv
dv/unit/band_if/band_if_model_pkg.sv
dv/unit/band_if/tb_band_if.sv
