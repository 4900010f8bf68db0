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
dv/unit/acq_search/acq_search_bench.sv
