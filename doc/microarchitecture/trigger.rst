Pair masses, menu and throttle
==============================

The back end of the event path is four fixed pipelines. The pair-mass engine
takes the sorted jet list, the trijet unit adds the pair masses of the first
six jets into triplet masses, the menu combines the masses with the sums and
the quality flags into 32 item bits, and the throttle turns those bits into
the decision. None of them stalls. Each takes its own settings struct of both
banks from the register block (``mass_settings_t``, ``trijet_settings_t``,
``menu_settings_t`` and ``throttle_settings_t``) and reads the bank named in
its event tag. The pair-mass engine, the trijet unit and the menu need list
pulses at least 11 clocks apart. The throttle needs the conditioner's event
pulse of each event at least 3 clocks before its menu result and at least 1
clock after the previous decision, so its menu results come at least 5 clocks
apart (section *Throttle*). The 81-clock event spacing always gives all of
these.

=================  =========================  ===================  ===================
unit               starts on                  clocks               result
=================  =========================  ===================  ===================
``vy_pair_mass``   ``list_valid_i``           8 (LAT_PAIR_CODES)   ``pairs_valid_o``
``vy_pair_mass``   ``list_valid_i``           11 (LAT_PAIR)        ``masses_valid_o``
``vy_trijet``      ``pairs_valid_i``          3 (LAT_TRIJET)       ``trijets_valid_o``
``vy_trijet``      ``trijets_valid_o``        2 (LAT_TRIJET_MAX)   ``max_valid_o``
``vy_menu``        ``masses_valid_i``         1 (LAT_MENU)         ``menu_valid_o``
``vy_throttle``    ``menu_valid_i``           1 (LAT_THROTTLE)     ``decision_o.valid``
=================  =========================  ===================  ===================

Every result is a one-clock valid pulse, and its data is held until the next
pulse of the same unit. The energy sums run beside the pair-mass engine
(*Jet calibration, sorting and energy sums*, section *Energy sums*) and give
the MHT direction and the jet angles with the other sums. In the phases of
the event:

==========================================================  =====  ===========
point                                                       phase  from list
==========================================================  =====  ===========
event list (``PHASE_LIST``)                                 168    0
pair codes and dEta on ``pairs_o``                          176    8
masses, sums, ``MHT_PHI``, ``DPHI_MHT``, trijet counts      179    11
menu result (``PHASE_MENU``)                                180    12
largest trijet code                                         181    13
decision (``PHASE_DECISION``)                               181    13
==========================================================  =====  ===========

Only the record needs the largest trijet code. The code comes in the same
clock as the decision, and the record writes its word after the decision, so
it holds back neither the menu nor the decision.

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

Pair outputs
~~~~~~~~~~~~

The trijet unit takes the result of every pair in the clock it is formed.
``pairs_valid_o`` is tap 8 of the valid delay line that drives the output load
(``LAT_PAIR_CODES``, list + 8), and ``pairs_o`` is wired from the pair
registers as they stand: the valid bit and the code from the clock 8 register,
and dEta from the clock 2 register. No logic and no register were added for
it.

The fields therefore change at different times. Valid bits and codes stand
from list + 8 until 8 clocks after the next list, and dEta from list + 2
until 2 clocks after the next list. Both are stable at ``pairs_valid_o`` and
for the three clocks up to the output load, but a reader must sample them at
the pulse.

============================  ================================================
assertion                     checks
============================  ================================================
``a_pairs_latency``           pair pulse exactly 8 clocks after each list
``a_pairs_held``              pair results stable for the 3 clocks after the
                              pulse
``a_pairs_code_as_masses``    the codes of the masses are those of the pair
                              pulse 3 clocks before
``a_pairs_deta_as_masses``    the same for dEta
``a_pairs_valid_of_jets``     a pair is valid exactly when both captured jets
                              are
============================  ================================================

Trijet unit
-----------

``vy_trijet`` forms the codes of the 20 triplets of the first six listed
jets, counts them in four windows and finds the largest. For massless jets the
m² of a triplet is the sum of the m² of its three pairs, so the unit needs no
multiplier and no table. It adds the three pair codes as floating values, in
the pair code format, from ``pairs_o`` of the pair-mass engine.

==============================  ==============================================
file                            content
==============================  ==============================================
``rtl/trig/vy_trijet.sv``       list capture, ET and dEta cuts, window counts,
                                output registers
``rtl/trig/vy_trijet_sum.sv``   code of one triplet from its three pair codes,
                                two stages, 20 instances
``rtl/trig/vy_trijet_max.sv``   largest of the 20 codes, two stages
==============================  ==============================================

The file list is ``rtl/trig/vy_trijet.f``. Each clock below is counted from
the list clock and names the logic in that clock and the registers that it
loads at the end of it.

=========  ======================================  ============================
clock      work                                    registers
=========  ======================================  ============================
list       valid bit of jets 0 to 5, their ET      tag, 6 valid bits, 4 x 6 ET
           against ``ET_MIN`` of every window in   flags, held until the next
           the bank of ``list_tag_i``              list
list + 8   sum stage 1 of each triplet: exponent   per triplet: valid,
           differences, largest term, alignment,   saturated, exponent (6),
           saturated flag. The 15 pair dEta        three aligned mantissas
           against ``DETA_MAX`` and the window     (3 x 18). Window selection
           selection of each triplet               (4 x 20), held
list + 9   sum stage 2: three-term add,            per triplet: code (24)
           normalization, code
list + 10  stage 3: each code against              20 codes, 4 window counts
           ``M2_LOW`` and ``M2_HIGH`` of every     (4 x 5), tag
           window, AND with the selection,
           count of 20 per window
list + 11  ``trijets_valid_o``. Largest of each    5 group maxima
           group of four codes
list + 12  largest of the five                     largest code, held
list + 13  ``max_valid_o``
=========  ======================================  ============================

The stage strobes are the five taps of a ``vy_delay`` of ``pairs_valid_i``.
The unit holds 2,537 flops, 1,720 of them in the 20 sums. The ET cut is taken
once per jet at the list, and the dEta cut once per pair at the pair pulse,
so each triplet only ANDs three flags of each kind. A triplet is valid when
its three captured jets are, and ``a_pair_valid_of_jets`` checks that the
pair pulse agrees.

Sum
~~~

Stage 1 forms the six ordered differences of the three 6-bit exponents at 7
bits, all in parallel. The borrow of each difference is the compare, so the
largest term is known as a one-hot (the first of equals) without a maximum
tree, and the shift of each term is the difference to the largest, picked by
the one-hot. Each mantissa goes through an 18-bit right shift with a 6-bit
amount, which gives zero for a shift of 18 or more. The largest exponent is
picked by the same one-hot. A code of all ones on any of the three pairs sets
the saturated flag.

Stage 2 adds the three aligned mantissas in one carry-save row and a 20-bit
add. Beside the add it forms ``E``, ``E + 1`` and ``E + 2`` with their compares
against 62, and the zero test as an OR of the aligned terms. The three terms
cannot wrap 20 bits, so the sum is zero exactly when every term is, and the
test does not wait for the carry chain. The top two bits of the sum then pick
the shift and the exponent, and the code is chosen in this order: invalid
triplet 0, saturated all ones, zero sum 0, exponent above 62 all ones, else
``{E', m}``. The code register loads every clock and holds 0 in every clock
that does not follow a valid triplet.

Windows and largest code
~~~~~~~~~~~~~~~~~~~~~~~~

A triplet is selected by a window when it is valid, its three jets pass
``ET_MIN`` and its three pairs pass ``DETA_MAX``. The largest pair dEta of a
triplet is at most the limit exactly when all three are. The selection is
registered at the pair pulse, so that stage 3 holds only the code compares and
the count. Stage 3 compares each code with both limits of each window, ANDs
the selection and counts the 20 hits with ``vy_popcount``. The dEta cut and
the code limits read the bank of the tag captured at the list. The commit
rules keep that bank unchanged while the event is in flight.

The largest code is taken over all 20 codes in two levels, each by compares
in parallel and a one-hot select: six compares in each group of four, then
ten over the five group maxima. Invalid triplets carry code 0, so the result
is the maximum over the valid triplets and 0 when none is valid. The group
maxima load every clock, and the last level loads on its strobe and holds.

The triplet codes and the group maxima carry no reset. The list capture, the
selection, the sum valid and saturated flags, the window counts, the output
tag, the largest code and the strobes take the reset. Every check on the
codes is qualified by a valid pulse.

Timing
~~~~~~

On paper the longest clock is stage 3. The bank bit of the captured tag
selects the two 24-bit limits of every window, which fan out to 160 compares,
and the hits of a window go through a 20-input count into the count register.
Stage 1 holds a 7-bit subtract, the one-hot and an 18-bit shifter. In the
designer's synthesis of the unit alone, a build-folder run at goal speed with
a script of its own, made before the commit and not repeated for these notes,
the latest path ran in stage 3 from the captured tag to a count register and
arrived after about 890 ps of the 2,772 ps period.

Proof of the sum
~~~~~~~~~~~~~~~~

``formal/trijet`` proves ``vy_trijet_sum`` with a 6-bit mantissa and a 4-bit
exponent (``MANT_W`` and ``EXP_W``, 18 and 6 in the product) by k-induction
at depth 4, with a cover task at depth 6 (``make formal``). The reference is
the rule of the specification written in plain integer arithmetic. The three
codes and the valid bit are free, including mantissas without their top bit
and exponents up to the top of the field, which no pair gives. The
designer's run of the proof passed in about 16 seconds.

The proof speaks for the product width because the module has no width of
its own. The sum is ``MANT_W + 2`` bits, the saturation limit is
``2^EXP_W - 2``, and the differences, shifts and exponent steps take their
widths from the two parameters. At 6 and 4 every case of the rule occurs.
Exponent differences up to 15 shift a 6-bit mantissa out entirely, as
differences up to 63 do at 18 bits. Sums need each of the three normalizing
shifts, an exponent step can pass the limit, and a saturated input meets all
of these. The cover task reaches each of them. A fault that shows only at 18
and 6 bits, such as a literal of the wrong width, is outside the proof. The
full-width module is checked in every simulation by ``a_sum_fits``,
``a_normalized`` and ``a_largest_unshifted``.

MHT direction
-------------

``vy_energy_sums`` forms ``MHT_PHI`` in its submodule ``vy_mht_direction``
and the column distance of every listed jet to it in its own output stage.
The components leave the adder tree of the sums in a register loaded at the
end of clock ``c+5`` (``c`` the list clock, as in the pipeline of the sums),
and the direction takes four clocks, so the distances fit the clock of the
output load and ``LAT_PAIR`` stays 11. There is no divider and no loop, only
constant multiplies and compares.

=======  ==========================================  ==========================
clock    work                                        registers
=======  ==========================================  ==========================
c+6      quadrant from the signs and zero tests,     zero flag, octant flag,
         both negations and the octant compare       quadrant, larger and
         side by side, larger and smaller folded     smaller component
         component                                   (21 bits each)
c+7      eight tangent products as sum and carry     upper 21 bits of both
         rows, low 20 bits of each added             rows, low carry and exact
                                                     flag per tangent, column
                                                     base ``18n`` or
                                                     ``18n + 9``
c+8      upper bits added                            high part ``H`` of every
                                                     product
c+9      eight compares with the smaller             ``MHT_PHI``
         component, count, column
c+10     column distance of the 12 list entries      output register of the
                                                     sums
=======  ==========================================  ==========================

The octant is taken from the unfolded components, so that its compare runs
beside the negations. Depending on the quadrant it is ``Y < X``,
``X + Y > 0``, ``X < Y`` or ``X + Y < 0``. The zero vector falls into the
last quadrant and its column is forced to 0 in ``c+9``. The direction
pipeline holds 645 flops, and only its four valid bits take the reset. The
output register of the sums is reset and loads on the valid pulse, as
before.

Tangent products and ties
~~~~~~~~~~~~~~~~~~~~~~~~~

Below the diagonal the rule tests ``y * 2^20 >= x * T[k]`` with ``x`` the
larger component, and on or above it ``x * 2^20 <= y * T[k]`` with ``y`` the
larger. Both sides therefore multiply the larger component by the eight
tangents, and one set of products serves every octant. Each product is the
larger component shifted to every set bit of its constant tangent, 7 to 16
rows (16 for tan 25°), reduced by ``vy_csa_tree``. The tangents come from
``scripts/gen_trig_tables.py`` as ``MHT_TAN`` in ``vy_trig_tables_pkg``.

With ``H`` the product divided by 2^20 and rounded down (its bits from 2^20
up, which fit 21 bits), a bin on or above the diagonal counts when the smaller
component is at most ``H``. This is exact because the component is an integer.
Below the diagonal the test is ``>=``, and it needs to know whether the
product is a whole multiple of 2^20. The bin counts when the smaller component
is above ``H``, or equal to ``H`` with the low 20 bits of the product zero.
Those bits are added in ``c+7`` for their carry in any case, and a zero test
of the result gives the exact flag. An exact tie needs a larger component that
is a multiple of 2^18, because no tangent holds more than two factors of 2.

The column is the count of the bins plus the base, ``18n`` below the
diagonal and ``18n + 9`` on or above it.

In the designer's synthesis of ``vy_energy_sums`` alone, with a copy of the
project script in the build folder before the commit and not repeated for
these notes, the worst endpoint was the exact flag of the tan 25° product in
``c+7``, with 402 ps of slack.

Jet angles
~~~~~~~~~~

The list is sampled only at ``list_valid_i``, so the phi of every entry is
registered in clock ``c`` with the jet selection and carried in plain
registers for nine more clocks (756 flops) to meet ``MHT_PHI`` in ``c+10``. An
empty entry is forced to column 0 at the capture, although the sorter already
gives it all zero. In ``c+10`` each of the 12 entries takes its distance to
``MHT_PHI`` by a 7-bit compare and subtract, and a distance above 36 is
replaced by 72 minus it. The result goes into the output register with the
other sums.

Proof of the direction
~~~~~~~~~~~~~~~~~~~~~~

``formal/mht_direction`` proves ``vy_mht_direction`` with 12-bit components
against a reference that applies the rules of the specification to the
folded vector without the swap, with the full cross-products compared. The
components and the valid bit are free. It closes by k-induction at depth 6,
and its cover task reaches the first and last column of every octant, both
sides of a tangent line within one unit, the zero vector and the most
negative components. The designer's runs of both tasks passed.

At 12 bits no exact tie can occur, so the proof does not reach the exact
flag. ``a_product_high`` and ``a_product_exact`` compare the high part and
the flag of every tangent product with a full multiply in every simulation,
and the unit tests of the energy sums drive vectors that lie exactly on each
tangent line (*Veery-L1T unit verification*).

Record fields of the masses and trijets
---------------------------------------

``vy_jet_out`` writes the masses into the 60-word record. Word 0 carries the
format number ``REC_FORMAT`` (4) in bits 23:20, so that a reader can tell the
60-word layout, the 64-row numbering and the ``RHO`` fields of word 9. Words
14 to 46 carry two pairs each, pair ``2(w - 14)`` in bits 31:0 and the next in
bits 63:32. In each half dEta fills bits 30:24 and the code bits 23:0, and bit
31 is zero. Word 11 holds
the maximum code in bits 23:0, and word 12 the eight 7-bit window counts.

Word 59 holds the largest trijet code in bits 23:0, the count of trijet
window ``t`` in bits ``8t+28:8t+24`` and ``MHT_PHI`` in bits 62:56. Its other
bits are zero. The three fields are captured at different clocks:

=====================  =========================  =====
field                  captured at                phase
=====================  =========================  =====
trijet window counts   ``trijets_valid_i``        179
``MHT_PHI``            ``sums_valid_i``           179
largest trijet code    ``trijet_max_valid_i``     181
=====================  =========================  =====

The record keeps neither the triplet codes nor ``DPHI_MHT``, so the capture
grows by 51 flops. The largest code comes in the same clock as the decision
and is captured at the end of it, and word 59 is written after the
allocation. ``a_trijet_max_by_decision`` of ``vy_jet_out`` checks in
simulation that no decision comes before the largest code of its event, and
the top checks the order of the phases at elaboration.

The output buffer still holds two whole records. Each slot is 60 words of 64
bits (3,840 bits), which is below the 4,096 bits at which the RAM wrapper
turns to macros, so both slots stay in flops. Word 59 is written with the
candidate words, 14 clocks after the decision, and the last word of the fill
moves from 59 to 60 clocks after it. With ``m_tready_i`` held high a slot is
busy for 122 clocks from the clock that takes it to the handshake of its
last word (120 with 59 words). The same slot is taken again 162 clocks later,
two events on, so a sink that is always ready never sees a drop. The drop
rule is unchanged and compares only the full flags of the slots. The fill
order and the read side are in *Register block and record output*, section
*Record output*.

Record fields of RHO and G
--------------------------

Word 9 carries ``RHO`` of the event in bits 47:32 and ``G`` in bits 53:48,
beside ``MHT_Y`` in bits 20:0. Both come on ``rho_i``, a one-clock pulse at
phase 82 with the event tag. The record is written after the decision at
phase 181, and the next event's pulse arrives at phase 163 of this one, so a
single register would hand the next event's values to this record.

``vy_jet_out_rho`` therefore keeps the pulses in two entries indexed by the
lowest bit of the event number. Each entry holds the whole ``rho_t`` (valid,
tag, ``RHO`` and ``G``). The entry of an event is written at its phase 82 and
written again by the event two on, at its phase 244, so it is intact at the
decision. The decision reads the entry of its own tag, and ``rho_q`` and
``good_q`` take the values with the other decision fields. Word 9 is then
written from them like any other field, 22 clocks after the allocation, and
the drop rule and the fill order are unchanged.

=============  ========================  =====
step           signal                    phase
=============  ========================  =====
store          ``rho_i.valid``           82
read by tag    ``decision_i.valid``      181
next write     ``rho_i.valid`` (N + 2)   244
=============  ========================  =====

The entries reset to not valid. After a reset no decision can name an event
whose pulse came before it, because events in flight are lost, and two
assertions check this in simulation:

=================  ==========================================================
assertion          checks
=================  ==========================================================
``a_rho_written``  the entry read at a decision has been written since reset
``a_rho_tag``      the entry read carries the crossing ID and event number of
                   the decision
=================  ==========================================================

The bank bit of the stored tag is not compared. The cover point
``c_rho_next_held`` shows a decision read while the other entry already holds
the next event. The valid bits and tags feed only the assertions, so
synthesis keeps 44 data flops in the store and 22 in ``rho_q`` and
``good_q``. These are counts from the RTL, and the unit was not synthesized
for this change.

``formal/jet_out`` drives ``rho_i`` from free inputs. The harness keeps the
two newest pulses apart from the design and assumes that successive pulses
alternate in event-number parity and that a decision names the crossing ID
and event number of one of them. A pulse can come in any clock, so the
decisions still come at any time, except in the first clock after reset. The
proof shows that the store holds both pulses under their parity, that a
decision reads a written entry of its own event, and that word 9 carries
``RHO`` and ``G`` of the decided event (k-induction at depth 2, a few seconds).
The ``cover`` task runs to depth 28 and writes word 9 with a nonzero ``RHO``
at step 25.

Trigger menu
------------

The eight jet-count conditions are evaluated on ``list_valid_i`` from the
list and the bank of its tag, and held. The eight e/γ and eight tau
conditions are evaluated the same way on ``eg_valid_i`` and
``tau_valid_i``, each from its own list and the bank of its own tag. The
candidate lists of an event come no later than its jet list, and the next
event's lists come long after this event's masses, so one count register per
condition is enough. The rest runs from ``masses_valid_i``, which comes in
the same clock as ``sums_valid_i`` and ``trijets_valid_i``.

=====  ==================================================================
clock  work
=====  ==================================================================
list   jet-count conditions, jet-MHT list masks, prescale ratios loaded
       from the bank of ``list_tag_i``
1      jet-MHT counts, item terms from jet, e/γ, tau and jet-MHT counts,
       ``HT_PASS``, ``MHT_PASS``, pair and trijet window counts and the
       quality flags of ``cond_event_i``, AND with the prescaler pass bits
       and the inverted item mask, output register
2      accumulator update of the prescalers (``vy_prescaler``, one per
       item), beside ``menu_valid_o``
=====  ==================================================================

The unit needs these rules on its ports, which the chip meets with a list 11
clocks ahead of its masses and the next list 70 clocks after them:

* jet lists at least 11 clocks apart (``a_list_spacing``)
* the jet list of an event at least one clock ahead of its masses, and no
  list in a masses clock (``a_list_tag``, ``a_list_ahead_of_masses``)
* masses pulses at least 2 clocks apart (``a_masses_spacing``)

Jet-MHT conditions
~~~~~~~~~~~~~~~~~~

Each of the four conditions is one ``vy_menu_jet_mht``
(``g_jet_mht[c].u_cond``). What depends on the list alone is done with the
list. On ``list_valid_i`` each condition takes its settings from the bank of
the list tag and registers a 12-bit mask of the entries that are valid, stand
below ``LEAD`` and pass its ET and row cuts, together with its ``DPHI_LOW``,
``DPHI_HIGH`` and ``MHT_SEL``. An entry index is at most 11, so ``j < LEAD``
is the same as ``j < min(LEAD, 12)`` and a ``LEAD`` of 12 to 15 needs no
clamp.

Only the dPhi cut waits for the sums. In clock 1 each condition compares the
12 values of ``DPHI_MHT`` with its registered range, ANDs the mask, counts
the result with ``vy_popcount`` and picks its ``MHT_PASS`` bit. The four
conditions add 104 flops to the menu.

Trijet and jet-MHT terms
~~~~~~~~~~~~~~~~~~~~~~~~

The trijet term compares the count of window ``TRIJET_SEL`` with
``TRIJET_MIN``. The jet-MHT term selects the count and the pass bit of
condition ``JET_MHT_SEL``, compares the count with ``JET_MHT_N`` (at least,
or at most with ``JET_MHT_AT_MOST`` set) and ANDs the pass bit, so the term
is false in both modes in an event below the MHT threshold of its condition.
The nine enable bits and the nine terms of each item are packed side by side,
and the item is true when at least one enable is set and every enabled term
holds.

The longest path of the masses clock runs from ``sums_i`` through a dPhi
compare, the count, the item compare and the AND with the pass and mask bits
into ``fired_q``. The pass bits come from registers, so only that AND was
added to it. We synthesized the menu alone at the slow corner with the
synthesis script of ``tools/`` (top ``vy_menu``, ideal clocks), once for the
one-clock menu and once for the three-clock menu before it. The table gives
the setup slack:

==========================================  =========  ============
path                                        one clock  three clocks
==========================================  =========  ============
jet-condition count behind the list port    358 ps     384 ps
masses clock into ``item_true_q``           424 ps     470 ps
masses clock into ``fired_q``               425 ps     (clock 3)
whole unit, layout estimate of synthesis    144 ps     166 ps
==========================================  =========  ============

The worst path is still the jet-condition count behind the list port. It
lost 26 ps because the bank bit of ``list_tag_i`` now also selects the 32
ratios. The layout of the unit met setup by 499.2 ps at the slow corner
(*Layout results*).

The prescaler adds 256 to its 24-bit accumulator on every event in which
its item is true, and passes when the sum reaches the ratio (at least 256).
The sum is 25 bits wide. The accumulator always stays below the larger of the
old and the new ratio, so a ratio lowered by a commit cannot overflow it.
The item then passes on consecutive true events until the accumulator
drops below the new ratio. Accumulators clear only at reset.

Each prescaler loads ``excess = max(RATIO, 256) - 256`` on
``list_valid_i`` from the bank of ``list_tag_i``, which is the bank of the
event. With it, ``acc + 256 >= ratio`` becomes ``acc >= excess`` and the
remainder becomes ``acc - excess``. The pass bit ``acc_q >= excess_q`` is
ready from registers when the masses come, and clock 1 registers
``item_true & pass & ~ITEM_MASK`` with the mask of the bank of
``masses_tag_i``. The ratio of the list clock and the mask of the masses
clock count for the event. The bank holds still while the event is in
flight, so the fired bits are those of the three-clock menu.

In clock 2 the accumulator of every item that was true (``item_true_q``)
takes ``acc - excess`` if it passed and ``acc + 256`` if not. Neither the
accumulator nor the excess changes in clock 1, so the pass bit registered
there (``pass_q``) is the one that the event used, and the update selects
with it. With the compare in the loop, the synthesis of the whole top built
compare and adder in series (``acc_q`` missed by 30 ps under ideal clocks).
``a_update_spacing``, ``a_excess_held`` and ``a_pass_of_event`` of the
prescaler check this.

Throttle
--------

The throttle has 33 ``vy_bucket`` instances (items 0 to 31, the global bucket
last) and four ``vy_trigger_rule`` instances. Everything that does not depend
on the fired items is done on the conditioner's event pulse
(``cond_event_i.valid``), long before the menu result, so the decision leaves
one clock after ``menu_valid_i``. The phases are those of the chip.

===========  =====  ==========================================================
clock        phase  work
===========  =====  ==========================================================
pulse        142    capture ``COST_BASE``, ``COST_PER_TOWER``, the bucket and
                    rule settings of the bank of ``cond_event_i.tag``, and
                    ``zs_count``
pulse + 1    143    tick of every bucket: ``level = min(level + CREDIT,
                    DEPTH)``, ageing of the rule histories, event cost
                    ``COST_BASE + COST_PER_TOWER * zs_count``
pulse + 2    144    bucket compares (``level >= cost``) and the rule check
                    registered, and again in every later clock
menu result  180    eligibility, busy, accept and veto into the decision
                    register
decision     181    ``decision_o.valid``, and on accept the charge of the
                    global bucket and of every eligible item bucket and the
                    shift of the accept into the rule histories
===========  =====  ==========================================================

The unit relies on these port rules, and an assertion of ``vy_throttle``
checks each one:

* Every menu result has exactly one event pulse before it, with the same tag
  (``a_menu_needs_event``, ``a_ticked_tag``).
* The menu result comes at least 3 clocks after the event pulse of its event
  (``a_menu_after_tick``, ``a_checks_settled``). In the chip the distance is
  38 clocks.
* The next event pulse comes at least 1 clock after the decision pulse
  (``a_event_after_charge``). In the chip it comes 42 clocks after it.
* Menu results are therefore at least 5 clocks apart (``a_result_spacing``).

A pulse in the decision clock itself would still give the same decisions,
because the tick comes a clock after the pulse. The charge of the event would
then be checked by ``a_level_after_charge`` against the depth of the next
event's bank, so the rule keeps that clock free.

Every setting the throttle uses is registered on the pulse from the bank of
the event. The bank holds still while the event is in flight, from the release
of its row 0 to its decision, so these are the values the settings port shows
at the menu result, and no path from the port goes further than these
registers. The cost takes the clock after the pulse from registered operands
and is held until the next tick.

The tick comes in the clock after the pulse and the charge in the clock of the
decision. Under the port rules they never meet, so a bucket level is only ever
written by one of them (``a_tick_apart_from_charge``). Levels are 24 bits and
clear at reset.

The accept clock starts at the menu port (``menu_fired_i``, 924 ps of input
delay in the unit constraints). It runs through the AND with the registered
``enough`` bits, the OR of the 32 eligible items and the AND with the global
bucket, the rule check and busy into the decision register. The bucket
compares and the AND of the four rule checks are registered in every clock,
which takes their carry chains and the history select out of this clock.
The charge in the next clock runs from the decision register (``accept`` and
``eligible``) and the held cost. The compare and the subtract of a bucket are
therefore plain 24-bit operations, each with a whole clock from registers.
Halves decided side by side would gain nothing, because neither operation
lies on the path from the menu port.

In a synthesis of the unit alone (the synthesis script of ``tools/`` run by
hand with ``vy_throttle`` as top, ASAP7 slow corner, RVT, 2,772 ps, ideal
clocks and no wires), the worst path was the tick of a bucket with 692 ps of
slack, and the worst path into the decision register started at the menu port
with 1,256 ps. The estimate of synthesis with wires was 756 ps for the unit,
and the layout met setup by 1,046.5 ps at the slow corner (*Layout
results*).

A rule keeps the ages, in events, of the last 16 accepts, newest first. Every
tick adds one to each age, stopping at 4,095, the longest window. An accept
shifts in an age of 0. At the decision the ages count from the earlier
accepts to this event, so fewer than ``N`` accepts fell in the ``W - 1``
events before it exactly when entry ``N - 1`` is empty or at least ``W`` old.
The history records every accept, whether or not the rule is enabled. A rule
that is enabled or reprogrammed in a run is then checked against the real
past.

``daq_busy_i`` passes through ``vy_sync2``. The accept uses the synchronized
level in the ``menu_valid_i`` clock, which is ``daq_busy_i`` as sampled by the
rising edge two clocks earlier (the edge that ends phase 178 of the event,
three clocks before the decision at phase 181).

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
``a_count_bounded``         window counts at most 66, trijet window counts at
                            most 20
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
``a_trijets_latency``       trijet counts exactly 11 clocks after each list
``a_trijets_tag``           trijet counts carry the list tag of 11 clocks
                            before, and the tag of the masses in the menu
``a_max_latency``           largest trijet code exactly 2 clocks after the
                            counts
``a_invalid_triplet_zero``  invalid triplet has code 0
``a_saturated_pair``        valid triplet with a saturated pair has code all
                            ones
``a_max_covers_triplet``    largest trijet code not below any triplet code
``a_max_is_a_code``         largest trijet code is 0 or one of the codes
``a_one_largest``           exactly one term of a sum is the largest
``a_largest_unshifted``     the largest term is not shifted
``a_sum_fits``              carry-save sum of the aligned terms equals their
                            plain sum
``a_normalized``            normalized pair codes give a normalized or
                            saturated trijet code
``a_octant_order``          smaller folded component below the larger (at
                            most equal on or above the diagonal)
``a_product_high``,         high part and exact flag of every tangent product
``a_product_exact``         equal a full multiply
``a_counted_run``           counted bins run from the first tangent below the
                            diagonal and up to the last one above it
``a_zero_vector``           zero MHT gives column 0
``a_trijets_with_masses``   trijet counts arrive with the masses
``a_jet_mht_needs_mht``     no jet-MHT term holds in an event below its MHT
                            threshold, read again from the settings port
``a_cond_event_tag``        conditioner tag matches the event
``a_eg_tag``                e/γ counts held for the event of the masses
``a_tau_tag``               tau counts held for the event of the masses
``a_menu_latency``          menu result exactly 1 clock after the masses
``a_list_ahead_of_masses``  no jet list in the clock of the masses
``a_masses_spacing``        masses at least 2 clocks apart
``a_update_spacing``        prescaler updates at least 2 clocks apart
``a_excess_held``           no excess load in the clock before an update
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
``a_menu_needs_event``      no menu result without an event pulse after the
                            decision before
``a_ticked_tag``            menu result tag equal to the tag of its event pulse
``a_menu_after_tick``       no menu result in the clock of an event pulse or in
                            the two clocks after it
``a_checks_settled``        registered bucket compares and rule check equal to
                            the live ones at the menu result
``a_event_after_charge``    no event pulse from the pulse before up to and
                            including the clock of its decision
``a_result_spacing``        menu results at least 5 clocks apart
``a_one_decision``          one decision exactly 1 clock after each menu result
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

Every configuration of ``formal/pair_mass``, ``formal/trijet``,
``formal/mht_direction``, ``formal/jet_out`` and ``formal/bucket`` has a
``cover`` task beside its proof, and each task has a time limit of 600
seconds (900 seconds for the proof of the trijet sum). A task that reaches
its limit ends as a timeout, which SymbiYosys reports with a non-zero exit, so ``make formal`` fails it.

Formal proof of the bucket
--------------------------

``formal/bucket`` proves ``vy_bucket`` at 8-bit levels and depth, a 4-bit
credit and a 6-bit cost with SymbiYosys (``sby -f bucket.sby prove``). The
harness drives the bucket as the throttle does. Credit and depth are fixed,
the cost is free and ticks come at any time. An event is open from its tick
to its charge. A charge comes at most once per event, in any clock after its
tick and before the next tick, and only when the bucket holds the cost. The
throttle charges at least 3 clocks after the tick (38 in the chip), which this
includes. It proves, for every reachable state:

* the level is at most the depth at all times, and after every tick,
* a charge never raises the level, so the level cannot wrap below zero,
* the bytes charged in any 4 consecutive events are at most
  ``4 * CREDIT + DEPTH``.

The byte bound alone is not inductive. The harness therefore also proves it
for the newest 1, 2 and 3 events with the level added
(``level + charged <= (j + 1) * CREDIT + DEPTH``), and that nothing has been
charged to the newest event while it is open. With those the proof closes by
k-induction at depth 2 in about 30 seconds (``make formal``). The ``cover``
task shows a charge that empties a full bucket, a window that takes more
bytes than the depth, and a charge two or more clocks after its tick. The
depth rule of the specification is not needed for these bounds, so the
harness does not assume it. In simulation the same bounds are the assertions
``a_level_after_tick``, ``a_level_after_charge``, ``a_charge_covered`` and
``a_rate_bound`` of ``vy_bucket``.

Checks
------

Verilator ``-Wall`` and slang report nothing in these files, alone or in a
unit-level run. For version 1.3 this holds for ``vy_pair_mass``,
``vy_trijet``, ``vy_energy_sums`` and ``vy_menu`` alone with their file lists
after ``rtl/vy_common.f``, and in the lint of the whole design with storage in
flops (``make lint-verilator-flops`` and ``make lint-slang-flops``). The lint
with the macro wrappers was not run on it.

Each unit was synthesized alone with the project synthesis script run by hand
with the unit as top (ASAP7 slow corner, RVT, 2,772 ps, ideal clocks), since
no make target synthesizes a single unit. Synthesis used the spare slack to
reduce area. The slack column is the worst endpoint. The menu and throttle
rows predate the operand registers described above, and the menu row also
predates the e/γ and tau terms. The trijet unit and the menu of version 1.3
have no row, and the designers' own runs are quoted in their sections. The
figures of the current RTL are in *Synthesis results* (``make synth``) and
*Layout results* (``make pnr``).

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
