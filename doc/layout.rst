Layout results
==============

We lay out Veery-L1T unit by unit in the ASAP7 PDK with the stock
OpenROAD-flow-scripts, from one configuration and one SDC for every unit.
``make pnr`` synthesizes each unit at the slow corner, then places, builds
the clock tree, routes and extracts it, and prints the table below. ``make
pnr UNIT=name`` runs one unit. The whole top (778,309 cells and 42 macros
after synthesis, ``make synth``) is not laid out in one piece, and we did not
try it. The largest unit, ``vy_pair_mass``, took 13 minutes on four cores, and the top,
more than twice its size, would not have fitted the time or the memory that
the shared build machine has to spare.

Each unit is one top-level instance of ``vy_l1t_top``. The 36 lane receivers
are one ``vy_link_rx`` (lane 0) laid out once. No unit has a size parameter,
so every unit is laid out at full size, also those past 40,000 cells.

Flow
----

* Synthesis reads the RTL with the macro wrappers selected and maps it to the
  RVT cells of the slow (SS) corner and the ``fakeram7_64x256`` macro.
  Registers keep the polarity of the RTL, and the intermediate stages are
  kept for the equivalence check.
* The layout starts from that netlist. Timing is repaired and reported at
  two corners: the slow corner (WC, 0.63 V, 100 C) for setup and the fast
  corner (BC, 0.77 V, 25 C) for hold.
* Pins take every track of M4 to M7. Most units carry both settings banks
  as ports, over 11,000 pins, and for the smallest of them (``vy_menu``,
  ``vy_throttle``) the pins set the die size, at 12% core utilization. The
  others are placed at 40%.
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
above. ``make pnr`` measured every figure. Cells are counted after layout
without fillers and taps, so they include the clock tree, the port buffers
and the hold buffers. Area is that of those cells and the macros. Minutes
are wall time on four cores, synthesis included. Every unit is laid out at
full size.

==================  =======  ======  ==========  =============  ============  ===  ========  =======
unit                cells    macros  area (um²)  setup WC (ps)  hold BC (ps)  DRC  unrouted  minutes
==================  =======  ======  ==========  =============  ============  ===  ========  =======
``vy_link_rx``      4,049    0       524         +1,117.9       +9.7          0    0         1.3
``vy_aligner``      35,418   10      19,993      +479.4         +7.4          0    0         3.7
``vy_tower_cond``   72,233   6       18,475      +800.9         +5.9          0    0         3.8
``vy_spy``          10,807   5       8,759       +1,041.8       +7.1          0    0         3.8
``vy_jet_out``      53,561   0       6,939       +1,234.5       +1.1          0    0         2.6
``vy_menu``         26,598   0       3,124       +638.4         +6.3          0    0         2.4
``vy_throttle``     27,448   0       3,589       +824.3         +6.9          0    0         2.4
``vy_ctrl``         123,049  0       17,421      +1,079.3       +4.0          0    0         9.6
``vy_jet_finder``   172,101  16      47,711      +940.9         +1.0          0    0         6.8
``vy_jet_calib``    40,105   5       13,109      +1,016.4       +8.4          0    0         3.3
``vy_jet_sort``     46,113   0       5,895       +1,236.8       +8.5          0    0         3.4
``vy_energy_sums``  34,227   0       4,311       +409.8         +8.8          0    0         2.4
``vy_pair_mass``    313,290  0       40,256      +708.7         +8.0          0    0         13.2
==================  =======  ======  ==========  =============  ============  ===  ========  =======

The other two corners are met as well: setup at the fast corner by at least
685 ps and hold at the slow corner by at least 27 ps.

The tightest figures are the hold slacks of ``vy_jet_finder`` (+1.0 ps) and
``vy_jet_out`` (+1.1 ps). The flow repairs hold to a 10 ps margin on the
estimated wires, and the extracted wires take part of that margin back.

For the equivalence check, each unit leaves its routed netlist without SDC,
the synthesized netlist, the intermediate stages of synthesis and the
checksums of the RTL that was read, under ``BUILD/pnr/<unit>/final``.
A ``DONE`` file beside it is written last, when the unit has finished.

History
-------

* The first ``vy_menu`` run stopped at pin placement, because 13,558 pins
  on every second track of M4 and M5 need 1,300 um of die perimeter. Pins
  now take every track of M4 to M7, and the pin-bound units a lower
  utilization.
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
  +1.1 ps on the extracted wires. The table gives the runs with the
  second hold repair.
* ``vy_menu`` and ``vy_throttle`` were laid out again after changes to
  their RTL. The figures above are from the second runs.
* ``vy_aligner`` was laid out again after the lock search took the lane
  enables into one register, and ``vy_jet_calib``, ``vy_energy_sums`` and
  ``vy_pair_mass`` after their carry-save trees became one shared module.
  The figures above are from those runs. The pair-mass netlist came out of
  synthesis the same as before.
