Register block and record output
================================

The register block (``vy_ctrl``) holds the APB4 slave, the live control
registers, the staging copy of the settings with its two banks, and the
counters. The record output (``vy_jet_out``) assembles one 60-word record per
event and sends it on the jet stream. Both run on ``clk_i`` and reset
asynchronously on ``rst_ni``. The register map and the outcome of every
collision seen at the ports are in *Veery-L1T interface*.

Register block
--------------

========================  =========================================================
module                    content
========================  =========================================================
``vy_ctrl``               control, status and spy registers, pulses, wiring
``vy_ctrl_apb``           APB state machine, address decode, table requests
``vy_ctrl_stage``         staging words, two banks, unit settings ports, commit, bucket depth check
``vy_ctrl_counters``      statistics input registers, saturating counters
========================  =========================================================

APB sequencing
~~~~~~~~~~~~~~

We take a transfer in its setup phase and walk it through a short state
machine, one transfer at a time as APB allows. An access phase met in
``APB_IDLE`` is taken as well, because the reset synchronizer hides the setup
phase of an access that starts in the first clock after ``rst_ni`` rises.
The states are:

* ``APB_DECODE`` registers the region, word index, mapped and read-only flags
  and the table address from the captured address.
* ``APB_EXEC`` answers an error at once, raises a table request once
  ``INIT_DONE`` is set (a ``SPY_DATA`` read at once, because
  ``INIT_DONE`` does not cover the spy buffer), performs a register write
  unless a commit is pending, or strobes the read of the addressed region.
* ``APB_READ`` selects among the registered words of the three register
  regions.
* ``APB_TABLE`` holds the table request until the unit acknowledges it. A
  ``SPY_DATA`` read takes the same path to the spy buffer, with ``SPY_ADDR``
  as the table address. The acknowledge sets a registered advance pulse, so
  ``SPY_ADDR`` steps in the clock of ``pready_o`` and the acknowledge does
  not feed the increment.
* ``APB_DONE`` drives ``pready_o`` for one clock.

The read multiplexers are split across ``APB_EXEC`` and ``APB_READ``. At the
read strobe the staging copy registers one word from each group of 64 that
holds settings, and the counters one word from each counter group (lane
errors, item fired, item accepted, the rest). In ``APB_READ`` the still stable
index picks the group and the region, and ``prdata`` is registered. The
staging space of 1,024 words is 16 groups. The 9 groups from 0x1000 to 0x18FF
each have a read register behind a 64-to-1 select, and the 7 groups above have
none and give constant zero to the 16-to-1 pick. Their words are unmapped in
the decode, so an access to them ends in an error in any case. A write
completes with 2 wait states and a read with 3.

The write flag, address and data of a table request are registers shared by
every table port (``req_write_q``, ``req_addr_q``, ``req_wdata_q``), and each
port has its own request flop in ``table_req_q``, set from the decoded region
when the request is raised. The ``tbl_req_t`` of each port is put together
from these, so every bit of a request leaves a register and no flop holds a
constant. The request flop is dropped in the clock after the acknowledge, so
a unit never sees one access twice.

The answers come from registers as well. The conditioner registers the
answer of the mask array, the hot-tower monitor and the spy buffer answer
from the read data register of the common ``vy_table_port``, and the LUT and
the isolation tables from their own response registers. A path between the
register block and a table unit therefore starts and ends at a flop. Of the
chip outputs of the register block only ``pready_o`` and ``pslverr_o`` are
decoded from the state register, and ``prdata_o`` leaves its own register.

Address decode
~~~~~~~~~~~~~~

``APB_DECODE`` compares the captured address with the region bounds of
``vy_reg_pkg`` and takes the table address from fixed bit fields:

==============  ====================  ==========================  ===============================
region          addresses             table address               unmapped inside the region
==============  ====================  ==========================  ===============================
mask window     0x2000 to 0x23FF      row (9:4), word (3:2)       word 3 of every row
LUT window      0x4000 to 0x4FFF      address bits 11:2           none
isolation       0x5000 to 0x57FF      kind, eta bin, ET bin       none
hot-tower       0x8000 to 0xFFFF      row (14:9), phi (8:2)       phi 72 to 127 of every row
==============  ====================  ==========================  ===============================

The 64 rows fill the 6-bit row fields, so the mask window ends at 0x23FF and
the hot-tower window takes the whole upper half of the address space. Its
end, ``HOT_WINDOW_END``, is 0x10000 and needs 17 bits, so the address is
extended by one bit for that compare. The row fields are also compared with
``N_ROWS`` one bit wider (``row_mapped``), because ``N_ROWS`` cut to 6 bits
would be 0 and would unmap every row. With 64 rows both compares are
constant and synthesis removes them, and the region bounds alone limit the
rows.

The e/γ and tau isolation windows (0x5000 and 0x5400) form one region with
one table port, ``iso_req_o`` and ``iso_rsp_i``. The decode puts the ET bin in
table address bits 3:0, the eta bin in 7:4 and the kind in bit 8 (1 for tau,
from a compare with the tau window base), so the port serves both tables as
the LUT port serves the multiplier and offset words. The region adds one
range compare to the decode stage and one input to the acknowledge
multiplexer. The isolation tables acknowledge in the clock after they first
see the request, whatever the rows are doing, so an access to them waits less
than a LUT access, which first needs a clock without a candidate row to read
the LUT word and, for a write, the clock after it free as well to write the
word back.

Staging words and banks
~~~~~~~~~~~~~~~~~~~~~~~

The staging copy is held as an array of 1,024 words indexed by address (0x1000
to 0x1FFF), and ``vy_reg_pkg`` packs and unpacks ``settings_t`` to and from it
(``stage_from_settings`` and ``settings_from_stage``). The reset values and
the implemented bits of every word are constants built from
``settings_default()`` and from an all-ones ``settings_t``, so the register
layout is written once. Only words with implemented bits get flops, and their
outputs are masked with the implemented bits, so unused bits have no load and
are removed in synthesis. 486 words are implemented, the last at 0x18DC, and
the staging copy is 7,471 flops, the width of ``settings_t``.

Each bank is a ``settings_t`` register of 7,471 flops that loads the unpacked
staging copy when it is the copy target. Together the register block holds
22,413 settings flops. Version 1.1 added 968 bits to each copy: the
seed thresholds, the ``em`` settings, ``ITEM_CLUSTER`` of every item and the
16 candidate conditions. Version 1.2 adds 140: the 8 new rows of
``ETA_SCALE`` and ``CALIB_BIN`` (112), ``SEED_ROW_MIN`` and ``SEED_ROW_MAX``
(12, reset 0 and 63) and the seventh bit of the 16 ``WIN_DETA`` fields.
The two seed-row words need nothing of their own in this block, because the
package places them in the staging layout and in ``finder_settings_t``.
Version 1.3 adds 980: ``ITEM_TOPO`` of every item (512), the four trijet
windows (284) and the four jet-MHT conditions (184), all in 0x1800 to
0x18DC. They too come from the package, and only the read groups and the
trijet port are new here.

Settings ports
~~~~~~~~~~~~~~

Every unit that reads settings takes its own struct of both banks from its
own port of the register block, and no other bank field. Each port is
formed by the view function of ``vy_pkg`` for that unit (``cond_settings()``
and so on) straight from the bank registers, so every bit comes from a flop
with no logic between. The struct fields keep the names of ``settings_t``,
so a unit reads ``settings_i[bank].field`` as before. The widths below are
taken from the package by the testbench's package parser
(``dv/tests/top/vytb/svpack.py``), for both banks.

=======================  =============================  ==================  ======
port                     struct                         unit                bits
=======================  =============================  ==================  ======
``cond_settings_o``      ``cond_settings_t [1:0]``      ``vy_tower_cond``   1,394
``finder_settings_o``    ``finder_settings_t [1:0]``    ``vy_jet_finder``   44
``calib_settings_o``     ``calib_settings_t [1:0]``     ``vy_jet_calib``    512
``cluster_settings_o``   ``cluster_settings_t [1:0]``   ``vy_cluster``      552
``sums_settings_o``      ``sums_settings_t [1:0]``      ``vy_energy_sums``  544
``mass_settings_o``      ``mass_settings_t [1:0]``      ``vy_pair_mass``    992
``trijet_settings_o``    ``trijet_settings_t [1:0]``    ``vy_trijet``       568
``menu_settings_o``      ``menu_settings_t [1:0]``      ``vy_menu``         8,016
``throttle_settings_o``  ``throttle_settings_t [1:0]``  ``vy_throttle``     2,832
total                                                                       15,454
=======================  =============================  ==================  ======

The finder port carries the seed threshold and the seed-row range of each
bank. The total is above the 14,942 bits of both banks because the calibration and
the candidate unit each take ``calib_bin``. The conditioner passes the
``hot`` field of both banks (``hot_settings_t [1:0]``, 86 bits) on to the
hot-tower monitor.

Commit
~~~~~~

We count the events in flight per bank with a 2-bit counter. The count rises
when ``release_ctl_i`` shows row 0 of an event naming that bank and falls at
the decision of an event naming it. At most two events are in flight, so the
count never reaches 3 and needs neither saturation nor wrap. Assertions check
that bound and that no count underflows, and a formal proof shows it (see
*Counter proofs*).

A ``COMMIT`` write sets ``pending``. The copy is decided in a clock in which
``pending`` is set, the inactive bank has no event in flight and no event
starts its release on it, and is made in the next clock from the registered
decision (``copy_q``), so the load enable of the 7,471 bank flops starts at a
flop. In the copy clock the inactive bank loads the staging copy,
``active_bank`` toggles and ``pending`` clears. The aligner registers
``active_bank_o`` in the clock before row 0 and puts it into the tag, so an
event released in the copy clock or the clock after it keeps the old bank,
and no event can start on the target in the copy clock. Assertions check that every event starts with the active bank of
its row 0 clock or the clock before, and that the copy never meets an event
on its target.

The copy falls in the clock in which an event starts its release when the
``COMMIT`` write completes (``pready_o``) in the clock before row 0 leaves the
aligner, with the inactive bank free. That event keeps the old bank. The
cover point ``c_copy_at_release_start`` marks the case, and the covers of
``spy_addr.sby`` and ``inflight.sby`` reach it. While events follow each
other every 81 clocks, a copy that waited for a decision cannot land there,
because it comes 2 clocks after that decision and so 27 clocks after a
release start.

While ``pending`` is set, ``vy_ctrl_apb`` holds a staging write or a
``COMMIT`` write in ``APB_EXEC``, so the staging copy never changes under a
pending commit and a staging write never meets the copy.

Bucket depth check
~~~~~~~~~~~~~~~~~~

``CFG_ERROR`` is computed for both banks side by side over three register
stages, and the active bank selects one result at the output, so the bank
select is not in front of the adders. The first stage forms
``COST_PER_TOWER * N_TOWERS`` as the sum of two shifted copies, because
4,608 is 2^12 + 2^9. The shifts are derived from ``N_TOWERS``, and an
initial check fails the elaboration for a tower count with more than two
bits set. The second stage adds ``COST_BASE``, and the third compares
``DEPTH + 1`` with ``max_cost + CREDIT`` for all 33 buckets in parallel at
25 bits, which avoids the ``- 1`` going negative. The largest cost,
65,535 + 255 * 4,608 = 1,240,575, fits the 21 bits of ``COST_W``. Each stage
holds one add of at most 25 bits. ``CFG_ERROR`` shows the new bank's check
from the fourth clock after the copy clock, as in version 1.1.

Counters
~~~~~~~~

All statistics inputs (``link_stats_i``, ``cond_stats_i``, the decision and
``dropped_i``) pass one register before the counters, so a counter update is
one add from a flop. Lane counters are 16 bits (180 of them), the rest 32 bits.
The widths are parameters of ``vy_ctrl`` and ``vy_ctrl_counters``
(``LANE_COUNT_W``, ``EVENT_COUNT_W``, and ``STEP_W`` for the carry chunk) with
these values as defaults, so that the proofs can run them small.
The clear pulse is registered from the ``COUNTER_CLEAR`` write and has priority
over every increment in its clock.

Every counter takes its next value from the common saturating adder
``vy_sat_add``. The amount (1 for the increments, the 13-bit count for the
tower counters) is added to the low part of the counter, which is the low byte
for an increment and the low half for a tower counter. The bits above take
that carry byte by byte, each byte taking the AND of the bytes below as its
carry in, and the counter saturates on the carry out of the top byte. Written
as a plain ``+ 1``, an area-driven synthesis built a single ripple chain of 32
gates that missed the clock by 340 ps.

Every counter that steps by one per event (decided, accepted, dropped, the
four veto causes, and fired and accepted per item) is one entry of a single
array with one adder and one hit bit each. The named counters are slices of
that array.

The lane counters are read through a view padded to 64 lanes by 8 kinds, so a
read index never runs past the array.

Under assertions every counter is compared, one clock later, with a plain
saturating count of its statistic (``a_lane_count``, ``a_tower_count``,
``a_veto_count``, ``a_fired_count``, ``a_item_accepted_count``,
``a_decided_count``, ``a_accepted_count``, ``a_dropped_count``), which also
states that the clear wins over a count in its clock. ``SPY_ADDR`` (13 bits)
advances by one after each ``SPY_DATA`` read and wraps from 8,191 to 0
(``a_spy_addr_advance``, ``a_spy_addr_held``).

Initialization
~~~~~~~~~~~~~~

The conditioner and the calibration unit each give a registered flag when
their tables are initialized (``cond_init_done_i``, ``calib_init_done_i``).
The register block registers the AND of the two (``init_done_q``), and that
flop drives ``STATUS.INIT_DONE``, the wait of table accesses and
``init_done_o``, which the top takes to the aligner. The path between units
therefore starts and ends at a register. ``INIT_DONE`` rises in the clock
after the later of the two flags. Neither flag falls outside reset, so
``INIT_DONE`` stays set until the next reset.

Counter proofs
~~~~~~~~~~~~~~

A counter of the product cannot be brought to its limit in simulation, so the
limits are shown by proofs in ``formal/counters``, run by ``make formal``.
Each harness states its properties as immediate assertions, the form the proof
tools read, and the same properties stand as concurrent assertions in the RTL.

===================  ======================================  ============================  ==========================
proof                design and size                         property                      result
===================  ======================================  ============================  ==========================
``counters.sby``     ``vy_ctrl_counters`` with lane          every counter equals the      k-induction, k = 2, pass;
                     counters of 4 bits, the others of       plain saturating count of     cover reaches each kind
                     6 bits, carry chunks of 2 bits          its statistic one clock       at its limit with a count
                                                             later, clear first            (steps 3 to 65)
``spy_addr.sby``     ``vy_ctrl`` at full size, counters      ``SPY_ADDR`` steps by one     k-induction, k = 2, pass;
                     of 2 bits                               after a read, wraps from      cover reaches the wrap
                                                             8,191 to 0, else holds; no    (step 10) and a copy in a
                                                             register read in the first    release start clock
                                                             clock after reset             (step 5)
``inflight.sby``     ``vy_ctrl_stage`` at full size,         the count per bank equals     k-induction, k = 3, pass;
                     releases at least 81 clocks apart,      the events in flight, never   cover reaches two events
                     each decided 106 clocks later           above 2 in all, never 3       in flight (step 83) and a
                                                                                           copy in a release start
                                                                                           clock (step 3)
``sat_add.sby``      ``vy_sat_add`` at the product widths    the result equals the plain   k-induction, k = 1, pass;
                     (16-bit and 32-bit increments, 32 bits  saturating sum for every      cover reaches saturation
                     plus 13 bits) and at the widths of      count and amount              and a carry out of the
                     ``counters.sby``                                                      low part in every case
===================  ======================================  ============================  ==========================

A proof by k-induction holds for every depth. Every configuration has a
cover task, and every task has its own time limit (the ``timeout`` option of
each ``.sby`` file). A task that runs out of time ends with a non-zero exit,
so ``make formal`` fails it like an undecided proof.

==================  ============  ============  ==============================
configuration       prove limit   cover limit   run time (prove, cover)
==================  ============  ============  ==============================
``counters.sby``    900 s         600 s         191 s, 74 s
``spy_addr.sby``    300 s         300 s         19 s, 26 s
``inflight.sby``    300 s         1,200 s       8 s, 187 s
``sat_add.sby``     60 s          60 s          1 s, 1 s
==================  ============  ============  ==============================

The run times are from one ``make formal-config-NAME`` run of each on a
machine with two cores, shared with one other job. The two tasks of a
configuration run side by side. The adder proof is combinational.

The counter proof runs at small widths, and ``sat_add.sby`` proves the adder
that every counter uses at the product widths, so together they cover the
counters of the product. At 6 bits the 13-bit tower amount is wider than the
low half, and the adder then takes one add over the whole counter, so the
split form of the tower counters is proved only by the adder proof. At the
product widths the concurrent assertions also compare every counter with its
reference in every simulation, below the limit.
The in-flight proof takes the event timing of the specification as an
assumption: a release at least 81 clocks after the one before, with the
active bank of its row 0 clock or the clock before, and its decision 106
clocks after it with the same bank. Under it the copy of a commit also never
meets a bank with an event in flight.

Record output
-------------

======================  =================================================================
module                  content
======================  =================================================================
``vy_jet_out``          captures, record words, two record slots, output queue
``vy_jet_out_rho``      ``RHO`` and ``G`` of the two newest events by event-number parity
======================  =================================================================

``vy_jet_out`` captures the jet list at ``list_valid_i``, the sums at
``sums_valid_i``, the masses at ``masses_valid_i``, the trijet window counts
at ``trijets_valid_i``, the largest trijet code at ``trijet_max_valid_i`` and
the tag and quality word of ``cond_event_i`` at its valid pulse. At the
decision it registers the decision fields and the quality word. A quality word
whose tag differs from the decision's is replaced by zero, and an assertion
flags it. The next event's list arrives 81 clocks after this one's, long after
the decision, so one capture register per field is enough.

The 60 words are formed from the capture registers, which is wiring only.
The candidate lists and found counts are captured at ``eg_valid_i`` and
``tau_valid_i``. In the clock after the decision the record takes the free
slot of a two-slot buffer, if there is one, and writes its word 0, then words
47 to 59 (the candidate words and the trijet word), then words 1 to 46, one
per clock. Each slot is a ``vy_ram_1p`` of 60 words of 64 bits, which the
wrapper keeps in flops. The next event's candidate lists arrive while a
record is still being written, 57 clocks after the decision
(``PHASE_CLUS_LIST`` of that event), so the candidate words go first and are
written within 13 clocks of the decision. Word 59 follows them. The next
jet list comes 68 clocks after the decision, after the last write at 60.
Assertions check that no result, decision or candidate list arrives while
the words it feeds are being written. The slots are used as a ring with one write and one read pointer
bit. With both slots full the record is dropped, ``dropped_o`` pulses once
and the drop bit is held until the next record takes a slot.

A slot is read only once all its words are in, so a one-port RAM never sees a
read and a write in one clock. Reads go into a two-entry output queue whose
head drives the stream. A read is issued when the queue, counting the word
still leaving the RAM, has room after this clock's handshake, so a held
``m_tready_i`` gives one word per clock. The read pointer moves to the other
slot once word 59 is read, but the slot stays full until word 59 is
handshaken, so the queue never adds a third record of room. The figures of
the buffer with the 60-word record are in *Pair masses, menu and throttle*,
section *Record fields of the masses and trijets*.

Besides the 7,680 bits of the two slots, the unit holds the capture
registers of every field, including 720 bits of candidate lists.
``vy_jet_out_rho`` keeps each ``rho_i`` pulse whole (valid, tag, ``RHO`` and
``G``, 52 bits) in the entry of its event-number parity, 104 bits for the two
entries. The decision copies ``RHO`` and ``G`` of its own event into
``rho_q`` and ``good_q`` (22 bits) for word 9. Only the 44 bits of ``RHO`` and
``G`` in the entries reach the record, and the valid bits and tags feed only
the assertions (*Pair masses, menu and throttle*, section *Record fields of
RHO and G*).

The write data is taken from a view of the record padded to 64 words, so the
six-bit word index always selects a defined word. ``formal/jet_out`` holds
one configuration, ``record_word.sby``, with a ``prove`` and a ``cover`` task.
Its harness connects every port of ``vy_jet_out``, the trijet and candidate
inputs included, and leaves none unconnected. The stream outputs and
``dropped_o`` go to wires that nothing reads. Every input is free in every
clock, with three exceptions: the reset is low in the first clock only,
successive ``rho_i`` pulses alternate in the parity of their event number,
and a decision names the tag (crossing ID and event number) of one of the
two latest pulses. The RTL assertions are compiled out (``VY_NO_ASSERT``),
and the harness states its own as immediate assertions:

* the fill index never leaves words 0 to 59 (``REC_WORDS``), so a padding
  word is never written,
* no record word is written before a decision has loaded the event tag since
  reset,
* each entry of ``vy_jet_out_rho`` holds the newest pulse of its parity, and
  the entry read at a decision is valid and carries the decision's crossing
  ID and event number (``a_rho_written`` and ``a_rho_tag`` in the RTL),
* word 9 of the record view carries ``RHO`` (bits 47:32) and ``G`` (bits
  53:48) of the decided event.

The ``prove`` task passes by k-induction with k = 2, and the ``cover`` task
(depth 28) reaches its five cover statements, among them a fill that wraps
from word 59 (step 16) and a write of word 9 with a nonzero ``RHO`` (step
25). Both time limits are 600 s. In a ``make formal-config-record_word`` run
for these notes both tasks passed, in 1 s and 3 s. The proof also shows that
mutant row 71, which sets the padding words to ones, cannot change any output.

Timing
------

Each unit was synthesized alone on the ASAP7 RVT slow-corner libraries at
2.772 ns, with a third of the period on every port, at low and medium effort.
The synthesis script was run by hand with the unit as top, since no make
target synthesizes a single unit. These are unit results of an earlier RTL,
without layout.

==============  ============  =========================  ================================
unit            registers     worst slack (low/medium)   latest path by layout estimate
==============  ============  =========================  ================================
``vy_ctrl``     22,413        283 ps / 271 ps            counter clear, staging write enable
``vy_jet_out``  9,078         669 ps / 550 ps            RAM wrapper read multiplexer
==============  ============  =========================  ================================

With the version 1.1 registers and isolation windows, ``vy_ctrl`` alone
synthesizes with the default settings to 25,320 registers with 712 ps of
worst slack, or 643 ps by the layout estimate. The 1.0 RTL in the same setup
gave 22,413 registers, 774 ps and 626 ps. In both the latest path goes from
the captured byte strobes to the staging words and their read registers.

The synthesis layout estimate leaves 156 ps (low) and 132 ps (medium) for
``vy_ctrl`` and 74 ps and 132 ps for ``vy_jet_out``, whose two record slots
are in flops inside the RAM wrapper. The ``vy_ctrl`` margin moves with small
RTL changes, and one earlier medium build left only 9 ps on the
``COUNTER_CLEAR`` pulse, which fans out to about 5,300 counter flops. The
path did not come back in the whole design (*Synthesis results*,
``make synth``) or in the layout of either unit (*Layout results*,
``make pnr``), so the clear is registered once.

Version 1.3 adds to ``vy_ctrl`` 2,940 settings flops (980 in the staging copy
and in each bank) and a 32-bit read register for the new group, of which 30
bits can ever be set. ``vy_jet_out`` gains 179 flops, 128 in the two slots and
51 in the captures of word 59. These are counts from the RTL. The designers
synthesized both units alone in build-folder runs made before the commit and
not repeated for these notes. There ``vy_ctrl`` met the clock with 640 ps to
spare by the layout estimate, its latest path running from the registered word
index through the 64-to-1 select of a group into its read register, and
``vy_jet_out`` with 396 ps, from ``m_tready_i`` into the output queue.

Checks
------

Both units pass Verilator ``-Wall`` and slang alone and in the top level, and
the structural check of synthesis finds no latch, loop or undriven net. The
lint of version 1.3 covers each unit alone with its file list and the whole
design with storage in flops (``make lint-verilator-flops`` and
``make lint-slang-flops``). The lint with the macro wrappers was not run on
it. The unit tests in ``dv/tests/unit/ctrl`` and ``dv/tests/unit/jet_out`` test them,
and the top-level tests in ``dv/tests/top`` run them with every assertion
below enabled.

Assertions
----------

==================================  ==================================================
assertion                           checks
==================================  ==================================================
``a_tbl_req_held``                  a table request is held unchanged until acknowledged
``a_tbl_one_hot``                   at most one table port is requested
``a_tbl_req_in_table``              a request flop is set only in ``APB_TABLE``
``a_tbl_after_init``                no mask, hot-tower, LUT or isolation request before
                                    ``INIT_DONE``
``a_no_write_while_pending``        no staging write under a pending commit
``a_no_read_after_reset``           no register read in the first clock after reset
``a_no_underflow``                  an event decision matches an event in flight
``a_no_overflow``                   no more events in flight than the counter holds
``a_lane_count`` and others         every counter follows its plain saturating count
``a_spy_addr_advance``              ``SPY_ADDR`` steps by one and wraps from 8,191 to 0
``a_spy_addr_held``                 ``SPY_ADDR`` holds without a read or a write
``a_copy_only_free_bank``           the copy target has no event in flight
``a_start_uses_active``             an event starts with the active bank
``a_stream_held``                   AXI4-Stream payload stable while not accepted
``a_cond_tag``                      the conditioner result belongs to the decided event
``a_list_tag``                      the captured jet list belongs to the decided event
``a_no_overwrite``                  no record is written into a full slot
``a_one_port``                      a record slot never sees a read and a write together
``a_capture_held_while_fill``       no result, trijet count, largest trijet code or
                                    decision arrives while a slot fills
``a_trijet_max_by_decision``        no decision before the largest trijet code of
                                    its event, which may come in the same clock
``a_rho_written``                   the ``RHO`` entry read at a decision has been
                                    written since reset
``a_rho_tag``                       the ``RHO`` entry read carries the crossing ID and
                                    event number of the decision
==================================  ==================================================
