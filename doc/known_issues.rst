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
README). The synthesis slack is an estimate before layout, with 1 ps to spare
by the layout estimate of synthesis, so the layout may still miss the clock.

Not built or not run
--------------------

- Place and route (``make pnr``), the equivalence check of the synthesized
  and routed netlists, and the simulation of the netlist from unknown state
  have not been run. There are no targets for them yet.
- The cover points of the test plan are not collected. ``make coverage``
  measures line and branch coverage only.
- The Verilator runs of ``make coverage`` start every register at zero,
  because assertions fire on random state in the first clock edge there. The
  simulator runs of ``make test`` start from random state.

Weaknesses
----------

- The overflow verdict of a lane cannot be reached by legal lane traffic, so
  no test reaches it. The tests only check that it never appears.
- Counters are not run to their 32-bit limit. The 16-bit lane error counter
  limit is tested in the long suite only.
- A counter clear while events are in flight, table accesses that race an
  event (the order is free there), and spy buffer reads while it is armed are
  not tested.
- The unit tests of the throttle hold DAQ busy steady near each decision. The
  sampling clock of busy is checked at the top level only.
- An APB access phase that a master holds through a reset is carried out
  after the release, because the register block cannot tell it from an access
  that starts in the first clock after the reset (the interface states both
  outcomes). A master on the same reset never does this.
- Changes of the lane enables or ``SLOT`` while locked, ``RESYNC`` during a
  search and the wrap of the 16-bit event number are not tested.
- The synthesis run is at the slow corner only and before layout. Hold time
  and the fast corner are not checked.
