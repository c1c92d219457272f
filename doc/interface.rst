..
   =============================================================================
   interface.rst : Gravina-BDT datasheet, ports, registers and behaviour
   =============================================================================

######################################
Gravina-BDT interface specification
######################################

1. Overview
===========

Gravina-BDT is a fixed-latency boosted-decision-tree trigger processor. It receives
one event on twelve input lanes, the objects on eight object lanes and 28 tracks
on four track lanes, checks and aligns them against the start-of-event marker,
finds the primary vertex of the tracks, builds a 144-entry feature vector,
evaluates 256 trees of depth six, forms up to four class scores and 64 trigger
bits, and places the accept decision exactly LATENCY clocks after the event's
marker. A new event can start every 8 clocks. The 12-lane input, a build with
OBJ_LANES = 12, receives the objects on twelve object lanes in a dense frame of
eight objects each, on sixteen lanes in all.

The block has one clock and one synchronous active-low reset. The main path has
no backpressure. Only the DAQ stream can stall, and a stall there drops decision
records, never decisions.

This document specifies what is seen at the ports and registers. A value that a
reference model needs is given once, in the section that owns it.

1.1 Timing convention
---------------------

All inputs are sampled and all outputs change at the rising edge of ``i_clk``.
Edges are counted from the edge at which a marker is sampled, which is edge 0 of
that event (T\ :sub:`E`). A statement such as "present at edge T+25" means the
value is stable before and sampled at that edge. An APB write takes effect at the
edge that completes its access phase (PSEL, PENABLE and PREADY high). Any other
logic that samples the written register at that same edge sees the old value.

2. Ports
========

The port list of ``gv_top`` is given in the table below. Widths are in bits.

=================  =====  ===  =================================================
Signal             Width  Dir  Description
=================  =====  ===  =================================================
i_clk              1      in   Core clock, 533 MHz on the reference flow
i_rst_n            1      in   Synchronous reset, active low
i_evt_marker       1      in   Start-of-event marker, one-clock pulse
i_evt_tag          16     in   Event tag, valid with i_evt_marker
i_lane_data        Lx64   in   Lane words, lane l in bits 64l+63:64l
i_lane_valid       L      in   Word valid, one bit per lane
i_lane_start       L      in   First word of a frame, qualified by valid
o_dec_valid        1      out  Decision strobe, one per event
o_dec_accept       1      out  Accept, qualified by o_dec_valid
o_dec_tag          16     out  Tag of the decided event
o_daq_tdata        128    out  AXI4-Stream data
o_daq_tvalid       1      out  AXI4-Stream valid
i_daq_tready       1      in   AXI4-Stream ready
o_daq_tlast        1      out  Last beat of a decision record
o_daq_busy         1      out  Readout FIFO above high water
i_apb_psel         1      in   APB4 select
i_apb_penable      1      in   APB4 enable
i_apb_pwrite       1      in   APB4 write
i_apb_paddr        20     in   APB4 byte address
i_apb_pwdata       32     in   APB4 write data
i_apb_pstrb        4      in   APB4 write strobes
i_apb_pprot        3      in   APB4 protection, ignored
o_apb_prdata       32     out  APB4 read data
o_apb_pready       1      out  APB4 ready
o_apb_pslverr      1      out  APB4 error
=================  =====  ===  =================================================

The number of lanes L is 12, or 16 when OBJ_LANES is 12 (section 17).

When ``o_dec_valid`` is low, ``o_dec_accept`` and ``o_dec_tag`` are zero. When
``o_apb_pready`` is low or the transfer is a write, ``o_apb_prdata`` is zero.

The block has the build parameters below. They are set at elaboration and are
visible in the BUILD register.

==============  =======  ======================================================
Parameter       Default  Effect
==============  =======  ======================================================
TREE_LANES      32       Tree lanes, 8 trees each. 32 is the shipped value.
PAIRWISE_EN     1        Pairwise feature entries (section 7.5)
SPY_EN          1        512-event spy buffer (section 15)
MULTICLASS_EN   1        Four class scores, otherwise one
TRACK_EN        1        Track lanes 8 to 11 and the track entries (section 7.8)
OBJ_LANES       8        Object lanes, 8 or 12. With 12, lanes 12 to 15 are
                         object lanes and every object lane sends the dense
                         frame (section 4.1).
==============  =======  ======================================================

The default build is the shipped build. The five builds that are verified are
listed below, and section 17 lists what each option changes at the ports and
registers. The 12-lane input is the default build with OBJ_LANES = 12, and its
build name in the Makefile is ``input12``.

=============  ==========  ===========  ======  =============  ========  =========
Build          TREE_LANES  PAIRWISE_EN  SPY_EN  MULTICLASS_EN  TRACK_EN  OBJ_LANES
=============  ==========  ===========  ======  =============  ========  =========
default        32          1            1       1              1         8
8-lane         8           1            1       1              1         8
minimum        32          0            0       0              1         8
no-track       32          1            1       1              0         8
12-lane input  32          1            1       1              1         12
=============  ==========  ===========  ======  =============  ========  =========

3. Events and markers
=====================

3.1 Markers and run enable
--------------------------

A marker is a one-clock pulse on ``i_evt_marker`` with the event tag on
``i_evt_tag``. A marker sampled at edge n opens an event when all of the
following hold:

* CTRL.RUN_EN is 1 at edge n (the value before any write completing at edge n).
* No marker opened an event at edges n-7 to n-1.

A marker sampled while the run is disabled opens no event and increments
MARKER_IDLE. A marker that arrives while the run is enabled but less than 8 clocks
after the last marker that opened an event is dropped and increments MARKER_DROP.
The 8-clock spacing is measured from the last event-opening marker, across changes
of RUN_EN. Reset forgets it, so the first marker after reset is never dropped for
spacing.

Tags are event numbers that increase by one per event, modulo 2\ :sup:`16`. Every
event except the first of a run is checked against the tag of the previous event
of the same run. When its tag is not the previous tag plus one, the event is
still processed, its record carries the tag sequence flag, and TAG_SEQ is
incremented.

A run starts at the edge where CTRL.RUN_EN changes from 0 to 1. The first event
opened after that edge is the first event of the run. Events in flight when the
run is disabled complete normally. An event is in flight from its marker edge to
its decision edge, inclusive. STATUS.BUSY is 1 from the edge after an event's
marker to its decision edge, so a register read completing at the marker edge
itself still returns the old value. A run-constant write at that edge is refused
anyway, because the run is enabled. STATUS bit 5 rises at the same edge as BUSY
for the first event of a run, and reads 0 again after the write that disables
the run.

3.2 Decision port
-----------------

Every event produces exactly one decision. ``o_dec_valid`` is high for one clock
at edge T\ :sub:`E` + LATENCY, with ``o_dec_accept`` and ``o_dec_tag`` (the
event's tag). Because markers are at least 8 clocks apart, decisions are too.
LATENCY is the value of the LATENCY register, which cannot change while an event
is in flight (section 14.3).

The natural latency, the smallest LATENCY, is 58 clocks. LATENCY can be set from
58 to 255. The natural latency is the same in every build.

4. Lane frames
==============

4.1 Frame format
----------------

Each lane carries one frame of eight 64-bit words per event. Lanes 0 to 7 are
object lanes and lanes 8 to 11 are track lanes. When OBJ_LANES is 12, lanes 12
to 15 are object lanes too. In the standard frame, words 0 to 6 are object
words, which carry tracks on a track lane, and word 7 is the trailer. Track
lanes always send the standard frame, and so do the object lanes of every build
except the 12-lane input, whose object lanes send the dense frame described at
the end of this section. The first word has ``i_lane_start`` high. Words of a
frame must carry ``i_lane_valid`` but need not be on consecutive clocks. An
object word has the fields below.

=======  =======  =============================================================
Bits     Field    Meaning
=======  =======  =============================================================
63       present  Object present
62:60    type     1 jet, 2 e/gamma, 3 muon, 4 tau, 5 energy sum, 6 track,
                  others none
59:44    pt       Transverse momentum, unsigned, 1 LSB per unit
43:32    eta      Pseudorapidity, two's complement, 1/256 per LSB
31:20    phi      Azimuth, unsigned, 2*pi/4096 per LSB, wraps at 4096
19:0     quality  Type-specific, see below
=======  =======  =============================================================

The quality field is laid out per type as follows. For the five object types,
bits 15:0 are the quality value used in the feature vector.

=========  ===================================================================
Type       Quality bits
=========  ===================================================================
jet        15:0 flavour-tag value, 19:16 reserved
e/gamma    15:0 isolation, 16 track-matched (electron), 17 tight, 19:18 reserved
muon       15:0 quality, 16 charge sign, 17 charge valid, 19:18 reserved
tau        15:0 isolation, 16 isolated, 19:17 reserved
sum        19:0 reserved
track      11:0 z0, 14:12 stub count, 17:15 chi2 class, 18 charge (1 negative),
           19 reserved
=========  ===================================================================

The z0 of a track is two's complement, 0.1 mm per LSB (-2048 to 2047). The stub
count and the chi2 class are unsigned, 0 to 7.

An energy sum word uses ``pt`` for its value and ``phi`` for the direction of the
missing sums. The trailer holds the tag and the CRC.

=======  ========  ============================================================
Bits     Field     Meaning
=======  ========  ============================================================
63:48    tag       Event tag
47:44    lane      Lane number of the sender, 0 to 11
43:16    reserved  Sent as zero, covered by the CRC
15:0     crc       CRC-16 of the frame
=======  ========  ============================================================

Every lane sends its own number. In release 1.1 the lane field was bits 47:45
and bit 44 was reserved, so an object lane n of release 1.1 sends 2n in the
field of this release. Its frames then fail rule 2 of section 5.2 (tag flag and
STRAY) on every lane except lane 0.

A dense frame has eight object words and no trailer. Bits 19:16 of each word
carry four bits of the event tag or of the CRC, as listed below, and every
other bit keeps the object word layout.

=====  ===========  ==========
Word   Bits 19:16   Field bits
=====  ===========  ==========
0      tag          15:12
1      tag          11:8
2      tag          7:4
3      tag          3:0
4      crc          15:12
5      crc          11:8
6      crc          7:4
7      crc          3:0
=====  ===========  ==========

Bits 19:16 of a dense word are not object data. The aligned read, the spy buffer
and the feature vector see them as zero. The e/gamma bits 16 and 17, the muon
bits 16 and 17 and the tau bit 16 therefore do not exist in a dense frame. The
feature vector uses quality bits 15:0 only (section 7.1), so no feature entry
depends on the frame format.

4.2 CRC-16
----------

The CRC uses the polynomial x\ :sup:`16` + x\ :sup:`12` + x\ :sup:`5` + 1
(0x1021) with initial value 0xFFFF, no reflection and no final XOR. It covers 496
bits in this order: word 0 bit 63 first down to bit 0, then words 1 to 6 the same
way, then trailer bits 63 down to 16. The CRC register after the last bit is the
``crc`` field. Over the ASCII string "123456789" this CRC gives 0x29B1.

The worked example below is a frame from lane 2 with tag 0x1234, a jet with pT
0x0123, eta -100, phi 0x100 and quality 0x42 in word 0, a jet with pT 0x45, eta
200, phi 0xF00 and quality 0x10 in word 1, and empty words 2 to 6.

=======  ==================
Word     Value
=======  ==================
0        0x90123F9C10000042
1        0x900450C8F0000010
2 to 6   0x0000000000000000
7        0x1234200000007AF2
=======  ==================

The CRC of a dense frame uses the same polynomial, initial value and bit order.
It covers 500 bits in this order: the 4-bit lane number (0 to 7 or 12 to 15),
bit 3 first, then words 0 to 7, each from bit 63 down to bit 0, leaving out bits
19:16 of words 4 to 7. The tag bits in words 0 to 3 are covered. The CRC
register after the last bit is the ``crc`` field of words 4 to 7. The sender
uses its own lane number and the receiver the number of the lane that the frame
arrives on. Because a dense frame has no lane field, a frame that arrives on
another lane fails the CRC (rule 1 of section 5.2) instead of the lane check.

The worked example below is a dense frame from lane 12 with tag 0x5A3C. Words 0,
1, 2 and 5 are muons, with the fields listed below, and the other words are
empty.

====  ======  ====  =====  =======
Word  pT      eta   phi    quality
====  ======  ====  =====  =======
0     0x0150  -300  0x200  0x0123
1     0x0042  512   0xFF0  0x0007
2     0x0009  0     0x800  0xFFFF
5     0x1234  -1    0x001  0xBEEF
====  ======  ====  =====  =======

The CRC is 0x6C26. Each word is given below with bits 19:16 zero and as sent.

====  ==================  ==================
Word  Bits 19:16 zero     Sent
====  ==================  ==================
0     0xB0150ED420000123  0xB0150ED420050123
1     0xB0042200FF000007  0xB0042200FF0A0007
2     0xB00090008000FFFF  0xB00090008003FFFF
3     0x0000000000000000  0x00000000000C0000
4     0x0000000000000000  0x0000000000060000
5     0xB1234FFF0010BEEF  0xB1234FFF001CBEEF
6     0x0000000000000000  0x0000000000020000
7     0x0000000000000000  0x0000000000060000
====  ==================  ==================

4.3 Slot map
------------

The slot of an object word is fixed by its position. In every build except the
12-lane input, word w of object lane l (0 to 7) is slot s = 7l + w, which gives
56 slots. In the 12-lane input the object lanes are numbered k = 0 to 11.
Object lanes 0 to 7 are lanes 0 to 7, object lanes 8 to 11 are lanes 12 to 15,
and word w of object lane k is slot s = 8k + w, which gives 96 slots. Slots are
typed as listed below.

=========  ==============  ==============  =========================
Type       Standard slots  12-lane input   Order
=========  ==============  ==============  =========================
jet        0 - 15          0 - 31          jet j is slot j
e/gamma    16 - 31         32 - 55         e/gamma j is slot f + j
muon       32 - 39         56 - 71         muon j is slot f + j
tau        40 - 47         72 - 87         tau j is slot f + j
sum        48 - 55         88 - 95         sum k is slot f + k
=========  ==============  ==============  =========================

In the table f is the first slot of the type in the map of the build. The
energy sums are assigned in both maps as follows: sum 0 total ET, 1 total HT, 2
missing ET (with direction), 3 missing HT (with direction), 4 electromagnetic
ET, 5 forward HT, 6 and 7 for the user.

An object is valid when its ``present`` bit is set, its ``type`` equals the type
of its slot, and its lane is good for the event (section 5.3). A track word on an
object lane is therefore an invalid object.

4.4 Track numbering
-------------------

Track t (0 to 27) is word w of track lane l, with t = 7 * (l - 8) + w. The track
words take no slot. They are read by the vertex (section 7.8) and captured by the
spy buffer.

5. Alignment
============

5.1 Frame assembly
------------------

The rules of this section apply to the object lanes and the track lanes alike,
and to both frame formats. Each lane is assembled on its own, whether or not the
run is enabled. A frame starts at the edge s at which its start word is sampled,
and is complete at the edge t at which its eighth valid word is sampled. That
word is the trailer of a standard frame and word 7 of a dense frame. Wherever
this specification names the trailer of a frame, word 7 of a dense frame takes
its place.

* A valid word with ``i_lane_start`` high starts a new frame. If a frame was in
  progress on the lane, that frame is truncated: it is discarded and TRUNC is
  incremented.
* A valid word with ``i_lane_start`` low extends the frame in progress. When no
  frame is in progress it is an orphan word: it is discarded and STRAY is
  incremented.

5.2 Attribution at the trailer
------------------------------

The open events at edge t are the events with T\ :sub:`E` <= t <= T\ :sub:`E` +
23. There are at most four. The window of event E is the start edges
T\ :sub:`E` to T\ :sub:`E` + 16. The tag of a dense frame is formed from bits
19:16 of its words 0 to 3 (section 4.1). A complete frame is handled by the
first rule that applies.

1. CRC wrong. Every open event whose window contains s gets the CRC flag on this
   lane. The frame is discarded.
2. CRC right, and the lane field differs from the lane number or the tag matches
   no open event. Every open event whose window contains s gets the tag flag on
   this lane. The frame is discarded and STRAY is incremented. A dense frame has
   no lane field, so only its tag is compared.
3. CRC right and the tag matches an open event. If several open events carry the
   tag, the oldest is taken (event E below).

   a. s earlier than T\ :sub:`E`: E gets the skew flag and the frame is
      discarded.
   b. s inside E's window and E holds no frame on this lane: the frame is held
      as E's frame.
   c. s inside E's window and E already holds a frame on this lane: E gets the
      tag flag (a duplicate) and this frame is discarded. The held frame stays,
      but the lane is no longer good for E.

A frame with the right tag that completes after T\ :sub:`E` + 23 finds E closed
and falls under rule 2 or, for another event with the same tag, rule 3.

A lane of the 12-lane input reads every frame in the format of the lane. A
standard frame on a dense lane is therefore read as a dense frame, with its
trailer as object word 7, and takes the tag and CRC found in bits 19:16 of its
words (both are 0x0000 when those bits are zero). It normally fails rule 1. When
its dense CRC happens to match, it is handled by rule 2 or rule 3 as any other
frame. Because the polynomial has the factor x + 1, a correctly sent standard
frame read as dense can pass the CRC only on a lane whose number has even
parity (lanes 0, 3, 5, 6, 12 and 15), where it passes with a probability of
2\ :sup:`-15`.

5.3 Read and lane flags
-----------------------

Event E is read at edge T\ :sub:`E` + 25, in one clock and whether or not any
lane has delivered. A lane is good for E when E holds exactly one frame on it
and E has no tag flag on it. The objects or tracks of a good lane are the words
of that frame, with bits 19:16 of a dense word read as zero. The words of a lane
that is not good are not used, and every object or track from it is invalid.

The four flags of lane l for event E are reported only when the lane is not good
(a good lane reports all four as zero). They are formed as follows.

====== ===================================================================
Flag   Set for E on lane l when
====== ===================================================================
crc    rule 1 applied for E
tag    rule 2 or rule 3c applied for E
skew   rule 3a applied for E, or a frame is in progress on the lane at edge
       T\ :sub:`E` + 23 (its start sampled at or before edge T\ :sub:`E` + 23,
       its trailer not)
absent no other flag is set and the lane is not good
====== ===================================================================

Each flag that is reported at the read (none for a good lane) increments the
lane's counter for that flag (ABSENT, CRC, TAG or SKEW) once. A register read
completing at edge T\ :sub:`E` + 27 or later includes the increment, and one
completing earlier does not. A lane that is late beyond the window therefore
shows skew for an event whose frame is still arriving at edge T\ :sub:`E` + 23,
and a missing frame shows absent. Note that a frame started for event E+1 early
in its own window can be in progress at T\ :sub:`E` + 23, so an event whose
frame is simply missing can be reported as skew on a lane with more than 8
clocks of skew.

A held frame is released at the read of its event. A frame in progress holds its
storage until its trailer, or until the next start word truncates it, so a broken
frame never holds storage for good. Because events open at least 8 clocks apart,
a lane never stores more than three frames besides the one in progress, whatever
its traffic, so every start word starts a frame.

Event E's read also presents its tag, its bank (section 13) and the flags of all
lanes (12, or 16 when OBJ_LANES is 12). The flags are carried in the decision
record (section 12).

6. Objects and sorting
======================

The typed slots hold 16 jets, 16 e/gamma, 8 muons, 8 taus and 8 sums, each with
its valid bit. In the 12-lane input they hold 32 jets, 24 e/gamma, 16 muons, 16
taus and 8 sums. The leading objects are selected per type in every build: 4
jets, 2 e/gamma, 2 muons and 2 taus. Within a type, objects are ranked by valid
first, then by pT from high to low, then by lower slot. The leading list is
numbered 0 to 9 in the order j0, j1, j2, j3, e0, e1, m0, m1, t0, t1. A leading
object is invalid when its type has fewer valid objects than its rank needs.

7. Feature vector
=================

7.1 Keys
--------

The feature vector has 144 entries. Each entry is a 16-bit unsigned key and a
valid bit. Keys are ordered as the physical quantity, so every tree node and
feature cut uses one unsigned 16-bit compare. An invalid entry has key 0. The
encodings are listed below.

=========  ==================================================================
Quantity   Key
=========  ==================================================================
pT, sum    the 16-bit value
eta        {4'b0, ~eta[11], eta[10:0]} (offset binary)
z0         {4'b0, ~z0[11], z0[10:0]} (offset binary)
phi        {4'b0, phi}
quality    quality[15:0]
count      the number of valid objects (0 to 16, or 0 to 32 in the 12-lane
           input) or of tracks (0 to 28)
deta       \|eta_a - eta_b\| in eta LSB, 0 to 4095
dz         \|z0 - z_PV\| in z0 LSB, 0 to 4064
dphi       wrapped \|phi_a - phi_b\| in phi LSB, 0 to 2048
mass       the mass-squared code of section 7.6
=========  ==================================================================

The wrapped delta-phi is d = (phi_a - phi_b) mod 4096, replaced by 4096 - d when
d > 2048. For example, phi 4095 and phi 1 give 2.

7.2 Layout
----------

The entries are laid out as follows.

=========  ==============================================================
Entries    Content
=========  ==============================================================
0 - 39     leading object o (0 to 9): 4o pT, 4o+1 eta, 4o+2 phi, 4o+3 quality
40 - 43    counts of valid jets, e/gamma, muons, taus
44 - 51    sum k (0 to 7): value of sum k (section 4.3)
52         HT of the leading jets
53         pT sum of the leading leptons
54         missing ET direction (phi of sum 2)
55         missing HT direction (phi of sum 3)
56 - 127   pair p (0 to 23): 56+3p deta, 57+3p dphi, 58+3p mass
128 - 143  track group (section 7.9)
=========  ==============================================================

Every entry has the same definition in every build. In the 12-lane input the
leading objects are taken from the larger sets of section 6, the counts of
entries 40 to 43 reach 32 jets, 24 e/gamma, 16 muons and 16 taus, and the sum
entries come from slots 88 to 95.

7.3 Valid rules
---------------

* Entries 0 to 39 are valid when their leading object is valid.
* The counts of entries 40 to 43 are always valid.
* Entry 44 + k is valid when sum k is valid. Entries 54 and 55 are valid
  when sum 2 and sum 3 are valid.
* Entry 52 is the sum of the pT of the valid leading jets j0 to j3, and entry 53
  the sum over e0, e1, m0 and m1. Each saturates at 65535 and is always valid
  (zero when no object is valid).
* A pairwise entry is valid when both of its objects are valid and the build has
  the pairwise unit.
* The entries of the track group are valid as section 7.9 gives.

7.4 Pair table
--------------

The 24 pairs are given below as leading-object numbers.

====  =======  ====  =======  ====  =======  ====  =======
Pair  Objects  Pair  Objects  Pair  Objects  Pair  Objects
====  =======  ====  =======  ====  =======  ====  =======
0     j0 j1    6     e0 e1    12    j1 e1    18    j1 t0
1     j0 j2    7     m0 m1    13    j0 m0    19    e0 m0
2     j0 j3    8     t0 t1    14    j0 m1    20    e0 m1
3     j1 j2    9     j0 e0    15    j1 m0    21    e1 m0
4     j1 j3    10    j0 e1    16    j1 m1    22    e0 t0
5     j2 j3    11    j1 e0    17    j0 t0    23    m0 t0
====  =======  ====  =======  ====  =======  ====  =======

In each pair the first object is a, the second b.

7.5 Pairwise entries
--------------------

Delta-eta and delta-phi are exact, as in section 7.1. The mass squared of a
pair is

    m2 = 2 pT_a pT_b (cosh(deta) - cos(dphi)) = 4 pT_a pT_b (sinh\ :sup:`2`\ (deta/2) + sin\ :sup:`2`\ (dphi/2))

with deta in units of eta (LSB / 256) and dphi in radians (LSB * 2 pi / 4096).
m2 is in units of pT LSB squared. The second form is the one computed, because
its two terms are never negative and it does not cancel for collinear pairs.

7.6 Mass-squared code
---------------------

The mass entry is a 16-bit floating code. Bits 15:9 are the exponent e and bits
8:0 the mantissa m. A code with e = 0 is the value zero, and the encoder writes
m = 0 with it. Otherwise the value is (512 + m) / 512 * 2\ :sup:`e-64`. The code
is monotonic as an unsigned number and covers 2\ :sup:`-63` to just below
2\ :sup:`64`.

* m2 is zero exactly when pT_a or pT_b is zero, or deta and dphi are both zero.
  Such a pair gets code 0 (and is still valid).
* Otherwise the code is formed by the integer steps below. They round to 9
  mantissa bits, to nearest with ties away from zero, and a carry out of the
  mantissa increments the exponent.
* The relative error of the code against the exact m2 is at most 2\ :sup:`-7`
  wherever both pT values exceed 8 LSB.

The steps define the code to the bit, so a model that follows them gives the
same code as the block for every input. In these steps a >> s is
a right shift that drops the low bits (floor division by 2\ :sup:`s`), rnd(x) is
floor(x + 1/2), and bitlen(n) is the number of bits of n without leading zeros
(bitlen(0) = 0). With v\ :sub:`S`\ (d) = sinh\ :sup:`2`\ (d / 512) for the delta-eta d
in LSB (0 to 4095) and v\ :sub:`C`\ (t) = sin\ :sup:`2`\ (pi t / 4096) for the
delta-phi t in LSB (0 to 2048), the mass squared is m2 = 4 pT_a pT_b
(v\ :sub:`S`\ (d) + v\ :sub:`C`\ (t)).

1. Terms. Each of the two terms is formed as a mantissa M of 18 bits and an
   exponent K of 6 bits, with the value M * 2\ :sup:`K-47`. The argument (d or
   t) is split into the segment i = argument >> 5 and the offset f = argument mod
   32. For i = 0, M and K are the base and exp fields of direct entry f. For
   i > 0, the segment entry i gives R = base * 2\ :sup:`8` + f * slope +
   f\ :sup:`2` * curve (a signed sum that is never negative), M = R >> 8 and K =
   exp. An argument of 0 gives M = 0 and K = 0, and every other argument gives
   2\ :sup:`15` <= M < 2\ :sup:`18`.
2. Sum. The base term is the term with the larger K, or the delta-eta term when
   both K are equal, and the other term is shifted to it: U = M\ :sub:`base` +
   (M\ :sub:`other` >> (K\ :sub:`base` - K\ :sub:`other`)), which is below
   2\ :sup:`19`. U is then cut to 16 bits with n = bitlen(U) - 16 (0 to 3) and
   U\ :sub:`n` = U >> n.
3. pT product. P = pT_a * pT_b is exact in 32 bits. With p = bitlen(P) - 1 (0 to
   31), P\ :sub:`n` = P >> (p - 15) when p >= 15 and P\ :sub:`n` = P *
   2\ :sup:`15-p` otherwise, so 2\ :sup:`15` <= P\ :sub:`n` < 2\ :sup:`16`.
4. Product. X = U\ :sub:`n` * P\ :sub:`n`, exact in 32 bits, and x = bitlen(X) -
   1, which is 30 or 31.
5. Rounding. T = (X >> (x - 9)) + ((X >> (x - 10)) mod 2), which rounds X to 10
   significant bits with ties away from zero. When T = 1024, T becomes 512 and x
   becomes x + 1. The code has the exponent e = x + p + n + K\ :sub:`base` + 4 and
   the mantissa m = T - 512, that is, the value 512 e + m.

The code is 0 when P = 0 or when d and t are both 0 (U = 0), as stated above. For
every other input e lies between 45 and 119, so the exponent is never clamped.

Each of the two functions has a segment table and a direct table, with the
entries listed below. Every entry has the four fields base, slope, curve (signed)
and exp, of the widths given.

===============  ==============  ============  ====  =====  =====  ===
Table            Function        Entries       base  slope  curve  exp
===============  ==============  ============  ====  =====  =====  ===
sinh segment     v\ :sub:`S`     128 (0-127)   17    20     15     6
sinh direct      v\ :sub:`S`     32 (0-31)     17    20     15     6
sin segment      v\ :sub:`C`     65 (0-64)     17    20     15     6
sin direct       v\ :sub:`C`     32 (0-31)     17    20     15     6
===============  ==============  ============  ====  =====  =====  ===

The entries are given by closed formulas of the exact function v (v\ :sub:`S` or
v\ :sub:`C`, also evaluated past the argument range, for example at 4096 and at
2080). The exponent of a positive value y is the integer E(y) with
2\ :sup:`E(y)` <= y (1 + 2\ :sup:`-24`) < 2\ :sup:`E(y)+1`.

* Segment entry i > 0, with v0 = v(32i), vh = v(32i + 16), v1 = v(32i + 32)
  and e = E(v0): base = rnd(v0 * 2\ :sup:`15-e`), slope = rnd((4 vh - 3 v0 -
  v1) / 32 * 2\ :sup:`23-e`), curve = rnd((v0 - 2 vh + v1) / 512 *
  2\ :sup:`23-e`) and exp = e + 32.
* Direct entry f > 0, with e = E(v(f)): base = rnd(v(f) * 2\ :sup:`15-e`),
  slope = 0, curve = 0 and exp = e + 32.
* Segment entry 0 and direct entry 0 are all zero. Segment entry 0 is never used.

The values v\ :sub:`C`\ (1024) = 1/2 and v\ :sub:`C`\ (2048) = 1 are exact, and the
factor 1 + 2\ :sup:`-24` in E places them in the right binade when they are
computed in floating point. Every other value is more than 2\ :sup:`-20` (relative)
away from a power of two, and every scaled value before rnd is more than
2\ :sup:`-16` away from a tie, so an evaluation in IEEE double precision gives
exactly these tables.

The worked examples below can be used to check an implementation. Codes are in
hexadecimal.

=====  =====  ====  ====  =====  ===  =====  ===  ======
pT_a   pT_b   d     t     M_S    K_S  M_C    K_C  code
=====  =====  ====  ====  =====  ===  =====  ===  ======
100    200    300   1000  50390  30   63123  30   0xA01D
9      9      0     1     0      0    40426  11   0x671F
65535  65535  4095  2048  69150  52   32768  32   0xEE1C
1000   3      2047  17    47479  41   45634  19   0xAE1F
12345  678    31    32    61579  23   40418  21   0xA22F
40     25     0     2048  0      0    32768  32   0x97E8
1      1      1     0     32768  14   0      0    0x6000
=====  =====  ====  ====  =====  ===  =====  ===  ======

In the first example U = 113513, n = 1, U\ :sub:`n` = 56756, P = 20000, p = 14,
P\ :sub:`n` = 40000, X = 2270240000, x = 31 and T = 541, so e = 80 and m = 29.

7.7 Hold time
-------------

The feature vector of event E is complete 34 clocks after its marker and is
used during the event's 8 clocks. It is not visible at the ports, except through
feature cuts (section 9) and the spy buffer. The vertex summary also reaches
the decision record (section 12.1).

7.8 Vertex
----------

The vertex of an event is found from its 28 tracks (section 4.4) with the track
parameters of the event's bank (section 14.5): MIN_STUBS, MAX_CHI2,
WEIGHT_CLIP, ETA_BOUND[0] to ETA_BOUND[2] and ASSOC_WINDOW[0] to
ASSOC_WINDOW[3]. Track t is usable when all of the following hold:

* its ``present`` bit is set and its ``type`` is 6 (track);
* its lane is good for the event (section 5.3);
* its stub count is at least MIN_STUBS;
* its chi2 class is at most MAX_CHI2.

Each usable track falls into bin b(t) = (z0 + 2048) >> 6 (0 to 63, 64 z0 codes
per bin) with the weight min(pT, WEIGHT_CLIP), which is at most 1023. The bin
sum B[b] is the sum of the weights of the usable tracks in bin b.

Window w (0 to 63) covers the bins w - 1, w and w + 1 that exist, so window 0
covers bins 0 and 1 and window 63 covers bins 62 and 63. The window sum S[w] is
the sum of the bin sums it covers. The offset o[w] names the bin of the window
with the largest bin sum, the middle bin winning a tie and then the lower outer
bin. With a bin outside 0 to 63 counted as B = 0, the offset is:

* 0 when B[w] >= B[w - 1] and B[w] >= B[w + 1];
* otherwise -1 when B[w - 1] >= B[w + 1];
* otherwise +1.

Window 0 therefore never takes offset -1, and window 63 never takes +1.

The vertex window w* is the window with the largest window sum, the lowest
window winning a tie, and the peak is S[w*]. The vertex exists when the peak is
above zero. Its position is z_PV = -2048 + 64 (w* + o[w*]) + 32, the centre code
of the bin that the offset names (-2016 to 2016). When the vertex does not
exist, z_PV and the peak are 0. Note that a cluster in one bin b ties windows
b - 1, b and b + 1, and window b - 1 wins with offset +1, so z_PV is still the
centre of bin b.

A usable track is associated when the vertex exists and \|z0 - z_PV\| <=
ASSOC_WINDOW[r], where r is the eta region of the track: 0 when \|eta\| <
ETA_BOUND[0], else 1 when \|eta\| < ETA_BOUND[1], else 2 when \|eta\| <
ETA_BOUND[2], else 3. \|eta\| is the magnitude of the 12-bit two's complement
eta (0 to 2048). The bounds are tested in this order and need not increase.

The leading tracks lead0 and lead1 are the two usable tracks of highest pT. Of
two tracks with equal pT the one with the lower track number wins. lead0 does
not exist when no track is usable, and lead1 does not exist when fewer than two
are.

The examples below take WEIGHT_CLIP 200 and ASSOC_WINDOW[0] 40, with every track
usable and at eta 0.

=================================  =================  ==  ==  =====  ====  =====
Usable tracks, pT at z0            Bin sums           w*  o   z_PV   Peak  Assoc
=================================  =================  ==  ==  =====  ====  =====
50 at 20                           B[32] 50           31  +1  32     50    1
ten of 100 at 522 to 531, and 5    B[40] 1000,        39  +1  544    1005  10
at 389                             B[38] 5
300 at 2045, 2046 and 2047         B[63] 600          62  +1  2016   600   3
80 at -500, and 80 at 700          B[24] 80,          23  +1  -480   80    1
                                   B[42] 80
=================================  =================  ==  ==  =====  ====  =====

7.9 Track entries
-----------------

The track group holds the entries below. Keys follow section 7.1, and an invalid
entry has key 0.

=======  ======================  ================================  =============================
Entry    Content                 Key                               Valid when
=======  ======================  ================================  =============================
128      z_PV                    z0 key of z_PV                    the vertex exists
129      peak                    the peak, at most 28,644, so it   the vertex exists
                                 never saturates
130      associated count        0 to 28                           the vertex exists
131      associated pT sum       sum of the pT of the associated   the vertex exists
                                 tracks, saturating at 65535
132      usable count            0 to 28                           at least one track is usable
133      usable pT sum           sum of the pT of the usable       at least one track is usable
                                 tracks, saturating at 65535
134      lead0 pT                pT                                lead0 exists
135      lead0 eta               eta key                           lead0 exists
136      lead0 phi               phi key                           lead0 exists
137      lead0 \|z0 - z_PV\|     dz, 0 to 4064                     lead0 and the vertex exist
138      lead1 pT                pT                                lead1 exists
139      lead1 eta               eta key                           lead1 exists
140      lead1 phi               phi key                           lead1 exists
141      lead1 \|z0 - z_PV\|     dz, 0 to 4064                     lead1 and the vertex exist
142-143  none                    0                                 never
=======  ======================  ================================  =============================

Note that when no track is usable every entry of the group is invalid, so a node
that uses one takes its default direction and a cut on one fails.

8. Trees and scores
===================

8.1 Nodes and addressing
------------------------

The model holds 256 trees of depth six in TREE_LANES lanes of 8 trees. Tree t of
lane l is global tree 8l + t. Each tree has six levels of internal nodes (level k
has 2\ :sup:`k` nodes, numbered n = 0 to 2\ :sup:`k` - 1) and 64 leaves. Every
node is an oblique split on up to two features and holds the fields below.

=========  =====  ===========================================================
Field      Bits   Meaning
=========  =====  ===========================================================
fa         8      Index of feature a, 0 to 255
fb         8      Index of feature b, 0 to 255
wa         8      Weight of feature a, two's complement, -128 to 127
wb         8      Weight of feature b, two's complement, -128 to 127
threshold  25     Two's complement, -16777216 to 16777215
dflt       1      Direction when a used feature is invalid, 0 left, 1 right
=========  =====  ===========================================================

A node is 58 bits. Evaluation starts at node 0 of level 0. At node n of level
k, entries fa and fb of the feature vector are selected, with keys
k\ :sub:`a` and k\ :sub:`b` (16-bit unsigned). An index from 144 to 255
selects an entry that is never valid and has key 0. A feature is used when its
weight is not zero. An unused feature is ignored, valid or not. When a used
feature is invalid, the path goes the dflt direction. Otherwise the path goes
right when

    wa * k\ :sub:`a` + wb * k\ :sub:`b` >= threshold

and left otherwise. The sum is exact, from -16776960 to 16645890, so a threshold
of 16777215 always goes left and one of -16777216 always goes right. A node with
both weights zero compares 0 with the threshold and never takes dflt. The child
at level k+1 is node 2n (left) or 2n + 1 (right). After level 5, node n leads to
leaf 2n (left) or 2n + 1 (right).

An axis split on feature f with key threshold T (0 to 65535) is fa = f, wa = 1,
fb = 0, wb = 0 and threshold T, which goes right exactly when the key is at
least T. A model of release 1.0 maps onto this release node by node in this way,
with its dflt unchanged, and then gives the same decisions. The node words of a
release 1.1 model load unchanged, because bits 7 and 15 of its split words were
zero (section 14.5).

A tree of depth d < 6 is stored full. Its levels below d hold nodes that always
go right (for example wa = wb = 0 and threshold -16777216), and its leaves are
repeated so that every path reaches the intended value.

8.2 Leaves, classes and scores
------------------------------

Leaves are 16-bit two's complement. Each tree has a 2-bit class number. Each class
c has a 24-bit two's complement base score B\ :sub:`c`. Score c is

    S\ :sub:`c` = sat(B\ :sub:`c` + sum of the leaves of the trees of class c)

computed exactly and saturated to the 24-bit range -8388608 to 8388607. A class
with no trees has score sat(B\ :sub:`c`) = B\ :sub:`c`. In a build without
multi-class scoring every tree counts as class 0, and scores 1 to 3 are zero.

9. Menu
=======

The menu has 64 cuts and 64 trigger bits. A cut has the fields below.

=========  =================================================================
Field      Meaning
=========  =================================================================
src        0 score, 1 feature
index      score number (bits 1:0) or feature index (bits 7:0)
op         0 passes when value >= threshold, 1 when value < threshold
threshold  24 bits. Signed for a score, bits 15:0 unsigned for a feature.
=========  =================================================================

A cut on a feature that is invalid fails for either op, and so does every cut on
a feature index from 144 to 255. A cut on score 1 to 3 in a build without
multi-class scoring sees the value 0.

Trigger bit i has a 64-bit cut mask and a mode. In mode AND (0) the bit fires
when every cut in its mask passes, and in mode OR (1) when any cut in its mask
passes. A trigger bit with an empty mask never fires. The 64 fired bits are the
raw bits of the event.

10. Final decision
==================

10.1 Prescales
--------------

Each trigger bit i has a 16-bit prescale P\ :sub:`i` and a counter C\ :sub:`i` of
raw fires since its last pass. For each event, in event order:

* The counters are cleared before the event is counted when it is the first event
  of a run, or when its bank differs from the bank of the previous event.
* For every raw bit i that fired: when P\ :sub:`i` = 0 the bit does not pass and
  C\ :sub:`i` is unchanged. Otherwise C\ :sub:`i` + 1 is compared with
  P\ :sub:`i`. When C\ :sub:`i` + 1 >= P\ :sub:`i` the bit passes and C\ :sub:`i`
  becomes 0, else C\ :sub:`i` becomes C\ :sub:`i` + 1.

So P = 1 passes every fire and P = 1000 passes the 1000th, 2000th, and so on,
counted from the start of the run or the last bank change. The prescaled bits are
the raw bits that passed. Reset clears the counters.

10.2 Vetoes, accept mask and rules
----------------------------------

The event is vetoed when any raw bit in VETO_MASK fired. Before the rules, the
event is a candidate accept when any prescaled bit in ACCEPT_MASK is set and the
event is not vetoed.

A trigger rule r, when enabled, allows at most N\ :sub:`r` accepts in any
W\ :sub:`r` consecutive events (W from 1 to 256). A candidate is accepted only when
for every enabled rule the number of accepted events among the previous
W\ :sub:`r` - 1 events is less than N\ :sub:`r`. When a rule stops a candidate,
its bit in the record's rule flags is set (every rule that would stop it is
flagged). The rule flags of an event that is not a candidate are zero. An
event that is not accepted does not count as an accept.

At the start of a run every rule's history is full: the events before the first
event of the run count as accepted. The first W - N events of a run with such a
rule therefore cannot be accepted. The trigger rules are run constants.

11. Latency line
================

The decision of event E leaves at edge T\ :sub:`E` + LATENCY. The block holds the
decisions of at most ceil((LATENCY - 57) / 8) + 1 events between gv_final and
the port. It never reorders, drops or repeats them.

12. Decision record and DAQ stream
==================================

12.1 Record
-----------

Every event produces a decision record of four 128-bit beats, sent on the
AXI4-Stream port in beat order with ``o_daq_tlast`` on beat 3. The fields are
listed below. Unlisted bits are zero.

=====  =======  ==============================================================
Beat   Bits     Field
=====  =======  ==============================================================
0      127:112  tag
0      111:80   flags of lanes 0 to 7, lane l in 80+4l+3:80+4l as {skew, tag,
                crc, absent}
0      79:76    rule flags, rule r in bit 76+r
0      75       tag sequence flag
0      74       bank
0      73       vetoed
0      72       accept
0      63:0     raw bits
1      63:0     prescaled bits
1      95:64    score 0, sign-extended
1      127:96   score 1, sign-extended
2      31:0     score 2, sign-extended
2      63:32    score 3, sign-extended
2      95:64    event number (events opened before it since reset, modulo 2^32)
3      15:0     flags of lanes 8 to 11, lane 8+i in 4i+3:4i as {skew, tag, crc,
                absent}
3      27:16    z_PV (section 7.8), two's complement
3      48:32    peak (section 7.8)
3      60:56    associated count (section 7.8)
3      79:64    flags of lanes 12 to 15, lane 12+i in 64+4i+3:64+4i as {skew,
                tag, crc, absent}, zero unless OBJ_LANES is 12
=====  =======  ==============================================================

12.2 Readout FIFO and busy
--------------------------

Records enter a FIFO of 32 records at edge T\ :sub:`E` + 57, when the event
leaves gv_final. A record is held from that edge until the edge at which its
beat 3 is taken (``o_daq_tvalid`` and ``i_daq_tready`` both high). A record that
arrives while 32 records are held is dropped whole and increments DAQ_DROPS at
its arrival edge. A record whose beat 3 is taken at that same edge still counts
as held. Drops never affect decisions, and nothing in the readout can delay or
change a decision.

Records leave in arrival order, each as beats 0 to 3, with ``o_daq_tlast``
high on beat 3 only. Once ``o_daq_tvalid`` is high it stays high with stable
``o_daq_tdata`` and ``o_daq_tlast`` until ``i_daq_tready`` is sampled high.
While records are held, ``o_daq_tvalid`` is high at every edge from edge
T\ :sub:`E` + 60 of the oldest of them. While ``o_daq_tvalid`` is low,
``o_daq_tdata`` and ``o_daq_tlast`` are zero.

The number of records held after the updates of edge n is H(n). DAQ_STATUS
bits 5:0 read H and bit 8 reads busy. Busy is set at edge n when H(n) >=
DAQ_WATER.HIGH, and cleared at edge n when H(n) <= DAQ_WATER.LOW and H(n) <
DAQ_WATER.HIGH. ``o_daq_busy`` is the busy flag. DAQ_WATER can be written at any
time and acts from the next edge.

13. Model banks and swap
========================

13.1 Banks
----------

Every model table exists in two banks: nodes, leaves, class numbers, base scores,
cuts, trigger masks and modes, prescales, and the track parameters. Each event is
assigned one bank at its marker, and every lane, the vertex, the menu and the
prescales use that bank for the whole event, so no event mixes banks.

The host reaches the tables through the table window (section 14.5), which always
addresses the bank that is not active. The active bank is BANK_SEL, a run
constant. Before a run the host loads the inactive bank and selects it, so the
first event of the run uses a loaded model. Table words are undefined from
power-up until written. Table contents survive reset, and BANK_SEL resets to
bank 0.

13.2 Swap under traffic
-----------------------

During a run the host loads the inactive bank and arms a swap with a tag A
through SWAP_CTRL. Every write of SWAP_CTRL takes one wait state (section 14.1),
so it spans three edges: the setup edge, which samples its setup phase; the
wait-state edge, which ends the first access clock (PREADY low); and the
completing edge, which ends the second access clock (PREADY high). The write acts
at the completing edge, but its checks are made only from state held in
registers after the updates of the wait-state edge. A marker, tag or lane word
sampled at the completing edge therefore never affects PSLVERR or CODE.

An arm is refused (PSLVERR, code in SWAP_STATUS.CODE) when, in this order of
priority:

* the run is disabled, or no marker has opened an event in this run (NO_MARKER);
* a swap is armed or draining (BUSY);
* A is not ahead of the newest event tag, that is (A - newest) mod 2\ :sup:`16`
  is not between 1 and 0x7FFF (NOT_AHEAD).

Each condition is taken as it stands after the updates of the wait-state edge:
RUN_EN, whether an event has opened in this run, ARMED, DRAIN, and the newest
event tag (the tag of the last marker that opened an event). A marker therefore
meets an arm in one of two ways:

* A marker that opens an event at the setup edge or the wait-state edge (or
  earlier) counts as already seen. It is assigned its bank with the swap not
  armed, because the arm has not completed. If it is the first marker of the run
  it is the marker that the NO_MARKER check asks for. Its tag is the newest tag
  for the check, so an arm for its own tag, or for any tag not ahead of it, is
  refused NOT_AHEAD.
* A marker that opens an event at the completing edge takes no part in the
  check. It does not count as a marker of the run for NO_MARKER, and its tag is
  not compared with A: the check uses the newest tag before it. If the arm is
  accepted, the marker is assigned its bank with the swap armed by the rule below
  (the new bank when (tag - A) mod 2\ :sup:`16` < 0x8000, else the old bank),
  and it is the first event of the armed swap for the commit rule. If the arm is
  refused, the write changes no swap state and the marker is assigned as if the
  write had not been made: with the swap not armed, or, when the refusal is BUSY
  because an earlier swap is armed, under that earlier swap. So no event takes
  a bank that disagrees with the outcome of the arm.

For example, let the newest tag before the write be X - 2, let the write arm
A = X, and let one marker with tag T open an event at one of the three edges of
the write. Old bank is BANK_SEL, new bank is the other.

=========  ====================================  ====================================
Tag T      Marker at the setup or wait-state     Marker at the completing edge
           edge
=========  ====================================  ====================================
X - 1      Arm accepted, marker on the old bank  Arm accepted, marker on the old bank
X          Refused NOT_AHEAD, old bank           Arm accepted, marker on the new bank
X + 1      Refused NOT_AHEAD, old bank           Arm accepted, marker on the new bank
=========  ====================================  ====================================

When the marker is the first of the run, at the setup or wait-state edge it
counts for NO_MARKER and the table applies unchanged, while at the completing
edge the arm is refused NO_MARKER and the marker takes the old bank.

While armed, each event's bank is chosen from its own tag at its marker edge: the
new bank when (tag - A) mod 2\ :sup:`16` < 0x8000, else the old bank. The swap
commits with the second of two consecutive events of the run
whose tags are in sequence (the second is the first plus one) and both at or
after A. At the edge after the marker edge of that second event (the commit
edge) BANK_SEL takes the new bank, ARMED is cleared and DONE is set, and every
later event uses the new bank. A single corrupt tag therefore moves only its own
event.

A write with CANCEL ends an armed swap without a commit, clears ARMED and sets
CANCELLED at its completing edge. Disabling the run (a CTRL write of RUN_EN 0
while it is 1) cancels an armed swap in the same way at that edge. A cancel is
refused (NOT_ARMED) when no swap is armed after the updates of the wait-state
edge, or when the swap commits at the completing edge. Such a commit follows a
marker at the wait-state edge, so this check too uses registered state only. A
write with both ARM and CANCEL is refused (BAD_CMD). A write with neither bit
is not refused, changes nothing, and still takes its wait state. A marker at the
setup, wait-state or completing edge of a cancel is assigned with the swap still
armed, because the cancel acts only after the completing edge.

DRAIN is 1 while any event in flight uses the bank that the window addresses
(the bank that is not BANK_SEL). After a commit this lasts until the decision
edge of the last event of the old bank. A read completing at that decision edge
still sees DRAIN set. Events that took the new bank while armed and are still in
flight after a cancel also hold DRAIN.

Table reads and writes are refused with PSLVERR while ARMED or DRAIN is set at
the edge that samples their setup phase. A table access whose setup phase is
sampled at the edge after DRAIN clears is served normally.

A bank change also clears the prescale counters (section 10.1). Reset drops an
armed swap and ends a drain, because the events in flight are discarded.

14. Host interface
==================

14.1 APB behaviour
------------------

The host port is an APB4 slave with a 20-bit byte address and 32-bit data.

* Register accesses complete with no wait state, except writes of SWAP_CTRL.
  Accesses at 0x10000 and above, refused ones included, insert between one and
  four wait states. The host must follow PREADY.
* Every write to SWAP_CTRL (byte address 0x018) takes exactly one wait state,
  whether it is accepted or refused, including a write refused for its PSTRB. In
  the first access clock PREADY and PSLVERR are low; the edge that ends it is the
  wait-state edge. In the second access clock PREADY is high; the edge that ends
  it is the completing edge, where the write acts (section 13.2). Reads of
  SWAP_CTRL, and writes to 0x019 to 0x01B (misaligned, refused), complete with
  no wait state.
* PSLVERR and PRDATA are driven from registered state and the APB inputs only.
  No marker, tag or lane input sampled at an edge affects the response that
  completes at that edge.
* Every access must have a word-aligned address, and every write must have PSTRB
  = 0xF. Any other access is refused.
* A refused access completes with PSLVERR high and changes nothing. A refused
  read returns zero. Reads and writes of unmapped addresses and writes of
  read-only registers are refused.
* PPROT is ignored.
* While ``i_rst_n`` is low, PREADY and PSLVERR are low and no transfer completes.
  A transfer whose setup phase is at the first edge after reset completes
  normally.
* A read returns the value held at the completing edge, before any update at that
  edge.

14.2 Register map
-----------------

The registers are listed below. Access RW is read and write, RO is read-only, W1
bits act when written with 1 and read as 0, RC is a run constant (section 14.3).

======  ============  ======  ==========  ============================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ============================================
0x000   ID            RO      0x47564254  "GVBT"
0x004   BUILD         RO      build       7:0 TREE_LANES, 8 PAIRWISE, 9 SPY, 10 MULTICLASS, 11 TRACK, 12 OBJ_LANES (1 when OBJ_LANES is 12), 23:16 natural latency (58), 31:28 major version (1), 27:24 minor version (3)
0x008   CTRL          RW      0           0 RUN_EN, 1 CNT_CLR (W1)
0x00C   STATUS        RO      0           0 RUN_EN, 1 BUSY, 2 active bank, 3 swap armed, 4 swap drain, 5 the run is enabled and an event has opened in it
0x010   LATENCY       RW RC   58          7:0 LATENCY, 58 to 255
0x014   BANK_SEL      RW RC   0           0 active bank
0x018   SWAP_CTRL     RW      0           15:0 TAG, 16 ARM (W1), 17 CANCEL (W1). Reads the tag of the last accepted arm. Writes take one wait state.
0x01C   SWAP_STATUS   RO      0           0 ARMED, 1 DRAIN, 2 DONE, 3 CANCELLED, 6:4 CODE, 31:16 tag of the last accepted arm
0x020   VETO_LO       RW RC   0           veto mask bits 31:0
0x024   VETO_HI       RW RC   0           veto mask bits 63:32
0x028   ACCEPT_LO     RW RC   0           accept mask bits 31:0
0x02C   ACCEPT_HI     RW RC   0           accept mask bits 63:32
0x030   RULE0-3       RW RC   0           one word per rule at 0x030 + 4r: 8:0 W, 24:16 N, 31 EN
0x040   BOUNDARY      RW      0           31:0 boundary period in clocks, 0 off
0x044   SNAP_SEQ      RO      0           31:0 boundaries since reset
0x048   SPY_CTRL      RW      0           0 FREEZE (W1), 1 RELEASE (W1)
0x04C   SPY_STATUS    RO      0           0 FREEZING, 1 FROZEN, 12:2 entries held, 24:16 newest entry
0x050   DAQ_WATER     RW      0x0818      5:0 HIGH (24), 13:8 LOW (8)
0x054   DAQ_STATUS    RO      0           5:0 records held, 8 busy
0x058   DAQ_DROPS     RO      0           31:0 dropped records
0x05C   SPY_PAGE      RW      0           0 PAGE, spy page (section 15.2). Only when OBJ_LANES is 12.
0x060   LAST_TAG      RO      0           15:0 newest event tag, 16 valid
0x064   EVENTS        RO      0           31:0 events opened since reset
0x068   ACCEPTS       RO      0           31:0 accepts since reset
0x100   MARKER_DROP   RO      0           markers closer than 8 clocks
0x104   MARKER_IDLE   RO      0           markers while the run is disabled
0x108   TAG_SEQ       RO      0           events with an out-of-sequence tag
0x200   LANE l        RO      0           six counters at 0x200 + 0x20l (l = 0 to 11, or 0 to 15 when OBJ_LANES is 12): +0 ABSENT, +4 CRC, +8 TAG, +0xC SKEW, +0x10 STRAY, +0x14 TRUNC
0x400   RATE i        RO      0           snapshot of trigger bit i at 0x400 + 4i
======  ============  ======  ==========  ============================================

Register bits outside the listed fields read as zero and are ignored on write.
SPY_PAGE and the counter blocks of lanes 12 to 15 (0x380 to 0x3F4) exist only
when OBJ_LANES is 12. In every other build these addresses are unmapped. All
counters are 32 bits. The error counters (0x100 to 0x374, or to 0x3F4 when
OBJ_LANES is 12) saturate at 0xFFFFFFFF, the others wrap. CTRL.CNT_CLR clears
the error counters, EVENTS, ACCEPTS and DAQ_DROPS. When a clear and an increment meet at one edge, the clear
wins. STRAY and TRUNC count only when RUN_EN is 1 at the edge that samples the
word that caused them.

EVENTS, LAST_TAG, MARKER_DROP, MARKER_IDLE and TAG_SEQ step at the edge after
the marker that causes them (edge m + 1 for a marker sampled at edge m). STRAY
and TRUNC step at the second edge after the word that causes them (edge w + 2 for a word
sampled at edge w, the trailer for a frame under rule 2 of section 5.2). A
register read completing at the stepping edge still returns the old count, and a
CNT_CLR completing there clears the new one. A CNT_CLR completing before the
stepping edge leaves the count: at edge m for a marker, and at edge w or w + 1
for a word. ACCEPTS steps at the decision edge of an accepted event.

SWAP_STATUS codes are 0 none, 1 NOT_AHEAD, 2 NO_MARKER, 3 BUSY, 4 NOT_ARMED, 5
BAD_CMD. CODE holds the code of the last SWAP_CTRL write refused with one of
these codes and is cleared by an accepted arm or cancel. A write refused for its
PSTRB, and a write with neither ARM nor CANCEL, leave CODE unchanged. A run
disable leaves CODE unchanged. DONE and CANCELLED are cleared by an accepted
arm.
SWAP_CTRL reads the tag of the last accepted arm in bits 15:0, and
SWAP_STATUS.ARMED and DRAIN read as STATUS bits 3 and 4.

14.3 Run constants
------------------

LATENCY, BANK_SEL, VETO, ACCEPT and RULE0 to RULE3 are run constants. A write to
one of them is refused when CTRL.RUN_EN is 1, when STATUS.BUSY is 1, or when a
swap is draining, so these values never change under an event. A LATENCY write
whose whole word, bits 31:8 included, is outside 58 to 255 and enabled rules
with W = 0 or W > 256 are refused as well.

14.4 Address map
----------------

The 20-bit address space is divided as listed below.

===============  ==============================================================
Range            Content
===============  ==============================================================
0x00000-0x0FFFF  Registers (section 14.2)
0x30000-0x3FFFF  Table window, model-wide tables of the inactive bank (section 14.5)
0x40000-0x7FFFF  Table window, lane tables of the inactive bank (section 14.5)
0x80000-0xFFFFF  Spy buffer, while frozen (section 15.2)
===============  ==============================================================

14.5 Table window
-----------------

Table words are 32 bits, and word w is at byte address 4w. Unused bits read as
zero and are ignored on write. Lane l (below TREE_LANES) has a block of 2048 words
from word 0x10000 + 2048 l (byte address 0x40000 + 0x2000 l). Its offsets are
laid out as follows.

=============  ===============================================================
Offset         Content
=============  ===============================================================
128t + 2h      node of tree t (0 to 7) at heap index h = 2^k - 1 + n (0 to
               62), split word: 7:0 fa, 15:8 fb, 23:16 wa, 31:24 wb
128t + 2h + 1  the same node's threshold word: 24:0 threshold, 31 dflt
1024 + 32t     leaf row of tree t, level-5 node n: 15:0 leaf 2n (left), 31:16
+ n            leaf 2n + 1 (right)
1280           class numbers, tree t in bits 2t+1:2t
=============  ===============================================================

A write changes exactly the word that it addresses. The other word of the node
and the node's sibling keep their values, although the block stores a sibling
pair as one entry, and the write has taken effect when it completes: a read of
any table word whose setup phase follows it returns the new contents. A release
1.0 node with fields dflt, feature and threshold T is written as the split word
feature | 0x10000 (wa = 1) and the threshold word T | dflt << 31.

The model-wide tables are at word 0xC000 (byte address 0x30000) and above.

==============  =================================================================
Word            Content
==============  =================================================================
0xC000 + c      base score of class c (0 to 3), 23:0
0xC040 + 2j     cut j threshold, 23:0
0xC041 + 2j     cut j: 7:0 index, 8 src, 9 op
0xC100 + 4i     trigger i mask bits 31:0
0xC101 + 4i     trigger i mask bits 63:32
0xC102 + 4i     trigger i: 0 mode
0xC200 + i      prescale of trigger i, 15:0
0xC300          track selection: 2:0 MIN_STUBS, 6:4 MAX_CHI2, 25:16 WEIGHT_CLIP
0xC301 + r      ETA_BOUND[r] (r = 0 to 2), 11:0, unsigned, in eta LSB
0xC304 + r      ASSOC_WINDOW[r] (r = 0 to 3), 11:0, unsigned, in z0 LSB
==============  =================================================================

The words 0xC300 to 0xC307 are the track parameters of section 7.8. A cut word w
of release 1.1 (6:0 index, 7 src, 8 op) is written in this release as
(w & 0x7F) | ((w >> 7) & 1) << 8 | ((w >> 8) & 1) << 9.

Every other word of byte addresses 0x10000 to 0x7FFFF is refused: 0x10000 to
0x2FFFF, model-wide words not listed, lane blocks at or above TREE_LANES, offsets
128t + 126 and 128t + 127 (h = 63), and offsets 1281 to 2047 of a lane block.
Reads and writes are also refused during a swap (section 13.2).

15. Rate counters and spy buffer
================================

15.1 Rate counters
------------------

Each trigger bit has a rate counter of raw fires. The raw bits of event E are
counted at edge T\ :sub:`E` + 56. When BOUNDARY is P > 0, boundaries occur at the
edges w + kP (k = 1, 2, ...), where w is the completing edge of the last write of
BOUNDARY, and continue until BOUNDARY is written again. A write of 0 stops them.

At a boundary edge b each RATE register takes the number of fires counted at
edges from the previous boundary (inclusive) to b (exclusive), the counter
restarts with the fires of edge b itself, and SNAP_SEQ is incremented. The first
period after reset starts at the first edge with reset high. No fire is lost or
counted twice, and a BOUNDARY write does not restart the running counts. A write
of BOUNDARY that completes at a boundary edge does not cancel that boundary, and
the next boundary then falls at that edge plus the new period.

The counters wrap at 2\ :sup:`32`. CNT_CLR does not affect them or SNAP_SEQ.
Software reads SNAP_SEQ before and after the 64 RATE registers and repeats the
read when the two differ. This read completes only with a period longer than
its 66 accesses take (at least 132 clocks).

15.2 Spy buffer
---------------

The spy buffer keeps the last 512 events of the run: the aligned read of each
event (56 object words, or 96 when OBJ_LANES is 12, 28 track words, tag, lane
flags, bank) and its decision record. Object and track words of a lane that is not good for the event read as
zero, as at the aligned read. The n-th event captured since reset or the last release (n from 0) is
entry n mod 512, so the buffer wraps and keeps the newest 512.

Capture starts at reset. A write of SPY_CTRL.FREEZE that completes at edge f
stops input capture: events whose marker edge is after f are not captured, and
an event whose marker is at f is. FREEZING is set at f. Decision capture goes on
until the record of the last captured event has been written. FREEZING is
cleared and FROZEN set at the edge that writes the record of the last captured
event (its T\ :sub:`E` + 57), or at f + 1 when that record is written at f or
earlier. While frozen the entries can be read. A write of SPY_CTRL.RELEASE that completes at edge r clears
the buffer (entries held 0), clears FROZEN and restarts capture. An event whose
marker is at r is captured, as entry 0.

SPY_STATUS reads FREEZING (bit 0), FROZEN (bit 1), the entry of the newest
captured event (bits 24:16, zero when none) and the number of entries held
(bits 12:2, 0 to 512). An event counts in both fields from its aligned read, so
a register read completing at T\ :sub:`E` + 26 or later includes it. FREEZE is refused unless capture is running (neither
FREEZING nor FROZEN), RELEASE is refused unless FROZEN, and a write with both
bits or neither is refused.

When OBJ_LANES is 12 an entry holds more words than its 256 addresses, so it is
read in two pages, and SPY_PAGE.PAGE selects the page that the spy window
addresses. A SPY_PAGE write is accepted only while FROZEN is set at its setup
edge and is refused otherwise. The page returns to 0 at reset and at the
completing edge of an accepted RELEASE. A spy read uses the page held at the
edge that samples its setup phase. SPY_PAGE can be read at any time. When SPY_EN
is 0, SPY_PAGE writes are refused and SPY_PAGE reads zero.

Entry e (0 to 511) is at 0x80000 + 0x400 e and holds the words listed below.
Spy reads are refused while not frozen, and so are reads of word 131 and words
188 to 255 of an entry, of an entry not held, and every spy write. FROZEN and the entries held
are taken at the edge that samples the setup phase. When OBJ_LANES is 12 the
table below is page 0, and object word s counts slots of the 96-slot map.

===========  =================================================================
Word         Content
===========  =================================================================
0 - 111      object word s (0 to 55): word 2s bits 31:0, word 2s+1 bits 63:32
112          15:0 tag, 16 bank, 17 tag sequence flag
113          flags of lanes 0 to 7, as in record beat 0 bits 111:80
114 - 129    record beat b (0 to 3) word j at 114 + 4b + j (bits 32j+31:32j)
130          15:0 flags of lanes 8 to 11, as in record beat 3 bits 15:0, 31:16
             flags of lanes 12 to 15, as in record beat 3 bits 79:64
132 - 187    track word t (0 to 27): word 132 + 2t bits 31:0, word 133 + 2t
             bits 63:32
===========  =================================================================

Page 1 holds the remaining object words, as listed below. Reads of words 80 to
255 of page 1 are refused.

===========  =================================================================
Word         Content
===========  =================================================================
0 - 79       object word s (56 to 95): word 2(s - 56) bits 31:0, word
             2(s - 56) + 1 bits 63:32
===========  =================================================================

16. Reset
=========

The block has one clock domain and one reset. While ``i_rst_n`` is low, every
control register, counter, pointer and flag takes its reset value, events in flight
are discarded without a decision or a record, held and partial frames are
discarded, the readout FIFO is emptied, the spy buffer is emptied and released,
and an armed swap is dropped. No port accepts a transfer: markers and lane words
are ignored, PREADY is low, ``o_daq_tvalid`` and ``o_dec_valid`` are low and
``o_daq_busy`` is low.

The table contents (both banks) survive reset. BANK_SEL returns to 0, so after
reset the window addresses bank 1.

At the first edge with ``i_rst_n`` high the block is in its reset state and
works normally: a lane word is assembled, an APB setup phase starts a transfer,
and a marker is counted as MARKER_IDLE because RUN_EN is 0.

17. Build options
=================

Each option changes the ports and registers as listed below. Only OBJ_LANES
changes the port list and the register map, and no option changes the latency.
The effect of each of the other options when it is 0 is listed below.

===============  ==============================================================
Option           Effect when 0
===============  ==============================================================
PAIRWISE_EN      Entries 56 to 127 are always invalid. BUILD.PAIRWISE is 0.
SPY_EN           SPY_CTRL writes and spy window reads are refused, SPY_STATUS
                 reads zero. BUILD.SPY is 0.
MULTICLASS_EN    Every tree is class 0. Scores 1 to 3 are zero, and the class
                 words and base scores 1 to 3 read zero and ignore writes.
                 BUILD.MULTICLASS is 0.
TRACK_EN         Lanes 8 to 11 are not received. Their inputs are ignored, they
                 hold no frame, their flags are zero wherever they appear and
                 their counters read zero. Entries 128 to 143 are never valid.
                 The table words 0xC300 to 0xC307 read zero and ignore writes.
                 Record beat 3 bits 60:0, spy word 130 bits 15:0 and spy words
                 132 to 187 read zero. BUILD.TRACK is 0.
TREE_LANES       Lane blocks at or above TREE_LANES are refused. Only trees below
                 8 TREE_LANES exist. BUILD.TREE_LANES gives the value.
===============  ==============================================================

OBJ_LANES = 12 has the effects listed below. The track lanes keep their numbers
and their frame, and the feature layout, the trees, scores, menu, final decision
and latency are those of the other builds.

===============  ==============================================================
Item             Effect when OBJ_LANES is 12
===============  ==============================================================
Lane ports       16 lanes (section 2). Lanes 12 to 15 are object lanes 8 to 11.
Object frames    The dense frame and its CRC on lanes 0 to 7 and 12 to 15
                 (sections 4.1 and 4.2)
Slots            96 slots (section 4.3) with 32 jets, 24 e/gamma, 16 muons, 16
                 taus and 8 sums (section 6)
Features         Counts up to 32 (section 7.2). Bits 19:16 of a dense word are
                 not quality bits.
Record           Flags of lanes 12 to 15 in beat 3 bits 79:64 (section 12.1)
Registers, spy   The registers of section 14.2 that exist only when OBJ_LANES
                 is 12, and the spy pages of section 15.2
===============  ==============================================================

18. Requests that meet
======================

Where two requests meet on one resource at one edge, the outcome is listed below.

============================================  ==================================================
Requests at one edge                          Outcome
============================================  ==================================================
CTRL.RUN_EN write and a marker                The marker sees the old RUN_EN
Run-constant write and a marker (run off)     The write completes, the marker opens no event
Swap arm and a marker at the setup edge       The marker counts as seen: it takes its bank unarmed, and its tag is the newest for the check
Swap arm and a marker at the wait-state edge  As at the setup edge
Swap arm and a marker at the completing edge  The marker is not checked; it takes its bank armed if the arm is accepted, and as if there were no write if it is refused
Swap cancel and a marker at any of its edges  The marker is assigned with the swap still armed
Swap cancel and a commit                      The commit wins, the cancel is refused (NOT_ARMED)
RUN_EN write of 0 and a commit                The commit wins, CANCELLED stays clear
FIFO full, a record and a beat-3 handshake    The record is dropped, the handshake frees its place
Spy RELEASE and a marker                      The marker's event is captured into the cleared buffer
Table access and a marker or tree read        No contact: the window bank is never read by events, except during a swap, when table access is refused
Track parameter write and a marker            As for every table write: the window bank is never read by events, so the event uses its own bank's parameters
Track parameter access and a swap             As for every table access: refused while ARMED or DRAIN is set at its setup edge
Register read and a counter increment         The read returns the value before the increment
CNT_CLR and a counter increment               The clear wins
Boundary and a raw fire                       The fire counts in the new period
BOUNDARY write and a boundary                 The boundary happens, the new period starts from the write
SPY FREEZE and a marker                       The marker's event is captured
Two flags on one frame                        Each rule of section 5.2 sets one flag. Flags from several frames combine.
Two frames for one event on a lane            The lane is not good and gets the tag flag (rule 3c)
Reset and any transfer                        The transfer is abandoned with no response. An abandoned table write may or may not have written its word, so the host writes it again after reset
============================================  ==================================================
