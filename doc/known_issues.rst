Known issues
============

Every failing test, missed target, unbuilt feature and weakness we know of is
listed here with its reason. A failing test named here stays in the suite and
is listed in ``dv/known_failures.txt``, so that it runs in CI without failing
it.

Failing tests
-------------

None at present.

Targets
-------

Every figure of the requirements that the tests measure is met (see the
README). Every unit meets setup at the slow corner and hold at the fast
corner after layout (``make pnr``, see *Layout results*).

- The whole top is not laid out in one piece. At about 770,000 cells it does
  not fit the build machine's memory and time, so every unit is laid out
  alone at full size. Paths between units are timed only through the port
  budgets of the SDC (a third of the period on each side), not through real
  wires.
- The hold margin at the fast corner is thin in two routed units:
  ``vy_jet_finder`` (+1.0 ps) and ``vy_jet_out`` (+1.1 ps).
- Synthesis of the whole top reports hold at the fast corner before any
  repair, with ideal clocks and no wires (worst -40.5 ps, ``make synth``).
  The repair is made in layout, which the top has not had.

Not built or not run
--------------------

- The equivalence check proves the routed units one by one. The 36 lane
  receivers are proved as one ``vy_link_rx`` with ``LANE`` at 0, and places
  where the RTL leaves a value undefined are not covered by the proof (see
  *Sign-off runs*).
- The gate-level test runs one seed of a few events on the synthesized
  netlist of the top, without timing, and reads back no counters. It runs on
  no routed netlist.
- The CI run (``.ci/run``) misses its half-hour aim. On a clean clone with
  an empty ``HOME`` and an otherwise idle 8-core machine it took 2,410 s.
  Coverage is the longest step (about 24 minutes), and its longest run is
  the pair-mass unit test under Verilator (248 s against 31 s in the
  simulator).
- The Verilator runs of ``make coverage`` start every register at zero,
  because assertions fire on random state in the first clock edge there. The
  simulator runs of ``make test`` start from random state.

Weaknesses
----------

- Counters reach their limits only in proofs at reduced widths
  (``make formal``). The 16-bit lane error counter limit is also tested in
  the long suite.
- ``COUNTER_CLEAR`` with events in flight is tested only at clear clocks
  outside the counting ranges, and no spy buffer read has been served during
  the release of the captured event.
- Table accesses that race an event (the order is free there) are not
  tested.
- An APB access phase that a master holds through a reset is carried out
  after the release, because the register block cannot tell it from an access
  that starts in the first clock after the reset (the interface states both
  outcomes). A master on the same reset never does this.
- The wrap of the 16-bit event number runs in the long suite only, in the
  aligner unit testbench (about half an hour). ``ORBIT`` changes while locked
  and enable or ``SLOT`` changes during a lock search are not tested.
- The overflow verdict of a lane is proved unreachable for every lane input
  (``make formal``), and its logic is kept as a guard. No test reaches it.
