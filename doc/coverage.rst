Line and branch coverage
========================

We measure line and branch coverage by running the ci suite under Verilator
with the same cocotb testbenches that run on the simulator. ``make
coverage`` runs ``dv/sim/coverage.py``. It runs every test directory of the
suite, with all its seeds, through ``dv/sim/run_verilator.sh``, merges the
coverage files and prints the figures of every file under ``rtl/`` and the
totals, then the cover points of the test plan. The run fails when a model
does not build, a test fails, no coverage data appears, the total line or
branch coverage is below 90%, or a cover point fails as described below.
Test directories named on the command line (``dv/sim/coverage.py
unit/menu``) run alone, as a quick check of their models. Such a run fails
on the totals and the cover points, which need the whole suite.

Test directories with the same toplevel and file list share one Verilator
model. A ``test.cfg`` may hold ``verilator = no`` with a reason in
``verilator_reason``, and such a directory is listed in the output and not
run. No directory does so at present.

A model makes public only the signals that its tests read, so that
Verilator can optimize the rest. These are the ports of the toplevel (the
names ending in ``_i``, ``_ni`` and ``_o``), written by
``run_verilator.sh`` into the build folder, and for the top-level harness
the signals listed in ``dv/sim/verilator_public.vlt``: its per-lane streams,
its ports without those suffixes and the ports of ``vy_l1t_top`` below it.
A testbench that reads an internal signal must add it there. The genvar of
``g_lane`` must stay private, because cocotb takes a generate block with a
public name of its own for a plain scope and can no longer index the lanes.
The package parameters are public too. A package with nothing public is
dropped, and with it the coverage points of its functions that no logic
calls, so the totals would count fewer points than before. With these
settings every one of the 14 models declares the same line, branch and
cover points as with every signal public, and the runs of ``unit/menu`` and
``unit/jet_out`` give the same figures for every file and the same cover
points.

All models are built side by side in one pool of ``JOBS`` slots. Every model
is verilated in one slot, the model with the most runs first. Once
a model is verilated, its precompiled headers, then each of its C++ files,
then its link join the pool as tasks of one slot each. The files go ahead of
every run, the largest model first and within a model the largest file
first, so the top-level model, which is verilated last, takes every slot
that frees up until it is built, while the small models and their runs use
the slots before that. The objects of the Verilator runtime count with
their own model, because ranked by the size of their source alone they
came after the files of every other model and held up every link. Each run
starts as soon as its model exists. A failed build fails every run of its
model. The results are printed in suite order once every run has ended,
with one line per model build and the seconds that its build tasks took
together. The runtime objects of Verilator are compiled once, by the first
model, and linked into the others whose compile command is the same.

The models are built at ``-O1`` instead of Verilator's default ``-Os``,
which took about twice the CPU time to compile the top-level model with no
faster runs, and Verilator cuts its generated functions at 2,000
statements (``--output-split-cfuncs``). Without the cut, the top-level model
has functions of up to 18,000 lines, and the alias analysis of the C++
compiler, which grows faster than the length of a function, took most of
their compile time. The cut saves 14% to 26% of the top-level model's
compile and lowers its largest compile from 1.7 GB to 0.6 GB, and the
coverage files of the runs are identical with and without it. The model then
has about 219 files and 139 MB of C++.

Earlier, every model was built with ``--public-flat-rw``, which made every
signal public. On the same shared machine, the top-level model
then had 214 MB of C++ in 157 files with precompiled headers of 124 MB,
and its compile had finished 47 of its files after 40 minutes on two make
jobs. With only the signals above public it had 125 MB in 137 files.

How points are counted
----------------------

* Verilator places points in procedural code and in conditional operators.
  A line point stands for a block of statements. A branch point stands for
  one arm of an ``if``, a ``case`` or a ``?:``. A continuous assignment
  without ``?:`` has no point.
* Points are merged by source position. A point is covered when any test
  reaches it in any instance of its module, whatever the parameters, so the
  36 lane receivers count once.
* Only files under ``rtl/`` count. No line or branch is excluded.

Cover points
------------

The cover points are the ``VY_COVER`` lines of the coverage modules in
``dv/cover``, which *Veery-L1T verification* lists under *Cover points*. The
file lists of the top-level testbench and of the unit testbenches include the
modules, so both the simulator and Verilator build them, and
``--coverage-user`` turns every line into a point of the coverage file. The
script takes its list of points from the source, named ``module.label``, and
matches it with the user points under ``dv/cover`` in the data of all runs,
merged by that name over every instance and every test. The run fails when:

* a point of the source list is missing from the data,
* the data hold a point that the source list lacks, or no point of
  ``dv/cover`` at all,
* a point is not hit and ``dv/cover/exclusions.txt`` does not list it with a
  reason, or the exclusion list names a point that does not exist.

Verilator keeps a single point for a cover line inside a generate loop, for
every iteration together, so the script refuses such a line, and the
per-bucket and per-window points are written out one line each. Verilator
does not check the sequence operators ``or``, ``within`` and ``[->N]``, so
the points use single conditions, with any state they need kept in the
coverage module.

Every point not hit, excluded or missing is printed, and
``cover_points.txt`` in the build folder lists every point with its hit count
and the test directories that hit it. The cover properties inside the RTL
(``VY_COVER`` in the aligner, the mask array, the calibration unit, the sort
merge, the record output and the register block) are printed with their
count but do not decide the run.

Start state
-----------

The Verilator runs start every register at zero
(``VERILATOR_RAND_RESET=2`` gives random values). From random values the
model takes a clock edge at time 0, before any testbench can assert the
reset, and assertions then fire on that random state. We saw this with the
jet finder unit test at seed 1 (21 assertion messages at time 0, also with
the reset driven low before the clock starts). The simulator runs of the
test suite start from random register values, so the random start stays
tested there.

Results
-------

The ci suite ran under Verilator 5.052 in the ``make coverage`` stage of the
CI run of the current tree (commit 7093d04, on the shared pool of 8 slots,
with simulations of the long suite sharing the 8 cores), and every test
passed. The lock scan and the registered pass bit of the prescaler add one
line and four branches, and the files below 90% are the same as before.

==========  =================  =================
total       covered            points
==========  =================  =================
lines       93.7%              878 of 937
branches    97.5%              883 of 906
==========  =================  =================

Files below 90% in lines or branches:

================================  ===============  ===============  =================================================
file                              lines            branches         points not reached
================================  ===============  ===============  =================================================
``rtl/common/vy_csa_tree.sv``     0.0% (0/4)       none             the functions ``rows_at`` and ``level_count``,
                                                                    which only set local parameters
``rtl/common/vy_popcount.sv``     0.0% (0/4)       none             the functions ``counts_at`` and ``level_count``,
                                                                    which only set local parameters
``rtl/common/vy_ram_1p.sv``       75.0% (3/4)      100% (2/2)       zero read data for an address past the last word
``rtl/common/vy_ram_1r1w.sv``     100% (1/1)       83.3% (5/6)      zero read data for an address past the last word
``rtl/common/vy_sat_add.sv``      100% (2/2)       50.0% (1/2)      one arm, not traced further
``rtl/ctrl/vy_ctrl_counters.sv``  100% (36/36)     75.0% (21/28)    a counter at its 16-bit or 32-bit limit, and the
                                                                    same limits in the reference counts of the
                                                                    assertions. The limits are proved at reduced
                                                                    widths (``make formal``)
``rtl/ctrl/vy_ctrl_stage.sv``     88.2% (15/17)    100% (16/16)     the function ``group_mapped``, which only decides
                                                                    which read groups are built
``rtl/pkg/vy_pkg.sv``             68.4% (26/38)    62.5% (5/8)      the row-position functions ``eta_position`` and
                                                                    ``eta_position_table``, which only set a local
                                                                    parameter, and three arms, not traced further
``rtl/pkg/vy_reg_pkg.sv``         51.4% (18/35)    50.0% (4/8)      functions of the register map that no logic calls
                                                                    during the tests, ``stage_from_settings`` among
                                                                    them
``rtl/top/vy_l1t_top.sv``         80.0% (8/10)     100% (8/8)       bodies of the properties ``p_decision_at_latency``
                                                                    and ``p_rho_at_phase``
``rtl/trig/vy_energy_sums.sv``    88.6% (39/44)    90.9% (20/22)    the bodies of functions that only set local
                                                                    parameters, and of ``biased``, which Verilator
                                                                    reports unreached although the unit test sends
                                                                    every phi. We have not traced the second further
``rtl/trig/vy_pair_mass.sv``      85.7% (6/7)      100% (6/6)       ``pair_index``, which only sets local parameters
``rtl/trig/vy_trigger_rule.sv``   100% (6/6)       83.3% (5/6)      an age already at its maximum
================================  ===============  ===============  =================================================

Of the 342 cover points, 341 were hit in the coverage run of the CI of the
current tree and one is excluded:

=======================================  ============================================================
point                                    reason for the exclusion
=======================================  ============================================================
``vy_aligner_cover.c_verdict_overflow``  No lane input, legal or broken, fills the 16-word skew FIFO.
                                         A lane holds at most 13 rows of the frame it takes, which
                                         the skew FIFO proof of ``make formal`` shows for every input
                                         sequence. The verdict logic stays as a guard.
=======================================  ============================================================

The directed tests of ``dv/tests/top/corners`` are the only ones that reach
``c_rule2_at_limit`` and ``c_rule3_at_limit``. All 37 cover properties
inside the RTL, which are reported and do not decide the run, were reached,
``vy_ctrl_stage.c_copy_at_release_start`` (a bank copy in the clock in which
an event starts its release) by control
``test_commit_copy_at_release_start``.

The coverage target took about 9 minutes in that run on 4 jobs. In the CI
run of version 1.3 it took 1,265 s, after the lint, tests and proofs, with
the long suite running beside it on the same cores, and on the idle machine
of version 1.1 it took 460 s.
