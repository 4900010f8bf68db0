[tasks]
order
gray
gap
progress

[options]
mode prove
multiclock on
depth 24

[engines]
order: smtbmc yices
gray: smtbmc yices
gap: smtbmc yices
progress: abc pdr

[script]
read_slang -D FORMAL -D CSH_NO_SVA -I . csh_rst_sync.sv csh_sync2.sv csh_async_fifo.sv async_fifo_props.sv --top csh_async_fifo -G Width=2 -G Depth=4 -G DropW=2
prep -top csh_async_fifo
order: chformal -assert -remove c:* c:*.order_* %d c:*.inv_* %d
gray: chformal -assert -remove c:* c:*.gray_* %d c:*.inv_* %d c:*.order_no_overflow %d
gap: chformal -assert -remove c:* c:*.gap_* %d c:*.inv_* %d c:*.order_no_overflow %d
progress: chformal -assert -remove c:* c:*.progress_* %d c:*.inv_* %d c:*.order_no_overflow %d

[files]
../rtl/csh_assert.svh
../rtl/prim/csh_rst_sync.sv
../rtl/prim/csh_sync2.sv
../rtl/prim/csh_async_fifo.sv
async_fifo_props.sv
