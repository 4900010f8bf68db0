rtl/csh_pkg.sv
dv/top/model/csh_model_mit_pkg.sv
dv/top/model/csh_model_pkg.sv
