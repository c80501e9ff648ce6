Known issues
============

Every failing test, missed target, unbuilt feature and weakness we know of is
listed here with its reason. A failing test named here stays in the suite and
is listed in ``dv/known_failures.txt``, so that it runs in CI without failing
it.

Failing tests
-------------

- The model check ``test_trijet_accuracy_any_list`` fails, and is marked as an
  expected failure so that it runs without failing ``make test``. It draws
  lists of six jets at any distance and finds a trijet mass 1.5e-3 off the
  float64 four-vector mass (3.1 times 2^-11), where two jets lie in one row
  one column apart. The pair code of such a pair carries the rounding of the
  2.16 cos term. The jet finder never lists two jets closer than 5 rows or 5
  columns, and on such lists the same check passes with a worst of 7.2e-5
  (``test_trijet_accuracy_finder_lists``), so the accuracy rule of the
  specification holds for every list the chip forms.

Targets
-------

Every figure of the requirements that the tests measure is met (see the
README). Every unit meets setup at the slow corner and hold at the fast
corner after layout (``make pnr``, see *Layout results*).

- The whole top is not laid out in one piece, and we have not tried it. At
  about 1,150,000 cells it is three times the largest unit laid out here, so
  every unit is laid out alone at full size. Paths between units are timed only through the port
  budgets of the SDC (a third of the period on each side), not through real
  wires.
- The hold margin at the fast corner is thin in several routed units:
  ``vy_ctrl`` and ``vy_spy`` (+4.6 ps), ``vy_jet_finder`` (+6.7 ps),
  ``vy_cluster`` (+7.2 ps) and ``vy_menu`` (+8.0 ps). The jet finder, the
  spy buffer, the record output, the tower conditioner and the candidate
  unit reach it only with a repair margin of 20 ps instead of 10 ps, and the
  pair-mass engine and the aligner with 30 ps (``syn/config.mk``). With
  10 ps the record output missed by 3.7 ps and the tower conditioner by
  0.6 ps in the layouts of version 1.2. The candidate unit missed by 6.5 ps
  with 10 ps in its first layout of version 1.4, and its netlist of the
  20 ps run is proved. The aligner kept +0.1 ps with 10 ps once its phases
  counted from the lanes' period start, and missed by 0.6 ps with 20 ps on
  the lock on the latest majority (+18.6 ps with 30 ps). The gate-level runs
  use the synthesized netlist of the top and do not depend on these
  layouts.
- The CI run (``.ci/run``) of the current tree ran on the 8-core machine
  with the long suite beside it (1,306 s) and held to two CPUs of it
  (2,628 s, *CI run*), but not on an idle machine nor on a machine of two
  cores of its own.
- Synthesis of the whole top reports hold at the fast corner before any
  repair, with ideal clocks and no wires (worst -43.7 ps, ``make synth``).
  The repair is made in layout, which the top has not had.
- Synthesis of the whole top meets the clock by +66.7 ps under ideal
  clocks, in the skew FIFOs of the lane receivers, and by only +6 ps by its
  estimate of the layout, in the tower conditioner (``make synth``). The
  margin moves by tens of picoseconds from one synthesis run to the next,
  and the same menu RTL that gave +18.7 ps under ideal clocks in the run of
  the decision at phase 181 missed by 30.1 ps in that of the lock on the
  latest majority, until the prescaler took its update's pass bit from a
  register. Every unit has at least +274 ps after its own layout.
- The trijet unit has the least setup margin of the laid-out units
  (+274.1 ps at the slow corner), on a path from a window limit of the
  settings port, through the bank select and a 24-bit code compare, into a
  window count. The path starts after the input delay of the SDC.
- The menu and the throttle were laid out and proved again on this RTL. The
  fifteen others keep their layouts of version 1.4, 1.3 or 1.2. The package
  constants of the back end changed, so the netlists of the previous RTL of
  those fifteen units were proved equal to this RTL (*Sign-off runs*).
- Every output of every laid-out unit comes from a register, a macro or a
  constant, by a trace of each output bit of the elaborated RTL of each unit
  back through buffers and inverters, made with Yosys and not kept as a make
  target. The exceptions are the chip pins ``pready_o`` and ``pslverr_o`` of
  the register block and ``jet_tvalid_o`` of the record output, which are
  driven by logic and covered by the output delay of the SDC. The trace was
  run on the RTL of this release (95d529f) for all 17 units, with the lane
  receiver at lane 0, and found these three exceptions and no other. The
  head of the lane receiver's skew FIFO is entry 0 of a flop array, which the
  trace followed to its flops. It was not run on the synthesized or routed
  unit netlists, nor on the glue of the top.
- The bank copy strobe and the active bank bit drive the load enables of
  the bank flops (about 10,800 before version 1.4, and about 6,150 more for
  the cap, the mode and the three area tables of both banks), and the
  counter clear about 5,300 counter flops, with no register tree. Both stay
  inside the register block, which meets setup by +946.7 ps after layout.
  The settings bus from the register block to the units (its ports grew from
  16,361 to 22,515 pins in version 1.4) has not been placed at the top.

Not built or not run
--------------------

- The equivalence check proves the routed units one by one. The 36 lane
  receivers are proved as one ``vy_link_rx`` with ``LANE`` at 0, and places
  where the RTL leaves a value undefined are not covered by the proof (see
  *Sign-off runs*).
- The gate-level test runs one seed of a few events on the synthesized
  netlist of the top, without timing, and reads back no counters. It runs on
  no routed netlist.
- The Verilator runs of ``make coverage`` start every register at zero,
  because assertions fire on random state in the first clock edge there. The
  simulator runs of ``make test`` start from random state.
- ``make test-long`` passed whole on the current tree (71 of 71 runs, 812
  tests) in one invocation with ``JOBS=5``, while the CI runs and the
  sign-off runs shared the machine (54 minutes). The seeds of ``top/long``
  took 973 s to 1,762 s there, against their wall limit of 3,600 s, and
  2,859 s to 3,186 s in the run of the decision at phase 181 on a more
  loaded machine. It was not repeated on an idle machine.
- ``make test-long`` passed whole on the RTL of version 1.3 (66 of 66 runs,
  663 tests), in one invocation while the CI run and other work shared the
  machine. The run of version 1.2 earlier in the same session, under a load
  of about 25 on 8 cores, ran 60 of 62 runs clean and 538 tests passed; seeds
  13 and 14 of ``top/long`` reached the 3,600 s wall limit of a run there,
  and passed in the run of version 1.3 (1,290 s and 1,335 s). The
  top-level testbench then gained one shared step for settings committed
  under traffic, and only the two long directories that use it were run
  again (``top/long`` and ``top/topo/long``, 6 of 6 runs, 138 tests), not
  the whole long suite.
- The gate-level test ran while layouts and simulations shared the machine,
  so its wall time is not a measure of the netlist alone.
- The gate-level test leaves ``RHO_CAP``, ``PU_MODE`` and the area tables
  at reset, so every ``RHO`` of the netlist run is 0 and the RHO terms of the
  jets and candidates are zero there. The estimator is compared only through
  G and a zero ``RHO`` in word 9 of each record.
- The unit-alone synthesis figures in the design notes were run by hand
  with the synthesis script of the top. No make target runs that script on
  a single unit. ``make pnr UNIT=name`` synthesizes one unit only as the
  first step of its layout.

Weaknesses
----------

- The lock keeps every lane inside its span on time only while more than
  half of the lanes taking part keep to their spans during the search with
  clean frames of one numbering. A majority that is itself outside its
  spans during the search (for example 19 lanes 3 clocks early) puts phase
  0 outside the spans of the others, which are then late in every event
  until ``RESYNC``. No rule can tell such a majority from the lanes that are
  inside their spans.
- The aligner testbench reads the lane enables and ``SLOT`` at phase 74, so
  for a write that completes at phase 73 or 74, where the specification lets
  either event take it, it accepts only one of the two outcomes. Its tests
  keep their writes out of those two clocks.
- A lock taken with no lane enabled is tied to no header, so the lanes
  enabled after it are timed against a phase 0 that nothing chose. Their L
  then lies from 108 to 126 clocks after the nominal trailer until software
  writes ``RESYNC``, as the specification requires. The chip does not search
  again by itself when lanes are enabled after such a lock.
- The 32-bit counters reach their limits only in proofs at reduced widths
  (``make formal``). The 16-bit lane error counters are proved there too,
  and their limit is also simulated for one error kind on every lane, in
  the long suite of the register block only.
- Spy reads started during the captured event's release are answered after
  its last row, and the clock at which each row is stored is not specified,
  so such a read is checked only as the old or the new word.
- An APB access phase that a master holds through a reset is carried out
  after the release, because the register block cannot tell it from an access
  that starts in the first clock after the reset (the interface states both
  outcomes). A master on the same reset never does this.
- The wrap of the 16-bit event number runs in the long suite only, in the
  aligner unit testbench. It took 2,295 s in the ``make test-long`` of this
  tree on the shared machine (4,333 s in that of the decision at phase 181,
  2,641 s on an idle machine in version 1.1), the longest run of that suite,
  against its wall limit of 5,400 s.
- An ``ORBIT`` write cannot complete at exactly ``q`` = 0 of a search that
  ``RUN`` starts from idle, since the earliest write after the ``RUN`` write
  completes after that search has started. ``ORBIT`` at the start of a
  search is tested after ``RESYNC`` and after ``RUN`` cleared and set again.
- ``CFG_ERROR`` read in the first APB transfer after a ``COMMIT`` copy can
  show a value that is neither the old nor the new bank's check, because the
  check is pipelined. It is correct from 4 clocks after the copy, as the
  interface states.
- The found count of a candidate kind saturates at 1,023, but an event holds
  at most 1,008 seeds (seeds are never 8-neighbours, so 28 rows of 36), so
  the saturation is reached only in the unit test of the candidate sorter.
- In both candidate kinds, a saturated neighbour can only be counted when the
  seed is saturated itself, because conditioned ET 1,023 means saturated and
  a seed is at least as large as its later neighbours and larger than its
  earlier ones.
- The overflow verdict of a lane is proved unreachable for every lane input
  (``make formal``), and its logic is kept as a guard. No test reaches it.
- An ``ARM`` that completes at phase 75 of an event, or any ``ARM`` written
  during a capture, stops the capture after the rows already stored. The
  buffer then holds rows of two events with ``CAPTURED`` clear, as the
  interface states. A design that left the buffer untouched in that case
  would need a change of the spy buffer.
- The first clock at which ``STATUS.INIT_DONE`` reads 1, the exact phase
  boundaries of ``ARM``, ``HOT_CLEAR``, ``RUN`` clear and ``RESYNC``, and the
  wait states of each table window were read from the RTL into the
  interface. The tests check the bands of phases the interface gives, not
  these exact clocks.
- No cover point marks an isolation sum equal to its threshold or a tau
  isolation sum above 65,535, because both sums are internal to the
  candidate unit. The directed tests that reach them (*Veery-L1T
  verification*, section *Electron, photon and tau candidates*) check their
  stimulus themselves.
- No mutant row lies on word 59 of the record. The draw on the lines of
  version 1.3 found no candidate line among the record output's changes, which
  are a loop and field assignments whose text repeats.
- Mutant row 111 of the estimator changes a guard inside logic that only
  assertions read, and is killed only because an assertion fails on the
  unknown value it reads. Row 117 changes a lint sink of the jet finder's RHO
  term that nothing reads, and is proved equivalent. Neither tests the data
  path of version 1.4.
- The proof of mutant row 119 (``rho_capture.sby``) assumes that every row
  of an event follows its row 0 and that the RHO pulse comes 4 clocks after
  that row. Without that assumption a bounded check of 14 clocks finds a
  valid slot before any pulse.
- In the jet finder's RHO term and the candidate unit, the assertions on
  the event of ``RHO`` check the captured tag, not the captured value. A
  fault planted on a copy that fed the previous event's ``RHO`` to the
  multiplier while the tag stayed right fired no assertion. The top-level
  tests of ``dv/tests/top/rho`` caught it in both units, on jets, sums,
  decisions and isolation flags. Planted on a copy in the record output, the
  wrong event's ``RHO`` and G failed those tests with and without
  assertions.
- Only the top-level tests of ``dv/tests/top/rho`` write ``RHO_CAP``,
  ``PU_MODE`` and the area tables. The random top-level tests of earlier
  features (``top/long``, ``top/topo``, ``top/forward`` and the others) leave
  them at reset, so their candidates, trijets and jet-MHT items never meet a
  nonzero ``RHO``. Their results with the new settings at reset show that
  version 1.4 keeps the results of version 1.3.
- The proof of the MHT direction runs at a component width of 12 bits, where
  no vector lies exactly on a tangent line, so the exact-tie flag is checked
  only by the assertions in simulation and by the unit tests, which drive
  vectors exactly on each tangent line. The top-level tests never meet an
  exact tie, axis or diagonal.
- Row 94 of the mutant table is proved equivalent with the trijet unit behind
  the pair-mass engine, as it sits in the top. Driven alone, the unit shows
  the mutant when pair codes arrive after a reset that cut their list, which
  the pair-mass engine never sends.
- The trijet window edges of the top-level tests are placed at codes taken
  from the model before the run, so a fault shared by the model and the RTL
  there is caught only by the float64 and pair-sum checks of every record.
- No mutant row lies on the ``em`` bit, the found count or the candidate
  words of the record. The candidate sorter's data path has two rows, one
  proved equivalent and one caught by a test.
- The mutant rows proved by SymbiYosys (*Mutants*) prove on the design
  that the value the mutant changes never reaches an output. The proof does
  not read the mutated copy.
- The requirements name eqy or mcy for the mutant equivalence proofs. The
  six rows proved on a miter (*Mutants*) use Yosys and ABC directly instead.
  With the Yosys of this machine, eqy's ``sat`` strategy passes every
  partition that holds a register whatever its logic, because it asks for an
  undefined start state together with defined ``$anyinit`` values. Its
  ``sby`` strategy is sound on small cases, but of rows 8, 48, 57 and 81 it
  proved only row 48 (178 s against 39 s) and reached no verdict on the
  others within 10 to 15 minutes each. mcy was not tried.
- The eqy proofs of earlier releases (rows 8, 40, 48, 49, 57, 58 and 81)
  therefore showed nothing for their registers. The miter proves rows 8, 48,
  49, 57, 58 and 81 again. Row 40 is not equal to the design at the outputs
  of ``vy_cluster_find`` and is now one of the two waived rows, with the
  reason that ``vy_cluster`` clears every field of a slot whose flags are
  clear. The miter on ``vy_cluster`` was not decided in 40 minutes. Row 32,
  waived before, is now proved by the record output proof.
- The equivalence of the routed units (``make equiv``, outside CI) reports
  only the finding kinds that decide the proof.
- The clock that the shared top-level testbench's register write returns can
  be one clock after the clock in which ``pready_o`` is high, in a test that
  runs after the first test of its module. Tests that need the exact clock
  (the commit at a release start) read it from a monitor of the APB port,
  and the others allow one clock.
- The check that a converted version 1.1 menu gives the version 1.1
  decisions compares 8 central events of one seed with the released 1.1
  model (``dv/tests/cases``), on the ci suite only.
- The pair-mass positions, the central-row flag of the candidate unit and
  the pair compares of the candidate sorter are proved only for the mutant
  rows that need them (*Mutants*). The positions and the central-row flag
  also have concurrent assertions in the RTL. The pair compares have none,
  because a default inside combinational logic has no concurrent form.
