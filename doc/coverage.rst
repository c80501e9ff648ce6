Line and branch coverage
========================

We measure line and branch coverage by running the ci suite under Verilator
with the same cocotb testbenches that run on the simulator. ``make
coverage`` runs ``dv/sim/coverage.py``. It runs every test directory of the
suite, with all its seeds, through ``dv/sim/run_verilator.sh``, merges the
coverage files and prints the figures of every file under ``rtl/`` and the
totals. The run fails when a model does not build, a test fails, no coverage
data appears, or the total line or branch coverage is below 90%
(``--min-line`` and ``--min-branch``).

Test directories with the same toplevel and file list share one Verilator
model. A ``test.cfg`` may hold ``verilator = no`` with a reason in
``verilator_reason``, and such a directory is listed in the output and not
run. No directory does so at present.

How points are counted
----------------------

* Verilator places points in procedural code and in conditional operators.
  A line point stands for a block of statements. A branch point stands for
  one arm of an ``if``, a ``case`` or a ``?:``. A continuous assignment
  without ``?:`` has no point.
* Points are merged by source position. A point is covered when any test
  reaches it in any instance of its module, whatever the parameters, so the
  36 lane receivers count once.
* Only files under ``rtl/`` count. There are no exclusions.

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

The ci suite ran 18 seed runs in 15 test directories under Verilator 5.052,
and every test passed.

==========  =================  =================
total       covered            points
==========  =================  =================
lines       96.6%              626 of 648
branches    97.2%              622 of 640
==========  =================  =================

Files below 90% in lines or branches:

===============================  ===============  ===============  =================================================
file                             lines            branches         points not reached
===============================  ===============  ===============  =================================================
``rtl/common/vy_ram_1p.sv``      75.0% (3/4)      100% (2/2)       zero read data for an address past the last word
``rtl/pkg/vy_reg_pkg.sv``        52.0% (13/25)    50.0% (4/8)      the functions ``counter_mapped``, ``item_words``,
                                                                   ``rule_word`` and ``stage_from_settings``, none
                                                                   of which runs during the tests
``rtl/top/vy_l1t_top.sv``        88.9% (8/9)      100% (8/8)       body of the property ``p_decision_at_latency``
``rtl/trig/vy_pair_mass.sv``     80.0% (4/5)      100% (6/6)       ``pair_index``, which only sets local parameters
``rtl/trig/vy_trigger_rule.sv``  100% (6/6)       66.7% (4/6)      an age already at its maximum, a limit above the
                                                                   history depth
===============================  ===============  ===============  =================================================

The run takes about 11 minutes on 8 cores and about 16 on 2, most of it in
the 11 model builds.
