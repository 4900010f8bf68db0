[tasks]
forward
progress
reset
reach

[options]
~reach: mode prove
reach: mode cover
~reach: depth 7
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CSH_NO_SVA -I . csh_pkg.sv csh_regfile.sv fakeregfile_blackbox.sv csh_ram_1r1w_macro.sv csh_ram_1r1w.sv csh_rec_fifo.sv csh_dump_mgr_pkg.sv csh_dump_prompt.sv csh_dump_sync.sv csh_dump_intctl.sv csh_dump_mgr.sv dump_mgr_props.sv --top csh_dump_mgr -G NumLanes=3
prep -top csh_dump_mgr
cutpoint -blackbox
delete -port csh_dump_mgr/o:*
opt_clean
forward: chformal -assert -remove c:* c:*.forward_* %d
progress: chformal -assert -remove c:* c:*.progress_* %d c:*.inv_* %d
reset: chformal -assert -remove c:* c:*.reset_* %d
reach: chformal -assert -remove

[files]
../rtl/csh_assert.svh
../rtl/csh_pkg.sv
../rtl/prim/csh_regfile.sv
fakeregfile_blackbox.sv
../rtl/prim/csh_ram_1r1w_macro.sv
../rtl/prim/csh_ram_1r1w.sv
../rtl/csh_rec_fifo.sv
../rtl/csh_dump_mgr_pkg.sv
../rtl/csh_dump_prompt.sv
../rtl/csh_dump_sync.sv
../rtl/csh_dump_intctl.sv
../rtl/csh_dump_mgr.sv
dump_mgr_props.sv
