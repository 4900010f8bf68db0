rtl/csh_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/csh_rec_fifo.sv
rtl/csh_lock_pkg.sv
rtl/csh_lock_log2_rom.sv
rtl/csh_lock_window.sv
rtl/csh_lock_sums.sv
rtl/csh_lock_eval.sv
rtl/csh_lock_scale.sv
rtl/csh_lock_detect.sv
rtl/csh_lock_queue.sv
rtl/csh_lock_regs.sv
rtl/csh_lock_cn0.sv
dv/unit/lock_cn0/tb_lock_cn0.sv
