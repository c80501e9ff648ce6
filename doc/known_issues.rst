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

- The whole top is not laid out in one piece. At about 780,000 cells it does
  not fit the build machine's memory and time, so every unit is laid out
  alone at full size. Paths between units are timed only through the port
  budgets of the SDC (a third of the period on each side), not through real
  wires.
- The hold margin at the fast corner is thin in two routed units:
  ``vy_jet_finder`` (+1.0 ps) and ``vy_jet_out`` (+1.1 ps).
- Synthesis of the whole top reports hold at the fast corner before any
  repair, with ideal clocks and no wires (worst -40.5 ps, ``make synth``).
  The repair is made in layout, which the top has not had.
- Synthesis of the whole top meets the clock by +13 ps by its estimate of the
  layout and by +49.6 ps under ideal clocks (``make synth``). The margin moves
  by tens of picoseconds from one synthesis run to the next (+53 ps and
  +99 ps on the previous RTL), and every unit has at least +409 ps after its
  own layout.
- Some paths cross unit boundaries without a register on either side: the
  skew FIFO head and pop between each lane receiver and the aligner, and the
  settings bank bit that the aligner passes on with row 0 to the conditioner
  and the register block. The port budgets of the SDC assume a register on
  the far side, so the unit layouts do not bound these paths. They are timed
  whole only in the synthesis of the top.
- The bank copy strobe and the active bank bit drive the load enables of
  about 10,800 bank flops, and the counter clear about 5,300 counter flops,
  with no register tree. Both stay inside the register block, which meets
  setup by +1,079 ps after layout. The settings bus of about 10,700 wires
  from the register block to the units has not been placed at the top.

Not built or not run
--------------------

- The equivalence check proves the routed units one by one. The 36 lane
  receivers are proved as one ``vy_link_rx`` with ``LANE`` at 0, and places
  where the RTL leaves a value undefined are not covered by the proof (see
  *Sign-off runs*).
- The gate-level test runs one seed of a few events on the synthesized
  netlist of the top, without timing, and reads back no counters. It runs on
  no routed netlist.
- The CI run (``.ci/run``) takes 1,408 s on a clean clone with an empty
  ``HOME`` on an otherwise idle 8-core machine. It has not been timed on
  2 cores, where it will take several times as long. Coverage is the longest
  step (15 minutes), bound by the build of the top-level Verilator model.
- The Verilator runs of ``make coverage`` start every register at zero,
  because assertions fire on random state in the first clock edge there. The
  simulator runs of ``make test`` start from random state.
- 18 of the 30 mutant rows are on control lines and 12 on data lines, not
  half and half. Each unit with an odd share drew one more control line, and
  a retired row is replaced by one of its own kind.
- The unit-alone synthesis figures in the design notes were run by hand.
  No make target synthesizes a single unit.

Weaknesses
----------

- Counters reach their limits only in proofs at reduced widths
  (``make formal``). The 16-bit lane error counter limit is also tested in
  the long suite.
- ``COUNTER_CLEAR`` with events in flight is tested on the first phase, one
  phase inside and one clock past the counting range of each counter group,
  on one seed, not at every phase of the ranges.
- Spy reads started during the captured event's release are answered after
  its last row, and the clock at which each row is stored is not specified,
  so such a read is checked only as the old or the new word.
- Table writes and reads that race events are tested at the top on one seed.
  Every LUT, mask and hot-tower access issued while rows pass waited until
  the last row had passed, so no event saw a write land between two of its
  rows, and the row order rule of the interface is checked but not reached.
- An APB access phase that a master holds through a reset is carried out
  after the release, because the register block cannot tell it from an access
  that starts in the first clock after the reset (the interface states both
  outcomes). A master on the same reset never does this.
- The wrap of the 16-bit event number runs in the long suite only, in the
  aligner unit testbench (about half an hour).
- The top-level tests keep lane-enable writes 20 clocks or more from
  ``q`` = 321 to 324 of a search, ``SLOT`` writes at least 8 clocks from any
  header and ``ORBIT`` writes away from search starts. The exact clocks at
  which a search takes them are checked by the model's own tests, not
  against the RTL.
- ``CFG_ERROR`` read in the first APB transfer after a ``COMMIT`` copy can
  still show the check of the old bank. It is correct from 4 clocks after
  the copy, as the interface states.
- A few registers that travel beside a reset valid bit are not reset: the
  destination and zero flags and tags of the sorter merge, the row registers
  of the hot-tower pipeline and the tag of the pair-mass output. No output
  reads them while their valid bit is low, so this affects no result, but it
  departs from resetting all control state.
- The overflow verdict of a lane is proved unreachable for every lane input
  (``make formal``), and its logic is kept as a guard. No test reaches it.
