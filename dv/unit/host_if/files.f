+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_host_if.sv
dv/unit/host_if/tb_host_if.sv
