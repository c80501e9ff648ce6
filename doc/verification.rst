Veery-L1T verification
======================

Veery-L1T is verified against one transaction-level Python model, written
from *Veery-L1T functional specification* by engineers who have not read the
RTL. The model lives in ``dv/model/vymodel``. Its front half takes what the
lanes delivered and produces, per event, the lane verdicts, the conditioned
towers with their em bits, the hot-tower state and the jet candidates. Its
back half finds the electron, photon and tau candidates on the conditioned
towers with its own isolation tables, calibrates and sorts the jets, sums,
forms the pair masses and the trijet masses, runs the menu and the throttle
and builds the 60-word record. The two halves meet in ``vymodel.types.EventFront``, which carries
the conditioned towers as well as the jet candidates.

Expected values always come from the model, ``zlib.crc32`` or NumPy, never
from the design. Every test runs from random initial register state, and a
run fails on any failed test, any assertion message in the log, a simulator
error or a missing results file. The unit testbenches and the checks of the
model itself are described in *Veery-L1T unit verification*. This note
covers the top-level tests.

Top-level testbench
-------------------

The harness ``dv/tests/top/tb/vy_tb_top.sv`` instantiates ``vy_l1t_top``
and gives every lane its own stream signals (``g_lane[l].s_tdata`` and so on)
beside a packed bus. Normally one driver coroutine presents all 36 lanes
on the packed bus, which keeps the top at about 1,000 clocks per second of
wall time. One test sends every lane through its own cocotbext-axi
``AxiStreamSource``. The jet record stream goes to a cocotbext-axi
``AxiStreamSink`` with random ``tready`` backpressure, the registers are
written and read through cocotbext-apb, and the decision port is watched on
every pulse. A watchdog fails a test by clock count. The harness asserts that
every lane is ready from the third clock after reset, that nothing is valid
or ready in reset, that a record word is held until its handshake, and that
a decision pulse lasts one clock.

The lane driver records the clock of every word it delivers. After the run
the model parses these words, predicts the lock, and then checks, for every
decision seen:

* the decision comes at phase 181 of its event (116 clocks after the
  trailer at the lock, phase 65) and the events of one run are exactly 81
  clocks apart,
* a run stopped by a ``RUN`` clear ends with the last event started before
  the clear reached the aligner, and a run cut by ``RESYNC`` or an error is
  followed only by a new lock,
* the accept bit, crossing ID and fired items,
* the whole 60-word record, in order, with the records the two-slot buffer
  must drop (worked out from the observed word-59 handshakes, a record being
  written in the clock after its decision) missing and the drop bit on the
  next one.

The record check covers the found counts of word 0, the e/γ and tau
candidate words 47 to 58 and the trijet and MHT direction word 59. The seed thresholds reset to 0, and with the
default settings every tower that the conditioner keeps has its em bit, so
every top-level test compares candidates of both kinds, not only the tests
written for them. A mismatch is printed with the field of the word and, for
a candidate word, the row, phi, ET field and flags of both entries. With
``tready`` held high a test can also require every record to leave its 60
words back to back, no sooner than 63 clocks after its decision.

A test that writes tables or registers after the scenario has scheduled its
frame clocks, and before the first of those frames, also checks its stimulus.
The writes must end before the first frame is due, or every event that the
test relies on must carry good frames on every lane. Otherwise the first
frames go out late, the events come out empty, and the chip and the model
agree on nothing of interest.

Some tests also read every counter over APB at the end of the run and
compare it with the totals of the modelled events: the lane error counters
per kind, parity errors, saturated towers, masks set and released, events
decided and accepted, records dropped, the veto causes, and the fired and
accepted count of every item.

Events after the lanes stop are decided with every lane late, and are
checked too. The event number of the first event after reset is 0.

The testbench library ``dv/tests/top/vytb`` holds the geometry and timebase
of the specification in one place: 64 rows of 72 phi, frames of 66 words,
a lane budget of 2 clocks of jitter and 4 of skew, headers on time from 6
clocks before phase 0 to 6 after it, the period start 4 clocks before phase
0, release of row 0 at phase 75 and of row 63 at 138, busy sampled at phase
178 and the decision at phase 181. Unless a test says otherwise the lanes
send at skews 0 to 4 (lane mod 5), and the lock falls on the skew-2 headers,
the latest whose candidate counts more than half the lanes. Tests that place
lanes against a phase 0 on the nominal header (the table, hardening and
on-time limit tests, the phase-74 write sweep) send every lane at skew 0
through the search and their own skews after it, and check that the first
event decided comes after the switch. Tests that keep their skews through
the search place their late lanes against the skew that the lock rule gives
(``lock_skew``) and check that the model's phase 0 lies there. Before it
compares anything, the run check makes sure
that the model has the same rows, frame length, lane budget, on-time limits,
phases and latency bounds, and fails the test if not.

L is taken from the nominal trailer, 65 clocks after the nominal header of
the event. The lock tests and ``test_latency_every_event`` know the nominal
header of every event from the sender's grid, so they also check L directly.
They find each decision's event by its crossing ID and take L as the
decision clock minus that event's nominal trailer. L must be the same for
every decision of the run and lie from 114 to 120. This check uses neither
the model nor the decision phase of the testbench, so it fails on a design
whose decision comes late even if the phase constants were wrong as well.

Where the testbench cannot know a clock exactly, the model takes a range and
the test passes only if the design lands inside it:

* A search starts between 1 clock before and 3 clocks after the end of the
  ``RUN`` write as the testbench sees it. A search that finds no majority
  restarts anywhere from ``q`` = 324 to 405, which the specification leaves
  open. After ``RESYNC`` the next search starts 1 clock before to 3 clocks
  after the end of the last release (phase 138 of the last started event).
* A ``RESYNC`` or ``RUN`` clear that reaches the aligner within a clock of a
  period start may or may not let that event start.
* An enable write that completes at ``q`` = 322 or 323 of a search may count
  or not, so the model allows the lock of either reading. Every search, a
  restart included, takes ORBIT at ``q`` = 0, the enables at ``q`` = 323 and
  SLOT at each header.
* The settings copy of a commit falls in the clock after the ``pready`` of
  its ``COMMIT`` write, or 2 clocks after the decision of the last event
  released with the set two commits back when that is later, because that
  event still names the target bank (the bank rule of the interface note).
  An event whose release starts within 2 clocks of a copy may carry either
  settings set. The model tries both and keeps the set that the decision
  and, where the record was kept, the whole record match. ``HOT_CLEAR`` is
  written well away from release starts for the same reason.
* An isolation threshold write reaches every event whose release starts
  more than a clock after its ``pready``, and no event decided more than a
  clock before the write was issued. The testbench logs every isolation
  write with both clocks. A write that may land inside an event is an error,
  except in the test that races such writes on purpose (see *Electron,
  photon and tau candidates* below).

Every test below runs in the ci suite on the seeds given and in the long
suite on seeds 11 to 14, where some take more events, phases or rows as
noted.

=================================================  ==============  ================================================================
test                                               ci seeds        checks
=================================================  ==============  ================================================================
link ``test_skew_limits``                          ci 1            every lane at skew 0 through the search, then lanes at skew 0
                                                                   and exactly 6 good and a lane at 7 late in every event (DR4),
                                                                   STATUS searching and locked before RUN, during the search and
                                                                   once locked
link ``test_early_limit``                          ci 1            every lane at skew 0 through the search, lanes moved after the
                                                                   lock to 6 clocks before phase 0 good, a
                                                                   lane moved to 7 clocks before it late in every event, its
                                                                   frames excess of the event before, and all counters
link ``test_trailer_deadline``                     ci 1            every lane at skew 0 through the search, then trailers at
                                                                   phase 71 complete the frame, trailers at phase 72
                                                                   make the lane late with every row on time, and gaps in rows
                                                                   0, 20 and 63 leave a lane good while every row ``r`` is at
                                                                   the FIFO head by phase 9 + ``r`` and make it late once a row
                                                                   misses that clock by one
link ``test_missing_frames``                       ci 1            a lane that never sends is late, a lane that misses one event is
                                                                   good at the next
link ``test_wrong_crossing_id_mid_run``            ci 1            one lane with a wrong crossing ID from mid-run has a header
                                                                   verdict from then on
link ``test_frame_errors``                         ci 1            CRC, marker, lane number, slot, short, long and missing-tlast
                                                                   frames (the next frame is lost), a stray word after a
                                                                   trailer (the next frame is lost), a wrong marker on a short
                                                                   frame (length), parity errors and saturated towers, and all
                                                                   counters
link ``test_run_at_every_phase``                   ci 1            RUN set at phases 0, 2, 4, 5, 40, 70, 76 and 80 of a skewed
                                                                   event, every lane good after lock (DR1). Long runs take 27
                                                                   phases and about 20 events after each lock.
link ``test_bad_crc_while_searching``              ci 1            every lane has a bad CRC in both search windows, the first
                                                                   search fails, the next one locks, lanes good (DR1)
link ``test_lock_with_jitter``                     ci 1            headers jitter by up to 2 clocks around skews 0 to 2 in every
                                                                   event, search included: the lock takes a header inside the
                                                                   spans, every lane good in every event, L constant and at most
                                                                   120 (118 on seed 1)
link ``test_lock_one_lane_far_late``               ci 1            lock case (a): one enabled lane 40 clocks late, L constant and
                                                                   at most 120 (118)
link ``test_lock_earliest_lane_bad_crc``           ci 1            lock case (b): the earliest lane has a CRC error in every
                                                                   frame, L constant and at most 120 (118)
link ``test_lock_first_lane_wrong_crossing_id``    ci 1            lock case (c): lane 0 first with a wrong crossing ID and a good
                                                                   CRC, L constant and at most 120 (119)
link ``test_lock_first_lane_misses_search_frame``  ci 1            lock case (d): lane 0 at skew 0, the others at 2 to 4, lane 0
                                                                   misses a frame in window A, L constant and at most 120 (119)
link ``test_disabled_lanes_and_orbit``             ci 1            disabled lanes (some sending off-phase or bad frames) read as
                                                                   disabled, the crossing ID wraps at ORBIT = 1,000
link ``test_no_lane_enabled``                      ci 1            first period start at q = 405 (phase 0 at 409) with crossing
                                                                   ID 0, events run zeroed
link ``test_lock_on_jitter_then_skews``            ci 1            every lane 2 clocks early from the RUN write until LOCKED reads
                                                                   1, then at its static skew (lane mod 5): phase 0 two clocks
                                                                   before the nominal header, every decision at phase 181 of it
                                                                   with the crossing ID of its slot, L = 114 for every event,
                                                                   one decision for every slot from the lock on, every lane good
                                                                   in every event, quality words without lane bits or link
                                                                   flags, no late count in LANE_ERR, all counters
link ``test_lock_without_disabled_lane``           ci 1            lanes 0, 35 and 17 in turn (the third one 6 + seed mod 28 on
                                                                   the long seeds) at the nominal header, the other 35 lanes 4
                                                                   clocks later, and that lane disabled until LOCKED reads 1:
                                                                   phase 0 on the 35 lanes, every decision at phase 181 of it,
                                                                   L = 120 for every event, that lane good with its header at
                                                                   phase -4 from the first event that takes the enable write,
                                                                   quality words as built, no late count in LANE_ERR, all
                                                                   counters
link ``test_lock_without_crc_bad_lane``            ci 1            the same lanes with one CRC bit flipped in every frame until
                                                                   LOCKED reads 1: that lane crc before and good from its first
                                                                   clean frame on, with the checks above
link ``test_latency_lane_disabled_in_search``      ci 1            default settings and RUN as soon as ``INIT_DONE`` is set, lane
                                                                   17 at the nominal header and the other 35 lanes 4 clocks later,
                                                                   clean frames back to back, lane 17 disabled until LOCKED reads
                                                                   1: phase 0 on the late headers, every decision the same number
                                                                   of clocks after the nominal trailer and at most 120 (120), at
                                                                   phase 181, one decision for every slot from the lock on, every
                                                                   lane good in every event, quality words clean, all counters.
                                                                   It fails with L = 124 on the tree before the decision moved.
link ``test_latency_lane_crc_bad_in_search``       ci 1            the same with lane 17 enabled and one CRC bit flipped in every
                                                                   frame until LOCKED reads 1: the same checks, and lane 17 crc in
                                                                   the first event decided alone, because its frame starts at
                                                                   phase -4, before LOCKED rises. It also fails with L = 124
                                                                   before the change.
link ``test_latency_after_lock_without_lanes``     ci 1            RUN with every lane disabled locks on no header, and all lanes
                                                                   are enabled once LOCKED reads 1. One event, in which lane ``i``
                                                                   sends its header a clock after lane ``i - 1``, places phase 0
                                                                   by the on-time limit of -6 in its record, which must agree
                                                                   with LOCKED rising at phase -3. Then clean frames with the
                                                                   lock's crossing IDs, every header at phase -6 and at skew 4
                                                                   (nominal header at phase -10): every lane good and L = 126 for
                                                                   every event. After RESYNC the chip locks on the lanes' headers:
                                                                   L = 120 for every event, one decision for every slot before
                                                                   and after RESYNC, every lane good, quality words clean, all
                                                                   counters
link ``test_lock_early_lane_one_clock``            ci 1            default settings and RUN once ``INIT_DONE`` is set, lanes 0, 17
                                                                   and 35 in turn 3 clocks before the nominal header until LOCKED
                                                                   reads 1 and the other 35 at the jitter limit, then every lane
                                                                   at skew lane mod 5: phase 0 on the jitter limit, every lane
                                                                   good in every event (quality words and late counters), L = 114
                                                                   for every event, one decision for every slot, all as the
                                                                   model. It fails on the RTL before the lock on the latest
                                                                   majority (L = 113, the 7 lanes at skew 4 late) (DR29)
link ``test_lock_early_lane_six_clocks``           ci 1            the same with the outside lane 8 clocks before the nominal
                                                                   header, where its candidate counts all 36 lanes: the same
                                                                   checks. It fails on the RTL before the change (L = 108, all
                                                                   36 lanes late) (DR29)
link ``test_lock_late_lane_mirror``                ci 1            lanes 0 and 35 at 5 and 10 clocks after the nominal header and
                                                                   lane 17 at 5 to 10, one lock each, until LOCKED reads 1, the
                                                                   others at the skew limit, then lane l at l mod 7 - 2: phase 0
                                                                   on the skew limit, every lane good in every event, L = 120
run_control ``test_resync_at_release_rows``        ci 1            RESYNC at release rows 0, 3, 14, 27 and 63 (every third row
                                                                   long), then once more during the following search: every
                                                                   started event decided once, nothing more, and a new lock (DR2)
run_control ``test_run_clear_at_release_rows``     ci 1            RUN clear at release rows 1, 20 and 50 (every fourth row
                                                                   long), no decision until RUN is set again (DR2)
run_control ``test_reset_mid_traffic``             ci 1            reset in mid-event, a LUT write and an ID read in the first
                                                                   clock after it (DR5), a lane word held across the reset, then
                                                                   a run that matches the model with the written LUT (DR3), every
                                                                   event carrying an isolated seed in row 27, the row whose bin
                                                                   the LUT writes cover
e2e ``test_latency_every_event``                   ci 1            decision 116 clocks after the trailer at the lock and L from
                                                                   the nominal trailer constant and at most 120, on every event,
                                                                   clean, with lane errors, with
                                                                   saturated and parity-error towers, and with a 9x9 window near
                                                                   1,022 whose raw ET saturates the calibration (DR7)
e2e ``test_throughput_back_to_back``               ci 1            events every 81 clocks at 20 % backpressure, one decision and
                                                                   one record each, none dropped (24 events, 120 long)
e2e ``test_record_drops``                          ci 1            75 % backpressure, dropped records and drop bits as predicted,
                                                                   and all counters
e2e ``test_random_traffic``                        ci 1            random skews, jitter from -2, gaps on time and late, every frame
                                                                   error kind, parity, saturation, DAQ busy, backpressure, all
                                                                   counters, then COUNTER_CLEAR (14 events, 300 long)
e2e ``test_busy_sampling``                         ci 1            one-clock busy pulses at phases 175 to 180, only those in
                                                                   phase 178 veto the event
e2e ``test_thresholds_under_traffic``              ci 1            four commits of new settings under traffic, every event
                                                                   matches one whole settings set (DR10)
e2e ``test_commit_storm``                          ci 1            twelve commits as fast as the block takes them: each waits
                                                                   while the other bank is named by an event in flight, the copy
                                                                   follows that event's decision within 2 clocks, every event
                                                                   matches one whole settings set and none goes back (DR10)
e2e ``test_lanes_through_axi_sources``             ci 1            clean frames from 36 AxiStreamSource instances
e2e ``test_hot_tower_and_manual_mask``             ci 1            a hot tower and a stuck saturation bit auto-masked at the top,
                                                                   a CRC event inside the window, HOT_CLEAR under traffic
                                                                   unmasks until the window passes again, manual masks over APB,
                                                                   hot memory and mask read back over APB, all counters
spy ``test_spy_next_and_chosen_event``             ci 1            ARM under traffic captures the next event to start its release,
                                                                   read whole (4,101 words: rows with bad lanes zeroed, unused
                                                                   words zero, verdict codes, tag), then ARM with MODE captures a
                                                                   chosen crossing ID
spy ``test_spy_rearm_while_reading``               ci 1            ARM again in the middle of reading a capture, CAPTURED clears,
                                                                   the next capture holds the new event
spy ``test_spy_read_after_reset``                  ci 1            an SPY_DATA read in the first clock after reset completes,
                                                                   SPY_STATUS and SPY_EVENT read 0, SPY_ADDR advances
control ``test_counter_clear_in_flight``           ci 1            COUNTER_CLEAR at phases 32, 112 and 175 of an event (eight
                                                                   phases long), each in a run with lane errors, parity,
                                                                   saturation, masks set and released in every event and
                                                                   dropped records: every counter matches the model's totals
                                                                   from the clear on, by the counting phases of the interface
control ``test_lane_enable_while_locked``          ci 1            lane enables written while locked before and after phase 74
                                                                   of events, a lane of the upper word, every lane off for one
                                                                   event: verdicts follow the values at phase 74, lock kept
control ``test_slot_while_locked``                 ci 1            SLOT written at phase 40 of the event whose frames first
                                                                   carry it, after phase 74, to a wrong value for two events and
                                                                   back at phase 2 among the headers: verdicts follow SLOT at
                                                                   phase 74 on every lane, lock kept
control ``test_resync_during_search``              ci 1            RESYNC at q 40, 120, 200, 300 and 370 of successive searches
                                                                   (every 37 long), STATUS shows SEARCHING and not LOCKED in
                                                                   every read, the lock follows the last restart
control ``test_spy_read_while_armed``              ci 1            ARM with MODE for an event eight ahead of a first capture:
                                                                   reads before its release return the previous capture, reads
                                                                   started in it old or new words, and after CAPTURED the new
                                                                   capture
control ``test_commit_copy_at_release_start``      ci 1            COMMIT with the other bank free, completing so that the copy
                                                                   falls at phase 75 of an event (its row 0 release) and at 74, 76
                                                                   and 73, with seed and menu thresholds that a marked tower tells
                                                                   apart: the event keeps the old bank for a copy at 74 to 76 and
                                                                   takes the new one at 73, every later event takes the new one,
                                                                   and every record and decision matches the model with that bank
control ``test_commit_wait_after_copy``            ci 1            a COMMIT behind a pending one completes 2 clocks after that
                                                                   copy and is copied when the event that still carries the old
                                                                   bank is decided (81 clocks after the copy on seed 1), and a
                                                                   COMMIT 3 clocks after a copy at phase 74 waits the full 109
                                                                   clocks. STATUS, read back to back with the last read aimed at
                                                                   the clock after the copy, shows COMMIT_PENDING and the old
                                                                   ACTIVE_BANK up to the copy clock of the bank rule and neither
                                                                   in the clock after, and every event carries the set of its bank
hardening ``test_stuck_valid_random_words``        ci 1            tvalid held high with random words on three lanes (ending on
                                                                   tlast, ending without it after a good frame, and on a lane at
                                                                   skew 6 right after its trailer at phase 71): the other 35
                                                                   lanes good, touched events not good, the lane good again at
                                                                   the first clean frame after a tlast (four repeats long)
hardening ``test_back_to_back_frames``             ci 1            well-formed frames with no gap, crossing IDs running per frame
                                                                   or per window: good, header and late as the rules give, a
                                                                   longer run judged by the touch rule (every event whose window
                                                                   from phase -6 to 74 holds one of its words)
hardening ``test_over_long_frame``                 ci 1            frames of 400 and 100 words (the queued frame goes out late),
                                                                   and of 70 words with word 65 at phase 71 (length) and phase 72
                                                                   (late), and a frame late from row 9 that ends by phase 71
                                                                   (length wins over late)
hardening ``test_two_frames_in_one_event``         ci 1            a repeated frame of event k (the frames of k+1 to k+3 late
                                                                   behind it and that of k+4 at phase 6 and good, the gap between
                                                                   frames being 15 clocks), the next event's frame right behind
                                                                   the frame of its event, a short frame then a good one, a frame
                                                                   at phase -7 (excess of the event before, its own event late),
                                                                   a lone word with tlast at phase -6 (length) and at -7
                                                                   (excess): excess frames count in no verdict or counter
hardening ``test_missing_tlast_many_words``        ci 1            tlast dropped on three frames, and 250 words that stop without
                                                                   tlast: the first clean frame is lost, the next one good
hardening ``test_broken_lanes_during_search``      ci 1            random words on one lane and frames back to back on another
                                                                   through the lock search and after it: the lock and every other
                                                                   lane as without them, both lanes good again afterwards
hardening ``test_random_broken_lanes``             ci 1            broken stretches of every kind on 1 to 3 lanes at random skews,
                                                                   queued frames late behind them (16 events, 70 long). Every
                                                                   hardening test also reads the verdicts of every third event or
                                                                   so from the spy buffer and all counters
=================================================  ==============  ================================================================

The long suite runs ``dv/tests/top/long``, which holds both link modules
(``test_top_link.py`` and ``test_top_link_search.py``), run_control, e2e and
spy with the plusarg ``+vy_long``, ``dv/tests/top/control/long``,
``dv/tests/top/hardening/long`` and ``dv/tests/top/clusters/long`` (below).
The six tests of ``test_top_link_search.py`` take no more slots in the
long suite, only other seeds.

The tests below, of register and table writes that meet events, searches and
captures in flight, run in the ci suite on seed 1 and in the long suite on
seeds 11 to 14 (``dv/tests/top/run_changes/long``, ``clears/long`` and
``tables/long``, ``+vy_long``). The sweeps take more clocks or phases in the
long suite as noted, and the other tests run there with their ci plan on
other seeds.

==========================================================  ====================================================================
test                                                        checks
==========================================================  ====================================================================
run_changes ``test_orbit_write_waits_for_next_search``      ORBIT written while locked (720 over 1,000), during the next
                                                            search (2,000) and while locked again (1,500): each run wraps at
                                                            the ORBIT its search took, RESYNC and RUN cleared and set bring
                                                            the new value, every lane good, all counters
run_changes ``test_lane_enable_during_search``              three enable writes before ``q`` = 321, the upper word included:
                                                            the search locks on the lanes enabled at ``q`` = 323, and events
                                                            take the enables at phase 74
run_changes ``test_slot_during_search``                     SLOT written between the search windows as the senders move to
                                                            it, four lanes a frame early: no restart, every lane good with
                                                            the new SLOT, all counters
run_changes ``test_enable_off_before_close_moves_lock``     six lanes of a 20-lane group off at ``q`` 250 and on at 345,
                                                            against 16 lanes one crossing ahead: the smaller group locks with
                                                            16 of 30
run_changes ``test_enable_on_by_close_counts``              lanes disabled at every header and enabled at ``q`` 290 count, a
                                                            disable at 345 does not: the larger group locks with 20 of 36
run_changes ``test_no_lane_enabled_at_close``               every lane off at ``q`` 300 and on at 345: first period start at
                                                            ``q`` = 405 (phase 0 at 409) with crossing ID 0, every lane a
                                                            header verdict afterwards
run_changes ``test_enable_off_fails_search_orbit_retaken``  16 against 16 of 32 lanes gives no majority, the restart takes
                                                            ORBIT 1,000 and all enables, crossing IDs wrap at 1,000, and
                                                            ORBIT written during the restart is held
run_changes ``test_slot_between_windows_decides_lock``      SLOT changed between the window A and B headers: window A of
                                                            lanes 0 to 9 and window B of lanes 10 to 19 are valid, 20 of 36,
                                                            so the first search locks
run_changes ``test_enable_write_at_close_of_records``       a lane-enable write that tips the majority between two groups of
                                                            lanes one crossing apart, completing at every clock from 320 to 327
                                                            after the RUN write of successive searches (316 to 333 long, where
                                                            each seed takes another pair of groups, one with lanes of the upper
                                                            word): the lock of the enables at ``q`` = 323, either reading for a
                                                            write at ``q`` = 322 or 323, one start delay that fits every search,
                                                            and writes on every ``q`` from 321 to 324 for that delay
run_changes ``test_orbit_write_at_search_start``            ORBIT written, 2,000 and 3,564 by turns, to complete from 1 clock
                                                            before to 5 after the end of the last release of a run (4 before to
                                                            8 after long), each search following a RESYNC (long, every second
                                                            one RUN cleared and set again during that release): each search
                                                            takes the ORBIT in force at ``q`` = 0, as its crossing IDs show, one
                                                            start delay fits every search, and the writes fall on both sides of
                                                            ``q`` = 0
run_changes ``test_slot_write_at_header_clock``             SLOT written to complete from 2 clocks before to 2 after the
                                                            window-B header of the lane that decides the majority (4 long), one
                                                            search each: the search compares SLOT as it is in the clock of each
                                                            header, so it locks at once when the write completes by that clock
                                                            and restarts otherwise, as the model gives, and both outcomes occur
run_changes ``test_enable_and_slot_writes_at_phase_74``     while locked, one lane (7 or 33 by seed) disabled and enabled again,
                                                            then SLOT set wrong and right again, each write completing at one of
                                                            phases 71 to 76 of an event (68 to 79 long): a write by phase 72
                                                            applies to that event, one from phase 75 on to the next, and one at
                                                            phase 73 or 74 to either, which the model tells from the record,
                                                            lock kept
clears ``test_counter_clear_at_counting_phases``            COUNTER_CLEAR at phases 19, 20, 23, 25, 58, 74, 82, 83 and 90 of the
                                                            fifth event of a run, on the first phase, inside and one clock
                                                            past the counting range of every group, with every lane verdict,
                                                            parity, saturation, masks set and released, all four veto causes
                                                            and a dropped record in flight: every counter as the model from
                                                            the clear on
clears ``test_counter_clear_at_every_counting_phase``       COUNTER_CLEAR at every phase of the counting range of every group
                                                            (lane phases 74 to 82, tower 139 to 170, decision 181 to 184, drop
                                                            182 to 186 of their events), eight of them on the ci seed and the
                                                            rest shared among the four long seeds, each in a run as above: every
                                                            counter as the model from the clear on, the boundary event counted
                                                            whole or not at all in each group, and the phases at which each
                                                            group kept or cleared it reported
clears ``test_spy_reads_across_capture``                    SPY_DATA reads started at phases 57 to 150 of the captured event,
                                                            ARM and ARM with MODE in turn: reads done before the release
                                                            return the previous capture, reads after CAPTURED the new one,
                                                            reads in between old or new and never old again, each answered
                                                            within one event, SPY_ADDR advancing once per read
tables ``test_lut_writes_race_events``                      one LUT entry written 19 times (multiplier, offset, both, and the
                                                            multiplier twice back to back) at phases 32 to 176: each row sees
                                                            the old or new word in stream order, events released after a
                                                            write see it, every write shows in some event, records as the
                                                            model for the content seen
tables ``test_mask_writes_race_events``                     four mask words (all three word positions) toggled alone and in
                                                            groups at phases 42 to 162, towers above threshold under toggled
                                                            and held bits: the same rule per row, words read back
tables ``test_back_to_back_writes_and_reads``               a LUT and a mask word written twice back to back and read back at
                                                            once, LUT and mask words read while their rows pass (last value
                                                            written), hot-tower words read while events update them (before
                                                            or after the update of an event in flight)
tables ``test_lut_write_at_every_phase``                    two LUT entries, each used by a jet in every tenth row, their
                                                            multipliers and offsets written by turns, one write every other
                                                            event at every fourth phase in turn (every phase long): every fit of
                                                            each record has the rows see the writes in stream order, the first
                                                            rows to see successive writes never go back, events released after a
                                                            write see it, every write is bound to be seen by some event, and the
                                                            split events are counted
tables ``test_mask_burst_at_every_phase``                   four mask words over jet towers toggled in one burst every other
                                                            event, at every fourth phase in turn (every phase long), three sets
                                                            of rows by turns and the rows of a burst in falling or rising order:
                                                            the same rules, each burst seen whole by the events released after
                                                            it, the words read back at the end
tables ``test_hot_clear_at_conditioning_start``             HOT_CLEAR at 16 phases from 42 to 104 of events (every phase from 42
                                                            to 121 long), across the clocks at which conditioning can start, and
                                                            once twice back to back, with a tower firing in every event: each
                                                            clear taken by the first event to start its conditioning after it,
                                                            one start offset for every clear, the next event conditioned without
                                                            the mask bit, two clears merged, a hot-tower word read after each
                                                            clear before or after an update in flight, all counters
tables ``test_row_split_reached``                           the two sweeps above, earlier in the same module, met at least one
                                                            event whose rows were split for sure by a LUT write and one split by
                                                            a mask write, since a rule check that never meets a split proves
                                                            nothing of it
==========================================================  ====================================================================

Electron, photon and tau candidates
-----------------------------------

The tests in ``dv/tests/top/clusters`` take the candidates of both kinds to
the edges of the specification: seeds and their ties, sums, saturation,
isolation at its threshold, the em bit, lists and found counts, and the menu
terms. Their menu turns the candidate conditions into items, alone and with
jet, HT, MHT, mass and veto terms, so the decisions depend on the candidates
too. Each test runs the usual check of every decision and record against the
model, and then checks, from the model's candidates of the events decided,
that the stimulus reached the cases it was written for. Where a threshold is
placed at an isolation sum, the sum comes from the model before the run.

They run in the ci suite on seed 1 and in the long suite on seeds 11 to 14
(``dv/tests/top/clusters/long``, ``+vy_long``), where two of them take more
commits or events as noted.

=====================================================  ========  ================================================================
test                                                   ci seeds  checks
=====================================================  ========  ================================================================
clusters ``test_isolation_at_threshold``               ci 1      seven clusters, each in its own eta bin, with thresholds at the
                                                                 model's isolation sum, one above and one below it, and a second
                                                                 map one higher inside both windows: a candidate at its threshold
                                                                 isolated, one above it not, for both kinds, with energy just
                                                                 outside the 5x5 counting for the tau only
clusters ``test_em_bit_fraction_and_fine_grain``       ci 1      seeds with every fraction code, fine grain clear and set, under
                                                                 seven ``EG_HAD_FRAC_MAX`` and ``EG_FG_VETO`` pairs switched by
                                                                 commits under traffic: only seeds with the em bit are e/γ
                                                                 candidates, every seed is a tau candidate, codes below, at and
                                                                 above the maximum met with both fine-grain values and both veto
                                                                 settings (DR14)
clusters ``test_ties_phi_wrap_and_edge_rows``          ci 1      equal towers in phi, in eta, on both diagonals and in a square,
                                                                 equal candidate ETs in one row and across rows, clusters across
                                                                 phi 0, seeds in the first and last central rows (4 and 59)
                                                                 with forward towers beside them and in their tau windows,
                                                                 forward towers on rows 0 and 63 and one above a central tower,
                                                                 thresholds at or one below the model's sums: the seeds the tie
                                                                 rule gives and none in a forward row, equal ETs listed in row
                                                                 and phi order, an edge candidate failing its threshold
clusters ``test_many_seeds_and_list_ties``             ci 1      36 seeds in one row and 18 at the same top ET in another, and
                                                                 1,008 seeds in one event (one on every even central row and
                                                                 phi, the even forward rows holding would-be seeds): lists
                                                                 in ET, row and phi order with equal ETs across rows, found
                                                                 counts of 54 for both kinds and of 1,008 taus (DR13)
clusters ``test_saturated_candidates``                 ci 1      a lone saturated seed and saturated towers on the diagonal and
                                                                 on an edge of a tau 3x3, with thresholds around the isolation
                                                                 sum of the ET before saturation: ET field 16,383 in ET bin 15
                                                                 with the flag, and both isolation outcomes for every shape and
                                                                 kind (DR11)
clusters ``test_tau_isolation_above_16_bits``          ci 1      tau isolation sums of 65,534, 65,535, 65,536, 72,000 and 73,656
                                                                 against thresholds 65,534 and 65,535: 65,535 passes every sum,
                                                                 65,534 fails the sums from 65,535 on (DR12)
clusters ``test_zeroed_masked_and_hot_seeds``          ci 1      CRC errors on the lane of a would-be seed and on a lane inside
                                                                 the windows of another, a manual mask bit and an auto-masked hot
                                                                 tower under seeds: zeroed towers carry no ET and no em bit,
                                                                 their neighbours become the seeds, all counters
clusters ``test_isolation_writes_race_events``         ci 1      one entry of each table written, 19 writes in all and some back
                                                                 to back, at phases 32 to 184 while rows of its eta bin pass (a
                                                                 cluster in each): the race check below, at least five events
                                                                 with a write in flight for each kind, every write but the first
                                                                 of a back-to-back pair bound to be seen by some event, the last
                                                                 value read back
clusters ``test_threshold_commits_race_events``        ci 1      seed thresholds, em rule, conditions and item minima of both
                                                                 kinds committed as fast as the block takes them over
                                                                 full-occupancy events (10 commits, 24 long): at least two copies
                                                                 wait for the target bank, every event matches the set that the
                                                                 bank rule gives it, and none goes back to an older set
clusters ``test_reset_mid_traffic_with_candidates``    ci 1      reset in mid-event with thresholds written: the entries written
                                                                 read 65,535 after it, a threshold write in the first clock after
                                                                 it waits for ``INIT_DONE`` and reads back, and the run that
                                                                 follows with new thresholds matches the model, all counters
clusters ``test_random_full_occupancy``                ci 1      towers above zero on every lane in every event, random fraction
                                                                 codes, fine-grain bits, seed thresholds, em rule, conditions,
                                                                 tables and menus that mix e/γ and tau terms with jet, HT, MHT
                                                                 and mass terms: every decision at phase 181, 81 clocks apart,
                                                                 every record of 60 words back to back with ``tready`` high, all
                                                                 counters (14 events, 200 long)
=====================================================  ========  ================================================================

``test_isolation_writes_race_events`` is checked by
``dv/tests/top/clusters/isorace.py``. For every event and kind it takes the
isolation writes that the event must see and those it may see (the bounds
given above), models the candidates under every table state in between and
fits the isolation flags of the record row by row. The rows must take the
states in stream order, a later row never on an older state than an earlier
one, and the first row of an event never on an older state than the last row
of the event before. A record that no such split fits fails the test. The
decision and the record are then compared with the model for the states
found. Only rows with a listed candidate show their state, so the test places
one cluster in each of twelve central rows of the eta bin it writes.

Cover points
------------

The cover points of the test plan are ``cover property`` lines in coverage
modules under ``dv/cover``, one module per unit, bound to the unit's module,
so that the unit testbench and the top-level tests both reach them. They read
the ports of the unit (the lock search at the ports of ``vy_link_lock``, the
prescalers at those of ``vy_prescaler``). Some points rebuild state from those
ports: the throttle module keeps every bucket's level from the credits, the
cost and the decisions, the menu module forms the nine terms of every item
(the e/γ and tau condition counts from the lists at their pulses, and the
jet-MHT counts again from the jet list, held until the sums bring the jet
angles), the jet-finder, candidate-unit and calibration modules keep the input
rows to match them with the output rows, and the candidate-sorter module
counts the candidates of an event without the saturation of the found count.
The conditioner module applies the em rule of the event's bank to the raw
tower words of good lanes. The trijet module sums the pair codes of every
valid triplet by the trijet rule to see which normalization each takes, the
energy-sums module carries the valid bits and columns of the list beside the
sums to find the jet angles that wrap, and the record-output module counts the
words of a record to find word 59. The candidate sorter is placed twice at the
top, so its points merge the e/γ and the tau instance. The simulator builds
the same modules, so every run of ``make test`` elaborates them too. ``make
coverage`` collects the points under Verilator and fails on any point that is
neither hit nor excluded with a reason (see *Line and branch coverage*,
section *Cover points*).

A row with ``NN`` stands for 32 points, one per item bucket (00 to 31), a row
with ``W`` for 8 points, one per mass window (0 to 7), and a row with ``R``
for 4 points, one per trigger rule. A row with ``O`` stands for 8 points, one
per octant of ``MHT_PHI`` (columns 9 x O to 9 x O + 8), and rows with ``T``
and ``C`` for 4 points each, one per trijet window and one per jet-MHT
condition (0 to 3). Lock cases (a) to (d) are those of *Veery-L1T design
review*. The last column names the tests we expect to hit the point.

The 57 points added in version 1.3 were all hit when we ran the ci seed of
the trijet, energy-sums, menu, record-output and register-block unit tests
under Verilator. The top-level tests named for them have not been run under
Verilator yet.

====================================  ==================================================  ================================================
point                                 hit when                                            expected from
====================================  ==================================================  ================================================
``c_verdict_good``                    an event has a good lane                            every top-level test
``c_verdict_disabled``                an event has a disabled lane                        link ``test_disabled_lanes_and_orbit``
``c_verdict_length``                  an event has a length verdict                       link ``test_frame_errors``
``c_verdict_header``                  an event has a header verdict                       link ``test_frame_errors``
``c_verdict_crc``                     an event has a CRC verdict                          link ``test_frame_errors``
``c_verdict_overflow``                an event has an overflow verdict                    none: excluded, no lane input reaches it
``c_verdict_late``                    an event has a late verdict                         link ``test_missing_frames``
``c_wrong_bcid_mid_run``              locked, a lane good in one event has a header       link ``test_wrong_crossing_id_mid_run``
                                      verdict in the next with marker, lane number and
                                      slot right
``c_lock_no_lane``                    ``locked`` rises with no lane enabled               link ``test_no_lane_enabled``
``c_lock_retry``                      a search ends without a majority                    link ``test_bad_crc_while_searching``
``c_lock_lane_far_late``              lock case (a): a valid record lags the winner's     link ``test_lock_one_lane_far_late``
                                      by 7 to 40 clocks
``c_lock_earliest_lane_bad``          lock case (b): the first header of window A is not  link ``test_lock_earliest_lane_bad_crc``
                                      a valid record
``c_lock_earliest_lane_outvoted``     lock case (c): the first header of window A is a    link ``test_lock_first_lane_wrong_crossing_id``
                                      valid record at another h than the winner's
``c_lock_lane_window_b_only``         lock case (d): a lane has a valid window-B record   unit/aligner ``test_lock_cases``, spy (not link
                                      and no header in window A                           ``test_lock_first_lane_misses_search_frame``,
                                                                                          whose lane still has a header in window A)
``c_lock_majority_passed_over``       a candidate that holds a majority lies before the   link ``test_lock_early_lane_one_clock``,
                                      winner                                              ``test_lock_early_lane_six_clocks``,
                                                                                          unit/aligner ``test_early_lane_outside_span``
``c_lock_later_across_block``         the scan replaced a majority candidate by a later   unit/aligner ``test_majority_across_block``
                                      one past the end of the 81-clock block (smaller
                                      ``h``, ``b - 9``) and ended on the winner
``c_lock_larger_count_passed_over``   a candidate that holds a majority counts more       link ``test_lock_early_lane_one_clock``,
                                      lanes than the winner                               ``test_lock_early_lane_six_clocks``,
                                                                                          unit/aligner ``test_early_lane_outside_span``
``c_lock_full_span``                  a valid record lags the winner's by exactly 6       link ``test_skew_limits``,
                                      clocks                                              ``test_lock_with_jitter``, unit/aligner
                                                                                          ``test_skew_limits_and_tag``
``c_lock_record_block_start``         a valid record from the first 4 clocks of an        link ``test_run_at_every_phase``, unit/aligner
                                      81-clock block of ``q`` lags the winner's by 0      ``test_run_at_many_clocks``
                                      to 6 clocks
``c_lock_lane_disabled``              a lane outside the search enables has headers in    link ``test_lock_without_disabled_lane``,
                                      both windows, with some lane enabled                ``test_disabled_lanes_and_orbit``, unit/aligner
                                                                                          ``test_lane_absent_from_search``
``c_lock_lane_frames_bad``            an enabled lane has good headers in both windows    link ``test_lock_without_crc_bad_lane``,
                                      and no frame of them ends good by ``q`` = 324       ``test_lock_earliest_lane_bad_crc``,
                                                                                          unit/aligner ``test_lane_absent_from_search``
``c_hot_mask_set``                    an auto-mask bit is set                             unit/tower_cond, e2e
                                                                                          ``test_hot_tower_and_manual_mask``
``c_hot_released_quiet``              an auto-mask bit is released with no clear request  unit/tower_cond, corners
                                      in the three events before, so the tower went       ``test_hot_tower_goes_quiet``
                                      quiet
``c_hot_released_by_clear``           an auto-mask bit is released by ``HOT_CLEAR``       e2e ``test_hot_tower_and_manual_mask``
``c_auto_masked_event``               an event carries the auto_masked flag               e2e ``test_hot_tower_and_manual_mask``
``c_em_had_frac_below_max``           a row has a tower with a fraction code below        unit/tower_cond, every top-level test directory
                                      ``EG_HAD_FRAC_MAX``, on a good lane, with even
                                      parity and not vetoed by its fine-grain bit
``c_em_had_frac_at_max``              the same with the code at the maximum               unit/tower_cond ``test_em_bit``, clusters
                                                                                          ``test_em_bit_fraction_and_fine_grain``, e2e
``c_em_had_frac_above_max``           a row has a tower with a fraction code above the    unit/tower_cond ``test_em_bit``, clusters
                                      maximum, on a good lane and with even parity        ``test_em_bit_fraction_and_fine_grain``
``c_em_fine_grain_veto_on``           ``EG_FG_VETO`` set and a row has a tower with the   unit/tower_cond ``test_em_bit``, clusters
                                      fine-grain bit and a code at most the maximum, on   ``test_em_bit_fraction_and_fine_grain``
                                      a good lane and with even parity
``c_em_fine_grain_veto_off``          the same with ``EG_FG_VETO`` clear                  unit/tower_cond ``test_em_bit``, clusters
                                                                                          ``test_em_bit_fraction_and_fine_grain``, e2e
``c_capture_next_event``              a capture with ``MODE`` clear                       spy ``test_spy_next_and_chosen_event``
``c_capture_chosen_bcid``             a capture with ``MODE`` set                         spy ``test_spy_next_and_chosen_event``
``c_jet_straddles_phi0``              a candidate at phi 0 to 3 or 68 to 71               unit/jet_finder, corners
``c_jet_eta_first_row``               a candidate in row 0                                unit/jet_finder, corners
``c_jet_eta_last_row``                a candidate in row 63                               unit/jet_finder, corners
``c_tie_phi_earlier_wins``            a candidate whose tower at the next phi has the     unit/jet_finder, corners
                                      same ET
``c_tie_eta_earlier_wins``            a candidate whose tower in the next row has the     unit/jet_finder, corners
                                      same ET
``c_wsum_first_row``                  the 9x9 sums of centre row 0 leave, not all zero    unit/jet_finder, every top-level test directory
``c_wsum_last_row``                   the same for centre row 63, which the flush rows    unit/jet_finder, every top-level test directory
                                      of the window unit complete
``c_clus_row_first``                  an e/γ or tau candidate in row 4                    unit/cluster ``test_geometry``, clusters
                                                                                          ``test_ties_phi_wrap_and_edge_rows``
``c_clus_row_last``                   the same in row 59                                  unit/cluster ``test_geometry``, clusters
                                                                                          ``test_ties_phi_wrap_and_edge_rows``
``c_clus_wraps_phi``                  the same at phi 0 or 71                             unit/cluster ``test_geometry``, clusters
                                                                                          ``test_ties_phi_wrap_and_edge_rows``
``c_clus_tie_phi_earlier_wins``       an e/γ or tau candidate whose tower at the next     unit/cluster ``test_geometry``, clusters
                                      phi has the same ET                                 ``test_ties_phi_wrap_and_edge_rows``
``c_clus_tie_eta_earlier_wins``       the same with its tower in the next row             unit/cluster ``test_geometry``, clusters
                                                                                          ``test_ties_phi_wrap_and_edge_rows``
``c_clus_eg_and_tau_one_seed``        a seed is both an e/γ and a tau candidate           unit/cluster, every top-level test directory
``c_clus_tau_only``                   a seed is a tau candidate and not an e/γ one        unit/cluster ``test_geometry``, clusters
                                                                                          ``test_em_bit_fraction_and_fine_grain``
``c_clus_eg_saturated``               a saturated e/γ candidate                           unit/cluster ``test_isolation_edges``, clusters
                                                                                          ``test_saturated_candidates``
``c_clus_tau_saturated``              a saturated tau candidate                           unit/cluster ``test_isolation_edges``, clusters
                                                                                          ``test_saturated_candidates``
``c_clus_eg_not_isolated``            an e/γ candidate without the isolation flag         unit/cluster ``test_isolation_edges``, clusters
                                                                                          ``test_isolation_at_threshold``
``c_clus_tau_not_isolated``           a tau candidate without the isolation flag          unit/cluster ``test_isolation_edges``, clusters
                                                                                          ``test_tau_isolation_above_16_bits``
``c_clus_eg_sat_iso``                 a saturated e/γ candidate with the isolation flag   unit/cluster ``test_isolation_edges``
``c_clus_eg_sat_not_iso``             a saturated e/γ candidate without it                unit/cluster ``test_isolation_edges``
``c_clus_tau_sat_iso``                a saturated tau candidate with the isolation flag   unit/cluster ``test_isolation_edges``
``c_clus_tau_sat_not_iso``            a saturated tau candidate without it                unit/cluster ``test_isolation_edges``
``c_iso_write_during_rows``           an isolation table write is acknowledged in a       unit/cluster ``test_writes_during_events``,
                                      clock in which a conditioned row enters             clusters ``test_isolation_writes_race_events``
``c_iso_read``                        an isolation table read is acknowledged             unit/cluster ``test_table_access``, clusters
                                                                                          ``test_isolation_writes_race_events``
``c_row_all_slots``                   a row enters the candidate sorter with all 36       unit/cand_sort ``test_directed``, clusters
                                      slots valid                                         ``test_many_seeds_and_list_ties``
``c_more_than_list``                  a list leaves with a found count above 12           unit/cand_sort, clusters
                                                                                          ``test_many_seeds_and_list_ties``
``c_tie_across_rows``                 neighbouring list entries of equal ET from two      unit/cand_sort, clusters
                                      rows                                                ``test_many_seeds_and_list_ties``,
                                                                                          ``test_ties_phi_wrap_and_edge_rows``
``c_tie_in_row``                      neighbouring list entries of equal ET from one row  unit/cand_sort ``test_directed``, clusters
                                                                                          ``test_many_seeds_and_list_ties``
``c_found_saturated``                 row 63 of an event enters with more than 1,023      unit/cand_sort ``test_directed`` only
                                      candidates in the event
``c_found_max_out``                   a list leaves with the found count 1,023            unit/cand_sort ``test_directed`` only
``c_calib_clamp_high``                an unsaturated candidate calibrates to 65,535 with  unit/jet_calib, e2e ``test_latency_every_event``
                                      the flag
``c_calib_clamp_zero``                a candidate above 0 calibrates to 0                 unit/jet_calib
``c_calib_saturated_bypass``          a saturated candidate leaves with 65,535 and the    unit/jet_calib, every top-level test directory
                                      flag
``c_m2_saturated_at_max_deta``        a pair code of all ones at dEta 95                  unit/pair_mass, corners
``c_windowW_m2_at_low``               a pair code equals ``M2_LOW`` inside the dEta cut   unit/pair_mass, corners
                                                                                          ``test_window_limits_and_jet_edges``
``c_windowW_m2_at_high``              a pair code equals a programmed ``M2_HIGH`` (not    unit/pair_mass, corners
                                      all ones) inside the dEta cut                       ``test_window_limits_and_jet_edges``
``c_windowW_deta_at_low``             a pair inside the mass limits has dEta              unit/pair_mass, corners
                                      ``DETA_LOW``, programmed above 0                    ``test_window_limits_and_jet_edges``
``c_windowW_deta_at_high``            a pair inside the mass limits has dEta              unit/pair_mass, corners
                                      ``DETA_HIGH``, programmed below 95                  ``test_window_limits_and_jet_edges``
``c_jet_term_passes``                 an item's jet term holds and every other enabled    unit/menu
                                      term of the item holds
``c_jet_term_fails``                  an item's jet term fails and every other enabled    unit/menu
                                      term of the item holds
``c_ht_term_passes``                  the same for the HT term                            unit/menu
``c_ht_term_fails``                   the same for the HT term                            unit/menu
``c_mht_term_passes``                 the same for the MHT term                           unit/menu
``c_mht_term_fails``                  the same for the MHT term                           unit/menu
``c_mass_term_passes``                the same for the mass term                          unit/menu
``c_mass_term_fails``                 the same for the mass term                          unit/menu
``c_veto_term_passes``                the same for the veto term                          unit/menu
``c_veto_term_fails``                 the same for the veto term                          unit/menu
``c_eg_term_passes``                  the same for the e/γ term                           unit/menu, every clusters test
``c_eg_term_fails``                   the same for the e/γ term                           unit/menu, every clusters test
``c_tau_term_passes``                 the same for the tau term                           unit/menu, every clusters test
``c_tau_term_fails``                  the same for the tau term                           unit/menu, every clusters test
``c_prescale_holds``                  a true item is held back by its prescaler           unit/menu
``c_prescale_wraps``                  a prescaler passes after holding, its count having  unit/menu
                                      wrapped past the ratio
``c_prescale_ratio_below_one``        a true item has a ratio below 256                   unit/menu
``c_veto_busy``                       a vetoed event has the busy cause                   unit/throttle, e2e ``test_busy_sampling``
``c_veto_rule``                       a vetoed event has the rule cause                   unit/throttle, corners
``c_veto_global``                     a vetoed event has the global-bucket cause          unit/throttle, corners
``c_veto_no_item``                    a vetoed event has the no-eligible-item cause       unit/throttle
``c_itemNN_empty``                    an accept leaves the bucket at 0                    unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_global_empty``                    the same for the global bucket                      unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_itemNN_at_depth``                 the credit brings the bucket to its depth           unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_global_at_depth``                 the same for the global bucket                      unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_itemNN_clamps``                   the credit would take the bucket above its depth    unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_global_clamps``                   the same for the global bucket                      unit/throttle, corners
                                                                                          ``test_buckets_empty_full_and_clamped``
``c_ruleR_at_limit``                  a rule veto with rule R (0 to 3) the only rule      corners ``test_rules_at_limit``, rules 0 and 1
                                      enabled and its limit above 0                       also unit/throttle
``c_record_dropped``                  a record is dropped                                 e2e ``test_record_drops``
``c_drop_bit_sent``                   a record goes out with the drop bit                 e2e ``test_record_drops``
``c_eg_found_full``                   word 0 of a record is taken with the e/γ found      unit/jet_out only:
                                      count 1,023                                         ``candidate_words_and_found_counts`` and the
                                                                                          random lists of its other tests
``c_tau_found_full``                  the same for the tau found count                    unit/jet_out only:
                                                                                          ``candidate_words_and_found_counts`` and the
                                                                                          random lists of its other tests
``c_commit_waits``                    a ``COMMIT`` write waits for the pending copy       e2e ``test_commit_storm``
``c_commit_under_traffic``            the settings bank switches while an event is in     e2e ``test_thresholds_under_traffic``
                                      flight
``c_iso_table_write``                 the isolation table port of the register block      unit/ctrl ``isolation_windows``,
                                      acknowledges a write                                ``table_windows_mixed``, clusters
                                                                                          ``test_isolation_writes_race_events``
``c_iso_table_read``                  the same for a read                                 unit/ctrl ``isolation_windows``,
                                                                                          ``table_windows_mixed``, clusters
                                                                                          ``test_reset_mid_traffic_with_candidates``
``c_item_cluster_write``              an ``ITEM_CLUSTER`` write completes without         unit/ctrl, every clusters test
                                      PSLVERR
``c_eg_cond_write``                   the same for an ``EG_COND`` write                   unit/ctrl, every clusters test
``c_tau_cond_write``                  the same for a ``TAU_COND`` write                   unit/ctrl, every clusters test
``c_lane_jitter_early_good``          a lane 2 clocks early is good                       unit/aligner, e2e ``test_random_traffic``
``c_lane_skew_limit_good``            a lane 4 clocks late, its trailer at phase 69, is   unit/aligner, every top-level test at skews
                                      good                                                0 to 4
``c_lane_past_skew_limit_late``       a lane 7 clocks late is zeroed as late              unit/aligner, link ``test_skew_limits``
``c_lane_on_time_early_good``         a lane 6 clocks early is good                       unit/aligner, link ``test_early_limit``
``c_lane_on_time_late_good``          a lane 6 clocks late, its trailer at phase 71, is   unit/aligner, link ``test_skew_limits``
                                      good
``c_lane_past_early_limit_late``      a lane with a header 7 clocks before phase 0 and    unit/aligner ``test_frame_errors``, link
                                      no frame of the event is late                       ``test_early_limit``
``c_lane_good_after_absent_search``   a lane disabled at the lock decision, or with a     unit/aligner ``test_lane_absent_from_search``,
                                      CRC error in a frame of the search, is good after   link ``test_lock_without_disabled_lane``,
                                      the lock                                            ``test_lock_without_crc_bad_lane``
``c_forward_auto_masked``             a tower of a forward row is auto-masked             unit/tower_cond, forward
                                                                                          ``test_forward_tower_conditioning``
``c_forward_parity_error``            a tower of a forward row has a parity error         unit/tower_cond, forward
                                                                                          ``test_forward_tower_conditioning``
``c_forward_saturated``               a tower of a forward row is saturated               unit/tower_cond, forward
                                                                                          ``test_forward_tower_conditioning``
``c_forward_zeroed_lane``             a forward row arrives with a zeroed lane            unit/tower_cond, forward
                                                                                          ``test_forward_tower_conditioning``
``c_capture_last_row_read``           software reads a row-63 word of a finished capture  spy, forward ``test_spy_full_capture``
``c_mask_window_last_row``            a mask-window access to row 63                      unit/ctrl ``row_windows_every_row``
``c_hot_window_last_row``             a hot-tower window read of row 63                   unit/ctrl ``row_windows_every_row``
``c_seed_row_write``                  a ``SEED_ROW_MIN`` or ``SEED_ROW_MAX`` write        unit/ctrl ``seed_row_registers``, forward
                                                                                          ``test_seed_row_range_edges``
``c_spy_addr_wrap``                   ``SPY_ADDR`` wraps from 8,191 to 0                  unit/ctrl
``c_jet_forward_negative``            a jet in rows 0 to 3                                unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_forward_positive``            a jet in rows 60 to 63                              unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_row_3``                       a jet in row 3                                      unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_row_4``                       a jet in row 4                                      unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_row_59``                      a jet in row 59                                     unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_row_60``                      a jet in row 60                                     unit/jet_finder, forward
                                                                                          ``test_forward_rows_and_phi_wrap``
``c_jet_refused_by_seed_rows``        a centre passes every jet test but the seed-row     unit/jet_finder, forward
                                      range                                               ``test_dr17_forward_jets_fill_list``
``c_jet_single_seed_row``             a jet with ``SEED_ROW_MIN`` equal to                unit/jet_finder, forward
                                      ``SEED_ROW_MAX``                                    ``test_seed_row_range_edges``
``c_clus_eg_refused_forward``         a forward tower passes the seed test and the e/γ    unit/cluster, forward
                                      threshold and is refused as forward                 ``test_forward_cluster_seeds``
``c_clus_tau_refused_forward``        the same for a tau seed                             unit/cluster, forward
                                                                                          ``test_forward_cluster_seeds``
``c_valid_pair_at_max_deta``          a valid pair at dEta 95                             unit/pair_mass, forward
                                                                                          ``test_dEta95_saturated_and_largest``
``c_forward_central_pair``            a valid pair of a forward and a central jet         unit/pair_mass, forward
                                                                                          ``test_random_forward_masses``
``c_deta_not_row_difference``         a valid pair whose dEta differs from its row        unit/pair_mass, forward
                                      difference                                          ``test_random_forward_masses``
``c_window_counts_wide_deta``         a window with a dEta cut below 95 counts a pair     unit/pair_mass, forward
                                      with dEta above 55                                  ``test_window_deta_cuts``
``c_octantO``                         a nonzero MHT has its ``MHT_PHI`` in octant O       unit/energy_sums ``mht_phi_boundaries``,
                                                                                          ``mht_phi_random_directions``
``c_below_diagonal``                  a nonzero MHT whose folded vector lies below the    unit/energy_sums
                                      diagonal (y < x)
``c_on_or_above_diagonal``            the same on or above the diagonal                   unit/energy_sums
``c_positive_x_axis``                 an MHT with ``MHT_X`` above 0 and ``MHT_Y`` 0       unit/energy_sums ``mht_phi_axes_and_diagonals``
``c_positive_y_axis``                 the same on the positive y axis                     unit/energy_sums ``mht_phi_axes_and_diagonals``
``c_negative_x_axis``                 the same on the negative x axis                     unit/energy_sums ``mht_phi_axes_and_diagonals``
``c_negative_y_axis``                 the same on the negative y axis                     unit/energy_sums ``mht_phi_axes_and_diagonals``
``c_diagonal``                        a nonzero MHT with ``MHT_X`` and ``MHT_Y`` of       unit/energy_sums ``mht_phi_axes_and_diagonals``
                                      equal magnitude
``c_zero_vector_with_jets``           ``MHT_X`` and ``MHT_Y`` are both 0 in an event      unit/energy_sums ``mht_phi_axes_and_diagonals``,
                                      with a valid jet                                    topo ``test_topo_dr18_back_to_back``
``c_dphi_zero``                       a valid jet lies in the ``MHT_PHI`` column          unit/energy_sums ``dphi_mht_wrap``
``c_dphi_largest``                    a valid jet lies 36 columns from ``MHT_PHI``        unit/energy_sums ``dphi_mht_wrap``, topo
                                                                                          ``test_topo_dr18_back_to_back``
``c_jet_wrapped_across_column0``      a valid jet more than 36 columns from ``MHT_PHI``,  unit/energy_sums ``dphi_mht_wrap``, topo
                                      so its angle wraps                                  ``test_topo_lead_modes_and_wrap``
``c_trijet_normalize_by_0``           a valid triplet whose aligned sum is below 2^18     unit/trijet, topo ``test_topo_trijet_random``
                                      keeps the largest exponent
``c_trijet_normalize_by_1``           the same with a sum of 2^18 to 2^19 - 1, which      unit/trijet, topo ``test_topo_trijet_random``
                                      adds 1
``c_trijet_normalize_by_2``           the same with a sum of 2^19 or more, which adds 2   unit/trijet ``test_trijet_saturation``,
                                                                                          ``test_trijet_random``
``c_trijet_term_dropped``             a valid triplet has a pair code with set mantissa   unit/trijet ``test_trijet_alignment_shifts``
                                      bits shifted 18 or more places
``c_trijet_saturated``                a valid triplet has a pair code of all ones         unit/trijet ``test_trijet_saturation``, topo
                                                                                          ``test_topo_trijet_forward``
``c_trijet_exponent_overflow``        a valid triplet's exponent passes 62, so its code   unit/trijet only: ``test_trijet_saturation``,
                                      is all ones                                         ``test_trijet_largest_code`` (real jets reach 61
                                                                                          at most)
``c_trijet_windowT_counts``           trijet window T counts a triplet                    unit/trijet, topo
                                                                                          ``test_topo_trijet_window_edges``
``c_trijet_window_counts_all``        a trijet window counts all 20 triplets              unit/trijet ``test_trijet_window_edges``, topo
                                                                                          ``test_topo_trijet_window_edges``
``c_trijet_under_three_jets``         a list has one or two valid jets among its first    unit/trijet ``test_trijet_few_jets``, topo
                                      six                                                 ``test_topo_dr18_back_to_back``
``c_trijet_max_of_last_jet``          the largest trijet code is above the code of every  unit/trijet ``test_trijet_largest_code``
                                      triplet without jet 5
``c_jet_mhtC_counts``                 jet-MHT condition C counts a jet                    unit/menu ``jet_mht_lead_and_modes``, topo
                                                                                          ``test_topo_lead_modes_and_wrap``
``c_jet_mht_lead_zero``               a jet-MHT condition with ``LEAD`` 0 has a jet       unit/menu ``jet_mht_lead_and_modes``, topo
                                      inside its other cuts                               ``test_topo_lead_modes_and_wrap``
``c_jet_mht_lead_above_list``         a jet-MHT condition with ``LEAD`` above 12 has      unit/menu ``jet_mht_lead_and_modes``, topo
                                      list entry 11 inside its cuts                       ``test_topo_lead_modes_and_wrap``
``c_trijet_term_passes``              an item's trijet term holds and every other         unit/menu ``trijet_term_minimum``, topo
                                      enabled term of the item holds                      ``test_topo_trijet_window_edges``
``c_trijet_term_fails``               an item's trijet term fails and every other         unit/menu ``trijet_term_minimum``, topo
                                      enabled term of the item holds                      ``test_topo_trijet_window_edges``
``c_jet_mht_at_least_passes``         the same for a jet-MHT term with                    unit/menu ``jet_mht_lead_and_modes``, topo
                                      ``JET_MHT_AT_MOST`` clear                           ``test_topo_lead_modes_and_wrap``
``c_jet_mht_at_least_fails``          the same for a jet-MHT term with                    unit/menu ``jet_mht_lead_and_modes``, topo
                                      ``JET_MHT_AT_MOST`` clear                           ``test_topo_lead_modes_and_wrap``
``c_jet_mht_at_most_passes``          the same with ``JET_MHT_AT_MOST`` set               unit/menu ``jet_mht_lead_and_modes``, topo
                                                                                          ``test_topo_lead_modes_and_wrap``
``c_jet_mht_at_most_fails``           the same with ``JET_MHT_AT_MOST`` set               unit/menu ``jet_mht_lead_and_modes``, topo
                                                                                          ``test_topo_lead_modes_and_wrap``
``c_jet_mht_at_least_below_mht``      an enabled jet-MHT term with ``JET_MHT_AT_MOST``    unit/menu ``jet_mht_needs_mht_threshold``, topo
                                      clear whose count passes and whose MHT threshold    ``test_topo_dr18_back_to_back``
                                      fails
``c_jet_mht_at_most_below_mht``       the same with ``JET_MHT_AT_MOST`` set               unit/menu ``jet_mht_needs_mht_threshold``, topo
                                                                                          ``test_topo_dr18_back_to_back``
``c_trijet_windowT_fires``            an item with a trijet term on window T fires        unit/menu ``trijet_term_minimum``, topo
                                                                                          ``test_topo_trijet_window_edges``
``c_new_terms_alone_fire``            an item fires whose only enabled terms are trijet   unit/menu, topo ``test_topo_items_terms``
                                      or jet-MHT terms
``c_trijet_count_sent``               word 59 is taken with a window count above 0        unit/jet_out, topo
                                                                                          ``test_topo_latency_and_throughput``
``c_mht_phi_sent``                    word 59 is taken with ``MHT_PHI`` above 0           unit/jet_out, topo
                                                                                          ``test_topo_latency_and_throughput``
``c_item_topo_write``                 an ``ITEM_TOPO`` write completes without PSLVERR    unit/ctrl
                                                                                          ``topology_register_resets_and_masks``, topo
                                                                                          ``test_topo_items_terms``
``c_trijet_window_write``             the same for a trijet window register               unit/ctrl
                                                                                          ``topology_register_resets_and_masks``, topo
                                                                                          ``test_topo_trijet_window_edges``
``c_jet_mht_write``                   the same for ``JET_MHT_COND`` or ``JET_MHT_RANGE``  unit/ctrl
                                                                                          ``topology_register_resets_and_masks``, topo
                                                                                          ``test_topo_dr18_back_to_back``
``c_stage_top_unmapped``              an access from 0x18E0 to 0x1FFF, past the last      unit/ctrl only: ``topology_unmapped_holes``,
                                      jet-MHT register, ends with PSLVERR (a hole at      ``slave_errors``
                                      0x18E0 to 0x18FF or 0x1C00 to 0x1FFF, or an
                                      unaligned address in the area tables)
``c_pu_mode_commit``                  a commit makes a bank active whose ``PU_MODE``      unit/ctrl only: ``rho_settings_banks``
                                      differs from that of the other bank
``c_rho_cap_max_commit``              a commit makes a bank active with ``RHO_CAP`` 15    unit/ctrl only: ``rho_settings_banks``,
                                                                                          ``rho_commit_under_traffic``
``c_rho_jet_area_max_commit``         a commit makes a bank active with a                 unit/ctrl only: ``rho_settings_banks``
                                      ``RHO_JET_AREA`` entry of 0xFFFF
``c_rho_eg_area_max_commit``          the same for a ``RHO_EG_AREA`` entry                unit/ctrl only: ``rho_settings_banks``
``c_rho_tau_area_max_commit``         the same for a ``RHO_TAU_AREA`` entry               unit/ctrl only: ``rho_settings_banks``
====================================  ==================================================  ================================================

The directed tests in ``dv/tests/top/corners`` reach the points that the
other tests leave. Each runs the usual top-level check of every decision and
record against the model. The corner tests run in the ci suite only.

==============================================================  ========  ================================================================
test                                                            ci seeds  checks
==============================================================  ========  ================================================================
corners ``test_buckets_empty_full_and_clamped``                 ci 1      every item true, cost 1,000, credit 250 and depth 1,000 in all
                                                                          33 buckets: DAQ busy for the first events fills every bucket to
                                                                          its depth and clamps it, then every fourth event is accepted and
                                                                          empties them all
corners ``test_rules_at_limit``                                 ci 1      every item true with ample buckets, each rule in turn the only
                                                                          one enabled (N of 1, 1, 1 and 2, W of 2 to 5), switched by
                                                                          commits under traffic
corners ``test_window_limits_and_jet_edges``                    ci 1      three single-tower jets whose pair codes, from the model, set
                                                                          the mass and dEta limits of every window, alternating with
                                                                          saturated jets in rows 0 and 55, equal towers in phi, in eta and
                                                                          across phi 0, and a jet across phi 0
corners ``test_hot_tower_goes_quiet``                           ci 1      a tower fires in every event until it is auto-masked, then goes
                                                                          quiet: the mask is released once its count falls to the release
                                                                          level, and all counters match
==============================================================  ========  ================================================================

Decision at phase 181
---------------------

The decision comes at phase 181 with the one-clock menu and throttle. While
the tests of that change were written we ran the following on its RTL, all on
seed 1 unless noted:

* the model checks (``python3 -m pytest dv/model/tests -q``): 286 passed and
  the one expected failure of *Known issues*,
* the ci suite of ``top/link`` and ``top/e2e``: 29 of 29 tests passed,
* the ci suite of ``top/clears``, ``clusters``, ``control``, ``corners``,
  ``forward`` (five directories), ``rho`` (three), ``run_changes``,
  ``run_control``, ``tables`` and ``topo`` (four): 19 runs, 79 of 79 tests
  passed,
* the ci suite of ``top/hardening`` and ``top/spy``: 10 of 10 tests passed,
* the two latency tests of ``test_top_link_search.py`` on seeds 11 and 12,
  without ``+vy_long``: both passed.

Before the RTL change we ran the two latency tests on a work tree of the
commit before it, with the new test module, testbench library and model
copied in. Both failed, with every decision 124 clocks after the nominal
trailer. With the old decision phase put back into the copied library and
model, L = 124 was the only failure left apart from the geometry check,
which then found the model's latency bounds at 118 and 124.

The review of the change asked for three more checks, against figures of the
specification and the interface note:

* ``test_latency_after_lock_without_lanes`` (link, in the table above)
  checks the upper figure of L = 108 to 126 for lanes enabled after a lock
  taken with no lane, and L = 120 after the ``RESYNC`` that software must
  then write. The test cannot get phase 0 of such a lock from the decisions
  without taking the decision phase for granted, so it places phase 0 from
  the on-time limit of the lanes alone (seed 1: phase 0 at clock 889, LOCKED
  read low at 882 and high at 887).
* ``test_out_of_span_early_lane_does_not_win`` and
  ``test_lane_nine_early_does_not_win`` in
  ``dv/model/tests/test_lock_model.py`` check the model. With lanes 1 to 35
  at the jitter limit and lane 0 eight or nine clocks before its nominal
  header during the search only, the lock falls on the other 35 lanes, L
  is 114, and every lane is good afterwards wherever it moves inside its
  span (DR29).
* ``test_commit_wait_after_copy`` (control, in the table above) checks the
  wait of a commit behind a copy. On seed 1 the COMMIT that waited completed
  2 clocks after the copy and was copied 81 clocks after it, and the COMMIT
  3 clocks after a copy at phase 74 was copied 109 clocks after that copy.

We ran the ci suite of ``top/link``, ``top/control`` and ``top/e2e`` (37 of
37 tests passed, the e2e run because it shares the latency helper of the
testbench library), the model checks (290 passed and the one expected
failure), and the two new top-level tests alone with ``+vy_long`` on seeds 11
and 12 (link) and 11 (control): all passed. Each new check was also run in a copy of the tree
outside the repository with one expected figure changed, and failed there:
L = 125 before ``RESYNC`` and 119 after it, L = 109 and 113 in the model
checks, a wait of at most 108 clocks, and copy clocks one clock earlier than
the bank rule gives (STATUS then shows the commit still pending in the copy
clock). We did not run the other top-level directories, the unit tests, the
long suite or the mutants on these additions.

Lock on the latest majority
---------------------------

The lock takes the latest candidate that holds a majority (DR29, DR31 to
DR33). The tests of that change were written from the specification, and
we ran them on the RTL before it (8e3d5f7) and on the new RTL:

* ``test_lock_early_lane_one_clock`` and ``test_lock_early_lane_six_clocks``
  (link) failed on the old RTL in all six locks. With the lane 1 clock
  early, phase 0 fell 3 clocks before the nominal header, L was 113 and the
  7 lanes at skew 4 were late in every event (their late counters read 10).
  With it 6 clocks early, L was 108 and all 36 lanes were late. Both pass on
  the new RTL with L = 114 and every lane good. ``test_lock_late_lane_mirror``
  passes on both, since both rules pick the skew-limit headers there.
* The six new tests of ``test_aligner_search.py`` failed on the old RTL on
  both seeds and pass on the new one. The first form of the new scan, with
  no reach of 40 clocks, failed the ``ORBIT`` 9 run of
  ``test_early_lane_outside_span`` (lock 3 clocks early).
* The model checks pass (393 and the one expected failure). Copies of the
  model outside the repository with the old rule, with ``h`` alone ordering
  the candidates, with the last majority of the scan winning, with half of
  the lanes taken as a majority and with ``b`` not compared failed 71, 8,
  39, 6 and 12 of the 168 lock checks that the file then held. With the
  order of ``h`` and ``b`` but no reach, 6 of the 177 checks now in the
  file fail (the ``ORBIT`` 9 and numbering-step cases and the relation
  itself).

Tests built on a phase 0 at the skew-0 headers failed on the new RTL while
the design matched the model: ``test_skew_limits``, ``test_early_limit``
and ``test_trailer_deadline`` (link), five tests of ``test_aligner.py``, the
seven table tests, two tests of ``top/run_changes``, the forward readout
and tower tests, two hardening tests and ``test_rho_alternating_records``.
They keep their checks and now send their lanes at skew 0 through the
search, or place their special lanes against the phase 0 of the lock rule,
as the testbench library section above describes.

Run times
---------

The figures are from the ``make test`` of a CI run of version 1.3 on a
clean clone before the shared job pool (see *CI run*), eight runs at a
time, with the proofs of ``make formal`` beside them on two of the cores. The long suite and other
simulations shared the 8-core machine during that run (load average about
24), so every figure is about twice what an idle machine gives. ``make
test`` took 915 s there: 173 model checks passed with one expected failure
(*Known issues*), and the ci suite passed 39 of 39 runs, 294 tests.

=====================  ===========================
run                    wall time of one seed
=====================  ===========================
top/run_changes        580 s
top/clears             485 s
top/spy                405 s
top/tables             363 s
top/e2e                362 s
top/link               361 s
top/clusters           355 s
unit/aligner           321 s to 338 s
top/control            330 s
top/forward/readout    219 s
top/hardening          198 s
top/run_control        189 s
top/forward            184 s
unit/ctrl              181 s
top/corners            164 s
unit/cluster           113 s to 125 s
top/topo/trijet        116 s
unit/pair_mass         97 s
top/topo/record        92 s
top/forward/towers     90 s
unit/cand_sort         63 s to 92 s
unit/menu              80 s
top/topo               76 s
unit/throttle          73 s
top/forward/mass       73 s
top/topo/items         69 s
unit/tower_cond        60 s to 66 s
unit/jet_finder        61 s to 64 s
unit/jet_calib         43 s
top/forward/v11        43 s
unit/trijet            39 s
unit/jet_out           31 s
unit/jet_sort          29 s
unit/energy_sums       24 s
=====================  ===========================

In the ``make test-long`` of version 1.0, six runs at a time on the same
machine, one long seed of ``dv/tests/top/long`` took about 22 minutes, the
event-number wrap of the aligner 25 minutes, a front-half unit seed about one
minute, and the whole suite 43 minutes. The long directories added in this
version (``long`` under ``top/clusters``, ``top/run_changes``,
``top/clears``, ``top/tables``, ``unit/cluster`` and ``unit/cand_sort``)
have no figure of version 1.0. Their runs on version 1.1 and on the RTL of
this release follow.

On version 1.1 we ran the long directories that had last run on version 1.0,
and ``top/run_changes``, with the runner of ``make test-long``
(``dv/sim/run_suite.py --suite long``), three runs at a time. The machine
was shared, and its load average stood between 12 and 26 on 8 cores through
all but the first runs, so the times are longer than an idle machine would
give. ``top/corners`` runs in the ci suite only.

=======================  =======  =======  ============  =======================  =================
directory                seeds    tests    result        wall time of one seed    load at the end
=======================  =======  =======  ============  =======================  =================
top/run_changes/long     11-14    12       pass          239 s to 287 s           12 to 13
top/long                 11-14    29       see below     1,658 s to 1,666 s       20
top/control/long         11-14    5        pass          266 s to 312 s           15 to 19
top/hardening/long       11-14    7        pass          287 s to 475 s           20 to 26
unit/aligner/long        11-12    12       pass          788 s to 850 s           20 to 22
unit/aligner/wrap        11       1        not run       stopped at 944 s         15
unit/ctrl/long           2        19       pass          177 s                    22
unit/menu/long           2-3      9        pass          122 s to 131 s           21 to 22
unit/jet_out/long        2-3      9        pass          60 s to 62 s             21 to 22
unit/throttle/long       2-3      8        pass          245 s to 253 s           19 to 20
unit/pair_mass/long      2-3      4        pass          584 s to 649 s           17 to 20
unit/energy_sums/long    2-3      5        pass          32 s to 35 s             21
unit/jet_calib/long      2-3      6        pass          41 s to 43 s             20
=======================  =======  =======  ============  =======================  =================

Seeds 11 and 12 of ``top/long`` passed all 29 tests. Seeds 13 and 14 reached
the wall-clock limit of a run, then 1,800 s, in the spy and e2e tests, after
26 and 23 tests had passed, so those two runs failed. The limit of that
directory is now 3,600 s, because the run only guards against a hung
simulator and every test keeps its own clock budget. We then ran the tests
that those two runs had not reached alone on the same seeds (the stimulus of
a test depends on the seed only). The three spy tests passed on seed 13
(316 s), and ``test_hot_tower_and_manual_mask`` with the three spy tests
passed on seed 14 (343 s), as did ``test_busy_sampling`` and
``test_commit_storm`` on seed 14 (42 s).

The event-number wrap of the aligner had reached event 8,192 of 65,544 when
we stopped it after 944 s, which puts the whole test at an estimated two hours
on that machine. It has not been run on version 1.1.

On the RTL of this release we ran ``make test-long`` whole, in one
invocation with ``JOBS=6`` on six of the eight cores, while a CI run held to
the other two cores and proof runs shared the machine. All 60 runs were clean
and all 523 tests passed, in 44 minutes. The runner starts the runs with the
longest wall-clock limits first, so the event-number wrap of the aligner
(2,641 s) started at once and ended the suite. After that run three long
directories changed without a change of the RTL: the register-block long
seed now takes its counter-limit test from a module of its own, the
throttle bench gained a test of rule limits out of range, and the candidate
sorter bench takes its limits from the model. We ran those three again on
the final tree (``dv/sim/run_suite.py --suite long`` with the three
directories named): 6 runs and 55 tests, all passing, so the long suite then
held 525 tests.

=======================  =======  ============  =======================
directory                seeds    result        wall time of one seed
=======================  =======  ============  =======================
top/long                 11-14    pass          1,104 s to 1,124 s
top/clusters/long        11-14    pass          159 s to 254 s
top/run_changes/long     11-14    pass          193 s to 224 s
top/tables/long          11-14    pass          204 s to 224 s
top/hardening/long       11-14    pass          149 s to 160 s
top/clears/long          11-14    pass          105 s to 158 s
top/control/long         11-14    pass          110 s to 122 s
unit/aligner/wrap        11       pass          2,641 s
unit/aligner/long        11-12    pass          443 s to 483 s
unit/pair_mass/long      2-3      pass          339 s to 354 s
unit/throttle/long       2-3      pass          151 s to 156 s
unit/cand_sort/long      11-13    pass          126 s to 130 s
unit/ctrl/long           2        pass          114 s
unit/jet_sort/long       2-3      pass          85 s to 87 s
unit/cluster/long        11-14    pass          73 s to 77 s
unit/menu/long           2-3      pass          65 s to 74 s
unit/jet_finder/long     11-14    pass          50 s to 71 s
unit/tower_cond/long     11-13    pass          33 s to 43 s
unit/jet_calib/long      2-3      pass          29 s to 34 s
unit/jet_out/long        2-3      pass          26 s to 33 s
unit/energy_sums/long    2-3      pass          13 s to 16 s
=======================  =======  ============  =======================

Version 1.3 adds the long directories ``top/topo/long`` (seeds 11 and 12)
and ``unit/trijet/long`` (seeds 2 and 3). On the RTL of version 1.3 we ran
``make test-long`` whole in one invocation with ``JOBS=6``, while the CI run
and other simulations shared the 8-core machine: all 66 runs were clean and
all 663 tests passed, in 84 minutes. The wall times of the longest runs
were 3,874 s for the event-number wrap of the aligner, 1,290 s to 1,335 s
for the four seeds of ``top/long``, 870 s and 879 s for ``unit/pair_mass/long``,
374 s and 408 s for ``top/topo/long`` and 117 s and 127 s for
``unit/trijet/long``. An earlier run of version 1.2 in the same session, at
a load average of about 25, ran 60 of 62 runs clean and passed 538 tests;
seeds 13 and 14 of ``top/long`` reached the 3,600 s wall limit there.

On the RTL of the current tree, with the lock on the latest majority, we ran
``make test-long`` whole in one invocation with ``JOBS=5`` on a clean clone
of commit 85665c0, while the CI runs and the sign-off runs shared the 8-core
machine: all 71 runs were clean and all 812 tests passed, in 54 minutes.
The longest runs took 2,295 s for the event-number wrap of the aligner,
973 s to 1,762 s for the four seeds of ``top/long`` and 909 s and 1,015 s
for ``top/forward/long``. An earlier
invocation on commit 438ca57, before the aligner unit tests were brought
to the new lock, was stopped after the prescaler change. It had passed 705
tests and failed the five aligner tests of that commit in
``unit/aligner/long``.

The run of the decision at phase 181 (commit 36ea290) passed all 71 runs
and 792 tests in 115 minutes, with the seeds of ``top/long`` at 2,859 s to
3,186 s and the wrap at 4,333 s on a more loaded machine.

CI run
------

``.ci/run`` installs what it uses and runs the six targets side by side on
one pool of job slots, one slot for each core that ``nproc`` reports. A slot
is an exclusive lock on one file of ``build/jobs.pool``, and the kernel
drops the lock when its holder ends, so a stage that dies gives its slots
back. Every job of every target holds one slot while it runs: a lint or
elaboration run, the model checks, a test run, a compile step or a run of
the coverage target, a proof task, and a proof, baseline or run of the
mutant target. The machine therefore never runs more jobs than it has
cores, and the cores that one target leaves idle in its tail run the
others.

* Lint with elaboration, the proofs, coverage and the tests start
  together. The mutants start once ``make test`` has passed, and a test
  whose runs all passed there on an identical tree (``passed.txt`` with a
  digest of the tree) is taken as a mutant baseline without running again.
* Each proof task (prove or cover) is one SymbiYosys run of one process.
  The tasks that took longest in the last run in the same build folder
  start first, and tasks never run before ahead of them. The proofs read
  the design with the passes of ``prep`` but without its two ``check``
  runs, which the model step repeats, and the cover traces come from a
  simulation of each witness instead of the solver's own dump. The solver
  of each task is the fastest one we measured on it. Together this took the
  proofs from about 1,560 s to about 910 s of CPU time, in two runs at
  different loads, with the same properties, depths and netlists.
* A mutant run ends at its first failing test or assertion, and the
  equivalence proofs of the mutant table start at once (*Mutants*).
* The coverage models are built at ``-O1`` with the generated functions
  cut at 2,000 statements (*Line and branch coverage*).
* Every stage runs under a supervisor that ends every process of the stage
  when the stage ends or is stopped. Its log goes to ``build/ci-NAME.log``
  and is printed when the stage ends, with the time. A failed or killed
  stage fails the run, and so does a test stage that passed no test.

The suite, coverage and mutant runners start their jobs through one
scheduler (``schedule()`` in ``dv/sim/slots.py``). It starts the ready job
that ranks first once a slot is free, and a job waits for the jobs it
depends on. A job that ends can release further jobs, such as the compiles
of a verilated model or the mutants of a passed baseline, or stop every job
not yet started. The scheduler keeps the wall and CPU seconds of each job.
A job that ends in an error, or never starts because what it waits for
never ends, takes a failed result, so the run fails.

The CI of commit 7093d04, the RTL and tests of this tree, ran on a clean
clone with an empty ``HOME`` on the 8-core machine, while ``make test-long``
with ``JOBS=5`` and the sign-off runs shared it. It passed in 1,306 s: lint
and elaboration ended at 94 s, the proofs at 384 s, the tests at 772 s, the
mutants at 1,146 s and coverage at 1,306 s. It passed 376 tests, 393 model
checks and one expected failure, all 20 proof configurations, coverage of
93.7% of lines and 97.5% of branches with 344 of 345 cover points, and the
119 mutant rows (95 caught, 22 proved equivalent, 2 waived). Later commits
change documents, and two of them restructure the model's relation of two
lock records and the lock cover module without a change of result. After
those two we ran the model checks (393 and the expected failure), the ci
suite of ``unit/aligner`` and ``top/link`` (68 of 68 tests) and ``make
coverage``, in which every lock cover point was hit as often as in the CI
run.

The same tree ran the whole CI once more on a clean clone with an empty
``HOME``, held to two CPUs (``taskset -c 6,7 bash .ci/run``, ``nproc``
reports 2). It passed in 2,628 s with the same results: lint and
elaboration ended at 85 s, the tests at 1,570 s, the mutants at 2,333 s,
coverage at 2,616 s and the proofs at 2,628 s. The long suite and the
8-core CI ran on the other six cores for its first 50 minutes. It was not
run on an idle machine.

We ran the whole CI of version 1.3 on a clean clone with an empty
``HOME`` on the idle 8-core machine, and once held to two CPUs with
``taskset -c 6,7 bash .ci/run``, where ``nproc`` reports 2 and the pool has
two slots. The run prints the time at which each stage ends.

=====================================  ==============  ==============
end of                                 8 cores         2 CPUs
=====================================  ==============  ==============
lint and elaboration                   78 s            69 s
tests                                  485 s           1,488 s
proofs                                 510 s           2,804 s
mutants (started after the tests)      746 s           2,545 s
coverage, whole run                    1,048 s         4,127 s
=====================================  ==============  ==============

The 8-core run used 8,019 s of CPU time, 7.6 cores on average: 2,585 s in
the test runs, 2,704 s in the coverage builds and runs (584 s of them for
the top-level model), 890 s in the 36 proof tasks and 1,580 s in the
mutants. No mutant baseline ran, because the 15 tests named in the table
had all passed in ``make test`` on the same tree. Both runs passed 294
tests, 173 model checks and one expected failure, every proof, coverage of
93.6% of lines and 97.5% of branches with 308 of 309 cover points, and the
93 mutant rows (74 caught, 17 proved equivalent, 2 waived). Coverage, which
builds the largest model, now ends the run. The two-CPU run used 8,160 s of
CPU time. It was not alone on the machine: another CI run held the other
six cores for its first 24 minutes, and the long top-level suites for its
last 25. The 8-core run was made before one last change of the scripts,
which makes the suite runner use the process-tree walk of the stage
supervisor. The tree with that change passed the whole CI again, held to
six cores (``taskset -c 0-5``) beside the two-CPU run, in 1,461 s with the
same results.

Before the shared pool, the targets ran one after another, each over all
cores, with the proofs on a quarter of them in the background. In that form
we ran the whole CI of version 1.3 twice on clean clones with an empty
``HOME`` on the 8-core machine while other simulations shared it. The first
run, with the long suite beside it (load average about 24), passed lint,
elaboration, tests (1,055 s), the 18 proof configurations and coverage
(2,378 s), and failed in ``make mutants`` at about 3,770 s on rows 67 and 68,
whose lines the menu had lost. Those rows left the table (*Mutants*) and the
second run, at a load average of about 20, passed every target in 2,393 s:
lint and elaboration at 90 s, tests at 634 s (39 of 39 runs, 294 tests, 173
model checks and one expected failure), proofs collected at 807 s, coverage
at 1,405 s and the mutants at 2,393 s (93 rows: 74 caught, 17 proved
equivalent, 2 waived).

For version 1.2 we ran the whole CI once on a clean clone with an empty
``HOME`` on the 8-core machine, while ``make test-long`` and other
simulations shared it (load average about 16). It passed: lint and
elaboration ended at 153 s, the tests with the proofs beside them at 976 s
(34 of 34 runs, 259 tests, 148 model checks, 13 proof configurations),
coverage at 2,241 s and the mutants at 3,443 s (78 rows: 63 caught, 13
proved equivalent, 2 waived). The load about doubles every figure, so the
idle time is not known for this version, and the run held to two CPUs was
not repeated. The figures below are those of version 1.1.

We ran the whole CI of version 1.1 on a clean clone with an empty
``HOME``, once held to two CPUs with ``taskset -c 6,7 bash .ci/run``
(``nproc`` then reports 2, so every target runs with ``JOBS=2``) on an
otherwise idle machine, and once on the idle 8-core machine. The run prints
the time at which each target ends.

=====================================  ==============  ==============
end of                                 8 cores         2 CPUs
=====================================  ==============  ==============
lint and elaboration                   47 s            78 s
tests (proofs beside them)             266 s           543 s
coverage                               642 s           1,853 s
mutants, whole run                     1,069 s         3,489 s
=====================================  ==============  ==============

Both runs passed 219 tests and 116 model checks, every proof, coverage of
95.0% of lines and 97.0% of branches with 225 of 226 cover points, and the
64 mutant rows (51 caught, 11 proved equivalent, 2 waived). On two CPUs the
mutants took 1,636 s, of which the eqy proofs of the candidate unit's row 40
(688 s, one partition per bit) and of the local maximum's rows 8 and 58
(294 s and 264 s) were the longest single runs. On 8 cores the mutants took
427 s. The 2-CPU run was made on the code of version 1.1 before its last
changes, which touched documents, one docstring of the mutant script and
the way the coverage report checks that every design file has points (from
the points it has already read, with the same outcome). The 8-core run was
made on the final code. An earlier 8-core run between the two took 1,165 s.

Not covered
-----------

* The overflow verdict, which no lane input, legal or broken, reaches (the
  skew FIFO proof of ``make formal``). The hardening tests check that it never
  appears.
* Stops within a clock of a period start at the top level. The aligner unit
  test ``stop_at_period_start`` stops runs exactly at a period start. Release
  starts in the clock of a settings copy and one clock on either side are run
  by control ``test_commit_copy_at_release_start``.
* Jitter during the lock search is covered at the top level by two directed
  tests only (``test_lock_with_jitter`` and ``test_lock_on_jitter_then_skews``).
  The other searches see the lanes at their plain skews.
* Counter saturation at the top level. Every counter is proved to saturate
  or wrap at its limit at reduced widths (``make formal``), and the unit
  test of the register block reaches the 16-bit lane counter limit in the
  long suite only. ``COUNTER_CLEAR`` meets every phase of every counting
  range only over the ci seed and the four long seeds together. On the ci
  seed alone it meets eight of those phases, besides the first phase, one
  phase inside and one clock past the range of each group.
* A found count of 1,023 from real towers. Two seeds are never
  8-neighbours, so a 2x2 block of towers holds at most one and an event at
  most 28 x 36 = 1,008 seeds. The saturation of the found count at 1,023 is
  reached only in the unit test of the candidate sorter (``test_directed``),
  which drives slots directly, and a count of 1,023 in word 0 only in the
  unit test of the record output. The top-level tests reach 1,008
  (``test_many_seeds_and_list_ties``).
* Spy buffer reads served in a clock in which a row of the captured event is
  stored. Reads started in that release wait until after row 63, and the
  clock at which a row is stored is not specified, so such a read is checked
  as the old or the new word only.
* An isolation write that splits the rows of an event at the top level is
  required once over both tables, not once per table.
  ``test_isolation_writes_race_events`` requires writes in flight in at
  least five events of each kind and at least one event with rows on both
  sides of a write. The unit test of the candidate unit acknowledges writes
  over the whole of an event and checks the row order there.
* A LUT or mask write that splits the rows of an event shows only in rows
  that hold a jet, since the record carries the table state of those rows
  alone. The sweeps place one write every other event, at every fourth
  phase of the event on the ci seed and at every phase on the long seeds,
  and ``test_row_split_reached`` requires at least one event split for sure
  by each table.
* The exact ``q`` of a write during a search. The top-level tests know a
  search start only to within a few clocks of the write that starts it, so
  the sweeps of lane-enable writes around ``q`` = 321 to 324 and of ORBIT
  writes around a search start place a write at every clock of a range and
  require one start delay to fit every search. The SLOT sweep times its
  writes from a header, which the testbench sees. The other run_changes
  tests keep their writes 8 or more clocks away from these clocks, and the
  model's own checks cover the exact clocks.
* Line and branch coverage. These runs do not measure it, because the
  simulator does not count it. ``make coverage`` runs the same tests under
  Verilator for that (see *Line and branch coverage*).

Forward towers
--------------

The tests in ``dv/tests/top/forward`` take version 1.2's forward rows
(0 to 3 and 60 to 63) through the whole top: jets, ties and the seed-row
range, pair masses at the new dEta values, tower conditioning, clusters, the
spy buffer, the readout cost at 4,608 towers, the timebase and the
conversion of version 1.1 settings. Every test runs the usual check of every
decision and record against the model. Each then checks that its stimulus
did what it was written for, from the model's view of the events decided
(a forward jet in the list, a dEta 95 pair valid, a late lane zeroed, and so
on), so a test cannot pass on events that never reach its case. Only events
that carry sent frames count for these checks, not the empty events that run
on until ``RUN`` is cleared.

Most tests cycle a few fixed patterns through the events, with eight events
of lead-in for the lock, and require every pattern to be decided at least
once. Tests that need several settings sets run from reset for each set.
The bench helpers of these tests are in ``forward_bench.py``. Where the
shared bench finds jets without ``SEED_ROW_MIN`` and ``SEED_ROW_MAX``, they
replace its model hook with one that applies the range.

The modules run in the ci suite on seed 1, split over five directories
(``forward`` and its ``mass``, ``towers``, ``readout`` and ``v11``
subdirectories) so that they can run side by side, and all together in the
long suite on seeds 11 and 12 (``dv/tests/top/forward/long``, ``+vy_long``),
with more events or settings where noted.

===============================================================  ===============================================================
test                                                             checks
===============================================================  ===============================================================
``test_top_forward_jets.test_forward_rows_and_phi_wrap``         jets centred in each of rows 0 to 3 and 60 to 63, at phi 70,
                                                                 71, 0 and 1, and jets in rows 3, 4, 59 and 60 whose windows
                                                                 reach across the boundary: the list holds exactly the centres
                                                                 placed, jet conditions over the forward and central rows
``test_top_forward_jets.test_forward_equal_neighbours``          equal towers across rows 3/4 and 59/60, on a diagonal across
                                                                 the boundary and the phi wrap, in one forward row across phi
                                                                 71/0, and rows 56 and 60 four apart: the earlier tower wins in
                                                                 every pair
``test_top_forward_jets.test_dr17_forward_jets_fill_list``       DR17: twelve jets in row 2, 5 phi apart (60 each, 70 and 100 at
                                                                 the ends of the row) and towers of 50 at rows 30 and 40. With
                                                                 seed rows 0 to 63 the list holds the 12 forward jets, HT over
                                                                 rows 4 to 59 is 0 and the dEta 5 to 15 window counts 0. With 4
                                                                 to 59 the list holds the dijet, HT is 100 and the window counts 1
``test_top_forward_jets.test_seed_row_range_edges``              DR17: jets in rows 2, 3, 4, 5, 58, 59, 60 and 61 under seed
                                                                 ranges 3-3, 4-4, 59-59, 60-60, 3-4, 59-60 and 40-20 (min above
                                                                 max, no jet), and 0-2, 61-63, 0-0, 63-63 and 5-58 in the long
                                                                 suite: the list holds exactly the jets inside the range
``test_top_forward_mass.test_dEta95_saturated_and_largest``      saturated jets at rows 0 and 63 (code all ones, dEta 95), two
                                                                 jets of calibrated ET 65,535 (LUT programmed, not saturated) at
                                                                 rows 0 and 63 and dPhi 36, which give the largest unsaturated
                                                                 code 0xEFCBD6, and two more dEta 95 jets: windows at that code,
                                                                 at all ones and at dEta 95 count 1, 9 and 9, every unsaturated
                                                                 pair within 2^-11 of float64 at the row centres
``test_top_forward_mass.test_window_deta_cuts``                  windows at dEta 0-0, 2-2, 18-18, 20-20, 95-95, 94-95, 1-6 and
                                                                 19-21 over jets in rows 0, 3, 4, 59, 60 and 63 (dEta 2, 18, 20
                                                                 and 95) and over a pattern with dEta 6, 61, 67, 73 and 79 only:
                                                                 counts equal to those worked out from the row positions
``test_top_forward_mass.test_random_forward_masses``             random events with most jets in or beside the forward rows,
                                                                 random skews and backpressure: m2 of every valid unsaturated
                                                                 pair of every record at or above the lowest window threshold
                                                                 that an item uses, against float64 at the row centres; the
                                                                 worst relative error is logged (14 events, 260 long)
``test_top_forward_towers.test_forward_tower_conditioning``      hot towers in rows 2 and 61, a stuck saturation bit in row 63,
                                                                 manual masks in rows 0, 1, 62 and 63, parity errors in forward
                                                                 rows, a lane with CRC errors and a lane 7 clocks late, a
                                                                 ``HOT_CLEAR`` under traffic: all counters, the hot-tower memory
                                                                 and mask words of forward rows read back (30 events, 90 long)
``test_top_forward_towers.test_forward_cluster_seeds``           forward seeds of 200, a central tower beside a larger forward
                                                                 one, an e/γ seed in row 4 and a tau seed in row 59 with forward
                                                                 towers in their sums, isolation thresholds of 20 in their eta
                                                                 bins: no forward candidate and none beside the larger forward
                                                                 tower, found counts equal to the lists, e/γ ET 140 with
                                                                 isolation sum 30 and tau ET 170 with sum 25, both not isolated
``test_top_forward_readout.test_spy_full_capture``               a capture of an event with forward occupancy and bad lanes, read
                                                                 whole: rows 0 to 63, the verdict words at 4,096 to 4,099, the
                                                                 header at 4,100, zero at 4,101 and 4,102 and at 8,191, and the
                                                                 address wrap from 8,191 to 0
``test_top_forward_readout.test_readout_cost_and_depth_rule``    every tower above ``ZS_THRESHOLD``, so zs_count is 4,608, with
                                                                 bucket credits of the cost minus 0 to 7 bytes, so the eligible
                                                                 items show the cost to the byte. ``CFG_ERROR`` for four base
                                                                 and per-tower pairs (up to 65,535 and 255), each with a
                                                                 different third of the buckets (the global one in two of them)
                                                                 one byte below the rule and the rest exactly at it
``test_top_forward_readout.test_latency_and_throughput``         clean, full-forward, saturated, CRC-error and late-lane events:
                                                                 every decision at phase 181, one every 81 clocks, one record
                                                                 each and none dropped (20 events, 150 long)
``test_top_forward_v11.test_v11_menu_converted``                 DR16: see below
===============================================================  ===============================================================

Version 1.1 settings
~~~~~~~~~~~~~~~~~~~~

``test_v11_menu_converted`` checks the conversion of *Veery-L1T
interface*, section *Converting version 1.1 settings*, against an
independent implementation, the released version 1.1 reference model.
``dv/tests/cases/gen_v11_decisions.py`` extracts that model from the
repository history (commit 5923c90) into a temporary folder, draws eight
central events of 56 rows from a fixed seed, runs them under a version 1.1
menu with jet, HT, mass-window (dEta cuts 3-30, 0-8 and 20-55) and candidate
terms, row limits inside the central rows and a few calibration LUT entries,
and writes the results to ``dv/tests/cases/v11_decisions.json``. The file
holds the seed, the settings, the LUT entries, a CRC of each event's tower
words, and the version 1.1 decisions, jet lists, pair dEta and codes, HT,
window counts, candidate lists and found counts. Its buckets never run dry,
its prescalers are 1 and its rules are off, so every decision depends on its
own event alone.

The test draws the same towers (and fails if a CRC differs), renumbers them
with zero forward rows, converts the settings (forward rows with scale
factors and eta bins of their own, ``SEED_ROW_MIN`` and ``SEED_ROW_MAX`` 4
and 59), writes the LUT entries, runs each case event at least twice, and
requires the decision, every jet (row plus 4), every pair code and dEta, HT,
the window counts, the candidates (row plus 4) and the found counts to equal
the version 1.1 values, and the record format number to be the current one
(3). Everything
else is checked against the current model as in every other test. The case
file must be regenerated with the script, never edited, when the menu or the
events change.

Trijets and jet-MHT conditions
------------------------------

The tests in ``dv/tests/top/topo`` take the trijet masses, the MHT
direction, the jet-MHT conditions and the two new item terms of version 1.3
through the whole top, with the 60-word record. Every test runs the usual
check of every decision and record against the model. The directed tests
place isolated single-tower jets, so that every listed jet keeps the ET of
its tower, and require the list of every decided event to hold exactly the
jets placed. Each test then checks, from the model's view of the events
decided, that its stimulus reached the case it was written for (a count
pinned by its items, an MHT in the column meant, a window that counts, and
so on). Cases that depend on the design review are marked with its rows.

Every record kept is also checked without the model's results of its event:

* the format number 3, and zero in every bit of word 59 outside its fields,
* ``MHT_PHI`` against the column of float64 ``atan2`` of the record's own
  ``MHT_X`` and ``MHT_Y``, except within 2^-20 rad of a column boundary,
* the code of every valid triplet of the record's first six jets, formed
  from the record's own pair codes by the trijet rule of the model, within
  2^-11 of float64 of the four-vector sum at the row and column centres when
  none of its jets is saturated,
* the largest trijet code, equal to the largest of those codes and within
  2^-11 of the largest float64 value,
* in the tests that set trijet windows, each window count within the bounds
  that float64 gives when every value may lie 2^-11 either side.

The modules run in the ci suite on seed 1, split over four directories
(``topo`` and its ``trijet``, ``items`` and ``record`` subdirectories) so
that they can run side by side, and all together in the long suite on seeds
11 and 12 (``dv/tests/top/topo/long``, ``+vy_long``), with more events where
noted.

===============================================================  ===============================================================
test                                                             checks
===============================================================  ===============================================================
``test_top_topo_jet_mht.test_topo_dr18_back_to_back``            DR18: two saturated jets at columns 2 and 38 give MHT 0,
                                                                 ``MHT_PHI`` 0 and dPhi 2 and 34, and the pair turned by 18
                                                                 columns gives dPhi 16 and 20. A minimum-dPhi veto (``LEAD`` 4,
                                                                 dPhi 0 to 4) on each MHT threshold (0, 1, and at and one above
                                                                 the MHT2 that a third jet of ET 40 gives), with items at most 0
                                                                 and at least 1: in the two events without MHT the terms on
                                                                 threshold 0 follow ``MHT_PHI`` 0 and the others are false in
                                                                 both modes, and with the third jet at ET 40, 43 and 37 every
                                                                 term follows its threshold
``test_top_topo_jet_mht.test_topo_dr20_column_edges``            DR20: the MHT 0.5° and 4.9° into columns 0, 37 and 70, set by
                                                                 the ET ratio of two recoil jets, and probe jets 4 and 5 columns
                                                                 away on either side (across phi 0 at columns 0 and 70), each
                                                                 probe row with a cut of dPhi 0 to 4: the probes 4 columns away
                                                                 count wherever the MHT lies in its column, those 5 away never
``test_top_topo_jet_mht.test_topo_lead_modes_and_wrap``          ``LEAD`` 0, 1, 4 and 12, then 15, 12, 13 and 2, with dPhi 0 to
                                                                 6 on a list of 12 jets on both sides of phi 0 around an MHT
                                                                 near column 0, each count pinned by items at least k and
                                                                 k + 1 and at most k and k - 1: ``LEAD`` 13 and 15 count as 12,
                                                                 and in an event of three jets the empty entries, taken at phi
                                                                 0 beside the MHT, are never counted
``test_top_topo_trijet.test_topo_trijet_window_edges``           windows at a triplet's code exactly, above it and below it by
                                                                 one code, at the ET of the fourth jet and one above it, at the
                                                                 largest dEta of the triplet and one below it, and at dEta 0, on
                                                                 six central jets, on their first four (a triplet with an empty
                                                                 entry never counts) and on six jets of which three share a
                                                                 row: the counts worked out before the run, pinned by items, and
                                                                 word 59 as the model
``test_top_topo_trijet.test_topo_trijet_forward``                six jets in rows 0 to 3 and 60 to 63 (dEta up to 95), and the
                                                                 same with the jet of row 0 saturated, which takes its ten
                                                                 triplets to all ones: windows open, below all ones, up to the
                                                                 second largest dEta and from the largest unsaturated code count
                                                                 20, 20, by dEta and 1, and with the saturated jet 20, 10, by
                                                                 dEta and 10
``test_top_topo_trijet.test_topo_trijet_random``                 random events, half with forward occupancy, at random skews and
                                                                 20 % backpressure, under windows spread over the codes that the
                                                                 events will have (one with an ET cut, one with a dEta cut) and
                                                                 items on each: every window counts in some event, and triplets
                                                                 with a forward jet are measured (26 events, 240 long)
``test_top_topo_items.test_topo_items_terms``                    items on the trijet and the jet-MHT term alone, with the jet,
                                                                 HT, MHT, mass and quality terms and with each other, fields of
                                                                 the new terms set with the terms off, a prescaled item (ratio
                                                                 2.5) and a masked one, on 2 to 10 random isolated jets (a
                                                                 quarter in forward rows) under limits at the medians of the
                                                                 events: every such item true in some events and false in
                                                                 others, and the model's ``MHT_PHI``, counts and item results
                                                                 equal to those the test works out for the jets placed (24
                                                                 events, 160 long)
``test_top_topo_items.test_topo_commit_under_traffic``           trijet windows, jet-MHT conditions, item topology fields and
                                                                 an MHT threshold committed under traffic (10 commits, 20
                                                                 long): every event matches one whole settings set by the bank
                                                                 rule, none goes back to an older set, four or more sets used
``test_top_topo_record.test_topo_latency_and_throughput``        decision at phase 181 on every event, one every 81 clocks and one
                                                                 record of 60 words back to back each, none dropped, with trijet
                                                                 and jet-MHT items firing, an event with a saturated forward jet
                                                                 in its triplets and one with every forward tower at 1,022 (24
                                                                 events, 150 long)
``test_top_topo_record.test_topo_record_drops``                  75 % backpressure: records dropped whole, the drop bit on
                                                                 exactly the records kept after a drop, all counters (22
                                                                 events, 80 long)
``test_top_topo_record.test_topo_two_records_held``              the record stream stopped for four events just after a
                                                                 decision: no record up to that decision dropped, the next three
                                                                 dropped whole, the drop bit on the first record kept after the
                                                                 stop alone, all counters
===============================================================  ===============================================================

Event-level pile-up density
---------------------------

Version 1.4 is checked on three levels. The model computes ``RHO`` in the
reciprocal form of the specification (``dv/model/vymodel/rho.py``), and its
own tests (``dv/model/tests/test_rho_model.py``) show the form equal to
``floor(4096 * RHO_SUM / (112 * G))`` for every sum from 0 to 60,480 and
every ``G`` from 1 to 36, the two table ends, the ET of all 65,536 tower
words and the count identity of the per-lane counts against the direct sum
for every cap. The top-level bench ``dv/tests/top/rho/rho_bench.py`` forms
``RHO`` and ``G`` again by a plain divide of the same sum, apart from the
model, and checks every record with it.

Unit tests
~~~~~~~~~~

====================================================  ================================================================
test                                                  checks
====================================================  ================================================================
``unit/rho`` test_rho_caps                            every cap from 0 to 15 with towers at the cap and one above it
``unit/rho`` test_rho_parity_saturation               odd parity counts 0 and the saturation bit full scale, whatever
                                                      the ET field
``unit/rho`` test_rho_forward_rows                    towers of rows 0 to 3 and 60 to 63 never count
``unit/rho`` test_rho_verdicts                        every verdict kind on one lane and on all lanes
``unit/rho`` test_rho_good_count                      ``G`` from 0 to 36, each ``RHO`` against the exact mean as a
                                                      fraction: equal to its floor at 2^-12 and below it by less than
                                                      2^-12
``unit/rho`` test_rho_banks                           the cap of the bank in the event tag, both banks
``unit/rho`` test_rho_back_to_back                    events 81 clocks apart, the counts restarted with each row 0
``unit/rho`` test_rho_reset_mid_event                 a reset during the rows, then a whole event
``unit/rho`` test_rho_random                          random events (2,000 per seed in the long suite)
``unit/jet_finder`` test_rho_terms_per_row            jets on rows 3 to 8 and 55 to 60 with an area per row, terms
                                                      above, at and one below the window sum, and a saturated window
``unit/jet_finder`` test_rho_banks_and_modes          the two banks in different modes on the same events
``unit/jet_finder`` test_rho_back_to_back             alternating ``RHO`` on events 81 clocks apart, with junk on
                                                      ``rho_i`` between the pulses
``unit/cluster`` test_rho_full_thresholds             thresholds 65,534 and 65,535 with terms 0, 1 and 15,359
``unit/cluster`` test_rho_thresholds_around_sum       thresholds one above and one below the sum minus the term, tau
                                                      sums from 65,534 to 73,000
``unit/cluster`` test_rho_alternating_edge_rows       candidates in rows 4 and 59 whose isolation flips with ``RHO``
``unit/jet_out`` rho_of_each_event                    word 9 of each record from its own event while the next pulse
                                                      has come, ``G`` of 0 and 36, format 4
``unit/jet_out`` rho_with_drops                       the drop rule unchanged, the records kept with their own ``RHO``
====================================================  ================================================================

The full name of the second cluster test is
``test_rho_thresholds_around_sum_minus_term``. The unit tests of the
estimator run on seeds 1 and 2 in the ci suite and 3 and 4 in the long
suite. A checker bound into ``vy_rho_sum`` in simulation
(``dv/tests/unit/rho/vy_rho_sum_check.sv``) keeps the capped sum of every
event itself and compares it with the unit, the same property as the proof
below.

Top-level tests
~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/rho`` run the usual check of every decision and
record against the model, and check word 9 of every record with the bench's
own divide. Each test also checks that its stimulus reached the case it was
written for.

==================================================  ================================================================
test                                                checks
==================================================  ================================================================
``test_rho_alternating_records``                    DR21: back-to-back events whose ``RHO`` alternates near 1.5 and
                                                    6.3, a lane zeroed in every other event by a CRC error, a missing
                                                    frame, a late trailer, a short frame or a wrong crossing ID, so
                                                    that ``G`` takes 36, 35, 34 and 32, jets in ``PU_MODE`` 1
``test_rho_alternating_isolation``                  DR22: e/γ and tau candidates in rows 4 and 59 at the limit of the
                                                    higher level (the flag flips every event), one above it and at
                                                    the limit of the lower level
``test_rho_isolation_limits`` (``rho/limits``)      DR23: tau sums from 65,534 to 73,584 against thresholds 65,534,
                                                    65,535 and 60,000 with terms 0, 1, 5, 11 and 6,000, at the limit
                                                    and one above, and at ``RHO`` 15.0 with terms 15,359, 1 and 0
``test_rho_jet_rows`` (``rho/jets``)                DR24: one jet per row on rows 3 to 8 and 55 to 60, each row with
                                                    its own area, a jet with window sum minus term of 1 kept with ET
                                                    1 and one of 0 gone
``test_rho_hard_and_hot_towers`` (``rho/jets``)     DR25: hard, auto-masked, saturated, parity-error and cap-plus-one
                                                    towers leave ``RHO`` as in the event without them, towers at the
                                                    cap raise it masked or not, manual masks and ``ETA_SCALE`` leave
                                                    it alone
``test_rho_commit_under_traffic`` (``rho/jets``)    ``RHO_CAP``, ``PU_MODE`` and the three area tables committed 10
                                                    times under traffic (20 long), every event on one whole set
``test_rho_latency_and_throughput``                 decision at phase 181 and one event every 81 clocks in ρ mode, 60-word records
                                                    back to back, format 4
``test_rho_two_records_held``                       the drop rule with ``jet_tready_i`` held low, the records either
                                                    side of the drops with their own ``RHO``
``test_rho_reset_values``                           ``RHO_CAP`` 0 gives ``RHO`` 0 with ``G`` reported, also with
                                                    ``PU_MODE`` 1 and full-scale areas
``test_rho_random`` (long suite only)               random settings and events, 94 events a seed
==================================================  ================================================================

The three ci directories run on seed 1, and ``dv/tests/top/rho/long`` runs
all four modules on seeds 11 to 13.

Cover points and proof
~~~~~~~~~~~~~~~~~~~~~~

The estimator's coverage module (``dv/cover/vy_rho_cover.sv``) covers caps
0, 1 and 15, ``G`` of 0, 1 and 36, a tower exactly at the cap, ``RHO`` at
15.0 and both banks. The jet-finder module covers jets in both pile-up modes
and a ρ-mode row whose term exceeds every window sum, the candidate module
e/γ and tau candidates isolated only because of the term and thresholds of
65,535 with a term above zero, and the record-output module records with
``G`` of 0 and of 36.

The proof ``formal/rho/rho_sum.sby`` takes ``vy_rho_sum`` at 2 lanes, rows 0
to 3 with rows 1 and 2 counted, and 4 thresholds. The harness drives free
tower ETs, free good lanes and a free cap, keeps the sum of ET at or below
the cap over the good lanes' counted towers itself and asserts that the
unit's ``RHO_SUM`` equals it. The proof is unbounded (PDR) and its cover task
reaches an event with every lane good, the cap at its largest and a nonzero
sum.

Not covered by the tests of version 1.4:

* ``RHO`` is checked for every event of every top-level test, but only the
  tests above program a nonzero cap, so the long suites of the earlier
  versions run with ``RHO`` at 0.
* The top-level tests reach the fault cases of the plan from outside, and
  the planted faults that showed them able to fail were placed in copies of
  the packages and of the model, not in RTL bodies. The mutants of the new
  lines (*Mutants*) place faults in the RTL bodies.
