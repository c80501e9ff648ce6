Synthesis results
=================

The whole design is synthesized at the ASAP7 slow corner (RVT, SS libraries)
with one 2,772 ps clock, the constraints of ``syn/vy_l1t.sdc`` and the memory
wrappers mapped to the PDK's one-port macros. ``make synth`` runs it, times
hold of the netlist at the fast corner (RVT, FF libraries), and writes the
figures below into ``BUILD/synth/summary.txt``, except the estimate of the
layout, which it prints from the synthesis log, and the macro count, which is
in the cell report beside it. The whole top is not laid out, so every slack
here is an estimate. The units are laid out one by one (*Layout results*).

Two figures of slack are given. Synthesis estimates the slack after layout,
with wires, a clock tree and port buffers, and it also times the netlist
under ideal clocks with wires estimated from fan-out alone. We take
the worse of the two as the figure to fix against.

Totals
------

=============================================  ===================
figure                                         value
=============================================  ===================
cells                                          1,025,739
registers                                      191,045
area                                           218,670 um²
macros (``fakeram7_64x256``)                   42
setup slack, estimate of the layout            +6 ps
worst setup slack, ideal clocks                +37.1 ps
total negative setup slack, ideal clocks       0
worst hold slack, fast corner, ideal clocks    -43.7 ps
total negative hold slack, fast corner         -1,683,448 ps
=============================================  ===================

Hold is timed under ideal clocks and without wires, before any hold repair,
so nearly every short path misses by part of the 50 ps clock uncertainty
(the worst is a register into the 50 ps hold time of a macro data pin). The
layout repairs hold with buffers after the clock tree is built, and every
laid out unit meets hold at the fast corner (*Layout results*).

Macros
------

==================================================  ======  ===========================
memory                                              macros  size
==================================================  ======  ===========================
frame store (two banks by event parity)             10      2 x 64 x 1,152 bits
window strip delay line (two banks by row parity)   10      2 x 6 rows of 1,080 bits
window line buffer (two banks by row parity)        6       2 x 5 rows of 720 bits
hot-tower counters (two banks by row parity)        6       2 x 32 rows of 648 bits
calibration LUT                                     5       16 x 1,088 bits
spy buffer                                          5       64 x 1,152 bits
==================================================  ======  ===========================

The line buffer banks hold fewer than 4,096 bits each, which the wrapper
would normally keep in flops. They are placed as macros because the line
buffer is one of the memories the requirements put in SRAM.

Worst slack per unit
--------------------

Ideal-clock timing of every register input, grouped by the top-level
instance that holds it: setup at the slow corner, hold at the fast corner
before hold repair.

==================  ==============  =========  =============  ================
instance            setup WC (ps)   endpoints  hold BC (ps)   hold failing
==================  ==============  =========  =============  ================
``u_menu``          37              1,818      -13.8          998
``g_lane`` (x36)    113             26,028     -30.7          22,891
``u_energy_sums``   337             2,384      -28.3          1,349
``u_pair_mass``     388             32,137     -28.3          12,591
``u_jet_sort``      407             4,344      -28.3          2,145
``u_jet_finder``    449             36,079     -38.8          26,772
``u_tau_sort``      474             5,905      -28.3          3,142
``u_eg_sort``       521             5,905      -28.3          3,059
``u_aligner``       529             6,263      -39.0          3,596
``u_tower_cond``    650             11,315     -40.5          9,422
``u_throttle``      660             3,237      -19.2          1,641
``u_cluster``       754             23,044     -28.3          13,709
``u_ctrl``          792             25,295     -28.5          12,296
``u_jet_out``       882             11,406     -17.6          11,162
``u_jet_calib``     971             4,172      -28.3          1,419
``u_spy``           1,300           1,386      -43.7          1,308
==================  ==============  =========  =============  ================

The output ports meet hold without repair (at least +9.4 ps), and the reset
synchronizer misses by 19.2 ps like the other short register paths.

The menu stays under a tenth of the period in this run (+37.1 ps), although
it has +566 ps at the slow corner once laid out (``make pnr``, *Layout
results*). Where a path has room, synthesis picks smaller and slower cells,
so such a path can come out close to the clock. We take the routed figure as
the one that counts. The estimate of the layout has its worst path in the tower
conditioner (the eta scale product), at +6 ps. Version 1.1 gave +35.4 ps under
ideal clocks and +13 ps by the estimate. The run before the settings
split, the registered unit outputs and the table write ports gave +43.7 ps
under ideal clocks and +11 ps by the estimate. Version 1.0 gave +49.6 ps
under ideal clocks and +13 ps by the estimate, and the RTL before it +99 ps
and +53 ps, so these figures move by some tens of picoseconds from one run
of synthesis to the next. Version 1.1 added about 233,000 cells, most of them
in the candidate unit and the two candidate sorters, and version 1.2 adds
about 14,000, most of them in the pair-mass engine, the wider tower arrays and
the rows of the frame store and spy buffer.

History
-------

The constraints now give every port but the clock separate minimum and
maximum delays, and leave set and clear pins untimed before layout, because
the reset is one unbuffered net until placement. With those, and the RTL of
the time, the worst setup slack under ideal clocks went from +14 ps to
+118 ps and the estimate of the layout from +1 ps to +13 ps (``make synth``).

With the port delays, the menu and the throttle fell under a tenth of the
period when synthesized alone (the synthesis script run by hand with the unit
as top, for which there is no make target), because a settings port fed a
25-bit carry chain and a cost multiply. They now register the settings and
cost operands at the tick. The jet finder, calibration, pair masses, sums and
sorter were restructured inside their stages (three-way row maximum,
carry-save products with the final adds a clock later, split compares), with
the latency unchanged at 118 clocks.

The first run of ``make synth`` missed the clock in the pair-mass engine by
341 ps under ideal clocks. The 24x18 mantissa multiply reduced its partial
products and propagated the 42-bit carry in one stage. The reduction to sum
and carry rows and the final add now sit in separate stages, inside the
engine's 11 clocks, and every path meets the clock.
