Layout results
==============

We lay out Veery-L1T unit by unit in the ASAP7 PDK with the stock
OpenROAD-flow-scripts, from one configuration and one SDC for every unit.
``make pnr`` synthesizes each unit at the slow corner, then places, builds
the clock tree, routes and extracts it, and prints the table below. ``make
pnr UNIT=name`` runs one unit. The whole top (1,144,723 cells and 42 macros
after synthesis, ``make synth``) is not laid out in one piece, and we did not
try it. The largest unit, ``vy_pair_mass``, took 46.3 minutes on four cores
with other runs sharing the machine (load average about 24 on 8 cores). The
top, three times its size, would not have fitted the time or the memory that
the shared build machine has to spare.

Each unit is one top-level instance of ``vy_l1t_top``. The 36 lane receivers
are one ``vy_link_rx`` (lane 0) laid out once, and the two candidate sorters
one ``vy_cand_sort``, so the top has 17 units to lay out. No unit has a size
parameter, so every unit is laid out at full size, also those past 40,000
cells.

Flow
----

* Synthesis reads the RTL with the macro wrappers selected and maps it to the
  RVT cells of the slow (SS) corner and the ``fakeram7_64x256`` macro.
  Registers keep the polarity of the RTL, and the intermediate stages are
  kept for the equivalence check.
* The layout starts from that netlist. Timing is repaired and reported at
  two corners: the slow corner (WC, SS libraries at 0.63 V and 100 C) for
  setup and the fast corner (BC, FF libraries at 0.77 V and 0 C) for hold.
* Pins take every track of M4 to M7. Each unit takes only its own settings
  of both banks, so the largest pin counts are those of the register block
  (22,515), which drives every unit's settings, and of the menu (12,265).
  Every unit is placed at 40% core utilization.
* After placement the constraints are read again in their placed form (see
  below). After the clock tree, hold is repaired a second time without the
  flow's cap of one buffer for every five instances, because ports that feed
  macros directly need more hold buffers than that.
* The final report writes one summary a unit: worst setup and hold slack at
  both corners from the extracted parasitics, the DRC violations left by the
  detailed router, the signal nets without wires, cells (without fillers
  and taps) and their area. ``scripts/layout_report.py`` turns the summaries
  into the table and fails on a missing figure or unit, and on any figure
  past its target.

Constraints
-----------

=================================  ===========================================
constraint                         value
=================================  ===========================================
clock ``clk_i``                    2,772 ps, uncertainty 50 ps
input delay, every input but the   924 ps maximum, 20 ps minimum
clock
output delay, every output         924 ps maximum, 20 ps minimum
``daq_busy_i``                     false path (two-flop synchronizer inside)
``rst_ni`` of the top              false path (reset synchronizer inside)
``rst_ni`` of a unit               timed as an input once placed
set and clear pins                 untimed before placement, timed after it
=================================  ===========================================

Every output of every unit leaves a register, a macro or a constant (traced
once in the elaborated RTL of each unit, see *Known issues*), so a path
between units starts at a register of one unit and ends at a register of the
other, and the two port budgets bound it. The
chip pins ``pready_o``, ``pslverr_o`` and ``jet_tvalid_o`` are driven by
logic inside their third of the period. ``INIT_DONE`` is registered in the
register block, so no gate sits between units in the top.

Before placement the reset is a single unbuffered net to every register, so
only data pins are timed then. Once placement has buffered it, the
exception is removed and recovery and removal are timed at both corners.

A unit's neighbours sit on the same clock tree in the top. After placement
the port delays therefore count from the clock at one register of the unit,
so the ports see the insertion delay that the neighbours' registers would.
Without this, every input of a unit missed hold by the whole insertion delay
(up to 300 ps at the slow corner in ``vy_aligner``).

Results
-------

Every unit meets every target at 2,772 ps: all nets are routed, the
detailed router leaves no DRC violation, setup slack at the slow corner and
hold slack at the fast corner are positive, with the minimum and maximum port
delays above. ``vy_cluster`` met hold at the fast corner in version 1.4 only
once it was repaired to a 20 ps margin in the configuration. Its first run of
the version missed by 6.5 ps (*History*).

Six units were laid out for version 1.4, one ``make pnr UNIT=name`` each,
one after another on four cores (``PNR_THREADS=4``): the new ``vy_rho`` and
the five units whose RTL changed (``vy_aligner``, ``vy_jet_out``,
``vy_cluster``, ``vy_jet_finder`` and ``vy_ctrl``). All six ran in one clean
copy of the committed tree at commit 8f24b69, whose RTL is that of a5fd0a3.
The copy had ``vy_rho`` added to the unit lists of the flow, and nothing
else changed. The candidate unit was then laid out again with ``vy_cluster``
added to the 20 ps hold repair list of ``syn/config.mk`` (``make pnr
UNIT=vy_cluster BUILD=build-pnr PNR_THREADS=3``, on three cores). That run
read the work tree at commit 352a05f, whose RTL is also that of a5fd0a3, and
the only change outside the documents was that of the configuration. The
table gives it in place of the first run. The other eleven units were not
laid out again for version 1.4. Their own RTL files had not changed since
version 1.3, and they use no type, constant or function that the two
changed packages added or changed (the estimator's types and settings, the
record format, the version ID and the new registers).

The lock change (commit 8cf00f0) changed the RTL of the link and constants
of the package. The lane receiver and the aligner were laid out again from
it in one ``make pnr UNIT="vy_link_rx vy_aligner"`` on four cores, in the
work tree before the commit was made. The lane receiver came out with the
figures of its version 1.2 run. The aligner met every target, but with
0.1 ps of hold slack at the fast corner, so it was added to the 20 ps list of
``syn/config.mk`` and laid out once more (``make pnr UNIT=vy_aligner``,
*History*). The table gives that run. The other fifteen units were not laid
out again. Their netlists synthesized from the RTL before the change were
proved equal to the RTL of 8cf00f0 (*Sign-off runs*), so the change does not
reach them.

The decision at phase 181 (commit 95d529f) changed the RTL of the menu and
the throttle. Both were laid out again from it in one ``make pnr
UNIT="vy_menu vy_throttle" PNR_THREADS=4``, in the work tree before the
commit was made, with other simulations sharing the machine, and both
met every target at the first run. The checksums beside both netlists match
every RTL file of 95d529f. The other fifteen units were not laid out again.
Their netlists synthesized from the RTL before the change (c29c434) were
proved equal to the RTL of 95d529f (*Sign-off runs*), so the change does not
reach them, and their rows stand: the two units of the lock change, five from
the earlier runs of version 1.4, three from version 1.3 and five from
version 1.2 (*History*).

The lock on the latest majority (commit 03a8a03) changed the RTL of the lock
search inside the aligner, and the registered pass bit of the prescaler
(commit 85665c0) that of the menu. The aligner was laid out from a clean
copy of commit f0e9c30 and the menu from one of 85665c0, one ``make pnr
UNIT=name PNR_THREADS=4`` each, with other simulations sharing the machine.
The aligner files are the same in both commits, and the only RTL file that
differs between them is the prescaler, which the aligner does not use. A
first aligner run on the lock change, with the 20 ps hold repair margin,
missed hold at the fast corner by 0.6 ps on the ``ORBIT`` input path, so
the aligner was moved to the 30 ps margin in ``syn/config.mk``. The table
gives the run with 30 ps, and both units met every target. The checksums
beside the two netlists match every RTL file of their commits. The other
fifteen units were not laid out again. Their netlists synthesized from the
RTL before the change (8e3d5f7) were proved equal to the RTL of 85665c0
(*Sign-off runs*), so their rows stand.

``scripts/layout_report.py``, which fails on a missing figure or a missed
target, printed the table of each run. It failed for the first
``vy_cluster`` run and the first aligner run of the latest majority on their
hold slack and passed for every other run, including the aligner's run with
0.1 ps. It has not been run over all 17,
because the older summaries are not kept in the build folder of the latest
run.

Cells are counted after layout without fillers and taps, so they include the
clock tree, the port buffers and the hold buffers. Area is that of those
cells and the macros. Pins are those of the routed layout, one a port bit
and two for the supplies. Minutes are wall time, synthesis included, with
other runs sharing the machine.

The checksums kept beside each of the six netlists of version 1.4
(``final/rtl_sha256.txt``) match every RTL file of commit 8f24b69, and those
of the second candidate run match the RTL of the work tree at 352a05f, which
is the same. Those beside the two netlists of the lock change match every
RTL file of commit 8cf00f0. The column "version" gives the version whose run
the row comes from. The row of ``vy_link_rx`` is the run of the lock change,
those of ``vy_aligner`` and ``vy_menu`` the runs of the lock on the latest
majority and the prescaler, and that of ``vy_throttle`` the run of the
decision at phase 181.

==================  =======  ======  ======  ==========  =============  ============  ===  ========  =======  =======
unit                cells    pins    macros  area (um²)  setup WC (ps)  hold BC (ps)  DRC  unrouted  minutes  version
==================  =======  ======  ======  ==========  =============  ============  ===  ========  =======  =======
``vy_link_rx``      4,107    109     0       533         +1,024.6       +8.9          0    0         0.7      1.4
``vy_aligner``      50,220   5,092   10      21,499      +674.4         +18.6         0    0         1.3      1.4
``vy_tower_cond``   84,229   3,854   6       19,703      +882.2         +10.6         0    0         5.9      1.2
``vy_rho``          42,660   1,370   0       5,436       +694.2         +8.9          0    0         1.9      1.4
``vy_spy``          10,713   1,429   5       8,749       +931.5         +4.6          0    0         4.2      1.2
``vy_jet_out``      75,390   4,306   0       9,444       +1,165.6       +10.6         0    0         1.4      1.4
``vy_menu``         45,492   12,265  0       5,144       +479.2         +8.0          0    0         1.4      1.4
``vy_throttle``     26,401   3,093   0       3,479       +1,046.5       +9.0          0    0         1.1      1.4
``vy_ctrl``         211,561  22,515  0       29,569      +946.7         +4.6          0    0         3.7      1.4
``vy_jet_finder``   204,553  4,820   16      51,218      +902.1         +6.7          0    0         4.5      1.4
``vy_jet_calib``    40,307   1,592   5       13,104      +863.7         +8.4          0    0         7.0      1.2
``vy_jet_sort``     45,413   894     0       5,866       +1,188.5       +8.3          0    0         5.1      1.2
``vy_energy_sums``  42,701   1,170   0       5,509       +503.6         +7.5          0    0         13.1     1.3
``vy_pair_mass``    351,242  5,667   0       43,748      +566.4         +20.9         0    0         46.3     1.3
``vy_trijet``       24,729   3,642   0       3,164       +274.1         +9.2          0    0         5.9      1.3
``vy_cluster``      172,344  8,715   0       22,271      +949.6         +7.2          0    0         2.9      1.4
``vy_cand_sort``    73,262   1,306   0       9,284       +1,233.0       +7.8          0    0         9.5      1.2
==================  =======  ======  ======  ==========  =============  ============  ===  ========  =======  =======

The minutes of the version 1.4 runs in the table split into synthesis and
layout as follows. The machine was shared with simulations of other work,
at load averages from under 1 to 13 on its 8 cores, from 5 to 10 in the
runs of the lock change, and from 5 to 15 in those of the latest majority. Each earlier run was alone among the layouts, and
the synthesis of the top ran beside the second aligner run. The second
candidate run started at a five-minute load average of 1.9. The same unit
can take several times as long from one run to the next (``vy_ctrl`` took
6.8 minutes in version 1.3 and 27.2 minutes in its first run of that
version, see *History*).

==================  =====  ===============  ==============
unit                cores  synthesis (s)    layout (s)
==================  =====  ===============  ==============
``vy_link_rx``      4      1                43
``vy_aligner``      4      3                76
``vy_rho``          4      9                105
``vy_jet_out``      4      3                82
``vy_cluster``      3      9                163
``vy_jet_finder``   4      13               258
``vy_ctrl``         4      12               209
``vy_menu``         4      3                81
``vy_throttle``     4      2                64
==================  =====  ===============  ==============

The other two corners are met as well. In the runs of the latest majority,
setup at the fast corner is met by +1,248.0 ps in the aligner and
+1,152.6 ps in the menu, and hold at the slow corner by +47.4 ps and
+55.7 ps. In the run of the decision at phase 181 the throttle met them by
+1,513.5 ps and +58.0 ps, and in the run of the lock change the lane
receiver by +1,425.8 ps and +60.5 ps. In
the earlier runs of version 1.4 setup at the fast corner is met by at least
1,262.8 ps (``vy_rho``). Hold at the slow corner is met by 28.2 ps in the
second candidate run and by at least 4.2 ps in the other four, whose own
figures at that corner are not kept in the build folder, so the exact
minimum is not given. The version 1.3 runs met them by at least 1,040.2 ps
and 40.2 ps, and the version 1.2 runs by 1,171 ps and 24.2 ps.

The tightest setup figure is that of the trijet unit (+274.1 ps). Its worst
path starts at a window setting port, after the 924 ps input delay, and runs
through the bank select and a window's 24-bit code compare into the window
count. The menu (+479.2 ps), the sums (+503.6 ps) and the pair-mass engine
(+566.4 ps) follow. The tightest figures are otherwise the hold slacks at
the fast corner of ``vy_ctrl`` and ``vy_spy`` (+4.6 ps), ``vy_jet_finder``
(+6.7 ps) and ``vy_cluster`` (+7.2 ps). The
flow repairs hold to a 10 ps margin on the estimated wires, and the
extracted wires take part of that margin back. ``vy_jet_finder``,
``vy_spy``, ``vy_jet_out``, ``vy_tower_cond`` and ``vy_cluster`` are
repaired to a 20 ps margin, because their input registers, macro address
and data pins and row control delay line sit right behind the ports, and
``vy_pair_mass`` and ``vy_aligner`` to 30 ps (see *History*). The worst
hold path of the candidate unit still runs from a row control port
(``row_ctl_i[30]``) through a rebuffer and two hold buffers into
``u_ctl_delay.stage_q[30]``, and that of the aligner from a lane port
(``rx_i[1524]``) into the state register of lane 24 (+18.6 ps).

For the equivalence check, each unit leaves its routed netlist without SDC,
the synthesized netlist, the intermediate stages of synthesis and the
checksums of the RTL that was read, under ``BUILD/pnr/<unit>/final``.
A ``DONE`` file beside it is written last, when the unit has finished.

History
-------

The first six items are from version 1.0, and none of their runs is in the
table.

* The first ``vy_menu`` run stopped at pin placement, because 13,558 pins
  on every second track of M4 and M5 need 1,300 um of die perimeter. Pins
  have since taken every track of M4 to M7, and until the settings split the
  pin-bound units took a lower utilization.
* The first ``vy_aligner`` run missed hold by 194 ps at the fast corner (and
  by 310 ps at the slow one). Port delays counted from the ideal clock edge
  while the registers saw 200 to 300 ps of insertion delay, and the flow's
  hold repair stopped at its buffer cap. Counting port delays from a
  register's clock after placement cleared it.
* The next ``vy_spy`` run missed hold by 60 ps at the fast corner at the data
  pins of its macros, which take their inputs from ports and have a 50 ps
  hold time. The flow's hold repair stopped at its cap of 1,461 buffers.
  The second hold repair after the clock tree added 4,849 buffers and met
  hold.
* ``vy_aligner``, ``vy_tower_cond`` and ``vy_jet_out`` first met every
  target before the second hold repair was added, and were laid out again
  with it. The first two gave the same figures. ``vy_jet_out`` gained 32
  hold buffers, and its hold slack at the fast corner went from +7.5 ps to
  +1.1 ps on the extracted wires.
* ``vy_menu`` and ``vy_throttle`` were laid out again after changes to
  their RTL.
* ``vy_aligner`` was laid out again after the lock search took the lane
  enables into one register, and ``vy_jet_calib``, ``vy_energy_sums`` and
  ``vy_pair_mass`` after their carry-save trees became one shared module.
  The pair-mass netlist came out of synthesis the same as before.
* For version 1.1 every unit was laid out again: the candidate unit and the
  candidate sorter are new, and every unit that reads settings has wider
  ports. ``vy_jet_finder`` missed hold by 0.8 ps at the fast corner on an
  input port path into its window registers, and ``vy_spy`` by 6.2 ps on a
  port path into a macro address pin. Both met hold with the repair margin
  raised to 20 ps for those two units.
* For the settings split, the registered unit outputs and the table write
  ports every unit was laid out again. The menu and the throttle no longer
  need a low utilization for their pins and are placed at 40% like the
  others. ``vy_pair_mass`` missed hold at the fast corner by 4.7 ps with the
  10 ps repair margin and met it at exactly 0.0 ps with 20 ps, so it is
  repaired to 30 ps, which gave +12.1 ps. The first two pair-mass runs
  wrote into the folder of the third, so their reports are not kept.
  ``vy_cluster`` was laid out a second time after its row control moved to
  the shared delay line. The table gives the final runs.
* For version 1.2 every unit was laid out again at 64 rows. With the 10 ps
  repair margin ``vy_jet_out`` missed hold at the fast corner by 3.7 ps and
  ``vy_tower_cond`` by 0.6 ps. Both met it with the margin raised to 20 ps,
  at +10.4 ps and +10.6 ps. The table gives those runs for the six units not
  laid out again since.
* For version 1.3 the trijet unit is new, and the menu, the pair-mass
  engine, the sums, the record output and the register block were laid out
  again. Every one met every target in its first run with the existing
  configuration: the pair-mass engine kept its 30 ps hold repair margin
  (+20.9 ps) and the record output its 20 ps (+10.3 ps), and no unit needed
  a new setting. ``vy_ctrl`` was laid out twice. The first run, from the RTL
  before the ``ID`` register took the version 1.3 value, gave 157,595 cells,
  +1,140.6 ps of setup and +5.7 ps of hold slack in 27.2 minutes. The table
  gives the second run, from the final RTL.
* For version 1.4 the pile-up density estimator ``vy_rho`` is new, and the
  aligner, the jet finder, the candidate unit, the record output and the
  register block were laid out again with the existing configuration. The estimator's unit was added to the unit lists
  of the flow and needed no setting of its own. Five units met every target.
  The candidate unit missed hold at the fast corner by 6.5 ps with the 10 ps
  repair margin that it had always had (+6.5 ps in version 1.2), on the
  path from ``row_ctl_i[31]`` through a rebuffer and a hold buffer into
  ``u_ctl_delay.stage_q[31]``. That run gave 163,249 cells, 21,410 um²,
  +977.1 ps of setup slack and 4.2 ps of hold slack at the slow corner in
  3.6 minutes (10 s of synthesis and 204 s of layout on four cores), and its
  netlist was proved equal to the RTL. A trial run in a build folder of its
  own, with the margin set to 20 ps in the environment and not in the
  configuration, met every target (+7.2 ps of hold at the fast corner,
  172,344 cells) and its netlist was proved equal to the RTL in 52 s. The
  unit was then added to the 20 ps list of ``syn/config.mk`` and laid out
  once more, with the same cell count and hold slack as the trial. The table
  gives that run. The candidate unit's pins went from 4,567 to 8,715 with
  the area settings of the isolation terms, those of the jet finder from
  2,718 to 4,820, of the aligner from 3,933 to 5,092 with the registered
  frame-store write that feeds the estimator, and of the register block
  from 16,361 to 22,515.
* After the lock change of version 1.4 the lane receiver and the aligner were
  laid out again. The lane receiver gave the same figures as in version 1.2.
  The aligner met every target with the 10 ps repair margin, at 45,814 cells,
  21,121 um², +722.5 ps of setup slack and +0.1 ps of hold slack at the fast
  corner, on the path from ``lane_enable_i[0]`` into
  ``u_lock.search_enable_q[0]``, in 2.2 minutes (4 s of synthesis and 125 s
  of layout). The table gives its run with the 20 ps margin. The aligner's
  run of version 1.4 before the lock change gave 50,180 cells, 21,416 um²,
  +948.9 ps of setup slack and +1.8 ps of hold slack at the fast corner in
  1.7 minutes (3 s of synthesis and 98 s of layout).
* The decision at phase 181 laid out the menu and the throttle again with
  the existing configuration, and both met every target in their first run.
  The menu gave 46,564 cells, 5,255 um², +499.2 ps of setup slack and
  +7.5 ps of hold slack at the fast corner in 2.2 minutes.
* After the lock on the latest majority the aligner was laid out again. Its
  first run, with the 20 ps margin and the first form of the new scan, met
  setup by +584.6 ps but missed hold at the fast corner by 0.6 ps on the
  path from ``orbit_i[7]`` through a port buffer, an AO32 and a hold buffer
  into ``orbit_q[7]``, at 49,591 cells and 21,439 um² in 1.1 minutes. With
  the margin raised to 30 ps in ``syn/config.mk`` the aligner met every
  target, and that path kept +51.1 ps. The aligner's run of the lock change
  before it gave 47,902 cells, +683.3 ps and +6.6 ps with 20 ps. The menu
  was laid out again once its prescalers took the update's pass bit from a
  register, and met every target in its first run.
