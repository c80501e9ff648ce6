Synthesis results
=================

The whole design is synthesized at the ASAP7 slow corner (RVT, SS libraries)
with one 2,772 ps clock, the constraints of ``syn/vy_l1t.sdc`` and the memory
wrappers mapped to the PDK's one-port macros. ``make synth`` runs it, times
hold of the netlist at the fast corner (RVT, FF libraries), and prints the
figures below into ``build/synth/summary.txt``. The whole top is not laid
out, so every slack here is an estimate. The units are laid out one by one
(*Layout results*).

Two figures of slack are given. Synthesis reports its own estimate of the
layout (wires, clock tree and port buffers), and a timing report of the
netlist under ideal clocks with wires estimated from fan-out alone. We take
the worse of the two as the figure to fix against.

Totals
------

=============================================  ===================
figure                                         value
=============================================  ===================
cells                                          770,302
registers                                      145,426
area                                           179,227 um²
macros (``fakeram7_64x256``)                   42
setup slack, estimate of the layout            +13 ps
worst setup slack, ideal clocks                +118 ps
total negative setup slack, ideal clocks       0
worst hold slack, fast corner, ideal clocks    -40.5 ps
total negative hold slack, fast corner         -1,325,725 ps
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
frame store (two banks by event parity)             10      2 x 56 x 1,152 bits
window strip delay line (two banks by row parity)   10      strip sums of the delay
window line buffer (two banks by row parity)        6       5 + 4 rows of 720 bits
hot-tower counters (two banks by row parity)        6       2 x 28 rows of 648 bits
calibration LUT                                     5       16 x 1,088 bits
spy buffer                                          5       56 x 1,152 bits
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
``u_menu``          118             986        -17.2          624
``u_energy_sums``   320             2,384      -28.3          1,369
``u_throttle``      390             1,808      -19.2          386
``g_lane`` (x36)    443             25,884     -27.7          23,369
``u_pair_mass``     466             31,663     -28.3          12,422
``u_jet_finder``    481             34,849     -38.8          28,165
``u_ctrl``          627             21,966     -31.4          11,043
``u_jet_out``       647             9,064      -18.0          8,802
``u_aligner``       649             6,177      -23.8          3,494
``u_tower_cond``    719             10,417     -40.5          8,574
``u_jet_sort``      775             4,344      -28.3          2,208
``u_jet_calib``     993             4,172      -33.0          2,357
``u_spy``           1,490           1,385      -38.5          1,296
==================  ==============  =========  =============  ================

The output ports meet hold without repair (at least +9.4 ps), and the reset
synchronizer misses by 19.2 ps like the other short register paths.

History
-------

The constraints now give every port but the clock separate minimum and
maximum delays, and leave set and clear pins untimed before layout, because
the reset is one unbuffered net until placement. With those, and the RTL of
the time, the worst setup slack under ideal clocks went from +14 ps to
+118 ps and the estimate of the layout from +1 ps to +13 ps.

The first run missed the clock in the pair-mass engine by 341 ps under ideal
clocks. The 24x18 mantissa multiply reduced its partial products and
propagated the 42-bit carry in one stage. The reduction to sum and carry rows
and the final add now sit in separate stages, inside the engine's 11 clocks,
and every path meets the clock.
