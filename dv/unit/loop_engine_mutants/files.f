+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_loop_pkg.sv
rtl/prim/csh_regfile.sv
rtl/csh_loop_out.sv
dv/unit/loop_engine_mutants/tb_loop_engine_mutants.sv
