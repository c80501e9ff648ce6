Synthesis results
=================

The whole design is synthesized at the ASAP7 slow corner (RVT, SS libraries)
with one 2,772 ps clock, the constraints of ``syn/vy_l1t.sdc`` and the memory
wrappers mapped to the PDK's one-port macros. ``make synth`` runs it and
prints the figures below into ``build/synth/summary.txt``. No layout has been
made yet, so every slack here is an estimate.

Two figures of slack are given. Synthesis reports its own estimate of the
layout (wires, clock tree and port buffers), and a timing report of the
netlist under ideal clocks with wires estimated from fan-out alone. We take
the worse of the two as the figure to fix against.

Totals
------

=========================================  ===================
figure                                     value
=========================================  ===================
cells                                      735,216
registers                                  141,585
area                                       174,876 um²
macros (``fakeram7_64x256``)               42
slack, estimate of the layout              +1 ps
worst slack, ideal clocks                  +14 ps
total negative slack, ideal clocks         0
=========================================  ===================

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
instance that holds it.

==================  ================  =========
instance            worst slack (ps)  endpoints
==================  ================  =========
``u_jet_finder``    14                33,388
``u_jet_calib``     59                4,786
``u_pair_mass``     102               30,209
``u_energy_sums``   160               4,269
``u_jet_sort``      176               5,093
``u_throttle``      286               3,521
``u_menu``          367               1,972
``g_lane`` (x36)    425               28,729
``u_aligner``       561               8,502
``u_ctrl``          662               43,932
``u_tower_cond``    697               10,964
``u_spy``           1,239             1,578
``u_jet_out``       1,379             11,050
==================  ================  =========

History
-------

The first run missed the clock in the pair-mass engine by 341 ps under ideal
clocks. The 24x18 mantissa multiply reduced its partial products and
propagated the 42-bit carry in one stage. The reduction to sum and carry rows
and the final add now sit in separate stages, inside the engine's 11 clocks,
and every path meets the clock.
