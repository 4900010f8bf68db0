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
   ``dv/coverage_exclusions.txt`` are removed, and the hierarchy key of each
   point is dropped, so that a point counts once over all instances and tests.
4. ``verilator_coverage --annotate`` counts the line and branch points and
   writes the annotated sources to ``build/coverage/annotated``. Its summary
   is kept in ``build/coverage/summary.txt``.

Verilator's line points are statement blocks, case items and if or else arms
without a branch pair. Its branch points are both arms of an if/else and of a
conditional operator. A block that calls ``$error`` or ``$fatal`` is not a
point, and concurrent assertions make none.

The run fails when a test has no passing Verilator run, the census does not
build, an exclusion is malformed or matches no point, the tool prints no
figure, or either figure is below 90%.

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

No complete run of ``make coverage`` has been made on the present tree. The
design and its testbenches were changing while the run was attempted, and the
figures will be entered here from the first run that completes.
