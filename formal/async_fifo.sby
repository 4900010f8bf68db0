[tasks]
order
gap
gray
progress
reach

[options]
order: mode prove
gap: mode prove
gray: mode prove
progress: mode prove
reach: mode cover
multiclock on
order: depth 8
gap: depth 8
gray: depth 8
progress: depth 8
reach: depth 40

[engines]
order: smtbmc yices
gap: smtbmc yices
gray: smtbmc yices
progress: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D FORMAL -D CSH_NO_SVA -I . csh_rst_sync.sv csh_sync2.sv csh_async_fifo.sv async_fifo_props.sv --top csh_async_fifo -G Width=1 -G Depth=4 -G DropW=2
prep -top csh_async_fifo
order: chformal -assert -remove c:* c:*.order_* %d c:*.inv_* %d
gap: chformal -assert -remove c:* c:*.gap_* %d c:*.order_no_overflow %d c:*.inv_* %d
gray: chformal -assert -remove c:* c:*.gray_* %d c:*.order_no_overflow %d c:*.inv_* %d
progress: chformal -assert -remove c:* c:*.progress_* %d c:*.order_no_overflow %d c:*.inv_* %d
reach: chformal -assert -remove

[files]
../rtl/csh_assert.svh
../rtl/prim/csh_rst_sync.sv
../rtl/prim/csh_sync2.sv
../rtl/prim/csh_async_fifo.sv
async_fifo_props.sv
