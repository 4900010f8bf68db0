rtl/csh_pkg.sv
rtl/prim/csh_regfile.sv
rtl/csh_code_gen.sv
dv/unit/code_gen/tb_code_gen.sv
