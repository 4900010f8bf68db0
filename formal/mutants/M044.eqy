# csh_mit_blanker against its copy with mutant M044 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M044/ and runs this from the repository root
# arrays become registers first, and registers start at zero on both sides, because the strategy takes an undefined gold value as a match
# the mutant walks the delay line downwards. The line holds exactly 2^PRE_W entries and each one is read in the slot that writes it again,
# so an entry is read back MIT_DELAY rounds after its write in either direction
# the line and its pointer are left unmatched, and PDR finds the invariant that pairs gold entry a with gate entry -a
# both sides are mapped to single-bit cells and split into bits, so that each output bit gets a partition of its own column of the line
# x propagation is off because every index of the module stays in range and every register starts from a known value

[options]
splitnets on

[gold]
read_slang -D SYNTHESIS -f build/mutants/M044/gold.f --top csh_mit_blanker
prep -top csh_mit_blanker
memory
techmap
opt -fast
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M044/gate.f --top csh_mit_blanker
prep -top csh_mit_blanker
memory
techmap
opt -fast
setundef -init -zero

[match csh_mit_blanker]
gold-nomatch line_q*
gate-nomatch line_q*
gold-nomatch ptr_q*
gate-nomatch ptr_q*

[strategy pdr]
use sby
engine abc pdr
xprop off
