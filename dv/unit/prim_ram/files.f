rtl/prim/csh_ram_sp_macro.sv
rtl/prim/csh_ram_sp.sv
rtl/prim/csh_ram_1r1w_macro.sv
rtl/prim/csh_ram_1r1w.sv
dv/unit/prim_ram/tb_prim_ram.sv
