Veery-L1T design review
=======================

The plan of the block was reviewed twice before design work, by reviewers who
had only the requirements and the plan. Each finding below is a concrete case
that broke the plan, worked through step by step. The specification carries
every fix, and the last column names the tests that cover it (test directory
under ``dv/tests`` and test name). The lock cases of the second review are
labelled (a) to (d), and the verification notes refer to them so. Phases and
latencies in a finding are those of the plan that was reviewed, and the
specification gives the current timebase.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - RUN set between the headers of one event locks on a late lane. The
       earlier lanes then overflow their skew FIFOs in every event, and a
       locking header with a flipped crossing-ID bit fails the other 35 lanes
       for good.
     - high
     - Superseded by the majority lock of the second review (R2, R3): phase 0
       is the latest header whose agreeing lanes over two observation windows
       form a majority (DR29), wherever the search starts.
     - ``top/link`` test_run_at_every_phase, test_bad_crc_while_searching,
       ``unit/aligner`` test_run_at_many_clocks
   * - DR2
     - A resync while event k releases row 27 restarts the phases, so rows go
       downstream twice or row 55 never comes and event k has no decision.
     - high
     - RUN clear and RESYNC act at the next period start. Every started
       event is released and decided, and a new search waits for the last
       release.
     - ``top/run_control`` test_resync_at_release_rows,
       test_run_clear_at_release_rows, ``unit/aligner``
       test_stop_at_release_rows
   * - DR3
     - A stale row in the line buffer, from the previous run or from power-up,
       is subtracted nine rows later and leaves a column sum wrong for good.
     - high
     - Every running sum starts at zero at row 0 of each event, and rows before
       row 0 subtract zero.
     - ``unit/jet_finder`` test_reset_mid_traffic (random start state),
       ``top/run_control`` test_reset_mid_traffic
   * - DR4
     - A lane at exactly skew 12 presents row 0 at the clock it is due, but the
       receiver needs a registered stage, so an on-time lane is zeroed.
     - medium
     - Row ``r`` is due at phase ``1 + r + 12 + 2``, release still at 73.
     - ``top/link`` test_skew_limits, ``unit/aligner``
       test_skew_limits_and_tag
   * - DR5
     - A LUT write in the first cycles after reset is overwritten by the
       identity sweep.
     - medium
     - Table accesses wait until ``INIT_DONE``.
     - ``unit/jet_calib`` write_right_after_reset, ``top/run_control``
       test_reset_mid_traffic
   * - DR6
     - With one decision per nine crossings, cost 1,500 and credit 12 give
       gaps of 126 or 117 ticks, never 125.
     - high
     - The tick is the crossing the chip processes, one per event.
     - ``unit/throttle`` steady_125, depth_and_credit_edges,
       ``unit/ctrl`` cfg_error_depth_rule
   * - DR7
     - A window of 81 towers at 1,022 has raw ET 82,782, which wraps to 17,246
       in 16 bits under identity calibration.
     - medium
     - A calibrated ET above full scale clamps and flags the jet saturated.
     - ``unit/jet_calib`` clamp_and_bypass, ``top/e2e``
       test_latency_every_event
   * - DR8
     - Jets of ET 40 and 30 at dEta 0 and dPhi 5 have m² of 224.86, which an
       integer m² cannot hold within 2^-11.
     - medium
     - m² is a 24-bit floating code that orders like its value.
     - ``unit/pair_mass`` directed_pairs, random_lists
   * - DR9
     - One corrupt-lane event inside the masking window reads as quiet, so a
       hot tower is masked after the window plus two events.
     - medium
     - Towers of zeroed lanes and with parity errors keep their count.
     - ``unit/tower_cond`` test_hot_window_with_corrupt_lane, ``top/e2e``
       test_hot_tower_and_manual_mask
   * - DR10
     - A commit taken at event k's release is loaded by units as event k-1
       passes them, mixing two settings sets in one event.
     - high
     - Two settings banks. An event carries its bank in its tag and every unit
       reads that bank.
     - ``top/e2e`` test_thresholds_under_traffic, test_commit_storm

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A lone tower of ET 200 gives a plateau of equal 9x9 sums. Comparing sums
       leaves only the plateau's corner as a maximum, whose centre tower is 0,
       so the seed cut loses the jet.
     - high
     - The 80-neighbour test compares centre tower ET. The 9x9 sum is only the
       jet energy.
     - ``unit/jet_finder`` test_directed (lone tower, plateau)
   * - R2
     - (a) One enabled lane 40 clocks late leaves no common gap, so the lock
       never arms. (b) An earliest lane with a CRC error in every frame makes
       every lock attempt fail on it.
     - high
     - The lock counts agreeing CRC-good records over two windows and needs a
       majority of enabled lanes, whichever lane arrives first.
     - ``top/link`` test_lock_one_lane_far_late,
       test_lock_earliest_lane_bad_crc, ``unit/aligner`` test_lock_cases
   * - R3
     - (c) The first lane has a wrong crossing ID with a good CRC and becomes
       the reference, so 35 lanes fail every header check. (d) A lane missing
       once during the lock becomes 5 clocks early for good and overflows.
     - high
     - The crossing ID comes from the majority, and phase 0 from the latest
       header of a majority over both windows (DR29).
     - ``top/link`` test_lock_first_lane_wrong_crossing_id,
       test_lock_first_lane_misses_search_frame, ``unit/aligner``
       test_lock_cases
   * - R4
     - A channel stuck at saturation with ET 0 makes a full-scale jet in every
       event, but never reaches the hot threshold, so it is never masked.
     - medium
     - A tower also fires for the monitor when its raw saturation bit is set.
     - ``unit/tower_cond`` test_stuck_saturation
   * - R5
     - Staging writes made while a commit is pending are copied with it, so
       the next event sees a mixture of two sets.
     - medium
     - Staging writes and ``COMMIT`` wait (``pready_o`` low) while a commit is
       pending.
     - ``unit/ctrl`` commit_while_pending

Review of later changes
-----------------------

A read of the lock search before release worked a register write through the
candidate loop (L1). The lock placement was later worked through with lanes
that move inside their 7-clock span after the search and with a lane absent
from the search (L2). Both findings and their fixes went through the same
table.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Twenty of 36 lanes agree on one crossing and 16 on the next. Software
       disables 18 of the 20 while the candidates are compared, after the
       20-lane candidate was counted. The best count stays 20 against 18
       enabled lanes, so the search locks on a crossing that only 2 enabled
       lanes carry, and the other 16 enabled lanes fail the crossing-ID check
       in every event.
     - medium
     - Records are taken for every lane, and the lanes enabled at ``q`` = 323
       take part. The candidate loop and the decision read one register
       loaded there, so no write during the loop changes the count.
     - ``top/run_changes`` test_enable_off_before_close_moves_lock,
       test_enable_on_by_close_counts, test_no_lane_enabled_at_close,
       test_enable_off_fails_search_orbit_retaken
   * - L2
     - (1) Every lane sends its headers 2 clocks early (the jitter limit)
       while the search runs, and at skews 0 to 4 once locked. Phase 0
       falls on the early headers, so the 14 lanes at skew 3 or 4 are late
       in every event. (2) One lane runs 4 clocks ahead of the other 35 and
       is disabled, or sends a bad CRC, during the whole search. Phase 0
       falls on the other lanes, so the headers of that lane come 4 clocks
       before it and are discarded as excess in every event.
     - high
     - Records hold the period start of the lane, ``h = (q - 4) mod 81``,
       and a record belongs to a candidate within 6 clocks. A lane is on
       time with its header from phase -6 to 6 around the lock, so a lane
       that keeps to its span is on time whatever the search saw. The
       pipeline after the lanes runs 2 clocks later (row ``r`` due at
       ``9 + r``, release at 75, L = 120).
     - ``unit/aligner`` test_jitter_during_search,
       test_lane_absent_from_search, ``top/link``
       test_lock_on_jitter_then_skews, test_lock_without_disabled_lane,
       test_lock_without_crc_bad_lane

Version 1.1 review
------------------

The plan for the electron, photon and tau candidates was read before design
work by a reviewer who had the requirements and the whole plan. The reviewer
recomputed the latency (candidate lists close before the jet list, so L stays
118), the 59-word record against the 81-clock event and the output buffer, and
the widths, and found no fault there. The four findings below changed the
plan before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR11
     - A lone saturated tower (1,023 with its flag) seeds an e/γ candidate
       whose ET field saturates to 16,383. Taking "5x5 sum minus its ET"
       from the saturated field gives -15,360 in one reading (isolated) and
       17,408 after a 15-bit wrap in the other (not isolated).
     - medium
     - The isolation sum uses the ET before saturation and is never negative.
       A saturated candidate of either kind has the field 16,383, and its ET
       bin comes from the field.
     - ``top/clusters`` test_saturated_candidates, ``unit/cluster``
       test_isolation_edges
   * - DR12
     - The 9x9 sum of centre row c leaves the window unit with its strips,
       ten rows after the candidate's own 5x5 is complete, so the candidate
       unit would need about 12,000 bits to wait for it. A 17-bit tau
       threshold table would be 4,352 bits, over the flop limit, so it could
       not reset to all ones.
     - medium
     - The window unit gives the 9x9 sums of row c registered four clocks
       after row c+4 enters, and the candidate unit holds its tower rows
       until the sums arrive. Thresholds are 16 bits, sums above 65,535 count as
       65,535, and each table is 4,096 bits in flops.
     - ``top/clusters`` test_tau_isolation_above_16_bits, ``unit/cluster``
       test_isolation_edges, ``unit/jet_finder`` test_directed, test_random
       (window sums against the model)
   * - DR13
     - An event with 20 e/γ candidates keeps 12. A header count of "valid
       candidates" reads 12 in one reading and 20 in the other, in 4 or 10
       bits.
     - medium
     - The header gives the number found before the list keeps 12, saturating
       at 1,023, in bits 19:10 (e/γ) and 9:0 (tau) of word 0.
     - ``top/clusters`` test_many_seeds_and_list_ties, ``unit/cand_sort``
       test_directed, test_random
   * - DR14
     - "Code at most the maximum and fine grain clear or the veto off" parses
       two ways. With the veto off and a code above the maximum, one reading
       makes every hadronic seed an e/γ candidate.
     - medium
     - ``em = (had_frac <= EG_HAD_FRAC_MAX) and not (fine_grain and
       EG_FG_VETO)``, and the interface gives the reset value of every new
       setting.
     - ``top/clusters`` test_em_bit_fraction_and_fine_grain,
       ``unit/tower_cond`` test_em_bit

Review of the table write and boundary changes
----------------------------------------------

Before layout, a reviewer who had no part in the change read the mask array
and calibration writes between rows, the registered unit outputs of the table
ports and the settings split, and worked cases through them: a write and a
read of one row in one clock, a write and an immediate read of one word,
resets between a request and its acknowledge, an access in the first clock
after reset, a LUT read-merge-write split by a candidate row, and a commit
during an event. The mask cases, the resets around a mask write and the LUT
writes between rows were run in scratch simulations of those units, and the
other cases were traced by hand. The one finding below was in the interface
text and not in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR15
     - Every row of an event has a candidate. The interface said a LUT write
       issued at phases 86 to 143 completes at phase 151. A write whose APB
       setup phase is at 86 reads the LUT at 90 and writes it at 91, before
       row 0 reaches calibration at phase 92, so it completes at 93. One set
       up at 144 completes at 151, outside the stated range.
     - low
     - The interface names the APB setup phase and gives 87 to 144.
     - ``unit/jet_calib`` write_between_rows (the 60-clock bound at the
       unit); the phase range itself was traced in the scratch simulation
       only

Version 1.2 review
------------------

The plan for the forward towers was read before design work by a reviewer
who had the requirements and the whole plan. The reviewer recomputed the
geometry and the row positions, the 66-word frame and its CRC length, the
latency (L stays 118 with ``SKEW_MAX`` at 4), the common lane gap of 9
clocks, the frame-store reuse 15 clocks before overwrite, the 17 clocks
between the last row of an event and the first of the next, bank reuse, the
4,608-tower widths, the 96-entry cosh table with its wider exponent, the
range of the m² code and the worst accuracy, and found no fault there. The
two findings below changed the plan before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR16
     - A menu carried over from version 1.1 with ``JET_ETA_MIN/MAX`` at 0 and
       55 now selects rows 0 to 55, eta -4.52 to +2.04. A jet of row 10 in
       1.1 arrives as row 14, and a 1.1 decoder reads it 0.35 off in eta.
       LUT bins and a ``WIN_DETA_HIGH`` of 55 move the same way, although
       the plan claimed that registers and record keep their meaning.
     - medium
     - The claim is withdrawn. The interface gives the old-to-new row rule
       and the conversion of every row setting (*Converting version 1.1
       settings*), and word 0 of the record carries format number 2 in bits
       23:20.
     - ``top/forward`` test_v11_menu_converted (decisions, lists and pair
       codes against the released 1.1 model), ``unit/jet_out``
       format_number_and_wide_deta and every top-level record check (format
       number)
   * - DR17
     - Twelve forward jets of ET 60 in row 2, 5 phi apart, and a central
       dijet of ET 50 at rows 30 and 40. The list keeps the 12 forward jets,
       so HT over rows 4 to 59 is 0 and every central mass window counts 0,
       where 1.1 gave HT 100 and one pair. No range applied after the list
       can bring back a jet that was never listed.
     - medium
     - Banked ``SEED_ROW_MIN`` and ``SEED_ROW_MAX`` (reset 0 and 63) bound
       the rows in which a jet can be declared, before calibration and
       sorting. Rows outside stay neighbours and count in every sum.
     - ``top/forward`` test_dr17_forward_jets_fill_list,
       test_seed_row_range_edges, ``unit/jet_finder`` test_seed_rows

Version 1.3 review
------------------

The plan for the trijet masses and the jet-MHT conditions was read before
design work by a reviewer who had no part in it and had the requirements and
the whole plan. The reviewer worked the commonest events first, recomputed the
trijet identity, the range of the code, the precision of the tangents, the
stage timing and the bank spacing, and found the budgets sound. The three
findings below changed the plan before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR18
     - Two saturated jets in columns 2 and 38. The cosine and sine tables are
       antisymmetric, so ``MHT_X`` and ``MHT_Y`` are both 0, ``MHT_PHI`` falls
       to column 0, ``DPHI_MHT`` is 2 and 34, and a minimum-dPhi veto fails.
       The same event turned by 18 columns passes. Every equal back-to-back
       dijet behaves so, and at-least conditions fire towards a direction
       that does not exist.
     - medium
     - Each jet-MHT condition names one of the four MHT thresholds
       (``MHT_SEL``), and its item term is false in both modes in an event
       that does not pass that threshold.
     - ``top/topo`` test_topo_dr18_back_to_back
   * - DR19
     - The largest trijet code has mantissa 2^17, and the two others have
       mantissa 2^18 - 1 and an exponent 18 lower. Both shift to 0, so
       nearly 2 units are dropped, 2^-16 relative, where the plan said
       2^-17. The worst total stays near 0.17 of 2^-11.
     - low
     - The plan gives 2^-16 for the alignment loss. The accuracy rule is
       unchanged.
     - ``unit/trijet`` test_trijet_alignment_shifts
   * - DR20
     - An MHT at 0.5° (column 0) and a jet in column 4, 22.0° apart, are
       vetoed by a cut of dPhi 0 to 4, while an MHT at 4.9° and a jet in
       column 5, 22.6° apart, pass. The plan's example called this a 20° cut.
     - low
     - ``DPHI_MHT`` is a column distance, and the interface states that
       index ``d`` covers (d - 0.5) x 5° to (d + 0.5) x 5°.
     - ``top/topo`` test_topo_dr20_column_edges

Version 1.4 review
------------------

The plan for the event-level pile-up density was read before design work by
a reviewer who had no part in it and had the requirements and the whole
plan. The reviewer worked the commonest events first and recomputed the
counter widths, the largest ``RHO_SUM`` (60,480), the range of ``RHO``, the
product widths, the bank bits, the record and the phases from the verdicts
(72) and the bank (73) to ``RHO`` at phase 80, and found those sound. The
five findings below changed the plan before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR21
     - ``RHO`` of event k is ready at phase 80 and held until that of the
       next event, at phase 161 of event k. The record of event k is built
       between its phases 166 and 183, so every record would carry ``RHO``
       and ``G`` of event k+1.
     - high
     - ``RHO`` and ``G`` travel with their event to the record. The record
       output keeps them in a store read by the event tag and checks the
       tag by assertion.
     - ``top/rho`` test_rho_alternating_records, ``unit/jet_out``
       rho_of_each_event, ``formal/jet_out`` record_word
   * - DR22
     - The cluster unit's own row 0 enters at phase 76, before ``RHO``
       (phase 80). Taking ``RHO`` at the consumer's row 0 gives every
       event's isolation the previous event's value.
     - medium
     - Every consumer captures ``RHO`` with its tag on the valid pulse,
       after its last use of the previous value, and asserts the tag where
       it forms its first product.
     - ``top/rho`` test_rho_alternating_isolation, ``unit/cluster``
       test_rho_alternating_edge_rows, ``unit/jet_finder``
       test_rho_back_to_back
   * - DR23
     - A threshold plus a ρ term needs 17 bits (65,535 + 15,359). A 16-bit
       add wraps (threshold 65,535 and term 11 give 10, so nearly every
       candidate loses isolation), a saturating add makes 60,000 + 6,000
       pass everything, and a plain 17-bit compare makes a threshold of
       65,535 with a term of 5 fail a tau sum of 70,000.
     - medium
     - A threshold of 65,535 passes every sum, decided on the table entry.
       Otherwise the sum is compared with threshold plus term as whole
       numbers in 17 bits, the tau limit with the tau ET included.
     - ``top/rho/limits`` test_rho_isolation_limits, ``unit/cluster``
       test_rho_full_thresholds,
       test_rho_thresholds_around_sum_minus_term
   * - DR24
     - One area per calibration eta bin cannot fit the rows whose windows
       reach the forward rows. Under the reset map bin 1 holds centre rows 4
       to 7, whose 9x9 windows cover 29, 21, 15 and 11 eta units, so any one
       area is off by up to 81 ``RHO`` there, and the bin map is shared with
       calibration.
     - medium
     - The jet, e/γ and tau area tables are indexed by row, 64 entries each.
     - ``top/rho/jets`` test_rho_jet_rows, ``unit/jet_finder``
       test_rho_terms_per_row
   * - DR25
     - With a cap of 15 and no pile-up, four jets of 20 towers at 15 or
       more give a clipped mean of 0.298, so 24 counts come off every jet,
       against 6 for one such jet alone. 36 hot towers, masked in the jet
       finder, take 10 counts from every jet of every event.
     - medium
     - Towers above the cap are left out of the sum and stay in the count.
       The sum over the towers at or below the cap is
       ``(C_1 + ... + C_cap) - cap * C_(cap+1)``, so each lane keeps 16
       threshold counts.
     - ``top/rho/jets`` test_rho_hard_and_hot_towers, ``unit/rho``
       test_rho_caps, ``formal/rho`` rho_sum

Review of the latency from the nominal trailer
----------------------------------------------

The latency was worked through from the nominal trailer of a lane, with the
lock placed as in L2 and one lane absent from the search. The first finding
changed the menu and the throttle, and nothing before the jet list moved. A
reviewer who had no part in that change then worked the new timing through
settings commits, counter clears, busy edges, resets, resynchronization, the
record output and the bucket proof, and found the other four.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR26
     - One lane sends at its nominal header and the other 35 at skew 4, and
       that lane is disabled, or sends a bad CRC, during the whole search.
       Phase 0 falls on the skewed headers, so the trailer of that lane,
       which is the nominal trailer, comes at phase 61. The decision at
       phase 185 comes 124 clocks after it.
     - high
     - The nominal trailer lies at phase 61 to 67, so the decision must come
       by phase 181. The menu takes 1 clock, because the prescaler ratio is
       taken with the jet list and pass and mask are formed with the item
       terms. The throttle takes 1 clock, because the settings, the tick,
       the rule ageing and the cost are taken on the conditioner's event
       pulse and only eligibility and the accept wait for the fired items.
       The decision comes at phase 181, 114 to 120 clocks after the nominal
       trailer.
     - ``top/link`` test_latency_lane_disabled_in_search,
       test_latency_lane_crc_bad_in_search, ``unit/menu``,
       ``unit/throttle``
   * - DR27
     - A ``COMMIT`` written 2 clocks after a copy is copied 109 clocks after
       it, but the interface still gave the bank budget of the decision at
       phase 185 (old bank free 112 clocks after the copy, a waiting commit
       copied by 113).
     - medium
     - The interface gives 106 clocks from release to decision, the old bank
       free by 108 clocks after the copy and a waiting commit copied by 109.
     - ``top/control`` test_commit_wait_after_copy, ``formal/counters``
       inflight
   * - DR28
     - ``RUN`` with no lane enabled takes a lock tied to no header. Lanes
       enabled afterwards with headers at phase -6 and skew 4 are on time,
       and their decision comes 126 clocks after the nominal trailer.
     - medium
     - No timing of the chip can bound L against lanes that the lock never
       saw. The specification states that L lies from 108 to 126 after such a
       lock and that software must write ``RESYNC`` once it has enabled the
       lanes. *Known issues* lists it.
     - ``top/link`` test_latency_after_lock_without_lanes
   * - DR29
     - The 35 lanes other than one sit at the jitter limit during the search,
       and that lane sends 1 to 6 clocks earlier still, outside its span.
       Its header counts all 36 lanes, so a lock on the highest count takes
       it. After the lock every lane whose header comes more than 6 clocks
       after phase 0 is late in every event until ``RESYNC``: the 7 lanes at
       skew 4 with the lane 1 clock early, all 36 lanes with it 6 clocks
       early.
     - high
     - The latest candidate that holds a majority wins. While more than half
       of the lanes taking part keep to their spans and send a clean frame,
       the earliest of their headers holds a majority and no candidate after
       all of their headers does, so phase 0 lies inside their spans, every
       lane inside its span is on time and L stays from 114 to 120.
     - ``top/link`` test_lock_early_lane_one_clock,
       test_lock_early_lane_six_clocks, test_lock_late_lane_mirror,
       ``unit/aligner`` test_early_lane_outside_span,
       ``dv/model/tests/test_lock_model.py``
       test_early_lane_outside_its_span,
       test_out_of_span_early_lane_does_not_win
   * - DR30
     - The bucket proof allowed a charge only in the clock after its tick.
       The throttle now ticks 38 clocks before the decision, so no charge
       that the throttle makes lay inside the proof.
     - medium
     - The proof lets a charge come in any clock after its tick and before
       the next tick, with the invariant that nothing is charged to an
       event that is still open.
     - ``formal/bucket``

Review of the lock on the latest majority
-----------------------------------------

The lock takes the latest header that holds a majority (DR29). A reviewer
who had no part in the change worked it through the early lane and its
mirror, both sides of an 81-clock block, the wrap of ``ORBIT``, records that
differ between the windows, groups of crossing IDs, lanes spread over 7 and
8 clocks, enable writes near ``q`` = 323, restarts and the timing of the
compare. The first form of the change ordered the candidates by ``h`` and
``b`` alone, with no reach, and the review found the three faults below.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR31
     - ``ORBIT`` = 9, lanes 0 to 34 at the jitter limit and lane 35 1 to 6
       clocks earlier. With ``ORBIT`` 9, ``b - 9`` equals ``b``, so of two
       majority candidates each is later than the other and the scan ends
       on the last one, lane 35's window B header. Phase 0 falls outside
       the spans as in DR29.
     - medium
     - A later candidate lies 1 to 40 clocks after the winner so far, the
       relation of the count with 40 in place of 6, so no two candidates
       are later than each other.
     - ``unit/aligner`` test_early_lane_outside_span,
       ``dv/model/tests/test_lock_model.py``
       test_early_lane_at_orbit_nine, test_later_candidate
   * - DR32
     - Every lane sends the crossing ID of the next event from window B on,
       lane 0 has a bad CRC in window A, and lane 35 is early. Lane 35's
       window A record lies 81 clocks minus its lead after lane 0's window B
       record in the numbering of window A, so without a reach it was later
       and won, with the old numbering.
     - low
     - The reach of DR31 leaves the lock on the jitter limit with the
       numbering of window B.
     - ``dv/model/tests/test_lock_model.py``
       test_numbering_step_between_windows
   * - DR33
     - 19 lanes at the jitter limit, one of them with a wrong crossing ID,
       and 17 lanes 40 clocks late. The specification said that the earliest
       header of the lanes inside their spans holds a majority, but it
       counts 18 of 36 and the search starts again.
     - low
     - The specification asks the lanes inside their spans for valid records
       with crossing IDs of one numbering.
     - ``dv/model/tests/test_lock_model.py``
       test_majority_short_by_a_wrong_crossing_id
