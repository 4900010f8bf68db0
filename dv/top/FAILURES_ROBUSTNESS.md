# Robustness tests: failures and open questions

The top-level tests `reset_domains`, `ring_recovery`, `commit_latency`,
`replace_commit`, `disable_cases` and `irq_and_regs` run on the small build
from a random initial state, with assertions on and a cycle watchdog. Expected
values come from the reference model in `dv/top/model` and from the register
tables of the interface specification. This file keeps every case in which the
block and the expected values disagree, each reduced to its stimulus, the
expected result and the result seen, and the questions that the specification
leaves open.

## Failing cases

No case fails at present. The case below failed until the interface
specification settled it, and is kept for its record.

| Test | Stimulus | Expected then | Got | Resolution |
| --- | --- | --- | --- | --- |
| `disable_cases` | Channel 16 tracks a 1,023-chip code at 0.25 chip per sample on band B. A commit with `load_freq` and `code_freq` 0 applies at its next epoch, then `disable now` closes a truncated dump with index 35526. The lock unit and the dump manager send their update records for that dump with apply index 35782. Measurement epochs fall in rounds 35751 and 39843. | The model discarded each record at the pass of its apply index (round 35782), so the `discarded` flag (entry bit 43) appeared in the entry of epoch 39843. | The block flags `discarded` in the entry of epoch 35751, so the record was discarded at the first pass of the idle channel. | The specification (Channels, Updates) now discards a record waiting for an idle or armed channel at that pass whether or not it is due, the model does so, and the test passes. |

## Weaknesses found

- A commit whose `start_chip` is above `code.len_m1` made an assertion of the
  code generator (`AheadChipInCode`) fire, which stopped a simulation on a
  value that software controls. It was found when a start index before the
  band's first sample gave a negative phase in the testbench. The
  specification now refuses such a commit, and one with a `code_freq` of 2^31
  or more, with SLVERR. `irq_and_regs` sends both and checks the SLVERR and
  that the channel stays idle at generation 0 with no commit pending, then
  commits the largest legal values (`start_chip` equal to `len_m1`, `code_freq`
  2^31 - 1), which arm the channel.
- The reference model forks an undecided commit into two neighbouring passes,
  but its own window for the take (handshake minus 32 cycles to answer plus 32
  cycles) spans five or six passes. For `disable now` and for a start index in
  the past, which act at every pass, the block took the command at the third
  pass of that window, inside the specification, and the model reported a
  mismatch. `csh_env2::spread_take` in `dv/top/common2` makes one hypothesis
  per pass of the window for those commands. The model itself should do this.
- `csh_model::commit` replaces the pending configuration of a channel, so the
  model cannot represent a first commit that applies at an epoch followed by a
  replacing commit that applies at the next one. The specification allows this
  when the replacing commit is taken after the channel's pass in the epoch
  round. `replace_commit` lands the replacing commit 60 and 30 cycles before
  the pass, where it is taken first. A landing on the pass itself is not
  tested.

## Questions and the assumptions the tests make

| Question | Assumption in the tests |
| --- | --- |
| What does `band_agc_o[b]` show after a band reset ends? The interface specification gives only the value during the reset (0x20). | The band interface chapter is followed. The output is 0x20 while the reset is asserted and returns to the AGC register value within 40 band clocks of the release. |
| Which sample is the first one stored after a band reset? | The band interface chapter is followed. The samples on the first three band clock edges after the release are lost, and the fourth is stored. `reset_domains` presents a sample from the first edge and ties the model to the fourth, and a tie to the third makes the model comparison fail. |
| When does an access presented with the rise of `rst_ni` complete? | It is accepted at the fourth core clock edge after `rst_ni` rises at the latest, from the two-cycle release and the ready registers of the host interface chapter. The block accepted both a read and a write at the fourth edge. |
| Where in a round is a channel's pass decided for a commit? The specification refers to "the channel's pass" without a cycle. | A commit applies at the first epoch whose slot cycle follows its handshake or at the first whose slot cycle follows its answer. The block applied commits whose handshake came 22 or 30 cycles before the slot cycle at that epoch, and those whose handshake came 2, 14 or 18 cycles before it at the next epoch. |
| Does STATUS.RESP of a ring keep its value after ERR_CLEAR? | Not checked. |
| Is CHAN_STATUS bit 16 set while a channel is armed for a later start index? | Not checked. It is checked set for a commit waiting for the epoch of a tracking channel. |

## Not tested

- A measurement ring left full. Only the prompt ring is filled.
- A replacing commit landing on the channel's pass itself (see above).
- A unit register access that times out, because no unit can be made to stay
  silent at the top.
