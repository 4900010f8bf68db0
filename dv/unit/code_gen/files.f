rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
rtl/csh_code_gen_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/csh_lane_code_ram.sv
rtl/csh_code_gen_lfsr_cfg.sv
rtl/csh_code_gen_seq_cfg.sv
rtl/csh_code_gen_step.sv
rtl/csh_code_gen.sv
dv/unit/code_gen/tb_code_gen.sv
