# csh_gnss

csh_gnss is the baseband of a multi-constellation, triple-band GNSS receiver for
the navigation SoC of an avionics receiver. It takes 8-bit complex samples from
up to three RF bands, correlates them in time-multiplexed correlator lanes with
closed-loop hardware tracking, and writes measurement records and prompt dumps
into rings in system memory. It is written in SystemVerilog for ASAP7 with a
572.88 MHz core clock (14 times the 40.92 Msps sample rate).

| Build | Bands | Lanes | Channels | Parameter |
|---|---|---|---|---|
| large | A, B, C | 6 | 84 | `LargeBuild = 1` |
| small | A, B | 2 | 28 | `LargeBuild = 0` |

```
 band_clk/I/Q[b] ──► band_if[b] ──┐ round samples (3-bit I/Q, valid, blanked)
 band_agc_o[b]   ◄──  (FIFO, tag  │
                       alignment, ▼
                       stats, AGC) ┌──────────────────────────────┐
                                   │ corr_lane[l], 14 slots each  │◄── commits ── chan_mgr ◄─┐
 timebase ── round, epochs ──────► │  NCOs, code_gen, 5 complex   │◄── updates ── update_arb │
   pps_o, event_mark_i             │  correlators, dump and       │        ▲   ▲   ▲         │
                                   │  measurement buffers         │        │   │   │         │
                                   └──────┬──────────────┬────────┘        │   │   │         │
                                          │ dumps        │ entries         │   │   │         │
                                          ▼              │        loop_engine  │   │         │
                                       dump_mgr ─────────┼───────► lock_cn0 ───┘   │         │
                                          │  prompts     │        integration ctl ─┘         │
                                          ▼              ▼                                   │
                      m_axi_* ◄─────── ring_dma (measurement, prompt, acquisition rings)     │
                      s_axil_* ──────► host_if (registers, interrupts) ──────────────────────┘
                      irq_o    ◄───────┘
```

## Features

- One round of 14 core cycles per sample; every band delivers one sample to
  every round, kept on its own round through missing, dropped and late samples
  by a per-sample tag, with re-centring only when a band really runs off and
  the shift counted.
- Per-band asynchronous FIFO, power statistics, 3-bit requantizer and a
  host-written AGC word carried into the band clock domain.
- 48-bit round counter, measurement epochs, 1PPS output and event-mark
  timestamps.
- Correlator lanes of 14 slots: 32-bit carrier and code NCOs, carrier wipeoff
  from a 64-entry table, VE/E/P/L/VL complex correlators, 32-bit accumulators
  for 20 ms.
- Code generator: two programmable Fibonacci or Galois LFSRs of up to 25
  stages, truncation, a second segment with its own initial states, secondary
  codes of up to 128 bits, BOC(1,1), a three-chip window tagged by
  configuration bank, taps up to one chip either side of the prompt.
- Atomic commits through two configuration banks per channel, applied at the
  channel's next code epoch, with an 8-bit generation in every record; late
  starts and immediate disables; host code and carrier slews through the NCOs.
- Dump manager: round-robin collection, integration control from 1 to 20 code
  periods at a programmable phase, prompt records that never back-pressure
  tracking.
- Tracking-loop engine shared by all channels: CORDIC PLL and Costas
  discriminators, cross-product FLL, normalized early-minus-late DLL with a
  pipelined reciprocal, bump-jump, third-order PLL, FLL-assisted PLL and
  carrier-aided DLL, four coefficient sets per channel, results applied at
  the dump sample plus 256.
- Lock and C/N0 estimation in fixed point, with lock-change interrupts.
- AXI4-Lite register slave with DECERR and SLVERR, interrupt controller with
  five level outputs, AXI4 ring master with 4 KiB- and ring-end-safe bursts,
  several writes outstanding and per-ring error stop.

Not built yet: the acquisition engine (the acquisition ring exists but has no
source), interference mitigation for bands B and C (those bands pass through
the band A requantizer), memory codes from lane SRAM (a bank that selects
them runs as an LFSR code), the AGC loop (the AGC word is written by software),
secondary-code and bit synchronization (the `sync` lock flag reads 0) and the
code RAM windows (DECERR). Their rules are in `doc/acquisition.rst` and
`doc/mitigation.rst`.

## Use

```
make venv        # Python packages for the test generators, pinned
make lint        # Verilator -Wall and slang on both builds
make test        # unit and top-level tests in the simulator
make elab        # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make ci          # lint, test, elab and the deliberate test bugs (mutants)
make synth       # synthesis and timing of the large build and every unit (not in CI)
make formal      # formal proofs (not in CI)
make coverage    # line and branch coverage (not in CI)
```

CI runs `.ci/run`, which installs what the tests use and runs `make venv`
and `make ci`. Which tool runs each step, and their versions, is in
`tools/README.rst`. The specification is `doc/interface.rst`, with one chapter
per unit in `doc/`, and `sw/csh_gnss_regs.h` is the register header.

## Measured results

Figures from the commit that carries this README. Each names the make target
that measured it. Targets are the requirements' figures.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Commit to a 1 ms code applies within | 1 ms + 100 cycles (572,980 cycles) | 572,898 cycles worst, eight commits back to back | `make test-commit_latency` |
| Same, first commit 6 cycles before its epoch | 572,980 cycles | 572,886 cycles worst | `make test-reconfig` |
| PLL jitter against the thermal-noise formula, 35 / 45 dB-Hz | within 1 dB | +0.23 / -0.72 dB over six pooled runs of 2,000 updates (single runs -1.92 to +1.36 dB) | `make test-loop_accuracy` |
| DLL jitter against the thermal-noise formula, 35 / 45 dB-Hz | within 1 dB | -0.94 / -0.21 dB over six pooled runs of 2,000 updates | `make test-loop_accuracy` |
| Cycle slips in 1,000 bandwidth switches at 40 dB-Hz | at most 2 | 0 | `make test-loop_accuracy` |
| Loop updates when 84 channels dump in one round | all within 256 rounds | worst margin 218 rounds beyond the 16-round reserve | `make test-loop_engine` |
| Dump collection, 84 dumps ready at once | 84 cycles | 84 cycles | `make test-dump_mgr` |
| C/N0 bias, 30 to 50 dB-Hz, 1 ms dumps, 32-dump windows | none given | -0.14 to +0.22 dB | `make test-lock_cn0` |
| Core clock 572.88 MHz, ASAP7 slow corner, large build | met | -79.9 ps on 192 endpoints by netlist timing, met by 88 ps by the synthesis layout estimate | `make synth` |
| Acquisition search time and detection | under 2.0 M cycles, 90 % at 39 dB-Hz, under 2 % false | not measured, the engine is not built | none |
| Mitigation loss, blanking / hybrid | under 1.0 / 1.5 dB | not measured, mitigation is not built | none |

Verification runs: `make test` passes 35 tests (unit tests of every unit and
the primitives, and 16 top-level tests of the small build compared bit for bit
with the reference model in `dv/top/model/`). `make formal` passes all 20
proofs (`doc/formal.rst`). `make mutants` kills, proves equivalent or waives
(two waivers) all 30 deliberate test bugs (`doc/mutants.rst`).
`make coverage` fails, see below.

## Known issues

- The whole design misses 572.88 MHz by 79.9 ps on 192 endpoints by
  netlist timing after two rounds of fixes in the RTL (`make synth`). The
  layout estimate meets it, and every unit but the band interface meets it on
  its own. The paths are listed in `syn/README.rst`. Place and route, hold
  timing, equivalence of netlists and the small build's synthesis have not
  been run.
- Single 2,000-update jitter runs scatter by about ±1.9 dB around the formula,
  so several single runs miss the 1 dB target, while the pooled figure of six
  runs meets it (`make test-loop_accuracy`).
- C/N0 spread at 30 dB-Hz with 32-dump windows is 2.18 dB, over the 1.5 dB
  limit the lock test set for itself (`make test-lock_cn0` reports it as a
  known issue; the requirements give no figure).
- `make coverage` fails. At its last run 19 of the 32 tests then in the tree
  did not build or did not pass under Verilator (mostly the top-level
  testbench's handling of interface arrays), and over the 13 that ran, `rtl/`
  reached 83.8 % of lines and 94.8 % of branches, under the 90 % goal
  (`doc/coverage.rst`). It has not been rerun since.
- Not built: acquisition, mitigation, memory codes, the AGC loop, secondary and
  bit synchronization, and the code RAM windows. Their targets are not
  measured.
- Isolation of one channel from another's reconfiguration is shown for codes
  of 24 samples or more per period. Shorter codes can see their
  integration-control records delayed by other channels' traffic
  (`doc/dump_mgr.rst`).
- A change of integration length by the dump manager does not switch the loop
  engine's coefficient set, so software must pick the set for the length.
- Reads of arrays of 14, 28 or 84 entries can index past their end according
  to synthesis (assertions hold the indices in range in simulation), so an
  equivalence check of netlists would see arbitrary values there.
- A band that runs off by more than 32,767 samples leaves `SLIP` and
  `START_INDEX` wrong by a multiple of 65,536.
- The top-level model accepts a commit taken anywhere within about 32 cycles
  of a decision point, and does not model late updates or band re-centring
  (tests check the late counters are zero instead). See `dv/top/README.rst`.
