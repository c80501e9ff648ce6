Tower conditioner and hot-tower monitor
=======================================

``vy_tower_cond`` takes the aligned rows, one row of 72 towers per clock, and
returns each conditioned row exactly ``LAT_COND`` = 3 clocks later with its
``row_ctl_t`` delayed alongside. It holds the manual mask array
(``vy_tower_mask``) and the hot-tower monitor (``vy_hot_tower``). Both are
read in the clock in which a row enters, so their bits are ready one clock
later in the same stage. Nothing in the unit stalls, and the rows of an event
must arrive back to back from row 0 to row 63, which the aligner guarantees.

An event has 64 rows of 72 towers (4,608 towers). The forward rows (0 to 3
and 60 to 63) take the same path as the central rows, with the same parity,
saturation, mask, auto-mask, hot-tower and zeroed-lane rules. The row index
only selects the eta scale and the memory words of the row.

Files:

=====================  ==========================================================
file                   content
=====================  ==========================================================
``vy_tower_pkg.sv``    local widths, hot-tower entry layout
``vy_tower_cond.sv``   conditioning pipeline, event counts, ``event_o``, ``stats_o``
``vy_tower_mask.sv``   manual mask array and its table port
``vy_hot_tower.sv``    occupancy counts, auto-mask bits, clear, table port, init
``vy_spy.sv``          spy buffer, own file list ``vy_spy.f``
``vy_rho.sv``          pile-up density estimator, own file list ``vy_rho.f``
``vy_rho_sum.sv``      per-lane threshold counts and the capped sum of the good lanes
=====================  ==========================================================

Ports
-----

The port names and types are those that ``vy_l1t_top`` uses.

================  ===  =========================  ====================================================
port              dir  type                       use
================  ===  =========================  ====================================================
``settings_i``    in   ``cond_settings_t [1:0]``  both banks, each stage reads ``tag.bank`` of its row
``row_ctl_i``     in   ``row_ctl_t``              aligned row control, rows 0 to 63 back to back
``row_towers_i``  in   ``tower_row_t``            raw towers of the row
``quality_i``     in   ``quality_t``              lane bits and link flags, stable over the rows
``row_ctl_o``     out  ``row_ctl_t``              ``row_ctl_i`` delayed by 3 clocks
``row_towers_o``  out  ``ctower_row_t``           conditioned ET, saturation flag and em bit of every
                                                  tower, valid with ``row_ctl_o.valid``
``event_o``       out  ``cond_event_t``           event result, see below
``stats_o``       out  ``cond_stats_t``           per-event counts, pulses with ``event_o.valid``
``mask_req_i``    in   ``tbl_req_t``              manual mask table request
``mask_rsp_o``    out  ``tbl_rsp_t``              manual mask table response
``hot_req_i``     in   ``tbl_req_t``              hot-tower table request
``hot_rsp_o``     out  ``tbl_rsp_t``              hot-tower table response
``hot_clear_i``   in   ``logic``                  one-clock pulse, clears the hot-tower memory
``init_done_o``   out  ``logic``                  both memories cleared after reset
================  ===  =========================  ====================================================

Pipeline
--------

Row ``r`` enters in clock ``t``. The stages are:

=======  =====================================================================
clock    work
=======  =====================================================================
t        lane of every tower (phi ``p`` is lane ``p/2``), parity, eta scale
         select, em shape test, hot fire test, mask and hot-tower memory reads
t+1      manual and auto-mask bits arrive, zero, saturation and em decisions,
         10x10 scale product, hot count step
t+2      product floor and clamp to 1,022, zero-suppression compare, hot
         mask hysteresis
t+3      conditioned row on ``row_towers_o``, hot write-back, row counts
         (the common ``vy_popcount``) added to the event sums
t+4      ``event_o.valid`` and ``stats_o.valid`` after row 63
=======  =====================================================================

The conditioning rules and their order are those of the specification. A
tower that is zeroed (bad lane, parity error, manual or auto-mask) carries
ET 0, no saturation flag and no em bit.

The em bit is tested on the raw tower word in the clock the row enters, with
``EG_HAD_FRAC_MAX`` and ``EG_FG_VETO`` of the bank in the row's tag, and
registered with the row. In the next clock it is cleared together with the ET
of every zeroed tower. Saturation, the eta scale and the clamp do not touch
it, so a saturated or scaled tower keeps the result of the test. The bit adds
no clock to the unit and takes 216 flops (72 in each stage).

Event result
------------

``event_o`` pulses ``valid`` for one clock, one clock after row 63 leaves on
``row_towers_o``. Its tag, quality word and ``zs_count`` then stay unchanged
until the next pulse, so later units can sample them at any time before the
next event ends. The quality word contains the lane bits and link flags
(bits 0 to 5) of ``quality_i`` as they were during the event's rows, with
these bits added:

* bit 6 (parity) when at least one tower had a parity error,
* bit 7 (saturated) when at least one conditioned tower carries the
  saturation flag,
* bit 8 (auto_masked) when at least one tower of the event had its auto-mask
  bit set while ``HOT_ENABLE`` was set. Towers of zeroed lanes and towers with
  a parity error count here too, because their mask bit is still set.

``stats_o`` pulses in the same clock and carries the counts of the event:

====================  ===========================================================
field                 count
====================  ===========================================================
``parity_errors``     towers of good lanes with odd parity
``saturated``         conditioned towers with the saturation flag
``masks_set``         auto-mask bits written from 0 to 1 by this event's update
``masks_released``    auto-mask bits written from 1 to 0, a clear included
====================  ===========================================================

Every sum restarts at row 0, so a reset or an aborted event leaves nothing
behind in the next one.

Manual mask array
-----------------

The 4,608 mask bits sit in three RAMs of 64 words behind ``vy_ram_1r1w``
(32, 32 and 8 bits wide), each with one read and one write port. Word ``w``
of a row is its own RAM, so a software write of one word needs no
read-modify-write. The split by word also keeps every RAM within the 4,096
bits that the wrapper holds in flops (2,048, 2,048 and 512 bits), so the
rows need no further split. All three are read with the row address in the
clock in which the row enters. Rows own the read ports and software writes
own the write ports.

A write request is taken in the first clock in which the port is not busy
with the acknowledge of the one before, whether a row enters or not. The word
is written at the end of the clock in which the request is taken. A row read
in that clock gets the old word, even when it reads the row written, and
every row read later gets the new one. A write therefore lands between two
rows of the event that is entering, or between events, and never waits for
rows.

A read request needs the read port, so it is taken in the first clock in
which no row enters. The request and acknowledge engine is the common
``vy_table_port`` without its read data register, so the array answers from
the RAM output in the clock after the request is taken (``rdata`` valid with
``ack``). The conditioner registers the answer before ``mask_rsp_o``, so that
the port leaves a flop, and the acknowledge of a read or a write reaches the
register block 2 clocks after the request was taken. The register block still
holds the request in the clock of that acknowledge, so the conditioner keeps
it from the array in that clock. Rows of an event come back to back, so a
read raised while an event enters waits for the end of its rows. The longest
wait is for a read raised with row 0, which is acknowledged 66 clocks later.
In the gap between events the acknowledgement comes 2 clocks after the
request.

Table address ``row * 4 + w`` selects word ``w`` of the row, with the row in
bits 7:2, so every row from 0 to 63 is mapped. An address with word 3 or any
bit above bit 7 set reads 0 and writes nothing.
Word 2 holds phi 64 to 71 in bits 7:0, and its bits 31:8 read 0 and are not
stored.

Hot-tower monitor
-----------------

Memory
~~~~~~

Every tower has a 9-bit entry, its count in bits 7:0 and its auto-mask bit in
bit 8. A row of 72 entries (648 bits) is one RAM word. The 64 rows are split
by row parity into two one-port banks of 32 words (row ``r`` is word
``r/2`` of bank ``r mod 2``). At 20,736 bits each, the wrapper maps a bank
onto three ``fakeram7_64x256`` macros, of which words 0 to 31 are used.

A row is read in the clock it enters and written back 3 clocks later. The
row entering at that clock has the other parity, so every bank sees exactly
one access per clock. Bank 0, for example, reads rows 0, 2 and 4 in clocks
0, 2 and 4 of the event and writes them back in clocks 3, 5 and 7. A
distance of 1 is not possible because the read data arrive one clock after
the read, so 3 is the shortest odd distance.

The argument holds across events too. The row count is even, so row 63 is
odd and row 0 of the next event is even, and the parity would keep
alternating even with no clock between events. In operation 17 clocks
without a row lie between row 63 of one event and row 0 of the next, and the
write-back of row 63 ends 3 clocks into that gap.

Update
~~~~~~

For every tower of the row, with the settings of the event's bank:

#. The tower fires when its raw ET is at least ``HOT_THRESHOLD`` or its raw
   saturation bit is set. A stuck saturation bit with ET 0 therefore fires
   and is masked in time.
#. A tower of a zeroed lane or with a parity error keeps its count and mask
   bit.
#. Otherwise the count rises by ``HOT_RISE`` or falls by ``HOT_FALL``,
   saturating at 255 and 0.
#. The mask bit is set when the new count is at least ``HOT_MASK_LEVEL``,
   cleared when it is at most ``HOT_RELEASE_LEVEL``, and kept otherwise. The
   set test comes first, so a mask level at or below the release level sets
   the bit.

The mask bit read for the event is used to condition it (gated by
``HOT_ENABLE``) before the event writes its own update, so event ``k`` is
masked with the bits left by event ``k-1``. With level 128 and rise 16, a
tower that fires from event 0 on reaches 128 in the update of event 7 and is
zeroed from event 8 on.

With ``HOT_ENABLE`` clear, the write-back is skipped and no tower is
auto-masked, so counts and mask bits hold.

Clear
~~~~~

A ``hot_clear_i`` pulse arms a clear for the next event whose row 0 enters
in a later clock. A pulse in the same clock as row 0 therefore applies to the
following event. That event is conditioned with the old mask bits and writes
zero to every count and mask bit of every row, whatever the lane verdicts,
parity and ``HOT_ENABLE``. Bits that were set and are cleared this way count
in ``masks_released``. Until the next event arrives the memory keeps the old
content, and software reads see it. The clear of an event is latched with its
row 0 and held for its 64 rows, so wherever the pulse falls (during the rows
or in the gap between events) an event clears either every row or none.

Software reads
~~~~~~~~~~~~~~

The table address is ``row * 128 + phi``, and ``rdata`` returns the entry
with the mask bit in bit 8 and the count in bits 7:0. Both banks are busy on
every clock from row 0 of an event to the write-back of row 63, so a read is
taken only when no row is in the monitor pipeline (the gap between events).
The read then takes two clocks: the RAM read, then the entry select into the
read data register of ``vy_table_port``, which holds the request until the
acknowledge as in the mask array. A read raised in the gap is acknowledged 2
clocks later. A read raised with row 0 of an event waits for the 64 rows and
the 3-clock write-back and is acknowledged 69 clocks after it was raised. This
is the longest wait, because events are 81 clocks apart and the gap is longer
than the read.

Of the 17 clocks between row 63 of one event and row 0 of the next, the
first 3 drain the pipeline and the other 14 take reads. A read taken in the
last of them is still answered correctly, because the RAM output holds its
word through the clock in which row 0 of the next event is read.

Every row from 0 to 63 is mapped. Addresses with phi above 71 or bit 13 set
read 0. The memory is read-only from software, so a write request is
acknowledged without effect.

Reset and initialization
------------------------

After reset both memories are cleared: the hot-tower banks in 32 clocks
(both banks in parallel) and the manual mask array in 64 clocks.
``init_done_o`` is registered and rises in the clock after both are done,
65 clocks after reset release. No row and no table request may arrive before
it. The aligner does not start before ``INIT_DONE`` and the register block
holds table requests until then, and assertions check both.

Each table, the spy buffer included, is cleared by its own ``vy_init_sweep``
from the common files. It walks the addresses from 0 in the clocks after
reset release and raises its done flag in the clock after the write of the
last entry, so the table is free from the first clock in which the flag is
high. The address and the flag are reset, and the walk stops at the flag.
The sweep has no default depth, so every user gives the number of words of
its own table.

Control state is reset: the row control of every stage, the clear request,
the auto-mask flags of stages 2 and 3, the event sums, the quality register,
the answer register of the mask port, ``init_done_o``, ``event_o`` and
``stats_o``. In the hot-tower monitor this includes the row
index, bank and clear flag of every stage, the fire and hold bits and the old
mask bits, because they steer the count step, the hysteresis and the
write-back. The counts, the write-back data and the other datapath registers
are loaded only with a valid row and carry no reset.

Spy buffer
----------

``vy_spy`` stores one released event for software: the 64 rows of raw tower
words as the aligner releases them, the 36 lane verdicts and the event tag.
It sits beside the conditioner on the aligner's row stream and has no effect
on it. The rows go into one one-port RAM of 64 words of 1,152 bits behind
``vy_ram_1p`` (five ``fakeram7_64x256`` macros in the macro build, every word
used). The verdicts and the tag are held in flops.

==================  ===  ================  ==============================================
port                dir  type              use
==================  ===  ================  ==============================================
``row_ctl_i``       in   ``row_ctl_t``     released row control
``row_towers_i``    in   ``tower_row_t``   released tower words, bad lanes already zero
``link_stats_i``    in   ``link_stats_t``  lane verdicts, valid with row 0
``arm_i``           in   ``logic``         one-clock ``ARM`` pulse
``match_bcid_i``    in   ``logic``         ``MODE``, capture by crossing ID
``bcid_i``          in   ``bcid_t``        ``SPY_BCID``
``spy_req_i``       in   ``tbl_req_t``     word read, writes are acknowledged and ignored
``spy_rsp_o``       out  ``tbl_rsp_t``     read response
``armed_o``         out  ``logic``         ``ARMED``
``captured_o``      out  ``logic``         ``CAPTURED``
``captured_tag_o``  out  ``event_tag_t``   tag of the captured event
==================  ===  ================  ==============================================

Capture
~~~~~~~

An ``arm_i`` pulse sets ``armed_o``, clears ``captured_o`` and stops a
capture in progress. The armed flag is tested as registered, so an arming in
the clock of row 0, or later during the rows, waits for the next event. At
row 0 of an event, an armed buffer starts the capture when ``MODE`` is clear
or the event's crossing ID equals ``SPY_BCID``. It then stores the verdicts
and the tag at once and writes row ``r`` to RAM word ``r`` as it arrives. In
the clock after row 63 is written, ``armed_o`` clears and ``captured_o``
sets. ``captured_tag_o`` and the tag word change at row 0 of a capture, so
they are only meaningful once ``captured_o`` is set. A non-matching event
leaves the buffer armed.

Reads
~~~~~

A read takes the RAM in any clock in which no captured row is written, and
the response follows two clocks later (RAM read, then word select into the
read data register of ``vy_table_port``). Outside a capture the
acknowledgement comes 2 clocks after the request. A request raised with row
0 of a captured event waits for the 64 rows and is acknowledged 66 clocks
after it was raised. In the 17 clocks between events every clock takes a
read.

The read-out address is the 13-bit ``SPY_ADDR``. With bit 12 clear it
selects the RAM, with the row in bits 11:6 and the word in bits 5:0, so row
``r`` word ``w`` is at ``64 * r + w``. Words 36 to 63 of a row read zero and
leave the RAM alone. With bit 12 set, addresses 4,096 to 4,099 return the
verdict words and 4,100 the tag word, both from flops, and every other
address reads zero. Bit 13 of the table address, which the register block
never sets, also reads zero.

After reset the RAM is cleared in 64 clocks, so the buffer reads zero before
the first capture. A read raised during the clear waits for its end, which is
within the one-event bound on read waits. ``armed_o``, ``captured_o``, the
verdicts and the tag are zero after reset. No row can arrive during the
clear because the aligner waits for ``INIT_DONE``. Assertions check that the
RAM sees one access per clock, that ``link_stats_i.valid`` comes with row 0,
that captured rows are consecutive and end with row 63, and that
``captured_o`` rises and ``armed_o`` falls only at the end of a capture.

Pile-up density estimator
-------------------------

``vy_rho`` measures ``RHO`` of every event on the raw rows as the aligner
writes them into its frame store, so the value is ready at phase 82, before
the conditioned rows reach the jet finder and the clusters. It does not see
the released rows at all. It reads only the control word of row 0 of the
release, for the event tag, the bank and the moment at which the verdicts are
known.

==================  ===  ========================  ==================================================
port                dir  type                      use
==================  ===  ========================  ==================================================
``settings_i``      in   ``rho_settings_t [1:0]``  ``RHO_CAP`` of both banks, the tag of row 0 picks one
``store_write_i``   in   ``store_write_t``         registered copy of each frame store write
``row_ctl_i``       in   ``row_ctl_t``             release stream, only ``valid``, ``first`` and the tag
``link_stats_i``    in   ``link_stats_t``          lane verdicts, valid with row 0 of the release
``rho_o``           out  ``rho_t``                 ``valid`` one clock at phase 82, other fields held
==================  ===  ========================  ==================================================

Store write copy
~~~~~~~~~~~~~~~~

The aligner writes row ``r`` at phase ``9 + r`` and drives ``store_write_o``
from flops in the clock after, with the row number and all 72 towers. The
copy holds zero for every lane whose due row is not at its FIFO head. The
frame store itself takes the stale head word of such a lane, which is
harmless there because such a lane is marked late, so its verdict is not
good and the release zeroes it. A good lane has its word at every due row, so the copy and
the store agree on every tower that the estimator counts. The copy costs
1,159 flops in the aligner, and ``a_store_write_after_due``,
``a_store_write_row`` and ``a_store_write_words`` tie it to the write.

Counts
~~~~~~

Each tower word becomes its ``e`` in the clock it arrives: 0 for odd parity,
1,023 for the saturation bit, the ET field otherwise. ``vy_rho_sum`` then
keeps ``c_t`` for every lane and threshold ``t`` of 1 to 16. A row adds to
each count the number of the lane's two towers with ``e >= t`` when the row
is one of rows 4 to 59. Row 0 loads every count with zero, so nothing of an
earlier event, a reset or an event that never reached its release is left.
Only thresholds up to 16 are compared, so every ``e`` of 16 or more counts
alike, and each compare needs only the low four bits of ``e`` and the OR of
the upper six.

The counts are 4,032 flops (36 lanes, 16 thresholds, 7 bits) without reset.
They are written in the row clocks and read in one clock after the release,
and the next event's row 0 arrives 15 clocks after that read.

Sum and reciprocal
~~~~~~~~~~~~~~~~~~

At row 0 of the release (phase 75) the unit takes the tag, one good bit per
lane (verdict good) and ``RHO_CAP`` of the tag's bank. ``vy_rho_sum`` drops
the counts of the lanes that are not good, adds the rest per threshold into
``C_t`` and forms

    RHO_SUM = (C_1 + ... + C_cap) - cap * C_(cap+1)

with every ``C_t`` above the cap masked to zero in the first sum.
``G`` is the common ``vy_popcount`` of the good bits. ``R(G)`` comes from a
64-entry constant table built from ``rho_recip()`` of the package, with
entries 37 to 63 zero and never read. The product ``RHO_SUM * R(G)`` is
split into three 16x10 partial products on the 10-bit thirds of ``R``, which
are added in the next clock, and bits 39:24 of the total are ``RHO``.
Because ``RHO_SUM`` is at most ``1,680 * G``, the bits above 39 are always
zero, which ``a_product_fits`` checks.

Pipeline
~~~~~~~~

=======  ==========================================================  ================================
phase    work                                                        widest carry chain
=======  ==========================================================  ================================
10 + r   copy of row ``r`` arrives, ``e``, 16 compares per tower,    7-bit count add
         count update (counted rows 4 to 59 at phases 14 to 69)
75       release of row 0: tag, good bits and cap captured           none
76       ``vy_rho_sum`` stage 1: good lanes masked, 36 counts per    none (carry-save, 8 levels)
         threshold reduced to a sum and a carry row, ``G`` counted
77       stage 2: ``C_t`` for the 16 thresholds, ``R(G)`` looked up   12-bit add
78       stage 3: ``C_1`` to ``C_cap`` summed, ``C_(cap+1)`` picked   16-bit add, 12x4 product
         and multiplied by the cap
79       stage 4: ``RHO_SUM``                                        16-bit subtract
80       three 16x10 partial products                                26-bit product adds
81       partial products added, bits 39:24 kept                     30-bit add above bit 10
82       ``rho_o.valid``
=======  ==========================================================  ================================

``SUM_LATENCY`` of ``vy_rho_sum`` is 4 (start at phase 76, sum at 80). The
tag and ``G`` are held in the capture registers and drive ``rho_o`` directly,
because the next capture comes 81 clocks later.

Synthesized alone with ``tools/synth.tcl`` (top ``vy_rho``), the estimator
has 4,807 registers and 35,234 cells in 4,777 um², with a worst ideal-clock
setup slack of +314 ps. That path runs from the row number of
``store_write_i`` through the counted-row decode into the count enables,
with the third of the period that the constraints leave to the neighbour.
The 16x10 products have +451 ps. A first version with two 16x15 partial
products missed by 16 ps once synthesis traded their slack for area, which
is why the product is split in three.

Storage
~~~~~~~

=======================  =====  ===========================================
register                 flops  content
=======================  =====  ===========================================
counts                   4,032  ``c_t``, 36 lanes x 16 thresholds x 7 bits
stage 1                  384    sum and carry rows, 16 x 2 x 12 bits
stage 2                  192    ``C_t``, 16 x 12 bits
stage 3 and 4            48     capped sum, part above the cap, ``RHO_SUM``
capture                  70     tag, good bits, cap, start
``G`` and ``R(G)``       36     held until the next event
partial products         78     3 x 26 bits
``RHO``                  16
=======================  =====  ===========================================

Control state (the valid bit of every stage) is reset. The counts and the
datapath registers are loaded only with a row or a valid stage and carry no
reset.

Protocol of ``vy_rho_sum``
~~~~~~~~~~~~~~~~~~~~~~~~~~

The submodule is parameterized (lanes, towers per lane, counted rows,
thresholds, widths) so that a proof can run it at a reduced size. It assumes
that the rows of an event arrive in ascending order from row 0, at most one
per clock and each once, and that ``start_i`` comes after the last counted
row with ``good_i`` and ``cap_i`` (below ``THRESHOLDS``). The counts are read
only in the ``start_i`` clock, so the next row 0 may come from the clock
after it. The first ``start_i`` after reset must follow a row 0.

Assertions
~~~~~~~~~~

=================================  ==============================================================
assertion                          checks
=================================  ==============================================================
``a_rho_at_phase``                 ``rho_o.valid`` exactly 7 clocks after row 0 of the release
``a_rho_after_release``            no ``rho_o.valid`` at any other time
``a_rho_tag``                      ``rho_o.tag`` is the tag of that release
``a_stats_with_release``           ``link_stats_i.valid`` comes with row 0 of the release
``a_sum_latency``                  ``vy_rho_sum`` answers ``SUM_LATENCY`` clocks after its start
``a_store_rows_back_to_back``      store rows after row 0 follow each other in consecutive clocks
``a_store_rows_in_order``          each store row is the one before plus one
``a_no_row_before_sum``            no store write from the release until the sum is formed
``a_rows_ascending``               in ``vy_rho_sum``, rows after row 0 only rise
``a_count_bound``                  no count above 112 once a row 0 has come
``a_count_order``                  ``c_t`` never below ``c_(t+1)`` in a lane
``a_prefix_covers_above``          the capped sum is never below the part above the cap
``a_sum_bound``                    ``RHO_SUM`` at most 60,480
``a_good_count_in_range``          ``G`` at most 36
``a_product_fits``                 the product has no bit above bit 39
``a_rho_bound``                    ``RHO`` at most 15.0
``a_rho_zero_without_lanes``       ``RHO`` is 0 when ``G`` is 0
``a_latency_budget``               at elaboration, capture, ``SUM_LATENCY`` and the two product
                                   stages add up to phase 82
``a_recip_ends``                   at elaboration, ``R(1)`` and ``R(36)`` as specified
``a_next_row0_after_rho``          at elaboration, the next row 0 comes after the sum is formed
=================================  ==============================================================

Cover points show an event without a good lane, one with every lane good, a
non-zero ``RHO``, caps of 0 and 15 and a lane whose 112 towers all reach 16.

Assertions
----------

==============================  ================================================================
assertion                       checks
==============================  ================================================================
``a_valid_latency``             ``row_ctl_o.valid`` is ``row_ctl_i.valid`` of 3 clocks before
``a_ctl_latency``               the whole ``row_ctl_o`` is ``row_ctl_i`` of 3 clocks before
``a_em_clear_when_zeroed``      no zeroed tower keeps its em bit
``a_rows_in_order``             input rows are consecutive, first is row 0, last is row 63
``a_counts_hold_event``         the 13-bit event counts hold all 4,608 towers
``a_quality_stable``            ``quality_i`` does not change within an event
``a_event_held``                ``event_o`` content changes only with its valid pulse
``a_one_access_per_bank``       at most one of init, row read, write-back, software read per bank
``a_write_back_delay``          every write-back is exactly 3 clocks after its row's read
``a_count_rises/falls/held``    a step never wraps the count, held towers keep it
``a_mask_sets_at_level``        a mask bit is set only at or above the mask level
``a_mask_releases_at_level``    a mask bit is cleared only at or below the release level
``a_mask_held_by_hold``         zeroed-lane and parity-error towers keep their mask bit
``a_request_held``              table requests stay stable until acknowledged
``a_ack_one_clock``             acknowledgements last one clock and only answer a request
``a_ack_after_read/issue``      an acknowledge comes 2 clocks (1 in the mask array) after its
                                request was taken
``a_mask_one_access``           the mask array sees no request in the clock of the registered
                                acknowledge
``a_table_after_init``          no mask or hot-tower request before ``init_done_o``
``a_read_port_one_user``        a software mask read never takes a clock in which a row enters
``a_rows_see_writes_in_order``  each row's mask bits equal a reference copy that takes every
                                write at the end of its clock (old bits in the write's own
                                clock, new bits in every later row)
``a_addr_steps``                the sweep address moves only by one
``a_done_after_last``           the done flag rises only after the last entry
``a_done_held``                 the done flag stays high until reset
``a_capture_ends_at_last_row``  a spy capture ends with row 63
==============================  ================================================================

Cover points
------------

Besides the em, hot-tower and capture points, four cover points show that a
forward-row tower (rows 0 to 3 or 60 to 63) has met each rule that zeroes or
flags a tower: ``c_forward_auto_masked`` (auto-mask bit applied in stage 1),
``c_forward_parity_error`` (odd parity on a good lane),
``c_forward_saturated`` (saturation flag on the conditioned row) and
``c_forward_zeroed_lane`` (a forward row of an event with a zeroed lane). The
spy buffer adds ``c_capture_last_row_read``, a software read of a word of row
63 from a completed capture.

Checks
------

Verilator ``-Wall`` and slang report no warnings on ``vy_tower.f`` (top
``vy_tower_cond``) and on ``vy_spy.f`` (top ``vy_spy``), in the flop build and
with the ASAP7 macro models. The structural check of synthesis (``make elab``)
finds no latch, loop, or undriven or multiply driven net in the whole design.

The synthesis figures of both units are in *Synthesis results*
(``make synth``, instances ``u_tower_cond`` and ``u_spy``), and their layout
is in *Layout results* (``make pnr``).

The unit tests in ``dv/tests/unit/tower_cond`` test the conditioner and the
monitor (random events, the em bit at the hadronic-fraction limit and with
the fine-grain veto on and off, a corrupt lane inside the hot-tower window, a
stuck saturation bit, ``HOT_ENABLE`` clear and the clear request, and a reset in
mid-traffic). The spy buffer has no unit test. The top-level tests in
``dv/tests/top/spy`` test it, and so do the spy reads of
``dv/tests/top/control`` and ``dv/tests/top/hardening``.
