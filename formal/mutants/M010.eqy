# csh_lock_cn0 against its copy with mutant M010 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M010/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# the submodules are the same on both sides, so they stay black boxes and the proof covers the module itself

[gold]
read_slang -D SYNTHESIS -f build/mutants/M010/gold.f --blackboxed-module csh_ram_1r1w --blackboxed-module csh_regfile --blackboxed-module csh_rec_fifo --blackboxed-module csh_lock_log2_rom --top csh_lock_cn0
prep -top csh_lock_cn0
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M010/gate.f --blackboxed-module csh_ram_1r1w --blackboxed-module csh_regfile --blackboxed-module csh_rec_fifo --blackboxed-module csh_lock_log2_rom --top csh_lock_cn0
prep -top csh_lock_cn0
memory
setundef -init -zero

[strategy sat]
use sat
depth 5
