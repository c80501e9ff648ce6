Jet calibration, sorting and energy sums
========================================

Three units sit between the jet finder and the pair-mass engine.
``vy_jet_calib`` calibrates the 18 candidate slots of each row,
``vy_jet_sort`` keeps the 12 hardest jets of the event, and ``vy_energy_sums``
forms HT, missing HT and its direction from that list beside the pair-mass
engine. All three are fixed pipelines without stall. The rows of an event
arrive back to back, one per clock, and events are at least 81 clocks apart.

====================================  ==================================================
file                                  content
====================================  ==================================================
``rtl/jet/vy_jet_calib.sv``           ET bin, LUT read, multiply, offset and clamp, LUT
                                      initialization and table port
``rtl/jet/vy_jet_sort.sv``            jet sorter, the shared row stage and merge
                                      set up for 18 slots
``rtl/common/vy_sort_row.sv``         top 12 of the slots of one row
``rtl/common/vy_sort_merge.sv``       two accumulators and the final merge
``rtl/common/vy_popcount.sv``         count of set bits, balanced adder tree
``rtl/common/vy_delay.sv``            delay line with reset (row control, slot
                                      valid bits, event tag)
``rtl/trig/vy_energy_sums.sv``        HT, MHT x and y, MHT2, the threshold bits
                                      and the jet angles to the MHT
``rtl/trig/vy_mht_direction.sv``      column of the MHT direction
``rtl/trig/vy_trig_tables_pkg.sv``    cos and sin tables and the tangents of the
                                      direction, written by
                                      ``scripts/gen_trig_tables.py``
====================================  ==================================================

Each unit has its own file list next to it (``vy_jet_calib.f``,
``vy_jet_sort.f``, ``vy_energy_sums.f``), read after ``rtl/vy_common.f``.
The sorter modules in ``rtl/common`` also serve the candidate sorter
(*Candidate sorting*), so ``rtl/vy_common.f`` lists them.

Calibration
-----------

Ports
~~~~~

================  ===  ==========================  ==============================================
port              dir  type                        use
================  ===  ==========================  ==============================================
``settings_i``    in   ``calib_settings_t [1:0]``  ``calib_bin`` of the bank named by the row tag
``row_ctl_i``     in   ``row_ctl_t``               candidate row control
``cands_i``       in   ``cand_row_t``              18 candidate slots
``row_ctl_o``     out  ``row_ctl_t``               ``row_ctl_i`` delayed by ``LAT_CALIB`` = 4
``jets_o``        out  ``cjet_row_t``              calibrated slots, empty slots all zero
``lut_req_i``     in   ``tbl_req_t``               LUT access from the register block
``lut_rsp_o``     out  ``tbl_rsp_t``               one-clock acknowledge with read data
``init_done_o``   out  ``logic``                   LUT holds identity, accesses are served
================  ===  ==========================  ==============================================

Pipeline
~~~~~~~~

The LUT is one word per eta bin. A word holds the 32 entries of that bin, so
one read per row serves all 18 slots. Row ``r`` enters in clock ``t``:

=======  =====================================================================
clock    work
=======  =====================================================================
t        eta bin from ``calib_bin[r]``, LUT word read if the row has a
         candidate, ET bin of every slot
t+1      LUT word arrives, each slot picks the entry of its ET bin
t+2      partial products and offset reduced to a sum and a carry row, low
         18 bits of the rows added
t+3      upper 19 bits added, floor, clamp, saturation bypass
t+4      row on ``row_ctl_o`` and ``jets_o``
=======  =====================================================================

The eta bin map ``calib_bin`` has one 4-bit entry for each of the 64 rows,
forward rows included, and resets to ``floor(r / 4)``, so rows 0 to 3 share
bin 0 and rows 60 to 63 bin 15. Every value of the 6-bit row field is a row,
so the lookup has no range guard.

The offset is added at weight 1,024 ahead of the shift. Because it is a
multiple of 1,024 this gives exactly ``floor(raw * M / 1024) + O`` from one
sum. A negative result gives a valid jet of ET 0. A result above 65,535, and
every candidate that arrives saturated, gives ET 65,535 with the saturation
flag.

The sum has 19 terms: the 18 partial products of the 17-bit ET and the
18-bit multiplier, and the sign-extended offset. The common carry-save tree
``vy_csa_tree`` reduces them in six levels of 3:2 compressors to a sum and a
carry row of 37 bits. The carry chain
is split at bit 18. The low 18 bits of the rows are added in the clock of
the tree, and the upper 19 bits with the carry out of the low part one clock
later. The true value lies between -2^25 and 2^35, so the rows added modulo
2^37 give it exactly.

Two 17x9 products with their own adders in one stage, as first built, set
the latest path of the unit. The worst register-to-register slack under
ideal clocks is given below. The unit alone is synthesized with the
synthesis script of the project and the unit as top.

==============================  ===========  ==========
run                             before (ps)  after (ps)
==============================  ===========  ==========
unit alone                      495          1,014
whole design (``make synth``)   40 to 59     964
==============================  ===========  ==========

The latest path is now the add of the upper rows with the floor and clamp.

The row control and the valid bits of the 18 slots move down beside the data
through the common delay line ``vy_delay``, which takes the reset. The
saturation flag and phi of every slot ride in plain registers, because the
valid bit qualifies them at the output.

Since a row without candidates leaves the LUT port to software, the valid
bits of the 18 slots steer the port enable, the address and the write data
select. In the unit alone, the path from ``cands_i`` through their OR to the
macro enable has become the latest, with 779 ps of slack under the input
delay of the SDC. The same run on the RTL just before that change gave
923 ps, less than the 1,014 ps of the table, which came from an earlier run
that we did not repeat. Both new runs were made by hand, as above.

LUT storage
~~~~~~~~~~~

The LUT is 16 words of ``calib_word_t`` (1,088 bits, entry ``b`` in bits
``34b+33:34b``, multiplier above offset) behind ``vy_ram_1p``. With the ASAP7
macros enabled the wrapper places it on five ``fakeram7_64x256`` macros, of
which 16 words and 1,088 columns are used. The port does one read or one write
per clock, and an assertion checks that it is never asked for both.

A row with at least one valid candidate always wins the port. A row without
one reads nothing, because none of its slots uses an entry, and leaves its
clock to the unit as it leaves the gap between events. The entries that its
slots pick up in clock ``t+1`` are whatever the RAM output holds and are
never used. After reset the unit writes the identity word (multiplier 1,024,
offset 0) to the 16 addresses in the clocks that no row takes, and sets
``init_done_o`` after the last one, 16 clocks after reset when no rows
come.

Software access
~~~~~~~~~~~~~~~

A request is held on ``lut_req_i`` until ``lut_rsp_o.ack`` is high for one
clock, and it must drop in the clock after the ack. Requests wait until
``init_done_o`` is set, so a write issued right after reset lands after the
identity sweep and is never overwritten by it.

==============  ============================================================
address bits    meaning
==============  ============================================================
9:6             eta bin
5:1             ET bin
0               0 multiplier (data bits 17:0), 1 offset (data bits 15:0)
13:10           must be zero
==============  ============================================================

A read returns the field with all higher bits zero, so the offset is not
sign-extended. A write takes only the field bits of ``wdata``. A request with
any of bits 13:10 set is acknowledged at once, reads zero and writes nothing.
The APB window never produces one.

Because the macro has no write mask, a write is a read of the whole word, the
merge of the new field, and a write of the word in the next clock. If a row
with a candidate takes that clock, its read replaces the word on the RAM
output, so the access goes back and reads again. A write therefore needs two
clocks in a row without a candidate row, and a read needs one. Two empty rows
in a row let a write land between rows of the event that is passing. When
every row of an event has a candidate, the access waits for the end of its
rows. With 64 rows per event and 17 clocks without a row before the next
event, the ack comes at most 67 clocks after a read request is raised and at
most 68 clocks after a write request.

Each row with a candidate reads its word in the clock it enters. A write
lands at the end of the clock of its RAM write, and the ack follows one clock
later. Rows that enter before the RAM write see the old entry and rows that
enter after it see the new one, so an event in flight can see the old entry
in its early rows and the new one in its later rows, but never the reverse.
All slots of one row see the same word.

Sorting
-------

Ports
~~~~~

================  ===  ================  ================================================
port              dir  type              use
================  ===  ================  ================================================
``row_ctl_i``     in   ``row_ctl_t``     calibrated row control, from ``vy_jet_calib``
``jets_i``        in   ``cjet_row_t``    calibrated slots
``list_valid_o``  out  ``logic``         one-clock pulse, 7 clocks after the last row
                                         enters
``list_tag_o``    out  ``event_tag_t``   tag of the event, held until the next pulse
``list_o``        out  ``jet_list_t``    event list, held until the next pulse
================  ===  ================  ================================================

Jets order by ET (higher first), then row (lower first), then phi (lower
first). Empty entries are all zero and come after every valid jet. Inside the
sorter a jet is compared by the 30-bit key ``{valid, et, ~row, ~phi}``. All
empty entries share one key, and where two keys are equal a fixed list order
breaks the tie, so every entry has a distinct place.

Shared modules
~~~~~~~~~~~~~~

The jet sorter and the two candidate sorters are built from the same two
modules. ``vy_sort_row`` keeps the top 12 of the slots of one row and
``vy_sort_merge`` merges the row lists into the event list. ``vy_jet_sort``
only sets their parameters and connects the package types. Its ports and
latency are those of version 1.0.

The modules take flat vectors. A slot is ``{valid, flags, phi, et}`` and a
list entry ``{valid, flags, row, phi, et}``, most significant bit first. This
is the bit order of ``cjet_t`` and ``jet_t``, and of ``clus_slot_t`` and
``clus_t``, which ``a_slot_layout`` and ``a_entry_layout`` check at
elaboration. The flags ride along with their entry and take no part in the
order.

=============  ====================  =========================  ============================
parameter      jets                  candidates                 use
=============  ====================  =========================  ============================
``SLOTS``      18                    36                         slots of a row
``ET_W``       16                    14                         ET field
``FLAG_W``     1 (sat)               2 (sat, iso)               flag bits
``N_OUT``      12                    12                         row and event list length
``LATENCY``    ``LAT_SORT_ROW`` = 4  ``LAT_CLUS_SORT_ROW`` = 4  row stage, checked against
                                                                its four register stages
=============  ====================  =========================  ============================

The key has ``1 + ET_W + ROW_W + PHI_W`` bits, 30 for jets and 28 for
candidates.

``vy_popcount`` counts the set bits of a vector. It adds the bits three at a
time in full adders and then the counts in pairs, each add only as wide as
its counts can grow. One module serves the ranks of the row stage, the place
counts of the final merge and the found count of the candidate sorter, and
also the row counts of the conditioner, the two lane counts of the lock
search and the window counts of the pair-mass engine. The counts of 17 and 12
bits that the jet sorter wrote out by hand before had the same shape. Synthesized alone by hand before and after the change, the jet
sorter keeps its 4,509 registers and its cell count went from 35,348 to
35,363.

Per-row top 12
~~~~~~~~~~~~~~

``vy_sort_row`` ranks the slots in four clocks. The row is
registered at ``t+1``. At ``t+1`` the slot pairs (153 of 18 slots, 630 of 36)
are compared on ``{valid, et, ~phi}``, ties going to the lower slot. At
``t+2`` each slot counts the other slots that beat it, and that rank becomes
a one-hot place among the first 12. At ``t+3`` each of the 12 places takes
the slot that holds it, with the row index filled in. The row list is
registered at ``t+4`` (``LAT_SORT_ROW``, ``LAT_CLUS_SORT_ROW``). A row of up
to 14 jets loses its weakest ones here. A slot whose valid bit is clear
sorts as empty whatever its other fields hold.

With 36 slots the rank counts 35 flags, one adder level more than the 17 of
the jets, and it still fits its clock. We synthesized the 36-slot row stage
alone by hand with the constraints of the project (there is no make target
for it). The latest path into the place register arrives at 1,066 ps and
leaves 1,626 ps of slack under ideal clocks. The latest path of the stage is
the pair compare, with 1,029 ps of slack in the layout estimate of synthesis.
A version that split the count over two clocks left the compare as the latest
path with 1,040 ps, so it was dropped and ``LAT_CLUS_SORT_ROW`` is 4.

Merge across rows
~~~~~~~~~~~~~~~~~

The per-row lists go alternately to accumulators A and B, starting with A at
the first row. An accumulator takes a row every second clock, so its update is
split over two clocks, each of which closes in one clock:

* the compare clock compares the accumulator with the new row list,
* the select clock writes the merged list back.

An entry ``a[i]`` of the accumulator lands at place ``i + k`` where ``k`` is
the number of new entries that beat it, and the compare bits of a sorted list
form a thermometer. Place ``p`` is therefore decided by two compare bits per
candidate and the select is a plain AND-OR. Only pairs with ``i + j < 12``
can decide a place in the top 12, so 78 of the 144 pairs are compared.

The last row is not written back. With row 63 entering at clock ``t``:

=======  =====================================================================
clock    work
=======  =====================================================================
t+4      row 63 list ready, compared with its accumulator X
t+5      accumulator Y holds row 62, compared with X and with row 63; the
         compare bits of the three list pairs are held
t+6      each entry of the three lists gets its place as its index plus two
         counts, and each place of the event list takes its entry
t+7      ``list_valid_o`` with ``list_o`` and ``list_tag_o``
=======  =====================================================================

Row 63 and the compare bits are held for the last clock, so the next event
may start right behind it. The counts and place sums were first formed at
``t+5``, behind the accumulator select and the 30-bit compares, and left 176 ps
in synthesis of the whole design (``make synth``). At ``t+6`` they start from
registers. The hold takes 234 compare bits where it took 216 place bits.
The first row of an event clears both accumulators. A last row that comes
without its first row since reset gives no list, so an event cut by a reset
is dropped. An event with fewer than 64 rows is sorted from the rows it has.

No part of the merge counts rows. It follows the first and last flags of the
row control, and the row field of an entry is the 6-bit index of its row, so
the 8 forward rows need no change in the sorter. At the top level row 63
reaches the sorter at phase ``PHASE_SORT_ROW0 + 63`` = 165 and the list
closes at ``PHASE_LIST`` = 168, 8 clocks later than with 56 rows.

The accumulators, the new row list, the compare bits and the held last row
are loaded under their valid bits and carry no reset. Everything that steers
them takes the reset: the alternation, fresh and open flags of the
accumulators, the write, destination and zero flags and the tag of both
merge stages, and the list pulse, tag and list of the output, which read zero
until the first pulse. The flags and the tag of the hold stage load only with
the last row, like the data they steer. In the row sorter the row control of
every stage, the slot valid bits, the place selects and the row list take
the reset, and only the slot fields and the pair compare bits carry none.

Energy sums
-----------

Ports
~~~~~

================  ===  =========================  ==============================================
port              dir  type                       use
================  ===  =========================  ==============================================
``settings_i``    in   ``sums_settings_t [1:0]``  HT jet threshold, eta range and thresholds
``list_valid_i``  in   ``logic``                  event list ready
``list_tag_i``    in   ``event_tag_t``            event tag, its bank selects the settings
``list_i``        in   ``jet_list_t``             event list, sampled at ``list_valid_i``
``sums_valid_o``  out  ``logic``                  one-clock pulse ``LAT_PAIR`` = 11 clocks later
``sums_tag_o``    out  ``event_tag_t``            list tag, held until the next pulse
``sums_o``        out  ``sums_t``                 sums with ``MHT_PHI`` and ``DPHI_MHT``,
                                                  held until the next pulse
================  ===  =========================  ==============================================

``sums_tag_o`` and ``sums_o`` read zero from reset until the first pulse.

Pipeline
~~~~~~~~

The list is taken in clock ``c`` when ``list_valid_i`` is high. Every event
carries its valid bit and tag down the pipeline in the common delay line
``vy_delay``, which takes the reset, so events may come on any clock.

=======  =====================================================================
clock    work
=======  =====================================================================
c        jet selection (valid, ET threshold, eta range), phi registered (0
         for an empty entry)
c+1      phi folded into the first quarter of the tables, HT pairs
c+2      cos and sin read from the quarter tables (18 entries), HT to three
         terms
c+3      192 partial products of each axis reduced to a sum and a carry row
         (37 bits), HT complete
c+4      carry out of the low 16 bits, ``-HT`` added to the upper 21 bits as a
         third row
c+5      upper 21 bits added, MHT x and y
c+6      squares as two partial products each, quadrant fold of the MHT
c+7      squares complete (40 bits), tangent products and their low half
c+8      low 20 bits of MHT2 and their carry, high half of the tangent
         products
c+9      upper 21 bits of MHT2, HT thresholds, tangent compares and
         ``MHT_PHI``
c+10     MHT2 thresholds, column distance of every entry to ``MHT_PHI``,
         output register loaded
c+11     ``sums_valid_o``
=======  =====================================================================

The products use ``2^16 - C[phi]`` and ``2^16 - S[phi]``, which lie in 62 to
131,010, so every product and sum is unsigned. Their sum exceeds
``-sum(ET * C)`` by ``2^16 * HT``, so bits 36:16 of it, less ``HT``, give
``MHT_X = floor(-sum(ET * C) / 65536)`` exactly, and likewise ``MHT_Y``. The
products and the adder tree stay in carry-save form until clock ``c+4``, so
no clock up to MHT x and y holds a carry chain over 21 bits. Each product is
one ``vy_csa_tree`` of 16 rows (six levels), the 24 rows of each axis a second
one (seven levels), and the ``-HT`` row joins the upper bits in a third of one
level. MHT2 is added in
two halves for the same reason. The first version read a
72-entry table beside the jet selection, took signed 9x18 products and a tree
of carry-propagate adders, and ended with a 38-bit three-input add in one
clock. It left 160 ps in synthesis of the whole design (``make synth``).

Both tables are read from their first 18 entries. With ``q = phi mod 36``,
``C[phi]`` is ``C[q]`` for ``q`` below 18 and ``-C[35 - q]`` otherwise,
negated again for ``phi`` of 36 and more, and
``S[phi] = C[(phi - 18) mod 72]``. The generated tables keep these identities
exactly, and ``a_tables_fold`` checks them at elaboration. A phi above 71
reads ``2^16``, which is an entry of zero.

The selection reads the bank named by ``list_tag_i`` in clock ``c``, and the
threshold compares read the bank of the tag carried with the event, which the
commit rules keep unchanged while the event is in flight.

The cos and sin tables are 72 signed 18-bit constants each. The script
``scripts/gen_trig_tables.py`` writes them from the formula of the
specification, with the eight 20-bit tangents of the direction, and the
package must be written again by it if a formula changes.

The direction runs in ``vy_mht_direction`` from the registered MHT x and y,
and the phi of every entry is carried down the pipeline to meet it. Both are
described in *Pair masses, menu and throttle*, section *MHT direction*.

Assertions
----------

================================  ================================================
assertion                         check
================================  ================================================
``a_ram_one_op``                  LUT port never read and written in one clock
``a_jet_row_reads``               a row with a candidate reads the word of its
                                  eta bin and no write takes its clock
``a_rows_after_write_agree``      every row that reads the bin of the last write
                                  after it landed gets exactly the word written
``a_row_latency_fwd``, ``_back``  calibrated row leaves exactly 4 clocks after it
                                  enters, with the same control
``a_lut_req_held``                request and its fields held until the ack
``a_lut_ack_pulse``               ack lasts one clock and only after init
``a_carry_save_exact``            sum and carry rows of a valid slot give
                                  ``floor((raw * M + 1024 * O) / 1024)``
``a_empty_zero``                  empty slots and empty list entries all zero
``a_sat_full``                    saturated calibrated jet has ET 65,535
``a_place_onehot``                every place of the row list and of the event
                                  list taken by exactly one entry
``a_sorted``, ``a_distinct``      row and event lists in the order, no two valid
                                  entries equal
``a_valid_first``                 no valid entry behind an empty one
``a_input_sorted``                every row list into the merge is sorted
``a_list_latency``                ``list_valid_o`` exactly 7 clocks after the last
                                  row, and only then
``a_slot_layout``,                slot and list entry types of the package in the
``a_entry_layout``                order of the shared modules (elaboration)
``a_list_stable``                 list and tag change only at the pulse
``a_sums_latency``                ``sums_valid_o`` exactly 11 clocks after the list
``a_tables_fold``                 cos and sin tables equal their folded first
                                  quarter (elaboration)
``a_product_rows``                sum and carry rows of every product give ET
                                  times the biased entry
``a_sum_rows``                    the two rows of each axis give the sum of the
                                  products
``a_mht_split``                   MHT x and y equal bits 36:16 of that sum less
                                  HT
``a_mht2_of_parts``               MHT2 equals the sum of the squared components
``a_direction_in_step``           direction result valid in the clock of the
                                  output load
``a_mht_phi_range``               ``MHT_PHI`` below 72
``a_zero_vector_column``          zero MHT x and y give ``MHT_PHI`` 0
``a_list_phi_range``              phi of every valid list entry below 72
``a_dphi_range``                  every ``DPHI_MHT`` at most 36
================================  ================================================

Status
------

Each unit passes Verilator ``-Wall`` and slang with the file lists above. The
waivers in the RTL are inline with their reasons.

The unit testbenches ``dv/tests/unit/jet_calib``, ``dv/tests/unit/jet_sort``
and ``dv/tests/unit/energy_sums`` test the three units, and the top-level
tests in ``dv/tests/top`` run them end to end. *Veery-L1T unit verification*
lists what each test checks.

The three units are synthesized as part of the whole design
(*Synthesis results*, ``make synth``, instances ``u_jet_calib``,
``u_jet_sort`` and ``u_energy_sums``), laid out one by one (*Layout
results*, ``make pnr``) and checked against their RTL after layout
(*Sign-off runs*, ``make equiv``). Those runs were made on the version 1.1
RTL. In version 1.2 the calibration lost the range guard of its eta bin
lookup and the sorters did not change, and none of the three runs has been
repeated. The MHT direction and the jet angles of version 1.3 are therefore
not in them. No formal proof covers the three units, apart from
``formal/mht_direction``, which proves the direction submodule of the energy
sums at a reduced width.
