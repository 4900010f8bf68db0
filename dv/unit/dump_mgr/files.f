rtl/csh_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/models/csh_fakeregfile_model.sv
rtl/prim/models/fakeregfile_128x64.sv
rtl/prim/models/fakeregfile_64x64.sv
rtl/prim/models/fakeregfile_32x46.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/csh_rec_fifo.sv
rtl/csh_dump_mgr_pkg.sv
rtl/csh_dump_prompt.sv
rtl/csh_dump_sync.sv
rtl/csh_dump_intctl.sv
rtl/csh_dump_mgr.sv
dv/unit/dump_mgr/tb_dump_mgr.sv
dv/cover/csh_cover_sync.sv
