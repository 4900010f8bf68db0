Coverage
========

Line and branch coverage of the RTL is counted by Verilator, because the
simulator counts none. Every unit test runs under Verilator as part of
``make test``, and every top-level test under ``make test-verilator`` (or alone
with ``make test-<name> SIMULATOR=verilator``). Each is built with assertions,
timing, line coverage and user coverage, and writes ``coverage.dat`` into
``build/test/<name>/verilator/``.

``make coverage`` merges the data of every unit test and of the top-level tests
in ``COVERAGE_TOP_TESTS`` of the Makefile (the coverage set) and checks it
against the specification's goal of 90% of the lines and 90% of the branches of
``rtl/``, and against the cover points of the test plan. It depends on the
Verilator results of those tests. Every result target is remade on each make
call, so ``make test coverage`` runs the unit tests once and adds only the
top-level tests of the set, while a separate ``make coverage`` runs the unit
tests again. The set is chosen by measurement, as the cheapest tests that reach
the goal with a margin and hit every cover point that no unit test hits.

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
and which test of the set hits it.

Verilator 5.052 with ``--coverage-user`` writes a cover property as a point of
type ``user`` whose page is ``v_user/`` and the module name and whose ``o`` key
is the label, one point per instance, with the count of cycles in which the
property matched. A point is written at a count of 0 when it was built and never
matched, and is absent when its file was not in the build. Covergroup bins are
written as type ``covergroup`` keyed by the group and bin names without the
instance, so the points are cover properties only.

``scripts/coverage.py`` reads the labels from the cover files themselves. A
point fails the run when it is absent from the merged data, when its count
summed over all tests and instances is 0, or when the test plan's table does
not name it. ``build/coverage/cover_points.txt`` lists the count of every point
and every test of the set whose data hits it.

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
runner keeps Verilator's inlining and ``-O1``.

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

The figures below were taken on the present tree by ``scripts/coverage.py``
with the arguments of the ``coverage`` rule, after each test's result had been
made by its own result target (``build/test/<name>/verilator/result``, the
prerequisites of ``make coverage``), with the runner's options and a random
start state.

==========================================  ==========================  ==========================
Tests merged                                Lines                       Branches
==========================================  ==========================  ==========================
29 unit tests, ``corners``, ``mit_swap``,   97.9% (1,860 of 1,900)      98.5% (2,029 of 2,060)
``acq_boc``
==========================================  ==========================  ==========================

Both figures are over the goal of 90%, and every cover point is hit
(``build/coverage/cover_points.txt``, and the test plan's cover point table).
The unit tests alone reach 97.7% of the lines (1,856 of 1,900) and 98.4% of
the branches (2,027 of 2,060), so the top-level tests of the set are chosen by
the cover points that no unit test hits: ``SegmentAtWrapFastCode`` and
``CommitInPreroll`` (``corners``), ``PulseStraddlesEpochAtSwap``
(``mit_swap``) and ``HandoffOntoBocSidePeak`` (``acq_boc``), each the test
that the test plan gives for its case. ``irq_and_regs``, the cheapest
top-level run, adds two lines and one branch to the units and these tests, so
it is left out.

The coverage step after ``make test`` costs these CPU seconds, from the
``times`` files of the runs above and of the census. The runs shared a machine
that carried a load of 35 to 50 on eight cores, so their wall-clock times were
about three times their CPU times.

=====================  =====  =====  =====
Step                   Build  Run    Total
=====================  =====  =====  =====
Census                               234
``corners``            280    499    779
``mit_swap``           267    644    911
``acq_boc``            271    967    1,238
Merge and annotation                 5
All                                  3,167
=====================  =====  =====  =====

The top-level runs are independent, so on eight cores the step takes about as
long as its longest run, and on two cores about half its CPU time (26
minutes).

The files with the most missed points are these
(``build/coverage/by_file.txt``).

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
start state, through the same result targets as ``make coverage``. On the
present tree these targets were started one by one, the coverage set and
``irq_and_regs`` first and then the others in order of their simulator times,
shortest first, two to four at a time on the loaded machine, until the tree
was handed over. Every run that was started finished, 11 of the 55 tests. The
result of each test is given below, with the CPU seconds of its build and its
run. A test that was not run has no result on this tree, and none failed.

=====================  =======  ===================
Test                   Result   CPU s, build + run
=====================  =======  ===================
``acq_accuracy``       not run
``acq_boc``            passed   271 + 967
``acq_busy``           not run
``acq_drift``          not run
``acq_e6_full``        not run
``acq_handoff``        not run
``acq_isolation``      not run
``acq_reset``          not run
``acq_ring``           not run
``acq_secondary``      not run
``agc_step``           not run
``band_drift``         not run
``band_phase``         not run
``band_recentre``      not run
``code_ram_load``      not run
``commit_disable``     passed   279 + 222
``commit_epoch``       not run
``commit_epoch_late``  not run
``commit_latency``     not run
``commit_replace``     not run
``corners``            passed   280 + 499
``disable_cases``      passed   267 + 107
``full_load``          not run
``handoff_disable``    not run
``irq_and_regs``       passed   299 + 2
``isolation``          not run
``late_lock``          not run
``late_update``        not run
``loop_fll``           not run
``main_path``          not run
``memory_codes``       not run
``mit_band_reset``     not run
``mit_dme``            not run
``mit_isolation``      not run
``mit_step``           not run
``mit_swap``           passed   267 + 644
``model_codes``        not run
``pps_event``          passed   290 + 5
``preset_running``     not run
``random_mix``         not run
``reconfig``           not run
``reg_timing``         not run
``replace_commit``     passed   259 + 176
``reset_domains``      not run
``ring_errors``        not run
``ring_recovery``      passed   272 + 164
``short_code``         passed   270 + 49
``slew_mix``           not run
``slew_stale``         passed   300 + 23
``sync_bits``          not run
``sync_e6``            not run
``sync_loss``          not run
``sync_secondary``     not run
``sync_seg_wrap``      not run
``update_delivery``    not run
=====================  =======  ===================
