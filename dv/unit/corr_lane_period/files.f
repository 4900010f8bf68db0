+incdir+rtl
+incdir+dv/unit/corr_lane
rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
rtl/csh_lane_update_pkg.sv
rtl/csh_code_gen_pkg.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/csh_lane_carrier_table.sv
rtl/csh_lane_ctrl.sv
rtl/csh_lane_update_slew.sv
rtl/csh_lane_update_pass.sv
rtl/csh_lane_update.sv
rtl/csh_lane_nco.sv
rtl/csh_lane_corr.sv
rtl/csh_lane_meas.sv
rtl/csh_lane_dump_fifo.sv
rtl/csh_lane_code_ram.sv
rtl/csh_code_gen_lfsr_cfg.sv
rtl/csh_code_gen_seq_cfg.sv
rtl/csh_code_gen_step.sv
rtl/csh_code_gen.sv
rtl/csh_lane_decide.sv
rtl/csh_corr_lane.sv
dv/unit/corr_lane/corr_lane_code_pkg.sv
dv/unit/corr_lane/corr_lane_model_pkg.sv
dv/unit/corr_lane/tb_corr_lane.sv
dv/unit/corr_lane_period/tb_corr_lane_period.sv
