Veery-L1T verification
======================

Veery-L1T is verified against one transaction-level Python model, written
from *Veery-L1T functional specification* by engineers who have not read the
RTL. The model lives in ``dv/model/vymodel``. Its front half takes what the
lanes delivered and produces, per event, the lane verdicts, the conditioned
towers, the hot-tower state and the jet candidates. Its back half calibrates,
sorts, sums, forms the pair masses, runs the menu and the throttle and builds
the 47-word record. The two halves meet in ``vymodel.types.EventFront``.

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

* the decision comes at phase 175 of its event (L = 118 after the nominal
  trailer) and the events of one run are exactly 81 clocks apart,
* a run stopped by a ``RUN`` clear ends with the last event started before
  the clear reached the aligner, and a run cut by ``RESYNC`` or an error is
  followed only by a new lock,
* the accept bit, crossing ID and fired items,
* the whole 47-word record, in order, with the records the two-slot buffer
  must drop (worked out from the observed word-46 handshakes, a record being
  written in the clock after its decision) missing and the drop bit on the
  next one.

Some tests also read every counter over APB at the end of the run and
compare it with the totals of the modelled events: the lane error counters
per kind, parity errors, saturated towers, masks set and released, events
decided and accepted, records dropped, the veto causes, and the fired and
accepted count of every item.

Events after the lanes stop are decided with every lane late, and are
checked too. The event number of the first event after reset is 0.

Where the testbench cannot know a clock exactly, the model takes a range and
the test passes only if the design lands inside it:

* A search starts between 1 clock before and 3 clocks after the end of the
  ``RUN`` write as the testbench sees it. A search that finds no majority
  restarts anywhere from ``q`` = 324 to 405, which the specification leaves
  open. After ``RESYNC`` the next search starts 1 clock before to 3 clocks
  after the end of the last release (phase 128 of the last started event).
* A length error found between phase 70 and 72 may or may not reach the
  verdict. The model refuses such stimulus, and the generators never produce
  it. Completion itself is exact (trailer by phase 69).
* A ``RESYNC`` or ``RUN`` clear that reaches the aligner within a clock of a
  phase 0 may or may not let that event start.
* An event whose release starts within 2 or 3 clocks of the settings copy
  of a commit may carry either settings set, and its record must then match
  one of them whole. The copy clock follows the bank rule of the interface
  note. ``HOT_CLEAR`` is written well away from release starts for the same
  reason.

Every test below runs in the ci suite on the seeds given and in the long
suite on seeds 11 to 14, where some take more events, phases or rows as
noted.

=================================================  ==============  ================================================================
test                                               ci seeds        checks
=================================================  ==============  ================================================================
link ``test_skew_limits``                          ci 1            lanes at skew 0 and exactly 12 good, a lane at 13 late in every
                                                                   event (DR4), STATUS searching and locked before RUN, during
                                                                   the search and once locked
link ``test_trailer_deadline``                     ci 1            trailers at phase 69 complete the frame, trailers at phase 70
                                                                   make the lane late with every row on time, and a gap among
                                                                   the rows makes a lane late once a row misses its clock
link ``test_missing_frames``                       ci 1            a lane that never sends is late, a lane that misses one event is
                                                                   good at the next
link ``test_wrong_crossing_id_mid_run``            ci 1            one lane with a wrong crossing ID from mid-run has a header
                                                                   verdict from then on
link ``test_frame_errors``                         ci 1            CRC, marker, lane number, slot, short, long and missing-tlast
                                                                   frames (the next frame is lost), a stray word after a
                                                                   trailer (the next frame is lost), a wrong marker on a short
                                                                   frame (length), parity errors and saturated towers, and all
                                                                   counters
link ``test_run_at_every_phase``                   ci 1            RUN set at phases 0, 6, 12, 13, 40, 70, 76 and 80 of a skewed
                                                                   event, every lane good after lock (DR1). Long runs take 27
                                                                   phases and about 20 events after each lock.
link ``test_bad_crc_while_searching``              ci 1            every lane has a bad CRC in both search windows, the first
                                                                   search fails, the next one locks, lanes good (DR1)
link ``test_lock_with_jitter``                     ci 1            headers jitter by up to 2 clocks during the search, the lock
                                                                   follows the winner's header
link ``test_lock_one_lane_far_late``               ci 1            lock case (a): one enabled lane 40 clocks late
link ``test_lock_earliest_lane_bad_crc``           ci 1            lock case (b): the earliest lane has a CRC error in every frame
link ``test_lock_first_lane_wrong_crossing_id``    ci 1            lock case (c): lane 0 first with a wrong crossing ID and a good
                                                                   CRC
link ``test_lock_first_lane_misses_search_frame``  ci 1            lock case (d): lane 0 at skew 0, the others at 5 to 12, lane 0
                                                                   misses a frame in window A
link ``test_disabled_lanes_and_orbit``             ci 1            disabled lanes (some sending off-phase or bad frames) read as
                                                                   disabled, the crossing ID wraps at ORBIT = 1,000
link ``test_no_lane_enabled``                      ci 1            lock at q = 405 with crossing ID 0, events run zeroed
run_control ``test_resync_at_release_rows``        ci 1            RESYNC at release rows 0, 3, 14, 27 and 55 (every third row
                                                                   long), then once more during the following search: every
                                                                   started event decided once, nothing more, and a new lock (DR2)
run_control ``test_run_clear_at_release_rows``     ci 1            RUN clear at release rows 1, 20 and 50 (every fourth row
                                                                   long), no decision until RUN is set again (DR2)
run_control ``test_reset_mid_traffic``             ci 1            reset in mid-event, a LUT write and an ID read in the first
                                                                   clock after it (DR5), a lane word held across the reset, then
                                                                   a run that matches the model with the written LUT (DR3)
e2e ``test_latency_every_event``                   ci 1            L = 118 on every event, clean, with lane errors, with
                                                                   saturated and parity-error towers, and with a 9x9 window near
                                                                   1,022 whose raw ET saturates the calibration (DR7)
e2e ``test_throughput_back_to_back``               ci 1            events every 81 clocks at 20 % backpressure, one decision and
                                                                   one record each, none dropped (24 events, 120 long)
e2e ``test_record_drops``                          ci 1            75 % backpressure, dropped records and drop bits as predicted,
                                                                   and all counters
e2e ``test_random_traffic``                        ci 1            random skews, jitter from -2, gaps on time and late, every frame
                                                                   error kind, parity, saturation, DAQ busy, backpressure, all
                                                                   counters, then COUNTER_CLEAR (14 events, 300 long)
e2e ``test_busy_sampling``                         ci 1            one-clock busy pulses at phases 169 to 174, only those in
                                                                   phase 172 veto the event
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
                                                                   read whole (3,589 words: rows with bad lanes zeroed, unused
                                                                   words zero, verdict codes, tag), then ARM with MODE captures a
                                                                   chosen crossing ID
spy ``test_spy_rearm_while_reading``               ci 1            ARM again in the middle of reading a capture, CAPTURED clears,
                                                                   the next capture holds the new event
spy ``test_spy_read_after_reset``                  ci 1            an SPY_DATA read in the first clock after reset completes,
                                                                   SPY_STATUS and SPY_EVENT read 0, SPY_ADDR advances
=================================================  ==============  ================================================================

The long suite runs ``dv/tests/top/long``, which holds all four modules with
the plusarg ``+vy_long``.

Run times
---------

Measured on the build machine with the RTL of this landing, two runs at a
time. The ci set of this note and of the front-half units takes about
2 minutes 50 seconds of CPU, or 85 seconds on 2 cores:

=====================  ===========================
run                    wall time of one seed
=====================  ===========================
unit/jet_finder        5 s
unit/tower_cond        6 s
top/link               43 s
top/run_control        19 s
top/e2e                39 s
top/spy                40 s
=====================  ===========================

One long seed of ``dv/tests/top/long`` takes about 8 minutes, and one long seed
of a front-half unit about one minute.

Not covered
-----------

* The overflow verdict, which no legal lane traffic reaches. Every top-level
  test would fail if a lane showed it.
* Length errors found between phase 70 and 72, stops within a clock of a
  phase 0, and release starts within 2 or 3 clocks of a settings copy (see
  above).
* Jitter during the lock search is covered by one directed test only. The
  other searches see the lanes at their plain skews.
* Counter saturation, and ``COUNTER_CLEAR`` while events are in flight.
* The content read from the spy buffer while it is armed (the specification
  leaves it open) and before the first capture.
* Table accesses while an event updates the same entry (the order is free).
* Line and branch coverage. These runs do not measure it, because the
  simulator does not count it. ``make coverage`` runs the same tests under
  Verilator for that (see *Line and branch coverage*).
