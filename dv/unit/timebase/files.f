+incdir+rtl
rtl/csh_pkg.sv
rtl/prim/csh_sync2.sv
rtl/prim/csh_regfile.sv
rtl/csh_timebase.sv
dv/unit/timebase/tb_timebase.sv
