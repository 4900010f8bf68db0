rtl/csh_pkg.sv
rtl/csh_acq_pkg.sv
rtl/csh_acq_core_pkg.sv
rtl/csh_acq_twiddle_pkg.sv
rtl/csh_acq_snapshot.sv
rtl/csh_acq_code.sv
rtl/csh_acq_mac.sv
rtl/csh_acq_fft_stage.sv
rtl/csh_acq_fft_power.sv
rtl/csh_acq_fft.sv
rtl/csh_acq_accum.sv
rtl/csh_acq_peak.sv
rtl/csh_acq_seq.sv
rtl/csh_acq_search.sv
rtl/prim/csh_rst_sync.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_handshake_sync.sv
rtl/prim/csh_async_fifo.sv
rtl/prim/csh_regfile.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/prim/csh_clock_gate.sv
rtl/csh_host_if.sv
rtl/csh_timebase.sv
rtl/csh_band_if_pkg.sv
rtl/csh_band_stats.sv
rtl/csh_band_regs.sv
rtl/csh_band_agc.sv
rtl/csh_band_if.sv
rtl/csh_mit_pkg.sv
rtl/csh_mit_regs.sv
rtl/csh_mit_blanker.sv
rtl/csh_mit_notch.sv
rtl/csh_mitigation.sv
rtl/csh_chan_mgr.sv
rtl/csh_corr_lane_pkg.sv
rtl/csh_lane_update_pkg.sv
rtl/csh_code_gen_pkg.sv
rtl/csh_code_gen_lfsr_cfg.sv
rtl/csh_code_gen_seq_cfg.sv
rtl/csh_code_gen_step.sv
rtl/csh_code_gen.sv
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
rtl/csh_lane_decide.sv
rtl/csh_corr_lane.sv
rtl/csh_lock_log2_rom.sv
rtl/csh_rec_fifo.sv
rtl/csh_dump_mgr_pkg.sv
rtl/csh_dump_prompt.sv
rtl/csh_dump_sync.sv
rtl/csh_dump_intctl.sv
rtl/csh_dump_mgr.sv
rtl/csh_update_arb.sv
rtl/csh_loop_pkg.sv
rtl/csh_loop_delay.sv
rtl/csh_loop_mul.sv
rtl/csh_loop_add48.sv
rtl/csh_loop_norm.sv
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
rtl/csh_lock_pkg.sv
rtl/csh_lock_window.sv
rtl/csh_lock_sums.sv
rtl/csh_lock_eval.sv
rtl/csh_lock_scale.sv
rtl/csh_lock_detect.sv
rtl/csh_lock_queue.sv
rtl/csh_lock_regs.sv
rtl/csh_lock_cn0.sv
rtl/csh_ring_fifo.sv
rtl/csh_ring_ptr.sv
rtl/csh_ring_meas.sv
rtl/csh_ring_burst.sv
rtl/csh_ring_dma.sv
rtl/csh_acq_ctrl_pkg.sv
rtl/csh_acq_mul.sv
rtl/csh_acq_capture.sv
rtl/csh_acq_detect.sv
rtl/csh_acq_handoff.sv
rtl/csh_acq_regs.sv
rtl/csh_acq.sv
rtl/csh_gnss.sv
