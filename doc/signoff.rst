Sign-off runs
=============

Before release the netlists are checked in three ways, all outside CI. Each
routed unit netlist is proved equal to its RTL by the equivalence checker
(``make equiv``). The synthesized netlist of the whole top runs one top-level
test against the reference model, and it is started once from unknown state
to show that reset alone brings every control output to a known value
(``make gls``, after ``make synth`` with the same ``BUILD``). The tool
commands are in ``tools/``.

Equivalence of the routed units
-------------------------------

Each unit of the top is synthesized and laid out alone, as *Layout results*
describes, and ``make equiv`` takes the routed netlist of every unit
in ``EQUIV_UNITS`` from ``EQUIV_NETLISTS`` (default ``BUILD/pnr``, where
``make pnr`` with the same ``BUILD`` leaves them). A
unit without a finished netlist fails the target. The checker compares the
netlist with a reference written from the RTL of the work tree at the time of
the run, with the same defines as synthesis. The setup is:

* the SRAM macros are black boxes, compared at their pins,
* registers need not pair one to one, and both designs start from a reset
  (``rst_ni`` low for 2 clocks of ``clk_i``, the only clock),
* a value that the RTL leaves undefined (a constant ``x``, a read past the
  end of an array or of an unwritten memory word) may take any value in the
  netlist. The reference lists each such place, and the table names the
  units that have one,
* the synthesis stages of the same run guide the search, and nothing in them
  is taken as true.

Only a proof passes. A difference, no answer within the wall budget, a
time-out or a crash fails the unit. The wall budget is 900 s unless a unit
is given a larger one, as seven units are. The table gives the budget of
each unit in the run.

The aligner was laid out on the RTL of commit f0e9c30 and the menu on that
of 85665c0 (*Layout results*). Both routed netlists were proved equal to the
RTL of 85665c0 in a clean copy of that commit, one ``make equiv`` each, the
aligner's with ``EQUIV_NETLISTS`` at the layout of f0e9c30. The aligner's
files are the same in both commits. The summaries give both units' RTL as
synthesized, and their rows give those runs.

The other fifteen units were not laid out again. To show that the changes
do not reach them, each of the fifteen was synthesized from the RTL before
them (commit 8e3d5f7, ``make equiv-units``), and those netlists were proved
equal to the RTL of 85665c0 in one run of ``make equiv`` with
``EQUIV_NETLISTS`` at them, one unit at a time. The same netlists were also
proved equal to the RTL they came from, in a second run in a clean copy of
8e3d5f7, so the step does not rest on synthesis. All 15 were proved in both
runs. Cells are those of the synthesized netlists, times are wall times on 2
threads a unit with other runs sharing the machine, and every unit had the
budget that it has in the table of routed netlists below.

==================  =======  ======  ===================  ======================
unit                cells    result  time, this RTL (s)   time, RTL before (s)
==================  =======  ======  ===================  ======================
``vy_link_rx``      2,615    proved  1                    2
``vy_tower_cond``   55,630   proved  20                   38
``vy_rho``          35,545   proved  18                   19
``vy_spy``          2,517    proved  2                    2
``vy_jet_finder``   128,445  proved  54                   78
``vy_jet_calib``    32,256   proved  16                   21
``vy_jet_sort``     35,704   proved  15                   22
``vy_energy_sums``  33,741   proved  20                   26
``vy_pair_mass``    272,573  proved  137                  128
``vy_trijet``       21,258   proved  5                    9
``vy_throttle``     16,731   proved  8                    10
``vy_jet_out``      40,527   proved  9                    20
``vy_ctrl``         140,481  proved  46                   37
``vy_cluster``      114,710  proved  48                   60
``vy_cand_sort``    54,944   proved  20                   19
==================  =======  ======  ===================  ======================

Each routed netlist of these fifteen units was proved equal to the RTL it
was laid out from: the throttle on the RTL of the decision at phase 181
(95d529f), the lane receiver on that of the lock change (8cf00f0), the
others on that of version 1.4 before the lock change, 1.3 or 1.2. Each step
since then was shown not to reach them in the same way, by netlists of the
RTL before the step proved equal to the RTL after it, and the step above
does so for 85665c0. Their rows are therefore the ``make equiv`` runs of
those layouts, and they stand for the RTL of 85665c0.

Cells are the instances of the routed netlist, macros included, so a unit
with macros counts that many more than in *Layout results*. Times are wall
times on 2 threads a unit, with other runs sharing the machine (the
gate-level test among them).

==================  =======  ======  ========  ==========  =========  =======
unit                cells    result  time (s)  budget (s)  note       version
==================  =======  ======  ========  ==========  =========  =======
``vy_link_rx``      4,107    proved  1         900                    1.4
``vy_aligner``      50,230   proved  12        3,600       undefined  1.4
``vy_tower_cond``   84,235   proved  96        3,600                  1.2
``vy_rho``          42,660   proved  15        900                    1.4
``vy_spy``          10,718   proved  5         900                    1.2
``vy_jet_finder``   204,569  proved  46        5,400                  1.4
``vy_jet_calib``    40,312   proved  43        900                    1.2
``vy_jet_sort``     45,413   proved  34        3,600                  1.2
``vy_energy_sums``  42,701   proved  215       900                    1.3
``vy_pair_mass``    351,242  proved  1,270     5,400                  1.3
``vy_trijet``       24,729   proved  36        900                    1.3
``vy_menu``         45,492   proved  14        900                    1.4
``vy_throttle``     26,401   proved  11        900                    1.4
``vy_jet_out``      75,390   proved  11        1,800       undefined  1.4
``vy_ctrl``         211,561  proved  41        1,800       undefined  1.4
``vy_cluster``      172,344  proved  49        900         undefined  1.4
``vy_cand_sort``    73,262   proved  53        900                    1.2
==================  =======  ======  ========  ==========  =========  =======

All 17 units are proved (``make equiv``), the aligner and the menu on the
RTL of this tree.

Units marked "undefined" have a place where the RTL leaves a value as ``x``:
an explicit ``x`` constant (aligner, output buffer, control block, candidate
unit), a read of a memory word that may be unwritten (output buffer) or an
index that can pass the end of an array (candidate unit). The checker lets
the netlist take any value there, so these places are not covered by the
proof. With 64 rows every 6-bit row index names a row, so the calibration
unit no longer has such a place, and the tower conditioner's memory reads
were not reported as undefined in this run.

During version 1.0 the menu and throttle netlists at first failed with a
difference at ``menu_fired_o``, because both units had been laid out before
the RTL change that registers the prescaler excess a clock earlier, and
before the throttle's operand registers. Laid out again from the RTL of the
time, both proved.

Gate-level test of the top
--------------------------

The netlist of ``make synth`` (1,144,428 cells and 42 macros) runs on the
simulator with the ASAP7 functional cell models, without timing, and with
the macro models of ``rtl/common/macro_models``. The harness of the
top-level tests (``dv/tests/top/tb/vy_tb_top.sv``) is used unchanged with the
netlist in place of the RTL. Neither the harness nor the tests reach an
internal signal of the design. Only the lane mode that drives every lane
through its own stream source reads the ports of ``u_dut`` and the
``g_lane`` signals of the harness, and the netlist test does not use it.

The test (``dv/tests/gls/test_gls_top.py``) sends 11 events on all 36 lanes
with spread skews, with CRC, marker, short, missing-``tlast`` and missing
frames in the events after the lock search, and pauses the jet stream on
30 % of the clocks. Every decision and every record is compared with the
reference model, as in the top-level tests of *Veery-L1T verification*. It
also requires at least 3 decided events, one of them flagged with a lane
error, in one run of decisions. The run starts from random register state,
as the RTL suite does. It is in neither the ci nor the long suite.

A netlist clock takes from about a third of a second to over a second of
wall time through the cocotb interface, depending on the other runs sharing
the machine (1,969 clocks in 794 s of test time in this run, 1,394 s in the
run of the decision at phase 181, 672 s in that of the lock change and
2,502 s in that of version 1.3), so the test
skips the read-back of the counters. The start from unknown state, which
runs without that interface, takes 3 to 5 s in all.

========================  =====================================================
netlist                   synthesized from the RTL of commit 85665c0
                          (1,144,428 cells, 42 macros)
events sent, decided      11 sent, 7 decided after the lock at clock 993
lane errors               in 5 of the 7 decided events (CRC, header, length
                          and late verdicts)
records                   7 of 60 words kept and none dropped at 30 %
                          backpressure, as the model predicts, the last at
                          clock 1,850
result                    pass, every decision and record as the model
wall time                 818 s (``make gls``), with the long suite and
                          other simulations sharing the machine
========================  =====================================================

The lock on the latest majority puts phase 0 on the skew-2 headers of the
test's lanes (clock 993, 2 clocks after the skew-0 headers), so the records
leave 2 clocks later than in the run of the decision at phase 181, whose
netlist (1,144,723 cells) passed the same test with the lock at clock 991 and
6 records kept and 1 dropped. The netlist of the lock on the latest
majority before the prescaler change (commit f0e9c30) passed it as well,
with the same figures as this run, once the model of the same change was in
the tree; in the work tree of f0e9c30 itself, whose model still took the
highest count, the test found the lock 2 clocks off the model and failed.
The netlist of the lock change (1,150,130 cells) passed the same test with
7 decided events, lane errors in 5 of them, and 7 records of 60 words, none
dropped. The decision then came at phase 185. In this run the model, taking
the decision at phase 181, predicts the one drop from the same stimulus. The netlist of version 1.4 before the lock change (1,179,290 cells) passed
the same test with 7 decided events, lane errors in 5 of them, and 7 records
of 60 words, none dropped. The netlist of version 1.3 (1,066,750 cells)
passed the same test with 7 decided events and 7 records of 60 words, none
dropped. That of version 1.2 (1,025,739 cells) passed it with 7 records of
59 words and none dropped, that of version 1.1 (1,011,280 cells) with 6
records kept and 1 dropped, and that of version 1.0 (778,067 cells) with 7
records of 47 words and none dropped.

Start from unknown state
------------------------

The harness ``dv/tests/gls/vy_tb_xstart.sv`` runs the same netlist without
cocotb, four-state, with every flop and every macro word unknown at the
start. The inputs are idle and known, ``rst_ni`` is held low for 8 clocks
and then released. In each of the 600 clocks after the release the
following outputs must be known:

* ``lane_tready_o`` of all 36 lanes,
* ``jet_tvalid_o`` and ``jet_tlast_o``,
* ``dec_valid_o`` and ``dec_accept_o``,
* ``pready_o`` and ``pslverr_o``.

During the first 300 clocks ``STATUS`` is read every 24 clocks or so, from
the first clock after the release, and must read known, without error, with
``INIT_DONE`` set by the end. ``RUN`` is then set, so the lock search runs
with idle lanes for the rest of the check. A spare flop that is never clocked
and a spare macro read at an unwritten address, built from the same models,
must read unknown, which shows that the run really started from unknown
state.

========================  =====================================================
netlist                   synthesized from the RTL of commit 95d529f
clocks checked            600 after the release, none with an unknown control
                          output
``STATUS``                known on every read, ``INIT_DONE`` set
spare flop and macro      unknown, so the run started from unknown state
result                    pass
wall time                 4 s (``make gls``)
========================  =====================================================

We also checked that the harness can fail. Started without any reset pulse,
every control output but ``lane_tready_o`` is unknown from the first clock,
and the run fails. With the flops set to 0 at the start, the spare flop
reads known and the run fails as no X start.

Not run
-------

* The fifteen units other than the menu and the throttle were not laid out
  again for the decision at phase 181, and their routed netlists were not
  proved against the RTL of 95d529f directly, only through the netlists
  synthesized from the RTL before the change. The routed netlists are not
  kept on the build machine of this release.
* The aligner's netlist of its first layout after the lock change, with
  the 10 ps hold repair margin, was not proved.
* The top is not proved equal to its RTL as a whole, only unit by unit. The
  36 lane receivers are proved as one ``vy_link_rx`` with ``LANE`` at 0, as
  it is laid out, and the parameter is not proved for the other lanes.
* The gate-level test runs one seed, and without timing (no delays and no
  timing checks). It reads back no counters, and it runs on the synthesized
  netlist, not on the routed units.
* The gate-level test enables no trijet or jet-MHT item term. On the
  netlist the trijet and MHT direction logic is compared only through word
  59 of each record (largest trijet code, window counts at their reset
  windows and ``MHT_PHI``). The new terms of the menu rest on the unit proof.
* The gate-level test leaves ``RHO_CAP``, ``PU_MODE`` and the area settings
  at their reset value of 0, so every RHO of the netlist is 0 and the jet
  and isolation terms of RHO are zero. The estimator is compared only through
  the good-lane count G and a zero RHO in word 9 of each record, and the new
  terms rest on the unit proofs.
* The start from unknown state is run with idle lanes and one ``RUN`` write,
  not with traffic.
* Neither gate-level run is part of CI or of the long suite.
