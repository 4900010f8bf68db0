rtl/csh_pkg.sv
rtl/csh_corr_lane_pkg.sv
dv/top/model/csh_model_mit_pkg.sv
dv/top/model/csh_model_pkg.sv
dv/top/csh_tb_if.sv
dv/top/csh_tb_regs_pkg.sv
dv/top/csh_tb_pkg.sv
dv/top/csh_tb_env.sv
dv/top/csh_tb_harness.sv
dv/netlist/csh_gnss_netlist_top.sv
