Sliding reference cache (belt)
==============================

This chapter fixes the geometry and the rules of the luma reference cache for both
configurations and both frame kinds that use it (P: one belt; B: two belts, L0 and L1; I frames
do not use the belt). The design follows the group, belt and sliding-cache scheme of "A
1.59Gpixel/s Motion Estimation Processor with -211-to-211 Search Range for UHDTV Video Encoder"
(Zhou et al.), section VI, and the cache organization of its sections IV.C and IV.D. Every
constant named here is a localparam of ``rtl/include/fv_belt.vh``, derived from the ``CFG_*``
values. Chroma is not held in the belt (``doc/architecture.rst``: chroma fetch).

Terms and coordinates
---------------------

- Pixel coordinates (X, Y) are luma positions of the reference frame, (0, 0) at its top left;
  they may be negative or beyond the coded size (padding). The coded size is 16 W_mb by 16 H_mb.
- Tile column *c* covers pixel columns 16 *c* .. 16 *c* + 15; *c* ranges from -K to W_mb - 1 + K.
  A partition is a 4x4 block aligned to 4 in both coordinates; partition coordinates are
  (px, py) = (floor(X / 4), floor(Y / 4)).
- Segment: the MB rows coded against one belt position. Multi-camera: one group (four MB rows,
  fewer in the last group; wavefront, skew 2). Sensor-node: one MB row (the rows of a group
  are coded in turn against the same belt offset, and the belt is refilled from the left at
  each row).
- A belt holds ROWS rows [BT, BT + ROWS) and, in its physical columns, a window of the
  segment's tile columns. TR = ROWS / 16 tile rows, NTC = COLS / 16 physical tile columns.
- K: reach of an MB's lease in tile columns on each side of its own column; FT = 2K + 1 tile
  columns per lease. SPAN: MB columns of a segment whose leases are needed at once. SLIDE =
  NTC - FT - SPAN + 1: tile columns of look-ahead left over (slide room).

Geometry
--------

K is chosen as floor((NTC - SPAN - 2) / 2), the largest reach that leaves at least two tile
columns of slide room; the horizontal clamp follows from K, the vertical clamp from ROWS.

=====================================  =========  =========  =========  =========
Quantity                               MC P       MC B       SN P       SN B
=====================================  =========  =========  =========  =========
belts                                  1          2          1          2
ROWS x COLS (pixels)                   256 x 512  160 x 400  48 x 160   48 x 80
bytes per belt                         131,072    64,000     7,680      3,840
search range SR_X x SR_Y               128 x 64   64 x 32    16 x 8     8 x 4
TR (tile rows)                         16         10         3          3
NTC (physical tile columns)            32         25         10         5
segment MB rows                        4          4          1          1
SPAN (MB columns)                      7          7          1          1
K (``FV_BELT_*_K``)                    11         8          3          1
FT = 2K + 1                            23         17         7          3
SLIDE = NTC - FT - SPAN + 1            3          2          3          2
CLAMP_X (``FV_BELT_*_CLAMP_X``)        40         56         24         0
CY_MIN (``FV_BELT_*_CY_MIN``)          72         40         16         12
CY_MAX (``FV_BELT_*_CY_MAX``)          168        104        16         20
TOP_OFS (``FV_BELT_*_TOP_OFS``)        96         48         16         16
=====================================  =========  =========  =========  =========

MC is multi-camera, SN sensor-node. Formulas: TOP_OFS = (ROWS - 16 * segment MB rows) / 2;
CLAMP_X = 4 * floor((16 K - SR_X - 6) / 4); CY_MIN = 4 * ceil((SR_Y + 5) / 4); CY_MAX = 4 *
floor((ROWS - 16 - SR_Y - 5) / 4). Two B belts take 128,000 bytes of the 131,072-byte
multi-camera store and 7,680 of the 8,192-byte sensor-node store.

Search-center clamp
-------------------

The coarse search center of the MB at (mbx, mby) is a full-pel position (cx, cy) on the 4-pel
grid, obtained from the clamped H.264 predictor as ``doc/algorithms-me.rst`` defines. The clamp
limits are configuration constants, never functions of fill timing:

- ``16 mbx - CLAMP_X <= cx <= 16 mbx + CLAMP_X``
- ``BT + CY_MIN <= cy <= BT + CY_MAX``, with BT the belt top of the list's belt for the MB's
  segment.

In motion-vector terms (full-pel, relative to the MB): the horizontal center component lies in
[-CLAMP_X, +CLAMP_X] and the vertical one in [BT + CY_MIN - 16 mby, BT + CY_MAX - 16 mby]. All
bounds are multiples of 4, so a center on the 4-pel grid stays on it after clamping. In the
sensor-node P belt CY_MIN = CY_MAX = 16: the vertical center is fixed at BT + 16, which is the MB
row plus the belt offset 16 * d16 (before the belt-top clamp); the predictor's vertical
component does not move it.

Proof that the windows fit
--------------------------

An MB reads only inside its *reference region*: the coarse window (candidates cx +/- SR_X,
cy +/- SR_Y, blocks 16x16), the refinement window (+/-3 horizontally, +/-2 vertically around
each candidate) and the 6-tap margin of 3 pixels on every side, which together give the 28x26
region of each refinement candidate and the footprint of fractional positions within 3/4 pel of
an integer position. Horizontally it spans pixel columns [cx - SR_X - 6, cx + 15 + SR_X + 6];
vertically rows [cy - SR_Y - 5, cy + 15 + SR_Y + 5], that is 2 SR_Y + 26 rows.

Rows (inside the belt):

- top: cy - SR_Y - 5 >= BT + CY_MIN - SR_Y - 5 >= BT, since CY_MIN >= SR_Y + 5;
- bottom: cy + SR_Y + 20 <= BT + CY_MAX + SR_Y + 20 <= BT + ROWS - 1, since CY_MAX <= ROWS - 16
  - SR_Y - 5.

====================  ======================  ====================================
Kind                  rows needed             CY range check
====================  ======================  ====================================
MC P (SR_Y 64)        154 <= 256              72 >= 69, 168 <= 256 - 85 = 171
MC B (SR_Y 32)        90 <= 160               40 >= 37, 104 <= 160 - 53 = 107
SN P (SR_Y 8)         42 <= 48                16 >= 13, 16 <= 48 - 29 = 19
SN B (SR_Y 4)         34 <= 48                12 >= 9, 20 <= 48 - 25 = 23
====================  ======================  ====================================

An MB with zero deviation from the belt offset is never clamped: MB row *r* of the segment has
cy - BT = TOP_OFS + 16 r (unclamped BT), and TOP_OFS >= CY_MIN, TOP_OFS + 16 (rows - 1) <= CY_MAX:
MC P 96 >= 72, 144 <= 168; MC B 48 >= 40, 96 <= 104; SN P 16 >= 16, 16 <= 16; SN B 16 >= 12,
16 <= 20.

Columns (inside the MB's lease): with E = CLAMP_X + SR_X + 6 the region lies in pixel columns
[16 mbx - E, 16 mbx + 15 + E], inside tile columns mbx - K .. mbx + K when E <= 16 K:

====================  ==========================  ======================
Kind                  E = CLAMP_X + SR_X + 6      16 K
====================  ==========================  ======================
MC P                  40 + 128 + 6 = 174          176
MC B                  56 + 64 + 6 = 126           128
SN P                  24 + 16 + 6 = 46            48
SN B                  0 + 8 + 6 = 14              16
====================  ==========================  ======================

Wavefront span and slide room (inside the physical columns): in the multi-camera wavefront row
*r* of a group codes MB column t - 2r at column step t, so the four rows cover seven MB columns
(t - 6 .. t) at once; their leases cover tile columns t - 6 - K .. t + K, FT + 6 columns. The
sensor-node codes the rows in turn, so only MB columns of one row are live, SPAN = 1. The
leases of a span fit with SLIDE further columns:

====================  ======================================
Kind                  FT + SPAN - 1 + SLIDE = NTC
====================  ======================================
MC P                  23 + 6 + 3 = 32
MC B                  17 + 6 + 2 = 25
SN P                  7 + 0 + 3 = 10
SN B                  3 + 0 + 2 = 5
====================  ======================================

Every configuration keeps at least two tile columns (32 pixels) of slide room.

Bank mapping and word layout
----------------------------

The full-resolution store of a configuration is ``CFG_RFC_BANKS`` single-port banks of 128-bit
words. A word holds one 4x4 partition: pixel (*i*, *j*) of the partition (column *i*, row *j*,
0..3) is at bits 8 (4 *j* + *i*) + 7 .. 8 (4 *j* + *i*); pixel (0, 0) is in bits 7:0.

- Multi-camera, 16 banks (D = 4): bank = (px mod 4) + 4 (py mod 4). A 16x16 tile writes one word
  into every bank; any 4x4 group of consecutive partitions, aligned or not, reads one word from
  every bank in one cycle.
- Sensor-node, 4 banks (D = 2): bank = (px mod 2) + 2 (py mod 2). A tile writes four words into
  every bank (four cycles); any 2x2 group of consecutive partitions reads in one cycle.

Because BT and tile columns are multiples of 16, px mod 4 and py mod 4 are the same in frame and
belt coordinates. A read of the D x D group whose top-left partition is (px0, py0) takes from
bank (bx, by) the partition (px0 + ((bx - px0) mod D), py0 + ((by - py0) mod D)); the 2-D cyclic
shifter rotates the words by (px0 mod D, py0 mod D) back into spatial order. A 28x26 region
spans at most 8 x 8 partitions: four reads at multi-camera, sixteen at sensor-node.

Word address of partition (px, py) in belt *b*::

    p  = physical tile column of tile column floor(px / 4)     (next section)
    tr = floor((4 py - BT_b) / 16)                             (0 .. TR - 1)
    q  = floor((px mod 4) / D) + (4 / D) * floor((py mod 4) / D)   (0 at multi-camera)
    address = BASE_b + (p * TR + tr) * PPB + q

PPB = 16 / banks words per tile and bank (1 or 4). BASE_b is 0 for the P belt and the B L0 belt
and ``FV_BELT_B_L1_BASE`` = TR * NTC * PPB for the B L1 belt (250 at multi-camera, 60 at
sensor-node). Bank depth ``FV_BELT_BANK_DEPTH``: 512 words at multi-camera (P uses all 512, B
500), 120 at sensor-node (P and B both 120).

Physical columns and the column ring
------------------------------------

The NTC physical tile columns (slots 0 .. NTC - 1) of a belt form a ring. Fills take slots in
ring order, across segments: each segment *s* has a base position B\ :sub:`s`, the ring position
of its tile column -K, and tile column *c* of segment *s* has ring position B\ :sub:`s` + K + *c*
and slot (B\ :sub:`s` + K + *c*) mod NTC. The next segment starts at the position after the last
column of the previous one: B\ :sub:`s+1` = B\ :sub:`s` + W_mb + 2K. Positions are kept as a
slot number and the modulo is never computed: every step adds at most NTC - 1 and then subtracts
NTC once when the sum reaches NTC. The two B belts share one ring (the same columns are filled in
both). The ring restarts at slot 0 for the first segment after a change of frame kind (P to B or
B to P), which waits until every lease of the previous kind is released, since the P and B
layouts overlap in the banks.

Address of column *c* for an MB: when the MB at column mbx acquires its lease it records
p0 = slot of its first lease column mbx - K. A read of tile column *c* (mbx - K <= *c* <= mbx + K)
uses::

    p = p0 + (c - (mbx - K));  if p >= NTC then p = p - NTC

one conditional wrap, since 0 <= c - (mbx - K) < FT <= NTC. Widths need not be powers of two.

Bounds and the slide-right-only rule
------------------------------------

For each segment the fill engine keeps:

- the left bound L = x_b - K, where x_b is the number of MBs of the segment's last row (its bottom
  row; the only row at sensor-node) that have released their leases. MBs are released in coding
  order, and in every prefix of the coding order a row has released at least as many MBs as the
  row below it, so no unreleased MB of the segment (started or not) needs a column left of L;
- the right bound R: tile columns -K .. R - 1 of the segment are complete in the belt.

Both bounds only increase within a segment: the segment slides right and never back.

Fill rule: the fill engine writes ring position *q* only when *q* - NTC < L\ :sub:`pos`, where
L\ :sub:`pos` is the ring position of the left bound of the oldest segment that still has an
unreleased MB (or of the current segment). Equivalently, the slot's previous column is left of
every column still needed.

Entry rule: the MB at column mbx of a segment enters coarse search only when R > mbx + K.

Progress: when every MB before MB *m* (column mbx) in coding order has released its lease,
x_b >= mbx - (SPAN - 1). The fill rule then admits ring positions up to B + x_b + NTC - 1, that
is tile columns up to x_b + NTC - 1 - K >= mbx + K + SLIDE: *m*'s whole lease and SLIDE columns
more. The entry rule is therefore always satisfiable without waiting for a later MB, and fills
run up to SLIDE columns ahead of the newest MB's lease.

Fill order and look-ahead
-------------------------

The fill engine of a segment works through its tile columns in increasing *c*, each as soon as:
the segment is dispatched and its belt tops are known (next section); the fill rule admits the
column's ring position; and the previous column's fetches are issued. For a column *c* with
0 <= *c* < W_mb it issues, in order of increasing belt tile row tr, one 256-byte read per tile row
whose frame tile row ty = BT / 16 + tr lies in 0 .. H_mb - 1, at ``REF_Y * 256 + 256 * (ty * W_mb
+ c)`` (one 16-beat burst at 128 bits, 32 beats at 64 bits); in a B frame the L0 belt's tiles of
the column come first, then the L1 belt's. Columns *c* < 0 and *c* >= W_mb and tile rows outside
the frame issue no read. A tile is written into the belt (all its partitions and its two
subsampled words) when its data has returned; a column is complete when all its TR tiles are
written in every belt of the frame.

Boundary padding
----------------

A belt pixel at (X, Y) outside the coded frame holds the reference pixel at
(min(max(X, 0), 16 W_mb - 1), min(max(Y, 0), 16 H_mb - 1)): edge pixels are replicated, as in
the standard's reference sample padding. Padding is generated on the fill path without memory
reads:

- tile rows above the frame in a column 0 <= *c* < W_mb repeat pixel row 0 of the column's tile
  ty = 0; tile rows below it repeat pixel row 15 of the tile ty = H_mb - 1 (both tiles are in the
  belt: BT >= -TOP_OFS > -ROWS and BT <= max(-TOP_OFS, 16 H_mb + TOP_OFS - ROWS) < 16 H_mb);
- columns *c* < 0 repeat, in every belt row, the belt's pixel at X = 0 of that row (column 0
  after its vertical padding); they are written after column 0's tiles have returned, and column
  0 completes together with them (R moves from -K to 1);
- columns *c* >= W_mb repeat the belt's pixel at X = 16 W_mb - 1 of that row, kept from column
  W_mb - 1 and written when the fill rule admits each column.

The subsampled words of padded partitions are computed from the padded pixels with the same
formula as any other partition. Fills for a frame that has been aborted issue no reads and write
zero tiles, so the bounds and leases behave the same.

Companion subsampled store
--------------------------

Every belt partition has a 6-bit average in the subsampled store: v = (sum of its 16 pixels)
>> 6, an integer in 0 .. 63. The source fetch computes the current MB's 4x4 subsampled block
with the same formula.

- Word: 4 subsampled pixels wide by 2 high (48 bits, ``FV_SUB_WORD_W``), that is the partitions
  of one tile column and 8 pixel rows; pixel (*i*, *j*) (*i* = 0..3 left to right, *j* = 0..1) at
  bits 6 (4 *j* + *i*) + 5 .. 6 (4 *j* + *i*). A tile gives two words (its upper and lower
  halves).
- Banks: ``FV_SUB_BANKS`` = ``CFG_IME_CAND`` (16 at multi-camera, 4 at sensor-node), 1R1W.
  Words are placed by the ring position *q* of their tile column (previous sections), not by
  the physical slot: with z = *q* mod (``FV_SUB_BANKS`` * ``FV_SUB_COLSETS``) (the low bits of the
  position counter), the word goes to bank z mod ``FV_SUB_BANKS`` and column set
  cs = floor(z / ``FV_SUB_BANKS``). Consecutive tile columns of a segment have consecutive ring
  positions and so lie in different banks: the coarse search's stair-shaped loads, which read
  up to ``FV_SUB_BANKS`` words of consecutive tile columns (at any word rows) per cycle, never
  meet a bank conflict. This is the only subsampled banking rule, for P and B frames alike
  (``doc/algorithms-me.rst``, stair-shaped loads, states the same rule): the bank follows the
  ring position, not the absolute tile column, so that the columns of an old and a new segment
  that are live together never share a bank address. In B frames both belts use the same banks
  (L1 at ``FV_SUB_B_L1_BASE``), so the coarse search reads one list per cycle; it searches L0 and
  then L1.
- Address: word row wr = floor((Y - BT) / 8) (0 .. ROWS / 8 - 1); address = SBASE_b + wr *
  COLSETS + cs. COLSETS = 2 at multi-camera and 4 at sensor-node: ``FV_SUB_BANKS`` * COLSETS
  (32 and 16) is a power of two not below NTC (32, 25; 10, 5). Live ring positions always lie
  in [L\ :sub:`pos`, F) with F - L\ :sub:`pos` <= NTC (F: next position to fill), so no two live
  columns, of one segment or of two, share a bank address.
- An MB records z0 = z of its first lease column with p0; a read of tile column *c* uses
  z = (z0 + c - (mbx - K)) mod (``FV_SUB_BANKS`` * COLSETS), a wrap of a power-of-two counter.
- SBASE_b is 0 for the P belt and the B L0 belt and ``FV_SUB_B_L1_BASE`` = (ROWS_B / 8) * COLSETS
  for the B L1 belt (40 at multi-camera, 24 at sensor-node). Bank depth
  ``FV_SUB_BANK_DEPTH``: 80 words at multi-camera (P 32 x 2 = 64, B 2 x 20 x 2 = 80), 48 at
  sensor-node (P 6 x 4 = 24, B 2 x 6 x 4 = 48).

Both stores are written by the same tile fill, so a column is never valid in one and stale in
the other; the fill rule and the leases protect both.

Belt position
-------------

The belt top of segment *s* for list X (L0 for P; L0 and L1 for B)::

    BT = min(max(Y_s + 16 * d16 - TOP_OFS, -TOP_OFS), max(-TOP_OFS, 16 H_mb + TOP_OFS - ROWS))

Y_s is the top pixel row of the segment (its group's top row at multi-camera, its own MB row at
sensor-node) and d16 the offset of the segment's group for list X. BT is always a multiple of 16.

d16 of group 0 of every frame is 0. d16 of group *g* >= 1 is computed from group *g* - 1, with
N the number of MBs of group *g* - 1 and coding index *i* = 0 .. N - 1 its coding order:

- Only MBs with *i* < N - ``FV_BELT_AVG_EXCL`` count (32 at multi-camera, 8 at sensor-node):
  this fixed coding-order point makes the result independent of timing. The fill engine of group
  *g* waits until those MBs are final (they are released before group *g*'s fills may start under
  the fill rule, so the wait never lasts beyond that point).
- An MB counts for list X when it is inter in its final coded form (after any I_PCM fallback) and
  its top-left 4x4 block predicts from list X (predFlagLX = 1; P_Skip, B_Skip and B_Direct MBs
  with their derived motion included). Its value is the vertical component mvy of that block's
  list-X motion vector (quarter-pel).
- With n MBs counted and s the sum of their mvy (both integers; abs(s) < 2^23, n <= 1,024):
  if n = 0, d16 = 0; otherwise q = min(6, floor((abs(s) + 32 n) / (64 n))) and d16 = q for s >= 0,
  -q for s < 0. This rounds the average s / (4 n) pixel rows to the nearest multiple of 16 rows,
  halves away from zero, and limits it to +/-96 rows (``FV_BELT_D16_MAX`` = 6). It needs no
  divider: q is the number of k in 1 .. 6 with abs(s) >= 32 n (2k - 1).

The four rows of a sensor-node group all use the group's d16. d16 is saved in the context RAM at
preemption (``doc/formats.rst``), which happens only at group boundaries, when it is final.

Leases
------

- An MB's lease covers FT physical tile columns: slots p0 .. p0 + FT - 1 (mod NTC), the tile
  columns mbx - K .. mbx + K of its segment, in every belt of the frame.
- The MB acquires it when it enters coarse search (after the entry rule holds) and releases it
  when its luma motion compensation is done; I-frame MBs have no lease. Leases are released in
  coding order, and intra MBs of P and B frames hold one as well.
- The fill engine never overwrites a column under lease: the fill rule only admits a slot whose
  column is left of the left bound of every segment with an unreleased MB.
- Every luma reference read for the MB (coarse, refinement, fractional search and motion
  compensation) lies in its lease columns and its belt rows. The one exception is the
  sensor-node B subsampled read: its four elements cover the three lease columns and the column
  right of them, which the cache does not read when it lies right of every held lease (it
  returns zero there; ``doc/refc.rst``, Subsampled store), so no fill can meet it.

Motion compensation and mode decision: every luma prediction read must lie in the MB's lease
columns and in rows BT .. BT + ROWS - 1 of the list's belt. A motion vector is *usable* exactly
when it is MC-reachable, the one rule of ``doc/algorithms-me.rst`` (MC-reachable range): a test on
the vector alone that keeps the 6-tap footprint of a 16x16 block at the MB's origin (columns
16 mbx + (mvx >> 2) - 2 .. 16 mbx + (mvx >> 2) + 18, rows 16 mby + (mvy >> 2) - 2 .. 16 mby +
(mvy >> 2) + 18) inside the lease and the belt rows, and therefore the footprint of every partition
of the MB that uses the vector. Motion vectors found by the search are always MC-reachable
(previous proofs). P_Skip, B_Skip, B_Direct_16x16 and direct 8x8 sub-blocks derive their vectors
from neighbors: mode decision (``doc/algorithms-coding.rst``) does not choose such a mode when any
vector it uses is not MC-reachable.

Group switch
------------

The new segment's fills start while the old segment's last MBs still read, under the same fill
rule and the same leases; nothing is flushed. With u unreleased MBs in the old segment's last
row, the old segment's live columns are u + 2K, and the fill rule admits the new segment's first
NTC - FT + 1 - u ring positions (MC P 10 - u, MC B 9 - u, SN P 4 - u, SN B 3 - u). The new
segment's first MB needs FT positions, so it enters coarse search only after the old segment has
released every lease and the new columns -K .. K are complete (2 FT > NTC in every
configuration: the first MB of a group can never overlap the last MB of the previous group).
Because the first K positions are left padding, written from column 0 (position K), the new
segment's first writes wait for position K to be admitted; at multi-camera this is the old
segment's full release. Position K is admitted once u + 2K + K + 1 <= NTC, so the new segment's
first fill read and write can come while the old segment's last bottom-row MB (u = 1) still
holds its lease and reads exactly when NTC >= 3K + 2. Of the four belts only the sensor-node B
belt (NTC 5, K 1) meets it; the others would need NTC = 35 (MC P, 143,360 bytes), 26 (MC B, two
belts of 66,560 bytes) and 11 (SN P, 8,448 bytes), each above the configuration's belt store
(131,072 and 8,192 bytes). Within those stores the overlap needs either a smaller K (K <=
floor((NTC - 2) / 3): MC P 10, MC B 7, SN P 2, which narrows CLAMP_X and changes the motion
search) or a fill order that reads column 0 before position K is admitted and holds its TR tiles
per belt outside the ring until then (a buffer of 4,096 to 5,120 bytes at multi-camera); neither
is part of this specification. The cost of a switch is therefore the drain of the leases from coarse
search to luma motion compensation plus the fetch of columns 0 .. K (MC P: 12 columns of 16
tiles, 49,152 bytes). A channel switch at a group boundary is the same case. The sensor-node's
row switch within a group is the same case too: each row is a segment with its own BT and its
own base position.

Reference traffic (design figure)
---------------------------------

Each in-frame tile of a segment's belt is read once per segment; nothing else reads luma
reference. Per MB that is at most TR * 256 bytes per belt divided by the segment's MB rows:
1,024 bytes for P at multi-camera (16 * 256 / 4), 1,280 for B (two belts of 10 tile rows), 768
for P and 1,536 for B at sensor-node. This is the design figure, not a measurement; belts that
reach beyond the top or bottom of the frame read less (1280x720 P with zero motion: 173 tile
rows per MB column over 45 MB rows, 984 bytes per MB).

Level constraint
----------------

With the clamps above and abs(d16) <= 6, every usable vertical motion vector is within -248 to
+248.75 pixels at multi-camera (B: -200 to +200.75) and within -120 to +120.75 at sensor-node, so
the streams meet the vertical motion vector range of level 2.1 and above (multi-camera) and of
level 1.1 and above (sensor-node). The channel's ``CH_STREAM.LEVEL_IDC`` must be at least 21 at
multi-camera and at least 11 at sensor-node (``FV_BELT_LEVEL_MIN``); ``doc/registers.rst`` refuses
a lower value with PSLVERR.
