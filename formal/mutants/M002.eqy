# csh_loop_filter against its copy with mutant M002 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M002/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# every matched net goes into one partition, because thousands of one-bit partitions each start their own process and ran past the proof budget

[gold]
read_slang -D SYNTHESIS -f build/mutants/M002/gold.f --top csh_loop_filter
prep -top csh_loop_filter
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M002/gate.f --top csh_loop_filter
prep -top csh_loop_filter
memory
setundef -init -zero

[collect csh_loop_filter]
group *

[strategy pdr]
use sby
engine abc pdr
