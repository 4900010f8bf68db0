+incdir+rtl
rtl/csh_pkg.sv
rtl/prim/csh_regfile.sv
rtl/csh_ring_fifo.sv
rtl/csh_ring_ptr.sv
rtl/csh_ring_meas.sv
rtl/csh_ring_burst.sv
rtl/csh_ring_dma.sv
dv/unit/ring_dma/tb_ring_dma.sv
