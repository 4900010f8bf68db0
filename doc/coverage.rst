Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator used by ``make test`` counts none. ``make coverage`` builds every
unit and top-level test under Verilator 5.052, runs each on its own seed,
merges the results with ``verilator_coverage`` and checks them against the
specification's goal of 90% of the lines and 90% of the branches of ``rtl/``.
The simulation models of the kit macros in ``rtl/prim/models`` are not counted.

Measurement
-----------

Each test is built with line coverage and user coverage (cover properties and
covergroups), toggle coverage off, assertions on and timing on. Its generators
run first, as in ``make test``. A test counts only when it builds, exits with
code 0, prints ``TEST PASSED`` and logs no ``%Error`` or ``%Fatal`` line.

Every variable starts at zero in a coverage run. Verilator can only randomize
the start state of the whole model, testbench included, and a flop whose
asynchronous reset is already low at time zero sees no reset edge there. It
keeps its random value until its first clock edge, where the assertions sample
it and fail. The random start state is exercised by ``make test``. Verilator's
random number stream also differs from the simulator's, so a seed gives other
stimulus in a coverage run than in ``make test``.

A census build holds every RTL file at its default parameters (the large build
of ``csh_gnss``) and runs no clock. It contributes every coverage point at a
count of zero, so code that no test builds, such as the third band, still
counts as uncovered.

Points are merged over instances and tests by source position. The figures
count the following Verilator point types:

========  ==========================================================  ===================================
Figure    Verilator points                                            Counted as hit when
========  ==========================================================  ===================================
Lines     type ``line``: statement blocks, case items, and if, else   every line point that spans the
          or elsif arms that have no branch pair                      source line was hit at least once
Branches  type ``branch``: both arms of an if/else, and both arms of  the arm was taken at least once
          a conditional operator
========  ==========================================================  ===================================

Case items are line points in Verilator, so they enter the line figure and
not the branch figure. Verilator leaves out a block that calls ``$stop``,
``$error`` or ``$fatal``, so the failure arm of an immediate check is never a
point. Concurrent assertions create no line points. Cover properties are user
points and are listed separately.

The run fails when a test does not build or pass, the census does not build,
a line of coverage data cannot be parsed, an exclusion is malformed or
matches no point, or either total is below 90%. The summary is written to
``build/coverage/summary.txt`` and the annotated sources to
``build/coverage/annotated``.

Exclusions
----------

Exclusions are listed in ``dv/coverage_exclusions.txt`` as a file, a line range
and a reason.

==============================  ============================================================
Range                           Reason
==============================  ============================================================
csh_ram_sp.sv lines 20-95       Tiling functions called only for localparams, so they run at
                                elaboration and never in simulation
csh_ram_1r1w.sv lines 21-80     The same functions of the 1R1W wrapper
==============================  ============================================================

Results
-------

The figures below were measured by ``make coverage`` on a clean clone of the
repository, before the two exclusions above were added. Of 32 tests, 13 built
and passed under Verilator and count. The other 19 are listed under known
issues and are left out of the figures, so the run failed.

===========  =========  ======  =========  ========
Unit         Lines      Line %  Branches   Branch %
===========  =========  ======  =========  ========
band_if      120/120    100.0   101/104    97.1
chan_mgr     105/128    82.0    65/74      87.8
code_gen     89/89      100.0   38/40      95.0
corr_lane    490/493    99.4    172/172    100.0
dump_mgr     152/162    93.8    115/116    99.1
rec_fifo     11/11      100.0   16/16      100.0
lock_cn0     193/420    46.0    104/132    78.8
loop_engine  318/360    88.3    100/110    90.9
ring_dma     152/154    98.7    131/132    99.2
host_if      117/118    99.2    78/78      100.0
timebase     77/77      100.0   107/108    99.1
update_arb   18/18      100.0   14/14      100.0
top          1/1        100.0   0/0        100.0
prim         73/135     54.1    55/60      91.7
total        1916/2286  83.8    1096/1156  94.8
===========  =========  ======  =========  ========

The line total is below the goal. Every cover property in the RTL was hit
except ``ChannelBlocked`` and ``CreditBlocked`` of the loop engine, whose own
test does not pass under Verilator. No test plan listing cover points exists
yet, so the RTL's cover properties are the only cover points checked.

Known issues
------------

==========================  ==============================================================
Tests                       Reason
==========================  ==============================================================
commit_epoch, isolation,    Do not build. The testbench passes an array of interface
reconfig, random_mix,       handles to the environment's constructor, which under
full_load                   Verilator takes a band count instead.
commit_latency,             Do not build. The constructor of ``csh_tb_env2_pkg`` passes
disable_cases,              the array of interface handles to the base constructor in the
irq_and_regs,               same way.
replace_commit,
reset_domains, ring_recovery
ring_errors                 Does not build. Verilator does not take an element of the
                            harness's interface array (``u_harness.band_io[0]``) as a
                            virtual interface.
loop_accuracy               Does not build. Verilator does not know the ``%+`` format of
                            ``$display``.
chan_mgr                    Fails the check "COMMIT with only byte 0 strobed" with any
                            start state and seed.
loop_engine                 Fails the check "six slews from side peaks" (the model saw 4).
lock_cn0                    Fails "noise only: 1 channels without lock flags" on seed 1,
                            which draws other noise in Verilator. Seed 7 passes.
==========================  ==============================================================

The run took 17.5 minutes of wall time and 34 CPU minutes on 8 cores that
other jobs were also loading. The main-path test alone runs for about four
minutes after a build of about two.

Not covered
-----------

Most of the uncovered code belongs to the units whose own tests do not run.

* ``csh_lock_cn0`` and its log2 table: most table entries, the zero-noise
  path, misaligned register offsets and the statistics clear. Running the unit
  test would cover much of it, and a sweep of the power ratio over the whole
  table range would cover the rest.
* ``csh_chan_mgr``: register accesses with a channel number out of range or a
  misaligned address. The unit test covers them once it passes.
* ``csh_loop_regs`` and ``csh_loop_engine``: writes to the global page, the
  status read, the bump-jump step limit, negative saturation in
  ``csh_loop_add48`` and the clamp of ``csh_recip``. The loop engine test
  drives most of these.
* ``csh_dump_mgr``: the residue table function, which runs only at
  elaboration. It is not excluded yet because the unit is being split into
  several files.
* Defaults of full case statements (``csh_host_if``, ``csh_ring_burst``,
  ``csh_lane_carrier_table``). They can be excluded only where an assertion
  shows the state is always legal.
