# csh_lane_ctrl against its copy with mutant M032 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M032/ and runs this from the repository root
# the mutant widens the cast of the write-back distance by one bit, which leaves the compared value the same
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# every matched net goes into one partition, because thousands of one-bit partitions each start their own process and ran past the proof budget
# the register files are the same on both sides, so they stay black boxes and the proof covers the module itself

[gold]
read_slang -D SYNTHESIS -f build/mutants/M032/gold.f --blackboxed-module csh_regfile --top csh_lane_ctrl
prep -top csh_lane_ctrl
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M032/gate.f --blackboxed-module csh_regfile --top csh_lane_ctrl
prep -top csh_lane_ctrl
memory
setundef -init -zero

[collect csh_lane_ctrl]
group *

[strategy pdr]
use sby
engine abc pdr
