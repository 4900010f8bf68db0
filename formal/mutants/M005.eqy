# csh_chan_mgr against its copy with mutant M005 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M005/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# both sides are read through csh_chan_mgr_taken_view, which gives commit_o.slot as 0 while no lane is offered a commit, because a lane reads the commit only with its valid bit
# the slot register and the state that decides when it is loaded and read are left unmatched, and PDR finds that the two slots differ only in the idle cycle after a reset
# the shadow RAM is the same on both sides and stays a black box, and the wide buses each go into one partition

[gold]
read_slang -D SYNTHESIS -f build/mutants/M005/gold.f formal/mutants/csh_chan_mgr_taken_view.sv --blackboxed-module csh_ram_sp --top csh_chan_mgr_taken_view
prep -top csh_chan_mgr_taken_view
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M005/gate.f formal/mutants/csh_chan_mgr_taken_view.sv --blackboxed-module csh_ram_sp --top csh_chan_mgr_taken_view
prep -top csh_chan_mgr_taken_view
memory
setundef -init -zero

[match csh_chan_mgr_taken_view]
gold-nomatch *.slot_q
gate-nomatch *.slot_q
gold-nomatch *.state_q
gate-nomatch *.state_q
gold-nomatch *.idle_q
gate-nomatch *.idle_q
gold-nomatch *.op_q
gate-nomatch *.op_q
gold-nomatch *.handoff_*
gate-nomatch *.handoff_*
gold-nomatch *.commit_o
gate-nomatch *.commit_o
gold-nomatch commit
gate-nomatch commit

[collect csh_chan_mgr_taken_view]
group *.slot_status_i*
group *.row_pad*
group *.merged_pad*
group *.row_written_pad*
group *.ram_wdata*
group *.reg_req_i*
group *.round_i*
group *.row_q*
group *.wdata_strobed*
group *.lane_event_i*
group *.upd_q*
group *.upd_o*
group upd_o*
group reg_rsp_o*
group *.reg_rsp_o*
group commit_o*

[partition csh_chan_mgr_taken_view]
amend *commit_valid_o*

[strategy pdr]
use sby
engine abc pdr
