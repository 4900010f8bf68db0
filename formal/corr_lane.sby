[tasks]
slot
atomic_write
atomic_flip
atomic_bank
reset
reach

[options]
~reach: mode prove
reach: mode cover
slot: depth 4
atomic_write: depth 4
atomic_flip: depth 16
atomic_bank: depth 4
reset: depth 4
reach: depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CSH_NO_SVA -I . csh_pkg.sv csh_corr_lane_pkg.sv csh_lane_update_pkg.sv csh_code_gen_pkg.sv csh_regfile.sv csh_lane_carrier_table.sv csh_lane_ctrl.sv csh_lane_update_slew.sv csh_lane_update_pass.sv csh_lane_update.sv csh_lane_nco.sv csh_lane_corr.sv csh_lane_meas.sv csh_lane_dump_fifo.sv fakeram_blackbox.sv csh_ram_sp_macro.sv csh_ram_sp.sv csh_lane_code_ram.sv csh_code_gen_lfsr_cfg.sv csh_code_gen_seq_cfg.sv csh_code_gen_step.sv csh_code_gen.sv csh_lane_decide.sv csh_corr_lane.sv corr_lane_props.sv --top csh_corr_lane -G NumBands=2
prep -top csh_corr_lane
cutpoint w:u_nco.*_o w:u_update.*_o w:u_corr.*_o w:u_meas.*_o w:u_dump_fifo.*_o w:u_code_gen.*_o w:u_code_ram.*_o
cutpoint -blackbox
delete -port csh_corr_lane/o:*
opt_clean
slot: chformal -assert -remove c:* c:*.slot_* %d c:*.inv_* %d
atomic_write: chformal -assert -remove c:* c:*.atomic_write_* %d c:*.inv_* %d c:*.slot_* %d
atomic_flip: chformal -assert -remove c:* c:*.atomic_flip_* %d c:*.inv_* %d c:*.slot_* %d
atomic_bank: chformal -assert -remove c:* c:*.atomic_bank_* %d c:*.inv_* %d c:*.slot_* %d c:*.atomic_write_lane_idle %d
reset: chformal -assert -remove c:* c:*.reset_* %d
reach: chformal -assert -remove

[files]
../rtl/csh_assert.svh
../rtl/csh_pkg.sv
../rtl/csh_corr_lane_pkg.sv
../rtl/csh_lane_update_pkg.sv
../rtl/csh_code_gen_pkg.sv
../rtl/prim/csh_regfile.sv
../rtl/csh_lane_carrier_table.sv
../rtl/csh_lane_ctrl.sv
../rtl/csh_lane_update_slew.sv
../rtl/csh_lane_update_pass.sv
../rtl/csh_lane_update.sv
../rtl/csh_lane_nco.sv
../rtl/csh_lane_corr.sv
../rtl/csh_lane_meas.sv
../rtl/csh_lane_dump_fifo.sv
fakeram_blackbox.sv
../rtl/prim/csh_ram_sp_macro.sv
../rtl/prim/csh_ram_sp.sv
../rtl/csh_lane_code_ram.sv
../rtl/csh_code_gen_lfsr_cfg.sv
../rtl/csh_code_gen_seq_cfg.sv
../rtl/csh_code_gen_step.sv
../rtl/csh_code_gen.sv
../rtl/csh_lane_decide.sv
../rtl/csh_corr_lane.sv
corr_lane_props.sv
