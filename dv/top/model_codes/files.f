rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
dv/top/model/csh_model_mit_pkg.sv
dv/top/model/csh_model_pkg.sv
