# csh_band_agc against its copy with mutant M046 of dv/mutants.tsv, a deliberate test bug
# scripts/mutants.py writes the copy and both file lists under build/mutants/M046/ and runs this from the repository root
# arrays become registers first, and registers without reset start at zero on both sides, because the strategy takes an undefined gold value as a match
# the mutant sets c_valid_q in reset, so the step pipeline holds one extra valid in the cycles after a reset while c_loop_q is still 0
# the valid and loop flags of stages c and d, the step and the integrator sum are left unmatched, so that one partition
# carries c_loop_q's reset value to the integrator. The error and the gain stay matched, which keeps both multipliers on the same inputs

[gold]
read_slang -D SYNTHESIS -f build/mutants/M046/gold.f --top csh_band_agc
prep -top csh_band_agc
memory
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -f build/mutants/M046/gate.f --top csh_band_agc
prep -top csh_band_agc
memory
setundef -init -zero

[match csh_band_agc]
gold-nomatch c_valid_q
gate-nomatch c_valid_q
gold-nomatch c_loop_q
gate-nomatch c_loop_q
gold-nomatch d_*_q
gate-nomatch d_*_q
gold-nomatch acc_sum
gate-nomatch acc_sum
gold-nomatch acc_next
gate-nomatch acc_next

[strategy sat]
use sat
depth 6
