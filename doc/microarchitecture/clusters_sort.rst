Candidate sorting
=================

``vy_cand_sort`` sorts the candidates of one kind into the event list of 12
and counts the candidates found in the event. The top level has two
instances, ``u_eg_sort`` for e/γ and ``u_tau_sort`` for tau, fed by
``vy_cluster`` with the same row control, and the unit is laid out on its
own. Like the jet sorter it is a fixed pipeline without stall: rows come back
to back, one per clock, and events are at least 81 clocks apart.

The sort itself is the row stage and merge of the jets (*Jet calibration,
sorting and energy sums*, section *Sorting*), set up for 36 slots, a 14-bit ET
field and the two flags ``{sat, iso}``. The unit adds the found count beside
them.

====================================  ==================================================
file                                  content
====================================  ==================================================
``rtl/clus/vy_cand_sort.sv``          sorter of one kind and the found count
``rtl/common/vy_sort_row.sv``         top 12 of the slots of one row (shared)
``rtl/common/vy_sort_merge.sv``       two accumulators and the final merge (shared)
``rtl/common/vy_popcount.sv``         count of set bits (shared)
====================================  ==================================================

The file list ``rtl/clus/vy_cand_sort.f`` is read after ``rtl/vy_common.f``,
which holds the shared modules.

Ports
-----

================  ===  ========================  ==============================================
port              dir  type                      use
================  ===  ========================  ==============================================
``row_ctl_i``     in   ``row_ctl_t``             candidate row control, from ``vy_cluster``
``slots_i``       in   ``clus_row_t``            36 slots, slot ``s`` holds phi ``2s`` or
                                                 ``2s+1``
``list_valid_o``  out  ``logic``                 one-clock pulse, 7 clocks after the last row
                                                 enters
``list_tag_o``    out  ``event_tag_t``           tag of the event, held until the next pulse
``list_o``        out  ``clus_list_t``           event list, held until the next pulse
``found_o``       out  ``logic [9:0]``           candidates of the event, saturating at
                                                 1,023, held until the next pulse
================  ===  ========================  ==============================================

Every output comes straight from a register, and all of them read zero from
reset until the first pulse.

Order
-----

Candidates order by ET field (higher first), then row (lower first), then phi
(lower first), the order of the jets. Inside the sorter the key is the 28-bit
``{valid, et, ~row, ~phi}``. Two valid candidates never share a key, because
they differ in row or phi. A saturated candidate has the field 16,383 and
sorts above every other one, and the flags take no part in the order. A slot
whose valid bit is clear sorts as empty whatever its other fields hold, and
every empty entry of the list is all zero.

Pipeline
--------

The list takes ``LAT_CLUS_SORT_ROW`` + ``LAT_SORT_MERGE`` = 4 + 3 clocks from
the last row. With row 63 entering at clock ``t``:

=======  ========================================  ==================================
clock    list                                      found count
=======  ========================================  ==================================
t+1      row registered, 630 slot pairs compared   valid bits registered and counted
                                                   (0 to 36)
t+2      ranks and one-hot places                  event sum formed
t+3      places take their slots, row filled in    sum delayed
t+4      row list compared with accumulator X      delayed
t+5      accumulator Y compared with X and with    delayed
         the row list
t+6      places in the event list                  delayed
t+7      ``list_valid_o``, ``list_o``,             ``found_o``
         ``list_tag_o``
=======  ========================================  ==================================

At the top the pulse falls at ``PHASE_CLUS_LIST`` of the package, which must
not come after the jet list at ``PHASE_LIST``. With 64 rows row 63 leaves the
candidate unit at phase 150, and the lists close at phase
78 + 9 + 4 + 63 + 3 = 157, 11 clocks before the jet list at 168. The
elaboration check ``a_list_before_jets`` holds the order.

Nothing in the sorter counts rows. The merge and the found count follow the
first and last flags of the row control, and the row field of an entry is the
6-bit row index. Forward rows bring no valid slot, because the candidate
unit never seeds there.

Found count
-----------

The first row of an event restarts the sum, and every row adds the count of
its valid slots. The sum is formed in 11 bits and held at 1,023 from there on,
so an event of more than 1,023 candidates reads 1,023. The 56 central rows
can bring up to 2,016 candidates of a kind. The sum of the last row
waits in a four-stage delay line beside the merge and loads ``found_o`` in
the clock of the list pulse.

The merge gives no list for a last row whose first row came before a reset,
so an event cut by a reset is dropped. The found count follows the same rule
with its own copy of the merge's open flag. Every register of the count path
takes the reset: the row controls and slot valid bits, the row counts, the
sum and its open flag, the four-stage delay line and ``found_o``. ``a_found_with_list`` checks
that its load and the list pulse coincide. The count covers every candidate
of the event, while the list keeps at most 12, so a list always holds
``min(found_o, 12)`` valid entries (``a_found_fills_list``).

Assertions
----------

The shared modules bring the checks of the jet sorter (``a_place_onehot``,
``a_sorted``, ``a_distinct``, ``a_valid_first``, ``a_empty_zero``,
``a_input_sorted``, ``a_list_stable``). The unit adds:

========================  ==============================================================
assertion                 check
========================  ==============================================================
``a_list_latency``        ``list_valid_o`` only 7 clocks after a valid last row
``a_tag_kept``            ``list_tag_o`` is the tag of that last row
``a_found_with_list``     ``found_o`` loads in the clock of the list pulse and only then
``a_found_stable``        ``found_o`` changes only with the list pulse
``a_found_fills_list``    the list holds ``min(found_o, 12)`` valid entries
``a_slot_layout``,        ``clus_slot_t`` and ``clus_t`` in the bit order of the shared
``a_entry_layout``        modules (elaboration)
``a_list_before_jets``    ``PHASE_CLUS_LIST`` not after ``PHASE_LIST`` (elaboration)
========================  ==============================================================

Cover points
------------

``dv/cover/vy_cand_sort_cover.sv`` binds to the unit:

=========================  ===============================================================
cover point                event
=========================  ===============================================================
``c_found_saturated``      a last row that brings the event past 1,023 candidates
``c_found_max_out``        a list pulse with ``found_o`` at 1,023
``c_row_all_slots``        a row with all 36 slots valid
``c_more_than_list``       a list pulse with more than 12 candidates found
``c_tie_across_rows``      neighbouring list entries of equal ET from two rows
``c_tie_in_row``           neighbouring list entries of equal ET from one row
=========================  ===============================================================

Status
------

The unit passes Verilator ``-Wall`` and slang with ``rtl/vy_common.f`` and its
file list. The unit testbench ``dv/tests/unit/cand_sort`` tests it. Every
cover point above was hit by that testbench on seed 1 under Verilator in
version 1.1.

The figures below come from the version 1.1 RTL. The sorter logic is the
same in version 1.2, and the runs have not been repeated.

Synthesized alone by hand with the constraints of the project, the unit has
54,677 cells, 6,449 of them registers. It meets the 2,772 ps clock by
535 ps in synthesis, by its layout estimate, and the latest path is the final
compare of the merge, as in the jet sorter.

The unit was laid out alone by ``make pnr`` and meets
every target of *Layout results*, which the table repeats. Its routed netlist
was proved equal to the RTL by ``make equiv`` in 54 s of its 900 s budget
(*Sign-off runs*).

================  =======  ======  ==========  =============  ============  ===  ========
unit              cells    macros  area (um²)  setup WC (ps)  hold BC (ps)  DRC  unrouted
================  =======  ======  ==========  =============  ============  ===  ========
``vy_cand_sort``  73,262   0       9,284       +1,233.0       +7.8          0    0
================  =======  ======  ==========  =============  ============  ===  ========
