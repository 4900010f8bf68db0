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
  the shift counted (`START_INDEX` exact for any shift, `SLIP` saturating
  with a flag).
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
  disables; host code and carrier slews through the NCOs. Code words and code
  slews that would shorten a code period below 255 samples are refused and
  counted, and so is a commit that keeps the running code word on a code of
  fewer than 255 chips, so every queue keeps its stated bound.
- Dump manager: round-robin collection, integration control from 1 to 20 code
  periods, secondary-code synchronization in both polarities and bit
  synchronization by sign-change histograms, after which integrations lengthen
  on code or bit boundaries, with one cycle of one-period dumps in every eight
  long dumps that checks the sync at every integration length; prompt records
  that never back-pressure tracking.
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
  second peak with its Doppler bin and mean, detection by a ratio without a divide, full and
  windowed searches, and handoff of a detection to an idle channel with code
  phase and carrier propagated to a future start sample. The search core, the
  snapshot and the capture run on gated clocks that stop while the engine is
  idle.
- AXI4-Lite register slave with DECERR and SLVERR, interrupt controller with
  five level outputs, AXI4 ring master with 4 KiB- and ring-end-safe bursts,
  several writes outstanding and per-ring error stop.

## Use

```
make venv            # Python packages for the test generators, pinned
make lint            # Verilator -Wall and slang on both builds
make test            # every test in the simulator, and every unit test in Verilator too
make test-NAME       # one test in the simulator; SIMULATOR=verilator runs it in Verilator
make test-verilator  # every top-level test in Verilator (not in CI)
make elab            # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make coverage        # line and branch coverage and the test plan's cover points
make formal          # formal proofs
make mutants         # the deliberate test bugs of dv/mutants.tsv, each on a copy of the RTL
make ci              # lint, test, elab, coverage, formal and mutants, every run in one make graph
make synth           # synthesis and timing of both builds and every unit (not in CI)
make pnr             # layout and equivalence of the units' runs in syn/layout/runs.txt (not in CI)
make netlist         # the small build's netlist: reset check in the simulator, main_short in Verilator (not in CI)
```

CI runs `.ci/run`, which installs what the tests use and runs `make venv`
and `make ci`. `make ci` makes every run of its six steps (each test in each
simulator, each proof task, each coverage run and each mutant) as one target
of a single make graph, started in the order of the CPU seconds listed in
`dv/test_times.txt`, and then judges each step, every step even after
another failed. Which tool runs each step, and their versions, is in
`tools/README.rst`. The specification is `doc/interface.rst`, with one
chapter per unit in `doc/`, and `sw/csh_gnss_regs.h` is the register header.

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
| Core clock 572.88 MHz, ASAP7 slow corner, large build | met | met: +22.8 ps by netlist timing, +168 ps by the layout estimate, with port loads, driving cells and crossing bounds; every unit alone meets too (`syn/README.rst`) | `make synth SYN_TOPS=csh_gnss` |
| Core clock 572.88 MHz, ASAP7 slow corner, small build | met | met: +34.3 ps by netlist timing, +175 ps by the layout estimate | `make synth SYN_TOPS=csh_gnss_small` |
| RTL lines and branches covered | 90 % each | 97.9 % of lines (1,886 of 1,927), 98.4 % of branches (2,057 of 2,090) | `make coverage` |
| Test plan cover points | every point hit | 18 of 18 hit | `make coverage` |
| Formal proofs | every proof passes | 27 tasks pass: 21 proofs by k-induction at the depths in `doc/formal.rst` and 6 cover tasks | `make formal` |
| Mutants (deliberate test bugs on copies of the RTL) | every row killed or proved, at most 2 waived | met: 43 rows, 33 killed, 9 proved equivalent (M005 among them), 1 surviving under its waiver (M023); M035 keeps its waiver because its outcome depends on the start state (killed in this run), so the table holds 2 waivers | `make mutants` |
| CI wall time on 8 cores | about 30 minutes | 17.5 minutes (1,050 s) on a clean clone with an empty HOME, the machine otherwise idle; the tests and mutants took 6,772 CPU seconds | `.ci/run` |
| CI wall time held to 2 cores | under 80 minutes | 60.7 minutes (3,639 s) on a clean clone with an empty HOME, every step passed, while a synthesis run used other cores for its first 8 minutes | `taskset -c 0,1 bash .ci/run` |
| Layout of every unit, routed, no DRC, no setup or hold violation at WC and BC, crossing bounds met, routed netlist equal to the RTL | every unit | missed: all 53 unit and sub-unit runs pass every check with the routed netlist proved equal, `acq_accum` and `loop_regs` included; the glue at the top of the lane, the loop engine, the search core and the acquisition engine, and the block's top, are in no run | `make pnr` |
| Small build's netlist: one top-level test, and every control output known after reset from unknown values | both pass | missed so far: `reset_known` passes (13 s); `main_short` in Verilator on the netlist has not yet finished a run (about 105 of the target's 120 minutes needed at the measured rate) | `make netlist` |

The acquisition and mitigation figures are long runs on the units (the search
core with the large build's 32 hypotheses and 4 FFT pipelines, and one
mitigation unit), as the requirements' verification paragraph asks. The
registers per lane and for the whole design are in `syn/README.rst`, with
the layout runs.

Verification runs: `make test` passes every unit test in both simulators and
every top-level test in the simulator. Every test of the design starts it
from a random state in both simulators (`model_codes` checks the model's
codes alone). The top-level tests of the small build compare every record
bit for bit with the reference model in `dv/top/model/`, and the acquisition
results also against a floating-point acquisition of the same samples. Line
and branch coverage comes from the Verilator runs of every unit test and of
`pps_event`, and the cover points from both simulators' runs of every test
(`doc/coverage.rst`). The mutant table (`dv/mutants.tsv`) and the formal
proofs (`doc/formal.rst`) run in CI.

## Known issues

- The layout covers the block only in part (`syn/README.rst`, Layout). `make
  pnr` lays out 53 runs, unit by unit and sub-unit by sub-unit, and every
  one passes every check, the crossing bounds at both corners and the
  equivalence of the routed netlist included. The glue at the top of the
  correlator lane, the loop engine, the search core and the acquisition
  engine, and the block's top, are in no run: none has a size parameter that
  brings it under 40,000 cells, and no run lays out a top with its children
  as abstracts. The proofs of `make formal-corr_lane` were not rerun on the
  split lane update path.
- The pointer bits of each band FIFO are bounded in skew through one
  launching edge and the clock skew that the layout reports, not by a direct
  skew check, and whether the layout's fast corner times the ports' driving
  cell with the fast library was not checked (`syn/README.rst`,
  Crossing bounds).
- `make netlist` has not passed. The small build's netlist leaves reset with
  every control output known from a start at unknown values (`reset_known`),
  but the shortened main path (`main_short`), now run in Verilator on the
  netlist, needs about 105 of the target's 120 minutes at the measured rate of
  170 to 200 core cycles a second, and no run has reached its end, so no
  record has been compared with the model on a netlist (`syn/README.rst`,
  Netlist checks).
- `make test-verilator` has not been run whole on the present tree: the full
  run takes several hours. 20 of the 56 top-level tests passed in it and none
  failed; the others have no Verilator result on this tree
  (`doc/coverage.rst`, Top-level tests in Verilator).
- Single 2,000-update jitter runs range from -1.92 to +1.36 dB around the
  formula, so several single runs miss the 1 dB target, while the pooled
  figure of six runs meets it (`make test-loop_accuracy`).
- A lane keeps the newer loop slews of a waiting slew sum in one part with the
  generation of its oldest record. A sum that waits across two one-step moves
  of the reseed generation, holding a slew 63 generations behind with newer
  ones, loses the newer ones with it (`doc/corr_lane.rst`). No test drives
  it, and no loop slew can be that old at the top level, where a loop slew
  reaches its lane within a round of its dump.
- A commit that loads a code word whose period at the largest slew step is
  below 255 samples must not apply while a code slew of the channel is still
  being applied, because the lane does not refuse it then (interface
  specification, Configuration banks and commits). No test drives that case.
- A synced channel compares only one-period dumps or dumps that do not start
  a bit or code cycle, so it misses a slip whose mismatches within one cycle
  never outnumber the matches by `LOSS` (for example bit edges that moved one
  period earlier). No test moves the bits by only a few periods, and none
  runs random data at 20 periods. `sync_verify` shows the loss at the first
  verification after the bit edges move by half a bit (`PERIODS` = K = 20
  on codes of 300 and 255 samples a period) or a secondary code with data
  moves by one period, and the sync found again.
- `effect_cycles` places a write one cycle before, in and one cycle after
  the cycle in which its unit reads it for the loop engine's `CTRL` (`SET`,
  `ENABLE`, `CODE_EN`, `CARR_MODE`), `AID`, `NOM` and coefficients, the dump
  manager's `INTCFG`, `SYNCCFG`, `SECCODE`, `PROMPT_EN` and `PROMPT_MASK`,
  and the lock unit's thresholds and `WINDOW_LOG2`; `mit_write_timing` and
  `acq_abort_sample` check the `AGC_CTRL`, `SWAP.ARM`, `ACQ_STATUS` and
  `ACQ_CAP_INDEX` slot rules. Not tested at the top: `CTRL`'s `COSTAS`,
  `BUMP_COUNT`, `LONG_SET` and `LONG_EN` (no record of that test's open-loop
  one-period channels shows them), a ring's `SIZE` (writable only while the
  ring is disabled), `RECENTRE`, `AGC_TARGET` and `LOCKOUT` while the block
  runs, an `AGC_CTRL` restart on band B, and the single cycle of state 7
  after an `ABORT`, which the register slave cannot sample before it ends
  (`make test-acq` checks it). Each trial runs one seed (`doc/test_plan.rst`,
  Register timing and presets).
- The correlator lane's unit test compares the `discarded`, `late_update`
  and `refused` events by count only. Their cycle is checked in `make
  test-chan_mgr` for `discarded` and `refused` alone.
- Three rules stated from the RTL have no test that reaches them: which
  records of a ring are still issued around a failing response (ring DMA
  chapter, Error responses), the fixed part of the search time for each
  snapshot length (acquisition chapter, Search timing, whose figures come
  from the search cycles that the search tests print), and the entry of a
  measurement epoch on the round of a disable now at an epoch pass.
- The stray snapshot sample of an `ABORT` in the cosine load cycle (design
  review row 47) never reaches a port, because the next capture start clears
  it, so `acq_abort_sample` finds it only through the block's assertion
  `CaptureOnlyWhenRunning`; `make test-acq` checks the capture's outputs.
- The AGC restart slot rules are checked through the band registers for
  band A alone (slots 5, 6 and 9 in `mit_write_timing`), and `LOCKOUTS` only with band A's AGC
  samples forced flagged, because band A never locks out (`make
  test-mitigation`, `make test-band_if`).
- A backward preset of the round index while a slew waits holds every later
  slew of that kind for as many rounds as the jump, so the specification
  allows a backward preset only while no slew waits (Preset of the round
  index).
- No top-level test reaches the loop engine's forward limit. It needs code
  periods below 255 samples, which the block refuses, so the interface
  specification's rule for a held forward cannot be reached by legal
  traffic. `queue_replace` replaces a record in the lock queue and in the
  integration-control queue, each with a disable now one pass after an epoch
  dump in a burst of all 28 channels. It, `full_load` and `update_delivery`
  print the model's counts.
- A loop-engine update cannot be made late at the top level without failing
  the engine's own assertion, so only host slews (`late_update`) and a lock
  record (`late_lock`) are forced late.
- The band interface delivers every sample seen in time only while every band
  clock period is longer than a core clock period, which the interface
  specification requires. The unit test sweeps band clocks of 1.01, 1.02,
  1.05 and 1.1 core cycles (`make test-band_if`, both simulators). A
  one-entry difference between the test's model and the RTL once seen at 1.02
  core cycles did not recur on the present RTL or on the RTL of that time
  with seeds 1 to 13, so its cause is unknown. The test's `REQUANT` boundary
  check finds no threshold set that tells its sample apart on some seeds (7
  and 11 of 1 to 13), a limit of its stimulus. No top-level test saturates
  `SLIP`.
- `reset_domains` compares every record across the resets of band A and band
  B, the band model taking each band reset at the round that the band
  interface chapter gives (Resets), but the cycle model of the band interface
  that other tests use has no band or core reset. The top and bottom
  recentring counts cannot be made to run apart at the top level.
- Check counts of a few top-level tests differ between the two simulators
  (for example `commit_epoch_late`, `band_phase`, `commit_disable`). The runs
  differ in the number of bus accesses and ring bursts, which the testbench's
  random bus and memory delays decide, and each simulator draws its own
  stream. Every comparison with the model matches in both.
- The top-level testbench decodes ring records with the design package's
  record types and checks only their sizes against the register header, so a
  field placed wrongly in both would go unseen.
- The acquisition clock gates are built from a latch and an AND cell, because
  the platform bars the kit's integrated clock gates in synthesis.
- The tests that fail and stay in the suite, each with its reason, are listed
  in `dv/known_failures.txt`.
