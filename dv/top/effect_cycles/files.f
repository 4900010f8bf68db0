-f rtl/csh_gnss_small.f
dv/top/model/csh_model_mit_pkg.sv
dv/top/model/csh_model_pkg.sv
dv/top/csh_tb_if.sv
dv/top/csh_tb_regs_pkg.sv
dv/top/csh_tb_pkg.sv
dv/top/csh_tb_env.sv
dv/top/csh_tb_timed.sv
dv/top/csh_tb_harness.sv
