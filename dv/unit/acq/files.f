+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_acq_pkg.sv
rtl/csh_acq_core_pkg.sv
rtl/csh_acq_twiddle_pkg.sv
rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
rtl/prim/csh_clock_gate.sv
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
rtl/csh_corr_lane_pkg.sv
rtl/csh_lane_carrier_table.sv
rtl/csh_acq_ctrl_pkg.sv
rtl/csh_acq_mul.sv
rtl/csh_acq_capture.sv
rtl/csh_acq_detect.sv
rtl/csh_acq_handoff.sv
rtl/csh_acq_regs.sv
rtl/csh_acq.sv
dv/unit/acq/tb_acq.sv
