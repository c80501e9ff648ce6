Jet finder
==========

``vy_jet_finder`` turns conditioned tower rows into jet candidates. Row ``r``
of an event enters on ``row_ctl_i`` and ``row_towers_i``, and candidate row
``r`` leaves on ``row_ctl_o`` and ``cands_o`` exactly ``LAT_WINLM`` = 16
clocks later. ``row_ctl_o`` is ``row_ctl_i`` delayed by 16 clocks, so
``first``, ``last`` and the event tag follow the row. The block has three
units, fed with the same row stream:

* ``vy_window`` forms, for every centre, the 9x9 sum, the four 3x9 strips and
  the saturation OR of the window. It takes 12 clocks.
* ``vy_local_max`` runs the 80-neighbour tower test with the seed cut from the
  tower rows, then subtracts pile-up from the window sums, drops the jets of
  rows outside the seed row range and compacts the row into 18 slots. Its
  last four stages follow the window unit, so it adds 4 clocks.
* ``vy_jet_rho_term`` takes the event's ``RHO`` from ``rho_i`` and forms the
  pile-up term of each centre row for ``PU_MODE`` 1. It runs beside the
  window unit and adds no latency.

The window unit also gives the 9x9 sums of every centre row to the candidate
unit on ``wsum_ctl_o`` and ``wsum_o``, ``LAT_WSUM`` = 8 clocks after the row
enters. They are taken from the column sums 4 clocks before the jet path
forms its own 9x9 sums, which wait for the top strip. The em bit of the
towers is not used here.

The window unit registers its input before the line buffer, so the split
is 12 plus 4 rather than the 11 plus 5 of the latency budget. Nothing
stalls. The rows of an event must arrive back to back from row 0 to row 63,
and the next event may start once the 7 flush rows of the window unit are in.
In the chip row 0 of the next event comes 18 clocks after row 63, so 17
clocks without a row lie between, and the flush takes the first 7 of them.

Files:

==========================  ====================================================
file                        content
==========================  ====================================================
``vy_jet_finder.sv``        the two units, seed threshold per bank, stream checks
``vy_window.sv``            flush rows, column sums, phi sums, strips, saturation,
                            early 9x9 sums
``vy_window_rowdelay.sv``   row delay line on two one-port RAM banks by parity
``vy_local_max.sv``         pile-up, jet ET cut, seed row range, compaction
``vy_local_max_peak.sv``    80-neighbour tower test and seed cut
``vy_jet_rho_term.sv``      ``RHO`` capture, row area, term multiply
==========================  ====================================================

Ports
-----

The names and types are those that ``vy_l1t_top`` uses.

================  ===  ===========================  ==================================================
port              dir  type                         use
================  ===  ===========================  ==================================================
``settings_i``    in   ``finder_settings_t [1:0]``  ``seed_threshold``, ``seed_row_min``,
                                                    ``seed_row_max``, ``pu_mode`` and
                                                    ``rho_jet_area`` of the bank in the row tag
``rho_i``         in   ``rho_t``                    ``RHO`` and tag of each event, ``valid`` for
                                                    one clock at phase 82
``row_ctl_i``     in   ``row_ctl_t``                conditioned row control, rows 0 to 63 back to back
``row_towers_i``  in   ``ctower_row_t``             conditioned ET and saturation flag of 72 towers
``row_ctl_o``     out  ``row_ctl_t``                ``row_ctl_i`` delayed by 16 clocks
``cands_o``       out  ``cand_row_t``               slot ``s`` holds the candidate of phi ``4s`` to
                                                    ``4s+3``, all fields zero when there is none
``wsum_ctl_o``    out  ``row_ctl_t``                ``row_ctl_i`` delayed by 8 clocks
``wsum_o``        out  ``[N_PHI-1:0]``              9x9 sum of centre row ``wsum_ctl_o.row`` at
                       ``[WIN_SUM_W-1:0]``          every phi, zero while ``wsum_ctl_o.valid`` is low
================  ===  ===========================  ==================================================

Both new outputs come straight from flops of the window unit.

Pipeline
--------

Row ``c`` enters at clock ``t``. Centre row ``c`` needs tower rows up to
``c+4`` for its window and its tower test, and up to ``c+7`` for the top
strip, which arrives last and sets the pace.

=======  ===================================================  ==============================================
clock    window unit                                          local-maximum unit
=======  ===================================================  ==============================================
t+1      row ``c`` registered, written to the line buffer     row ``c`` registered, row maxima, early test
t+6                                                           below test of centre ``c``
t+7      9-row column sums of rows ``c-4`` to ``c+4``         peak bits registered, held for 5 clocks
t+8      9x9 sum of centre ``c`` on ``wsum_o``
t+10     column sums leave their 3-clock delay, 3-row sums
         of rows ``c+5`` to ``c+7``
t+11     three-phi sums
t+12     9x9 sum, four strips, window saturation
t+13                                                          sum of the four strips, largest strip
t+14                                                          pile-up (strips or ``RHO`` term), seed row
                                                              range of centre ``c``
t+15                                                          jet ET, candidate cut and seed row range
t+16                                                          compacted row on ``cands_o``
=======  ===================================================  ==============================================

Window sums
-----------

The window unit works on rows ``k`` = 0 to 70. After row 63 it feeds itself
7 zero rows (64 to 70), because the top strip of centre 63 ends at row 70.
Rows below 0 and above 63 are zero. The row index inside the unit has 7
bits, one more than a row field, so the flush rows count on to 70 and never
alias rows 0 to 6 of the next event. The index runs through the column
stage, the three-phi and nine-phi stages and both delay lines.

* **Line buffer.** Each row's 72 ET values (720 bits) are written to one of
  two one-port banks chosen by the row parity, at slot ``(k / 2) mod 5`` of
  the 7-bit index. In the same clock the row ``k-9`` is read from the other
  bank, since 9 is odd. Rows 0 to 70 are consecutive, so the parity
  alternates across the last row into the flush rows, and the next event
  starts reading only at its row 9. The bank depth depends on the distance
  and not on the rows of an event, so it stays 5. The saturation flags are
  not stored (see below).
* **Column sums.** The 9-row sum of every phi column adds row ``k`` and
  subtracts row ``k-9``. The 3-row sums add rows ``k``, ``k-1`` and ``k-2``
  from a two-row history.
* **Column saturation.** A 4-bit counter per column holds the number of rows
  since the last saturated tower, saturating at 9. The column is saturated
  for the window while the count is below 9.
* **Phi sums.** A 9-wide sum is built from three-phi sums at ``p-3``, ``p``
  and ``p+3``, one adder stage each, with phi wrapping modulo 72. The side
  strips need no adder of their own: the right strip of ``p`` is the
  three-phi sum of the 9-row columns at ``p+6`` and the left strip the one at
  ``p-6``.
* **Alignment.** The 9-row column sums of centre ``c`` are complete 3 clocks
  before the rows of its top strip are, so they wait in a 3-clock delay
  (1,008 bits a stage) before their phi sums. This is the narrowest point at
  which to wait.
* **Early sums.** A second 9-wide phi sum is taken from the column sums
  before that delay, for ``wsum_o``. It adds the nine columns ``p-4`` to
  ``p+4`` of each phi in one clock, with a ``vy_csa_tree`` of four 3:2 levels
  and a single 17-bit carry-propagate add, so it does not need the three-phi
  stage of the jet path. Row ``c+4`` enters at ``t+4``, is registered at
  ``t+5``, meets row ``c-5`` from the line buffer at ``t+6`` and completes the
  column sums at ``t+7``, which gives the 8 clocks of ``LAT_WSUM``. The
  centres 60 to 63 are completed by the flush rows 64 to 67. Rows that the
  window did not take (the rest of an event cut by a reset) leave with their
  control and zero sums.
* **Bottom strip.** The bottom strip of centre ``c`` is the top strip formed
  for centre ``c-12``. The top strips (1,080 bits per row) go into a second
  parity-banked delay line. It reads the strip of row ``k-11`` while writing
  row ``k``, and the data, one clock later, meet the top strip of row
  ``k+1``.

=================  =====  ================================================
value              bits   largest value
=================  =====  ================================================
9-row column sum   14     9,207
3-row column sum   12     3,069
9x9 sum            17     82,863
strip              15     27,621
=================  =====  ================================================

Local maximum
-------------

The tower test compares the centre ET ``E`` with rows of row maxima, so each
centre needs a handful of comparators instead of 80.

* For each row and phi the unit forms the pair maxima, and from them the
  maximum over ``p-4`` to ``p-1`` (left) and over ``p+1`` to ``p+4``
  (right). The nine-phi row maximum is one of left, ``E`` and right, picked
  by three compares made side by side (``E`` above left, ``E`` at least
  right, left at least right). The first two are also the row part of the
  early test. This replaces a chain of four 10-bit maxima, which was the
  latest path of the unit (see Checks).
* The row maxima of the last four rows are kept. Their maximum (the block
  maximum) is at once the maximum of the four rows above the centre now
  entering and of the four rows below the centre five rows back, so one
  block maximum serves both tests.
* When centre ``c`` enters, the early test asks for ``E`` above the left
  maximum, at least the right maximum, and above the block maximum of rows
  ``c-4`` to ``c-1``. Rows below row 0 are masked to zero there. Five clocks
  later ``E`` must be at least the block maximum of rows ``c+1`` to ``c+4``.
  Rows past 63 arrive as zero, which gives the same result as leaving them
  out, because the strict test against the left maximum already needs ``E``
  above zero.
* The seed cut ``E >= seed_threshold`` uses the bank in the tag of row
  ``c``. The peak bits (local maximum and seed) are held until the window row
  of centre ``c`` arrives.

After the window row arrives:

* The pile-up is the sum of the four strips less the largest, formed over
  two stages.
* The jet ET is the 9x9 sum less the pile-up. A candidate is kept when the
  centre is a peak, the jet ET is above zero and the centre row lies in the
  seed row range (below). Its ET (17 bits) and saturation flag are those of
  its window.
* Each slot takes the one kept candidate of its four phi and records its
  phi.

Pile-up from RHO
----------------

In ``PU_MODE`` 1 every centre of row ``c`` has the same pile-up, the term
``floor(RHO * rho_jet_area[c] / 2^18)``, so we form one product per row and
leave only a 2:1 select per centre in the local-maximum unit.

* **Capture.** ``rho_i.valid`` loads ``RHO`` and its tag into a single
  register, held until the next pulse. It is not double-buffered, because in
  the chip the pulse falls between the last read for the previous event and
  the first read for its own (table below).
* **Area.** The row control is delayed by 10 clocks from ``row_ctl_i``. The
  bank and row then pick the 16-bit area of the row, which is registered.
* **Multiply.** The first stage registers the two 24-bit partial products of
  ``RHO`` by the low and the high byte of the area. The second adds them and
  keeps product bits 31:18, the 14-bit term. The ``pu_mode`` bit of the row's
  bank follows the row through the three stages.
* **Select.** At ``t+13`` the term and the mode bit sit in registers beside
  the strip sums, and the pile-up register loads either the term or the
  three lowest strips. Its 17 bits hold either.

Everything after the pile-up register is shared by both modes. The latency
stays at 16 clocks, the jet ET is still the 9x9 sum less the pile-up with
the window's saturation flag, and with ``pu_mode`` 0 the outputs follow the
strip rule whatever the areas hold.

In the chip row ``c`` enters at phase ``78 + c`` and the pulse of its event
comes at phase 82. The term path then runs as follows, in phases of the
event (152 is phase 71 of the next event):

=========================  ========  =====  ======
step                       clock     row 0  row 63
=========================  ========  =====  ======
row enters                 ``t``     78     141
area registered            ``t+11``  89     152
partial products           ``t+12``  90     153
term and mode bit          ``t+13``  91     154
pile-up register           ``t+14``  92     155
candidates on ``cands_o``  ``t+16``  94     157
=========================  ========  =====  ======

The multiply reads ``RHO`` in clock ``t+11``. Row 63 of an event reads it at
phase 71 of the next event, 11 clocks before that event's pulse, and row 0
of the next event reads the new value at phase 89, 6 clocks after it is
registered. Row 63 of the previous event leaves on ``cands_o`` at phase 76,
also before the pulse. At the ports a pulse is taken by every row whose
``t+11`` comes after it, so with row 0 of an event at ``t0`` and of the event
before at ``t1``, its pulse must come in a clock from ``t1 + 74`` to
``t0 + 10``. Events 71 clocks apart, the closest that the window flush
allows, give ``t0 + 3`` to ``t0 + 10``, and the chip uses ``t0 + 4``.

The tag is kept for the assertions only. At the multiply of row 0 the
captured tag must equal the tag of the row, and every row in ``RHO`` mode
must read the ``RHO`` of its own event number.

Seed row range
--------------

A jet at centre ``(c, p)`` is declared only when
``seed_row_min <= c <= seed_row_max``, in addition to the local-maximum test,
the seed threshold and the jet ET above zero. Both fields come from the bank
named in the tag of the window row of centre ``c``, like every other setting.
With ``seed_row_min`` above ``seed_row_max`` no row is in the range and the
unit declares no jet. The reset range is 0 to 63, and 4 to 59 gives the jets
of the central rows only.

The range is applied last, after the whole test, and only to the jets of row
``c``. A row outside the range still takes part as a neighbour in the
80-neighbour test of the rows around it and in every window sum and strip, so
a tower outside the range can still stop a jet inside it.

The flag is formed from the row control of stage 1 and registered, so the two
6-bit compares and the bank select sit in a clock of their own and only an
AND joins the candidate cut at ``t+15``.

Resets and stale data
---------------------

Every running value restarts at row 0 of each event. The 9-row sums start
from zero, the line buffer and the strip delay return zero for rows before
row 0 without reading the RAM, the 3-row sums mask their history at rows 0
and 1, the saturation counters restart at row 0, and the tower test masks
the rows above row 0. Nothing of an earlier event, of the state before a
reset or of the power-up content of the RAMs reaches a sum.

Both units take rows only from the first row 0 after reset. The rest of an
event cut by a reset still passes on ``row_ctl_o`` with its tag, and all its
slots stay empty.

Control state takes the reset: the row controls of the three units, which
pass through the common delay line ``vy_delay`` with one tap per clock, the
valid bits and row indices of every stage, the flush row count, the peak and
keep bits, the seed row range flag, the ``RHO`` mode bits, and the rows since
the last saturated tower of each column. Sums, strips, ET values, areas,
partial products and terms are loaded every clock or with a valid row and
carry no reset. The captured ``RHO`` is reset to zero, so every term is zero
until the first pulse.

Choices left open by the specification
--------------------------------------

* ``cands_o`` is all zero whenever ``row_ctl_o.valid`` is low, and an empty
  slot has every field zero.
* Rows of an event cut by a reset give no candidates, as above.
* A jet that passes every test but the seed row range leaves no trace at the
  ports.
* ``wsum_o`` is all zero whenever ``wsum_ctl_o.valid`` is low, and for the
  rows of an event cut by a reset.
* Two candidates in one slot cannot occur under the tie rule. Should they
  occur, the lower phi is kept and the assertions below fire.
* An event without its own ``RHO`` pulse uses the last ``RHO`` taken, and
  the assertions below fire when it is in ``RHO`` mode.
* The term is taken from all 16 bits of ``RHO``. A value above 15.0, which
  the estimator never gives, still yields a 14-bit term.
* ``rho_i.good`` is not used here.

Assertions
----------

====================================  ========================================================
assertion                             checks
====================================  ========================================================
``a_row_latency``                     ``row_ctl_o`` equals ``row_ctl_i`` 16 clocks earlier
``a_first_is_row_0``                  ``first`` is set exactly on row 0
``a_last_is_last_row``                ``last`` is set exactly on row 63
``a_rows_in_order``                   rows of an event come one per clock from row 0
``a_no_row_while_flushing``           no new row while the flush rows are fed
``a_flush_past_last_row``             the window row index stops at row 70
``a_output_aligned``                  window results belong to the row on the window control
``a_wsum_latency``                    ``wsum_ctl_o`` equals ``row_ctl_i`` 8 clocks earlier
``a_wsum_aligned``                    early sums belong to the row on ``wsum_ctl_o``
``a_wsum_latency_budget``             the window's early-sum depth equals ``LAT_WSUM``
                                      (elaboration)
``a_window_valid``, ``a_window_row``  window rows arrive 12 clocks after their tower rows
``a_read_or_write``                   no bank of a delay line is read and written in one clock
``a_rows_in_order`` (delay line)      rows are written in sequence, so the slots hold
``a_row_max_of_three``                the three-way pick equals the maximum of left, ``E``
                                      and right
``a_maxima_apart``                    two maxima of one row are at least 5 phi apart
``a_one_max_per_slot``                no group of 4 phi holds two maxima
``a_one_candidate_per_slot``          compaction never meets two candidates
``a_candidates_in_rows``              candidates appear only on valid rows
``a_candidates_in_seed_rows``         candidates appear only on rows inside the seed
                                      row range of their bank
``a_rho_pulse``                       ``rho_i.valid`` lasts one clock
``a_rho_of_first_row``                at the multiply of row 0 the captured tag equals the
                                      row tag, for a row in ``RHO`` mode and for every
                                      event once a pulse has come since reset
``a_rho_of_own_event``                every row in ``RHO`` mode reads the ``RHO`` of its own
                                      event number (an event cut by a reset excepted)
``a_term_exact``                      the term equals ``rho_term`` of the package on the
                                      ``RHO`` and area that the multiply read
``a_mode_on_rows``,                   the ``RHO`` mode bit is set only on valid rows
``a_rho_mode_on_rows``
====================================  ========================================================

Storage
-------

====================  ===============  =============================================
storage               bits             held in
====================  ===============  =============================================
line buffer           2 x 5 x 720      RAM wrapper (3 macros of 64 x 256 per bank)
strip delay line      2 x 6 x 1,080    RAM wrapper (5 macros of 64 x 256 per bank)
window pipeline       about 15,600     flops
early 9x9 sums        1,224            flops
tower test            about 8,400      flops
pile-up and output    about 8,300      flops
``RHO`` term          169              flops
====================  ===============  =============================================

Cover points
------------

``dv/cover/vy_jet_finder_cover.sv`` binds to the unit. It reads the ports and,
through the bind, the jets of the local maximum before the seed row range
(``found``) and the range flag of the same stage (``seed_row2_q``).

====================================  ========================================================
cover point                           event
====================================  ========================================================
``c_jet_straddles_phi0``              a jet whose window wraps across phi 0
``c_jet_eta_first_row``               a jet in row 0
``c_jet_eta_last_row``                a jet in row 63
``c_tie_phi_earlier_wins``            a jet over an equal tower later in phi
``c_tie_eta_earlier_wins``            a jet over an equal tower in the next row
``c_wsum_first_row``                  a 9x9 sum above zero in row 0 on ``wsum_o``
``c_wsum_last_row``                   a 9x9 sum above zero in row 63 on ``wsum_o``
``c_jet_forward_negative``            a jet in rows 0 to 3
``c_jet_forward_positive``            a jet in rows 60 to 63
``c_jet_row_3``                       a jet in row 3
``c_jet_row_4``                       a jet in row 4
``c_jet_row_59``                      a jet in row 59
``c_jet_row_60``                      a jet in row 60
``c_jet_refused_by_seed_rows``        a jet that passes every test but the seed row range
``c_jet_single_seed_row``             a jet in the one row of a range with
                                      ``seed_row_min`` equal to ``seed_row_max``
====================================  ========================================================

Two more cover points sit in ``vy_local_max`` itself: ``c_rho_jet``, a jet
kept in ``RHO`` mode, and ``c_rho_term_above_sum``, a peak in ``RHO`` mode
whose 9x9 sum is below the term.

Checks
------

* Lint with Verilator (``-Wall``) and slang reports no warning, for the flop
  build and for the build on PDK macros.
* The unit testbench in ``dv/tests/unit/jet_finder`` compares every candidate
  row with the reference model in both pile-up modes, the seed row range and
  the forward rows included, and the top-level tests in ``dv/tests/top`` run the unit inside
  the chip. The line and branch figures of *Line and branch coverage* were
  measured on the 56-row RTL of version 1.1.
* The synthesis figures of the unit in *Synthesis results* (``make synth``,
  instance ``u_jet_finder``) and its layout in *Layout results*
  (``make pnr``) were also run on the version 1.1 RTL. The 64-row unit has
  one more bit in the window row index and the seed row range. It has been
  synthesized alone with the ``RHO`` path (below), and not laid out.
* The ``RHO`` path was first checked with a bench kept outside the
  repository, against the rule of the specification written out in Python:
  both banks in each mode, areas of 0, 1, 0x1440, 0x8000, 0xFFFF and random
  values, ``RHO`` from 0 to 0xFFFF, and events 71 and 81 clocks apart. The
  same bench made the tag assertions fire for a pulse with a wrong event
  number, one 12 clocks after row 0 and one 30 clocks before it.

The three-way pick of the row maximum was made for timing. The worst
register-to-register slack under ideal clocks, before and after it, is given
below. The unit-alone runs used the synthesis script of the project with the
unit as top, run by hand, since no make target synthesizes a single unit.

====================================  ===========  ==========
run                                   before (ps)  after (ps)
====================================  ===========  ==========
unit alone (by hand)                  131          518
whole design (``make synth``)         14 to 44     474
====================================  ===========  ==========

Both columns are from the RTL of the time, and the whole-design figure also
moved with changes elsewhere in the design. In the unit-alone run after the
change, the latest path was the row maximum into its register, followed by
the early test (661 ps) and the largest strip (723 ps).

The 64-row unit with the ``RHO`` path, synthesized alone the same way, meets
the clock at the slow corner with 450 ps to spare. The latest paths are the
partial products of the ``RHO`` multiply (450 ps) and the tower test into
the peak bits (457 ps). The select in front of the pile-up register keeps
1,608 ps.
