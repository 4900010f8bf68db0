+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_band_if_pkg.sv
rtl/csh_mit_pkg.sv
rtl/csh_band_agc.sv
rtl/csh_mit_regs.sv
rtl/csh_mit_blanker.sv
rtl/csh_mit_notch.sv
rtl/csh_mitigation.sv
dv/unit/mitigation/tb_mitigation.sv
