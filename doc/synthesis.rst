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
cells                                          1,144,723
registers                                      213,677
area                                           237,014 um²
macros (``fakeram7_64x256``)                   42
setup slack, estimate of the layout            +53 ps
worst setup slack, ideal clocks                +18.7 ps
total negative setup slack, ideal clocks       0
worst hold slack, fast corner, ideal clocks    -43.7 ps
total negative hold slack, fast corner         -1,775,436 ps
=============================================  ===================

The run took 297 s of CPU time and 3,858 MB at its peak. Its wall time was
not recorded. It read the work tree at commit 36ea290, whose RTL is that of
95d529f, the decision at phase 181. The long suite and simulations of other
work ran beside it.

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
``u_menu``          19              1,830      -12.5          1,117
``g_lane`` (x36)    191             26,028     -30.7          22,979
``u_trijet``        230             2,480      -19.2          272
``u_energy_sums``   235             3,795      -28.3          2,330
``u_jet_sort``      369             4,344      -28.3          2,287
``u_cluster``       378             23,200     -28.3          14,012
``u_jet_finder``    385             36,248     -38.8          26,084
``u_rho``           399             4,779      -16.6          1,663
``u_pair_mass``     417             32,137     -28.3          12,822
``u_aligner``       487             7,422      -39.0          4,174
``u_tau_sort``      524             5,905      -28.3          3,110
``u_jet_out``       640             11,651     -18.0          11,206
``u_tower_cond``    658             11,315     -40.5          9,435
``u_throttle``      702             3,209      -19.2          1,302
``u_eg_sort``       739             5,905      -28.3          3,064
``u_jet_calib``     902             4,172      -28.3          1,441
``u_ctrl``          918             37,544     -28.5          21,670
``u_spy``           1,152           1,386      -43.7          1,299
==================  ==============  =========  =============  ================

The output ports meet hold without repair (at least +9.3 ps), and the reset
synchronizer misses by 19.2 ps like the other short register paths.

The worst register under ideal clocks is in the menu (+18.7 ps, the
prescaler accumulator of item 3). Its clock holds the pass compare and the
subtract of the accumulator, both from registers, and synthesis of the whole
design builds both as ripple chains because it trades spare time for area.
The lane receivers follow at +190.5 ps. The menu has far more at the slow
corner once laid out (+499.2 ps, ``make pnr``, *Layout results*), and so do
the lane receivers (+1,024.6 ps). Where a path has room, synthesis picks
smaller and slower cells, so such a path can come out close to the clock. We
take the routed figure as the one that counts. The estimate of the layout
has its worst path in the tower conditioner (the eta scale product), at
+53 ps.

The run of the RTL before the decision at phase 181 (commit 8cf00f0) gave
1,150,130 cells, 213,797 registers, +99.3 ps under ideal clocks (in the same
prescaler accumulator, of item 12) and +5 ps by the estimate. The change
took 92 registers out of the menu and 28 out of the throttle. The run of
version 1.4 before the lock change gave 1,179,290 cells, the
same 213,797 registers, +48.2 ps under ideal clocks (in a lane receiver)
and +5 ps by the estimate. The lock change touched only the link. Its
routed units differ by 2,278 cells in the aligner and not at all in the
lane receiver, so the rest of the 29,160 cells between the two runs was not
traced to a unit. The lane receivers went from +48.2 ps to +189.8 ps under
ideal clocks, although their RTL is proved equal to that before the change
(*Sign-off runs*). Version 1.3 gave +45.1 ps under ideal clocks
(in the menu) and +10 ps by the estimate, and version 1.2 gave +37.1 ps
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
and the register block, whose RTL changed. Version 1.4 adds about 112,500.
The new estimator takes 35,545 by its own synthesis in ``make pnr`` (4,807
registers). By the routed counts of *Layout results* the register block grew
by about 52,000 cells with the banked settings of the estimator and the
isolation and jet areas, the aligner by about 14,500 (in its layout before
the lock change) and the candidate unit by about 11,300.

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
the latency unchanged.

The first run of ``make synth`` missed the clock in the pair-mass engine by
341 ps under ideal clocks. The 24x18 mantissa multiply reduced its partial
products and propagated the 42-bit carry in one stage. The reduction to sum
and carry rows and the final add now sit in separate stages, inside the
engine's 11 clocks, and every path meets the clock.
