Link receivers and aligner
==========================

Each of the 36 lanes has its own ``vy_link_rx``. It parses frames, computes
the CRC-32, checks what it can check alone (marker, lane number, length, CRC,
FIFO overflow) and pushes row words into a 16-word skew FIFO. One
``vy_aligner`` owns the event timebase. It finds phase 0 with the lock search,
checks what depends on registers and timing (slot, crossing ID, enable, frame
assignment, lateness), has every receiver pop row ``r`` at phase ``9 + r``,
writes the assembled row into the frame store and releases the event from
phase 75 with the towers of every lane that is not good forced to zero.

Every port of both units is driven from a flop, except the lane inputs of the
receiver, which are chip pins (see *Registers at the unit boundary*).

Files:

======================  =============================================================
file                    content
======================  =============================================================
``vy_link_pkg.sv``      receiver and aligner bundles, phases, lock constants, CRC step
``vy_link_rx.sv``       AXI4-Stream slave, frame parse, CRC, header events
``vy_link_fifo.sv``     skew FIFO as a shift register, head in entry 0
``vy_aligner.sv``       timebase and run control, release, quality and statistics
``vy_link_lock.sv``     lock records, reduction, candidate loop and decision
``vy_link_lane.sv``     per-lane frame assignment, FIFO control and verdict
``vy_link_store.sv``    frame store, two one-port banks of 64 x 1,152 bits
======================  =============================================================

Ports
-----

The port names and types are those that ``vy_l1t_top`` uses.

``vy_link_rx`` (parameter ``LANE``):

==============  ===  =================  =============================================
port            dir  type               use
==============  ===  =================  =============================================
``s_tvalid_i``  in   ``logic``          lane AXI4-Stream
``s_tready_o``  out  ``logic``          flop, 0 in reset and 1 from the first clock after
``s_tdata_i``   in   ``logic [31:0]``   lane word
``s_tlast_i``   in   ``logic``          last word of a frame
``align_i``     in   ``align_to_rx_t``  take, cancel, due and due row from the aligner
``rx_o``        out  ``rx_to_align_t``  events and FIFO head to the aligner
==============  ===  =================  =============================================

``vy_aligner``:

=================  ===  ========================  ==================================
port               dir  type                      use
=================  ===  ========================  ==================================
``rx_i``           in   ``rx_to_align_t [35:0]``  one bundle per lane
``rx_o``           out  ``align_to_rx_t [35:0]``  one bundle per lane
``run_i``          in   ``logic``                 level, a clear is kept until the next period start
``resync_i``       in   ``logic``                 pulse, kept until the next period start
``lane_enable_i``  in   ``logic [35:0]``          level
``slot_i``         in   ``logic [3:0]``           lock records at the header, verdicts at phase 73
``orbit_i``        in   ``bcid_t``                at least 9
``init_done_i``    in   ``logic``                 registered, the search waits for it
``active_bank_i``  in   ``logic``                 taken in the clock before row 0
``locked_o``       out  ``logic``                 events are starting
``searching_o``    out  ``logic``                 lock search in progress
``row_ctl_o``      out  ``row_ctl_t``             rows 0 to 63 at phases 75 to 138
``row_towers_o``   out  ``tower_row_t``           released towers
``quality_o``      out  ``quality_t``             lane bits and flags 0 to 5
``link_stats_o``   out  ``link_stats_t``          verdicts, pulse with row 0
``store_write_o``  out  ``store_write_t``         copy of each store write, row ``r``
                                                  at phase ``10 + r``
=================  ===  ========================  ==================================

Receiver
--------

A word accepted at the lane input in clock ``t`` sits in the input register
in ``t+1``, where the parse state decides what it is. A row word is pushed at
the end of ``t+1`` and is at the FIFO head in ``t+2``. Header and frame-end
events are registered in ``t+1`` and reach the aligner in ``t+2`` as well, so
every piece of information from the lane is 2 clocks old when the aligner sees
it.

The parse has three states:

* header: the word is a header. With ``tlast`` it is a one-word frame and a
  length error. Otherwise the body follows with word index 1.
* body: words 1 to 64 are rows and word 65 is the trailer. ``tlast`` on a row
  ends the frame with a length error. Word 65 with ``tlast`` ends it, and its
  value is compared with the CRC. Word 65 without ``tlast`` ends it with a
  length error, and the parse hunts.
* hunt: words are dropped up to and including the next ``tlast``.

The word index is 7 bits wide (``INDEX_W``, from ``FRAME_WORDS``), so the
trailer index 65 is held exactly and the row number of a row word is the
index minus one.

Every header gives exactly one frame-end event, and the aligner pairs an end
with the latest header.

The CRC register starts at ``0xFFFFFFFF`` with the header and takes one word
per clock, bit 0 first, which is zlib's reflected CRC-32 over the words taken
little-endian. The trailer must equal the inverted register.

The rows of a frame with a wrong marker never enter the FIFO, but its words
are still counted, so it ends at ``tlast`` or at word 65 like any other frame
and its length is checked. The words up to the next ``tlast`` are dropped
either way, as the specification asks. A wrong lane number, slot or crossing
ID does not stop the rows from entering the FIFO, and the verdict zeroes
them.

Rows enter the FIFO only while the frame is taken. ``take`` comes from the
aligner in the clock in which the header event is reported, which is the clock
in which row 0 sits in the input register. A flush empties the FIFO,
suppresses the push in the same clock and stops the rest of the frame from
entering. A push into a full FIFO without a pop in the same clock is an
overflow, the word is lost and ``overflow`` is reported with the same 2-clock
delay. Under the aligner's control this cannot happen (see *Skew FIFO bound*
below).

The receiver pops and flushes its FIFO itself. In a clock with ``due`` set
from the aligner it pops the head when the head holds ``due_row``, and
otherwise it flushes the FIFO, which is the late rule of the specification.
The lane tracker in the aligner applies the same test to the same head flops
to mark the lane late. Once a lane is late its FIFO is empty and it takes no
frame until the next event, so the receiver flushes again at each later due
row without effect, and needs no copy of the late flag. ``cancel`` also
flushes (see *Registers at the unit boundary*).

The FIFO is a shift register of 16 entries of 38 bits (row number and word)
with one occupancy bit per entry, set from entry 0 up. The head is entry 0,
so ``head_valid``, ``head_row`` and ``head_data`` come straight from flops
and a pop shifts every entry down by one. A push writes the first free entry
after the shift. When the FIFO is empty the head data is that of the last row
popped, which the verdict zeroes like any other data of a lane that is not
good.

Timebase and run control
------------------------

``phase_q`` is the phase of the lanes' period at the lane input in the
current clock. It is 0 at the period start, which is phase -4 of the
specification, so ``phase_q`` runs ``PERIOD_LEAD`` (4) ahead of the phases of
the specification, modulo 81. The ``PERIOD_*`` constants of ``vy_link_pkg`` are the
``PHASE_*`` points of the package plus that lead (row 0 due at 13, verdicts
loaded and row 0 read at 77, release at 79). A header event seen with
``phase_q`` = ``p`` reached the input at phase ``p - 6``, so the header events
of a period (``phase_q`` 0 to 80) are exactly those of the window from phase
-6 to 74 in which the specification assigns headers to the event. The rest of
this note gives phases of the specification, and ``phase_q`` where it says so.

============  ==============================================================
state         meaning
============  ==============================================================
``IDLE``      no search and no event, waits for ``run_i`` and ``init_done_i``
``SEARCH``    records and candidate loop, ``searching_o`` high
``ARMED``     lock taken, timebase running, waiting for the first period
              start with ``q`` of at least 405, ``searching_o`` high
``RUN``       an event starts at every period start, ``locked_o`` high
``DRAIN``     no new event, the last started events finish their release
============  ==============================================================

In ``RUN`` we decide at every period start whether an event starts. It does
not when ``run_i`` has been low or ``resync_i`` high in any clock since the
last period start, including the period start itself, so a short RUN clear
stops the events like a RESYNC. The state then goes to ``DRAIN``, which lasts
until row 63 of the last event has left, and then to ``IDLE``. From ``IDLE`` a
new search starts in the next clock if ``run_i`` is still set. In ``SEARCH``
and ``ARMED`` a low ``run_i`` returns to ``IDLE`` at once and ``resync_i``
restarts the search with ``q`` = 0.

The expected crossing ID of each event is loaded at its period start from a
register that is then advanced by 9 modulo ``ORBIT``. The advance subtracts
``ORBIT`` at most once, which is why the specification asks for ``ORBIT`` of
at least 9.

Lock search
-----------

``vy_link_lock`` follows the Lock section of the specification. The spec's
``q`` is 0 at the lane input in the first clock of ``SEARCH``. Because the
events arrive 2 clocks late, its counter holds ``q`` of the words now leaving
the receivers. It starts at -2 and all windows and deadlines are compared with
it directly.

* Records. For each lane and window, enabled or not, the first header event
  inside the window stores ``h = (q - 4) mod 81``, the header result (marker,
  lane number, slot) and ``e = crossing ID + 45 - 9 * floor((q - 4) / 81)``.
  ``h`` comes from ``qm_q``, a counter modulo 81 that runs ``PERIOD_LEAD``
  clocks behind ``q`` (``a_qm_at_windows``). A header in the first 4 clocks of
  an 81-clock block of ``q`` has its period start in the block before, so its
  ``e`` takes 9 more than that of the rest of the window. The record becomes
  valid when the frame-end event of that frame is seen with ``q`` below 324
  and neither a length nor a CRC error.
* Reduction. At ``q`` = 243 to 255 every record subtracts ``ORBIT << k`` for k
  = 12 down to 0 whenever it is not below it, which leaves ``e`` modulo
  ``ORBIT`` for any crossing ID. ``e`` is ``b`` of the specification advanced
  by 45, the value at the first possible event (``floor(q / 81)`` is 5 for
  every period start ``q`` from 405 to 485). The relation between records is
  unchanged by the common offset, and the winner's ``e`` is the expected
  crossing ID of the first event.
* Search lanes. When the counter is at 321 (``q`` = 323 at the lane input)
  the lane enables are copied into ``search_enable_q``. This happens in every
  search, also after a decision without a majority and after ``RESYNC``, and
  the register holds until the next search loads it. The candidate select,
  the match and the decision read only this register, so every candidate of
  a search is counted over the same lanes. A write whose ``pready_o`` is high
  by ``q`` = 323 is in the register, one from ``q`` = 324 on is not.
  ``a_search_enable_held`` checks that the register holds from its load to
  the decision.
* Candidates. From ``q`` = 324 one candidate per clock is taken, record
  ``i = q - 324`` in the order lane 0 window A, lane 0 window B, lane 1 window
  A and so on. A four-stage pipeline selects it, forms ``e - 9`` modulo
  ``ORBIT``, compares it with all 72 records at once and counts the lanes of
  ``search_enable_q`` with a matching record. Both lane counts of the search
  (matching lanes and enabled lanes) are the common ``vy_popcount``. The
  candidate's ``h``, ``e`` and ``e - 9`` go down the pipeline with it
  (``c4_h_q``, ``c4_e_q`` and ``c4_e_prev_q`` at the last stage).
* Best candidate. At the last stage a candidate holds a majority when twice
  its count is above the number of lanes in ``search_enable_q``. Such a
  candidate replaces the best when there is none yet (``best_found_q`` low)
  or when it is later. It is later when ``d = (h - h_best) mod 81`` is from 1
  to 40 and its ``e`` is the best's, or the best's ``e - 9``
  (``best_e_prev_q``) when ``h`` is below ``h_best``, the form of the match
  with 40 in place of 6. The bound keeps the relation one-way also at
  ``ORBIT`` = 9, where ``e - 9`` equals ``e``. The best registers clear when
  the search stops, restarts or decides without a majority.
* Decision. When the counter reaches 400 (``q`` = 402 at the lane input) the
  lock is taken when ``best_found_q`` is set, and always when
  ``search_enable_q`` is zero (then ``h`` = 0 and the crossing ID 0).
  Otherwise the search starts again with ``q`` = 0 in the next clock.

On a lock the phase counter is set so that the period start (``phase_q`` =
0) falls where ``q mod 81`` equals the winner's ``h``, which puts phase 0 on
the winner's header. The first event starts at the first period start with
``q`` of at least 405.

No constant of the search comes from the frame length or from the gap
between frames. The match distance is ``LOCK_SPAN`` (6) from the package,
the 2 clocks of jitter and the 4 of skew of a lane. The record deadline still
leaves room for the latest frame: a header at the end of window B (``q`` =
242) has its trailer at the lane input at ``q`` = 307 and its frame-end event
at 309, below 324. A lane sends a frame every 81 clocks with a gap of 15, and
lanes spread over a span of 7 clocks share a gap of 9 clocks. When more than
half of the lanes taking part keep their headers in one such span and have
valid records with crossing IDs of one numbering, the earliest of their headers counts all of them and holds a
majority, and every majority candidate counts at least one of them. The
winner is then a header from the earliest to the latest of theirs, whatever
the other lanes send. Every lane then has its header from phase -6 to 6
wherever it moves in its span afterwards, so its frame is taken whole from
the first event on, also when it was disabled, sent only bad frames or sent
outside its span during the search.

Lane tracking and verdicts
--------------------------

``vy_link_lane`` keeps the state of one lane for the event of the current
period (``phase_q`` 0 to 80, phases -4 to 76). The state is cleared at the
period start.

* The first header event of the period starts the event's frame, if the
  period carries an event. The crossing ID and the receiver's marker and
  lane results give the header error, and the header's slot is kept.
* ``take`` is high while the event has no frame and the lane is not late, so
  excess frames never reach the FIFO. It is registered from the next state
  of the tracker (see *Registers at the unit boundary*).
* At phase ``9 + r`` the receiver pops the head if it holds row ``r``.
  Otherwise it flushes the FIFO, and the tracker, seeing the same head,
  marks the lane late.
* A frame-end event of the event's frame marks it complete with its length
  and CRC results. Overflow events of the period mark overflow.

The verdict is formed at phase 73 from the state including that clock's
events and is held from phase 74 until the next event's phase 74. It follows
the priority of the specification. A frame counts as complete when its
frame-end event reaches the aligner by phase 73, which means its trailer
reached the lane input by phase 71, the latest on-time trailer of the
timebase table.

The kept slot is compared with ``slot_i`` only at phase 73, like the enable,
so a ``SLOT`` write while locked reaches every lane of an event alike. A
write whose ``pready_o`` falls by phase 72 is in ``slot_i`` at phase 73 and
applies to the event.

Skew FIFO bound
---------------

Rows enter a FIFO only for the frame that the lane takes, and ``take`` needs
a header event from the period start of a period that carries an event, no
earlier frame in that period and a lane that is not late. At most one row is
pushed per clock, so at most ``p + 1`` rows have entered by the end of
``phase_q`` = ``p``, which is 13 at ``phase_q`` = 12, the clock before the
first pop. From ``phase_q`` = 13 on every due clock either pops the head or
flushes the FIFO and stops the frame. A lane therefore never holds more than
13 rows (``PERIOD_ROW0_DUE``), whatever it sends, and the overflow verdict
cannot be reached. A lane whose header reaches the input at phase ``s``
holds ``7 - s`` rows while its rows are due, so 13 for a lane at phase -6 and
1 for a lane at phase 6.

The FIFO keeps its 16 entries, 3 above the bound, so the overflow guard stays
out of reach.

A frame taken at a period start that starts no event has at most row 0 in
the FIFO when ``cancel`` flushes it in the next clock. The check stays in as
a guard, and ``a_fifo_rows_bound``, ``a_no_overflow`` and
``a_fifo_never_full`` in ``vy_link_rx`` state the bound in simulation.
``a_fifo_margin`` checks at elaboration that the bound stays below the
depth.

Frame store and release
-----------------------

The assembled row is the concatenation of the 36 FIFO heads in the clock in
which it is due, lane 0 in bits 31:0. It is written in that clock into the
bank of the event's parity. Lanes that did not deliver the row write whatever
is at their head and are zeroed at release by their verdict.

==========  ======================================================
phase       action
==========  ======================================================
9 to 72     rows 0 to 63 written (bank of the event)
10 to 73    copy of rows 0 to 63 on ``store_write_o``
73          verdicts and release tag loaded, read of row 0
74 to 136   rows 1 to 63 read
74 to 137   read data of rows 0 to 63 masked into the output register
75 to 138   rows 0 to 63 on ``row_ctl_o`` and ``row_towers_o``
==========  ======================================================

The pile-up density estimator reads the rows as they are written, not as
they are released. For every store write the aligner loads ``store_write_o``
with the row number and the 1,152 bits of all 36 lanes, so row ``r``, written
at phase ``9 + r``, is on the port at phase ``10 + r``, one clock after the
write. ``valid`` is set in exactly those clocks. The copy does not take the
store's write data unchanged. A lane whose FIFO head does not hold the due
row (an empty FIFO or another row at the head) gives zero in the copy, while
the store takes the stale head word of that lane as described above. Such a
lane is marked late and its verdict is not good, so the store and the copy
differ only in towers that neither the release nor the estimator uses. The
copy costs 1,159 flops. Only ``valid`` is reset, and the row number and the towers
load only in a due clock.

Row ``r`` is read at phase ``73 + r`` and leaves at ``75 + r``. The next
event writes its own row ``r`` at its phase ``9 + r``, which is phase
``90 + r`` of this event, 17 clocks after the read and 15 after the release.
One buffer with a read and a write port would therefore be enough. We keep
two one-port banks by event parity instead. The reads of an event end at
phase 136, and its bank is written next by the event after next from that
event's phase 9 (phase 171 of the first), so a bank never sees a read and a
write in one clock (``a_one_access_per_bank``). ``a_bank_reuse`` checks this
distance at elaboration.

Each bank holds 64 rows of 1,152 bits (73,728 bits). That is above the
4,096 bits of the flop limit, so with ``VY_ASAP7_MACROS`` the RAM wrapper
builds each bank from five ``fakeram7_64x256`` macros side by side, and the
64 rows fill the 64 words exactly. The last macro uses 128 of its 256 bits.

The read counter stops at row 63 and the due row register is loaded only in
a due clock, so neither ever shows row 0 again after the last row of an
event. ``read_busy_q`` marks the clocks in which the counter is live.

The tag carries the expected crossing ID, the event number (released events
since reset, from 0) and ``active_bank_i`` of phase 74, the clock before row
0, which the interface allows. All three are loaded into the output register
in that clock and held for rows 1 to 63. ``quality_o`` is loaded in the same
clock, so it comes with row 0 and holds until the next row 0. Its flags 6 to
15 are zero here and are set by the conditioner. ``link_stats_o.valid``
pulses with row 0.

Registers at the unit boundary
------------------------------

The receivers and the aligner are laid out as units of their own, and the
port budgets of the SDC bound a path between two units only where it starts
or ends at a flop. We drive every output of both units straight from a flop.

``vy_link_rx``:

=================  ===============================================================
port               flops
=================  ===============================================================
``s_tready_o``     ``ready_q``
``rx_o`` events    ``header_q``, ``header_ok_q``, ``slot_q``, ``bcid_q``,
                   ``frame_end_q``, ``length_error_q``, ``crc_error_q``,
                   ``overflow_q``
``rx_o`` head      FIFO entry 0 and its occupancy bit
=================  ===============================================================

``vy_aligner``:

===========================  ========================================================
port                         flops
===========================  ========================================================
``rx_o.take``                ``take_q`` of each lane tracker, formed a clock ahead
``rx_o.cancel``              ``cancel_q``
``rx_o.due``, ``due_row``    ``due_q``, ``due_row_q``, formed a clock ahead
``locked_o``                 ``locked_q``, from the next state
``searching_o``              ``searching_q``, from the next state
``row_ctl_o``                ``out_valid_q``, ``out_first_q``, ``out_last_q``,
                             ``out_row_q``, ``out_bcid_q``, ``out_event_num_q``,
                             ``out_bank_q``
``row_towers_o``             ``out_towers_q``
``quality_o``                ``quality_q``
``link_stats_o``             ``stats_valid_q`` and ``verdict_q`` of each lane tracker
``store_write_o``            ``store_write_valid_q``, ``store_write_row_q``,
                             ``store_write_towers_q``
===========================  ========================================================

The register block drives ``run_i``, ``resync_i``, ``lane_enable_i``,
``slot_i``, ``orbit_i`` and ``active_bank_i`` from its own flops.
``init_done_i`` is the AND of two flags in the top, so the aligner registers
it (``init_done_q``) before use, so a search that waits for ``INIT_DONE``
starts a clock later than it would without the register. The lane pins of the receivers are chip
inputs and reach the input register through the accept gate.

Popping the due row and showing the next row at the head in the next clock
form a loop, which stays inside the receiver. The aligner sends ``due`` and
``due_row`` instead of a pop, and both the receiver and the lane tracker
compare them with the head flops.

``take``, ``due`` and ``due_row`` act in the receiver in the clock they
arrive, so the aligner forms them in the clock before from its next state.
This is exact in every clock but a period start, because the start of an
event depends on ``run_i`` and ``resync_i`` in the period start clock itself.
The take for a period start therefore assumes a start whenever the next state
is ``RUN`` without a stop seen since the last period start, or ``ARMED``. When
the event does not start, ``cancel_q`` is set in the next clock and every
receiver flushes its FIFO, which holds at most row 0 of a frame taken at that
period start, and drops the rest of that frame. No event owns that period, so no verdict or
counter sees the cancelled frame. ``a_open_expected`` checks that every
period that does carry an event was assumed, so no frame is missed.

Choices left to the design
--------------------------

* The lock decision is taken in the clock with ``q`` = 402 at the lane input,
  so a failed search starts again at its own ``q`` = 403.
* A header that reaches the lane input at phase 72 or later is seen after
  the verdicts are formed, so such a lane is late whatever its header holds.
* Disabled lanes are received and aligned like the others and zeroed by their
  verdict. Their headers make no lock records.
* ``lane_enable_i`` and ``slot_i`` are sampled at phase 73 for the verdict.
  The enable is also sampled at the header for lock records and during the
  candidate loop for the counts, and the slot at the header for lock records.
* The bank of an event is taken at phase 74, the clock before its row 0.
* A frame whose header is reported at a period start is taken before the
  aligner knows whether an event starts there, and cancelled in the next
  clock if none does.

Assertions
----------

=================================  =================================================
assertion                          checks
=================================  =================================================
``a_not_ready_in_reset``           ``s_tready_o`` low while ``rst_ni`` is low
``a_lane_hold``                    AXI4-Stream valid and payload held until ready
``a_full_push_flags_overflow``     a push into a full FIFO is reported
``a_no_overflow``                  no push ever finds the FIFO full without a pop
``a_fifo_never_full``              the skew FIFO never holds 16 rows
``a_fifo_rows_bound``              the skew FIFO never holds more than 13 rows
``a_fifo_margin``                  at elaboration, the 13-row bound below the depth
``a_no_pop_empty``                 the FIFO is never popped empty
``a_release_phase``                row ``r`` leaves exactly at phase ``75 + r``
``a_release_after_start``          every started event releases row 0 79 clocks after
                                   its period start
``a_rows_consecutive``             rows 0 to 63 back to back
``a_one_stats_per_event``          one ``link_stats_o`` pulse per released event
``a_quality_stable``               ``quality_o`` stable over the rows of an event
``a_locked_until_stop``            ``locked_o`` stays high until RUN clear or RESYNC
``a_fifos_empty_at_period_start``  no row of an earlier period is left at the period start
``a_one_access_per_bank``          no read and write of one bank in one clock
``a_used_contiguous``              FIFO occupancy bits set from entry 0 up
``a_late_fifo_empty``              a late lane has an empty FIFO at its due rows
``a_take_in_period``               registered ``take`` equals that of the clock,
                                   period start aside
``a_open_expected``                every period with an event was assumed open
``a_cancel_after_no_start``        ``cancel`` only after a period start without event
``a_status_copy``, ``a_due_copy``  output flops equal the state they stand for
``a_trailer_at_verdict``           at elaboration, a trailer at phase 71 reaches the
                                   verdict at phase 73
``a_rows_before_verdict``          at elaboration, the last due row before the verdict
``a_bank_reuse``                   at elaboration, the reads of an event end before
                                   the event after next writes its bank
``a_write_row_in_range``           frame store rows 0 to 63 only
``a_store_write_after_due``        ``store_write_o.valid`` exactly one clock after each
                                   due clock
``a_store_write_row``              the copy carries the row number of that write
``a_store_write_words``            the copy carries the lane words of that write, zero
                                   for a lane without its due row at the head
=================================  =================================================

The aligner's other elaboration checks (``a_header_in_period``,
``a_budget_in_span``, ``a_span_on_time``, ``a_row0_after_skew``,
``a_verdict_phase``, ``a_release_phase_read``, ``a_release_after_rows``,
``a_release_ends_next_period``, ``a_rows_within_event``,
``a_rows_fill_row_w``) tie the phases of the package to the pipeline of the
unit, so a change of the lane budget, the on-time limits, ``FRAME_WORDS`` or
the row count that the logic cannot follow fails every simulation at time 0.

Formal proof
------------

The proof in ``formal/aligner`` checks the event timing of ``vy_aligner`` for
every sequence of ``run_i``, ``resync_i``, ``init_done_i``, lane enables and
receiver bundles, which are all free inputs. The lock search is replaced by a
stand-in whose outputs (decision, lock, ``h``, ``q``) are free in every clock,
so the result holds for any lock outcome at any time. The frame store is
replaced by a stand-in because the data is not checked. The 36 lane trackers
are the real ones, and only the receiver control properties below depend on
them.

The harness counts the clocks since the last two event starts. From these
ages it states:

* row ``r`` of an event leaves exactly at age ``79 + r``, with ``first`` and
  ``last`` on rows 0 and 63, and no row leaves at any other time, so every
  started event is released once and whole, across RUN clear and RESYNC,
* a released row leaves at ``phase_q`` = ``(79 + r) mod 81``,
* ``link_stats_o.valid`` pulses exactly with row 0,
* two event starts are at least 81 clocks apart,
* ``locked_o`` stays high until a stop takes effect at a period start,
* ``locked_o`` and ``searching_o`` follow the state,
* the tag of row 0 carries ``active_bank_i`` of the clock before it, and
  every later row of the event repeats it,
* ``due`` is set exactly at ``phase_q`` 13 to 76 of an event, with
  ``due_row`` = ``phase_q`` - 13, and is the same for every lane,
* ``take`` of lane 0 is set at every period start that starts an event and
  equals the take of the current clock at every other phase,
* ``cancel`` is set exactly in the clock after a period start whose take
  started no event,
* every read of the frame store comes at ages 77 to 140 of an event, from
  that event's bank and at row ``age - 77``,
* the bank being written is that of the latest event, and the event before
  it has the other bank.

The rows of an event are written at ages 13 to 76 and the next event writes
the other bank, so the last two properties mean that every read finds the
row that its own event wrote.

Further assertions tie the phase counter, the arrival flag, the state and
the read pipeline to the ages, which makes the properties inductive. The
``prove`` task passes by k-induction with k = 4, which is a proof for every
depth (1 s on a shared 8-core machine). The ``cover`` task reaches a cancel
(step 5), the release of row 0 (step 83) and a release during the drain
after a stop (step 86) within a depth of 90 (47 s), which shows that the
assumptions leave the properties work to do. Each task has its own time
limit (``timeout`` in the ``.sby`` file): 120 s for ``prove`` and 900 s for
``cover``. A task that reaches its limit ends as TIMEOUT and ``sby`` exits
with 8, which fails ``make formal``. ``make formal`` runs it, and so does
``sby -f aligner.sby`` in its folder. It reads internal names of
``vy_aligner`` (``event_start``, ``state_q``, ``phase_q``, ``phase_zero_q``,
``stop_request``, ``arrival_q``, ``write_bank_q``, the read registers and the
read port of the frame store) and the state of the tracker of lane 0, which
must be kept in step with them.

The proof in ``formal/link_fifo`` shows the skew FIFO bound at full size. Lane
0 has its real receiver with free ``tvalid``, ``tdata`` and ``tlast`` in every
clock, so the words may be random, frames back to back, over-long, twice in
one event or without ``tlast``. The other lanes, the control inputs and the
lock search are free as in the timing proof. The harness asserts that
``overflow`` is never raised and that the FIFO is never full, together with
invariants that tie the FIFO count, the head row and the order of the rows
in it to the phase, and the receiver's word index to the rows already
pushed. The count bound it proves is the 13 rows of *Skew FIFO bound*
(``ROWS_HELD_MAX``), which implies that the FIFO is never full. Outside the
due rows of an event the FIFO is empty, except in the clock of a
``cancel``, when it holds at most one row. The invariants compare row sums
in 32 bits, because in a 6-bit row number row 63 plus one is row 0 and the
wrapped sum admits unreachable states that break the induction.

The ``prove`` task passes by k-induction with k = 4, a proof for every
depth. The ``cover`` task reaches a cancel with a row in the FIFO at step 5
and a FIFO holding 13 rows at step 17. Its depth is 18, the least that
reaches step 17, so a change that makes either trace longer fails the task
at once instead of searching further. Both tasks give the solver the FIFO
storage as plain registers (the engine option ``--nomem``), which is how the
FIFO is built. On the same machine the prove task took 2 s and the cover
task 3 s, and their time limits are 120 s and 180 s. Besides the internal
names of the timing proof it reads ``keep_q``, ``parse_q``, ``index_q`` and
``header_q`` of the receiver, the FIFO occupancy bits and storage, and the
lane state of lane 0.

Checks
------

Lint with Verilator ``-Wall`` and slang is clean for ``vy_aligner`` and
``vy_link_rx``, with the storage in flops and with ``VY_ASAP7_MACROS``, and
the structural check of synthesis (``make elab``) finds no latch, loop or
undriven net in the whole design.

The receivers and the aligner have their own testbench in
``dv/tests/unit/aligner`` (*Veery-L1T unit verification*, section
*Aligner*). The top-level tests run them again:

* ``dv/tests/top/link``: the on-time limits on both sides of phase 0, the
  trailer deadline, missing frames, a wrong crossing ID in mid-run, frame
  errors, RUN set at every phase, the lock with jitter during the search,
  with a lane absent from the search and with late, bad-CRC and wrong-ID
  lanes, disabled lanes, ORBIT, and the lock without enabled lanes,
* ``dv/tests/top/run_control``: RESYNC and RUN clear at each release row, and
  a reset in mid-traffic,
* ``dv/tests/top/hardening``: lanes that break the protocol, during the
  search and once locked,
* ``dv/tests/top/control``: lane enables and ``SLOT`` written while locked,
  and RESYNC during a search,
* ``dv/tests/top/e2e``: latency of every event, back-to-back throughput and
  random traffic through the whole chain.

``make formal`` runs both proofs above. The synthesis figures of the
receivers and the aligner are in *Synthesis results* (``make synth``,
instances ``g_lane`` and ``u_aligner``), and their layout as units
``vy_link_rx`` and ``vy_aligner`` is in *Layout results* (``make pnr``).
