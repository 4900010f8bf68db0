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
to the runs that ``make test`` makes anyway. ``irq_and_regs`` would be cheaper,
but it fails in both simulators on the present tree (a read of the unused
offset 0x8020 answers 0 where the testbench expects 2), so ``pps_event`` is used. The unit tests alone reach the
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

The line and branch figure comes from the Verilator runs of the 29 unit tests
and of ``pps_event``. The cover points come from those runs and from the
simulator runs of every test of ``make test``.

With the earlier coverage set (``corners``, ``mit_swap`` and ``acq_boc``),
``make coverage`` measured these figures on an earlier tree, before the cover
counters were added. The unit tests alone gave the second row, so any set that
holds every unit test reaches at least those figures.

==========================================  ==========================  ==========================
Tests merged                                Lines                       Branches
==========================================  ==========================  ==========================
29 unit tests, ``corners``, ``mit_swap``,   97.9% (1,860 of 1,900)      98.5% (2,029 of 2,060)
``acq_boc``
29 unit tests                               97.7% (1,856 of 1,900)      98.4% (2,027 of 2,060)
==========================================  ==========================  ==========================

``make coverage`` with ``pps_event`` as the set has not yet completed on the
present tree, so its figure is not given here. The runs listed below were made
on the present tree, each by its own result target.

==================  =========  =========================================================
Test                Simulator  Result
==================  =========  =========================================================
``corr_lane``       both       Passed. The counts printed in the Verilator log equal
                               its user points, and differ from the simulator's in
                               ``LateUpdate`` and ``RecordDiscarded`` only, because the
                               random start state is drawn per simulator
``corners``         simulator  Passed, with ``SegmentAtWrapFastCode`` hit 24 times and
                               ``CommitInPreroll`` 3 times
``chan_handoff``    simulator  Passed
``chan_mgr``        both       Passed
``dump_mgr``        simulator  Passed
``mit_swap``        simulator  Passed, with ``PulseStraddlesEpochAtSwap`` hit 28 times
``acq``             Verilator  Passed
``acq_detect``      Verilator  Passed
``pps_event``       Verilator  Passed, in 292 CPU seconds of build and run
``pps_event``       simulator  Passed, and hits no cover point
``irq_and_regs``    both       Failed in both, as on the tree before the cover counters
                               (a read of offset 0x8020 answers 0, expected 2)
``acq_boc``         simulator  Reported an acquisition record that no search explains,
                               then restarted after an internal out-of-memory fault of
                               the simulator and was stopped by hand
==================  =========  =========================================================

Over these runs every cover point but ``HandoffOntoBocSidePeak`` was hit,
which only ``acq_boc`` hits. The coverage step after ``make test`` now adds the
census and the Verilator run of ``pps_event`` to the runs of ``make test``.
On the present tree the census cost 228 CPU seconds when built from nothing
and 1.1 s on an unchanged tree, and ``pps_event`` cost 292, so the step costs
about 520 CPU seconds after ``make test``. The earlier set cost
3,167 CPU seconds in all.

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
start state, through the same result targets as ``make coverage``. On an
earlier tree, before the cover counters were added, these targets were started
one by one, the coverage set of the time and ``irq_and_regs`` first and then the others in order of their simulator times,
shortest first, two to four at a time on the loaded machine, until the tree
was handed over. Every run that was started finished, 11 of the 55 tests. The
result of each test is given below, with the CPU seconds of its build and its
run. A test that was not run had no result on that tree, and none failed. On
the present tree ``irq_and_regs`` fails under Verilator (218 + 1) as it does in
the simulator, and the other Verilator runs made are given under Results.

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
