Layout results
==============

We lay out Veery-L1T unit by unit in the ASAP7 PDK with the stock
OpenROAD-flow-scripts, from one configuration and one SDC for every unit.
``make pnr`` synthesizes each unit at the slow corner, then places, builds
the clock tree, routes and extracts it, and prints the table below. ``make
pnr UNIT=name`` runs one unit. The whole top (1,025,739 cells and 42 macros
after synthesis, ``make synth``) is not laid out in one piece, and we did not
try it. The largest unit, ``vy_pair_mass``, took 15.4 minutes on three cores
with other runs sharing the machine. The top, three times its size, would not have fitted the time or the
memory that the shared build machine has to spare.

Each unit is one top-level instance of ``vy_l1t_top``. The 36 lane receivers
are one ``vy_link_rx`` (lane 0) laid out once, and the two candidate sorters
one ``vy_cand_sort``. No unit has a size parameter,
so every unit is laid out at full size, also those past 40,000 cells.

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
  (14,401), which drives every unit's settings, and of the menu (10,264).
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

Every unit meets every target at 2,772 ps: all nets are routed, the detailed
router leaves no DRC violation, setup slack at the slow corner and hold slack
at the fast corner are positive, with the minimum and maximum port delays
above. The figures come from the unit runs and the table of ``make pnr``
(``scripts/layout_report.py`` over all 15 summaries). We started the unit
runs by hand, in two streams of units side by side on three and two cores,
where the target runs them one after the other. ``vy_jet_out`` and
``vy_tower_cond`` were run again alone with a larger hold repair margin (see
*History*).

Cells are counted after layout without fillers and taps, so they include the
clock tree, the port buffers and the hold buffers. Area is that of those
cells and the macros. Pins are those of the routed layout, one a port bit
and two for the supplies. Minutes are wall time, synthesis included, with
other runs (simulations, proofs and the equivalence checks) sharing the
machine.

Every unit was synthesized from the RTL of this version, by the checksums of
its own RTL files kept beside the netlist.

==================  =======  ======  ======  ==========  =============  ============  ===  ========  =====
unit                cells    pins    macros  area (um²)  setup WC (ps)  hold BC (ps)  DRC  unrouted  minutes
==================  =======  ======  ======  ==========  =============  ============  ===  ========  =====
``vy_link_rx``      4,107    109     0       533         +1,024.6       +8.9          0    0         1.2
``vy_aligner``      35,713   3,933   10      20,008      +1,019.9       +2.8          0    0         3.1
``vy_tower_cond``   84,229   3,854   6       19,703      +882.2         +10.6         0    0         5.9
``vy_spy``          10,713   1,429   5       8,749       +931.5         +4.6          0    0         4.2
``vy_jet_out``      74,893   3,649   0       9,329       +1,149.8       +10.4         0    0         6.3
``vy_menu``         38,993   10,264  0       4,470       +495.1         +9.3          0    0         4.2
``vy_throttle``     28,057   3,093   0       3,637       +906.1         +8.9          0    0         3.2
``vy_ctrl``         144,431  14,401  0       20,204      +1,056.6       +7.8          0    0         13.1
``vy_jet_finder``   200,915  2,718   16      50,784      +913.7         +2.9          0    0         12.4
``vy_jet_calib``    40,307   1,592   5       13,104      +863.7         +8.4          0    0         7.0
``vy_jet_sort``     45,413   894     0       5,866       +1,188.5       +8.3          0    0         5.1
``vy_energy_sums``  34,171   1,091   0       4,333       +509.9         +5.2          0    0         2.5
``vy_pair_mass``    345,664  3,554   0       43,417      +667.9         +10.3         0    0         15.4
``vy_cluster``      151,945  4,567   0       20,323      +964.9         +6.5          0    0         9.2
``vy_cand_sort``    73,262   1,306   0       9,284       +1,233.0       +7.8          0    0         9.5
==================  =======  ======  ======  ==========  =============  ============  ===  ========  =====

The other two corners are met as well: setup at the fast corner by at least
1,171 ps and hold at the slow corner by at least 24.2 ps.

The tightest figures are the hold slacks at the fast corner of
``vy_aligner`` (+2.8 ps), ``vy_jet_finder`` (+2.9 ps), ``vy_spy``
(+4.6 ps) and ``vy_energy_sums`` (+5.2 ps). The flow repairs hold to a 10 ps
margin on the estimated wires, and the extracted wires take part of that
margin back. ``vy_jet_finder``, ``vy_spy``, ``vy_jet_out`` and
``vy_tower_cond`` are repaired to a 20 ps margin, because their input
registers and macro address pins sit right behind the ports, and
``vy_pair_mass`` to 30 ps (see *History*).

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
  at +10.4 ps and +10.6 ps. The table gives those runs.
