+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_loop_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_1r1w.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/csh_loop_delay.sv
rtl/csh_loop_add48.sv
rtl/csh_loop_norm.sv
rtl/csh_loop_mul.sv
rtl/csh_cordic.sv
rtl/csh_recip.sv
rtl/csh_loop_aid.sv
rtl/csh_loop_disc_envelope.sv
rtl/csh_loop_disc_fll.sv
rtl/csh_loop_disc.sv
rtl/csh_loop_filter.sv
rtl/csh_loop_regs.sv
rtl/csh_loop_out.sv
rtl/csh_loop_engine.sv
dv/unit/loop_accuracy/tb_loop_accuracy.sv
