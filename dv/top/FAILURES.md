# Model and RTL disagreements

Each row is a short case where the block's records differ from the reference
model, with the stimulus, the expected value from the model and what the block
wrote. The specification decides which side is fixed.

| test | stimulus | expected (model) | got (block) | status |
|---|---|---|---|---|
| every top-level test | Core and band resets low from time 0, band resets released at core edge 40, `rst_ni` at edge 50, no sample, no access (band interface at the revision that takes pops from the tag equality and a registered lateness). The order of the two releases does not matter. | no assertion fails after reset | `ExpectAdvancesEveryRound` of both band interfaces fails once, at the edge where the synchronized core reset is released (edge 52, 90.769 ns) | fixed in the band interface; every test listed below passes again on the revision that keeps the reset-release attempt out of that assertion |

Apart from the assertion above, no disagreement has been found by `model_codes`,
`main_path`, `isolation`, `reconfig`, `commit_epoch`, `ring_errors` (seed 1) and
`random_mix` (seeds 1 to 13, run by hand). Each compared every prompt record
and measurement entry it read (for example 54 prompt records and 1,344 entries
in `main_path`), and a deliberate change of the model's carrier wipeoff sign,
applied to a copy of the model, made `main_path` report 216 mismatches.

With the header comparison, the pre-roll commit rule and the late counters
added, `main_path`, `full_load`, `isolation`, `reconfig`, `commit_epoch`,
`ring_errors`, `ring_recovery`, `reset_domains`, `commit_latency`,
`replace_commit`, `disable_cases`, `irq_and_regs` and `model_codes` (seed 1),
`random_mix` (seeds 1 to 4), `corners` (seeds 1 to 3) and `pps_event` (seed 1)
pass, so no disagreement was found by them either. `corners` compared 47
prompt records and 644 entries in 23 records, three of whose headers carry a
band fault. The following deliberate changes, each applied to a copy of the
model, made `corners` fail: the old pre-roll rule (52 mismatches, from the
first entry after the pre-roll commits on) and a model that ignores invalid
samples of band B (the first header, the header of epoch 4 and the header
after the skipped epochs).

## Model corrections

Random seeds found the following differences, which were traced to the model.
Three of them rest on a reading of the specification that the specification does
not state in so many words; the reading is given, and the question stays open
until the specification settles it.

| case | model before | block | resolution |
|---|---|---|---|
| host code slew of -84,461 (2^-24 chip) on a tracking channel, consumed within one sample | dump `slew` flag and entry `slew_active` clear, because the remainder was zero at the start of every pass | both set | The remainder is non-zero for the sample of the applying pass, since updates (step 4) come before the code advance (step 6). The model now checks after step 4. Open question: which sample a slew counts for. |
| integration-control record of generation 1 posted from the last dump before a `loop_reset` commit, apply index 256 rounds later, next epoch 40,920 rounds later | record kept until that epoch and discarded there, `discarded` set in the entry of that epoch | discarded earlier, flag in the earlier entry | The model now makes the generation check at the record's apply pass, like every other record, and the length waits for the epoch. Open question: when the check of a waiting integration-control record is made. |
| disable now whose write ends a few rounds after its handshake | histories only for the first undecided pass and the one after it | applied two passes later | Model error: a later history now stays undecided over the whole take window. |
| second commit to a channel while the first is armed, its take undecided at the epoch | first commit lost at once | first commit applied at the epoch | Model error: a replaced commit now stays in force until the lane takes its successor. |
| commit taken while the channel is in pre-roll (a re-code, a disable, a frequency load) | applied at the second code epoch, one period after tracking started under the old bank | applied at the epoch that ends pre-roll | Model error against the interface specification (Channels, Configuration banks and commits), which states that such a commit applies at the epoch that ends pre-roll. The model now applies it there. |
| two epochs skipped behind a stalled ring master, a bump-jump code slew applied in the first skipped interval | entry after the skips with `slew_active` clear, because the model cleared the flags at every epoch | `slew_active` set | The model now keeps the flags and blanked count of skipped epochs for the next written entry. Open question: the specification says the flags are those "seen since the last latched epoch" and does not say whether a skipped epoch is latched. The block's reading matches the header's `band_fault`, which covers every interval since the last epoch that was not skipped. |

## Open questions from the header comparison

| question | assumption in the tests |
| --- | --- |
| Does the invalid sample of the epoch round itself count toward that epoch's `band_fault` bit or toward the next one? | Either is accepted. The entry's `blanked` counts the epoch's own sample toward the next epoch. |
| Is an epoch whose record was dropped, because the ring was disabled, stopped or full, counted in the next header's `skipped`? | No. `skipped` is checked only in tests that drop no measurement record, and `ring_recovery` showed a header with `skipped` 0 after four lost records. The field's description ("since the last written record") reads as if lost records counted as well. |
