+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_loop_pkg.sv
rtl/csh_loop_delay.sv
rtl/csh_loop_mul.sv
rtl/csh_recip.sv
dv/unit/loop_engine/loop_model_pkg.sv
dv/unit/loop_recip/tb_loop_recip.sv
