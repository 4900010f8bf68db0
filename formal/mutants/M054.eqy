# csh_acq_seq against its copy with mutant M054 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M054/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# the mutant sets abs_drift_q in reset, but the sequencer leaves Idle only through the start that loads it, and reads it only in SetupScale
# abs_drift_q is left unmatched, and the partitions that read it take in the next-state logic of state_q, so that SetupScale is only reached through Idle

[gold]
read_slang -D SYNTHESIS -f build/mutants/M054/gold.f --top csh_acq_seq
prep -top csh_acq_seq
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M054/gate.f --top csh_acq_seq
prep -top csh_acq_seq
memory
setundef -init -zero

[match csh_acq_seq]
gold-nomatch abs_drift_q
gate-nomatch abs_drift_q

[partition csh_acq_seq]
amend state_q

[strategy sat]
use sat
depth 5
