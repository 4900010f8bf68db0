# csh_acq_seq against its copy with mutant M053 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M053/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# the mutant sets read_frame_q in reset, which is loaded again on the first clock after reset, while read_q still holds its reset value of 0
# read_frame_q and read_q are left unmatched, so that one partition carries read_q's reset value to the feed registers

[gold]
read_slang -D SYNTHESIS -f build/mutants/M053/gold.f --top csh_acq_seq
prep -top csh_acq_seq
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M053/gate.f --top csh_acq_seq
prep -top csh_acq_seq
memory
setundef -init -zero

[match csh_acq_seq]
gold-nomatch read_frame_q
gate-nomatch read_frame_q
gold-nomatch read_q
gate-nomatch read_q

[strategy sat]
use sat
depth 5
