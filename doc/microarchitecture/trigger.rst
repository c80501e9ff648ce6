Pair masses, menu and throttle
==============================

The back end of the event path is three fixed pipelines. The pair-mass engine
takes the sorted jet list, the menu combines the masses with the sums and the
quality flags into 32 item bits, and the throttle turns those bits into the
decision. None of them stalls. Each takes its own settings struct of both
banks from the register block (``mass_settings_t``, ``menu_settings_t`` and
``throttle_settings_t``) and reads the bank named in its event tag. The pair-mass engine and the menu need list pulses at least 11
clocks apart and the throttle needs menu results at least 2 clocks apart.
The 81-clock event spacing always gives both.

=================  =========================  =============  ===================
unit               starts on                  clocks         result
=================  =========================  =============  ===================
``vy_pair_mass``   ``list_valid_i``           11 (LAT_PAIR)  ``masses_valid_o``
``vy_menu``        ``masses_valid_i``         3 (LAT_MENU)   ``menu_valid_o``
``vy_throttle``    ``menu_valid_i``           3              ``decision_o.valid``
=================  =========================  =============  ===================

Every result is a one-clock valid pulse, and its data is held until the next
pulse of the same unit.

Pair-mass engine
----------------

The list and its tag are captured on ``list_valid_i``. In the same clock
each of the 12 jets takes its eta position ``u`` from its row through the
package table ``ETA_POS`` (64 entries of 7 bits), so the lookup is built 12
times and not once per pair. The captured list and positions feed 66 copies
of ``vy_pair_mass_pair``, one per pair, followed by ``vy_pair_mass_windows``
for the window counts and the maximum. The arithmetic follows the
specification bit for bit. We split it so that no path through a stage holds
more than one wide carry-propagate adder.

=====  ======================  ==============================================
clock  unit                    work
=====  ======================  ==============================================
1      ``vy_pair_mass``        capture list and tag, eta position of every
                               jet
2      pair                    dEta from the two positions, wrapped dPhi,
                               cosh and cos tables, 16 partial products of
                               the ET product reduced to a sum and a carry
                               row
3      pair                    ET product (32-bit add), cosh mantissa shifted
                               by its exponent plus ``B16 << 10`` (37 bits)
4      pair                    both normalizing shifts by 16 and 8 (product)
                               and by 32, 16 and 8 (factor)
5      pair                    both shifts by 4, 2 and 1, product mantissa of
                               24 bits, factor mantissa of 18 bits, code
                               exponent
6      pair                    18 partial products of the 24x18 mantissa
                               product, reduced to a sum and a carry row
7      pair                    carry-propagate add (42 bits)
8      pair                    code, with saturation and clamping
9      windows                 window hits, maximum over groups of 4 (66 to
                               17 codes)
10     windows                 window counts, maximum of 17 to 5 codes
11     ``vy_pair_mass``        maximum of 5, output register
=====  ======================  ==============================================

No clock holds a carry chain longer than 37 bits, apart from the 42-bit add of
clock 7. The ET product used to take a whole 16x16 multiplier with its own
final add in clock 2, behind the fan-out of the captured list to 11 pairs, and
left 102 ps in full-chip synthesis (``make synth``). Its partial products are
now reduced without carry propagation, and the add shares clock 3 with the
factor. The tables moved into clock 2 beside the product rows, and the
normalizing shifts are split over clocks 4 and 5. The shift steps are the same
as in one log shifter, only registered after the step by 8, so the mantissas
and zero counts are exactly those of the specification. One function takes
both shifts. The 32-bit product enters it left-aligned in the 37-bit field of
the factor, and each call names its steps, so the product never takes the
shift by 32 (a zero product gives code 0 in any case).

The code exponent is formed early. With ``zp`` and ``zf`` the leading-zero
counts of the 32-bit product and the 37-bit factor, ``E + 16`` is
``58 - zp - zf`` plus the top bit of the 42-bit product, so the last pair
stage only adds one bit and applies the clamps. The coarse counts are taken off in clock 4 and
the fine ones in clock 5. The product is zero exactly when one of the two ET
values is, so that flag is taken from the jets in clock 2. A saturated valid
pair takes all ones ahead of every other rule, an invalid pair has code 0 and
dEta 0, and a zero product or factor gives code 0.

The tables live in ``vy_mass_tables_pkg``, which
``scripts/gen_mass_tables.py`` writes with the rounding rules of the
specification. The cosh table has 96 entries (dEta 0 to 95) and is padded
with zeros to 128, so that every 7-bit index reads a defined value, and the
37-entry cos table is padded to 64 for its 6-bit index. The generator also
derives the index widths, the exponent field and the factor width
``FACTOR_W`` from the entries, and the pair takes them from the package. The
invalid-pair path also forces both indexes to zero. The generator stops if
any entry lies within 1e-6 of a rounding or exponent boundary, where float64
and exact evaluation could disagree. The closest entry is 8.4e-4 away.

The 24x18 multiply has its two stages as carry-save reduction and final
add. The reduction is the common carry-save tree ``vy_csa_tree``, six levels
of 3:2 compressors from 18 rows to 2, which also reduces the 16 rows of the
ET product in clock 2. A first version with two 24x9 multipliers in one stage and their
sum in the next missed the clock by 341 ps in full-chip synthesis, because
each multiplier carried its own ripple adder. The true product is below
2^42, so adding the two rows modulo 2^42 is exact.

Window hits need a valid pair, ``M2_LOW <= code <= M2_HIGH`` and
``DETA_LOW <= dEta <= DETA_HIGH``, with 7-bit dEta cuts that reset to 0 and
95. Each window count is the population count
of its 66 hits, taken by the common ``vy_popcount`` (full adders on groups of
three hits, then a balanced adder tree). The maximum is taken over all 66 codes in levels of four, each
by six compares in parallel and a one-hot select. A tree of two-input
maxima needed three levels in one stage and missed the clock by 89 ps. Invalid pairs carry code
0, so it equals the maximum over the valid pairs, and it is 0 when no pair is
valid.

The pair codes are read by the output register three clocks after they
settle, without delay registers of their own, and every pair gives its dEta
from its first stage, without carrying it down the pipeline. This is safe
because the captured list does not change until the next event.
``a_list_spacing`` checks that list pulses are at least 11 clocks apart, and
``a_list_held`` that the list at the output load is the one captured. The list
pulse reaches the output load and ``masses_valid_o`` through the common delay
line ``vy_delay``.

dEta path
~~~~~~~~~

The positions run from 4 (row 0) to 99 (row 63), so dEta is the 7-bit
difference of two positions, 0 to 95. Rows 4 to 59 sit at ``row + 20``, so
two central jets get their row difference, as in version 1.1. The lookup
sits behind the list port in clock 1 and the subtract in front of the cosh
table in clock 2, so neither adds a clock and ``LAT_PAIR`` stays 11. dEta
leaves the pair from its clock 2 register and is 0 for an invalid pair,
whose index is forced to zero. ``a_position_of_row`` checks every captured
position against ``eta_position()`` while an event is in flight.

Widths
~~~~~~

The cosh term at dEta 95 is about 1,942, so the aligned sum ``F`` of the two
terms needs 37 bits, 11 integer and 26 fraction bits (33 bits for a largest
term of 58.9 in version 1.1). The other widths follow from it:

===========================  ============  ===================================
quantity                     width         range
===========================  ============  ===================================
eta position, dEta           7 bits        4 to 99, 0 to 95
cosh table index             7 bits        96 entries, 128 with zero padding
cosh exponent ``e_A``        5 bits        0 to 19 (4 bits, 0 to 14 before)
factor ``F``                 37 bits       below 1,945 times 2^26
factor leading zeros         6 bits        0 to 36
product leading zeros        6 bits        0 to 31
code exponent (internal)     8 bits        signed, -9 to 59
code exponent ``E + 16``     6 bits        8 to 59 for a nonzero code
===========================  ============  ===================================

Only the factor, the cosh index and the exponent field grow. The shift of
``m_A`` by ``e_A`` reaches bit 36, the top of the factor field, so no
alignment bit is lost. The normalizing shift already had a step by 32 and
covers 36 zeros without another step. The mantissas, the 24x18 product and
the 24-bit code keep their widths, and ``M2_BIAS`` stays 16.

Accuracy
~~~~~~~~

We checked the datapath offline with a bit-exact model of the pair stages
against float64. The model reads the generated package, and its tables agree
with a 200-bit evaluation of the rounding rules. Its codes agree with the
specification's steps for 248,640 pairs and with ``vy_pair_mass_pair`` in a
Verilator run of 14,208 pairs (every dEta 0 to 95 and dPhi 0 to 36,
invalid and saturated pairs among them). Over every dEta and dPhi with dEta
or dPhi at least 5 and 45,451 ET pairs from 1 to 65,535, the worst relative
error is 6.8e-5 (2^-13.8), at dEta 5 and dPhi 1, against the limit of
2^-11. Pairs with both dEta and dPhi below 5 reach 1.5e-3, as in version
1.1, but two jets are never that close. The largest value that does not
saturate, two jets of ET 65,535 at dEta 95 and dPhi 36, is 1.6696e13 with
code 0xEFCBD6, 2.8e-6 from float64. The unit test
``accuracy_every_row_pair`` repeats the float64 comparison in simulation for
every pair of rows.

Record fields of the masses
---------------------------

``vy_jet_out`` writes the masses into the 59-word record as before. Word 0
carries the format number ``REC_FORMAT`` (2) in bits 23:20, so that a reader
can tell the 64-row numbering from version 1.1. Words 14 to 46 carry two
pairs each, pair ``2(w - 14)`` in bits 31:0 and the next in bits 63:32. In
each half dEta fills bits 30:24 and the code bits 23:0, and bit 31 is zero.
Word 11 holds the maximum code in bits 23:0, and word 12 the eight 7-bit
window counts.

Trigger menu
------------

The eight jet-count conditions are evaluated on ``list_valid_i`` from the
list and the bank of its tag, and held. The eight e/γ and eight tau
conditions are evaluated the same way on ``eg_valid_i`` and
``tau_valid_i``, each from its own list and the bank of its own tag. The
candidate lists of an event come no later than its jet list, and the next
event's lists come long after this event's masses, so one count register per
condition is enough. The rest runs from ``masses_valid_i``, which comes in
the same clock as ``sums_valid_i``.

=====  ==================================================================
clock  work
=====  ==================================================================
1      item terms from jet, e/γ and tau counts, ``HT_PASS``, ``MHT_PASS``,
       window counts and the quality flags of ``cond_event_i``, prescale
       ratios loaded
2      fractional prescalers (``vy_prescaler``, one per item)
3      item mask, output register
=====  ==================================================================

The prescaler adds 256 to its 24-bit accumulator on every event in which
its item is true, and passes when the sum reaches the ratio (at least 256).
The sum is 25 bits wide. The accumulator always stays below the larger of the
old and the new ratio, so a ratio lowered by a commit cannot overflow it.
The item then passes on consecutive true events until the accumulator
drops below the new ratio. Accumulators clear only at reset.

Each prescaler loads ``excess = max(RATIO, 256) - 256`` in clock 1, from
the bank of the event, together with the item terms. The bank does not change
while the event is in flight, so this is the ratio that clock 2 used to read.
With it, ``acc + 256 >= ratio`` becomes ``acc >= excess`` and the remainder
becomes ``acc - excess``, so clock 2 starts from registers and holds one
24-bit compare and one subtract. Reading the ratio in clock 2 put the bank
select, the clamp and a 25-bit carry chain behind the settings port.

Throttle
--------

The throttle has 33 ``vy_bucket`` instances (items 0 to 31, the global bucket
last) and four ``vy_trigger_rule`` instances.

=====  ==================================================================
clock  work
=====  ==================================================================
1      capture fired items and tag, ``COST_BASE``, ``COST_PER_TOWER``,
       ``zs_count``, and the bucket and rule settings of the event's bank
2      tick of every bucket: ``level = min(level + CREDIT, DEPTH)``,
       ageing of the rule histories, event cost
       ``COST_BASE + COST_PER_TOWER * zs_count``
3      eligibility, rule check, busy, accept, and the charge of the global
       bucket and of every eligible item bucket on accept
4      decision register (``decision_o.valid``)
=====  ==================================================================

The tick and the charge fall in different clocks, so a bucket level is only
ever written by one of them. Levels are 24 bits and clear at reset.

Every setting the throttle uses is registered in clock 1 from the bank of
the event. The bank holds still while the event is in flight, so the values
are those that clocks 2 and 3 used to read from the settings port, and no
path from the port goes further than these registers. The cost is first
needed in clock 3, so its multiply and add take clock 2 from registered
operands.

Clock 3 runs from the bucket levels and the cost through the accept to the
charge of every bucket. Each bucket compares its level with the cost in two
halves of 12 bits, decided side by side. Synthesis gates the cost with the
charge ahead of the subtract, which puts the accept in front of the carry
chain, so the subtract is also split. The upper half is formed for both
borrows of the lower half and picked by it. Both splits give exactly the
full-width results.

A rule keeps the ages, in events, of the last 16 accepts, newest first. Every
tick adds one to each age, stopping at 4,095, the longest window. An accept
shifts in an age of 0. At the decision the ages count from the earlier
accepts to this event, so fewer than ``N`` accepts fell in the ``W - 1``
events before it exactly when entry ``N - 1`` is empty or at least ``W`` old.
The history records every accept, whether or not the rule is enabled. A rule
that is enabled or reprogrammed in a run is then checked against the real
past.

``daq_busy_i`` passes through ``vy_sync2``. The decision uses the synchronized
level in clock 3, which is ``daq_busy_i`` as sampled by the rising edge that
ends the ``menu_valid_i`` clock (phase 180 of the event, three clocks before
the decision at phase 183).

The decision carries ``eligible`` for every event, accepted or not. The veto
bits are set only for an event with at least one fired item that was not
accepted. Each bit shows one cause that held (busy, rule, global bucket, no
eligible item), and several can be set together.

Choices made in the design
--------------------------

The specification first left these cases open. We made the choices below,
and the specification now states each of them.

* ``RULE_MAX`` of 0 on an enabled rule blocks every accept. A value above 16
  acts as 16, so a rule never lets more through than programmed.
* ``RULE_WINDOW`` of 0 behaves like 1. With ``N`` of at least 1 the rule
  then never blocks.
* The maximum code is 0 for an event with no valid pair.
* DAQ busy is sampled at the point given above.

Assertions
----------

==========================  ====================================================
assertion                   checks
==========================  ====================================================
``a_masses_latency``        masses valid exactly 11 clocks after each list
``a_masses_from_list``      no masses valid without a list 11 clocks before
``a_count_bounded``         window counts at most 66
``a_max_covers_pair``       maximum code not below any pair code
``a_invalid_pair_empty``    invalid pair has code 0 and dEta 0
``a_position_of_row``       captured eta position equals ``eta_position()`` of
                            the captured row while an event is in flight
``a_code_exponent_bound``   a valid code below all ones has exponent at most 59
``a_product_normalized``    42-bit mantissa product has bit 41 or 40 set
``a_product_rows``          sum and carry rows of the ET product add up to the
                            product of the two ET values
``a_mantissas_normalized``  both mantissas have their top bit set unless the
                            code is forced to zero
``a_list_held``             captured list unchanged from capture to the
                            output load
``a_sums_with_masses``      sums and masses arrive in the same clock
``a_cond_event_tag``        conditioner tag matches the event
``a_eg_tag``                e/γ counts held for the event of the masses
``a_tau_tag``               tau counts held for the event of the masses
``a_menu_latency``          menu result exactly 3 clocks after the masses
``a_held_fits``             prescaler sum fits when the item does not pass
``a_remainder_fits``        prescaler remainder fits when the item passes
``a_level_after_tick``      bucket level at most ``DEPTH`` after the tick
``a_level_after_charge``    bucket level at most ``DEPTH`` after the charge
``a_charge_covered``        a bucket is charged only when it holds the cost
``a_rate_bound``            bytes charged in any 8 events at most
                            ``8 * CREDIT + DEPTH``, once credit and depth have
                            been the same for 8 ticks
``a_within_limit``          on accept, fewer than ``N`` earlier accepts younger
                            than ``W``, counted apart from the rule logic
``a_one_decision``          one decision exactly 3 clocks after each menu result
``a_decision_from_menu``    no decision without a menu result
``a_veto_has_cause``        a fired event that was refused names a cause
==========================  ====================================================

The pair pipeline and the maximum tree keep their data in registers without
reset. Their valid bits, the saturation, zero-product and forcing flags of
every pair, the window hits and counts and the output tag are reset, and every check on
the data is qualified by a valid pulse. The force-zero flags reset set, which
is their value with no valid pair in the pipeline, so the checks on the
normalized mantissas stay quiet until the first list arrives.

Formal proof of the code exponent
---------------------------------

The saturation compare of the code stage (an exponent above 62 gives all
ones) is a guard. Two 16-bit ETs give a product below 2^32 and the largest
angular factor is about 1,944, so m² is below 2^44 and the code exponent is
at most 59.

``formal/pair_mass`` proves for one ``vy_pair_mass_pair`` with free jets and
free positions that a valid code never carries exponent 62, and that a valid
code below all ones has exponent at most 59, by k-induction at depth 9 (about
12 seconds, ``make formal``). With the bound set to 58 the proof fails, so 59
is reached. The ``cover`` task reaches exponent 59, a nonzero code at dEta 95
and a saturated pair at depth 8. The same properties are the assertions
``a_code_below_saturation`` and ``a_code_exponent_bound`` of the lane. The
proof also shows that mutant row 44, which moves that compare to 62 itself,
cannot change any output.

Every configuration of ``formal/pair_mass``, ``formal/jet_out`` and
``formal/bucket`` has a ``cover`` task beside its proof, and each task has a
time limit of 600 seconds. A task that reaches its limit ends as a timeout,
which SymbiYosys reports with a non-zero exit, so ``make formal`` fails it.

Formal proof of the bucket
--------------------------

``formal/bucket`` proves ``vy_bucket`` at 8-bit levels and depth, a 4-bit
credit and a 6-bit cost with SymbiYosys (``sby -f bucket.sby prove``). The
harness drives the bucket as the throttle does. Credit and depth are fixed,
the cost is free, ticks come at any time, and a charge comes at most once per
event, in the clock after its tick, and only when the bucket holds the cost.
It proves, for every reachable state:

* the level is at most the depth at all times, and after every tick,
* a charge never raises the level, so the level cannot wrap below zero,
* the bytes charged in any 4 consecutive events are at most
  ``4 * CREDIT + DEPTH``.

The byte bound alone is not inductive. The harness therefore also proves it
for the newest 1, 2 and 3 events with the level added
(``level + charged <= (j + 1) * CREDIT + DEPTH``), and with those the proof
closes by k-induction at depth 2 in about 30 seconds (``make formal``). The
``cover`` task shows a charge that empties a full bucket and a window that
takes more bytes than the depth. The depth rule of the specification is not
needed for these bounds, so the harness does not assume it.

Checks
------

Verilator ``-Wall`` and slang report nothing in these files, alone or in a
unit-level run.

Each unit was synthesized alone with the project synthesis script run by hand
with the unit as top (ASAP7 slow corner, RVT, 2,772 ps, ideal clocks), since
no make target synthesizes a single unit. Synthesis used the spare slack to
reduce area. The slack column is the worst endpoint. The menu and throttle
rows predate the operand registers described above, and the menu row also
predates the e/γ and tau terms. The figures of the current
RTL are in *Synthesis results* (``make synth``) and *Layout results*
(``make pnr``).

===============================  ========  =========  ==========
unit                             cells     registers  slack (ps)
===============================  ========  =========  ==========
``vy_pair_mass``                 271,640   32,137     420
``vy_menu``                      15,146    986        293
``vy_throttle``                  14,290    1,761      103
===============================  ========  =========  ==========

The worst paths are the settings port into the window hits, the prescaler
update and the bucket charge. The pair-mass row is of version 1.2, from the
same script with the unit as top. Its new paths keep a wide margin: the
position lookup behind the list port has 1,148 ps of slack, the position
difference into the cosh table 789 ps and the 37-bit factor add 516 ps.
Synthesis also estimates 161 ps to spare once wires, clock tree and port
buffers are counted. Version 1.1 gave 258,127 cells, 31,663 registers and
447 ps in the same kind of run, so the forward rows cost 5% of the unit,
mostly the four extra factor bits in clocks 3 and 4 and the 84 position
bits.

With the 16x16 ET product in one stage, an earlier version gave 232,503
cells, 30,213 registers and -37 ps, the product being the worst path. The
split pipeline cost 8% of the unit's area, mostly the carry row of the ET
product and the wider registers of clocks 3 and 4, less the dEta registers
that are no longer carried down the pipeline.

The unit testbenches in ``dv/tests/unit/pair_mass``, ``dv/tests/unit/menu``
and ``dv/tests/unit/throttle`` run in the ci suite (seed 1, ``make test``) and
the long suite (seeds 2 and 3, ``make test-long``). They test the smallest
mass pair, saturated and unsaturated pairs at dEta 95, dEta of forward and
boundary pairs in window cuts, every pair of rows against float64, lists 11
clocks apart, prescaler
ratio changes, the 125-event steady state, depth and credit edges, trigger
rules, busy and the veto causes, and a reset in mid-event for each unit. The
line and branch coverage of these files is in *Line and branch coverage*
(``make coverage``).
