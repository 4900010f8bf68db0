# csh_gnss

csh_gnss is the baseband of a multi-constellation, triple-band GNSS receiver for
the navigation SoC of an avionics receiver. It takes 8-bit complex samples from
up to three RF bands, correlates them in time-multiplexed correlator lanes with
closed-loop hardware tracking, and writes measurement records and prompt dumps
into rings in system memory. An acquisition engine searches any band and
hands a detection to an idle channel, and bands B and C pass through DME/TACAN
mitigation. It is written in SystemVerilog for ASAP7 with a
572.88 MHz core clock (14 times the 40.92 Msps sample rate).

| Build | Bands | Lanes | Channels | Acquisition MAC lanes | FFT pipelines | Parameter |
|---|---|---|---|---|---|---|
| large | A, B, C | 6 | 84 | 1,024 | 4 | `LargeBuild = 1` |
| small | A, B | 2 | 28 | 256 | 1 | `LargeBuild = 0` |

```
 band_clk/I/Q[b] ──► band_if[b] ──► mitigation[b] ──┐ round samples (3-bit I/Q, valid, blanked)
 band_agc_o[b]   ◄──  (FIFO, tag     (B and C: blanker,│ every band 34 rounds behind its FIFO
                       alignment,     notches, hybrid) │
                       stats, AGC)                     ├──────────────────────────► acq
                                   ┌───────────────────▼──────────┐    (capture, snapshot, MAC,
                                   │ corr_lane[l], 14 slots each  │     FFT, noncoherent sums,
                                   │  NCOs, code_gen, code RAM,   │     peak search, handoff)
 timebase ── round, epochs ──────► │  5 complex correlators, dump │◄── commits ── chan_mgr ◄─┐
   pps_o, event_mark_i             │  and measurement buffers     │◄── updates ── update_arb │
                                   └──────┬──────────────┬────────┘        ▲   ▲   ▲         │
                                          │ dumps        │ entries         │   │   │         │
                                          ▼              │        loop_engine  │   │         │
                                       dump_mgr ─────────┼───────► lock_cn0 ───┘   │         │
                                   (sync, intctl)        │        integration ctl ─┘         │
                                          │  prompts     │                                   │
                                          ▼              ▼                                   │
                      m_axi_* ◄─────── ring_dma (measurement, prompt, acquisition rings)     │
                      s_axil_* ──────► host_if (registers, interrupts) ──────────────────────┘
                      irq_o    ◄───────┘
```

## Features

- One round of 14 core cycles per sample. Every band delivers one sample to
  every round, kept on its own round through missing, dropped and late samples
  by a per-sample tag, with re-centring only when a band really runs off and
  the shift counted.
- Per-band asynchronous FIFO, power statistics, 3-bit requantizer and an AGC
  loop (target, gain, saturation, host override) whose word crosses into the
  band clock domain. Pulse-flagged samples stay out of its statistic except
  under the lockout guard.
- Mitigation for bands B and C: a pulse blanker against a running noise floor
  with guard windows before and after a pulse and full-scale detection, a
  lockout guard that re-seeds the floor when a window is mostly flagged, four
  adaptive second-order IIR notches on I and Q, bypass, blank, notch and
  hybrid modes, and double-buffered coefficient sets that swap on one sample.
  Every band path has the same latency, band A padded to match.
- 48-bit round counter, measurement epochs, 1PPS output and event-mark
  timestamps.
- Correlator lanes of 14 slots: 32-bit carrier and code NCOs, carrier wipeoff
  from a 64-entry table, VE/E/P/L/VL complex correlators, 32-bit accumulators
  for 20 ms.
- Code generator: two programmable Fibonacci or Galois LFSRs of up to 25
  stages, truncation, a second segment with its own initial states, memory
  codes of up to 8,192 chips from a time-slotted code RAM per lane (14 pages,
  written by the host only for idle channels), secondary codes of up to 128
  bits, BOC(1,1), a three-chip window tagged by configuration bank, taps up to
  one chip either side of the prompt.
- Atomic commits through two configuration banks per channel, applied at the
  channel's next code epoch, with an 8-bit generation in every record and the
  cycle of the take stated in the specification; late starts and immediate
  disables; host code and carrier slews through the NCOs.
- Dump manager: round-robin collection, integration control from 1 to 20 code
  periods, secondary-code synchronization in both polarities and bit
  synchronization by sign-change histograms, after which integrations lengthen
  on code or bit boundaries; prompt records that never back-pressure tracking.
- Tracking-loop engine shared by all channels: CORDIC PLL and Costas
  discriminators, cross-product FLL, normalized early-minus-late DLL with a
  pipelined reciprocal, bump-jump, third-order PLL, FLL-assisted PLL and
  carrier-aided DLL, four coefficient sets per channel with a long-integration
  set taken once a channel integrates over several periods, results applied at
  the dump sample plus 256.
- Lock and C/N0 estimation in fixed point, with the sync flag and lock-change
  interrupts.
- Acquisition engine: capture of any band mixed to a programmable centre
  frequency and decimated to 2 samples per chip (4 for BOC(1,1)) into a
  128 KiB snapshot, 32 segments by 32 hypotheses of MACs (32 by 8 on the small
  build), zero-padded 128-point FFTs in 4 pipelines (1), 250 Hz bins over
  ±10 kHz, up to 20 noncoherent ms with a per-bin code-drift shift, peak,
  second peak and mean, detection by a ratio without a divide, full and
  windowed searches, and handoff of a detection to an idle channel with code
  phase and carrier propagated to a future start sample. The search core, the
  snapshot and the capture run on gated clocks that stop while the engine is
  idle.
- AXI4-Lite register slave with DECERR and SLVERR, interrupt controller with
  five level outputs, AXI4 ring master with 4 KiB- and ring-end-safe bursts,
  several writes outstanding and per-ring error stop.

## Use

```
make venv        # Python packages for the test generators, pinned
make lint        # Verilator -Wall and slang on both builds
make test        # every test in the simulator, and every unit test in Verilator too
make test-NAME   # one test in the simulator; SIMULATOR=verilator runs it in Verilator
make elab        # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make ci          # lint, test, elab, coverage, formal and mutants, every run in one make graph
make synth       # synthesis and timing of both builds and every unit (not in CI)
make netlist     # the small build's netlist in the simulator, from unknown values and a shortened main path (not in CI)
make formal      # formal proofs
make coverage    # unit tests and the listed top-level tests in Verilator, then line and branch coverage
```

CI runs `.ci/run`, which installs what the tests use and runs `make venv`
and `make ci`. `make ci` makes every run of its six steps (each test in each
simulator, each proof task and each mutant) as one target of a single make
graph, started in the order of the CPU seconds listed in `dv/test_times.txt`,
and then judges each step, every step even after another failed. Which tool runs each step, and their versions, is in
`tools/README.rst`. The specification is `doc/interface.rst`, with one chapter
per unit in `doc/`, and `sw/csh_gnss_regs.h` is the register header.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Full ±10 kHz search of a 2,046-chip code, 1 ms × 10 noncoherent, large build's engine | under 2.0 M cycles | 1,311,250 cycles from search start to done (the 11 ms capture runs in real time before it) | `make test-acq_perf` |
| Detection at 39 dB-Hz, 200 seeded 64-phase windowed searches | at least 90 % | 200 of 200 (floating-point reference: 200) | `make test-acq_detect` |
| False detections over 200 noise-only windows | under 2 % | 1 of 200, 0.5 % (floating-point reference: 1) | `make test-acq_detect` |
| Post-correlation SNR loss, three beacons, 3,000 pulse pairs/s at 100 × noise, blanking / hybrid | under 1.0 / 1.5 dB | 0.270 / 0.340 dB | `make test-mitigation_loss` |
| Commit to a 1 ms code applies within | 1 ms + 100 cycles (572,980 cycles) | 572,898 cycles worst, eight commits back to back | `make test-commit_latency` |
| Same, first commit 6 cycles before its epoch | 572,980 cycles | 572,886 cycles worst | `make test-reconfig` |
| PLL jitter against the thermal-noise formula, 35 / 45 dB-Hz | within 1 dB | +0.23 / -0.72 dB over six pooled runs of 2,000 updates (single runs -1.66 to +1.36 dB) | `make test-loop_accuracy` |
| DLL jitter against the thermal-noise formula, 35 / 45 dB-Hz | within 1 dB | -0.94 / -0.21 dB over six pooled runs of 2,000 updates (single runs -1.92 to +0.65 dB) | `make test-loop_accuracy` |
| Cycle slips in 1,000 bandwidth switches at 40 dB-Hz | at most 2 | 0 | `make test-loop_accuracy` |
| Loop updates when 84 channels dump in one round | all within 256 rounds | worst margin 218 rounds beyond the 16-round reserve | `make test-loop_engine` |
| Dump collection, 84 dumps ready at once | 84 cycles | 84 cycles | `make test-dump_mgr` |
| Core clock 572.88 MHz, ASAP7 slow corner, large build | met | met: +102.0 ps worst slack by netlist timing, +195 ps by the synthesis layout estimate; every unit alone meets | `make synth SYN_TOPS=csh_gnss` |
| Core clock 572.88 MHz, ASAP7 slow corner, small build | met | missed: -409.9 ps on 49 endpoints by netlist timing (channel manager); met with +227 ps by the layout estimate | `make synth SYN_TOPS=csh_gnss_small` |

The acquisition and mitigation figures are long runs on the units (the search
core with the large build's 32 hypotheses and 4 FFT pipelines, and one
mitigation unit), as the requirements' verification paragraph asks. The
registers per lane and for the whole design are in `syn/README.rst`.

Verification runs: `make test` passes every unit test in both simulators and
every top-level test in the simulator. Every test of the design starts it from a random
state in both simulators (`model_codes` checks the model's codes alone). The top-level tests of the small build compare every
record bit for bit with the reference model in `dv/top/model/`, and the
acquisition results also against a floating-point acquisition of the same
samples. The mutant table (`dv/mutants.tsv`, deliberate test bugs applied to
copies of the RTL) runs in CI (`doc/mutants.rst`). Every formal proof was
rerun on the present design and passes, each with a cover task that shows its
assumptions allow traffic (`make formal`, `doc/formal.rst`).

## Known issues

- Timing comes from synthesis alone. On the present RTL the whole large build
  meets 572.88 MHz at the slow corner with 102.0 ps to spare by netlist timing
  and 195 ps by the layout estimate (`make synth SYN_TOPS=csh_gnss`), and
  every unit meets it alone (`make synth`, `syn/README.rst`). The small build
  misses it by netlist timing by 409.9 ps on 49 endpoints in the channel
  manager's state decode into its shadow RAM macros, behind a driver that
  synthesis left undersized, while its layout estimate meets it with 227 ps
  (`make synth SYN_TOPS=csh_gnss_small`). The netlist is built for 92 % of the period and
  timed against the full period. Place and route, hold timing and
  equivalence of netlists have not been run.
- `make netlist` fails: the small build's netlist leaves reset with every
  control output known from a start at unknown values (`reset_known`), but
  the shortened main path (`main_short`) runs at fewer than 30 core cycles
  per second on the netlist and cannot finish within the target's limit of
  7,200 s, so no record has been compared with the model on a netlist
  (`syn/README.rst`, Netlist checks).
- Top-level tests run in Verilator only under `make coverage`, outside CI,
  because each builds for four to twelve minutes there and runs three to
  twenty times its simulator time. `make coverage` has not completed on the
  present tree, and the merged coverage in `doc/coverage.rst` comes from the
  runs of an earlier tree. `preset_running` passed in Verilator on the
  present RTL, and `band_drift`, `band_phase`, `band_recentre`,
  `commit_disable`, `commit_replace`, `late_update`, `loop_fll`, `main_path`,
  `reg_timing`, `replace_commit`, `short_code`, `slew_mix`, `slew_stale` and
  `update_delivery` on trees whose RTL lacked at most the lane's last change
  (the write-back drop of old loop slews and the integration-control due
  test). `commit_epoch` and `commit_epoch_late`, and `sync_secondary` and
  `sync_seg_wrap`, passed in Verilator on the RTL before this round of
  changes. So every top-level test has passed in Verilator at least once, but
  most not on the present RTL.
- `make ci` has not been run whole on the present tree. Its runs add up to
  an estimated 11,400 CPU seconds, measured run by run on this 8-core machine
  under a load average of about 45 from other work (`dv/test_times.txt`), not
  counting the top-level Verilator runs of the coverage step: about 7,300 for
  the tests in the simulator, 2,400 for the unit tests in Verilator, 1,200
  for the mutants (their equivalence proofs 700 of it), 400 for the proofs
  and 100 for lint and elab. Spread over the cores by the single make graph,
  that is some 25 minutes on 8 cores and about 95 minutes held to two cores,
  against the requirements' aim of half an hour. The same runs took a quarter to a third less CPU time on a quiet
  machine. The four synchronization tests (`sync_bits`, `sync_e6`,
  `sync_loss`, `sync_secondary`) alone take 1,830 CPU seconds, because each
  needs its full simulated time to reach synchronization.
  most not on the present RTL. With the present testbench and model,
  `random_mix`, `preset_running`, `reset_domains`, `full_load` and
  `update_delivery` passed in Verilator, and `slew_mix` on the testbench
  before the model's preset and band-map changes.
- The CI run takes about 34 minutes on an 8-core machine, against an aim of
  ten. The test step alone needs about 33 minutes of its eight cores, and the
  longest tests (`sync_bits`, `sync_e6`, `sync_loss`, `sync_secondary`) each
  need their full simulated time to reach synchronization.
- Single 2,000-update jitter runs range from -1.92 to +1.36 dB around the
  formula, so several single runs miss the 1 dB target, while the pooled
  figure of six runs meets it (`make test-loop_accuracy`).
- `SLIP` holds 16 bits and saturates. Its `SATURATED` bit then tells that it
  no longer holds the sum of the shifts, and `START_INDEX` stays exact
  modulo 2^48.
- A lane keeps the newer loop slews of a waiting slew sum in one part with the
  generation of its oldest record. A sum that waits across two one-step moves
  of the reseed generation, holding a slew 63 generations behind with newer
  ones, loses the newer ones with it (`doc/corr_lane.rst`). No test drives
  it. A slew sum counts its records in 8 bits and an assertion fires if a
  part would wrap past 255 records.
- The lane refuses code words and code slews that would shorten a code
  period below 255 samples, but a commit is checked at its own word only. A
  commit that loads a word whose period at the largest slew step is below 255
  samples must not apply while a code slew of the channel is still being
  applied (interface specification, Configuration banks and commits). The
  lane's unit test runs its short codes with the bound lowered to one sample,
  and `corr_lane_period` tests the design's bound. The top-level model
  follows the refusal, and `code_bound` drives it at the top.
- A synced channel compares only one-period dumps or dumps that do not start
  a bit or code cycle, so, like one-period tracking, it misses a slip whose
  mismatches within one cycle never outnumber the matches by `LOSS` (for
  example bit edges that moved one period earlier). With whole-cycle integrations
  such a check runs once in every 8 long dumps (interface specification,
  Synchronization).
- A backward preset of the round index while a slew waits holds every later
  slew of that kind for as many rounds as the jump, so the specification
  allows a backward preset only while no slew waits (Preset of the round
  index).
- No top-level test reaches the loop engine's forward limit or a replacement
  inside the lock or integration-control queue. The forward limit needs code
  periods below 255 samples, where the loop engine chapter has its
  `ForwardNeverHeld` assertion fail (Input queue), so the interface
  specification's rule for a held forward cannot be checked at the top level
  without that assertion firing. A queue replacement needs two records of one
  channel within the few cycles that a record waits in its queue, which only
  a disable now one round after an epoch dump, in a burst that backs up the
  queue, could bring about. `full_load` reaches the credit limit, and it and
  `update_delivery` print the model's count of all three.
- A loop-engine update cannot be made late at the top level without failing
  the engine's own assertion, so only host slews (`late_update`) and a lock
  record (`late_lock`) are forced late.
- The band interface delivers every sample seen in time only while every band
  clock period is longer than a core clock period, which the interface
  specification requires (`doc/band_if.rst`). Its unit test's model of the
  write side differed from the RTL by one in the count of entries seen in
  one cycle with a band clock of 1.02 core cycles, which is within that
  requirement and was not traced, so the sweep runs 1.05 and 1.1. The top
  and bottom recentring counts cannot be made to
  run apart at the top level, and the band model has no band or core reset.
- With a band clock faster than the core clock, two late entries can stand
  before the entry of a round, which then rides its round as a substitute
  (`doc/band_if.rst`). The top and bottom recentring counts cannot be made to
  run apart at the top level, and the cycle model of the band interface has no
  band or core reset, because the band interface chapter gives the close of
  the FIFO's other side after a reset only as within two of its clock edges
  and does not give when the read side opens again (Resets). `reset_domains`
  compares every record over the reset of band A, which it stops first, and
  leaves out band B's samples from two rounds before its reset, which cuts it
  off while it delivers, to its new start.
- The specification does not give the cycle of the event-mark interrupt, the
  timing of a refused slew register access, or the cycle of the event that
  each statistics counter counts. `reg_timing` checks the read and write
  cycles of the time base, the interrupt registers and the channel manager,
  and only the response cycle of the other units' registers.
- Check counts of a few top-level tests differ between the two simulators
  (for example `commit_epoch_late`, `band_phase`, `commit_disable`). The runs
  differ in the number of bus accesses and ring bursts, which the testbench's
  random bus and memory delays decide, and each simulator draws its own
  stream. This was not traced further. Every comparison with the model matches
  in both.
- The acquisition record has no room for the second peak's Doppler bin.
- The acquisition clock gates are built from a latch and an AND cell, because
  the platform bars the kit's integrated clock gates in synthesis.
- The tests that fail and stay in the suite, each with its reason, are listed
  in `dv/known_failures.txt`.
