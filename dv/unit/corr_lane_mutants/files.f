+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
rtl/prim/csh_regfile.sv
rtl/csh_lane_ctrl.sv
dv/unit/corr_lane_mutants/tb_corr_lane_mutants.sv
