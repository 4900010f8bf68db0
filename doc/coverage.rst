Coverage
========

Line and branch coverage of the RTL is counted by Verilator, because the
simulator counts none. Every unit test runs under Verilator as part of
``make test``, and every top-level test under ``make test-verilator`` (or alone
with ``make test-<name> SIMULATOR=verilator``). Each is built with assertions,
timing, line coverage and user coverage, and writes ``coverage.dat`` into
``build/test/<name>/verilator/``.

``make coverage`` merges the data of every unit test and of the top-level tests
in ``COVERAGE_TOP_TESTS`` of the Makefile (the coverage set, at present
``pps_event`` alone) and checks it against the specification's goal of 90%
of the lines and 90% of the branches of ``rtl/``. It then checks the cover
points of the test plan over the Verilator runs of the coverage set and the
simulator runs of every test of ``make test``. It depends on the Verilator
results of the coverage set and on the simulator result of every test, because
it reads their logs. Every result target is remade on each make call, so
``make test coverage`` runs each test once and adds only the Verilator run of
``pps_event``, while a separate ``make coverage`` runs every test again.
``make ci`` makes all of these runs in its one graph, and its coverage step
then reads the finished results (``REUSE_RESULTS``).

The set holds one short top-level test, so the step adds one Verilator build
to the runs that ``make test`` makes anyway (``pps_event``). The unit tests alone reach the
goal with a wide margin, and no cover point needs a top-level Verilator run,
because every top-level test runs in the simulator.

Measurement
-----------

The merge takes these steps.

1. A census build of ``csh_gnss`` at its default parameters (the large build),
   run without a clock, adds every coverage point of the product at a count of
   zero, so code that no test builds still counts as missed.
2. ``verilator_coverage --write`` merges the census and the data of every
   test of the set that passed under Verilator.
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

The census is built with line coverage only, without ``--timing`` and with
every C++ file at ``-O0``, because it only constructs the model and writes its
points. The points it declares are those of the test builds' options. The
C++ that Verilator generates for ``csh_gnss`` with the test options
(``--timing``, ``--assert``, ``--coverage-user``, unique X values) and with
the census options declares the same 4,012 line and branch points of
``rtl/``, compared by file, line, column, module and kind. The C++ optimization
level does not change the points. A census built from nothing, without the
compiler cache, cost 234 s of CPU time to build and run
(``build/coverage/census/times``). A later run on an unchanged tree reuses its
objects and costs about a second. The census with the test options was not
timed.

The run fails when a test of the set has no passing Verilator run, the census
does not build, an exclusion is malformed or matches no point, the tool prints
no figure, either figure is below 90%, or a cover point fails its check.

Cover points
------------

The cover points are the labelled cover properties of ``dv/cover/*.sv`` and
``dv/top/csh_tb_cover.sv``, bound into the design by the testbench. The files
in ``dv/cover/`` bind to a unit (``csh_corr_lane``, ``csh_dump_sync`` and
``csh_chan_mgr``) and are listed in the unit tests that build it (``corr_lane``,
``chan_mgr``, ``chan_handoff`` and ``dump_mgr``, but not ``formal_sva``) and in
every top-level test. ``csh_tb_cover.sv`` binds to ``csh_gnss`` and is listed in the
top-level tests. The test plan's cover point table says what each one observes
and which tests hit it in each simulator.

Every cover property has an action block that counts its matches, and a
``final`` block of the cover module prints one line per point and instance at
the end of the run, in both simulators::

    cover: csh_cover_lane.LateStart 12 tb_corr_lane.u_dut.u_cover_lane

The fields are the module and label, the count and the instance. The counters
start at 0 by their declaration, because the cover modules are testbench code
and Verilator would otherwise start them from a random value.

Verilator 5.052 with ``--coverage-user`` also writes each cover property as a
point of type ``user`` whose page is ``v_user/`` and the module name and whose
``o`` key is the label, one point per instance, with the count of cycles in
which the property matched. A point is written at a count of 0 when it was
built and never matched, and is absent when its file was not in the build.
Covergroup bins are written as type ``covergroup`` keyed by the group and bin
names without the instance, so the points are cover properties only.

``scripts/coverage.py`` reads the labels from the cover files and takes the
union of two sources:

- the user points of the merged Verilator data of the coverage set, and
- the ``cover:`` lines of ``build/test/<name>/sim.log`` of every test of
  ``make test`` that passed in the simulator.

A point fails the run when it is absent from both sources, when its count
summed over both is 0, or when the test plan's table does not name it. A row
of the table without a cover property fails it too. A log of a passed test
fails the run when it lacks the line of a point whose cover file is in the
test's file list, or holds a ``cover:`` line that does not parse, and a test
without a simulator result fails it as well. A test that failed in the
simulator is left out with a note, because the test step reports it.
``build/coverage/cover_points.txt`` gives the Verilator and simulator counts of
every point and each run that hits it, as the test name and the simulator.

Verilator runs
--------------

``scripts/run_test.py`` builds each test with ``--timing``, ``--assert``,
``--coverage-line``, ``--coverage-user``, ``--x-initial unique`` and
``--x-assign unique``. The code that runs every cycle is compiled at ``-O1``
and the start-up code at ``-O0``, two compile jobs a test
(``VERILATOR_JOBS``). Generated functions are split at 1,000 statements
(``--output-split-cfuncs``), because the compiler's time grows faster than
the size of a function. The split took the build of ``pps_event`` from 204 to
159 CPU seconds, that of ``chan_mgr`` from 77 to 55 and that of ``corr_lane``
from 118 to 100, with the same log and the same coverage data (``make
test-NAME SIMULATOR=verilator``). The runs of ``chan_mgr`` and ``corr_lane``
took 253 and 26 CPU seconds against 264 and 22 before, on a machine shared
with other work and without ``ccache``. The tests in ``VERILATOR_O0_TESTS`` of the Makefile compile the
per-cycle code at ``-O0`` as well. Each of them runs for a few CPU seconds at
``-O1`` and about ten times as long at ``-O0``, which the shorter build more
than repays. For ``pps_event`` the build fell from 159 to 109 CPU seconds and
the run rose from 3 to 24. Extra Verilator options can be given in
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

A top-level build compiles the whole block together with its testbench, and
this cost is not shared between tests. Verilator's hierarchical build of
``csh_gnss`` is refused with ``--timing`` ("--lib-create with --timing and
delays"), because the block's concurrent assertions with ``|=>`` and ``##``
are scheduled as timed processes. A compiler cache cannot hit across tests
either, because every generated file includes the symbol table, which names
the testbench's classes. The cache does hit for Verilator's own runtime
objects, which every test compiles, and for a test rebuilt on an unchanged
tree. ``-fno-inline`` cuts a top-level build by about a quarter but slows the
run of ``main_path`` by more than 40%, and ``-O2`` on the per-cycle code made
the build of ``full_load`` 3.4 times as costly for a run only 5% shorter, so the
runner keeps Verilator's inlining and ``-O1`` for every test not listed for
``-O0``.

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

The line and branch figure comes from the Verilator runs of the 30 unit tests
and of ``pps_event``, and the cover points from those runs and from the
simulator runs of every test of ``make test``. ``make ci`` on a clean clone of
the present tree (``.ci/run``) measured these figures.

=====================================  ==========================  ==========================
Tests merged                           Lines                       Branches
=====================================  ==========================  ==========================
30 unit tests and ``pps_event``        97.7% (1,880 of 1,925)      98.3% (2,040 of 2,076)
=====================================  ==========================  ==========================

Every one of the 18 cover points was hit (``build/coverage/cover_points.txt``
names the runs). ``HandoffOntoBocSidePeak`` is hit only by the simulator run of
``acq_boc``, ``SegmentAtWrapFastCode`` and ``CommitInPreroll`` only by
``corners`` and ``PulseStraddlesEpochAtSwap`` only by ``mit_swap``, each in
the simulator. The step costs the census (about 230 CPU seconds) and the
Verilator run of ``pps_event`` (about 250) after ``make test``. The earlier set
of three top-level tests (``corners``, ``mit_swap`` and ``acq_boc``) cost about
3,170 CPU seconds and gave 97.9 % of the lines and 98.5 % of the branches on
an earlier tree, against 97.7 % and 98.4 % for the unit tests alone there.

With the earlier set on the earlier tree, the files with the most missed
points were these (``build/coverage/by_file.txt``).

======================  ===========  ===========
File                    Lines        Branches
======================  ===========  ===========
``csh_band_regs.sv``    28 of 33     33 of 36
``csh_mit_notch.sv``    52 of 55     65 of 68
``csh_acq_regs.sv``     43 of 47     39 of 40
``csh_dump_sync.sv``    44 of 46     95 of 98
``csh_ring_ptr.sv``     13 of 17     33 of 34
``csh_acq_handoff.sv``  39 of 40     30 of 32
``csh_dump_intctl.sv``  34 of 37     58 of 58
======================  ===========  ===========

Top-level tests in Verilator
----------------------------

``make test-verilator`` runs every top-level test under Verilator from a random
start state, through the same result targets as ``make coverage``. Each
top-level test builds for about 185 to 305 s and runs for 57 to 1,960 s on one
core. The whole run was started with ``make -k -j3 test-verilator`` on commit
419eede and stopped before it finished. At that point 20 of the 56 top-level
tests had passed, none had failed, and the other 36 had no result. The
results are those of ``build/test/<name>/verilator/result`` at seed 1.

=====================  ==============================  ==============================
Test                   Result under Verilator          Run seconds (build seconds)
=====================  ==============================  ==============================
``acq_abort_sample``   passed on 419eede               215 (281)
``acq_accuracy``       passed on 419eede               1,264 (279)
``acq_boc``            passed on 419eede               1,092 (295)
``acq_busy``           passed on 419eede               934 (304)
``acq_drift``          passed on 419eede               1,701 (201)
``acq_e6_full``        passed on 419eede               656 (188)
``acq_handoff``        passed on 419eede               785 (199)
``acq_reset``          passed on 419eede               509 (188)
``acq_ring``           passed on 419eede               1,142 (203)
``acq_secondary``      passed on 419eede               951 (190)
``agc_step``           passed on 419eede               426 (193)
``band_drift``         passed on 419eede               70 (205)
``band_phase``         passed on 419eede               58 (196)
``band_recentre``      passed on 419eede               371 (200)
``code_bound``         passed on 419eede               57 (200)
``code_ram_load``      passed on 419eede               840 (195)
``commit_disable``     passed on 419eede               211 (197)
``commit_epoch``       passed on 419eede               1,954 (185)
``commit_epoch_late``  passed on 419eede               1,865 (190)
``commit_latency``     passed on 419eede               791 (205)
``pps_event``          passed under ``make ci``        not timed here
others                 not run on 419eede
=====================  ==============================  ==============================

The tests not run on 419eede are ``commit_replace``, ``corners``, ``disable_cases``, ``effect_cycles``,
``full_load``, ``handoff_disable``, ``irq_and_regs``, ``isolation``,
``late_lock``, ``late_update``, ``loop_fll``, ``main_path``,
``memory_codes``, ``mit_band_reset``, ``mit_dme``, ``mit_step``,
``mit_swap``, ``mit_write_timing``, ``model_codes``, ``preset_running``,
``queue_replace``, ``random_mix``, ``reconfig``, ``reg_timing``,
``replace_commit``, ``reset_domains``, ``ring_errors``, ``ring_recovery``,
``short_code``, ``slew_mix``, ``slew_stale``, ``sync_bits``,
``sync_secondary``, ``sync_verify`` and ``update_delivery``. Some of them
passed under Verilator on earlier trees, before the lane's and the channel
manager's changes, but those results do not stand for the present tree.
