[tasks]
large_delivery large delivery
large_progress large progress
large_reset large reset
small_delivery small delivery
small_progress small progress
small_reset small reset
large_reach large reach
small_reach small reach

[options]
~reach: mode prove
reach: mode cover
delivery: depth 4
reset: depth 4
progress: depth 20
reach: depth 10

[engines]
smtbmc yices

[script]
large: read_slang -D FORMAL -D CSH_NO_SVA -I . csh_pkg.sv csh_update_arb.sv update_arb_props.sv --top csh_update_arb -G NumLanes=6
small: read_slang -D FORMAL -D CSH_NO_SVA -I . csh_pkg.sv csh_update_arb.sv update_arb_props.sv --top csh_update_arb -G NumLanes=2
prep -top csh_update_arb
delivery: chformal -assert -remove c:* c:*.delivery_* %d
progress: chformal -assert -remove c:* c:*.progress_* %d
reset: chformal -assert -remove c:* c:*.reset_* %d
reach: chformal -assert -remove

[files]
../rtl/csh_assert.svh
../rtl/csh_pkg.sv
../rtl/csh_update_arb.sv
update_arb_props.sv
