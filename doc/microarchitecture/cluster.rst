Electron, photon and tau candidates
===================================

``vy_cluster`` finds the e/γ and tau candidates of every row beside the jet
finder. It takes the same conditioned tower rows as the jet finder, keeps its
own five-row tower window, and takes the 9x9 window sums of each centre row
from the jet finder for the tau isolation. The ``RHO`` of the event comes from
the pile-up estimator and raises the isolation limits of each row by a term.
Row ``c`` of an event enters on ``row_ctl_i`` and ``row_towers_i``, and its 36
e/γ slots and 36 tau slots leave on ``eg_slots_o`` and ``tau_slots_o`` exactly
``LAT_CLUSTER`` clocks later, with ``row_ctl_i`` delayed by the same count on
``row_ctl_o``. Nothing stalls. The rows of an event arrive back to back from
row 0 to row 63, and events are at least 81 clocks apart. Only the central rows 4 to 59
(``ROW_CENTRAL_FIRST`` to ``ROW_CENTRAL_LAST``) give candidates.

``LAT_CLUSTER`` is ``LAT_WSUM + 1``. The slots are ready to meet the 9x9 sums
five clocks after their row enters, and the jet finder gives the sums
``LAT_WSUM`` = 8 clocks after it, so the unit takes 9 clocks now. Every output
port is driven from a flop. The pile-up terms of version 1.4 fit in this
latency, so ``LAT_CLUSTER`` stays 9, row 0 leaves at phase 87
(``PHASE_CLUS_ROW0``) and the candidate lists close at phase 157
(``PHASE_CLUS_LIST``), before ``PHASE_LIST`` = 168.

========================================  ============================================
file                                      content
========================================  ============================================
``rtl/clus/vy_cluster_pkg.sv``            sum widths, timing constants, slot records
``rtl/clus/vy_cluster.sv``                input delay, isolation compares, slot records,
                                          row control, stream checks
``rtl/clus/vy_cluster_find.sv``           tower window, seed test, sums, compaction,
                                          ET bins
``rtl/clus/vy_cluster_iso_table.sv``      both isolation tables, table port, row read
``rtl/clus/vy_cluster_rho.sv``            RHO capture, row areas, term multipliers
========================================  ============================================

The file list ``rtl/clus/vy_cluster.f`` is read after ``rtl/vy_common.f``.

Ports
-----

================  ===  =================================  ============================================
port              dir  type                               use
================  ===  =================================  ============================================
``settings_i``    in   ``cluster_settings_t [1:0]``       ``eg_seed_threshold``, ``tau_seed_threshold``,
                                                          ``calib_bin``, ``rho_eg_area`` and
                                                          ``rho_tau_area`` of the bank of the row tag
``rho_i``         in   ``rho_t``                          ``RHO`` of the event, valid for one clock
                                                          at phase 82
``row_ctl_i``     in   ``row_ctl_t``                      conditioned row control
``row_towers_i``  in   ``ctower_row_t``                   ET, saturation and ``em`` of 72 towers
``wsum_ctl_i``    in   ``row_ctl_t``                      control of the 9x9 sums, ``LAT_WSUM``
                                                          clocks after the row
``wsum_i``        in   ``[N_PHI-1:0][WIN_SUM_W-1:0]``     9x9 sums of every phi of that row
``iso_req_i``     in   ``tbl_req_t``                      table access from the register block
``iso_rsp_o``     out  ``tbl_rsp_t``                      one-clock acknowledge with read data
``row_ctl_o``     out  ``row_ctl_t``                      ``row_ctl_i`` delayed by ``LAT_CLUSTER``
``eg_slots_o``    out  ``clus_row_t``                     e/γ slots, empty slots all zero
``tau_slots_o``   out  ``clus_row_t``                     tau slots, empty slots all zero
================  ===  =================================  ============================================

Pipeline
--------

Row ``c`` enters at clock ``t``. The rows first wait ``H = LAT_WSUM - 5``
clocks (3 now) in an input delay, so the search of row ``c`` starts at
``u = t + H``. The rows wait there rather than the slots after the search,
because a row of towers (864 bits) is narrower than the 36 slots with their
sums (1,728 bits). With ``LAT_WSUM`` = 5 the delay is empty.

=========  ===================================================================
clock      work
=========  ===================================================================
``u``      row ``c`` enters the history, zero when it is not taken
``u+1``    seed test of row ``c`` against rows ``c-1`` (history) and ``c+1``
           (entering), seed thresholds and ``em``, three-row column sums,
           largest edge neighbour with its saturation, 3x3 saturation; seed
           flags of central rows, edge neighbour and tau saturation
           compacted into 36 slots
``u+2``    five-row column sums with rows ``c+2`` (entering) and ``c-2``,
           e/γ ET and tau ET of each slot, eta bin of row ``c``
``u+3``    5x5 sum of each slot from five column sums, ET fields and their
           isolation ET bins, threshold lines of the eta bin read from both
           tables
``u+4``    thresholds picked by ET bin, e/γ isolation sum and compare with
           ``T + term``, tau limit ``T + ET + term``
``u+5``    9x9 sums of row ``c`` arrive (``t + LAT_WSUM``), tau compare, slot
           records
``u+6``    slots on ``eg_slots_o`` and ``tau_slots_o`` (``t + LAT_CLUSTER``)
=========  ===================================================================

No stage holds more than one carry chain of 17 bits and a compare. The
column sums, the 3x3 sum and the 5x5 sum are three- and five-input adds of
13 to 15 bits.

Seeds and slots
~~~~~~~~~~~~~~~

The history holds the ET of the four rows before the entering one, the
saturation flags of two and the ``em`` bits of one. Clocks without a row
shift in zero. Rows below 0 and above 63 are masked by flags formed one clock
ahead from the centre row index, so rows 62 and 63 are completed without
flush rows, and the next event may start right behind row 63. A row outside
the event reads as zero, which gives the seed test of the specification:
an earlier neighbour of zero fails only a seed of ET 0, which fails anyway
against its left neighbour, and a later neighbour of zero always passes.

The row control passes through the common delay line ``vy_delay``, which
takes the reset. The search, the eta bin lookup, the table read and
``row_ctl_o`` take it from the taps of that line.
Rows are taken from the first row 0 after reset, so an event cut by a reset
gives empty slots. Its rows still pass on ``row_ctl_o``. The eta bin that
selects the isolation thresholds of a row takes the reset with the row
controls. Every value of the 6-bit row field is a row, so the lookup into
the 64-entry map has no range guard.

Forward rows
~~~~~~~~~~~~

Rows 0 to 3 and 60 to 63 never seed a candidate of either kind. The search
registers a central flag with the centre row index in clock ``u+1``, and the
first compaction clears the e/γ and tau flags of a slot when the flag is
low. The seed test, the thresholds and ``em`` are evaluated as in any other
row, so a forward seed is dropped only at that point. No slot of a forward
row is valid, so the sorters neither list nor count such a seed in the found
counts.

Forward towers stay in the tower window. They are neighbours in the 3x3 seed
test of rows 4 and 59 and count in every three-row and five-row column sum,
in every e/γ ET, tau ET and 5x5 sum, and, through the jet finder, in the 9x9
sums of the tau isolation.

``formal/cluster`` (configuration ``central_rows``, ``make formal``) proves
with free inputs, rows in any order included, that every valid e/γ or tau
slot on the outputs leaves with a valid row control of a central row. It
follows a seed through the stages of the search, each against the row
control tap of its clock, and the proof by k-induction closes at depth 2.
Its cover task reaches an e/γ candidate in row 4, a tau candidate in row 59,
an e/γ seed dropped in a row below 4 and a tau seed dropped in a row above
59. Each task has a time limit of 600 s, and a task that reaches it ends as
a timeout and fails the target. In two runs on a two-core machine the proof
took 38 s and 69 s and the cover task 78 s and 124 s, most of it in building
the model.

Two seeds of one row are at least two phi apart, so slot ``s`` holds at most
one seed, on phi ``2s+1`` when that phi has one and on ``2s`` otherwise. Both
kinds share that position, and the unit compacts right after the seed test.
From then on each slot carries one odd bit instead of 72 positions, and only
36 ET and 5x5 sums are formed.

The e/γ saturation follows the edge maximum: a compare of two edge
neighbours keeps the larger, or on equal ET the OR of both flags, so the
flag is set when any edge neighbour of the largest ET is saturated.

Isolation
~~~~~~~~~

The e/γ isolation sum is the 5x5 sum minus the e/γ ET before saturation,
and its compare with ``T + term`` is made in clock ``u+4``. The term is the
e/γ row term of section *Pile-up terms* below. A threshold of 65,535 makes
the candidate isolated by itself, whatever the sum and the term.

The tau test ``S - ET <= T + term`` is made as ``S <= T + ET + term``. The
17-bit add of three operands is done in clock ``u+4``, before the 9x9 sums
arrive, and only the compare and the choice of the even or odd sum of the
slot wait for them. A threshold of 65,535 passes every sum, tau sums above
65,535 included, so it gives the limit 131,071, above every 9x9 sum. The
assertion ``a_tau_iso_sum_not_negative`` checks ``S >= ET`` on every tau
slot.

All compares are made on 17 bits (``ISO_LIMIT_W``), and no add can wrap
there, even for operands outside their specified range:

==================  ====================  =================================
quantity            in range              any value of the operand widths
==================  ====================  =================================
e/γ sum             23,529                32,767 (15 bits)
tau 9x9 sum         82,863                131,071 (17 bits)
term                15,359                16,383 (14 bits)
e/γ limit           80,893                81,918
tau limit           90,100                98,301
==================  ====================  =================================

The last column is checked at elaboration by ``a_limits_fit``, against
131,071. With both areas zero every term is zero, and the flags are the ones
of version 1.3.

Pile-up terms
-------------

``vy_cluster_rho`` forms one e/γ term and one tau term per row,
``floor(RHO * AREA[c] / 2^18)`` with ``RHO`` in 4.12 and the area in 10.6
fixed point. In the first of two multiply stages ``RHO`` is multiplied by the
upper and the lower byte of the area, and in the second the two partial
products are added. The upper 14 bits of the 32-bit sum give the term. Three
clocks pass from the row control to the term:

=========  =============================================  ================
clock      work                                           phase of row 0
=========  =============================================  ================
``u+1``    areas of the row picked by bank and row        82
``u+2``    ``RHO`` times the upper and the lower byte     83
           of each area
``u+3``    partial products added, term registered        84
``u+4``    terms meet the thresholds of the row           85
=========  =============================================  ================

``RHO`` arrives on ``rho_i`` with its valid pulse at phase 82 and is taken
into a capture register at the end of that clock. Row 0 enters the unit at
phase 78 (``PHASE_COND_ROW0``), so its first product in phase 83 is the first
clock that reads the new value. The last row of the previous event takes its
first product at phase 146 of its own event, which is phase 65 of this one,
so the capture overwrites a value that is no longer needed. The areas are
picked from ``settings_i`` with the bank of the row tag, as the seed
thresholds and the eta bins are.

The assertion ``a_rho_of_own_event`` checks at the first product of every
event that the captured ``RHO`` carries the event number of row 0. A pulse
that comes late, early or not at all fails it.

Isolation tables
----------------

The two tables (e/γ and tau, 16 eta bins by 16 ET bins of 16 bits each) are
``iso_table_t`` arrays in flops, 8,192 bits in all, reset to 65,535 in every
entry. They are not placed behind ``vy_ram_1p``, because every row reads a
whole eta bin of both tables in one clock and the port writes single
entries, which the one-port wrapper cannot give. No initialization sweep is
needed, and no access waits for one.

Row ``c`` reads the two lines of its eta bin in clock ``u+3`` into line
registers, from which the 36 slots of each kind pick their thresholds in the
next clock. All slots of a row therefore see one table state, and since the
rows read in order, a row that sees a write is followed only by rows that
see it too.

Table port
~~~~~~~~~~

==============  ============================================================
address bits    meaning
==============  ============================================================
8               kind, 0 e/γ and 1 tau
7:4             eta bin
3:0             isolation ET bin
13:9            must be zero
==============  ============================================================

A request is held on ``iso_req_i`` until ``iso_rsp_o.ack`` is high for one
clock, and it must drop in the clock after the ack. The unit serves a
request in the clock it first sees it and acknowledges in the next clock,
whatever the rows are doing. The request is ignored in the clock of its ack.

A write takes data bits 15:0 and lands at the end of the clock it is served,
before its ack. A read returns the entry in bits 15:0 of ``rdata`` with the
upper bits zero, and ``rdata`` is zero outside the ack. As in the
calibration LUT, a request with any of bits 13:9 set is acknowledged at
once, reads zero and writes nothing. The APB windows never produce one.

Storage
-------

Synthesis of the unit alone at the slow corner, with the project's synthesis
script and ``vy_cluster`` as top, gave 107,225 cells and 23,452 registers
(area 17,016 µm²) on the version 1.4 RTL. It met the 2,772 ps clock by 688 ps
by its layout estimate and by 555 ps on its own worst path, which runs from
the e/γ area register through the first multiply stage of the term. The
threshold stage with ``T + term`` and ``T + ET + term`` has 908 ps to spare.
The registers are:

=====================  ============  ===============================================
storage                bits          use
=====================  ============  ===============================================
isolation tables       8,192         reset to 65,535
input delay            ``H`` x 864   rows waiting for the 9x9 sums
tower history          3,096         ET of four rows, flags of two and of one
column sums            1,800         three-row sums (``u+2``) and five-row sums
                                     (``u+3``)
slots                  5,256         compacted seeds, sums and bins (``u+2`` to
                                     ``u+5``)
threshold lines        512           one eta bin of both tables
pile-up terms          172           ``RHO``, two areas, four partial products
                                     and two terms
output slots           1,728         ``eg_slots_o`` and ``tau_slots_o``
row control            about 390     ``ctl_q``, row flags, eta bin, table response
=====================  ============  ===============================================

Synthesis drops a few of these bits as constant or unused.

Assertions
----------

===================================  ==============================================
assertion                            check
===================================  ==============================================
``a_one_seed_per_slot``              at most one seed in each slot pair
``a_candidate_above_zero``           e/γ ET of every seed slot above zero
``a_tau_et_covers_eg_et``            tau ET at least the e/γ ET of the seed
``a_box_covers_tau_et``              5x5 sum at least the tau ET of the seed
``a_eg_iso_sum_not_negative``        5x5 sum at least the e/γ ET of a candidate
``a_tau_iso_sum_not_negative``       9x9 sum at least the tau ET of a candidate
``a_row_latency_fwd``, ``_back``     slots and control leave exactly
                                     ``LAT_CLUSTER`` clocks after the row
``a_wsum_aligned``                   ``wsum_ctl_i`` equals the row control
                                     ``LAT_WSUM`` clocks back
``a_latency_budget``                 ``LAT_CLUSTER = LAT_WSUM + 1`` (elaboration)
``a_sums_after_slots``               ``LAT_WSUM >= 5`` (elaboration)
``a_term_after_rho``                 first product of row 0 after the ``RHO``
                                     pulse (elaboration)
``a_sums_in_compares``               sums fit the 17-bit compares (elaboration)
``a_limits_fit``                     no limit add wraps (elaboration)
``a_term_holds_product``             the 14-bit term holds every product
                                     (elaboration)
``a_rho_valid_known``                ``rho_i.valid`` known outside reset
``a_rho_of_own_event``               captured ``RHO`` of the event of row 0
``a_iso_req_held``                   request and its fields held until the ack
``a_iso_ack_pulse``, ``_on_req``     ack lasts one clock and only with a request
``a_eg_empty_zero``, ``a_tau_...``   empty slots all zero
``a_eg_sat_full``, ``a_tau_...``     saturated slots have the field 16,383
``a_same_seed``                      both kinds of a slot on the same phi
``a_slots_in_rows``                  candidates only on valid rows
``a_slots_in_central_rows``          candidates only on rows 4 to 59
``a_rows_in_order``                  rows after row 0 come in order
===================================  ==============================================

Cover points
------------

``dv/cover/vy_cluster_cover.sv`` binds to the unit. It reads the ports and,
through the bind, the e/γ and tau seeds of the search before the forward rows
are dropped (``eg_seed``, ``tau_seed``) and the central flag of their row.
The two edge-row points now name the first and last central rows, because
rows 0 and 63 can no longer hold a candidate.

==================================  ==========================================================
cover point                         event
==================================  ==========================================================
``c_clus_row_first``                a candidate in row 4
``c_clus_row_last``                 a candidate in row 59
``c_clus_eg_refused_forward``       a forward tower that passes the seed test, the e/γ
                                    threshold and ``em``, dropped as forward
``c_clus_tau_refused_forward``      a forward tower that passes the seed test and the tau
                                    threshold, dropped as forward
==================================  ==========================================================

The other points of the file (phi wrap, ties, both kinds from one seed,
saturation and isolation outcomes, table port) are unchanged.

The unit itself carries four cover properties of the pile-up terms:

==================================  ==========================================================
cover property                      event
==================================  ==========================================================
``c_eg_iso_by_term``                an e/γ candidate above ``T`` and within ``T + term``
``c_tau_iso_by_term``               a tau candidate isolated only through its term
``c_eg_iso_full_large_term``        an e/γ candidate with ``T`` = 65,535 and a term of
                                    8,192 or more
``c_tau_iso_full_large_term``       the same for a tau candidate
==================================  ==========================================================

Status
------

The unit passes Verilator ``-Wall``, slang ``-Werror`` and the structural
check of ``make elab``, each on its own file list, without a warning. The
unit test ``unit/cluster`` of the ci suite passes on both seeds, the tests of
version 1.3 with all areas zero among them.

The formal configuration ``central_rows`` takes ``rho_i`` as a free input
and reads ``vy_cluster_rho.sv`` in its file list. Its proof task passed by
k-induction on the version 1.4 RTL.
