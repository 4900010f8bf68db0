+incdir+rtl
rtl/csh_pkg.sv
rtl/csh_update_arb.sv
dv/unit/update_arb/tb_update_arb.sv
