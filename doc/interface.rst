Veery-L1T interface
===================

Veery-L1T has one clock (``clk_i``, 360.72 MHz) and one asynchronous
active-low reset (``rst_ni``). It takes 36 AXI4-Stream tower lanes, gives one
decision pulse and one 60-word record per event, and is programmed over
APB4. Every port other than ``rst_ni`` and ``daq_busy_i`` is sampled or
driven on the rising edge of ``clk_i``. The functions behind the ports are
given in *Veery-L1T functional specification*, and this note gives what
software and a testbench see at the pins.

Ports
-----

=================  =====  ===========  ============================================================
port               dir    width        meaning
=================  =====  ===========  ============================================================
``clk_i``          in     1            clock
``rst_ni``         in     1            asynchronous reset, active low
``lane_tvalid_i``  in     36           lane ``l`` word valid
``lane_tready_o``  out    36           lane ``l`` ready, high from the third rising edge after reset
``lane_tdata_i``   in     36 x 32      lane ``l`` word
``lane_tlast_i``   in     36           lane ``l`` last word of a frame
``jet_tvalid_o``   out    1            record word valid
``jet_tready_i``   in     1            record word accepted
``jet_tdata_o``    out    64           record word
``jet_tlast_o``    out    1            word 59 of a record
``dec_valid_o``    out    1            one-clock decision pulse per event
``dec_accept_o``   out    1            event accepted
``dec_bcid_o``     out    12           crossing ID of the event
``dec_items_o``    out    32           fired items of the event
``daq_busy_i``     in     1            DAQ busy, asynchronous, synchronized inside
``psel_i``         in     1            APB select
``penable_i``      in     1            APB enable
``pwrite_i``       in     1            APB write
``paddr_i``        in     16           APB byte address
``pwdata_i``       in     32           APB write data
``pstrb_i``        in     4            APB write byte strobes
``pprot_i``        in     3            APB protection, ignored
``pready_o``       out    1            APB ready
``prdata_o``       out    32           APB read data
``pslverr_o``      out    1            APB error
=================  =====  ===========  ============================================================

Lane ``l`` of ``lane_tdata_i`` is bits ``32l+31:32l``.

The lanes are AXI4-Stream slaves and the record output is an AXI4-Stream
master, each with ``tvalid``, ``tready``, ``tdata`` and ``tlast`` only. The
register port is an APB4 slave. A data output (``jet_tdata_o``,
``jet_tlast_o``, ``dec_accept_o``, ``dec_bcid_o``, ``dec_items_o``,
``prdata_o`` and ``pslverr_o``) is defined only in a clock in which its
``jet_tvalid_o``, ``dec_valid_o`` or ``pready_o`` is high, and its value in
other clocks is not specified. What each port does in reset is given in
*Resets* below.

Lanes
-----

The frame, header and tower word formats, the CRC, and the receiver rules for
length and header errors are those of *Veery-L1T functional specification*,
section *Lanes and frames*. The timing that a lane must meet to be on time is
in its section *Event timebase*. Every receiver holds ``tready`` high from the
third rising clock edge after ``rst_ni`` rises until the next reset, so a lane
never sees backpressure. The first word taken is the one sampled at the
fourth rising edge after ``rst_ni`` rises. A lane that breaks the protocol changes
only its own verdict, and only in the events its words reach (see the
specification's section *Broken lanes*).

Decision
--------

``dec_valid_o`` is high for one clock per event, at phase 181 of the event
(L clocks after its nominal trailer, the same for every event of a run, see
*Veery-L1T functional specification*, sections *Event timebase* and
*Outputs*). L is at most 120 whenever more than half of the lanes taking
part keep their headers inside their spans during the lock search, whatever
the others send. After a lock taken with no lane enabled, software must
write ``RESYNC`` once it has enabled the lanes, or L is not held within 120
(the same section). ``dec_accept_o``,
``dec_bcid_o`` and ``dec_items_o`` are valid only in that clock. ``dec_items_o`` carries the
fired items, after prescale and ``ITEM_MASK``, whether or not the event was
accepted. ``daq_busy_i`` passes a two-flop synchronizer before the throttle
uses it. The throttle takes busy for an event from the level of
``daq_busy_i`` at the rising edge that ends the event's phase 178, three
clocks before its decision pulse (see the specification's section
*Throttle*). Its level in any other clock has no effect on that event.

Jet record stream
-----------------

Every event gives one record of 60 words of 64 bits in the layout of
*Veery-L1T functional specification*, section *Outputs*. Word 0 goes first
and ``jet_tlast_o`` is set on word 59 only. The stream follows AXI4-Stream:
once ``jet_tvalid_o`` is high it stays high, with ``jet_tdata_o`` and
``jet_tlast_o`` stable, until ``jet_tready_i`` is high. Records leave in event
order, and the words of two records never interleave.

The output buffer holds two whole records. The record of an event takes a
slot in the clock after its decision pulse, when room is checked, and holds it
until the handshake of its word 59. The slot is free again from the clock
after that handshake. A record that finds neither slot free is dropped whole,
the ``RECORDS_DROPPED`` counter counts it, and the next record that takes a
slot has the drop bit (word 0 bit 27) set. The decision output never waits
for the record stream.

A record is copied into its slot one word per clock, and its word 0 is
presented 63 clocks after the decision pulse at the earliest. With
``jet_tready_i`` held high the 60 words follow back to back and a slot is held
for 122 clocks, so the two slots keep up with one event every 81 clocks.

A reset cuts the record being sent. The downstream sees its words end without
``jet_tlast_o``, and the first record after the reset starts with its word 0.
The drop bit is clear in that record.

APB registers
-------------

Transfers
~~~~~~~~~

The registers sit on a 16-bit byte address (``paddr_i[15:0]``). Every register
is 32 bits and word aligned. The block takes the transfer in its setup phase
and holds ``pready_o`` low for the first 2 clocks of the access phase of a
write or of a transfer answered with an error, and the first 3 of a register
read, because decode and the read multiplexer are pipelined. A write that
waits for a commit completes 2 clocks after the copy clock. A register read
returns the value that the register holds in the second clock of its access
phase. ``pprot_i`` is ignored.

A table window or ``SPY_DATA`` access takes longer, because it is passed to
the unit that holds the table. When nothing holds it back, ``pready_o`` stays
low for the first clocks of the access phase as follows and rises in the next
one:

* 4 clocks for an isolation table read or write,
* 5 clocks for a mask read or write, a hot-tower read and a ``SPY_DATA``
  read,
* 6 clocks for a LUT read or write.

A table access can wait longer for the rows of an event, as *Table windows*
below gives, and every table window access waits for ``INIT_DONE``.

The rules are:

* Bits not listed in a register read as zero and ignore writes.
* ``pstrb_i`` selects the bytes written in an ordinary register. A write with
  ``pstrb_i`` zero changes nothing and completes without error. A read
  ignores ``pstrb_i``, so a read with strobes set is an ordinary read and
  is not an error.
* A register marked W1P acts when its byte 0 strobe is set and bit 0 of the
  written data is 1. It reads as zero.
* ``COMMIT``, marked RW1, acts on a write like a W1P register and reads 1
  while its commit is pending.
* ``pslverr_o`` is set, and nothing is changed, for an unmapped or unaligned
  address (holes inside a block included), a write to a read-only register or
  to the hot-tower window whatever its strobes (``pstrb_i`` zero included),
  and a write to a table window with ``pstrb_i`` other than ``0xF``. An
  error is answered after the 2 clocks above, without waiting for a commit
  or for ``INIT_DONE``. The ``prdata_o`` of a read answered with an error is
  not specified.
* While a commit is pending (``STATUS.COMMIT_PENDING``), a write to a staging
  register or to ``COMMIT`` waits with ``pready_o`` low until the copy is
  made. This holds whatever the data and strobes, so a ``COMMIT`` write with
  bit 0 or its byte 0 strobe clear also waits, and then completes without
  starting a commit. Reads never wait for a commit.
* Until ``STATUS.INIT_DONE`` is set, every access to a table window waits with
  ``pready_o`` low.
* While ``rst_ni`` is asserted ``pready_o`` is low and no transfer is taken.
  The reset reaches the register block 2 clocks after ``rst_ni`` rises, so a
  transfer is also taken from its access phase when its setup phase fell in
  those clocks. Such a transfer waits up to 2 clocks longer than the figures
  above. An access started in the first clock after ``rst_ni`` rises
  therefore works.

Address map
~~~~~~~~~~~

=================  ====================================================
range              content
=================  ====================================================
0x0000 to 0x004B   control, status and spy buffer, not banked
0x0400 to 0x0AFF   counters, read-only
0x1000 to 0x1FFF   staging settings, banked by ``COMMIT``
0x2000 to 0x23FF   manual mask window
0x4000 to 0x4FFF   calibration LUT window
0x5000 to 0x57FF   isolation table windows
0x8000 to 0xFF1F   hot-tower window, read-only
=================  ====================================================

Every address not listed in the tables below is unmapped.

Control and status
~~~~~~~~~~~~~~~~~~

These registers act directly and are not banked.

======  ==================  ======  ============  ===============================================
offset  name                access  reset         fields
======  ==================  ======  ============  ===============================================
0x0000  ``ID``              RO      0x56590104    31:0 block identifier and version
0x0004  ``CONTROL``         RW      0x00000000    0 ``RUN``
0x0008  ``RESYNC``          W1P     0x00000000    0 write 1 to resynchronize (one-clock pulse)
0x000C  ``COMMIT``          RW1     0x00000000    0 write 1 to commit, reads 1 while pending
0x0010  ``STATUS``          RO      see fields    0 ``INIT_DONE``, 1 ``LOCKED``, 2 ``SEARCHING``,
                                                  3 ``COMMIT_PENDING``, 4 ``ACTIVE_BANK``
0x0014  ``LANE_ENABLE_LO``  RW      0xFFFFFFFF    31:0 enable of lanes 0 to 31
0x0018  ``LANE_ENABLE_HI``  RW      0x0000000F    3:0 enable of lanes 32 to 35
0x001C  ``SLOT``            RW      0x00000000    3:0 expected header slot
0x0020  ``ORBIT``           RW      0x00000DEC    11:0 crossing IDs per orbit (3,564)
0x0024  ``CFG_ERROR_LO``    RO      0x00000000    31:0 depth error of item bucket ``n``
0x0028  ``CFG_ERROR_HI``    RO      0x00000000    0 depth error of the global bucket
0x002C  ``COUNTER_CLEAR``   W1P     0x00000000    0 write 1 to clear every counter
0x0030  ``HOT_CLEAR``       W1P     0x00000000    0 write 1 to clear the hot-tower memory
0x0034  ``SPY_CONTROL``     RW      0x00000000    0 ``ARM`` (W1P, reads 0), 1 ``MODE``
0x0038  ``SPY_BCID``        RW      0x00000000    11:0 crossing ID to capture with ``MODE`` set
0x003C  ``SPY_STATUS``      RO      see fields    0 ``ARMED``, 1 ``CAPTURED``,
                                                  27:16 crossing ID of the captured event
0x0040  ``SPY_EVENT``       RO      see fields    15:0 event number of the captured event
0x0044  ``SPY_ADDR``        RW      0x00000000    12:0 spy buffer word address
0x0048  ``SPY_DATA``        RO      none          31:0 spy buffer word at ``SPY_ADDR``
======  ==================  ======  ============  ===============================================

``ID`` holds the block identifier 0x5659 ("VY") in bits 31:16 and the
version in bits 15:0, the major number in 15:8 and the minor in 7:0. This
note describes version 1.4, whose rows are numbered as the specification's
section *Geometry* gives (see *Converting version 1.1 settings* below).

``STATUS`` reads ``INIT_DONE``, ``LOCKED`` and ``SEARCHING`` from the units
(0 after reset), ``COMMIT_PENDING`` as ``COMMIT`` reads, and ``ACTIVE_BANK``
as the active bank (0 after reset), which an event takes in the clock before
its release starts (see *Settings banks*). ``SEARCHING`` is set while a lock
search runs and stays set until ``LOCKED`` rises, in the clock after the
period start of the first event (phase -3, see the specification's section
*Lock*). ``LOCKED`` falls in the clock after the period start at which a
``RUN`` clear or ``RESYNC`` stops the events, while the events already
started are still being released and decided. After a ``RESYNC`` with
``RUN`` set, ``SEARCHING`` rises again once the release of the last event has
ended.

``INIT_DONE`` is set from the 68th rising edge of ``clk_i`` after ``rst_ni``
rises, one clock after the clear of the manual mask array has ended, and
stays set until the next reset. With the sampling clock given in
*Transfers*, a ``STATUS`` read whose setup phase starts at the 66th edge or
later, so whose ``pready_o`` is high from the 70th edge on, reads it as 1. An earlier read
reads 0.

``RUN``, ``LANE_ENABLE``, ``SLOT`` and ``ORBIT`` are live. Their outputs
change in the clock in which ``pready_o`` completes the write, and the aligner
applies them as the specification's section *Lock* describes. ``ORBIT`` must
be at least 9. The ``RESYNC`` and ``HOT_CLEAR`` pulses are high in that same
clock.

The spy registers follow *Veery-L1T functional specification*, section *Spy
buffer*, which also gives the word addresses behind ``SPY_ADDR``. ``ARM`` and
``MODE`` can be written together. The ``ARM`` pulse reaches the spy buffer in
the clock in which ``pready_o`` completes the write. The buffer decides
whether to capture an event in the clock of its row 0 release, at its
phase 75, from the arming it holds at the start of that clock and the
``MODE`` and ``SPY_BCID`` values of that clock. An ``ARM`` that completes by
phase 74 can therefore capture the event, and a ``MODE`` or ``SPY_BCID``
write that completes by phase 75 applies to it. ``SPY_STATUS`` and
``SPY_EVENT`` read the spy buffer live and are 0 after reset. A read of
``SPY_DATA`` is passed to the spy buffer like a table access and waits until
it answers (up to one event). It does not wait for ``INIT_DONE``. After
reset the buffer is cleared in 64 clocks, and a read made during the clear
waits for its end. After the answer ``SPY_ADDR`` advances by one, wrapping
from 8,191 to 0, so a block is read by one ``SPY_ADDR`` write and repeated
``SPY_DATA`` reads. A write to ``SPY_DATA`` is an error and leaves
``SPY_ADDR`` unchanged.

Bit ``n`` of ``CFG_ERROR`` (``n`` = 32 for the global bucket, in
``CFG_ERROR_HI``) is set when the bucket's depth in the active bank breaks the
rule ``BUCKET_DEPTH >= COST_BASE + COST_PER_TOWER * 4608 - 1 +
BUCKET_CREDIT``, evaluated without overflow. It shows the check of the new
bank from 4 clocks after the copy clock of a commit. The check is pipelined,
so in the 3 clocks before, it shows the new bank checked wholly or in part
on the content that bank held before the copy. A read in the first transfer
after the ``COMMIT`` write can therefore show a value that is neither the old
nor the new check. With the reset values every term is zero and no bit is set.

Counters
~~~~~~~~

Counters are read-only and saturate at their largest value. Lane counters are
16 bits and read zero-extended, the others are 32 bits. All clear at reset and
on a ``COUNTER_CLEAR`` write.

=======================================  ===========================  ===============================================
offset                                   name                         counts
=======================================  ===========================  ===============================================
0x0400 + 0x20 * lane + 4 * kind          ``LANE_ERR[lane][kind]``     events with that lane verdict, kind 0 length,
                                                                      1 header, 2 crc, 3 overflow, 4 late
0x0900                                   ``PARITY_ERRORS``            towers of good lanes with a parity error
0x0904                                   ``SATURATED_TOWERS``         conditioned towers with the saturation flag
0x0908                                   ``MASKS_SET``                auto-mask bits set by an event's update
0x090C                                   ``MASKS_RELEASED``           auto-mask bits cleared, by ``HOT_CLEAR`` too
0x0910                                   ``EVENTS_DECIDED``           decisions
0x0914                                   ``EVENTS_ACCEPTED``          accepted decisions
0x0918                                   ``RECORDS_DROPPED``          records dropped at the output buffer
0x0920 + 4 * cause                       ``VETO[cause]``              vetoes, cause 0 busy, 1 rule, 2 global bucket,
                                                                      3 no eligible item
0x0A00 + 4 * item                        ``ITEM_FIRED[item]``         decisions with the item fired
0x0A80 + 4 * item                        ``ITEM_ACCEPTED[item]``      accepted decisions with the item eligible
=======================================  ===========================  ===============================================

Lane is 0 to 35, kind 0 to 4, cause 0 to 3 and item 0 to 31. Offsets with
kind 5 to 7 are unmapped.
The tower counters add the per-event figures of the conditioner. A veto
counter counts a decision that has at least one fired item and no accept,
once in every cause bit that is set in it.

Every counter group takes the figures of an event whole, in one clock of a
fixed range of that event's phases:

=================================================  ==========================  ==========
counters                                           figures of the event        phases
=================================================  ==========================  ==========
``LANE_ERR`` (0x0400 to 0x0870)                    lane verdicts               74 to 82
tower counters (0x0900 to 0x090C)                  conditioning                139 to 170
decision counters (0x0910, 0x0914, 0x0920 on)      decision                    181 to 184
``RECORDS_DROPPED`` (0x0918)                       room check of its record    182 to 186
=================================================  ==========================  ==========

A ``COUNTER_CLEAR`` that completes by the first phase of a range therefore
leaves the event's figures counted in that group, and one that completes after
the last phase clears them. One that completes inside the range does either,
for the whole group. With events in flight a clear can so split one event
between groups, for example clear its lane errors and count its decision.

In this design each group takes an event's figures in one fixed clock. A
clear that completes at or before phase 75 (``LANE_ERR``), 142 (tower
counters), 181 (decision counters) or 183 (``RECORDS_DROPPED``) leaves the
event's figures counted in that group, and one that completes a clock later
clears them.

Staging settings
~~~~~~~~~~~~~~~~

Every setting of the units has a staging register. A read returns the staging
value, not the value in use. ``COMMIT`` copies the whole staging set into a
bank (see *Settings banks* below). The reset value of every staging register
and of both banks is the default of the specification.

=======================================  ===========================  ============  ============================
offset                                   name                         reset         fields
=======================================  ===========================  ============  ============================
0x1000 + 4 * row                         ``ETA_SCALE[row]``           0x00000100    9:0 scale, 2.8 fixed point
0x1100 + 4 * row                         ``CALIB_BIN[row]``           see below     3:0 eta bin of the row
0x1200                                   ``ZS_THRESHOLD``             0x00000000    9:0
0x1204                                   ``HOT_ENABLE``               0x00000000    0
0x1208                                   ``HOT_THRESHOLD``            0x000003E8    9:0
0x120C                                   ``HOT_RISE``                 0x00000010    7:0
0x1210                                   ``HOT_FALL``                 0x00000001    7:0
0x1214                                   ``HOT_MASK_LEVEL``           0x00000080    7:0
0x1218                                   ``HOT_RELEASE_LEVEL``        0x00000040    7:0
0x121C                                   ``SEED_THRESHOLD``           0x00000000    9:0
0x1220                                   ``HT_JET_THRESHOLD``         0x00000000    15:0
0x1224                                   ``HT_ETA_MIN``               0x00000000    5:0
0x1228                                   ``HT_ETA_MAX``               0x0000003F    5:0
0x122C                                   ``ITEM_MASK``                0x00000000    31:0 bit per item
0x1230                                   ``COST_BASE``                0x00000000    15:0 bytes
0x1234                                   ``COST_PER_TOWER``           0x00000000    7:0 bytes
0x1238                                   ``EG_SEED_THRESHOLD``        0x00000000    9:0
0x123C                                   ``TAU_SEED_THRESHOLD``       0x00000000    9:0
0x1240 + 4 * n                           ``HT_THRESHOLD[n]``          0x000FFFFF    19:0
0x1260 + 8 * n                           ``MHT2_THRESHOLD_LO[n]``     0xFFFFFFFF    31:0 threshold bits 31:0
0x1264 + 8 * n                           ``MHT2_THRESHOLD_HI[n]``     0x000001FF    8:0 threshold bits 40:32
0x1280                                   ``EG_HAD_FRAC_MAX``          0x00000007    2:0
0x1284                                   ``EG_FG_VETO``               0x00000000    0
0x1288                                   ``SEED_ROW_MIN``             0x00000000    5:0 lowest jet row
0x128C                                   ``SEED_ROW_MAX``             0x0000003F    5:0 highest jet row
0x1290                                   ``RHO_CAP``                  0x00000000    3:0 largest tower ET in ``RHO``
0x1294                                   ``PU_MODE``                  0x00000000    0 jet pile-up by ``RHO``
0x1300 + 0x10 * w                        ``WIN_M2_LOW[w]``            0x00000000    23:0 m² code
0x1304 + 0x10 * w                        ``WIN_M2_HIGH[w]``           0x00FFFFFF    23:0 m² code
0x1308 + 0x10 * w                        ``WIN_DETA_LOW[w]``          0x00000000    6:0
0x130C + 0x10 * w                        ``WIN_DETA_HIGH[w]``         0x0000005F    6:0
0x1380 + 0x10 * c                        ``JET_ET[c]``                0x00000000    15:0
0x1384 + 0x10 * c                        ``JET_ETA_MIN[c]``           0x00000000    5:0
0x1388 + 0x10 * c                        ``JET_ETA_MAX[c]``           0x0000003F    5:0
0x1400 + 0x10 * i                        ``ITEM_TERMS[i]``            0x00000000    see below
0x1404 + 0x10 * i                        ``ITEM_VETO_MASK[i]``        0x00000000    15:0 quality flags
0x1408 + 0x10 * i                        ``ITEM_PRESCALE[i]``         0x00000100    23:0 ratio, 16.8 fixed point
0x140C + 0x10 * i                        ``ITEM_CLUSTER[i]``          0x00000000    see below
0x1600 + 8 * b                           ``BUCKET_CREDIT[b]``         0x00000000    15:0 bytes per event
0x1604 + 8 * b                           ``BUCKET_DEPTH[b]``          0x00000000    23:0 bytes
0x1720 + 4 * c                           ``EG_COND[c]``               0x3F000000    see below
0x1740 + 4 * c                           ``TAU_COND[c]``              0x3F000000    see below
0x1780 + 4 * n                           ``RULE[n]``                  0x00010100    see below
0x1800 + 4 * i                           ``ITEM_TOPO[i]``             0x00000000    see below
0x1880 + 0x10 * t                        ``TRIJET_M2_LOW[t]``         0x00000000    23:0 m² code
0x1884 + 0x10 * t                        ``TRIJET_M2_HIGH[t]``        0x00FFFFFF    23:0 m² code
0x1888 + 0x10 * t                        ``TRIJET_ET_MIN[t]``         0x00000000    15:0
0x188C + 0x10 * t                        ``TRIJET_DETA_MAX[t]``       0x0000005F    6:0
0x18C0 + 8 * c                           ``JET_MHT_COND[c]``          0x000C0000    see below
0x18C4 + 8 * c                           ``JET_MHT_RANGE[c]``         0x24003F00    see below
0x1900 + 4 * row                         ``RHO_JET_AREA[row]``        0x00000000    15:0 area, 10.6 fixed point
0x1A00 + 4 * row                         ``RHO_EG_AREA[row]``         0x00000000    15:0 area, 10.6 fixed point
0x1B00 + 4 * row                         ``RHO_TAU_AREA[row]``        0x00000000    15:0 area, 10.6 fixed point
=======================================  ===========================  ============  ============================

Row is 0 to 63, ``n`` and ``t`` 0 to 3, ``w`` and ``c`` 0 to 7, ``i`` 0 to 31
and ``b`` 0 to 32 (bucket 32 is the global bucket). In ``JET_MHT_COND[c]`` and
``JET_MHT_RANGE[c]``, ``c`` is 0 to 3. Offsets 0x138C + 0x10 * c in the jet
condition block are unmapped, as is every address of 0x1000 to 0x1FFF that
the table does not list. The reset value of ``CALIB_BIN[row]`` is
``floor(row / 4)``. ``SEED_ROW_MIN`` and ``SEED_ROW_MAX`` bound the rows in
which a jet can be found (the specification's section *Pile-up and seed*). ``EG_HAD_FRAC_MAX`` and ``EG_FG_VETO`` give the
``em`` bit of every tower, and the seed thresholds, conditions and isolation
tables act as the specification's section *Electron, photon and tau
candidates* describes. With their reset values no item uses a candidate
term.

``ITEM_TERMS[i]`` fields:

=====  ============  =====================================
bits   name          meaning
=====  ============  =====================================
0      ``USE_JET``   jet term enabled
1      ``USE_HT``    HT term enabled
2      ``USE_MHT``   MHT term enabled
3      ``USE_MASS``  mass term enabled
4      ``USE_VETO``  veto term enabled
10:8   ``JET_SEL``   jet condition 0 to 7
15:12  ``JET_MIN``   minimum jet count
17:16  ``HT_SEL``    HT threshold 0 to 3
19:18  ``MHT_SEL``   MHT threshold 0 to 3
22:20  ``WIN_SEL``   mass window 0 to 7
30:24  ``WIN_MIN``   minimum pair count
=====  ============  =====================================

``ITEM_CLUSTER[i]`` fields:

=====  ============  =====================================
bits   name          meaning
=====  ============  =====================================
0      ``USE_EG``    e/γ term enabled
1      ``USE_TAU``   tau term enabled
6:4    ``EG_SEL``    e/γ condition 0 to 7
11:8   ``EG_MIN``    minimum e/γ count
14:12  ``TAU_SEL``   tau condition 0 to 7
19:16  ``TAU_MIN``   minimum tau count
=====  ============  =====================================

``ITEM_TOPO[i]`` fields:

=====  ===================  ====================================================
bits   name                 meaning
=====  ===================  ====================================================
0      ``USE_TRIJET``       trijet term enabled
1      ``USE_JET_MHT``      jet-MHT term enabled
2      ``JET_MHT_AT_MOST``  jet-MHT count at most ``JET_MHT_N``, else at least
5:4    ``TRIJET_SEL``       trijet window 0 to 3
12:8   ``TRIJET_MIN``       minimum triplet count
17:16  ``JET_MHT_SEL``      jet-MHT condition 0 to 3
23:20  ``JET_MHT_N``        jet count compared with the condition's count
=====  ===================  ====================================================

``JET_MHT_COND[c]`` fields:

=====  =============  =====================================================
bits   name           meaning
=====  =============  =====================================================
15:0   ``ET``         minimum jet ET
19:16  ``LEAD``       list entries looked at from the top, above 12 acts as 12
25:24  ``MHT_SEL``    MHT threshold 0 to 3 that the jet-MHT term needs
=====  =============  =====================================================

``JET_MHT_RANGE[c]`` fields:

=====  =============  =====================================
bits   name           meaning
=====  =============  =====================================
5:0    ``ETA_MIN``    lowest row
13:8   ``ETA_MAX``    highest row
21:16  ``DPHI_LOW``   lowest ``DPHI_MHT``
29:24  ``DPHI_HIGH``  highest ``DPHI_MHT``
=====  =============  =====================================

The trijet windows and the jet-MHT conditions act as the specification's
sections *Trijet masses*, *MHT direction* and *Trigger menu* describe. A
jet-MHT term is false in both modes in an event that does not pass the MHT
threshold that ``MHT_SEL`` of its condition names. ``DPHI_MHT`` is a column
distance. A jet sits at its column centre and the MHT can lie anywhere in its
column, so index ``d`` covers true angles from (d - 0.5) x 5° to
(d + 0.5) x 5°, clipped to 0° and 180°.

After reset a jet-MHT condition counts every valid jet of the list, and every
valid triplet falls in every trijet window. With their reset values no item
uses a trijet or jet-MHT term, so a settings set written for version 1.2 gives
the same items. These registers are staged, banked and committed like every
other setting, and *Settings banks* and *Concurrent requests* apply to them
unchanged.

``RHO_CAP``, ``PU_MODE`` and the three area tables act as the
specification's section *Event-level pile-up density* describes. ``RHO_CAP``
selects the towers that measure ``RHO`` of an event, ``PU_MODE`` 1 replaces
the chunky donut of every jet by ``floor(RHO * RHO_JET_AREA[c])`` for its
centre row ``c``, and ``RHO_EG_AREA`` and ``RHO_TAU_AREA`` raise the isolation
limit of the candidates of each row. At their reset values ``RHO`` is 0, every
term is 0 and the jets use the chunky donut, so every jet, candidate, sum,
mass, item and decision is that of version 1.3. The record carries ``RHO``
and ``G`` of its own event in word 9 whatever these settings are. ``RHO`` is 0
with ``RHO_CAP`` at 0, and ``G`` is the number of good lanes whatever the cap. They are staged, banked and committed like every other
setting, so the cap, the mode and the areas of one event always come from one
bank, although the towers are counted before the bank of the event is known.

``EG_COND[c]`` and ``TAU_COND[c]`` fields:

=====  ============  =====================================
bits   name          meaning
=====  ============  =====================================
13:0   ``ET``        minimum candidate ET field
15     ``ISO``       isolated candidates only
21:16  ``ETA_MIN``   lowest row
29:24  ``ETA_MAX``   highest row
=====  ============  =====================================

``RULE[n]`` fields:

=====  ================  ====================================
bits   name              meaning
=====  ================  ====================================
0      ``ENABLE``        rule enabled
12:8   ``MAX_ACCEPTS``   N, 1 to 16
27:16  ``WINDOW``        W in events, 1 to 4,095
=====  ================  ====================================

A ``MAX_ACCEPTS`` or ``WINDOW`` outside the ranges above, and an
``ITEM_PRESCALE`` below 256 (1.0), act as the specification's sections
*Throttle* and *Trigger menu* give. The prescaler accumulators, the bucket
levels and the accept history of the rules are cleared by reset only. A
commit, ``COUNTER_CLEAR``, ``RESYNC`` or a ``RUN`` clear leaves them as they
are, and the buckets gain credit only at events, so they do not fill while no
event runs.

Table windows
~~~~~~~~~~~~~

The manual mask array, the calibration LUT, the two isolation tables and the
hot-tower memory are not banked. An access to a window is passed to the
unit that holds the table and waits until that unit answers. A write takes
effect between rows or between events, so an event in flight can see the old
or the new content of the entries touched. Writes take effect in APB order,
and once a row sees a write, every later row and every later event sees it
too. An event whose release starts after the write's ``pready_o`` sees the
new content. The multiplier and the offset of a LUT entry are separate words,
so an event can see a new multiplier with the old offset.

A write stores only the bits of the entry's field, given in the table below,
and a read returns zero in every other bit. The LUT offset therefore reads
back in bits 15:0 without sign extension, and bits 31:8 of mask word 2 read
zero. A mask, LUT or isolation read returns the last value written. A
hot-tower read returns the content before or after the update of an event in
flight, never a mix of the two.

The tables differ in how long an access can wait for the rows of an event:

* A mask write never waits for rows. When it arrives while an event is
  being conditioned, it lands between two of its rows.
* A LUT write needs two clocks in a row in which no row with a jet
  candidate is calibrated. Rows without candidates leave such clocks, so a
  write can land between two rows of the event being calibrated. The rows
  of an event are calibrated at its phases 94 to 157. When every row of
  that event has a candidate, the write waits for the end of its rows. A
  write whose APB setup phase falls at phase 89 to 154 of that event then
  completes (``pready_o``) at phase 161. One set up at phase 88 or earlier
  lands before the first row and completes in the usual 7 clocks after its
  setup phase.
* A mask read waits for the end of the rows being conditioned, and a LUT
  read for one clock without a candidate row. Its completion clock during
  the rows is not specified beyond that.
* An isolation table read or write never waits for rows. A write lands in
  the clock in which the unit takes it, between two rows when an event is
  passing, and every row reads the thresholds of both kinds in one clock.
* A hot-tower read waits until no row of an event is in the hot-tower
  monitor, up to one event.

==========  ===================================  ======  ====================================================
window      offset of entry                      access  data
==========  ===================================  ======  ====================================================
mask        0x2000 + 16 * row + 4 * w            RW      mask bits ``32w`` to ``32w + 31`` of the row, w 0 to 2
                                                         (word 2 holds phi 64 to 71 in bits 7:0)
LUT         0x4000 + 256 * bin + 8 * etbin + 4k  RW      k = 0 multiplier in 17:0, k = 1 offset in 15:0
e/γ iso     0x5000 + 64 * bin + 4 * isobin       RW      threshold in 15:0
tau iso     0x5400 + 64 * bin + 4 * isobin       RW      threshold in 15:0
hot tower   0x8000 + 512 * row + 4 * phi         RO      count in 7:0, auto-mask bit in 8
==========  ===================================  ======  ====================================================

Row is 0 to 63, phi 0 to 71, bin 0 to 15, etbin 0 to 31 and isobin 0 to 15
(the isolation ET bin). Mask word 3 of a row and phi 72 to 127 of a hot-tower
row are unmapped. The manual mask array is zero after
reset. The LUT is identity (multiplier 1,024, offset 0) and the hot-tower
memory is zero once ``INIT_DONE`` is set. Every isolation threshold is 65,535
after reset. A threshold write applies to whole rows, so the candidates of
one row of one kind always see one table state.

Converting version 1.1 settings
-------------------------------

Version 1.2 adds four forward rows on each side, so every row index moves.
Central row ``k`` of version 1.1 (0 to 55) is row ``k + 4``, rows 0 to 3 and
60 to 63 are the new forward rows, and the record carries a format number
(word 0, bits 23:20) so that a reader sees the numbering. It is 2 in version
1.2, 3 in version 1.3, which adds word 59, and 4 from version 1.4, which
adds ``RHO`` and ``G`` to word 9. A setting written for
version 1.1 converts as follows:

===================================================  ==========================================================
setting of version 1.1                               version 1.2
===================================================  ==========================================================
``ETA_SCALE[k]``, ``CALIB_BIN[k]``                   ``ETA_SCALE[k + 4]``, ``CALIB_BIN[k + 4]``. Rows 0 to 3
                                                     and 60 to 63 take values of their own.
mask word ``(k, w)``, hot-tower entry ``(k, phi)``   row ``k + 4``, same word or phi
``HT_ETA_MIN``, ``HT_ETA_MAX``                       each plus 4
``JET_ETA_MIN[c]``, ``JET_ETA_MAX[c]``               each plus 4
``ETA_MIN`` and ``ETA_MAX`` of ``EG_COND[c]`` and    each plus 4
``TAU_COND[c]``
``WIN_DETA_LOW[w]``, ``WIN_DETA_HIGH[w]``            unchanged, since dEta of two central jets is their row
                                                     difference. A ``WIN_DETA_HIGH`` of 55 now also counts
                                                     forward pairs up to dEta 55.
calibration LUT, isolation tables, thresholds        unchanged, with the eta bins of the moved ``CALIB_BIN``
none                                                 ``SEED_ROW_MIN`` = 4 and ``SEED_ROW_MAX`` = 59 keep the
                                                     jets to the central rows
===================================================  ==========================================================

A row limit above 55, which reached past the last row of version 1.1,
converts to 63. With these settings and no energy in the forward rows, every jet, candidate,
sum, mass, item and decision of an event is that of version 1.1 with its rows
renumbered. The local maximum compares tower ET, so forward towers of zero ET
neither block a central jet nor enter any sum.

Settings banks
--------------

The units read their settings from two banks. Every event carries the index of
its bank in its tag, and every unit reads the bank its event names, so one
event sees one settings set in every unit. An event is in flight from the
clock in which the aligner releases its row 0 until its decision pulse.

Writing 1 to ``COMMIT`` requests a copy of the whole staging set into the bank
that is not active. The copy is made in the clock after the first clock in
which the commit is pending, no event in flight names that bank and no event
starts its release naming it. At the end of the copy clock the bank also
becomes active, and the events that start their release from the second
clock after the copy carry it. Until the copy is made
the commit is pending, ``COMMIT`` and ``STATUS.COMMIT_PENDING`` read 1, and
writes to staging registers and to ``COMMIT`` wait. When the target bank is
free, the copy is made in the clock after the one in which ``pready_o``
completes the ``COMMIT`` write, so the next transfer already sees the commit
done.

The copy and the switch of ``ACTIVE_BANK`` take effect at the end of the copy
clock. The aligner takes the bank of an event from the active bank in the
clock before its row 0 release (its phase 74). An event whose release starts
in the copy clock or in the clock after it therefore keeps the old bank, and
every event whose release starts later carries the new one.

Since an event is released 81 clocks after the one before and decided 106
clocks after its own release, at most two events are in flight. The last
event that can carry the old bank starts its release in the clock after the
copy and is decided 106 clocks later, so the old bank is free again no later
than 108 clocks after the copy. A commit whose ``COMMIT`` write completes
after that is copied in the next clock, and an earlier one waits at most
until 109 clocks after the copy before it.

Resets
------

``rst_ni`` is released through a two-flop synchronizer inside the block.
While it is asserted, ``lane_tready_o``, ``jet_tvalid_o``, ``dec_valid_o`` and
``pready_o`` are low and no transfer is taken on any port. After release:

* every register, staging register and both banks hold their reset values,
  ``ACTIVE_BANK`` is 0 and no commit is pending,
* every counter is zero,
* the bucket levels, the prescaler accumulators and the accept history of
  the rules are zero, and the first event released has event number 0,
* the output buffer is empty and no drop is pending,
* the block is idle and unlocked, and the units clear the manual mask array
  and the hot-tower memory and write the identity LUT before ``INIT_DONE`` is
  set. The isolation tables hold their reset values at once. The spy buffer
  is cleared on its own and does not hold back ``INIT_DONE``,
* events in flight at the reset are lost, without decision or record.

An APB access to an ordinary register in the first clock after release works.
An access to a table window waits for ``INIT_DONE``.

Concurrent requests
-------------------

=============================================  ===================================================================
requests that meet                             outcome
=============================================  ===================================================================
staging write and commit copy                  cannot meet: the write waits while the commit is pending. A staging
                                               write that completed before the ``COMMIT`` write is in the copy,
                                               one that completes after it is not.
``COMMIT`` write while a commit is pending     waits until the pending copy is made, then starts a new commit
                                               when its byte 0 strobe and bit 0 are set, and completes without
                                               effect otherwise
event release start and commit copy            an event whose release starts in the copy clock or in the clock
                                               after it keeps the old bank (see *Settings banks*)
commit and the ``RHO`` of an event in flight   the cap, the mode and the three areas of an event come from the
                                               bank in its tag. Its towers are counted before that bank is known,
                                               in a form that serves every cap, so a commit that lands while its
                                               rows arrive changes only which bank it takes.
decision freeing a bank and commit copy        the copy is made 2 clocks after the decision pulse of the last
                                               event that names the target bank, or in the clock after the
                                               ``COMMIT`` write completes when that is later
read of a staging register while pending       returns the staging value, without waiting
``CFG_ERROR`` read and commit copy             is not specified until 4 clocks after the copy clock, and shows the
                                               new bank's check from then on
counter increment and ``COUNTER_CLEAR``        the clear acts in the clock in which ``pready_o`` completes it. In
                                               each counter group an event's figures are counted when the clear
                                               completes by the first phase of the group's range in *Counters*
                                               and cleared when it completes after the last phase. Within a group
                                               an event is counted or cleared whole.
counter read and counter increment             order free: the read returns the value of one clock of its
                                               transfer, with or without an increment that arrives during the
                                               transfer
counter increment at the largest value         the counter holds its largest value
table write and an event reading that entry    order free: the event sees the old or the new content
table read and an event updating that entry    order free: the read returns the content before or after the update
table write and a read of the same entry       cannot meet: APB transfers are serial, and the read returns the
                                               last value written (see *Table windows*)
table write and the initialization             cannot meet: the write waits for ``INIT_DONE`` and lands after the
                                               initialization, which never overwrites it
``HOT_CLEAR`` and an event in flight           the first event that starts its conditioning after the clock in
                                               which ``pready_o`` completes the write clears the memory. An event
                                               starts its conditioning with its row 0 release, at its phase 75,
                                               so a write that completes by phase 74 clears in that event and one
                                               that completes from phase 75 on clears in the next. The clearing
                                               event is conditioned with the old mask bits and writes zero to
                                               every count and mask bit. An event already being conditioned
                                               updates as usual. While no event runs, the clear waits for the
                                               next one.
``HOT_CLEAR`` twice before an event            the clears merge into one
``HOT_CLEAR`` and a hot-tower read             the memory keeps its old content until the clearing event updates
                                               it, so a read before that event returns the old content
``ARM`` and the release of an event            an ``ARM`` that completes by phase 73 of an event can capture that
                                               event, one that completes from phase 77 on waits for the next
                                               event, and one at phase 74 to 76 may do either. In this design
                                               the boundary lies between phases 74 and 75 (see *Control and
                                               status*).
``ARM`` during a capture                       the capture stops, ``CAPTURED`` stays clear, and the buffer is
                                               armed for the events that start their release later. Rows stored by
                                               the stopped capture stay until they are overwritten, and
                                               ``SPY_STATUS``, ``SPY_EVENT`` and the verdict and tag words show the
                                               stopped event. An ``ARM`` that completes at phase 75 of an event
                                               that the buffer, already armed, captures stops that capture after
                                               its row 0.
``MODE`` or ``SPY_BCID`` write while armed     applies to the events whose release starts after it, with the
                                               phases given for ``ARM``. In this design the boundary lies between
                                               phases 75 and 76.
``SPY_DATA`` read and a capture in progress    the word of a row is the previous capture's until that row is
                                               stored and the new one's after it. The verdict and tag words are
                                               old or new until ``CAPTURED`` sets (see the specification).
``SPY_DATA`` read while armed, before capture  the previous capture, since arming does not clear the buffer
``SPY_ADDR`` write and its advance             cannot meet: both come from APB transfers, which are serial
``RUN`` set before ``INIT_DONE``               the search starts once ``INIT_DONE`` is set (see the
                                               specification's section *Lock*)
``RESYNC`` or ``RUN`` clear and an event       every event already started is released and decided (see the
                                               specification's section *Lock*). A write that completes 3 clocks
                                               or more before a period start stops the event of that period
                                               start, one that completes after it lets that event run, and one
                                               in the 2 clocks before it or in its clock may do either. In this
                                               design every write that completes by the period start clock,
                                               that clock included, stops the event of that period start. A
                                               ``RUN`` clear that is undone before the next period start still
                                               stops the events, as a ``RESYNC`` does.
``LOCKED`` and a ``RUN`` clear or ``RESYNC``   ``LOCKED`` falls in the clock after the period start at which the
                                               events stop, before the events already started have been decided
``RESYNC`` while idle or draining              does nothing and is not kept. When a drain ends the aligner is idle,
                                               and with ``RUN`` set it starts a search, whether or not a ``RESYNC``
                                               came during the drain.
``RESYNC`` during a search                     the search restarts with its records dropped, ``SEARCHING`` stays
                                               set (see the specification's section *Lock*)
lane enable or ``SLOT`` write during a search  the search goes on. It uses the enables of ``q`` = 323 and ``SLOT``
                                               as it is 2 clocks after each header reaches the lane input (see the
                                               specification's section *Lock*)
``SLOT`` or lane enable write while locked     the lock is kept. Each event takes both at its phase 74, so a write
                                               by phase 72 applies to the event and one from phase 75 on to the
                                               next (see the specification's section *Lock*)
``ORBIT`` write while searching or locked      the value in use is kept. The next search takes the new one at its
                                               ``q`` = 0, after ``RESYNC``, after ``RUN`` is cleared and set
                                               again, or after a search without a majority (see the
                                               specification's section *Lock*)
live register write and an event in flight     the new value is out from the clock in which the write completes.
                                               Units take it where the specification says.
``daq_busy_i`` and a decision                  only the level at the edge that ends phase 178 of the event counts
                                               (see *Decision*)
two decisions and one free slot                the first record takes the slot, the second is dropped
room check and a slot being emptied            a slot is free from the clock after its word 59 handshake, so a
                                               record checked in the clock of the handshake sees it occupied
a dropped record and the next record           the drop bit is carried by the next record kept. Further dropped
                                               records leave it set, and one record carries it.
decision and a full output buffer              the decision is never delayed
reset and a record being sent                  the record is cut and lost (see *Jet record stream*)
APB access and reset                           ``pready_o`` stays low in reset. A master that holds its access
                                               phase through the reset has that transfer carried out after the
                                               release, as if it had started then.
=============================================  ===================================================================
