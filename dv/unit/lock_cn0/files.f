rtl/csh_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/csh_rec_fifo.sv
rtl/csh_lock_log2_rom.sv
rtl/csh_lock_cn0.sv
dv/unit/lock_cn0/tb_lock_cn0.sv
