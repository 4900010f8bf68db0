+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
rtl/csh_lane_update_pkg.sv
rtl/csh_code_gen_pkg.sv
rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_async_fifo.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/csh_rec_fifo.sv
rtl/csh_update_arb.sv
rtl/csh_dump_mgr_pkg.sv
rtl/csh_dump_prompt.sv
rtl/csh_dump_sync.sv
rtl/csh_dump_intctl.sv
rtl/csh_dump_mgr.sv
rtl/csh_lane_carrier_table.sv
rtl/csh_lane_ctrl.sv
rtl/csh_lane_update_slew.sv
rtl/csh_lane_update_pass.sv
rtl/csh_lane_update.sv
rtl/csh_lane_nco.sv
rtl/csh_lane_corr.sv
rtl/csh_lane_meas.sv
rtl/csh_lane_dump_fifo.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/csh_lane_code_ram.sv
rtl/csh_code_gen_lfsr_cfg.sv
rtl/csh_code_gen_seq_cfg.sv
rtl/csh_code_gen_step.sv
rtl/csh_code_gen.sv
rtl/csh_lane_decide.sv
rtl/csh_corr_lane.sv
formal/update_arb_props.sv
formal/async_fifo_props.sv
formal/dump_mgr_props.sv
formal/corr_lane_props.sv
dv/unit/formal_sva/tb_formal_sva.sv
