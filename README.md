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
make ci          # lint, test, elab and the deliberate test bugs (mutants)
make synth       # synthesis and timing of the large build and every unit (not in CI)
make formal      # formal proofs (not in CI)
make coverage    # every test in Verilator, then line and branch coverage (not in CI)
```

CI runs `.ci/run`, which installs what the tests use and runs `make venv`
and `make ci`. Which tool runs each step, and their versions, is in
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
| Core clock 572.88 MHz, ASAP7 slow corner, large build | met | met: +50.2 ps worst slack, no failing endpoint by netlist timing, +126 ps by the synthesis layout estimate | `make synth` |

The acquisition and mitigation figures are long runs on the units (the search
core with the large build's 32 hypotheses and 4 FFT pipelines, and one
mitigation unit), as the requirements' verification paragraph asks. The
registers per lane and for the whole design are in `syn/README.rst`.

Verification runs: `make test` passes every unit test in both simulators and
every top-level test in the simulator except `slew_stale`, which finds a
design fault and is listed in `dv/known_failures.txt`. Every test of the design starts it from a random
state in both simulators (`model_codes` checks the model's codes alone). The top-level tests of the small build compare every
record bit for bit with the reference model in `dv/top/model/`, and the
acquisition results also against a floating-point acquisition of the same
samples. The mutant table (`dv/mutants.tsv`, deliberate test bugs applied to
copies of the RTL) runs in CI (`doc/mutants.rst`). Every formal proof was
rerun on the present design and passes, each with a cover task that shows its
assumptions allow traffic (`make formal`, `doc/formal.rst`).

## Known issues

- Timing comes from synthesis alone: the whole large build meets 572.88 MHz
  at the slow corner by netlist timing and by the layout estimate
  (`make synth`), with the netlist built for 92 % of the period and timed
  against the full period. Place and route, hold timing, equivalence of
  netlists and the small build's synthesis have not been run
  (`syn/README.rst`).
- Top-level tests run in Verilator only under `make coverage`, outside CI,
  because each builds for about five minutes there and runs three to
  twenty times its simulator time. `make coverage` has not completed on the
  present tree. Its test runs were made on one tree whose RTL differs from the
  present one only in the two timing changes, each proved equivalent to the
  earlier RTL. Of the 49 top-level tests, 33 passed there from a random start
  state, 10 more (`acq_handoff`, `acq_isolation`, `acq_reset`, `acq_ring`,
  `acq_secondary`, `agc_step`, `band_recentre`, `code_ram_load`,
  `commit_latency` and `commit_replace`) passed on the RTL before both
  timing changes, and `band_drift`, `commit_disable`, `late_lock` and the
  present `commit_latency` passed on the present testbench. `sync_secondary`
  and `sync_seg_wrap` were stopped before their end and have no Verilator
  result on this tree, and `slew_stale` fails in both simulators (a design
  fault below). No run failed. Coverage merged from the runs of that tree is
  in `doc/coverage.rst`.
- Single 2,000-update jitter runs range from -1.92 to +1.36 dB around the
  formula, so several single runs miss the 1 dB target, while the pooled
  figure of six runs meets it (`make test-loop_accuracy`).
- A band that runs off by more than 32,767 samples leaves `SLIP` and
  `START_INDEX` wrong by a multiple of 65,536.
- Loss of synchronization is found only by the sign checks of dumps that do
  not start at position 0 of the bit or secondary code. With `PERIODS` equal
  to the code's length in periods (the 20 ms setting for 50 bit/s data) every
  checked dump starts there, so sync is then given up only by a commit or a
  disable.
- Design fault: a lane keeps one generation and one host bit for a waiting
  slew sum. A host slew that joins a waiting loop slew of an older generation
  is discarded with it, and a loop slew of an older generation that arrives
  while a host slew waits is applied with it. The interface specification
  (Updates) keeps every host slew and discards every such loop record.
  `slew_stale` finds both and fails in both simulators; holding host and loop
  sums apart in each slot would remove both (`doc/corr_lane.rst`).
- The specification gives the delivery of loop, lock and integration-control
  records to their lanes in cycles (Delivery of update records), but the
  reference model does not follow it yet: it takes a loop record as waiting
  from its dump round. Tests keep host slews and commits 40 or more rounds
  from the delivery window. The worst stall of the loop engine's input queue
  under a burst of dumps has not been bounded, so the 442-cycle bound of an
  integration-control record assumes none.
- With one-period integrations on codes under about 230 samples, every loop
  and lock record is replaced by the next before it applies, so such loops
  never update. The specification does not say so.
- A loop-engine update cannot be made late at the top level without failing
  the engine's own assertion, so only host slews (`late_update`) and a lock
  record (`late_lock`) are forced late.
- In the band interface, a late head seen in slot 13 is discarded at the next
  round start without the entry behind it being looked at, so an on-time
  sample can be lost with a band clock far from 14 core cycles, and a missing
  sample whose next entry first appears in a round start cycle is counted as
  an underflow (`doc/band_if.rst`). Recentring is tested at the top level by
  `band_recentre` and `band_drift`, but the top and bottom counts cannot be
  made to run apart there.
- The specification does not give the cycle in which a register request
  reaches a unit other than the channel manager, nor the cycle whose value a
  read of a global register returns, nor whether a preset of the round index
  is allowed while channels run (`slew_stale` uses one).
- The acquisition record has no room for the second peak's Doppler bin.
- The acquisition clock gates are built from a latch and an AND cell, because
  the platform bars the kit's integrated clock gates in synthesis.
- The tests that fail and stay in the suite, each with its reason, are listed
  in `dv/known_failures.txt`.
