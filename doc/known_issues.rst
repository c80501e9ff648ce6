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

- The pair-mass multiply stage misses the 2,772 ps clock in the ideal-clock
  timing report of synthesis, while the synthesis estimate of the layout
  meets it. See *Synthesis results*.

Not built or not run yet
------------------------

- Line and branch coverage (``make coverage``) is not measured yet. The
  testbench has not been shown to run under Verilator.
- Formal proofs (``make formal``) of the aligner's fixed latency and the
  bucket bounds are not in the project yet. The same properties run as
  concurrent assertions in every simulation.
- Place and route (``make pnr``), the equivalence check of the netlists and
  the gate-level simulation from unknown state have not been run.
- The mutant rows of the register block and the record output are not drawn
  yet.
