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

* ``geometry.py`` holds the tower grid and the row positions ``u(r)`` of the
  specification's section *Geometry*. Every other file takes the row count
  from it.
* ``frames.py`` builds tower words with even parity, headers, and frames with
  the zlib CRC over words 0 to 64 taken little-endian.
* ``link.py`` splits the words that each lane actually took into receiver
  frames (length and marker rules included), predicts the lock from the
  search windows, and gives each lane its verdict for an event from the
  phase-0 clock.
* ``towers.py`` conditions a released event, with the em bit of every tower
  it keeps, and forms the quality word and the zero-suppressed count.
* ``hotmon.py`` keeps the occupancy counts and auto-mask bits.
* ``jets.py`` forms the 9x9 sums, the four strips, the local maximum with all
  80 comparisons per centre as the specification states them, pile-up, seed
  with the seed-row range, and the 18 slots of a row. Its 9x9 sums are also
  the expected window sums that the jet finder passes to the candidate unit.

We check the model itself in ``dv/model/tests/test_front_model.py`` (pytest,
a few seconds): the CRC against a bitwise CRC-32 and the check value of
``123456789``, parity, header fields, conditioning of hand-built towers, the
hot-tower window with a zeroed lane inside it, the release of a quiet tower,
a stuck saturation bit, lone towers (row 63 included), rectangular plateaus
(one across phi 0) that resolve to their first corner, a full ring without a
maximum, equal pairs at all 80 offsets, and random events against a plain
loop version of the jet finder. Local maxima of random events keep at least
5 rows or 5 phi apart.

Front-half testbenches
~~~~~~~~~~~~~~~~~~~~~~

Both drive the row stream cycle by cycle (``dv/tests/top/vytb/rowstream.py``)
and compare every output row in the clock the latency constants of
``vy_pkg`` give. The row count, the forward rows and the row control with
its last-row flag come from ``dv/tests/unit/backtb``, which reads them from
``vy_pkg`` and stops every unit test before it starts when the model's
``geometry.py`` differs from the package (row count, forward rows, ``u(r)``,
dEta width and largest dEta). The conditioner bench compares the em bit of
every tower with ET and saturation, and its random test draws the em rule of each bank.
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
jet_finder ``test_bank_isolation``                ci 1, 2              the seed threshold and seed-row range of the bank not named by
                                                                       the event in flight are rewritten while its rows pass
jet_finder ``test_reset_mid_traffic``             ci 1, 2              reset in the middle of an event, then events that must match
                                                                       the model with no stale line buffer content (DR3)
jet_finder ``test_forward_rows``                  ci 1, 2              a jet in every forward row (phi 0 and 71 among them), clusters
                                                                       that straddle the boundaries 3/4 and 59/60 and phi 0 at the
                                                                       same time, and equal towers across each boundary (straight,
                                                                       diagonal and across phi 0) under the tie rule
jet_finder ``test_seed_rows``                     ci 1, 2              ``SEED_ROW_MIN`` and ``SEED_ROW_MAX`` at 0 and 63, at 4 and 59,
                                                                       at single rows (0, 3, 4, 59, 60, 63), at both sides of each
                                                                       boundary, over the forward rows of each side, and with the
                                                                       minimum above the maximum, on events with a local maximum in
                                                                       every row and on physics-like events, each event in its own
                                                                       bank while the other is rewritten (60 random ranges and every
                                                                       single row more long)
jet_finder ``test_flush_back_to_back``            ci 1, 2              events exactly 81 clocks apart whose last 8 rows and first 8
                                                                       rows are full, with seed-row ranges at the edges (0 to 7, 56
                                                                       to 63, row 0 alone): the flush rows of one event never reach
                                                                       row 0 of the next (8 events, 24 long)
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
tower_cond ``test_forward_rows``                  ci 1, 2              the manual mask written and read back over all 64 rows (rows 0
                                                                       and 63, rows 31 and 32 at the split of the array), hot towers
                                                                       in seven forward positions auto-masked and then quiet, parity
                                                                       errors, saturation and a CRC-zeroed lane in forward rows, the
                                                                       hot memory of every forward row read back (12 events, 30
                                                                       long)
tower_cond ``test_zs_count_every_tower``          ci 1, 2              every tower above the threshold (0, and 999 in the other bank)
                                                                       gives a zero-suppressed count of 4,608, and a late lane takes
                                                                       its 128 towers off it
================================================  ===================  ===============================================================

On the units as changed for version 1.2, every test of both benches passed
on the ci seeds 1 and 2, and in the long suite on seeds 11 to 14 (jet
finder) and 11 to 13 (conditioner).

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
tie rule over equal neighbours, phi wrap, rows 4 and 59 beside empty forward
rows, saturated seeds whose isolation comes from the ET before saturation,
saturation flags taken as given, tau isolation sums past 16 bits, 36 seeds in
a row, the 1,008 candidates of the densest event with the forward seeds left
out, list padding and candidate words, the packing of
slots and list entries against ``vy_pkg``, the em rule and the e/γ seeds it
selects, the isolation tables after reset and after writes, the menu
conditions and terms, and the candidates that ``Backend`` finds on
conditioned towers. Random events are also compared with a plain loop
version of the candidate search, which skips the seeds of the forward rows.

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
must return the last write, and an acknowledge must last one clock. In
every test the bench also requires every slot of the forward rows (0 to 3
and 60 to 63) to be empty, whatever the model gives, because a seed there is
never a candidate. The found count of an event is the number of valid slots
that the sorter receives, so an empty forward slot is also a candidate left
out of the found count.

The bench of the candidate sorter (``dv/tests/unit/cand_sort``) drives rows
of 36 slots and checks the list, its tag and the found count at the pulse,
exactly 7 clocks (``LAT_CLUS_SORT_ROW`` plus ``LAT_SORT_MERGE``) after row 63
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
                                                                       seeds across phi 0, clusters at the eta edges and at the
                                                                       central rows next to the forward rows, 36 seeds in a row (rows
                                                                       4, 10, 30, 55 and 59), in both banks, with the em bit everywhere, only off the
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
cluster ``test_forward_rows``                     ci 1, 2              strong e/γ and tau seeds in every forward row, offered and never
                                                                       kept, equal towers across both boundaries (the forward tower
                                                                       wins at 3/4, the central one at 59/60), and central seeds in
                                                                       rows 4, 5, 58 and 59 with forward towers in their 3x3, 5x5 and
                                                                       9x9 sums, the seeds of rows 4 and 59 passing and then failing
                                                                       isolation with the threshold at the sum and one below it, then
                                                                       random events (3, 9 long)
cand_sort ``test_directed``                       ci 1, 2              an empty event, one candidate at row 0 and one at row 63, ties
                                                                       across and within rows (rows 56, 60 and 63 among them),
                                                                       saturated entries, 13 candidates one per row, 16 in rows 56 to
                                                                       63, 36 in one row, 36 equal in rows 0 and 63, candidates
                                                                       of ET 0, events of 1,022, 1,023, 1,024 and 1,500 candidates,
                                                                       every slot valid (DR13)
cand_sort ``test_random``                         ci 1, 2              rows from empty to full, ET ties from a small pool, events 81
                                                                       clocks apart or more (120 events, 1,500 long)
cand_sort ``test_stale_empty_slots``              ci 1, 2              empty slots and idle rows carrying random fields, which the
                                                                       valid bit must hide (8 events, 30 long)
cand_sort ``test_reset_mid_event``                ci 1, 2              resets at rows 1, 30, 55 and 63 and one clock before the pulse: no
                                                                       list for the cut event, the events after it exact
cand_sort ``test_outputs_zero_from_reset``        ci 1, 2              every output zero from the first reset, and from resets at nine
                                                                       points between row 0 and after the pulse of an event (40 more
                                                                       long), until the next pulse
cand_sort ``test_reset_rows_after_cut``           ci 1, 2              resets of 2 to 4 clocks at rows 1 to 60 while the rest of the
                                                                       cut event, row 63 and candidates included, keeps coming: no
                                                                       list and outputs zero (25 more cuts long)
cand_sort ``test_short_events``                   ci 1, 2              events of one and two rows with 0 to 11, 12, 13 to 72
                                                                       candidates, back to back and after gaps, between full events
================================================  ===================  ===============================================================

These benches were added in version 1.1. Every test of both passed on the
ci seeds in the CI run of version 1.1 and on the long seeds on the RTL of
that release (see *Veery-L1T verification*, sections *Run times* and *CI
run*). Their run times are not recorded here.

On version 1.2 every test of both benches passed on the ci seeds 1 and 2.
In the long suite every candidate unit test passed on seeds 11 to 14 and
every candidate sorter test on seeds 11 and 12. The sorter run of seed 13
was stopped before it ended and is not counted.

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
length errors after phase 71 are in ``link.py`` itself.

Checks
~~~~~~

Every output is compared in every clock from the end of reset:

=========================  ===================================================================
output                     rule
=========================  ===================================================================
``row_ctl_o``              row ``r`` of every event exactly at phase 75 + ``r``, with the first
                           and last flags, and no row in any other clock
tag                        crossing ID of the lock advancing by 9 modulo ``ORBIT``, event
                           number counting released events from 0 after reset, bank equal to
                           ``active_bank_i`` in the clock of row 0 or the one before
``row_towers_o``           the frame words of every good lane, zero for every other lane
``quality_o``              lane bits and flags 5:0 from the verdicts, in the clock of every row
``link_stats_o``           one pulse per event from phase 74 to 154 carrying the 36 verdicts,
                           at the same phase for every event
``searching_o``            high from the first clock of a search to the period start of the
                           first event
``locked_o``               high from the clock after the period start of the first event
``lane_tready_o``          low in every clock of reset, all ones in every other clock
=========================  ===================================================================

The specification gives no clock for the start of a search, so the bench
accepts ``searching_o`` rising 0 to 4 clocks after RUN, ``INIT_DONE`` and the
end of the last release all allow it, and falling at most 4 clocks after a
RUN clear during a search. A failed search restarts at a clock the
specification leaves open, and the bench accepts any restart from ``q`` =
324 to 410 that yields the lock seen. An event whose period start falls in
the first clock of a stop may start or not.

The harness also asserts that ``tready`` is high outside reset, that no row
or statistics pulse is valid in reset, that a release is 64 back-to-back rows
in order under one tag, and that the statistics pulse lasts one clock.

Tests
~~~~~

===================================  =====================================================================
test                                 stimulus
===================================  =====================================================================
``skew_limits_and_tag``              after 4 events with every lane at skew 0 for the lock, lanes at skews
                                     -6, -1, 0 and 6 good and 7 late (DR4), ``ORBIT`` 1,000 with a wrap, a
                                     bank change in every event, RUN before ``INIT_DONE``, one lane
                                     sending its crossing ID plus ``ORBIT``, and two events after the
                                     lanes stop
``frame_errors``                     after 4 events with every lane at skew 0 for the lock, CRC, marker,
                                     lane number, slot, crossing ID, short and long frames, missing
                                     ``tlast``, a stray word, a missing frame, a row one clock late, a
                                     header 7 clocks early, a wrong header at phase 71 and at phase 72,
                                     and a trailer or length error at phase 72
``run_at_many_clocks``               RUN set at 8 clocks of a skewed event stream (every other clock in
                                     the long suite), each run stopped after a few events, and a search
                                     stopped by RUN clear (DR1)
``lock_cases``                       one lane 40 clocks late, the earliest lane with a bad CRC, a first
                                     lane with a wrong crossing ID, a lane missing its frame in window A,
                                     no majority in the first search, disabled lanes, ``ORBIT`` 9, and no
                                     lane enabled (first period start at ``q`` = 405, phase 0 at 409,
                                     crossing ID 0)
``stop_at_release_rows``             RUN clear and RESYNC at release rows 0, 1, 2, 3, 31, 55 and 63 (every
                                     row in the long suite), each with one release per started event and,
                                     for RESYNC, a new lock after the last release (DR2)
``run_clear_and_set_again``          RUN cleared at phase 10 and set again at phase 40 of an event
``stop_at_period_start``             RUN cleared for one clock at the first period start of a lock and at
                                     a later period start, and RESYNC at a period start, with two lanes 6
                                     clocks before the phase 0 that the lock rule gives for the skews of
                                     the others, whose headers leave their receivers at the period start:
                                     no event starts at these period starts, one search follows each stop,
                                     and every lane is good after each new lock, so no row taken at such a
                                     period start is left in a skew FIFO
``reset_mid_traffic``                reset during a release, a word on every lane in the first clock after
                                     it, idle until RUN, then a lock with event numbers from 0
``random_traffic``                   jitter of up to 2 clocks within skews -2 to 4, random frame errors
                                     (lanes 7 to 14 clocks late among them) on 2 % of the frames, random
                                     bank changes, RUN clears, RESYNCs and resets (6 actions, 40 in the
                                     long suite)
``resync_during_search``             RESYNC at q 30, 100, 190, 280 and 350 of successive searches (every
                                     23 in the long suite): each restart is taken after the delay of the
                                     RUN start, ``searching_o`` stays high in every clock, the lock and
                                     every row follow the last restart
``enable_while_locked``              after 4 events with every lane at skew 0 for the lock,
                                     ``lane_enable_i`` changed at phase 72 (applies to the event), 75, 76,
                                     78 and 80 (the next event), a lane of the upper word, every lane off
                                     for one event, lock kept
``slot_while_locked``                after 4 events with every lane at skew 0 for the lock, ``slot_i``
                                     changed at phase 40 of the event whose frames first carry it, at
                                     phases 72 and 75, and at phase 5 among the headers: verdicts follow
                                     ``slot_i`` at phase 74 on every lane, lock kept
``skew_limit_every_row``             after 4 events with every lane at skew 0 for the lock, lanes 6 clocks
                                     late (on time in every row) and 7 late (zeroed as late), lanes 6
                                     clocks early, lanes that jump between 6 late and 6 early from event
                                     to event in both orders, and lanes whose row 0, a middle row or row
                                     63 reaches its due clock exactly or one clock after it, with row 0 of
                                     every event released at phase 75 and row 63 at phase 138 (12 events,
                                     20 long)
``frame_store_reuse``                after 8 events with every lane at skew 0 for the lock, events back to
                                     back with every lane 6 clocks early, every lane 6 late, every lane
                                     jumping between the two from event to event, and the lanes split
                                     between the two by parity and swapped, so that the next event writes
                                     each row of the 64-row frame store as soon as the limits allow after
                                     its release (15 events, 45 long)
``jitter_during_search``             RUN set once ``INIT_DONE`` is, the other controls at their reset
                                     values, every lane 2 clocks early until ``locked_o`` is seen high and
                                     then at its static skew of lane mod 5: phase 0 two clocks before the
                                     nominal header, every lane good in every event, crossing IDs across
                                     the ``ORBIT`` wrap, at least 4 events after the lock
                                     (``test_aligner_search.py``)
``lane_absent_from_search``          lanes 0, 17 and 35 in turn at the nominal header and the other 35
                                     lanes 4 clocks later, that lane disabled until ``locked_o`` is seen
                                     high, or sending its frames with one CRC bit flipped until then (six
                                     runs): phase 0 on the 35 lanes, that lane good with its header at
                                     phase -4 in every event once enabled, or from its first clean frame
                                     on (``test_aligner_search.py``)
``early_lane_outside_span``          one lane 1, 3 or 6 clocks before the jitter limit and the other 35 at
                                     it during the search (1 to 6 on lanes 0, 17 and 35 in the long
                                     suite), and lane 35 at ``ORBIT`` 9: phase 0 on the 35 lanes, every
                                     lane good at skew lane mod 5 after the lock
                                     (``test_aligner_search.py``)
``majority_across_block``            majority candidates at ``h`` 80 and 0 in both scan orders, and at
                                     ``h`` 75, 78 and 0, with ``b`` wrapping below 0: phase 0 on the ``h``
                                     0 lanes at ``q`` = 409 with their crossing ID
                                     (``test_aligner_search.py``)
``majority_threshold``               19 lanes 4 clocks after 17 (lock on the 19), 18 after 18 (lock on the
                                     earlier), and 18 and 18 lanes 7 clocks apart: no lock, and a second
                                     search locks once the late lanes are at skew 4
                                     (``test_aligner_search.py``)
``early_candidates_counting_fewer``  three lanes early with a crossing ID 9 low (lock at skew 3, header
                                     verdict on them), and a lane early with a bad CRC that still takes
                                     part, so 18 of 36 is no majority (``test_aligner_search.py``)
``disabled_lanes_set_majority``      6 or 7 lanes disabled with clean frames at skew 0: 16 of 30 and 15 of
                                     29 at skew 4 win, 14 of 29 do not (``test_aligner_search.py``)
``equal_headers_scan_order``         groups of 12 at -2, 0 and 2 with the winner first or last in the
                                     scan, and 19 lanes whose crossing ID rises by 27 from window B: lock
                                     at skew 0 on the window A numbering (``test_aligner_search.py``)
``event_number_wrap``                long suite only (``dv/tests/unit/aligner/wrap``, seed 11): no lane
                                     enabled, 65,544 events, row 0 of every event and every row of the 12
                                     events around the wrap, event number from 65,535 to 0
===================================  =====================================================================

Results
~~~~~~~

The test files hold 22 tests, 14 in ``test_aligner.py`` and 8 in
``test_aligner_search.py``. The ci suite runs all 22 on seeds 1 and 2
(``make test``), the long suite (``dv/tests/unit/aligner/long``,
``+vy_long``) runs them on seeds 11 and 12, and ``dv/tests/unit/aligner/wrap``
runs the one test of ``test_aligner_wrap.py`` on seed 11. These are counts of
the test files, not of a run.

The long suite took about 4.5 minutes a seed in the ``make test-long`` of
version 1.0, where
every test of that version passed on all four seeds with no assertion
message. The RTL of version 1.0 showed ``link_stats_o`` at phase 73 and
``searching_o`` rising 1 clock after RUN and 1 or 2 clocks after the end of a
release. ``stop_at_period_start`` was added in version 1.1. On version 1.1 all
12 tests passed on both long seeds with no assertion message (see *Run
times* in the verification notes).

On version 1.2 all 14 tests passed on the ci seeds 1 and 2, and the whole
long suite passed on seed 11. On seed 12 the long suite was stopped after
its first 6 tests, all passed, to leave the machine to the other benches,
and ``skew_limits_and_tag``, ``frame_errors``, ``skew_limit_every_row`` and
``frame_store_reuse`` then passed with ``+vy_long``. The other tests of seed
12 were not run long on version 1.2. ``frame_store_reuse`` first ran with every lane 2 clocks early
during the search, so the lock placed phase 0 there and the lanes 4 clocks
late afterwards were 6 late. It now locks on lanes at skew 0.

``event_number_wrap`` runs in the long suite only and took 27 minutes (5.3
million clocks, ``make test-long`` of version 1.0) on a loaded machine. Its
directory sets a time limit of 90 minutes.

``run_clear_and_set_again`` found that a RUN clear undone before the next
event start was lost, so the events went on with the old lock. The aligner
now holds the clear until the next period start, as it does a RESYNC.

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

We verify the back half of the event path (calibration, sorting, energy sums,
pair masses, trijets, menu, throttle, record output) and the register block
with one cocotb testbench per unit. Each testbench drives the packed-struct
ports of its unit directly, in the event timing of the top level, and compares
every result with the Python transaction model in ``dv/model/vymodel``. The
model and the tests are written from *Veery-L1T functional specification* and
*Veery-L1T interface*. The RTL bodies were not read. Expected values come from
the model, and for the pair and trijet masses also from a float64 NumPy
evaluation at the row centres, with dEta taken from the row positions of
``vy_pkg``.

Reference model
~~~~~~~~~~~~~~~

================  ================================================================
file              content
================  ================================================================
``geometry.py``   rows, phi and lanes, the forward and central rows, ``u(r)``, the
                  row centres and the largest dEta
``settings.py``   ``Settings`` with the fields and defaults of ``settings_t``, packing
                  to the ``settings_t`` bit vector and the bit offset of every
                  field, the depth rule of ``CFG_ERROR``
``regs.py``       register map, staging words of a settings set, APB writes between
                  two sets, implemented bits, table window addresses
``calib.py``      ET bins and the calibration LUT with clamp and saturation bypass
``sort.py``       jets, their 32-bit record form, the event list order
``sums.py``       cos and sin tables, HT, MHT, the pass bits, ``MHT_PHI`` by the
                  quadrant fold and the eight tangents, and the jet angles
``mass.py``       dEta from the row positions, the 96-entry cosh table, the
                  bit-exact m² code, code decoding, float64 references on dEta
                  and on the row centres, pairs, maximum and window counts
``trijet.py``     the 20 triplets, the trijet code from three pair codes, the
                  trijet windows and largest code, and the float64 four-vector
                  reference at the row and column centres
``menu.py``       jet, jet-MHT, e/γ and tau conditions, items of nine terms and
                  the fractional prescalers with state
``throttle.py``   buckets, trigger rules, DAQ busy, eligibility and veto causes
``record.py``     the 60-word record, found counts, candidate words and word 59
                  included
``clusters.py``   e/γ and tau candidates, isolation tables and lists (section
                  *Electron, photon and tau candidates*)
``backend.py``    ``Backend``, holding the LUT, the isolation tables, prescalers and
                  buckets, from the jet candidates and conditioned towers of an
                  event to its decision and record
``convert.py``    a version 1.1 settings set in version 1.2 (*Veery-L1T
                  interface*, section *Converting version 1.1 settings*), and
                  the renumbering of a central-only tower array to 64 rows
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
together from the nine unit settings ports, fails if a bit of
``settings_t`` reaches no port or two ports disagree on a bit (``calib_bin``
goes to two units), and compares them with the model after reset (the
defaults of the specification) and after commits of random settings written
through the staging registers, so every field of ``settings_t`` is compared
bit for bit.

``dv/model/tests/test_back_model.py`` checks the model against facts that do
not come from it:

* every pair 5 or more units of dEta or phi apart, over dEta 0 to 95 and all
  dPhi, within 2^-11 of float64, the DR8 pair (ET 40 and 30, dEta 0, dPhi 5)
  included,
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
and checks that ``ID`` reads "VY" version 1.2 in all three. The header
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
and ORBIT taken again at a restart. It also checks the record of a header
(``h`` and ``b`` at the period start), the order of the records (lane 0
window A, lane 0 window B, lane 1 window A and so on), the rule for a later
candidate on both sides of an 81-clock block and across the wrap of ORBIT,
headers on both sides of an 81-clock block, lanes spread over the 7 clocks of
the lane budget (lock on offset 1, the latest header that holds a majority,
with every lane good) and over 8 clocks, the on-time limits of -6 and 6
around the lock, the 13-row bound of the skew FIFO, the timebase against the
package, and the two lock cases of L2 (*Veery-L1T design review*, section
*Review of later changes*): jitter during the search, and a lane disabled or
with CRC errors during it.

For DR29 it puts lane 0 8 or 9 clocks before its nominal header during the
search only. Neither wins the lock, which falls on the other 35 lanes at the
jitter limit with L = 114. A lane X (0, 17 or 35) 1 to 6 clocks before the
jitter limit during the search leaves the lock on the other 35 lanes, and
every lane is good afterwards wherever it moves inside its span (L = 114).
The same holds with X 1 to 6 clocks after the other lanes at 4 clocks late
(L = 120), with the early headers of X in the 81-clock block before the
others, and with X carrying the crossing ID of the next event. With two
groups of lanes, 19 lanes 4 clocks late take the lock from 17 at the jitter
limit and 18 do not. Groups 7 clocks apart lock with 19 lanes against 17 and
fail with 18 against 18, and one disabled lane moves the lock by changing
the number of lanes taking part. For DR31 to DR33 it checks the early lane
at ``ORBIT`` 9, a step of the crossing IDs between the two windows with an
early lane and a bad CRC in window A, and 19 lanes at the jitter limit of
which one sends a wrong crossing ID, which leave no majority. It also checks
L from the nominal trailer for locks at the jitter limit, on nominal headers
and on headers 4 clocks late (114, 116 and 120).

``dv/model/tests/test_spy_clear_model.py``
checks the spy buffer word image, the figures each event adds to the counters
and the counter values allowed after a ``COUNTER_CLEAR``, against values
worked by hand from the specification.

``dv/model/tests/test_forward_model.py`` holds the checks of the 64-row
geometry:

* ``u(r)`` rebuilt from the row widths, and dEta of every row pair (the row
  difference for two central rows, 95 for rows 0 and 63),
* the 66-word frame with its CRC over 260 bytes, length errors at word 65,
  lanes from 6 clocks early to 6 late on time, 7 early and 7 late late, a
  trailer after phase 71 late, and the lock with lanes 6 and 7 clocks apart,
* conditioning and zero suppression over 4,608 towers, forward rows included,
* the seed-row range at reset, on a single row, empty (minimum above
  maximum), at the boundaries 3/4 and 59/60, with the rows outside it still
  neighbours and in the sums, and a list kept free of forward jets,
* forward seeds refused as candidates and left out of the found counts,
  while their towers stay neighbours and count in the sums,
* the 96 cosh entries against 200-bit arithmetic and float64, every dEta and
  dPhi with a factor of at least 0.0937 within 2^-11 of float64 on a sweep of
  ET pairs, every row pair against the float64 formula on the row centres,
  and ET 65,535 at dEta 95 and dPhi 36 below all ones,
* the record format number and the 7-bit dEta of the pair words,
* the ``CFG_ERROR`` rule with 4,608 towers, the spy address map with its
  wrap from 8,191,
* the conversion of version 1.1 settings field by field, and six central
  events whose version 1.2 jets, candidates, masses, fired items and accepts
  equal those of the model steps run on the version 1.1 grid with the
  version 1.1 settings and dEta the row difference.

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
``vy_jet_sort``     list exactly 7 clocks after row 63 enters, and at no other time
``vy_energy_sums``  sums, ``MHT_PHI`` and the jet angles exactly 11 clocks after the
                    list
``vy_pair_mass``    masses exactly 11 clocks after the list, pair codes on ``pairs_o``
                    exactly 8 clocks after it and unchanged at the masses
``vy_trijet``       codes and window counts exactly 11 clocks after the list (pair codes
                    driven 8 clocks after it), the largest code 2 clocks after the counts
``vy_menu``         fired items exactly 1 clock after the masses, each candidate list
                    pulse 0 to 11 clocks before the jet list of its event, the ratios of
                    the jet list clock and the mask of the masses clock
``vy_throttle``     decision exactly 1 clock after the menu result, with the settings,
                    zero-suppressed count and tick of the event pulse 3 or more clocks
                    before it, and busy as sampled by the edge 3 clocks before the
                    decision pulse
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
  and dPhi 0, the smallest ET pair, a saturated pair at dEta 95 (rows 0 and
  63), the largest unsaturated value, the central pair of rows 4 and 59,
  every forward row with the others and with rows 4 and 59, rows on both
  sides of each boundary, phi 0 with phi 71, a valid jet of ET 0, a full list
  and an empty list. Window limits are placed on codes and dEta values that
  occur and next to them, so both inclusive edges are hit.
* ``forward_deta_windows`` sends saturated, unsaturated and mixed pairs at
  dEta 95, the largest unsaturated m², forward and boundary pairs and two
  jets in one row, against windows that take every code and cut on dEta
  alone: at 0, at 95, at the dEta of rows 0 and 62 and one above it, at the
  dEta of rows 3 and 4 and of rows 0 and 1 and their neighbours, and with
  the low limit above the high one.
* ``accuracy_every_row_pair`` sends 193 lists that hold every pair of rows,
  so every dEta from 0 to 95 that a pair can have, with jets 6 phi apart,
  and requires each of those dEta values in a checked pair.
* ``random_lists`` sends 1,000 lists (20,000 in the long suite), one per
  event, in both banks with their own windows. Most lists are real ones
  (sorted, jets at least 5 rows or phi apart, empty entries last). The rest
  place jets anywhere, with empty entries that carry stale fields.
* ``lists_eleven_apart`` sends 300 lists 11 clocks apart, the closest
  spacing the engine is documented to take, with fixed banks.
* ``reset_mid_event`` resets the engine while a list is in its pipeline. No
  masses may follow, and the lists after the release must be exact.
* Every pair is compared bit for bit (code and dEta), with the maximum and
  the 8 window counts, and the model's dEta is compared with
  ``|u(a) - u(b)|`` of the package positions. Every valid unsaturated pair is
  also decoded and compared with float64 of ``2 ET ET (cosh(eta_a - eta_b) -
  cos(dPhi))`` at the row centres. A pair 5 or more rows or phi apart fails
  beyond 2^-11, and the worst error is printed. Closer pairs have no target and
  their worst error is only printed.

Sorting (``dv/tests/unit/jet_sort``):

* ``directed_events`` covers an empty event, one jet in row 63 at phi 71,
  equal ET across rows and phi (including phi 0 and 71, and rows 56, 60 and
  63), saturated jets, 13 jets one per row, two jets in each of rows 56 to
  63 and a row of 14 jets.
* ``random_events`` runs 200 events (3,000 long) back to back, 81 clocks
  apart, mixing rows of up to 14 jets at least 5 phi apart, sparse events,
  events with many ET ties and empty events. Empty slots carry stale
  fields.
* ``dense_rows`` fills all 18 slots of every row. Real rows never hold this
  many, but the compaction allows it.
* ``reset_mid_event`` cuts events at rows 1, 30, 55 and 61 with a reset.
  They give no list, and the events after them are sorted as usual.

Throttle (``dv/tests/unit/throttle``):

Every event starts with the conditioner's event pulse (``cond_event_i.valid``
for one clock, tag and zero-suppressed count held until the next pulse). The
model takes the settings of the event's bank as they are in the pulse clock.
Unless a test says otherwise, the menu result follows 38 clocks after the
pulse and the next pulse 42 clocks after the decision, as at phases 142, 180
and 181 of the chip. The bench refuses to drive a menu result less than 3
clocks after its pulse or a pulse less than 1 clock after the decision before,
which are the port rules of *Throttle* in the microarchitecture notes.

* ``steady_125`` checks the accepts of the unit itself at events 124, 249
  and so on, 125 apart, for cost 1,500, credit 12 and depth 1,511 (DR6).
* ``depth_and_credit_edges`` covers a depth below the cost, a global bucket
  that limits while the item buckets fill, the zero-suppressed count up to
  4,608 in the cost, and buckets at the smallest depth the configuration
  rule allows for 4,608 towers.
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
  The model takes busy from the clock three before the decision, phase 178 at
  the top level, so a wrong sampling clock changes the accepts.
* ``busy_between_edges`` changes busy a quarter or three eighths of a clock
  away from the edges around the sampling edge (the edge that ends the clock
  three before the decision pulse): half-clock pulses and gaps around each
  edge from two before to two after it, pulses inside a clock that touch no
  edge, one change a quarter clock either side of the sampling edge, and 24
  random trains (48 long). Each wave runs with the menu result 3 and 38
  clocks after the pulse. The expected level is read off the driven wave
  just before the sampling edge.
* ``reset_restarts_buckets`` resets after one accept under a rule of one
  accept in 300 events. A menu result driven in the clock in which the reset
  asserts must give no decision. An accept on the other bank (free bucket,
  no rule) is then cut by a reset in its decision clock, before its charge
  and history shift. The next accept must come 124 events after the last
  release, which needs empty buckets and an empty rule history.
* ``minimum_pulse_distances`` runs 800 events (3,000 long) with the menu
  result 3 clocks after the pulse and the next pulse 1 clock after the
  decision, each alone and both together, one clock further, at the chip
  distances and at random ones, with random buckets, rules, busy, items and
  bank rewrites between events.
* ``back_to_back_minimum_spacing`` sends events 5 clocks apart, the closest
  the port rules allow: 400 events of cost 1,500, credit 12 and depth 1,511
  (accepts at exactly 124, 249 and 374), 200 events under rules (1, 2),
  (2, 3) and (3, 5) with free buckets, and 500 random events (1,500 long).
* ``settings_changed_after_pulse`` rewrites the other bank in every clock
  from the pulse to the clock after the decision, and in the second half of
  its 120 events (300 long) also the event's own bank from the clock after the
  pulse. Menu result distances are 3, 4, 12 and 38 clocks and gaps 1, 2 and
  20 clocks. The decision must follow the bank as it was in the pulse clock.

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
  longest wait for an acknowledge is printed. It may be at most the row
  count plus 4 (68 clocks), the bound of a write that *Jet calibration,
  sorting and energy sums* gives for 64 rows.
* ``write_between_rows`` raises a multiplier write at rows spread over
  events whose rows hold a candidate in every fourth row, all in the written
  entry. Every write must land between two candidate rows of its event, the
  rows that enter before its acknowledge must take the old entry and the
  rows from the acknowledge on the new one.
* ``reset_restores_identity`` resets in the middle of an event after LUT
  writes. Rows in flight are lost, and the LUT reads identity again.
* ``eta_bin_map_of_every_row`` requires the model's reset map to be
  ``floor(row / 4)``, writes an entry per eta bin that tells the bins apart,
  and sends events with candidates in every row in the reset map and in a
  programmed map of all 64 rows whose forward rows take eta bins of their
  own.

Energy sums, menu, record output and register block:

* ``vy_energy_sums``: full-scale lists, one jet at every phi, opposite jets,
  the ET threshold and eta range at their edges, jets in rows 0, 1, 3, 4,
  59, 60, 62 and 63 under eta ranges of the central rows, of either forward
  side, of row 63 alone and of every row, and random lists (rows 0 to 63,
  some ranges on the central or forward rows) with the
  HT and MHT2 thresholds on, just below and just above the actual sums, in
  both banks, with lists 2 to 13 clocks apart, a reset with lists in
  the pipeline, and outputs that read zero from reset until the first pulse,
  also after a reset in traffic.
* ``vy_menu``: random conditions and items in both banks (jet and
  candidate rows 0 to 63, pair dEta up to 95), every term alone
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
  another event fires wrongly. The bench drives each jet list 11 clocks
  before its masses and takes the prescale ratios of the event's bank in the
  list clock and the rest of the menu, ``ITEM_MASK`` included, in the masses
  clock. ``ratio_commit_on_other_bank`` rewrites the other bank (ratios, mask
  and terms) in every clock from the list to the masses of 300 events (800
  long), and the next event takes that bank 4 times in 5.
  ``own_bank_ratio_after_list`` rewrites the ratios of the event's own bank
  in every clock after the list and its mask in every clock up to the masses
  (100 events, 300 long). ``events_at_minimum_spacing`` drives the closest
  spacing of *Trigger menu* in the microarchitecture notes: jet lists 11
  clocks apart, each 1 to 11 clocks ahead of its masses, the next list often
  in the clock after the masses before it, so masses come as close as 2
  clocks apart, with candidate lists between the masses before and the jet
  list (600 events, 1,800 long). These three tests use menus whose items are
  mostly always true with ratios from 0 to 2,048 and require more than 1,000
  passes and 1,000 held-back true items (300 in the own-bank test).
* ``vy_jet_out``: records with tready held high (60 words on 60 clocks),
  random backpressure at several duty cycles, a long stall that drops records,
  tready released so that word 59 is taken in the clocks around the next
  write, and a reset in the middle of a record. Drops are replayed from the
  observed handshakes with the slot rule of the interface, and every record is
  compared word for word, the drop bit included. Every event carries random
  candidate lists and found counts, and random trijet codes, window counts,
  largest code and ``MHT_PHI``. The candidate tests drive found counts of 0,
  1, 11, 12 and 1,023 with empty, partly filled and full lists of extreme
  entries and read word 0 and ``tlast`` on word 59 alone, move each list pulse
  between phase 157 and the jet list while the record before is still being
  written, and with tready high require no drop and one slot hold for every
  record, above 60 and below 162 clocks. One test requires the slot to be held
  exactly 122 clocks from the decision to the handshake of word 59, and word 0
  no earlier than 63 clocks after the decision, as the interface gives.
  ``format_number_and_wide_deta`` reads the format number of ``vy_pkg`` (3) in
  word 0 bits 23:20 of every record and the dEta in bits 30:24 and code in
  bits 23:0 of both halves of every pair word, with dEta from 64 to 95, 63 and
  95 alternating, and random. The event phases (conditioner result, jet list,
  masses, decision) come from ``vy_pkg``, and random events carry jet and
  candidate rows up to 63, dEta up to 95 and zero-suppressed counts up to
  4,608.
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
  and the wait for ``INIT_DONE``, which the bench drives as the two table
  flags of the conditioner and the calibration unit.
  ``init_done_after_both_flags`` requires ``init_done_o`` to rise in the
  clock after the later flag, never on one flag alone, and a LUT access
  raised before to wait for it. The 16-bit lane counter limit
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
  ``0x56590102`` (version 1.2, the value of ``vy_reg_pkg``) and refusing
  writes. The version 1.2 tests check ``SEED_ROW_MIN`` and ``SEED_ROW_MAX``
  (reset 0 and 63, 6 bits, banked, the minimum above the maximum included,
  reaching the jet finder bank at the commit), the mask window of rows 0 to
  63 up to ``0x23F8`` and the hot window up to ``0xFF1C`` with their unit
  addresses and with word 3 and phi 72 to 127 refused, and ``CFG_ERROR``
  with the depth at ``COST_BASE + COST_PER_TOWER * 4,608 - 1 + credit`` and
  one below it for five costs. ``SPY_DATA`` reads start at 4,094, 4,095,
  4,098 and 8,190 among others, so the auto-increment wraps from 8,191 to 0.
  Release and decision of the bench events follow the 64-row timebase.

Results
~~~~~~~

In version 1.0 all back-half tests passed in the ci suite on seed 1 (``make
test``) and in the long suite on seeds 2 and 3 (``make test-long``, the
register block on seed 2), with no assertion message. The times are wall-clock
times of one seed on a shared machine, from those runs, with the number of
tests of that version where it has grown since. The menu, record output and
register block benches gained the candidate tests in version 1.1, and the
calibration bench gained ``write_between_rows`` with the table write ports.
The energy sums, menu, record output and register block benches gained the
tests of version 1.3, which are described with their results in section
*Trijets, MHT direction and jet-MHT conditions* below, and the record output
and register block benches gained the pile-up density tests of version 1.4.
The tests column counts the test functions of each bench's ci test file, not
the tests of a run. Every back-half test
passed on the ci seed in the CI run of version 1.1 and on the long seeds on
the RTL of that release. The long seeds of every back-half bench but the jet
sorter's also passed on version 1.1 before the table write ports (see
*Veery-L1T verification*, sections *Run times* and *CI run*). The ci times of
versions 1.1 to 1.3 are not recorded here.

==================  =====  ================  ================
unit                tests  ci time (s)       long time (s)
==================  =====  ================  ================
``vy_pair_mass``    6      32 (4 tests)      240 (4 tests)
``vy_jet_sort``     4      19                55
``vy_throttle``     13     52 (8 tests)      85 (8 tests)
``vy_jet_calib``    8      24 (6 tests)      15 (6 tests)
``vy_energy_sums``  9      14 (5 tests)      10 (5 tests)
``vy_menu``         17     27 (5 tests)      30 (5 tests)
``vy_jet_out``      14     22 (5 tests)      15 (5 tests)
``vy_ctrl``         28     36 (13 tests)     45 (13 tests)
==================  =====  ================  ================

On the one-clock menu and throttle (``LAT_MENU`` and ``LAT_THROTTLE`` of 1,
decision at phase 181) the menu bench passed 17 of 17 tests and the throttle
bench 13 of 13 on ci seed 1, in 58 s and 73 s, and both passed every test on
long seeds 2 and 3, in 165 s and 181 s for the menu and 354 s and 286 s for
the throttle, on a shared machine. Both runs were on RTL that was still
being edited beside them, but neither suite saw the tree change while it ran.
The new tests of both units, ``reset_restarts_buckets``,
``busy_every_clock_near_decision`` and ``prescaler_ratios`` also passed under
Verilator on seed 1. The other back-half benches were not run again for this
change.

We showed that each new test can fail on a copy of the tree outside the
repository, with the unit renamed and wrapped by a module that disturbs its
ports, or with a wrong expectation in the copied test:

* the event pulse delayed by one clock into the throttle fails
  ``minimum_pulse_distances``, ``back_to_back_minimum_spacing`` and
  ``settings_changed_after_pulse``, and the menu result 2 clocks after the
  pulse in the bench fails them too,
* ``daq_busy_i`` delayed by one clock, or the model sampling busy 2 or 4
  clocks before the decision, fails ``busy_every_clock_near_decision`` and
  ``busy_between_edges``,
* settings taken at the menu result instead of the pulse fail
  ``settings_changed_after_pulse``, and a model whose charge lands after the
  next tick fails ``back_to_back_minimum_spacing``,
* the bank bit of ``list_tag_i`` inverted into the menu fails every menu test
  that was run, ratios of the other bank in the expectation fail
  ``ratio_commit_on_other_bank``, and ratios of the masses clock or the mask
  of the list clock fail ``own_bank_ratio_after_list``,
* the jet list delayed by one clock into the menu fails
  ``own_bank_ratio_after_list`` and ``events_at_minimum_spacing``.

A pulse in the decision clock (a gap of 0, outside the port rule) fired the
RTL assertion ``a_event_after_charge`` but changed no decision in
``minimum_pulse_distances`` or ``back_to_back_minimum_spacing``, as
*Throttle* in the microarchitecture notes says. The gap of 1 is therefore
held by that assertion, not by these tests.

On version 1.2 every back-half test passed on the ci seed 1 and in the long
suite on seeds 2 and 3 (the register block on seed 2, with its long-only
module). Against float64 at the row centres, the worst relative error for
pairs 5 or more rows or phi apart was 6.6e-5 (0.136 of the 2^-11 target)
over the 1,000 lists of the ci seed and 6.8e-5 (0.138) over the 20,000 lists
of each long seed. ``accuracy_every_row_pair`` reached all 81 dEta values
that a pair of rows can take between 0 and 95, with a worst error of 3.1e-5
(0.063). The long pair-mass runs took about 10 minutes a seed on a loaded
machine.

In the version 1.0 runs the worst relative error of the pair-mass engine for
pairs 5 or more rows or phi apart was 6.6e-5 (0.135 of the 2^-11 target)
over 1,000 lists on the ci seed (``make test``) and 6.8e-5 (0.139 of the
target) over 20,000 lists on each long seed (``make test-long``). The DR8
pair was decoded at 224.854 against 224.861 (3.5e-5). Pairs closer than 5
rows and 5 phi have no target, and their worst error was 1.5e-3, set by the
rounding of the cos table at dPhi 1.

Not covered by these tests:

* DAQ busy changing near the decision is covered by
  ``busy_every_clock_near_decision`` and ``busy_between_edges`` only. The
  other unit tests hold busy steady from 8 clocks before each menu result,
  or from the event pulse when that is closer.
* Saturation of the 32-bit counters. The 16-bit lane counter limit runs in
  the long suite, and every counter limit is proved at reduced widths
  (``make formal``).
* The back half as one chain. The top-level tests run ``Backend`` on the
  events of the front-half model.
* The earliest start of a record under backpressure. With tready held high
  one record output test requires word 0 no earlier than 63 clocks after the
  decision, as *Veery-L1T interface* gives it, and the other tests check only
  that word 0 comes no earlier than 3 clocks after it.
* A found count of 1,023 from the candidate sorter itself. The record output
  tests drive the counts directly, and the candidate sorter reaches 1,023 in
  its own unit test only (see *Veery-L1T verification*, section *Not
  covered*).
* Line and branch coverage. ``make coverage`` measures it by running these
  tests under Verilator (*Line and branch coverage*).

Trijets, MHT direction and jet-MHT conditions
---------------------------------------------

We verify the trijet unit ``vy_trijet`` with a testbench of its own, and the
version 1.3 parts of the energy sums, pair masses, menu, record output and
register block with new tests in their benches. Expected values come from
``trijet.py``, ``sums.py`` and ``menu.py`` of the model, written from
*Veery-L1T functional specification*, sections *MHT direction*, *Trijet
masses* and *Trigger menu*, and for the trijet masses also from float64.

Trijet testbench
~~~~~~~~~~~~~~~~

The bench (``dv/tests/unit/trijet``) drives a jet list with its tag and, 8
clocks later, the valid bits, dEta and codes of its 66 pairs on
``pairs_i``, as the pair-mass engine gives them. Most events take their pair
codes from ``mass.py``. The others replace some of them with driven codes, so
that exponents, mantissas and saturation reach cases that real jets seldom
or never give. Between events the list port carries stale lists that must be
ignored. The bench compares the 20 codes, the four window counts and the tag
exactly 11 clocks after the list, and the largest code 2 clocks after the
counts, with nothing valid in any other clock.

For every event the bench also works out the codes, counts and largest code
from the rule of the specification in its own code, and fails when the model
differs. The accuracy check decodes every valid code below all ones of a list
whose jets are 5 or more rows or columns apart, and compares it with float64
of the invariant mass squared of the three jets as massless four-vectors at
the row and column centres. An error above 2^-11 fails, and the worst is
printed. The bench stops before its first test when the latencies, triplet
count or window count of ``vy_pkg``, or the triplet and pair numbering of the
model, differ from the specification.

The tests run in the ci suite on seed 1 and in the long suite on seeds 2 and
3 (``dv/tests/unit/trijet/long``, ``+vy_long``), where two take more events.

================================================  ===================  ===============================================================
test                                              ci seeds             checks
================================================  ===================  ===============================================================
trijet ``test_trijet_alignment_shifts``           ci 1                 the largest code at mantissa 2^17 beside codes 0 to 19
                                                                       binades lower, in each of the three pair positions, at
                                                                       exponents 20, 60 and 61 - 2 x shift: every code equal to the
                                                                       exact integer sum normalized by the rule, and the loss of the
                                                                       dropped bits at most 2^-16 relative (DR19)
trijet ``test_trijet_saturation``                 ci 1                 a saturated pair code in each position and in all three, sums
                                                                       of 2^17, 2^18 - 1, 2^18, 3 x 2^17, 2^19 - 1, 2^19 and above at
                                                                       exponents 62, 61, 60, 17, 2 and 1, so that a carry takes the
                                                                       exponent past 62 to all ones, sums near 2^18 and 2^19 after
                                                                       alignment, and zero codes, each in two orders: all ones, 0,
                                                                       exponent 62 and exponent 1 all met
trijet ``test_trijet_few_jets``                   ci 1                 0, 1 and 2 valid jets among the first six, with every valid
                                                                       pair at all ones and jets in entries 6 to 11: codes, counts and
                                                                       largest code 0 under windows that take every code. Three valid
                                                                       jets anywhere in the first six give one triplet in each window
trijet ``test_trijet_seventh_jet``                ci 1                 jets 6 to 11 of ET 65,535 whose pairs with the first six are
                                                                       all ones or of exponent 62, and an empty entry among the first
                                                                       six in some events: no code, count or largest code changes
                                                                       (24 events)
trijet ``test_trijet_window_edges``               ci 1                 each window on one edge of a chosen triplet (low code, high
                                                                       code, ET minimum, dEta maximum), at its value, one below or one
                                                                       above, at times all four in one window, on real lists and on
                                                                       driven codes with dEta 0, 1, 94 and 95, both banks (120 events,
                                                                       300 long), then low above high, limits of 0 and all ones, ET
                                                                       minimum 65,535 and dEta maximum 0 and 94 on jets of 65,535 at
                                                                       rows 0 and 63, six jets in one row and a saturated jet. Each
                                                                       window must meet three or more different counts
trijet ``test_trijet_largest_code``               ci 1                 the largest code in each of the 20 triplet positions alone, one
                                                                       saturated pair, every pair code 0, every pair code of exponent
                                                                       62 (all triplets overflow), and lists of 0 to 2 saturated jets
trijet ``test_trijet_latency``                    ci 1                 random lists 81, 40, 20, 14, 12 and 11 clocks apart: outputs
                                                                       only in the clocks given, and codes, counts and largest code
                                                                       held until the next event
trijet ``test_trijet_banks``                      ci 1                 each event in its own bank with windows on its codes, ETs and
                                                                       dEta values, the other bank different and rewritten while the
                                                                       event is in flight, outputs held between events (60 events)
trijet ``test_trijet_random``                     ci 1                 sorted lists, lists with stale fields in empty entries and
                                                                       lists with driven codes, 81, 20 or 14 clocks apart, windows
                                                                       redrawn every seventh event in both banks (500 events, 4,000
                                                                       long): more than 500 separated triplets within 2^-11 of
                                                                       float64, and the model's float64 within 1e-9 of the test's
trijet ``test_trijet_reset_mid_event``            ci 1                 resets 2, 6, 8 and 10 clocks after a list, before and after its
                                                                       pair codes: no output from the cut events, and 10 events after
                                                                       the release exact
================================================  ===================  ===============================================================

Tests of the other benches
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every energy-sums test now compares ``MHT_PHI`` with the column of float64
``atan2`` for every vector more than 2^-18 rad from a column boundary, and
the jet angle of every valid entry with the rule applied to the ``MHT_PHI``
seen, besides the model comparison of all 12 angles. The lists of the
direction tests are built to give exactly the vector wanted, from two
columns around the opposite direction, with back-to-back pairs of equal jets
that cancel in the rest of the list. The menu bench drives random trijet
codes and counts with the masses of every event, and random ``MHT_PHI`` and
jet angles with the sums, because the menu takes them as given. It also
checks the model's jet-MHT counts of every event against its own count by
the rule. The record output bench drives random trijet codes, counts,
largest code and ``MHT_PHI`` in every event, the largest code 2 clocks after
the counts. Every pair-mass test now also checks ``pairs_o`` at
``pairs_valid_o``, exactly 8 clocks after the list: the valid bit, code and
dEta of every pair against the model, and the same values still on the port
with the masses 3 clocks later. ``reset_mid_event`` requires the pair codes
of a list that the reset cuts after they have left. The register block bench
takes the trijet settings port with the other eight in every commit check,
and ``slave_errors`` adds 0x18E0, 0x18FC, 0x1C00 and 0x1FFC to its holes,
with unaligned addresses among the topology registers (0x1801, 0x18C6) and,
from version 1.4, among the pile-up registers (0x1292, 0x1903, 0x1A01,
0x1BFE).

================================================  ===================  ===============================================================
test                                              ci seeds             checks
================================================  ===================  ===============================================================
energy_sums ``mht_phi_boundaries``                ci 1                 the two integer vectors on either side of every column
                                                                       boundary at lengths 600,000 and 3,000, vectors 2^-17 rad and
                                                                       0.01 rad from each boundary and one mid-column, and vectors
                                                                       exactly on a tangent line, in every quadrant, with their four
                                                                       neighbours one unit off: both sides of all 72 boundaries met
energy_sums ``mht_phi_axes_and_diagonals``        ci 1                 both axes and both diagonals in every direction at lengths 1 to
                                                                       700,000 (500,000 on the diagonals), every vector with
                                                                       components -3 to 3, zero vectors
                                                                       from equal back-to-back jets (saturated jets at columns 2 and
                                                                       38 among them), and twelve jets of 65,535 in one column for
                                                                       every column: zero vectors at ``MHT_PHI`` 0
energy_sums ``dphi_mht_wrap``                     ci 1                 the MHT at 0.1, 0.5 and 0.9 of columns 0, 1, 35, 36, 70 and 71
                                                                       with jets at columns 0, 1, 35, 36, 37, 70 and 71: angles that
                                                                       wrap at 72, and 0, 1, 35 and 36 met
energy_sums ``mht_phi_random_directions``         ci 1                 vectors of random direction and lengths from 1 to 700,000, with
                                                                       cancelling pairs in the rest of the list (300, 2,000 long): all
                                                                       72 columns met
menu ``jet_mht_lead_and_modes``                   ci 1                 conditions on the edges of a listed jet, or open, with ``LEAD``
                                                                       0, 1, 4, 12 and 15 on mostly full lists, every item on the
                                                                       jet-MHT term alone, at-least and at-most on alternate items,
                                                                       ``JET_MHT_N`` at, one below or one above the count, or 0, 1,
                                                                       12, 13 and 15: each mode true and false more than 100 times (80
                                                                       events, 200 long)
menu ``jet_mht_needs_mht_threshold``              ci 1                 each condition on another MHT threshold and items whose count
                                                                       alone always passes, under ``MHT_PASS`` of 0, single bits,
                                                                       0xE, 0xF and random: an item true exactly when the threshold of
                                                                       its condition passes, in both modes (64 events)
menu ``jet_mht_condition_edges``                  ci 1                 ET, rows and dPhi of the conditions at, one past and one short
                                                                       of a listed jet, dPhi ranges that are empty (low above high),
                                                                       0 to 4 and 5 to 36, random ``LEAD`` and modes: more than 200
                                                                       items true and 200 false, dPhi edges 0 and 36 used (100 events,
                                                                       250 long)
menu ``trijet_term_minimum``                      ci 1                 the trijet term alone with ``TRIJET_MIN`` at the window count,
                                                                       one below or one above it, or 0, 1, 20, 21 and 31, counts 0 and
                                                                       20 included, both banks: items true exactly when the count
                                                                       reaches the minimum (120 events)
menu ``topology_terms_combined``                  ci 1                 the trijet and jet-MHT terms alone, together and with the jet,
                                                                       HT, MHT, mass, veto, e/γ and tau terms in random menus with
                                                                       candidate lists, both banks: items with a new term true and
                                                                       false more than 100 times each (300 events, 1,500 long)
jet_out ``topo_word_and_format``                  ci 1                 24 records with format 3 in word 0 and word 59 read field by
                                                                       field (largest code in bits 23:0, the count of window t in bits
                                                                       8t+28:8t+24, ``MHT_PHI`` in bits 62:56, every other bit zero),
                                                                       codes 0, 1, 2^23, all ones and the largest of exponent 62,
                                                                       counts 0 and 20, ``MHT_PHI`` 0, 1, 36, 70 and 71, ``tlast`` on
                                                                       word 59
jet_out ``drop_with_two_records_buffered``        ci 1                 tready low while the records of events 0 and 1 fill both
                                                                       slots: the records of events 2 and 3 dropped whole with one
                                                                       ``dropped_o`` pulse each, and of the records kept (0, 1, 4 and
                                                                       5) only that of event 4 with the drop bit
ctrl ``topology_register_resets_and_masks``       ci 1                 every ``ITEM_TOPO``, trijet window and jet-MHT register: the
                                                                       reset value of the interface note (the test's table is also
                                                                       checked against ``vy_reg_pkg`` and the model), all ones reading
                                                                       back the implemented bits only, zero, random values under
                                                                       random byte strobes, and both banks unchanged without a commit
ctrl ``topology_unmapped_holes``                  ci 1                 the 264 words of 0x1800 to 0x1FFF that the register table does
                                                                       not list (0x18E0 to 0x18FF and 0x1C00 to 0x1FFF), and 12
                                                                       unaligned addresses among the registers of that range:
                                                                       PSLVERR and nothing changed
ctrl ``topology_settings_commit``                 ci 1                 random values in every new field, then the largest values, then
                                                                       the reset values, written in random order and committed six
                                                                       times: the active bank of the trijet and menu settings ports
                                                                       equal to the writes field by field, and both ports equal to the
                                                                       model's banks
ctrl ``rho_register_resets_and_masks``            ci 1                 ``RHO_CAP``, ``PU_MODE`` and the 192 area entries (the test's
                                                                       table also checked against ``vy_reg_pkg`` and the model): the
                                                                       reset value, all ones reading back the implemented bits only, a
                                                                       value of its own in every entry so that an aliased entry reads
                                                                       wrong, random byte strobes, and both banks unchanged without a
                                                                       commit
ctrl ``rho_settings_banks``                       ci 1                 random, largest, one row at 0xFFFF per table with ``PU_MODE``
                                                                       flipped, random and reset values, each committed over a base of
                                                                       random other settings: the fields and rows of
                                                                       ``rho_settings_o``, ``finder_settings_o`` and
                                                                       ``cluster_settings_o`` in the new active bank equal to the
                                                                       writes, the other bank kept, no other setting changed
ctrl ``rho_commit_under_traffic``                 ci 1                 commits of partial random pile-up sets (one of the largest)
                                                                       under traffic, each followed by one that pends behind an event
                                                                       in flight: in every clock each bank of the three ports holds the
                                                                       set of its latest copy, the ports change only at a copy, and
                                                                       every event sees one whole set from row 0 to its decision
================================================  ===================  ===============================================================

Model checks
~~~~~~~~~~~~

``dv/model/tests/test_topo_model.py`` checks the version 1.3 parts of the
model against facts that do not come from it:

* the eight tangents against 200-bit arithmetic, both axes, both diagonals
  and the zero vector, ``MHT_PHI`` against float64 ``atan2`` on more than
  250,000 vectors (those within 2^-18 rad of a boundary left out) and on
  vectors between 2^-20 and 2^-16 rad of every boundary, vectors exactly on a
  tangent line, one jet in every column, and the jet angle of every pair of
  columns against the distance of their centres,
* the jet-MHT counts with ``LEAD`` and every cut, both item modes, the MHT
  threshold rule, and a minimum-dPhi veto taken through the menu,
* the triplet numbering, the trijet code against exact rationals on every
  alignment shift, saturation, overflow and zero, the accuracy on 2,500 lists
  of jets 5 rows or columns apart, the four-vector reference against the sum
  of the three pair formulas (within 1e-12) and against a laboratory-frame
  float64 sum (within 1e-8), saturated and forward extremes, validity,
  windows, largest code and the trijet item term,
* record word 59, ``Backend`` with trijet and jet-MHT items in the decision,
  and the reset values and encoding of the new registers against the
  interface note.

``test_trijet_accuracy_any_list`` is a known issue and is marked as an
expected failure, so it fails the run if it ever passes. It takes jets closer
than 5 rows and 5 columns, which the jet finder never lists, and their pair
codes carry the rounding of the cos term (1.5e-3 at dEta 0 and dPhi 1), so
their trijet codes miss 2^-11.

Results
~~~~~~~

The tests were run on the shared machine under load. In the ci suite on seed
1 the trijet bench passed 10 of 10 tests, energy sums 9 of 9, the menu 14 of
14, the record output 12 of 12, the pair masses 6 of 6 and the register
block 25 of 25, and in the long suite every test of these benches passed on
seeds 2 and 3 (the register block on seed 2, with its long-only module, 26 of
26). We ran the same ci seed of the trijet, energy-sums, menu, record-output
and register-block benches under Verilator to check the cover points of
version 1.3, and all 70 tests passed there too.

Against float64, the worst relative error of a separated unsaturated triplet
was 6.4e-5 (0.132 of 2^-11) over 2,915 triplets on the ci seed, and 6.2e-5
and 6.85e-5 (0.140) over 24,311 and 24,899 triplets on long seeds 2 and 3.
The alignment loss that ``test_trijet_alignment_shifts`` works out for its
cases reached exactly 2^-16 (1.5e-5), the bound of DR19. Triplets with jets
closer than 5 rows and 5 columns have no target, and their worst error was
1.3e-3 (long seed 2). We ran the model checks on this tree on the same loaded
machine: 25 passed and the expected failure failed, in 193 s.

Not covered by these tests:

* The exponent overflow of a trijet code from real jets. The largest
  unsaturated pair code, 0xEFCBD6, has exponent 59, so a triplet reaches 61
  at most, and only the driven codes of the trijet bench reach the overflow.
* ``MHT_PHI`` against ``atan2`` within 2^-18 rad of a column boundary in the
  unit bench. There it is compared bit for bit with the model, whose own
  checks go down to 2^-20 rad.
