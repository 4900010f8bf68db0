# csh_lane_nco against its copy with mutant M016 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M016/ and runs this from the repository root
# the mutant selects past the top of s5_code_sum, which the language allows and reads as x; slang refuses it by default, so the gate is read with that check off
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match

[gold]
read_slang -D SYNTHESIS -f build/mutants/M016/gold.f --top csh_lane_nco
prep -top csh_lane_nco
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -Wno-range-oob -f build/mutants/M016/gate.f --top csh_lane_nco
prep -top csh_lane_nco
memory
setundef -init -zero

[strategy sat]
use sat
depth 5
