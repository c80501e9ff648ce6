Veery-L1T functional specification
==================================

Veery-L1T is a calorimeter jet and dijet-mass trigger processor on one
360.72 MHz clock (``clk_i``). It sees one bunch crossing in nine, so a new
event arrives every 81 clocks. For every event it takes 4,608 towers
(64 eta rows by 72 phi columns) over 36 lanes, finds 9x9 jets with pile-up
subtraction, keeps the 12 hardest, forms all 66 pair masses and the 20
trijet masses of the six hardest jets, finds the direction of the MHT and the
angle of every listed jet to it, finds electron, photon and tau candidates and
keeps the 12 hardest of each kind, forms 32 trigger items, and throttles
accepts with byte-based leaky buckets. Every stage after
the link receivers is a fixed pipeline without stall, so the decision for
every event leaves a constant number of clocks after its nominal trailer.
Errors change data and flags, never timing.

This note gives every rule and number that the reference model and the tests
need. Ports and registers are in *Veery-L1T interface*. The structure of the
units is in the microarchitecture notes, from *Link receivers and aligner* to
*Register block and record output*.

Geometry
--------

An event holds 64 eta rows of 72 phi columns. Rows are numbered in eta
order. Rows 0 to 3 are the negative forward rows (row 0 outermost), rows 4 to
59 the 56 central rows, and rows 60 to 63 the positive forward rows (row 63
outermost). Phi is 72 columns of 5° in every row.

Eta is measured in units of 0.087. A central row is one unit wide, and the
forward rows are 3, 5, 7 and 9 units wide going outwards, so the outer edges
lie at 52 units (4.524) on each side. Every row has a position ``u(r)``, the
centre of the row in units counted from the lower outer edge, minus one half:

==============  =====================================
rows            ``u(r)``
==============  =====================================
0, 1, 2, 3      4, 12, 18, 22
4 to 59         ``r + 20`` (24 to 79)
60, 61, 62, 63  81, 85, 91, 99
==============  =====================================

The centre of row ``r`` lies at eta ``0.087 * (u(r) - 51.5)``. Only the pair
masses use ``u``. The windows, local maxima, strips and candidates work in row
and phi index, and rows 0 and 63 are the zero-padded eta edges.

Event timebase
--------------

The aligner owns an event counter that runs through phases 0 to 80. Phase 0
of an event is the clock at which the header that won the lock (section
*Lock*) reached the lane input, in the 81-clock rhythm fixed by the search.
The headers that it counted came up to 6 clocks later. All other timing
is given in phases of the event it belongs to, and phases past 80 belong to
the same event while the next one has already started.

Every lane sends its header within a span of 7 clocks around its nominal
header, from 2 clocks before it (jitter) to 4 clocks after it (skew). The lock
sees where the headers fell during the search, not where the nominal header
lies, so it cannot tell a lane at the start of its span from one at the end.
A lane is therefore on time with its header from phase -6 to phase 6,
provided it sends its words back to back. Every span of 7 clocks that
contains phase 0 lies inside these 13 clocks, so every lane whose headers stay
in one such span over the whole run, search included, is on time in every
event. The lanes' period for an event starts at phase -4, when a header from
phase -6 leaves its receiver.

==========================  ===========  ==========================================
point                       phase        note
==========================  ===========  ==========================================
earliest on-time header     -6
period start                -4           77 of the event before
header at the lock          0
latest on-time header       6
trailer at the lock         65
nominal trailer             61 to 67     latency reference for L
latest on-time trailer      71
row ``r`` due               9 + r        ``1 + r + 6 + 2``
lane verdicts final         74
release of row ``r``        75 + r       rows 0 to 63 at 75 to 138
``RHO`` of the event        82           section *Event-level pile-up density*
pair masses and sums        179          with ``MHT_PHI``, ``DPHI_MHT`` and the
                                         trijet window counts
menu result                 180
largest trijet code         181
decision                    181          L = 114 to 120 clocks after the
                                         nominal trailer
==========================  ===========  ==========================================

The nominal header of an event lies from phase -4 to phase 2, because the
header that won the lock came from 2 clocks before its nominal header to 4
clocks after it. The decision at phase 181 therefore comes L clocks after
the nominal trailer, with L the same for every event of a run and at most 120.
A lock on headers 4 clocks late gives L = 120, a lock on nominal headers
gives 116, and a lock on headers at the jitter limit (phase 0 two clocks
before nominal) gives 114. L changes only when the chip locks again.

These figures hold whenever more than half of the lanes taking part keep
their headers inside their spans during the search and each sends a clean
frame in one of its two windows, with crossing IDs that follow one
numbering, whatever the other lanes send. Phase 0 then falls on a header
inside those spans (section *Lock*). Without such a majority the lock can
fall outside the spans, lanes inside them can be late in every event, and L
can lie outside 114 to 120 until the chip locks again. A lock taken with no
lane enabled (section *Lock*) is tied to no header. Lanes enabled after it
are timed against its phase 0, so their L lies from 108 to 126, and software
must write ``RESYNC`` once it has enabled the lanes to bring L within 120.

Lanes and frames
----------------

Lane ``l`` carries phi columns ``2l`` (bits 15:0 of each row word) and
``2l+1`` (bits 31:16) for all 64 eta rows. A frame is 66 words:

==========  ===========================================================
word        content
==========  ===========================================================
0           header
1 to 64     row words for eta rows 0 to 63 in order
65          trailer: CRC-32 of words 0 to 64, ``tlast`` set
==========  ===========================================================

The CRC is the one of zlib (``zlib.crc32``) over the 260 bytes of words 0 to
64, each word taken little-endian (bits 7:0 first).

Header word:

========  =============  ===============================================
bits      field          check
========  =============  ===============================================
11:0      crossing ID    equal to the expected crossing ID of the event
15:12     slot           equal to the ``SLOT`` register
21:16     lane number    equal to the physical lane index
23:22     reserved       not checked
31:24     marker         equal to ``0xF7``
========  =============  ===============================================

Tower word (16 bits):

========  ==================  ==================================================
bits      field               use
========  ==================  ==================================================
9:0       ET                  jets and candidates, full scale 1,023
12:10     hadronic fraction   ``em`` bit (*Tower conditioning*)
13        fine grain          ``em`` bit (*Tower conditioning*)
14        saturation          forces full-scale ET and the saturation flag
15        parity              even parity over all 16 bits
========  ==================  ==================================================

Receivers
~~~~~~~~~

Every receiver is always ready (``tready`` high) from the third rising clock
edge after ``rst_ni`` rises, the two clocks of the reset synchronizer and one
of its own. It takes the first word after reset, or after a frame has ended, as a header. A frame ends
at the word that carries ``tlast``. The frame has a length error when
``tlast`` comes on a word before word 65, or word 65 arrives without it.
After a missing ``tlast`` the receiver discards words up to and including the
next word with ``tlast``, and the word after that is taken as a header. Note
that this also loses the following frame when the sender dropped ``tlast``
altogether. A header with a wrong marker also makes the receiver discard up
to the next ``tlast``.

Row words enter a 16-word skew FIFO two clocks after they reach the lane
input. A push into a full FIFO is an overflow, and the frame is zeroed. A push
in the same clock as a pop is not an overflow. Only rows of an event's frame
enter the FIFO, and none after the lane is late, so under the frame assignment
rule below a lane holds at most 13 rows whatever it sends. The overflow verdict
guards the logic, and no lane traffic, legal or broken, reaches it.

A header with a wrong marker still has its frame length checked, so such a
frame gets the length verdict when its length is wrong and the header verdict
otherwise. A crossing ID at or above ``ORBIT`` never matches. ``ORBIT`` must be
at least 9.

Lock
~~~~

The lock finds phase 0 and the expected crossing ID from the majority of the
enabled lanes, so that no single lane can stop it.

#. The search starts when ``RUN`` is set, the tables are initialized and no
   event is being released. A search counter ``q`` starts at 0.
#. Window A is ``q`` from 81 to 161 and window B from 162 to 242. For every
   lane and window the first header that reaches the lane input inside the
   window is recorded with ``h = (q - 4) mod 81`` and
   ``b = (crossing ID - 9 * floor((q - 4) / 81)) mod ORBIT``, so ``h`` is the
   value of ``q mod 81`` at which the lane's period would start. The record
   is valid when its frame ends with a good CRC, marker, lane number, slot
   and length before ``q`` = 324. The slot is compared with ``SLOT`` as it
   is two clocks after the header reaches the lane input, when the receiver
   reports the header. The crossing ID is not checked here.
#. The lanes enabled at ``q`` = 323, the last clock of the records, take
   part in the rest of the search. Every valid record ``i`` of such a lane is
   a candidate. Record ``j`` of another or the same lane belongs to it when
   ``d = (h_j - h_i) mod 81`` is at most 6 and
   ``b_j = b_i - 9 * [h_j < h_i]`` (mod ``ORBIT``). The candidate's count is
   the number of taking part lanes with at least one record that belongs to
   it.
#. A candidate holds a majority when its count is more than half the number
   of lanes taking part. The candidates are taken in the order lane 0
   window A, lane 0 window B, lane 1 window A and so on, and each one that
   holds a majority takes the place of the winner so far when there is none
   yet or when it is later. Candidate ``j`` is later than candidate ``i``
   when ``d = (h_j - h_i) mod 81`` is from 1 to 40 and
   ``b_j = b_i - 9 * [h_j < h_i]`` (mod ``ORBIT``), the relation of step 3
   with 40 in place of 6. The winner at the end of the scan is taken, and
   the lock is taken when a candidate holds a majority. Otherwise the search
   starts again from step 2, with ``q`` at 0 in the clock after the
   decision.
#. The lanes' period then starts at every clock with ``q mod 81 = h`` of the
   winner, and phase 0 is 4 clocks later, at the winner's header. The
   expected crossing ID of the event whose period starts at ``q`` is
   ``b + 9 * floor(q / 81)`` of the winner (mod ``ORBIT``). The first event's
   period starts at the first such clock with ``q`` at least 405, so its
   phase 0 comes at ``q`` from 409 to 489.

A candidate counts every lane with a header from its own to 6 clocks later,
a span of 7 clocks. Suppose more than half of the lanes taking part keep
their headers inside their spans through the search, and each has a valid
record, with crossing IDs that follow one numbering. The earliest of their
headers counts all of them and holds a majority. A candidate later than
every one of their headers counts only the other lanes and holds none. Every
candidate that holds a majority counts one of these lanes, so all of them
lie within 12 clocks of each other, the relation of step 4 orders them, and
the scan ends on the latest. Phase 0 therefore falls on a header from the
earliest to the latest of theirs, inside their spans, whatever the other
lanes sent during the search, early or late, clean or not. Every lane is
then on time afterwards wherever it moves inside its span (section *Event
timebase*), also a lane that was disabled, corrupt or outside its span
during the search.

The search counter ``q`` is 0 at the lane input in the first clock in which
``searching`` is high. ``searching`` and ``locked`` are the ``SEARCHING`` and
``LOCKED`` bits of ``STATUS``. ``locked`` rises in the clock after the period
start of the first event (phase -3), and ``searching`` stays high until then.

With no lane enabled at ``q`` = 323, the lock is taken with the first period
start at ``q`` = 405, phase 0 at ``q`` = 409 and an expected crossing ID of
0. A write to the lane enables, ``SLOT`` or ``ORBIT`` never restarts a search. An enable write that completes
by ``q`` = 321 of a search counts for it, one that completes from ``q`` = 324
on does not, and one in between may do either. A later write acts from the
next search or, once the lock is taken, as the rule for a locked block below
says.

Once locked, the counter runs free, and the expected crossing ID advances by
9 per event modulo ``ORBIT`` (default 3,564). ``ORBIT`` is taken when a
search starts, also when it starts again after no majority, and held until
the next search, so a write to it while locked acts only after ``RESYNC`` or
after ``RUN`` is cleared and set again. Events run with every lane zeroed if
all lanes stop.

Clearing ``RUN`` or writing ``RESYNC`` takes effect at the next period start
(phase -4): no new event starts, and every event already started is assembled, released and
decided. After the release of the last event ends, the aligner is idle
(``RUN`` clear) or searches again (``RESYNC`` with ``RUN`` set). During a
search, clearing ``RUN`` stops it at once. ``RESYNC`` during a search, up to
the period start of the first event, drops every record taken so far and starts the
search again at step 1, with ``q`` at 0 after the same delay as a search
that ``RUN`` starts. ``searching`` stays high across the restart.

The lane enables and ``SLOT`` may change while locked. The lock and the
timebase are kept, and each event takes both at its phase 74 for all of its
lane verdicts. A write that completes by phase 72 of an event applies to that
event, one that completes from phase 75 on applies from the next event, and
one in between applies to one of the two. A lane enabled while its frame is
arriving gets the verdict that the frame earns, because the receivers follow
the frames of disabled lanes too.

Alignment and lane verdicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At phase ``9 + r`` the aligner takes row ``r`` of the current frame from
every lane FIFO that holds it at its head and writes the assembled 1,152-bit
row into the frame store. A lane whose row ``r`` is not at the head at that
clock is late for the whole event, and the rest of its frame is discarded as
it arrives.

At phase 74 every lane has one verdict. The first of the following that holds
is taken:

=====  ==========  ================================================================
code   verdict     condition
=====  ==========  ================================================================
0      good        none of the below
1      disabled    the lane's enable bit is clear
2      length      length error in the event's frame
3      header      marker, lane number, slot or crossing ID wrong
4      crc         frame complete with a CRC mismatch
5      overflow    skew FIFO overflow during the frame
6      late        a row not at the FIFO head when due, no frame, or frame not
                   complete by phase 74
=====  ==========  ================================================================

The order of the table holds whatever the order in which the conditions
arise, so a frame whose rows were late and that shows a length error by phase
71 has the length verdict.

A frame is complete when its trailer reaches the lane input by phase 71. Only
what reaches the lane input by phase 71 counts: a length error shown by a word
that arrives later (an early ``tlast`` or word 65 without it) leaves the frame
incomplete, so the lane is late, unless its header was already wrong. A
header that arrives after phase 71 does not count either, so its frame makes
the lane late whatever the header holds. The event's frame of a lane is the
first frame whose header arrives from phase -6 on. A frame whose header
arrives more than 6 clocks early belongs to the previous event, so it is
discarded as excess and the lane is late for the event. Every frame that is
not the event's frame of some event is excess. It is discarded whole, and its
errors count in no verdict and no counter, so an event whose own frame is
good stays good when a second frame follows it in its window.

From phase 75 the aligner releases rows 0 to 63, one per clock, with the
towers of every lane whose verdict is not good forced to zero. Each event
carries a tag: the expected crossing ID, a 16-bit event number that counts
released events from reset and wraps from 65,535 to 0, and the settings
bank.

Event quality word
~~~~~~~~~~~~~~~~~~

The quality word holds one bit per lane (set for every verdict other than
good, disabled included) and 16 flag bits:

=====  ===============  ===================================================
bit    name             set when
=====  ===============  ===================================================
0      lane_error       a lane verdict is length, header, crc, overflow or late
1      late             a lane verdict is late
2      crc              a lane verdict is crc
3      header           a lane verdict is header
4      length           a lane verdict is length
5      overflow         a lane verdict is overflow
6      parity           a tower had a parity error
7      saturated        a tower was saturated after conditioning
8      auto_masked      a tower of the event had its auto-mask bit set with
                        ``HOT_ENABLE`` set (towers of zeroed lanes and with
                        parity errors included)
15:9   reserved         zero
=====  ===============  ===================================================

Broken lanes
~~~~~~~~~~~~

A lane that breaks the protocol, as a failing SerDes does, is judged by the
same rules. Examples are ``tvalid`` held high with random words, frames back
to back, an over-long frame, two frames in one event and ``tlast`` missing for
many words. The receiver splits the words into frames, the frame assignment
rule gives each event at most one of them, and the verdict table judges that
frame alone. Once the lock is taken, such a lane changes only its own
verdict. The verdicts and towers of the other lanes, the crossing IDs, the
event numbers and the timing of every event stay as they would be without it.
During a search its headers count by the lock rules like those of any lane.

A stretch of broken words touches every event whose window, from phase -6 to
phase 74, one of its words reaches, and also the next event when the stretch
ends without ``tlast``. The lane's verdict can differ from that of clean
traffic only in touched events. A touched event can still be good, when its
own frame is clean and on time and the broken words in its window form excess
frames.

The lane is good again in the first event whose frame is clean and on time
and follows a word with ``tlast``, because only then is its first word taken
as a header. After a stretch that ends without ``tlast`` the first clean frame
is taken into the broken frame or its discard and is lost, so the lane is late
in that event and good from the next one.

Tower conditioning
------------------

Each tower of a released row is conditioned in this order:

#. A tower of a lane with a verdict other than good is zero.
#. A tower whose 16 bits have odd parity becomes zero and counts as a parity
   error.
#. A tower whose manual mask bit or auto-mask bit is set becomes zero.
#. A tower with the saturation bit set, or ET equal to 1,023, keeps ET 1,023
   and the saturation flag, and counts as saturated.
#. Otherwise ET becomes ``min(floor(ET * ETA_SCALE[row] / 256), 1022)``,
   with ``ETA_SCALE`` a 10-bit factor per eta row (default 256).

The zero-suppressed count of an event is the number of conditioned towers with
ET above ``ZS_THRESHOLD`` (0 to 4,608).

Forward rows take every rule of this section and of the hot-tower monitor
exactly as central rows do.

Every conditioned tower also carries an electromagnetic bit

    em = (had_frac <= EG_HAD_FRAC_MAX) and not (fine_grain and EG_FG_VETO)

taken from the fraction code and fine-grain bit of the raw tower word. A tower
zeroed by one of the first three steps (lane not good, parity error, mask) has
``em`` clear. ``EG_HAD_FRAC_MAX`` resets to 7 and ``EG_FG_VETO`` to 0, so
every other tower has ``em`` set until software programs them. Jets do not
use the bit.

Hot-tower monitor
~~~~~~~~~~~~~~~~~

Every tower has an 8-bit occupancy count and an auto-mask bit. A tower *fires*
in an event when its raw ET (before masking) reaches ``HOT_THRESHOLD`` or its
raw saturation bit is set. For every tower of an event:

* a tower of a lane that is not good, or with a parity error, keeps its count
  and mask bit;
* otherwise the count rises by ``HOT_RISE`` when the tower fires and falls by
  ``HOT_FALL`` when it does not, saturating at 0 and 255;
* the mask bit is set when the new count is at least ``HOT_MASK_LEVEL`` and
  cleared when it is at most ``HOT_RELEASE_LEVEL``, and kept otherwise.

The mask bits used to condition event ``k`` are those left by event ``k-1``.
Take a tower with a count of 0 that fires in every event from event 0 on,
with ``HOT_ENABLE`` set and ``HOT_MASK_LEVEL`` and ``HOT_RISE`` at least 1.
Its count reaches ``HOT_MASK_LEVEL`` in the update of event
``ceil(HOT_MASK_LEVEL / HOT_RISE) - 1``, and it is masked from event
``ceil(HOT_MASK_LEVEL / HOT_RISE)`` on. With a level of 128 and a rise of 16
it is zeroed from event 8, the ninth event in which it fires. Every event in
between that holds the tower (lane not good or parity error) delays this by
one event.

With ``HOT_ENABLE`` clear, counts and mask bits are held and no tower is
auto-masked. When the new count reaches ``HOT_MASK_LEVEL`` and is also at most
``HOT_RELEASE_LEVEL`` (a level pair that should not be programmed), the mask
bit is set.

A clear request (``HOT_CLEAR``) makes the first event that starts its
conditioning after the request write zero to every count and mask bit. An
event starts its conditioning with its row 0 release at phase 75, so a
request that arrives by phase 74 acts in that event and a later one in the
next. The clearing event writes zero even with ``HOT_ENABLE`` clear, while
it is still conditioned with the old mask bits. Mask bits cleared so count as
released.

Event-level pile-up density
---------------------------

Every event has a pile-up density ``RHO``, the mean ET per central tower of
the good lanes, with the hard towers left out. It is measured on the raw
tower words of the event and used in the same event, by the jets in
``PU_MODE`` 1 and by the isolation of every candidate.

Towers counted
~~~~~~~~~~~~~~

The counted towers of a lane are its 112 towers of the central rows 4 to 59.
Forward towers are corrected with ``RHO`` but do not measure it, because their
pile-up per tower is of another scale. The ET ``e`` of a counted tower is
taken from its raw word:

* a word with odd parity has ``e`` = 0;
* a word with the saturation bit set has ``e`` = 1,023;
* otherwise ``e`` is the ET field.

``ETA_SCALE``, the manual mask and the auto-mask are not applied. The
estimator sees each row as the aligner writes it into the frame store, except
that a lane whose row ``r`` is not at the head of its FIFO at phase ``9 + r``
has ``e`` = 0 for all its towers in that row. The frame store itself keeps
whatever word that lane had at its head. Such a lane is late, so its verdict
is not good and its towers add nothing to ``RHO_SUM`` either way.

Statistic
~~~~~~~~~

``G`` is the number of lanes whose verdict is good (0 to 36). With the cap
``RHO_CAP`` of the event's settings bank (0 to 15),

    RHO_SUM = sum of ``e`` over the counted towers of the good lanes with ``e <= RHO_CAP``

    RHO = floor(4096 * RHO_SUM / (112 * G)) / 4096, and 0 when ``G`` = 0.

Towers above the cap add nothing to the sum and still count in ``112 * G``,
so jet cores, saturated towers and hot towers do not raise ``RHO``. A cap of
0 gives ``RHO`` = 0. ``RHO_SUM`` is at most 60,480 and ``RHO`` at most 15.

``RHO`` is an unsigned 16-bit value with 12 fraction bits. It is formed
without a divider: for every ``G`` of 1 to 36 a constant reciprocal

    R(G) = ceil(2^36 / (112 * G))

of 30 bits is taken, with R(0) = 0, and ``RHO * 4096`` is
``floor(RHO_SUM * R(G) / 2^24)``. R(1) is 613,566,757 and R(36) is
17,043,522. For every ``RHO_SUM`` of 0 to 60,480 and every ``G`` this equals
``floor(4096 * RHO_SUM / (112 * G))`` exactly, so ``RHO`` is below the exact
mean by less than 2^-12 (0.000244), and never above it.

Per-lane counts
~~~~~~~~~~~~~~~

The cap and the verdicts are known only at the release, after the rows have
arrived, so the estimator keeps for every lane and every threshold ``t`` of 1
to 16 the number ``c_t`` of its counted towers with ``e >= t`` (0 to 112).
The counts start from zero with row 0 of every event. At the release the
counts of lanes that are not good are dropped and the rest are added per
threshold into ``C_t``, and

    RHO_SUM = (C_1 + ... + C_cap) - cap * C_(cap+1)

which is the sum above for every cap, since a tower of ``e`` at most the cap
is counted ``e`` times in the first sum and a tower above it ``cap`` times in
each part.

Timing
~~~~~~

Row ``r`` is read as the aligner writes it into its frame store at phase
``9 + r``, before any row is released. ``RHO`` and ``G`` of an event are
ready at phase 82 (``PHASE_RHO``), with the event tag of its release. They
travel with the event to the record (section *Outputs*), where word 9 holds
them.

Corrections
~~~~~~~~~~~

Each consumer of ``RHO`` scales it by an area per row, taken from the event's
bank: ``RHO_JET_AREA``, ``RHO_EG_AREA`` and ``RHO_TAU_AREA``, each 64 entries
of 16 bits with 6 fraction bits (0 to 1,023.984 central tower areas). The
term of row ``c`` is

    term(c) = floor(RHO * AREA[c])

in whole ET counts (0 to 15,359), taken from the exact product of the two
fixed-point values. An area folds in the ``ETA_SCALE`` of the rows that it
covers, because ``RHO`` is measured on raw towers. The areas are indexed by
row and not by the calibration eta bin, because a window centred on rows 4 to
7 reaches 29, 21, 15 and 11 eta units into the forward rows and no one value
per bin fits them. A 9x9 jet in the central rows 8 to 55 has a nominal area
of 81 (0x1440). The areas reset to zero, so every term is zero after reset.

Jet finding
-----------

Every centre ``(c, p)`` with ``c`` in 0 to 63 and ``p`` in 0 to 71 has:

* the 9x9 sum ``S`` of conditioned ET over rows ``c-4`` to ``c+4`` and phi
  ``p-4`` to ``p+4``;
* four 3x9 strips: top over rows ``c+5`` to ``c+7`` and phi ``p-4`` to
  ``p+4``, bottom over rows ``c-7`` to ``c-5``, right over rows ``c-4`` to
  ``c+4`` and phi ``p+5`` to ``p+7``, left over phi ``p-7`` to ``p-5``;
* the saturation flag, the OR of the saturation flags in the 9x9 window.

Phi wraps modulo 72 everywhere. Rows outside 0 to 63 hold zero.

Local maximum
~~~~~~~~~~~~~

The local-maximum test compares the conditioned ET ``E`` of the centre tower
with the 80 other towers of its 9x9 window, not the 9x9 sums. Comparing sums
would move an isolated narrow jet to the corner of a plateau of equal sums
and lose it at the seed cut.

A neighbour at offset ``(dr, dp)`` with ``dr, dp`` in -4 to 4 comes *earlier*
when ``dr < 0``, or ``dr = 0`` and ``dp < 0``, and *later* otherwise. The
centre is a local maximum when ``E`` is strictly greater than every earlier
neighbour and greater than or equal to every later neighbour. Neighbours in
rows outside 0 to 63 do not exist and are not compared. Phi neighbours wrap.

A tower of ET 0 is never a local maximum, because the earlier neighbours in
its own row always exist. Two local maxima are at least 5 rows or 5 phi
apart, so a row holds at most one in any 4 adjacent phi positions.

Pile-up and seed
~~~~~~~~~~~~~~~~

The pile-up estimate ``PU`` depends on ``PU_MODE`` of the event's bank:

* ``PU_MODE`` 0 (reset): the chunky donut, the sum of the three lowest
  strips, that is the four strips minus the largest;
* ``PU_MODE`` 1: the row term ``floor(RHO * RHO_JET_AREA[c])`` of section
  *Event-level pile-up density*, the same for every centre of row ``c``.

A jet candidate exists at ``(c, p)`` when:

* the centre is a local maximum,
* ``E`` is at least ``SEED_THRESHOLD``,
* ``c`` is within ``SEED_ROW_MIN`` to ``SEED_ROW_MAX`` inclusive, and
* ``S`` minus ``PU`` is above zero.

The seed-row range resets to 0 and 63, so every row can hold a jet. With
``SEED_ROW_MIN`` above ``SEED_ROW_MAX`` no jet is found. Rows outside the
range stay neighbours in the local-maximum test and count in every sum and
strip. The range bounds the jets before calibration and sorting, so that
forward jets under pile-up cannot push central jets out of the list, and a
range of 4 to 59 gives the central jets alone.

Its raw ET is ``S`` minus ``PU`` (17 bits, at most 82,863), and its
saturation flag is the window's, in either mode.

Each row is compacted into 18 slots, slot ``s`` holding the candidate of phi
``4s`` to ``4s+3`` if there is one.

Calibration
-----------

Every row maps to one of 16 eta bins through ``CALIB_BIN[row]``. The raw ET
selects one of 32 ET bins:

* raw ET below 8: bin ``floor(raw / 2)``;
* otherwise, with ``m`` the index of the highest set bit (3 to 16): bin
  ``2 * (m - 3) + 4 + bit m-1 of raw``.

Each LUT entry holds an 18-bit unsigned multiplier ``M`` (1,024 is 1.0) and a
16-bit two's complement offset ``O``. The calibrated ET is
``floor(raw * M / 1024) + O``. A result below zero becomes zero, and the jet
stays valid with ET 0. A result above 65,535 becomes 65,535 and sets the jet's
saturation flag. A saturated candidate bypasses the LUT and takes ET 65,535
with its flag. After reset every entry is identity (``M`` = 1,024, ``O`` = 0),
so a raw ET above 65,535 saturates.

Sorting
-------

Jets order by calibrated ET (higher first), then row (lower first), then phi
(lower first). The event list holds the first 12 jets in this order, valid
jets first and empty slots (all fields zero) after them.

Energy sums
-----------

A listed jet enters the sums when its ET is at least ``HT_JET_THRESHOLD`` and
its row is within ``HT_ETA_MIN`` to ``HT_ETA_MAX`` inclusive.

* ``HT`` is the sum of their ET (20 bits).
* With ``C[p] = floor(65536 * cos(2*pi*(p + 0.5)/72) + 0.5)`` and ``S[p]`` the
  same with sine (18-bit two's complement), ``MHT_X = floor(-sum(ET * C[phi])
  / 65536)`` and ``MHT_Y`` the same with ``S``. Each is 21-bit two's
  complement.
* ``MHT2 = MHT_X^2 + MHT_Y^2`` (41 bits).

``HT_PASS[n]`` is ``HT >= HT_THRESHOLD[n]`` and ``MHT_PASS[n]`` is
``MHT2 >= MHT2_THRESHOLD[n]``, for n = 0 to 3, where the 41-bit
``MHT2_THRESHOLD[n]`` is ``MHT2_THRESHOLD_HI[n]`` (bits 40:32) and
``MHT2_THRESHOLD_LO[n]`` (bits 31:0).

MHT direction
~~~~~~~~~~~~~

``MHT_PHI`` (0 to 71) is the column that holds the direction of the vector
(``MHT_X``, ``MHT_Y``), numbered and oriented as the tower columns. It is
formed from constant multiplies and compares, without a divider. With ``X``
and ``Y`` the two components:

#. If ``X`` and ``Y`` are both zero, ``MHT_PHI`` is 0.
#. The quadrant ``n`` and the folded vector ``(x, y)`` follow from the signs,
   as the table below gives. Then ``x > 0`` and ``y >= 0``.
#. The tangents are ``T[k] = floor(tan(5k°) * 2^20 + 0.5)`` for k = 1 to 8:
   91,739, 184,892, 280,965, 381,650, 488,959, 605,396, 734,221 and 879,860.
#. If ``y < x``, ``c`` is the number of k in 1 to 8 with
   ``y * 2^20 >= x * T[k]`` (0 to 8). Otherwise ``c`` is 9 plus the number
   of k in 1 to 8 with ``x * 2^20 <= y * T[k]`` (9 to 17).
#. ``MHT_PHI = 18 * n + c``.

===  ======================  ===============
n    components              ``(x, y)``
===  ======================  ===============
0    ``X > 0``, ``Y >= 0``   ``(X, Y)``
1    ``X <= 0``, ``Y > 0``   ``(Y, -X)``
2    ``X < 0``, ``Y <= 0``   ``(-X, -Y)``
3    ``X >= 0``, ``Y < 0``   ``(-Y, X)``
===  ======================  ===============

This equals ``floor(atan2(Y, X) / 5°)``, with the angle taken in [0°, 360°),
for every vector more than 2^-20 rad from a column boundary. A vector exactly
on an axis or a diagonal takes the column that starts there, so 45° gives 9,
90° gives 18 and 180° gives 36.

Every list entry ``j`` (0 to 11) has the column distance
``DPHI_MHT[j] = min(|phi_j - MHT_PHI|, 72 - |phi_j - MHT_PHI|)`` (0 to 36).
An empty entry is taken at phi 0, whatever its phi field holds, and no
condition counts it. A jet sits at its column centre and the MHT can lie
anywhere in its column, so an index ``d`` covers true angles from
(d - 0.5) x 5° to (d + 0.5) x 5°, clipped to 0° and 180°. ``MHT_PHI`` and ``DPHI_MHT`` are ready with the other sums.

Pair masses
-----------

All 66 pairs ``(i, j)`` with ``i < j`` of the list are evaluated, numbered in
the order (0,1), (0,2), ..., (0,11), (1,2), ..., (10,11). A pair is valid when
both jets are. ``dEta = |u(row_i) - u(row_j)|`` (0 to 95, *Geometry*) and
``dPhi = min(|phi_i - phi_j|, 72 - |phi_i - phi_j|)`` (0 to 36). The mass is

    m² = 2 · ET_i · ET_j · ((cosh(0.087 · dEta) - 1) + (1 - cos(5° · dPhi)))

in units of ET LSB squared, evaluated bit for bit as follows. All roundings
of table values are ``floor(x + 0.5)``.

#. Cosh term. ``A = cosh(0.087 * dEta) - 1``, one entry for each dEta of 0 to
   95. For dEta = 0 the entry is zero.
   Otherwise ``e_A = floor(log2(A * 2^26)) - 17`` (0 to 19) and
   ``m_A = floor(A * 2^(26 - e_A) + 0.5)``, clamped to 262,143; then
   ``A26 = m_A << e_A``.
#. Cos term. ``B16 = floor((1 - cos(5° * dPhi)) * 65536 + 0.5)`` in 2.16
   format, and ``B26 = B16 << 10``.
#. Factor. ``F = A26 + B26`` (unsigned, at most 37 bits). If ``F`` is zero
   the code is 0. Otherwise with ``k`` the index of its highest set bit,
   ``m_F = F >> (k - 17)`` when ``k >= 17`` and ``F << (17 - k)`` otherwise,
   and ``e_F = k - 17``.
#. ET product. ``P = ET_i * ET_j``. If ``P`` is zero the code is 0. With
   ``n`` the index of its highest set bit, ``m_P = P >> (n - 23)`` when
   ``n >= 23`` and ``P << (23 - n)`` otherwise, and ``e_P = n - 23``.
#. Product. ``Q = m_P * m_F`` (42 bits, its highest set bit is 40 or 41).
   With ``t`` that index, ``m_Q = Q >> (t - 17)``.
#. The value is ``m_Q * 2^(t - 17 + e_P + e_F - 26 + 1)``. Its exponent is
   ``E = t + e_P + e_F - 25``, the index of its highest set bit, so that
   ``m² = m_Q * 2^(E - 17)``.
#. The code is 24 bits: ``{E + 16, m_Q}`` with 6 exponent bits above 18
   mantissa bits. ``E + 16`` below 1 gives code 0, and above 62 gives all
   ones.
#. Every valid pair with a saturated jet has the code all ones (``0xFFFFFF``).
   An invalid pair has code 0 and dEta 0.

Codes order as the values do, so thresholds are programmed as codes and
compared as unsigned integers. The engine reports every pair's code and dEta,
the maximum code over the valid pairs (0 when no pair is valid), and for each
of 8 windows ``w`` the number of valid pairs with ``WIN_M2_LOW[w] <= code <=
WIN_M2_HIGH[w]`` and ``WIN_DETA_LOW[w] <= dEta <= WIN_DETA_HIGH[w]``.

For two central jets dEta is their row difference. For jets at least 5 rows
or 5 phi apart the factor is at least ``1 - cos 25°`` (about 0.0937), and the code is within 2^-11
relative of a float64 evaluation of the formula on the same ET, dEta and
dPhi, with the eta difference taken from the row centres. The largest value
that does not saturate, two jets of ET 65,535 at dEta 95 and dPhi 36, is
about 1.67e13 and has a code below all ones.

Trijet masses
-------------

The triplets are the 20 triplets ``(i, j, k)`` with ``i < j < k`` of the
first six list entries, numbered in lexicographic order:

=========  ========================================================================
numbers    triplets
=========  ========================================================================
0 to 9     (0,1,2), (0,1,3), (0,1,4), (0,1,5), (0,2,3), (0,2,4), (0,2,5), (0,3,4),
           (0,3,5), (0,4,5)
10 to 15   (1,2,3), (1,2,4), (1,2,5), (1,3,4), (1,3,5), (1,4,5)
16 to 18   (2,3,4), (2,3,5), (2,4,5)
19         (3,4,5)
=========  ========================================================================

A triplet is valid when its three jets are. For massless jets the trijet m²
is the sum of the m² of the three pairs ``(i, j)``, ``(i, k)`` and
``(j, k)``, so the code of a valid triplet is formed from their three codes
of *Pair masses* as follows:

#. If any of the three codes is all ones (``0xFFFFFF``), the code is all ones.
#. For each pair ``p``, ``e_p = code[23:18]`` and ``m_p = code[17:0]``. With
   ``E`` the largest of the three ``e_p``, ``s_p = m_p >> (E - e_p)``. A
   shift of 18 or more gives 0, and the bits shifted out are dropped.
#. ``S = s_1 + s_2 + s_3`` (at most 20 bits). If ``S`` is zero the code is 0.
#. If ``S >= 2^19``, ``m = S >> 2`` and ``E' = E + 2``. Otherwise, if
   ``S >= 2^18``, ``m = S >> 1`` and ``E' = E + 1``. Otherwise ``m = S`` and
   ``E' = E``.
#. If ``E'`` is above 62 the code is all ones. Otherwise it is
   ``{E'[5:0], m[17:0]}``.

An invalid triplet has code 0. The value of a code is ``m * 2^(E' - 33)``,
as for the pairs, and the codes order as the values do.

Each of the four trijet windows ``t`` counts the valid triplets with
``TRIJET_M2_LOW[t] <= code <= TRIJET_M2_HIGH[t]``, with the ET of each of its
three jets at least ``TRIJET_ET_MIN[t]``, and with the largest dEta of its
three pairs at most ``TRIJET_DETA_MAX[t]``. A count is 0 to 20. The largest
trijet code is the maximum code over the valid triplets, and 0 when none is
valid. The window counts are ready with the pair masses and the largest code
two clocks later (*Event timebase*).

For every valid triplet whose code is not all ones, the value is within
2^-11 relative of a float64 evaluation of the invariant mass squared of the
three jets taken as massless four-vectors, with ``E = ET cosh(eta)``,
``px = ET cos(phi)``, ``py = ET sin(phi)`` and ``pz = ET sinh(eta)``, eta the
row centre of *Geometry* and phi the column centre ``(p + 0.5) x 5°``. Any two
listed jets are at least 5 rows or 5 phi apart, so every pair of a triplet has
the pair accuracy. The pair codes were measured within 6.8e-5 at worst, a sum
of positive terms keeps the largest relative error of its terms, and the bits
dropped by the alignment and the normalization come to less than 2^-16
relative, so the worst is about 8.3e-5 against 2^-11 = 4.9e-4.

Electron, photon and tau candidates
-----------------------------------

Candidates are found on the conditioned towers of the event, beside the jets.
``E(r, p)`` is the conditioned ET of row ``r`` and phi ``p``. Phi wraps modulo
72, and rows outside 0 to 63 hold ET zero in every sum below.

Seeds
~~~~~

A tower ``(c, p)`` is a seed when ``E(c, p)`` is strictly greater than each
of its earlier neighbours ``(c-1, p-1)``, ``(c-1, p)``, ``(c-1, p+1)`` and
``(c, p-1)``, and greater than or equal to each of its later neighbours
``(c, p+1)``, ``(c+1, p-1)``, ``(c+1, p)`` and ``(c+1, p+1)``. This is the tie
rule of the jets restricted to the 8 neighbours. Neighbours in rows outside 0
to 63 do not exist and are not compared. A tower of ET 0 is never a seed, and
two seeds of one row are at least 2 phi apart.

A seed is an e/γ candidate when ``E(c, p) >= EG_SEED_THRESHOLD`` and its
``em`` bit is set. It is a tau candidate when ``E(c, p) >= TAU_SEED_THRESHOLD``.
One seed can be both. A seed in a forward row (0 to 3 or 60 to 63) is never a
candidate of either kind and is not counted in the found counts, because the
forward calorimeter gives no useful electromagnetic fraction. Forward towers
stay neighbours in the seed test of the central rows and count in every sum
below.

Sums
~~~~

================  ==============================================================  ==========
quantity          value                                                           at most
================  ==============================================================  ==========
e/γ ET            ``E(c, p)`` plus the largest of ``E(c-1, p)``,                  2,046
                  ``E(c+1, p)``, ``E(c, p-1)`` and ``E(c, p+1)``
e/γ isolation     sum of ``E`` over rows ``c-2`` to ``c+2`` and phi ``p-2`` to    23,529
                  ``p+2``, minus the e/γ ET
tau ET            sum of ``E`` over rows ``c-1`` to ``c+1`` and phi ``p-1`` to    9,207
                  ``p+1``
tau isolation     the jet window sum ``S`` of ``(c, p)`` (*Jet finding*), minus   73,656
                  the tau ET
================  ==============================================================  ==========

An e/γ candidate is saturated when the seed or an edge neighbour with the
largest ET has the saturation flag. A tau candidate is saturated when any
tower of its 3x3 has the flag. The isolation sums always use the ET before
saturation, so they are never negative.

Candidate ET field and bins
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ET field of a candidate is 14 bits. A saturated candidate has the field
16,383, whatever its kind. Otherwise the field is its ET.

The isolation ET bin of a field ``f`` is:

* ``floor(f / 4)`` for ``f`` below 8 (bins 0 and 1);
* otherwise, with ``m`` the index of the highest set bit of ``f``,
  ``min(15, 2 * (m - 3) + 2 + bit m-1 of f)``.

Fields from 768 up, and so every saturated candidate, fall in bin 15. The eta
bin of a candidate is ``CALIB_BIN[c]``, the bin of its row in the calibration
map.

Isolation
~~~~~~~~~

Each kind has an isolation table of 16 eta bins by 16 ET bins, with a 16-bit
threshold per entry. With ``T`` the threshold at the candidate's eta bin and
ET bin, and ``term`` the row term ``floor(RHO * RHO_EG_AREA[c])`` for an e/γ
candidate or ``floor(RHO * RHO_TAU_AREA[c])`` for a tau candidate of row
``c`` (section *Event-level pile-up density*), the candidate is isolated
when:

* ``T`` is 65,535, whatever the sum and the term, or
* its isolation sum is at most ``T + term``, compared as whole numbers.

The term raises the limit of the row instead of lowering each sum. Every sum
and limit fits in 17 bits, also when the tau ET is added to the limit
instead of taken from the sum (at most 90,100). With the areas at their reset value of zero, a
threshold of 65,534 fails the tau sums of 65,535 and more, as in version 1.3.
Both tables are 65,535 in every entry after reset, so every candidate is
isolated until software writes them. Isolation is a flag of
the candidate and removes nothing. Software writes the tables through their
table windows (section *Settings* below, and *Veery-L1T interface*, section
*Table windows*).

Candidate lists
~~~~~~~~~~~~~~~

Each kind forms its own list in the jet order: ET field higher first, then
row lower first, then phi lower first. The event list holds the first 12
candidates in this order, valid candidates first and empty entries (all fields
zero) after them. A listed candidate has valid, saturation and isolation
flags, row, phi and ET field. Further candidates are dropped without a flag.
The found count of a kind is the number of its candidates in the event before
the list keeps 12, saturating at 1,023.

Trigger menu
------------

Shared conditions are formed once per event:

* 8 jet conditions, each the count of listed jets with ET at least
  ``JET_ET[c]`` and row within ``JET_ETA_MIN[c]`` to ``JET_ETA_MAX[c]``
  inclusive,
* ``HT_PASS[3:0]`` and ``MHT_PASS[3:0]``,
* the 8 window counts and the 4 trijet window counts,
* 4 jet-MHT conditions, each the count of list entries ``j`` below
  ``min(LEAD, 12)`` that are valid, have ET at least the ``ET`` field, a row
  within ``ETA_MIN`` to ``ETA_MAX`` and ``DPHI_MHT[j]`` within ``DPHI_LOW`` to
  ``DPHI_HIGH``, all inclusive, with the fields of ``JET_MHT_COND[c]`` and
  ``JET_MHT_RANGE[c]`` (0 to 12),
* 8 e/γ conditions and 8 tau conditions, each the count of listed
  candidates of its kind with ET field at least the ``ET`` field of
  ``EG_COND[c]`` or ``TAU_COND[c]``, row within its ``ETA_MIN`` to
  ``ETA_MAX`` inclusive and, when its ``ISO`` bit is set, the isolation flag
  set,
* the quality flags.

Each of the 32 items has enable bits for nine terms, in ``ITEM_TERMS[i]``,
``ITEM_CLUSTER[i]`` and ``ITEM_TOPO[i]`` with the selects and counts below.
The item is true when at least one term is enabled and every enabled term
holds:

=========  ====================================================================
term       holds when
=========  ====================================================================
jet        count of jet condition ``JET_SEL`` is at least ``JET_MIN``
ht         ``HT_PASS[HT_SEL]``
mht        ``MHT_PASS[MHT_SEL]``
mass       count of window ``WIN_SEL`` is at least ``WIN_MIN``
veto       ``quality flags & ITEM_VETO_MASK[i]`` is zero
e/γ        count of e/γ condition ``EG_SEL`` is at least ``EG_MIN``
tau        count of tau condition ``TAU_SEL`` is at least ``TAU_MIN``
trijet     count of trijet window ``TRIJET_SEL`` is at least ``TRIJET_MIN``
jet-MHT    ``MHT_PASS[s]``, with ``s`` the ``MHT_SEL`` of jet-MHT condition
           ``JET_MHT_SEL``, and the count of that condition is at least
           ``JET_MHT_N`` (``JET_MHT_AT_MOST`` clear) or at most ``JET_MHT_N``
           (``JET_MHT_AT_MOST`` set)
=========  ====================================================================

An MHT near zero has no meaningful direction. Two equal back-to-back jets give
``MHT_X`` = ``MHT_Y`` = 0 and so column 0, which would make a jet-MHT cut
depend on where the event lies in phi. The jet-MHT term is therefore false, in
both modes, in an event that does not pass the MHT threshold of its
condition. A veto on jets close to the MHT is the at-most mode with
``JET_MHT_N`` = 0. With ``LEAD`` 4, ``DPHI_LOW`` 0 and ``DPHI_HIGH`` 4, for
example, the term fails when one of the four leading jets lies closer to the
MHT than a limit between 17.5° and 22.5°, set by where the MHT lies in its
column.

A true item passes its prescaler. Each item has a 24-bit accumulator and a
24-bit ratio ``P`` (``ITEM_PRESCALE[i]``) with 8 fraction bits (256 is 1.0).
On every event in which the item is true, ``a = acc + 256``; if ``a >= P``
the item passes and ``acc = a - P``, otherwise it does not and ``acc = a``.
A ratio below 256 acts as 256. The sum ``acc + 256`` is formed in 25 bits,
without wrap.
Accumulators clear at reset only. A passed item then fires
unless its bit in ``ITEM_MASK`` is set.

Throttle
--------

Every bucket (32 item buckets and one global bucket) is the byte-based leaky
bucket of Yoshigoe and Christensen's rate control for IEEE 802.3. A bucket has
a level, a credit per tick and a depth. The tick is one crossing of this chip.
The chip processes one crossing in nine, so its tick comes once per event. At
every event, before the decision, ``level = min(level + BUCKET_CREDIT[b],
BUCKET_DEPTH[b])`` for bucket ``b``.
Levels are zero after reset.

The event cost is ``COST_BASE + COST_PER_TOWER * zs_count``. A fired item is
eligible when its bucket level is at least the cost. The event is accepted
when

* at least one item is eligible,
* the global level is at least the cost,
* every enabled trigger rule allows it, and
* ``daq_busy_i`` is low at the decision. The level used is the one sampled
  at the rising edge that ends phase 178, three clocks before the decision
  pulse, taken through the two-flop synchronizer.

On accept the cost is taken from the global bucket and from every eligible
item's bucket. Nothing is taken otherwise.

A trigger rule ``n`` is enabled by ``RULE[n].ENABLE``. With
``RULE[n].MAX_ACCEPTS`` = N and ``RULE[n].WINDOW`` = W it allows an accept
when fewer than N accepts fell in the W - 1 events before this one, so that
no W consecutive events hold more than N accepts. N is 1 to 16 and W is
1 to 4,095. An enabled rule with N = 0 blocks every accept, N above 16 acts as
16, and W = 0 acts as 1.

A bucket's depth ``BUCKET_DEPTH[b]`` must be at least ``COST_BASE +
COST_PER_TOWER * 4608 - 1 + BUCKET_CREDIT[b]``. Every bucket below that sets
its bit in ``CFG_ERROR``. The bucket still runs.

An event that had at least one fired item but was not accepted counts once in
each veto counter whose cause held: busy, rule, global bucket, no eligible
item. The veto bits of the decision and of the record are set for such events
only, and are zero otherwise.

With a cost of 1,500, a credit of 12 and a depth of 1,511, a stream of events
that fire one item is accepted exactly every 125 events once the level has
first reached the cost.

Outputs
-------

Every event gives one decision pulse at phase 181 (``L`` at most 120, see
*Event timebase*) with the accept bit, the crossing ID and the fired items.

Every event also gives one record of 60 words of 64 bits on the jet output
stream, ``tlast`` on the last word:

========  ==========  ===========================================================
word      bits        field
========  ==========  ===========================================================
0         63:56       marker ``0xA5``
0         55:44       crossing ID
0         43:28       event number
0         27          a record was dropped since the previous record
0         26          accept
0         23:20       record format, 4 for this layout and the 64-row numbering
0         19:10       e/γ found count
0         9:0         tau found count
1         63:48       quality flags
1         35:0        quality lane bits
2 to 7    31:0        jet ``2(w-2)``
2 to 7    63:32       jet ``2(w-2)+1``
8         19:0        HT
8         52:32       MHT_X
9         20:0        MHT_Y
9         47:32       RHO, 4.12 fixed point
9         53:48       G, good lanes in RHO
10        40:0        MHT2
11        23:0        maximum m² code
11        27:24       HT_PASS
11        31:28       MHT_PASS
11        63:32       fired items
12        55:0        window counts, window ``n`` in bits ``7n+6:7n``
13        31:0        eligible items
13        32          accept
13        36:33       veto causes (busy, rule, global, no eligible item)
14 to 46  31:0        pair ``2(w-14)``: dEta in 30:24, code in 23:0
14 to 46  63:32       pair ``2(w-14)+1``, same layout
47 to 52  31:0        e/γ candidate ``2(w-47)``
47 to 52  63:32       e/γ candidate ``2(w-47)+1``
53 to 58  31:0        tau candidate ``2(w-53)``
53 to 58  63:32       tau candidate ``2(w-53)+1``
59        23:0        largest trijet code
59        52:24       trijet window counts, window ``t`` in bits ``8t+28:8t+24``
59        62:56       MHT_PHI
========  ==========  ===========================================================

A jet is 32 bits: valid (31), saturation (30), row (29:24), phi (22:16) and
ET (15:0). Rows are numbered as in *Geometry*, and the format number of word
0 tells a reader that numbering and this layout. A candidate is 32 bits: valid (31), saturation (30), row (29:24),
isolated (23), phi (22:16) and ET field (13:0). Unused bits are zero.

The output buffer holds two records. When a new record finds no room for all
of its 60 words, it is dropped whole, counted, and the next record that is
written carries the drop bit. The decision is never delayed.

Spy buffer
----------

The spy buffer captures one event as the aligner released it: the 64 rows of
72 tower words (with the towers of lanes that are not good forced to zero),
every lane's verdict and the event tag. Writing ``ARM`` in ``SPY_CONTROL``
clears ``CAPTURED`` and arms the buffer. With ``MODE`` clear the next event to
start its release after the arming is captured. With ``MODE`` set the first
such event whose crossing ID equals ``SPY_BCID`` is captured. When the last
row is stored, ``ARMED`` clears and ``CAPTURED`` sets, and ``SPY_STATUS`` and
``SPY_EVENT`` give the crossing ID and event number of the captured event.
During the capture they already give the event being captured, from the
clock after its row 0 release. The buffer decides whether it captures an event in the clock of the event's
row 0 release, at phase 75, so an ``ARM`` write that completes by phase 74
can capture the event. An arming that arrives while an event is being
released waits for the next event.

Writing ``ARM`` while a capture is in progress stops that capture.
``CAPTURED`` stays clear and the buffer is armed again for the events that
start their release later. The rows that the stopped capture stored stay, so
the buffer then holds rows of two events, those of the stopped capture and
older ones in the other rows. The verdict and tag words, ``SPY_STATUS`` and
``SPY_EVENT`` give the stopped event. An ``ARM`` write that completes at
phase 75 of an event that the buffer, already armed, captures stops that
capture after its row 0.

Software reads the buffer through ``SPY_ADDR`` and ``SPY_DATA``. A read of
``SPY_DATA`` returns the word at ``SPY_ADDR`` and then advances ``SPY_ADDR``
by one. The word addresses are:

=================  ===========================================================
address            content
=================  ===========================================================
64r + w            row ``r`` (0 to 63), word ``w`` (0 to 35): the tower words
                   of lane ``w``, phi ``2w`` in bits 15:0 and ``2w+1`` in 31:16
4096 + k           verdict codes, lane ``10k + i`` in bits ``3i+2:3i``
                   (k 0 to 3, i 0 to 9)
4100               crossing ID in bits 11:0, event number in bits 31:16
=================  ===========================================================

Other addresses read zero. ``SPY_ADDR`` wraps from 8,191 to 0, and reads of
the buffer do not wait for ``INIT_DONE``. A read waits while a row of the
captured event is being stored, so it can wait up to one event. It also waits
while the buffer is cleared after reset, in the first 64 clocks after the
reset reaches it. At other times, during the rows of events that are not
captured too, it is answered without that wait.

Arming does not clear the buffer. While it is armed, a read returns the
previous capture, or what a stopped capture left, until the captured event
starts its release. During that release a word of row ``r`` is the previous
or the new one, and the new one once row ``r`` is stored. The verdict and
tag words change at some point of that release. From the clock in which
``CAPTURED`` sets every word is the new capture's. The rows, verdicts and
tag read before the first capture after reset are not defined, so software
reads after ``CAPTURED`` sets.

Settings
--------

Software writes settings into a staging copy. Writing 1 to ``COMMIT`` copies
the staging copy into the bank that the events in flight do not use and makes
that bank the active one. Every event takes the index of the active bank into
its tag in the clock before its row 0 is released, and every unit reads the
event's settings from that bank. An event is in flight from the release of
its row 0 to its decision, the clock of the decision pulse included. While
another event still names the other bank, the commit is pending, ``COMMIT``
reads 1, and every write to a staging register or to ``COMMIT`` waits
(``pready_o`` low) until the copy is made.

The manual mask array, the calibration LUT and the two isolation tables are
not banked. Software writes them through their table windows, and a write
lands between two rows of an event or between events:

* A write to the mask array or to an isolation table lands at the end of the
  clock in which its unit takes it, whatever the rows are doing.
* A write to the calibration LUT needs two clocks in a row without a row that
  holds a jet candidate. When no two consecutive rows of an event are free of
  candidates, it waits for the end of those rows.

In each table a row read in the clock of the write or earlier sees the old
content, and every later row, of the same event or of a later one, sees the
new content. An
event in flight can therefore see the old content of the entries touched in
its early rows and the new content in its later rows, never the reverse. The
hot-tower memory is read-only to software. Only the update of each event and
``HOT_CLEAR`` change it.

Resets
------

``rst_ni`` is the only reset. It is asserted asynchronously and released
through a synchronizer. While it is asserted no lane or APB transfer is
accepted and no output is valid. After release the block is idle, unlocked,
with its default settings. It clears the manual mask array and the hot-tower
memory and writes identity into every calibration LUT entry before it sets
``INIT_DONE``. Events in flight at reset are lost. An APB access to a table
window before ``INIT_DONE`` waits.
