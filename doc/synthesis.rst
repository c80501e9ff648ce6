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
cells                                          1,144,428
registers                                      213,740
area                                           237,029 um²
macros (``fakeram7_64x256``)                   42
setup slack, estimate of the layout            +6 ps
worst setup slack, ideal clocks                +66.7 ps
total negative setup slack, ideal clocks       0
worst hold slack, fast corner, ideal clocks    -40.5 ps
total negative hold slack, fast corner         -1,768,451 ps
=============================================  ===================

The run took 221 s of CPU time, 155 s of wall time and 3,872 MB at its
peak, in a clean copy of commit 85665c0, with the long suite and other
simulations beside it.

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
``g_lane`` (x36)    67              26,028     -27.7          22,858
``u_energy_sums``   233             3,795      -28.3          2,314
``u_rho``           248             4,779      -14.5          1,381
``u_cluster``       364             23,200     -28.3          13,763
``u_jet_finder``    389             36,248     -38.8          25,968
``u_jet_sort``      428             4,344      -28.3          2,169
``u_pair_mass``     429             32,137     -28.3          12,795
``u_menu``          454             1,862      -13.6          1,137
``u_trijet``        543             2,480      -19.2          270
``u_jet_out``       564             11,651     -17.6          11,361
``u_aligner``       637             7,453      -38.9          4,145
``u_throttle``      644             3,209      -19.2          1,263
``u_tower_cond``    652             11,315     -40.5          9,491
``u_tau_sort``      662             5,905      -28.3          3,053
``u_eg_sort``       683             5,905      -28.3          2,707
``u_jet_calib``     887             4,172      -28.3          1,425
``u_ctrl``          929             37,544     -28.5          21,978
``u_spy``           1,316           1,386      -37.9          1,308
==================  ==============  =========  =============  ================

The output ports meet hold without repair (at least +9.3 ps), and the reset
synchronizer misses by 19.2 ps like the other short register paths.

The worst registers under ideal clocks are the skew FIFO words of the lane
receivers (+66.7 ps). Their path starts at the aligner's due-row register,
which reaches all 36 lanes through nets of fan-out 21 to 74 that synthesis
leaves unbuffered. The lane receivers have far more at the slow corner once
laid out (+1,024.6 ps, ``make pnr``, *Layout results*), and so has the
aligner (+674.4 ps). Where a path has room, synthesis picks smaller and
slower cells, so such a path can come out close to the clock. We take the
routed figure as the one that counts. The estimate of the layout has its
worst path in the tower conditioner (the eta scale product), at +6 ps.

The prescaler accumulators of the menu now reach +658 ps under ideal clocks.
In the run of the lock on the latest majority before the prescaler change
(commit f0e9c30: 1,144,669 cells, 213,708 registers, 42 macros) the
accumulator of item 2 missed by 30.1 ps. Synthesis had shared one adder
between ``acc - excess`` and ``acc + 256`` and selected its operand with the
pass compare, so the 24-bit compare and the 24-bit ripple adder ran in
series. The update now selects with the pass bit registered in the event
clock (*Pair masses, menu and throttle*, section *Trigger menu*). Hold before
repair was -40.5 ps there too.

The run of the decision at phase 181 (commit 95d529f) gave 1,144,723
cells, 213,677 registers, +18.7 ps under ideal clocks (in the same
prescaler accumulator, of item 3) and +53 ps by the estimate. The run of the
RTL before the decision at phase 181 (commit 8cf00f0) gave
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
