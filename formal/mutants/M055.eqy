# csh_acq_accum against its copy with mutant M055 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M055/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# the mutant sets s3_valid_q in reset, so stage 4 is valid once after a reset while s4_keep_q still holds its reset value of 0
# the valid and keep flags of stages 3 and 4 are left unmatched, so that one partition carries the keep flag's reset value to every reader
# the accumulator memory is the same on both sides, so it stays a black box and the proof covers the module itself

[gold]
read_slang -D SYNTHESIS -f build/mutants/M055/gold.f --blackboxed-module csh_ram_1r1w --top csh_acq_accum
prep -top csh_acq_accum
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M055/gate.f --blackboxed-module csh_ram_1r1w --top csh_acq_accum
prep -top csh_acq_accum
memory
setundef -init -zero

[match csh_acq_accum]
gold-nomatch s3_valid_q
gate-nomatch s3_valid_q
gold-nomatch s4_valid_q
gate-nomatch s4_valid_q
gold-nomatch s3_keep_q
gate-nomatch s3_keep_q
gold-nomatch s4_keep_q
gate-nomatch s4_keep_q

[strategy sat]
use sat
depth 6
