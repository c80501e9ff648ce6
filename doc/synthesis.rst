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
cells                                          1,066,750
registers                                      198,189
area                                           224,904 um²
macros (``fakeram7_64x256``)                   42
setup slack, estimate of the layout            +10 ps
worst setup slack, ideal clocks                +45.1 ps
total negative setup slack, ideal clocks       0
worst hold slack, fast corner, ideal clocks    -43.7 ps
total negative hold slack, fast corner         -1,732,954 ps
=============================================  ===================

The run took 261 s of wall time (349 s of CPU time, 3,588 MB at its peak)
on the RTL of commit 1873e6f.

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
``u_menu``          45              1,922      -14.9          1,100
``u_aligner``       181             6,263      -39.2          3,661
``g_lane`` (x36)    213             26,028     -27.7          22,194
``u_energy_sums``   252             3,795      -28.3          2,300
``u_pair_mass``     390             32,137     -28.3          12,805
``u_tower_cond``    472             11,315     -40.5          9,439
``u_jet_finder``    480             36,079     -38.8          27,119
``u_trijet``        507             2,480      -19.2          305
``u_jet_sort``      573             4,344      -28.3          2,169
``u_throttle``      680             3,237      -19.2          1,654
``u_jet_out``       713             11,585     -17.5          11,224
``u_ctrl``          753             28,265     -28.5          14,446
``u_cluster``       781             23,044     -28.3          13,772
``u_tau_sort``      835             5,905      -28.3          3,211
``u_eg_sort``       892             5,905      -28.3          3,170
``u_jet_calib``     973             4,172      -28.3          1,444
``u_spy``           1,157           1,386      -43.7          1,313
==================  ==============  =========  =============  ================

The output ports meet hold without repair (at least +9.4 ps), and the reset
synchronizer misses by 19.2 ps like the other short register paths.

The menu stays under a tenth of the period in this run (+45.1 ps), although
it has +553.1 ps at the slow corner once laid out (``make pnr``, *Layout
results*). Where a path has room, synthesis picks smaller and slower cells,
so such a path can come out close to the clock. We take the routed figure as
the one that counts. The estimate of the layout has its worst path in the tower
conditioner (the eta scale product), at +10 ps. Version 1.2 gave +37.1 ps
under ideal clocks and +6 ps by the estimate, and version 1.1 +35.4 ps under
ideal clocks and +13 ps by the estimate. The run before the settings
split, the registered unit outputs and the table write ports gave +43.7 ps
under ideal clocks and +11 ps by the estimate. Version 1.0 gave +49.6 ps
under ideal clocks and +13 ps by the estimate, and the RTL before it +99 ps
and +53 ps, so these figures move by some tens of picoseconds from one run
of synthesis to the next. Version 1.1 added about 233,000 cells, most of them
in the candidate unit and the two candidate sorters, and version 1.2 added
about 14,000, most of them in the pair-mass engine, the wider tower arrays and
the rows of the frame store and spy buffer. Version 1.3 adds about 41,000,
of which the new trijet unit takes about 21,000 by its own synthesis in
``make pnr``. The rest are spread over the sums, the menu, the record output
and the register block, whose RTL changed.

The run of ``make synth`` on the RTL just before the ``ID`` register took its
version 1.3 value gave 1,066,310 cells, +77.4 ps under ideal clocks (again in
the menu) and +21 ps by the estimate. The two runs differ in that one
constant of the register block alone, and the menu's figure moved by 32 ps
between them, which shows the spread from one run of synthesis to the next.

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
