Coverage
========

Line and branch coverage of the RTL is counted by Verilator, because the
simulator counts none. Every unit test runs under Verilator as part of
``make test``, and every top-level test under ``make coverage`` (or alone with
``make test-<name> SIMULATOR=verilator``). Each is built with
assertions, timing, line coverage and user coverage, and writes
``coverage.dat`` into ``build/test/<name>/verilator/``. ``make coverage`` runs
every test under Verilator and then ``scripts/coverage.py``, which merges the
data and checks it against the specification's goal of 90% of the lines and
90% of the branches of ``rtl/``.

Measurement
-----------

The merge takes these steps.

1. A census build of ``csh_gnss`` at its default parameters (the large build),
   run without a clock, adds every coverage point of the product at a count of
   zero, so code that no test builds still counts as missed.
2. ``verilator_coverage --write`` merges the census and the data of every
   test that passed under Verilator.
3. Points outside ``rtl/``, points of the kit macro models in
   ``rtl/prim/models/`` and points inside the ranges of
   ``dv/coverage_exclusions.txt`` are removed. The hierarchy key of each
   point and the parameter suffix of its module name (``csh_corr_lane__L1``)
   are dropped, so that a point counts once over all instances, parameter
   sets and tests. Without the second step the large build's copies in the
   census could never be covered by the top-level tests, which run the small
   build.
4. ``verilator_coverage --annotate`` counts the line and branch points and
   writes the annotated sources to ``build/coverage/annotated``. Its summary
   is kept in ``build/coverage/summary.txt``, and the points hit and missed
   in each file in ``build/coverage/by_file.txt``. With ``TEST_OUT`` set, the
   test results are read from there and ``coverage`` is written beside it.

Verilator's line points are statement blocks, case items and if or else arms
without a branch pair. Its branch points are both arms of an if/else and of a
conditional operator. A block that calls ``$error`` or ``$fatal`` is not a
point, and concurrent assertions make none.

The run fails when a test has no passing Verilator run, the census does not
build, an exclusion is malformed or matches no point, the tool prints no
figure, or either figure is below 90%.

Verilator runs
--------------

``scripts/run_test.py`` builds each test with ``--timing``, ``--assert``,
``--coverage-line``, ``--coverage-user``, ``--x-initial unique`` and
``--x-assign unique``. The code that runs every cycle is compiled at ``-O1``
and the start-up code at ``-O0``, two compile jobs a test
(``VERILATOR_JOBS``). Extra Verilator options can be given in
``VERILATOR_FLAGS``. Where ``ccache`` is installed, the C++ is compiled
through a cache in ``build/ccache``. The runner writes the wall-clock and CPU
seconds of the build and of the run to ``times`` in the test's Verilator
folder.

``--x-assign unique`` is kept. The RTL assigns no ``'x`` of its own, so the
option acts where Verilator itself makes an unknown value, such as a read past
the end of an array, and gives each seed its own value there. A design that
depends on such a value then fails on some seed, where a fixed value would
hide the fault. Its cost is small: Verilator's random number generator took
0.02% of the samples of a profile of ``main_path``.

The wall-clock limit of a run is only a guard against a hang, because the
cycle watchdog of every testbench ends a stuck test. It is 1,800 s, and
14,400 s for a top-level test under Verilator (``TEST_WALL_LIMIT`` sets
both).

The times below are CPU seconds from the ``times`` files of
``make test-<name> SIMULATOR=verilator`` and from ``time`` around
``make test-<name>`` for the simulator, which compiles and runs in one step.
They were taken while the machine carried a load of 40 to 55 on eight cores,
so wall-clock times were three to six times longer than the CPU times.

===============  ===============  =============  =================
Test             Verilator build  Verilator run  Simulator, in all
===============  ===============  =============  =================
``full_load``    212              257            76
``main_path``    191              544            90
``random_mix``   217              426            not measured
``late_update``  221              204            not measured
===============  ===============  =============  =================

The Verilator run alone takes 3.4 (``full_load``) to 6.0 (``main_path``) times
the simulator's CPU time, and 6.2 to 8.1 times with its build, so the
top-level tests stay out of ``make test``. A top-level build costs 190 to
260 s of CPU time whatever the test, about two minutes of wall-clock time on
an idle machine. Of the run, a profile of
``main_path`` puts about three quarters in the block's own logic, spread
over every unit with no single hot spot (the lanes 15%, the idle acquisition
engine 13%, the RAM macro models 13%, the loop engine 12%), 11% in
Verilator's scheduler and assertion checks, and 6% in the testbench's
classes. ``-fno-inline`` cuts the build by about a quarter but slows the run
of ``main_path`` by more than 40%, so the runner keeps Verilator's inlining.
``-O2`` on the per-cycle code made the build of ``full_load`` 3.4 times as
costly (728 s of CPU) for a run only 5% shorter (244 s), so it stays at
``-O1``. Threads were not tried, because every core of the machine was
already busy with other runs.

A top-level build compiles the whole block together with its testbench, and
this cost is not shared between tests. Verilator's hierarchical build of
``csh_gnss`` is refused with ``--timing`` ("--lib-create with --timing and
delays"), because the block's concurrent assertions with ``|=>`` and ``##``
are scheduled as timed processes. A compiler cache cannot hit across tests
either, because every generated file includes the symbol table, which names
the testbench's classes. The cache does hit for Verilator's own runtime
objects, which every test compiles, and for a test rebuilt on an unchanged
tree.

Exclusions
----------

Each line of ``dv/coverage_exclusions.txt`` gives a file, a line range and the
reason no test can reach the code.

==============================  ============================================================
Range                           Reason
==============================  ============================================================
csh_ram_sp.sv lines 20-95       Tiling functions called only for localparams, so they run at
                                elaboration and never in simulation
csh_ram_1r1w.sv lines 21-80     The same functions of the 1R1W wrapper
==============================  ============================================================

Results
-------

``make coverage`` has not completed on the present tree. Its test runs were
made as the result targets of ``make coverage``, with the runner's own
options and a random start state, in two clones of one commit whose RTL
differs from the present one only in the code generator's first stage and
the acquisition sequencer's decodes, each proved equivalent to the earlier
RTL by an equivalence check. The top-level tests added since then
(``band_drift``, ``commit_disable``, ``late_lock`` and ``slew_stale``) were not
in those clones. The runs were stopped when the tree was handed over, and
``scripts/coverage.py``, the last step of ``make coverage``, merged the tests
that had passed by then, with the source paths of the second clone's data
rewritten to those of the first.

======================  ==========================  ==========================
Tests merged            Lines                       Branches
======================  ==========================  ==========================
62 of 74                98.3% (1,846 of 1,877)      98.7% (1,973 of 1,998)
======================  ==========================  ==========================

Both figures are over the goal of 90%. The merged tests are every unit test
and 33 of the 45 top-level tests of that commit. ``acq_handoff`` and
``acq_isolation`` were stopped while they built, ``sync_secondary`` and
``sync_seg_wrap`` while they ran, and ``acq_reset``, ``acq_ring``,
``acq_secondary``, ``agc_step``, ``band_recentre``, ``code_ram_load``,
``commit_latency`` and ``commit_replace`` had not started. No run failed.
The ten of these twelve that are not ``sync_*`` tests passed in Verilator on
the RTL before both timing changes, and ``commit_latency`` with its present
testbench, but their data is not in this merge. The longest runs were
``sync_bits`` (5,706 s), ``sync_e6`` (4,206 s), ``commit_epoch`` (4,184 s) and
``sync_loss`` (3,480 s) of wall-clock time, on a machine loaded with 10 to 25
jobs on eight cores.

Later runs, not in this merge, completed the two ``sync_*`` tests on the RTL
of that commit with its two equivalent timing changes: ``sync_secondary``
passed in Verilator in 3,652 s and ``sync_seg_wrap`` in 2,162 s. Since then
the correlator lane, the band interface, the loop engine and the channel
manager have changed, and of the top-level tests only those named in the
README's known issues have run in Verilator on the changed RTL, each passing.

Every merged run passed. ``ring_dma`` had stopped on ``HoldRisesAfterAdmit``
of ``csh_ring_meas`` in a build with ``-fno-inline`` (349,453 ns, seed 1). The
cause was in the testbench. Its test sequence cleared the epoch enable with a
blocking write at a rising edge, and that setting reaches ``round_i`` without a
register, so the assertion and the flops of the block sampled different epoch
rounds, in an order that depends on how Verilator schedules processes. The
testbench now changes its settings only at falling edges, takes them into its
stimulus processes through a rising-edge register and draws each process's
random values from a stream of its own. The test passes in the simulator and
in both Verilator builds with seeds 1, 2 and 3.

The files with the most missed points are these
(``build/coverage/by_file.txt``).

======================  ===========  ===========
File                    Lines        Branches
======================  ===========  ===========
``csh_mit_notch.sv``    52 of 55     65 of 68
``csh_acq_regs.sv``     43 of 47     39 of 40
``csh_ring_ptr.sv``     13 of 17     33 of 34
``csh_dump_sync.sv``    44 of 46     96 of 98
``csh_dump_intctl.sv``  34 of 37     58 of 58
``csh_lock_detect.sv``  13 of 14     18 of 20
``csh_lock_eval.sv``    25 of 28     28 of 28
======================  ===========  ===========
