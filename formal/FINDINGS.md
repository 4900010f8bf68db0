# Formal findings

Each case below is a property that `make formal` reports as failed, reduced to
the shortest counterexample that the prover found. Cycle 0 is the first cycle
of the trace. A signal not listed may take any value.

## Update arbiter takes a record while it is in reset

Proof `update_arb/large_reset` and `update_arb/small_reset`, property
`reset_nothing_taken` (simulation form `ArbNothingTakenInReset`).

The requirements say that no port accepts a transfer while the logic behind
it is in reset. `src_ready_o` is decoded from `src_valid_i` and the reset value
of the round-robin pointer alone, so it follows `src_valid_i` while `rst_ni`
is low.

| cycle | rst_ni | src_valid_i | src_ready_o |
|-------|--------|-------------|-------------|
| 0     | 0      | 1000        | 1000        |

Expected: `src_ready_o` = 0000 in cycle 0. Got: 1000. The record of source 3
counts as taken and is lost, because `lane_valid_o` stays low in reset.

In the assembled block every source shares the core reset and offers nothing
while it lasts, so the case cannot arise at the top level today. The unit
alone does not meet the rule.

## Correlator lane takes a commit while it is in reset

Proof `corr_lane/reset`, property `reset_no_commit` (simulation form
`LaneNoCommitInReset`).

`commit_ready_o` is `commit_valid_i` gated only by the commit window, which
is decoded from the head slot counter, and that counter sits at its reset
value 0 while `rst_ni` is low, so slots 1 and 2 are open for a commit.

| cycle | rst_ni | round_i.slot | commit_valid_i | commit_i.slot | commit_i.cmd | commit_ready_o |
|-------|--------|--------------|----------------|---------------|--------------|----------------|
| 0     | 0      | 0            | 1              | 2             | commit       | 1              |

Expected: `commit_ready_o` = 0 in cycle 0. Got: 1. The channel manager would
answer the `COMMIT` write although the bank write and the arm bit are held in
reset, so the commit is lost without an error.

As for the arbiter, the channel manager shares the core reset, so the case
cannot arise at the top level today.
