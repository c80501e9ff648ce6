Veery-L1T unit verification
===========================

Front-half units
----------------

We verify the front half of the event path with the model files ``frames.py``,
``link.py``, ``towers.py``, ``hotmon.py`` and ``jets.py`` of ``dv/model/vymodel``
and with unit testbenches for the tower conditioner and the jet finder. The
receivers and the aligner have their own testbench too (section *Aligner*
below), as do the candidate unit and the candidate sorter (section
*Electron, photon and tau candidates*), and the top-level tests check them
all again (see *Veery-L1T verification*).

Front-half model
~~~~~~~~~~~~~~~~

The model follows the specification section by section:

* ``frames.py`` builds tower words with even parity, headers, and frames with
  the zlib CRC over words 0 to 56 taken little-endian.
* ``link.py`` splits the words that each lane actually took into receiver
  frames (length and marker rules included), predicts the lock from the
  search windows, and gives each lane its verdict for an event from the
  phase-0 clock.
* ``towers.py`` conditions a released event, with the em bit of every tower
  it keeps, and forms the quality word and the zero-suppressed count.
* ``hotmon.py`` keeps the occupancy counts and auto-mask bits.
* ``jets.py`` forms the 9x9 sums, the four strips, the local maximum with all
  80 comparisons per centre as the specification states them, pile-up, seed
  and the 18 slots of a row. Its 9x9 sums are also the expected window sums
  that the jet finder passes to the candidate unit.

We check the model itself in ``dv/model/tests/test_front_model.py`` (pytest,
a few seconds): the CRC against a bitwise CRC-32 and the check value of
``123456789``, parity, header fields, conditioning of hand-built towers, the
hot-tower window with a zeroed lane inside it, the release of a quiet tower,
a stuck saturation bit, lone towers, rectangular plateaus (one across phi 0)
that resolve to their first corner, a full ring without a maximum, equal
pairs at all 80 offsets, and random events against a plain loop version of
the jet finder. Local maxima of random events keep at least 5 rows or 5 phi
apart.

Front-half testbenches
~~~~~~~~~~~~~~~~~~~~~~

Both drive the row stream cycle by cycle (``dv/tests/top/vytb/rowstream.py``)
and compare every output row in the clock the latency constants of
``vy_pkg`` give. The conditioner bench compares the em bit of every tower
with ET and saturation, and its random test draws the em rule of each bank.
The jet finder bench drives random em bits, which the jets must ignore, and
in every test compares the 9x9 sums of every centre row and their row
control on ``wsum_ctl_o`` and ``wsum_o`` exactly ``LAT_WSUM`` (8) clocks
after the row entered, with nothing valid in any other clock.

Every test runs in the ci suite on seeds 1 and 2 and in the long suite with
the plusarg ``+vy_long`` (``dv/tests/unit/jet_finder/long`` on seeds 11 to
14, ``dv/tests/unit/tower_cond/long`` on seeds 11 to 13), where the random
tests take more events. The run times of ``make test`` are in
*Veery-L1T verification*, section *Run times*.

================================================  ===================  ===============================================================
test                                              ci seeds             checks
================================================  ===================  ===============================================================
jet_finder ``test_directed``                      ci 1, 2              lone towers, a jet across phi 0, equal neighbours at all 80
                                                                       offsets, plateaus, clusters at the eta edges, full windows of
                                                                       1,022 and of saturated 1,023, events 81 clocks apart
jet_finder ``test_random``                        ci 1, 2              random events at full occupancy, physics-like jets and
                                                                       few-valued events with many ties, both banks, idle rows
                                                                       carrying junk, some gaps between events (16 events, 200 long)
jet_finder ``test_bank_isolation``                ci 1, 2              the seed of the bank not named by the event in flight is
                                                                       rewritten while its rows pass
jet_finder ``test_reset_mid_traffic``             ci 1, 2              reset in the middle of an event, then events that must match
                                                                       the model with no stale line buffer content (DR3)
tower_cond ``test_random``                        ci 1, 2              parity errors, saturation bits, ET 1,023, lane verdicts, eta
                                                                       scales, zero-suppression threshold, em rule, manual masks over
                                                                       the table port, hot counts, event result and statistics, hot
                                                                       memory and mask read-back (10 events, 120 long)
tower_cond ``test_hot_window_with_corrupt_lane``  ci 1, 2              a tower firing in every event is masked within the window plus
                                                                       two events although its lane is CRC-zeroed inside the window
                                                                       (DR9), then goes quiet and is released
tower_cond ``test_stuck_saturation``              ci 1, 2              a saturation bit stuck with ET 0 is auto-masked
tower_cond ``test_hot_disable_and_clear``         ci 1, 2              HOT_ENABLE clear holds counts and unmasks, a clear pulse zeroes
                                                                       the memory on the next event
tower_cond ``test_reset_mid_traffic``             ci 1, 2              reset in the middle of an event, mask writes right after init,
                                                                       events with random verdicts
tower_cond ``test_em_bit``                        ci 1, 2              every fraction code and fine-grain value on every row, against
                                                                       every ``EG_HAD_FRAC_MAX`` with the veto off and on in both
                                                                       banks, then em clear on every tower the conditioner zeroes
                                                                       (every bad verdict, parity errors, manual and auto-mask bits),
                                                                       and em by the rule again once the hot monitor is off (DR14)
tower_cond ``test_mask_write_between_rows``       ci 1, 2              mask words of rows 10 and 40 written while rows 12 to 17 (12 to
                                                                       27 long) of an event enter: row 10 keeps the old bits, row 40
                                                                       takes the new, and every write is acknowledged before row 39
                                                                       (6 events, 24 long)
================================================  ===================  ===============================================================

Electron, photon and tau candidates
-----------------------------------

We verify the candidate unit ``vy_cluster`` and the candidate sorter
``vy_cand_sort`` against ``clusters.py`` of ``dv/model/vymodel``. The model
follows *Veery-L1T functional specification*, section *Electron, photon and
tau candidates*: the seed test over the 8 neighbours, the e/γ and tau sums
and their saturation, the ET field and its isolation ET bin, the isolation
tables, the 36 slots of each kind in a row, the lists of 12, the found
counts and the candidate words of the record. The em bit comes from
``towers.py``.

Candidate model
~~~~~~~~~~~~~~~

``dv/model/tests/test_cluster_model.py`` (pytest) checks the model against
cases worked by hand from the specification: the isolation ET bin edges and
the table entry that fields of 767 and 768 select, an isolated electron, the
tie rule over equal neighbours, phi wrap, rows 0 and 55, saturated seeds
whose isolation comes from the ET before saturation, saturation flags taken
as given, tau isolation sums past 16 bits, 36 seeds in a row, the 1,008
seeds of the densest event, list padding and candidate words, the packing of
slots and list entries against ``vy_pkg``, the em rule and the e/γ seeds it
selects, the isolation tables after reset and after writes, the menu
conditions and terms, and the candidates that ``Backend`` finds on
conditioned towers. Random events are also compared with a plain loop
version of the candidate search.

Candidate testbenches
~~~~~~~~~~~~~~~~~~~~~

The bench of the candidate unit (``dv/tests/unit/cluster``) drives
conditioned rows with the row stream of the front-half benches, the 9x9 sums
of every centre row from ``jets.py`` on ``wsum_i`` exactly ``LAT_WSUM``
clocks after that row, as the jet finder gives them, both settings banks and
the isolation table port. It compares the e/γ and tau slots of every row
with the model ``LAT_CLUSTER`` (9) clocks after the row entered. An event
whose row 0 enters 4 or more clocks after the acknowledge of a table write
must see the write in every row, which is the shortest path in the chip. For
an event with a write acknowledged while its rows pass, the bench models
every table state in between, and each row must match a state no older than
the row before it, so that the rows see the writes in stream order. Reads
must return the last write, and an acknowledge must last one clock.

The bench of the candidate sorter (``dv/tests/unit/cand_sort``) drives rows
of 36 slots and checks the list, its tag and the found count at the pulse,
exactly 7 clocks (``LAT_CLUS_SORT_ROW`` plus ``LAT_SORT_MERGE``) after row 55
entered, and at no other clock. Between pulses the outputs must hold, and
from a reset until the next pulse every output must read zero. The expected
list comes from the model, and the found count is the number of valid slots
of the event, saturating at 1,023. The top level places the same module for
both kinds, so one bench serves both.

Every test runs in the ci suite on seeds 1 and 2 and in the long suite with
the plusarg ``+vy_long`` (``dv/tests/unit/cluster/long`` on seeds 11 to 14,
``dv/tests/unit/cand_sort/long`` on seeds 11 to 13), where the tests marked
take more events or cases.

================================================  ===================  ===============================================================
test                                              ci seeds             checks
================================================  ===================  ===============================================================
cluster ``test_geometry``                         ci 1, 2              lone seeds, equal neighbours in all 8 directions and a plateau,
                                                                       seeds across phi 0, clusters at the eta edges and 36 seeds in a
                                                                       row, in both banks, with the em bit everywhere, only off the
                                                                       highest towers, at random and on alternate pairs of phi
cluster ``test_seed_thresholds``                  ci 1, 2              seeds from 1 to 1,023 at, one below and one above thresholds of
                                                                       1, 100, 300, 1,022 and 1,023, six e/γ and tau threshold pairs,
                                                                       bank 1 with each pair swapped
cluster ``test_isolation_edges``                  ci 1, 2              electrons, saturated seeds alone and with a saturated neighbour
                                                                       in the 3x3, and taus with isolation sums of 65,534, 65,535,
                                                                       65,536 and 73,000, each threshold at the sum and one below it
                                                                       by turns, then above it, then 65,534 and 65,535 on every tau
                                                                       entry (DR11, DR12)
cluster ``test_iso_bins``                         ci 1, 2              ET fields on every isolation ET bin edge up to 2,046 with both
                                                                       isolation sums 3, against tables alternating between 2 and 7 by
                                                                       eta bin and ET bin, random eta bin maps in both banks
cluster ``test_table_access``                     ci 1, 2              all 512 entries read 65,535 after reset, every entry written
                                                                       with junk in bits 31:16 and read back, one entry rewritten with
                                                                       reads between, then an event
cluster ``test_writes_during_events``             ci 1, 2              one to four writes per event that turn entries in use to 0 or
                                                                       65,535, acknowledged from 6 clocks before row 0 to after the
                                                                       last slot row (every fourth clock, every clock long), both
                                                                       banks, few eta bins so that a split shows
cluster ``test_banks``                            ci 1, 2              two banks with their own seed thresholds and eta bin maps, the
                                                                       bank not named by the event in flight rewritten while its rows
                                                                       pass (6 events, 12 long)
cluster ``test_random``                           ci 1, 2              physics-like, fully random, few-valued and near-full-scale
                                                                       events (tau sums above 65,535), random em rates, banks and
                                                                       tables, writes between events, idle rows and sums carrying
                                                                       junk, some gaps (14 events, 160 long)
cluster ``test_reset_mid_event``                  ci 1, 2              resets 1, 30 and 60 clocks after row 0 of an event entered: its
                                                                       rows lost, every table back to 65,535, the events after it exact
cand_sort ``test_directed``                       ci 1, 2              an empty event, one candidate at row 0 and one at row 55, ties
                                                                       across and within rows, saturated entries, 13 candidates one
                                                                       per row, 36 in one row, 36 equal in rows 0 and 55, candidates
                                                                       of ET 0, events of 1,022, 1,023, 1,024 and 1,500 candidates,
                                                                       every slot valid (DR13)
cand_sort ``test_random``                         ci 1, 2              rows from empty to full, ET ties from a small pool, events 81
                                                                       clocks apart or more (120 events, 1,500 long)
cand_sort ``test_stale_empty_slots``              ci 1, 2              empty slots and idle rows carrying random fields, which the
                                                                       valid bit must hide (8 events, 30 long)
cand_sort ``test_reset_mid_event``                ci 1, 2              resets at rows 1, 30 and 55 and one clock before the pulse: no
                                                                       list for the cut event, the events after it exact
cand_sort ``test_outputs_zero_from_reset``        ci 1, 2              every output zero from the first reset, and from resets at nine
                                                                       points between row 0 and after the pulse of an event (40 more
                                                                       long), until the next pulse
cand_sort ``test_reset_rows_after_cut``           ci 1, 2              resets of 2 to 4 clocks at rows 1 to 52 while the rest of the
                                                                       cut event, row 55 and candidates included, keeps coming: no
                                                                       list and outputs zero (25 more cuts long)
================================================  ===================  ===============================================================

These benches were added in this version. Every test of both passed on the
ci seeds in the CI run of this version and on the long seeds on the RTL of
this release (see *Veery-L1T verification*, sections *Run times* and *CI
run*). Their run times are not recorded here.

Aligner
-------

We verify the 36 link receivers and the aligner together in
``dv/tests/unit/aligner``. The harness ``vy_aligner_tb`` connects them as the
top level does, with the reset taken straight from ``rst_ni``, and the test
drives ``run_i``, ``resync_i``, ``lane_enable_i``, ``slot_i``, ``orbit_i``,
``init_done_i`` and ``active_bank_i`` directly, so that a RUN clear, a RESYNC
or a bank change can fall on any clock. The lanes are driven word by word on
exact clocks with the frame builder of the top-level bench (``frame_words``
and ``LaneFrame`` in ``dv/tests/top/vytb/top.py``). The words that each lane
actually took go to ``link.py``, which gives the lock, the lane verdicts and
the released towers.

``alignbench.py`` wraps the model for the bench. The rules for headers and
length errors after phase 69 are in ``link.py`` itself.

Checks
~~~~~~

Every output is compared in every clock from the end of reset:

=========================  ===================================================================
output                     rule
=========================  ===================================================================
``row_ctl_o``              row ``r`` of every event exactly at phase 73 + ``r``, with the first
                           and last flags, and no row in any other clock
tag                        crossing ID of the lock advancing by 9 modulo ``ORBIT``, event
                           number counting released events from 0 after reset, bank equal to
                           ``active_bank_i`` in the clock of row 0 or the one before
``row_towers_o``           the frame words of every good lane, zero for every other lane
``quality_o``              lane bits and flags 5:0 from the verdicts, in the clock of every row
``link_stats_o``           one pulse per event from phase 72 to 152 carrying the 36 verdicts,
                           at the same phase for every event
``searching_o``            high from the first clock of a search to phase 0 of the first event
``locked_o``               high from the clock after phase 0 of the first event
``lane_tready_o``          low in every clock of reset, all ones in every other clock
=========================  ===================================================================

The specification gives no clock for the start of a search, so the bench
accepts ``searching_o`` rising 0 to 4 clocks after RUN, ``INIT_DONE`` and the
end of the last release all allow it, and falling at most 4 clocks after a
RUN clear during a search. A failed search restarts at a clock the
specification leaves open, and the bench accepts any restart from ``q`` =
324 to 410 that yields the lock seen. An event whose phase 0 falls in the
first clock of a stop may start or not.

The harness also asserts that ``tready`` is high outside reset, that no row
or statistics pulse is valid in reset, that a release is 56 back-to-back rows
in order under one tag, and that the statistics pulse lasts one clock.

Tests
~~~~~

===========================  =====================================================================
test                         stimulus
===========================  =====================================================================
``skew_limits_and_tag``      lanes at skews -2, -1, 0 and 12 good and 13 late (DR4), ``ORBIT`` 1,000
                             with a wrap, a bank change in every event, RUN before ``INIT_DONE``,
                             one lane sending its crossing ID plus ``ORBIT``, and two events after
                             the lanes stop
``frame_errors``             CRC, marker, lane number, slot, crossing ID, short and long frames,
                             missing ``tlast``, a stray word, a missing frame, a row one clock late,
                             a header 3 clocks early, a wrong header at phase 69 and at phase 70,
                             and a trailer or length error at phase 70
``run_at_many_clocks``       RUN set at 8 clocks of a skewed event stream (every other clock in
                             the long suite), each run stopped after a few events, and a search
                             stopped by RUN clear (DR1)
``lock_cases``               one lane 40 clocks late, the earliest lane with a bad CRC, a first
                             lane with a wrong crossing ID, a lane missing its frame in window A,
                             no majority in the first search, disabled lanes, ``ORBIT`` 9, and
                             no lane enabled (lock at ``q`` = 405 with crossing ID 0)
``stop_at_release_rows``     RUN clear and RESYNC at release rows 0, 7, 8, 9, 31 and 55 (every
                             row in the long suite), each with one release per started event and,
                             for RESYNC, a new lock after the last release (DR2)
``run_clear_and_set_again``  RUN cleared at phase 10 and set again at phase 40 of an event
``stop_at_phase0``           RUN cleared for one clock at the first phase 0 of a lock and at a
                             later phase 0, and RESYNC at a phase 0, with two lanes at skew -2
                             whose headers come at phase 0: no event starts at these phase 0s, one
                             search follows each stop, and every lane is good after each new lock,
                             so no row taken at such a phase 0 is left in a skew FIFO
``reset_mid_traffic``        reset during a release, a word on every lane in the first clock
                             after it, idle until RUN, then a lock with event numbers from 0
``random_traffic``           jitter of up to 2 clocks, random frame errors on 2 % of the frames,
                             random bank changes, RUN clears, RESYNCs and resets (6 actions, 40 in
                             the long suite)
``resync_during_search``     RESYNC at q 30, 100, 190, 280 and 350 of successive searches (every 23
                             in the long suite): each restart is taken after the delay of the RUN
                             start, ``searching_o`` stays high in every clock, the lock and every
                             row follow the last restart
``enable_while_locked``      ``lane_enable_i`` changed at phase 70 (applies to the event), 73, 74,
                             76 and 80 (the next event), a lane of the upper word, every lane off
                             for one event, lock kept
``slot_while_locked``        ``slot_i`` changed at phase 40 of the event whose frames first carry
                             it, at phases 70 and 73, and at phase 5 among the headers: verdicts
                             follow ``slot_i`` at phase 72 on every lane, lock kept
``event_number_wrap``        long suite only (``dv/tests/unit/aligner/wrap``, seed 11): no lane
                             enabled, 65,544 events, row 0 of every event and every row of the 12
                             events around the wrap, event number from 65,535 to 0
===========================  =====================================================================

Results
~~~~~~~

The ci suite runs seeds 1 and 2 (``make test``). The long suite
(``dv/tests/unit/aligner/long``, ``+vy_long``) runs seeds 11 and 12 and took
about 4.5 minutes a seed in the ``make test-long`` of version 1.0, where
every test of that version passed on all four seeds with no assertion
message. The RTL of version 1.0 showed ``link_stats_o`` at phase 73 and
``searching_o`` rising 1 clock after RUN and 1 or 2 clocks after the end of a
release. ``stop_at_phase0`` was added in this version. On version 1.1 all
12 tests passed on both long seeds with no assertion message (see *Run
times* in the verification notes).

``event_number_wrap`` runs in the long suite only and took 27 minutes (5.3
million clocks, ``make test-long`` of version 1.0) on a loaded machine. Its
directory sets a time limit of 90 minutes.

``run_clear_and_set_again`` found that a RUN clear undone before the next
phase 0 was lost, so the events went on with the old lock. The aligner now
holds the clear until that phase 0, as it does a RESYNC.

Not covered:

* The overflow verdict. No lane traffic, legal or broken, reaches it (the
  skew FIFO proof of ``make formal``), so the bench cannot fill a skew FIFO
  from the ports.
* Changes of ``orbit_i`` while locked, and of ``lane_enable_i`` and
  ``slot_i`` during a search.
* The wrap of the 16-bit event number runs in the long suite only, since it
  needs 65,536 events (5.3 million clocks).
* Line and branch coverage. ``make coverage`` measures it by running these
  tests under Verilator (*Line and branch coverage*).

Back-half units
---------------

We verify the back half of the event path (calibration, sorting, energy
sums, pair masses, menu, throttle, record output) and the register block
with one cocotb testbench per unit. Each testbench drives the packed-struct
ports of its unit directly, in the event timing of the top level, and
compares every result with the Python transaction model in
``dv/model/vymodel``. The model and the tests are written from
*Veery-L1T functional specification* and *Veery-L1T interface*. The RTL
bodies were not read. Expected values come from the model, and for the pair
masses also from a float64 NumPy evaluation of the formula.

Reference model
~~~~~~~~~~~~~~~

================  ================================================================
file              content
================  ================================================================
``settings.py``   ``Settings`` with the fields and defaults of ``settings_t``, packing
                  to the ``settings_t`` bit vector and the bit offset of every
                  field, the depth rule of ``CFG_ERROR``
``regs.py``       register map, staging words of a settings set, APB writes between
                  two sets, implemented bits, table window addresses
``calib.py``      ET bins and the calibration LUT with clamp and saturation bypass
``sort.py``       jets, their 32-bit record form, the event list order
``sums.py``       cos and sin tables, HT, MHT and the pass bits
``mass.py``       the bit-exact m² code, code decoding, float64 reference, pairs,
                  maximum and window counts
``menu.py``       jet, e/γ and tau conditions, items of seven terms and the
                  fractional prescalers with state
``throttle.py``   buckets, trigger rules, DAQ busy, eligibility and veto causes
``record.py``     the 59-word record, found counts and candidate words included
``clusters.py``   e/γ and tau candidates, isolation tables and lists (section
                  *Electron, photon and tau candidates*)
``backend.py``    ``Backend``, holding the LUT, the isolation tables, prescalers and
                  buckets, from the jet candidates and conditioned towers of an
                  event to its decision and record
================  ================================================================

Every unit that has settings takes its own settings struct of both banks
(the sorters and the record output have none). The testbenches drive it
with ``pack_unit_banks`` of ``dv/tests/top/vytb/svpack.py``, which takes
the fields of the unit struct from the package through the package parser
and their values from two model ``Settings`` objects at the ``settings_t``
positions of those fields. A nested struct that is not a field
of ``settings_t`` (the ``hot`` fields of the conditioner) is taken field by
field, so no struct layout is written twice.

The packing in ``settings.py`` and the staging layout in ``regs.py`` are
checked against the RTL by the register block test. It puts both banks
together from the eight unit settings ports, fails if a bit of
``settings_t`` reaches no port or two ports disagree on a bit (``calib_bin``
goes to two units), and compares them with the model after reset (the
defaults of the specification) and after commits of random settings written
through the staging registers, so every field of ``settings_t`` is compared
bit for bit.

``dv/model/tests/test_back_model.py`` checks the model against facts that do
not come from it:

* every pair 5 or more rows or phi apart, over all dEta and dPhi, within
  2^-11 of float64, the DR8 pair (ET 40 and 30, dEta 0, dPhi 5) included,
* codes that order as their values,
* the cosh and cos tables of the masses and the cos and sin tables of the
  sums against 200-bit arithmetic,
* one accept every 125 events for cost 1,500, credit 12 and depth 1,511,
  and the depth rule at 1,510 and 1,511,
* accepted bytes over any run of T events at most credit times T plus depth,
  and levels between zero and the depth,
* exactly ``floor(256 n / P)`` passes after ``n`` true events for whole and
  fractional ratios,
* the ET bin edges, the identity LUT clamp of a raw ET of 82,782 (DR7), the
  record layout with the found counts and candidate words, and the register
  map round trip,
* the width and field positions of ``settings_t`` against the package, field
  by field, and the reset values of the candidate settings.

``dv/model/tests/test_register_map.py`` reads the register map independently
from three sources: the register tables of *Veery-L1T interface*, the defines
of the C header, and the localparams of ``vy_pkg`` and ``vy_reg_pkg`` as slang
evaluates them. It fails on a register, field, array size or enumerated kind
that one source lacks, on any difference in offset, bit position, width,
access or reset value, and on a table row, define or localparam it cannot
read. It also compiles the header with ``gcc -std=c99 -Wall -Wextra -Werror``
and checks that ``ID`` reads "VY" version 1.1 in all three. The header
carries no access type, and the package holds neither the access nor the
reset value of a live control register, so the check reads those from the
decode, read-back and reset of the register block. The same file compares
the addresses, implemented bits, reset values and regions of ``regs.py`` with
the interface note, every entry of every table window included, and takes
random settings, candidate fields included, through the staging words and
back.

``dv/model/tests/test_lock_model.py`` checks the lock search of the model
against cases worked by hand from the specification: an enable turned off at
``q`` 321, 322 or 325, a lane disabled at its headers and enabled by
``q`` = 323, no lane enabled at ``q`` = 323, SLOT changed between two headers
and ORBIT taken again at a restart. ``dv/model/tests/test_spy_clear_model.py``
checks the spy buffer word image, the figures each event adds to the counters
and the counter values allowed after a ``COUNTER_CLEAR``, against values
worked by hand from the specification.

Running
~~~~~~~

A unit runs with ``python3 dv/sim/run_suite.py --suite ci jet_sort`` (or any
other unit directory name). The ``long`` suite runs the same modules with the
plusarg ``+vy_long``, which raises the event counts, on seeds 2 and 3 (the
register block on seed 2). Every
test starts from random register state and runs with the assertions of the
RTL on. The model checks run with ``python3 -m pytest -q dv/model``.

Timing that the tests hold the units to:

==================  ===============================================================
unit                rule checked on every event
==================  ===============================================================
``vy_jet_calib``    row and slots leave exactly 4 clocks after they enter
``vy_jet_sort``     list exactly 7 clocks after row 55 enters, and at no other time
``vy_energy_sums``  sums exactly 11 clocks after the list
``vy_pair_mass``    masses exactly 11 clocks after the list
``vy_menu``         fired items exactly 3 clocks after the masses, each candidate list
                    pulse 0 to 11 clocks before the jet list of its event
``vy_throttle``     decision exactly 3 clocks after the menu result
``vy_jet_out``      record written in the clock after the decision, word 0 no earlier
                    than 3 clocks after it, AXI4-Stream payload held until its
                    handshake, candidate lists and found counts taken at their pulses
``vy_ctrl``         2 wait clocks for a write or an error and 3 for a register read,
                    live outputs and pulses in the clock of ``pready_o``, the copy of a
                    commit in the clock after ``pready_o`` of the ``COMMIT`` write to a
                    free bank, or in the second clock after the decision that frees it,
                    a table access complete only after the acknowledge of its unit
==================  ===============================================================

Tests
~~~~~

Pair masses (``dv/tests/unit/pair_mass``):

* ``directed_pairs`` sends the DR8 pair at dEta 0 and dPhi 5 and at dEta 5
  and dPhi 0, the smallest ET pair, a saturated pair at dEta 55, the largest
  unsaturated value, phi 0 with phi 71, a valid jet of ET 0, a full list and
  an empty list. Window limits are placed on codes that occur and next to
  them, so both inclusive edges are hit.
* ``random_lists`` sends 1,000 lists (20,000 in the long suite), one per
  event, in both banks with their own windows. Most lists are real ones
  (sorted, jets at least 5 rows or phi apart, empty entries last). The rest
  place jets anywhere, with empty entries that carry stale fields.
* ``lists_eleven_apart`` sends 300 lists 11 clocks apart, the closest
  spacing the engine is documented to take, with fixed banks.
* ``reset_mid_event`` resets the engine while a list is in its pipeline. No
  masses may follow, and the lists after the release must be exact.
* Every pair is compared bit for bit (code and dEta), with the maximum and
  the 8 window counts. Every valid unsaturated pair is also decoded and
  compared with float64. A pair 5 or more rows or phi apart fails beyond
  2^-11, and the worst error is printed. Closer pairs have no target and
  their worst error is only printed.

Sorting (``dv/tests/unit/jet_sort``):

* ``directed_events`` covers an empty event, one jet in row 55 at phi 71,
  equal ET across rows and phi (including phi 0 and 71), saturated jets,
  13 jets one per row and a row of 14 jets.
* ``random_events`` runs 200 events (3,000 long) back to back, 81 clocks
  apart, mixing rows of up to 14 jets at least 5 phi apart, sparse events,
  events with many ET ties and empty events. Empty slots carry stale
  fields.
* ``dense_rows`` fills all 18 slots of every row. Real rows never hold this
  many, but the compaction allows it.
* ``reset_mid_event`` cuts events at rows 1, 30 and 55 with a reset. They
  give no list, and the events after them are sorted as usual.

Throttle (``dv/tests/unit/throttle``):

* ``steady_125`` checks the accepts of the unit itself at events 124, 249
  and so on, 125 apart, for cost 1,500, credit 12 and depth 1,511 (DR6).
* ``depth_and_credit_edges`` covers a depth below the cost, a global bucket
  that limits while the item buckets fill, and the zero-suppressed count up
  to 4,032 in the cost.
* ``trigger_rules`` steps through ``(N, W)`` of (1, 1), (1, 2), (2, 5),
  (3, 3), (16, 20), (2, 150) and four rules at once. The long suite adds
  (4, 4,095).
* ``rule_fields_out_of_range`` programs rules with ``MAX_ACCEPTS`` above 16
  (17, 20 and 31), 0, a ``WINDOW`` of 0 and of 4,095, one at a time and
  mixed, and switches banks between (31, 30) and (3, 0) under busy. The long
  suite adds the reopening of the 4,095-event window.
* ``busy_and_veto_causes`` toggles DAQ busy between events and mixes every
  veto cause. Busy is held from 8 clocks before the menu result to the
  decision, so the synchronizer delay does not enter the check.
* ``random_buckets`` and ``bucket_bounds_fixed`` run random costs, credits,
  depths, rules, busy and items, and check accepted bytes over windows of
  1 to 500 events against credit times T plus depth.
* ``busy_every_clock_near_decision`` drives DAQ busy clock by clock from 5
  clocks before to 5 after each decision: one-clock pulses and one-clock gaps
  at every offset, both alternating patterns and 60 random ones (300 long).
  The model takes busy from the clock three before the decision, phase 172 at
  the top level, so a wrong sampling clock changes the accepts.
* ``reset_restarts_buckets`` resets after one accept under a rule of one
  accept in 300 events. The next accept must come 124 events after the
  release, which needs empty buckets and an empty rule history, and a menu
  result in flight at the reset must give no decision.

Calibration (``dv/tests/unit/jet_calib``):

* ``identity_after_reset`` checks the identity LUT, the clamp above 65,535
  with its flag, and the saturated bypass, in both banks with different eta
  bin maps.
* ``write_right_after_reset`` raises a LUT write in the clock of the reset
  release. It must be acknowledged after ``init_done_o``, read back and be
  used by the next event (DR5).
* ``programmed_lut`` writes and reads back all 1,024 fields, runs random
  events, and then one event per eta bin with raw ET on every ET bin edge,
  one below it and one above it.
* ``clamp_and_bypass`` covers the largest multiplier and offset, the most
  negative offset and results on both sides of 65,535.
* ``access_during_rows`` raises writes and reads at rows spread over an
  event. The rows after the write may show the old or the new entry, and the
  longest wait for an acknowledge is printed (60 clocks at most).
* ``write_between_rows`` raises a multiplier write at rows spread over
  events whose rows hold a candidate in every fourth row, all in the written
  entry. Every write must land between two candidate rows of its event, the
  rows that enter before its acknowledge must take the old entry and the
  rows from the acknowledge on the new one.
* ``reset_restores_identity`` resets in the middle of an event after LUT
  writes. Rows in flight are lost, and the LUT reads identity again.

Energy sums, menu, record output and register block:

* ``vy_energy_sums``: full-scale lists, one jet at every phi, opposite jets,
  the ET threshold and eta range at their edges, and random lists with the
  HT and MHT2 thresholds on, just below and just above the actual sums, in
  both banks, with lists 2 to 13 clocks apart, a reset with lists in
  the pipeline, and outputs that read zero from reset until the first pulse,
  also after a reset in traffic.
* ``vy_menu``: random conditions and items in both banks, every term alone
  at its edge, 32 prescaler ratios (whole, fractional and below 256) with
  exact pass counts, ratios changed by a bank switch while the
  accumulators hold remainders, and a reset that clears the accumulators.
  The candidate tests place e/γ and tau conditions on the edges of the
  lists they drive (ET at the field of a listed candidate or one above it,
  row ranges that start or end on its row or one past it, the isolation bit
  either way) with minimum counts at, below and above the count, drive lists
  of 0, 1, 11 and 12 candidates against minima of 0, 1, 12 and 13, mix
  candidate terms with jet, HT, MHT, mass and veto terms in random menus,
  and move each list pulse from 0 to 11 clocks before the jet list, with
  lists that change from event to event so that a menu holding the lists of
  another event fires wrongly.
* ``vy_jet_out``: records with tready held high (59 words on 59 clocks),
  random backpressure at several duty cycles, a long stall that drops
  records, tready released so that word 58 is taken in the clocks around the
  next write, and a reset in the middle of a record. Drops are replayed from
  the observed handshakes with the slot rule of the interface, and every
  record is compared word for word, the drop bit included. Every event
  carries random candidate lists and found counts. The candidate tests drive
  found counts of 0, 1, 11, 12 and 1,023 with empty, partly filled and full
  lists of extreme entries and read word 0 and ``tlast`` on word 58 alone,
  move each list pulse between phase 147 and the jet list while the record
  before is still being written, and with tready high require no drop and
  one slot hold for every record, above 59 and below 162 clocks. One test
  requires the slot to be held exactly 120 clocks from the decision to the
  handshake of word 58, and word 0 no earlier than 62 clocks after the
  decision, as the interface gives.
* ``vy_ctrl``: reset values of every register with an access in the first
  clock after reset, all staging registers with byte strobes, PSLVERR for
  holes, unaligned addresses, read-only registers and table rules with
  nothing changed, live registers and the one-clock pulses, the spy
  registers (live status, ``SPY_DATA`` reads that advance and wrap
  ``SPY_ADDR``, a refused ``SPY_DATA`` write), commits while
  idle and under traffic (a second commit pends, a staging write waits and
  misses the copy, the copy goes only into a bank with no event in flight),
  ``CFG_ERROR`` with depth 1,510 and 1,511 against cost 1,500 and credit 12,
  every counter after random events, ``COUNTER_CLEAR`` against increments on
  every clock around it, and the table windows with their unit addresses
  and the wait for ``INIT_DONE``. The 16-bit lane counter limit
  (``lane_counter_saturates``) is a module of its own that only the long
  suite runs. The candidate tests check the reset value, implemented
  bits and byte strobes of every new staging register with the banks left
  alone until a commit, that ``0x140C + 0x10 * i`` is now ``ITEM_CLUSTER[i]``
  while ``0x138C + 0x10 * c`` stays a hole, that the candidate fields reach
  the unit settings ports in the model's packing at a commit (every field at
  its largest value included), both isolation windows entry by entry with their
  table addresses, refused strobes, the wait for ``INIT_DONE`` and the last
  write read back, LUT, mask and isolation accesses in random order, each on
  its own port and never two ports at once, and ``ID`` reading
  ``0x56590101`` (version 1.1) and refusing writes.

Results
~~~~~~~

In version 1.0 all back-half tests passed in the ci suite on seed 1
(``make test``) and in the long suite on seeds 2 and 3 (``make test-long``,
the register block on seed 2), with no assertion message. The times are
wall-clock times of one seed on a shared machine, from those runs, with the
number of tests of that version where it has grown since. The menu,
record output and register block benches gained the candidate tests in this
version, and the calibration bench gained ``write_between_rows`` with the
table write ports. Every back-half test passed on the ci seed in the CI run
of this version and on the long seeds on the RTL of this release. The long
seeds of every back-half bench but the jet sorter's also passed on version
1.1 before the table write ports (see *Veery-L1T verification*, sections
*Run times* and *CI run*). The ci times of this version are not recorded
here.

==================  =====  ================  ================
unit                tests  ci time (s)       long time (s)
==================  =====  ================  ================
``vy_pair_mass``    4      32                240
``vy_jet_sort``     4      19                55
``vy_throttle``     9      52 (8 tests)      85 (8 tests)
``vy_jet_calib``    7      24 (6 tests)      15 (6 tests)
``vy_energy_sums``  5      14                10
``vy_menu``         9      27 (5 tests)      30 (5 tests)
``vy_jet_out``      9      22 (5 tests)      15 (5 tests)
``vy_ctrl``         18     36 (13 tests)     45 (13 tests)
==================  =====  ================  ================

In the version 1.0 runs the worst relative error of the pair-mass engine for
pairs 5 or more rows or phi apart was 6.6e-5 (0.135 of the 2^-11 target)
over 1,000 lists on the ci seed (``make test``) and 6.8e-5 (0.139 of the
target) over 20,000 lists on each long seed (``make test-long``). The DR8
pair was decoded at 224.854 against 224.861 (3.5e-5). Pairs closer than 5
rows and 5 phi have no target, and their worst error was 1.5e-3, set by the
rounding of the cos table at dPhi 1.

Not covered by these tests:

* DAQ busy changing near the decision is covered by
  ``busy_every_clock_near_decision`` only. The other unit tests hold busy
  steady from 8 clocks before each menu result.
* Saturation of the 32-bit counters. The 16-bit lane counter limit runs in
  the long suite, and every counter limit is proved at reduced widths
  (``make formal``).
* The back half as one chain. The top-level tests run ``Backend`` on the
  events of the front-half model.
* The earliest start of a record under backpressure. With tready held high
  one record output test requires word 0 no earlier than 62 clocks after the
  decision, as *Veery-L1T interface* gives it, and the other tests check only
  that word 0 comes no earlier than 3 clocks after it.
* A found count of 1,023 from the candidate sorter itself. The record output
  tests drive the counts directly, and the candidate sorter reaches 1,023 in
  its own unit test only (see *Veery-L1T verification*, section *Not
  covered*).
* Line and branch coverage. ``make coverage`` measures it by running these
  tests under Verilator (*Line and branch coverage*).
