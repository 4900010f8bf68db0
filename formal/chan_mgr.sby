[tasks]
whole
once
reset
reach

[options]
~reach: mode prove
reach: mode cover
whole: depth 6
once: depth 6
reset: depth 4
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CSH_NO_SVA -I . csh_pkg.sv fakeram_blackbox.sv csh_ram_sp_macro.sv csh_ram_sp.sv csh_chan_mgr.sv chan_mgr_props.sv --top csh_chan_mgr -G NumLanes=1
prep -top csh_chan_mgr
cutpoint -blackbox
whole: chformal -assert -remove c:* c:*.whole_* %d c:*.inv_* %d
once: chformal -assert -remove c:* c:*.once_* %d c:*.inv_* %d
reset: chformal -assert -remove c:* c:*.reset_* %d
reach: chformal -assert -remove

[files]
../rtl/csh_assert.svh
../rtl/csh_pkg.sv
fakeram_blackbox.sv
../rtl/prim/csh_ram_sp_macro.sv
../rtl/prim/csh_ram_sp.sv
../rtl/csh_chan_mgr.sv
chan_mgr_props.sv
