.. _algorithms-me:

============================================================
Motion-estimation algorithms: coarse, refinement, fractional
============================================================

This chapter fixes every result of motion estimation: the subsampled pixels, the motion-vector
cost and its lambda table, the search center and its clamps, the coarse search, the refinement,
the mode filtering, the fractional search with its transform cost, the bi-prediction cost of B
frames, the fractional-search enable and the cycle budget of each unit. The C++ reference model
(dv/model) and the RTL (rtl/ime, rtl/fme) are written from this text independently and must agree
bit for bit on every value a unit hands on.

The hierarchy follows "A 1.59Gpixel/s Motion Estimation Processor with -211-to-211 Search Range
for UHDTV Video Encoder" (Zhou et al.), cited below as *the reference paper*: coarse search on
subsampled 6-bit pixels in a rhombus window (Section III.A, IV.A, IV.B), variable-block-size
refinement over a +/-3 by +/-2 window that loads 28 by 26 pixels per candidate (Section IV.D), and
a directional 5T12S fractional search with a low-pass truncated DCT cost (Section V.A, V.B).
`Differences from the reference paper`_ lists where the project departs from it.

Companion chapters:

- doc/belt.rst: belt geometry, belt position rule (belt top row), center clamp limits, leases,
  padding, the full-resolution banks and the companion subsampled store.
- doc/interfaces.rst: the records that carry the values defined here between units.
- doc/algorithms-coding.rst: mode decision (which uses the motion delivered here and the rate
  function ``LR`` defined here), intra, transform, rate control, bitstream, motion compensation.
- doc/registers.rst: register addresses.

"The standard" is ITU-T Rec. H.264, *Advanced video coding for generic audiovisual services*.

.. contents::
   :local:
   :depth: 2

Conventions
===========

- All arithmetic is on integers. ``>>`` is an arithmetic right shift (floor toward minus
  infinity), ``<<`` a left shift. ``Abs``, ``Min``, ``Max``, ``Clip3(lo, hi, x)`` and ``Clip1(x)
  = Clip3(0, 255, x)`` are as in the standard, clause 5.7. No divide or modulo on data except by
  a power of two (written as a shift or a bit select); ``x & (N - 1)`` for a power of two N is
  the non-negative residue.
- Motion vectors are quarter-pel, two's complement, FV_MV_W = 14 bits per component, x then y.
  *Full-pel* values are in whole pixels, *grid* values in units of 4 pixels (one subsampled
  pixel). A full-pel value f is the quarter-pel value 4 f; a grid value g is the full-pel 4 g.
- Costs are unsigned FV_COST_W = 20 bits. ``SAT(x) = Min(x, 2^20 - 1)``; every cost handed on is
  saturated. Intermediate sums named as wider are exact.
- The current MB has its top-left luma sample at (X0, Y0) = (16 mb_x, 16 mb_y). W and H are the
  coded luma width and height (16 PicWidthInMbs, 16 PicHeightInMbs).
- ``Ref(x, y)`` is the luma sample of the reference picture at integer position (x, y) with the
  standard's coordinate clamp, ``Ref(Clip3(0, W - 1, x), Clip3(0, H - 1, y))``. The belt holds
  exactly these values at every position the search reads (doc/belt.rst, padding); the model
  reads ``Ref`` directly. ``Cur(i, j)``, 0 <= i, j <= 15, is the current MB's luma as delivered by
  source fetch (including its edge replication beyond the visible size).
- P frames search list 0 (X = 0). B frames search list 0 and list 1 independently (X = 0, 1); every
  per-list quantity below carries the list index where it matters. I frames run no motion search.
- Partition index PIDX (rtl/include/fv_defs.vh): 0 = 16x16; 1, 2 = 16x8 top, bottom; 3, 4 = 8x16
  left, right; 5..8 = 8x8 quadrants in raster order. Partition type PT: 16x16, 16x8, 8x16, 8x8
  (FV_PT_* encodings, in that order).

Search ranges per configuration (rtl/include/fv_cfg_*.vh)::

                                 multi-camera        sensor-node
    P range SRX x SRY (full-pel)  128 x 64            16 x 8
    P range in grid units SX x SY 32 x 16             4 x 2
    B range per list (full-pel)   64 x 32             8 x 4
    B range in grid units         16 x 8              2 x 1
    coarse candidates/cycle NPE   16 (CFG_IME_CAND)   4
    subsampled banks NBS          16 (FV_SUB_BANKS)   4
    full-resolution banks         16 (CFG_RFC_BANKS)  4

Elaboration checks (ime and fme units): SRX = 2 SRY, SRX and SRY multiples of 4 for both frame
types, NPE a power of two, NPE = NBS.

Overview::

    source MB --4x4 avg--> Cur6 (4x4 of 6-bit)         belt fill --4x4 avg--> subsampled store
                              |                                                   |
    PMV (16x16, per list) --> center: round to grid, clamp (level, frame, belt)    |
                              |                                                   |
                              v                                                   v
      +---------------------------------------------------------------------------------+
      | coarse search: P rhombus / B two rectangles, diagonal lines of NPE candidates,  |
      | cost (SAD6 << 6) + MVC, best two per list                                       |
      +---------------------------------------------------------------------------------+
                              | P: best, second, predictor   B: best two per list
                              v
      +---------------------------------------------------------------------------------+
      | refinement: +/-3 x +/-2 full-pel per candidate, 28x26 region load, SAD tree     |
      | (9 partitions), best per partition, cost store, mode filtering (2 types)        |
      +---------------------------------------------------------------------------------+
                              | regions, best integer MVs, neighbor costs, 2 types
                              v
      +---------------------------------------------------------------------------------+
      | fractional search: half-pel 6-tap, 5T12S, LPT-DCT cost, quarter by averaged     |
      | coefficients, B: per-partition direction with bi-prediction cost                |
      +---------------------------------------------------------------------------------+
                              | 2 partition types, per partition direction and MVs
                              v
                       mode decision (doc/algorithms-coding.rst)

4x4 averaging to 6-bit pixels
=============================

One function, used by source fetch for the current MB and by the belt fill path for every
reference partition (including padding partitions, whose pixels are the replicated edge values
of ``Ref``)::

    S6(block) = (sum of the 16 pixels of the 4x4 block) >> 6          0..63

The sum is 12 bits (at most 4,080); ``>> 6`` keeps its upper 6 bits, that is the 8-bit average
(sum / 16) truncated to its upper 6 bits. Truncation, not rounding, because (a) it needs no
saturation (``(sum + 32) >> 6`` reaches 64 for sums above 4,063 and would need a clamp), (b) the
same truncation applies to both sides of every difference, so its bias cancels in the SAD, and
(c) it is the bit truncation the reference paper describes (Section III.A).

- Current MB: ``Cur6(p, q) = S6(Cur(4p .. 4p+3, 4q .. 4q+3))``, p, q = 0..3.
- Reference: the subsampled pixel at grid position (gx, gy) (absolute, the belt's 4x4 partition
  grid) is ``Ref6(gx, gy) = S6(Ref(4gx .. 4gx+3, 4gy .. 4gy+3))``.

Motion-vector cost
==================

Rate of a motion vector
-----------------------

For one component difference d (quarter-pel, at most 15 bits signed), the length of its se(v)
code (clause 9.1.1) is::

    len_se(d) = 1                         when d = 0
              = 2 * msb(Abs(d)) + 3       otherwise

where ``msb(a)`` is the position of the leading one of a (msb(1) = 0). This equals
``2 floor(log2(k + 1)) + 1`` for the codeNum ``k = 2|d| - 1`` (d > 0) or ``-2d`` (d <= 0), since
2|d| and 2|d| + 1 have the same leading one. For an MV and a predictor, both quarter-pel::

    mvd    = mv - pmv                     (per component, 15 bits signed)
    R(mv)  = len_se(mvd.x) + len_se(mvd.y)              2..58 bits

Lambda table and rate function
------------------------------

``LAMBDA[QP]`` is the motion lambda of the JM practice, ``sqrt(0.85 * 2^((QP - 12) / 3))``, in
4 fractional bits. The integer table below is normative (generated once by
``round(16 * sqrt(0.85 * 2^((QP - 12) / 3)))``; the hardware and the model use the table)::

    QP      0    1    2    3    4    5    6    7    8    9
    +0      4    4    5    5    6    7    7    8    9   10
    +10    12   13   15   17   19   21   23   26   30   33
    +20    37   42   47   53   59   66   74   83   94  105
    +30   118  132  149  167  187  210  236  265  297  334
    +40   375  421  472  530  595  668  749  841  944 1060
    +50  1189 1335

The rate function turns a bit count R into a cost::

    LR(QP, R) = (LAMBDA[QP] * R + 8) >> 4

LAMBDA is 11 bits, R at most 6 bits here; the product plus rounding fits 17 bits and LR(51, 58) =
4,839. doc/algorithms-coding.rst uses the same ``LR`` for its mode bits. QP is the MB's row QP
(QP_row of doc/algorithms-coding.rst), known when the MB is dispatched.

MV cost
-------

::

    MVC(mv) = LR(QP, R(mv))          with R against PMV_X, the MB's 16x16 predictor of list X

The same function serves coarse search, refinement and fractional search, and every partition
(16x16, 16x8, 8x16, 8x8) uses the 16x16 predictor. ``PMV_X`` is the standard's motion vector
predictor of the 16x16 partition with refIdxLX 0 (clause 8.4.1.3, median rule, neighbor data by
clause 8.4.1.3.2 from the final MVs of the neighbors, computed by the neighbor unit), quarter-pel
and not rounded. It is the value from which the search center is derived (`Search center`_); the
cost uses it before rounding and clamping, because the coded mvd is taken against the unclamped
predictor, so a candidate's cost estimates its coded bits even when the center was moved.

MV order and tie-breaks
-----------------------

Whenever candidates are compared by cost, the comparison uses the key::

    KEY(mv, cost) = { cost, Abs(mvd.x) + Abs(mvd.y), mv.y, mv.x }     lexicographic, lowest wins

with mvd against PMV_X as above, the two MV components compared as signed values. Two different
MVs never have equal keys, so the minimum over any set of candidates is unique and does not depend
on the order of evaluation, the parallelism or the grouping of a comparator tree. In hardware the
key is one unsigned word: cost (20 bits), distance (16 bits), mv.y and mv.x each with the sign bit
inverted (14 bits each).

Search center
=============

Per list X, from PMV_X (quarter-pel, components pmv.x, pmv.y). All bounds below are in full-pel
and apply to each component; ``lo`` bounds round up to the grid and ``hi`` bounds round down, so a
clamp never leaves the grid::

    grid_lo(a) = (a + 3) >> 2          grid_hi(a) = a >> 2

1. **Round to the grid** (nearest grid point, halves toward plus infinity)::

       g = (pmv + 8) >> 4               per component, grid units

2. **Level clamp** (MV range of the level, Table A-1): every MV the search can produce lies within
   SRX + 3 + 1/2 full-pel of the center horizontally and SRY + 2 + 1/2 vertically (coarse range,
   refinement, fractional; SRX, SRY are the B ranges in B frames). With VMAX = 64 (level_idc 9 or
   10), 128 (11 to 20), 256 (21 to 30), 512 (31 and above)::

       g.x = Clip3(grid_lo(-2048 + SRX + 4), grid_hi(2047 - SRX - 4), g.x)
       g.y = Clip3(grid_lo(-VMAX + SRY + 3), grid_hi(VMAX - 1 - SRY - 3), g.y)

   The interval contains 0 whenever VMAX >= SRY + 4. The one combination that would fail,
   multi-camera P frames at level_idc 10 or below (VMAX 64 < 68), cannot occur: CH_STREAM.LEVEL_IDC
   is at least 21 at multi-camera and at least 11 at sensor-node (doc/belt.rst, level constraint;
   doc/registers.rst refuses lower values with PSLVERR), so VMAX is at least 256 and 128.

3. **Frame clamp**: the center block (the 16x16 block at the center) lies at most one MB outside
   the coded picture::

       g.x = Clip3(grid_lo(-X0 - 16), grid_hi(W - X0), g.x)
       g.y = Clip3(grid_lo(-Y0 - 16), grid_hi(H - Y0), g.y)

   (The bounds are multiples of 16.) Candidates around a clamped center may extend further outside
   the picture by the search range plus the refinement margin; every such pixel is padding, which
   the belt generates for every partition outside the picture (doc/belt.rst, padding). This
   document requires that padding to cover at least 16 + SRX + 6 columns and 16 + SRY + 5 rows
   outside the picture for the P belt (and the B ranges for the B belts), which the belt's rule
   "every partition outside the picture is padding" satisfies.

4. **Belt clamp** (last, so that it always holds; the center clamp limits of doc/belt.rst, in
   full-pel, multiples of FV_BELT_GRID = 4)::

       P frames: g.x = Clip3(-FV_BELT_P_CLAMP_X >> 2, FV_BELT_P_CLAMP_X >> 2, g.x)
                 g.y = Clip3((FV_BELT_P_CY_MIN - (Y0 - BT)) >> 2,
                             (FV_BELT_P_CY_MAX - (Y0 - BT)) >> 2, g.y)
       B frames: the same with FV_BELT_B_CLAMP_X, FV_BELT_B_CY_MIN, FV_BELT_B_CY_MAX and BT the
                 belt top row of list X's belt

   BT is the belt top row of the MB's belt from the belt position rule of doc/belt.rst (a multiple
   of 16). The horizontal limit is relative to the MB's own column; the vertical limits place the
   center block's top row ``Y0 + c.y`` between CY_MIN and CY_MAX rows below BT.

The center is ``c = 4 g`` full-pel (quarter-pel ``16 g``). The clamps are applied in the order
level, frame, belt, so the belt interval always holds at the end (no read outside the belt). The
frame interval may be left by the belt clamp without harm (padding). The level interval must not
be: this document requires the belt position rule of doc/belt.rst to keep the belt offset such
that the belt interval of every MB intersects the level interval (the belt offset follows the
average of MVs that already satisfy the level range, so only a limit on the offset is needed at
levels below 3.1).

What the belt clamp must guarantee (the requirement on the limits of doc/belt.rst, which its
constants FV_BELT_MARGIN_X = 6 and FV_BELT_MARGIN_Y = 5 express): for every center inside the
limits, the belt (and the MB's lease) holds the reference columns ``X0 + c.x - SRX - 6`` to
``X0 + c.x + SRX + 21`` and rows ``Y0 + c.y - SRY - 5`` to ``Y0 + c.y + SRY + 20``. This is the
union of the 28 x 26 refinement regions of every full-pel position of the box
``|m.x - c.x| <= SRX, |m.y - c.y| <= SRY``, which contains the coarse window's subsampled reads,
every refinement window with its 6-tap margin and the luma MC of every MV motion search delivers.

MC-reachable range
------------------

This is the one usability rule for motion vectors that motion search did not produce:
doc/algorithms-coding.rst uses it to decide whether a P_Skip or direct MV may be used, and
doc/belt.rst (leases) refers to it. A quarter-pel MV (mv.x, mv.y) of list X is *MC-reachable* for
the MB when, with ``ix = mv.x >> 2`` and ``iy = mv.y >> 2``::

    -16 K + 2 <= ix <= 16 K - 3                 K = FV_BELT_P_K (P) or FV_BELT_B_K (B)
    BT - Y0 + 2 <= iy <= BT + ROWS - Y0 - 19    ROWS = CFG_P_BELT_ROWS (P) or CFG_B_BELT_ROWS (B)
    -8192 <= mv.x <= 8191
    -4 VMAX <= mv.y <= 4 VMAX - 1

(columns ix - 2 .. ix + 18 inside the lease of K tile columns on each side of the MB's column,
rows iy - 2 .. iy + 18 inside the belt, and the level's range; BT is the belt top of list X's belt
for the MB). The test is on the MV alone: it covers the 6-tap footprint of a 16x16 block at the
MB's origin, which contains the footprint of every partition and sub-block of the MB using that
MV, so it is the same test for every partition. Every MV delivered by motion search is
MC-reachable, by the belt clamp requirement above.

Coarse search
=============

Candidates and cost
-------------------

A coarse candidate is a grid offset (u, v) from the center; its full-pel MV is ``4 (g + (u, v))``
and its quarter-pel MV ``mv = 16 (g + (u, v))``. With the current MB's grid position (GX, GY) =
(4 mb_x, 4 mb_y)::

    SAD6(u, v) = sum over p, q = 0..3 of Abs(Cur6(p, q) - Ref6(GX + g.x + u + p, GY + g.y + v + q))
    COST_C(u, v) = SAT((SAD6(u, v) << 6) + MVC(mv))

SAD6 is at most 1,008 (10 bits); ``<< 6`` scales it to the 16x16 full-resolution SAD it
approximates (16 pixels per subsampled pixel, times 4 for the two truncated bits), so the MV cost
has the same weight as in refinement. The sum is at most 69,351 and never saturates in practice;
the saturation is kept for uniformity.

Windows:

- **P (rhombus)**: ``Abs(u) + 2 Abs(v) <= SX`` (the integer form of ``|u|/SX + |v|/SY <= 1`` with
  SX = 2 SY). Multi-camera (SX = 32, SY = 16): 1,057 candidates; sensor-node (SX = 4, SY = 2):
  21 candidates.
- **B (two rectangles, one per list, each around its own center)**: ``Abs(u) <= SXB``,
  ``Abs(v) <= SYB``. Multi-camera (16, 8): 561 candidates per list; sensor-node (2, 1): 15 per
  list.

Sensor-node P rhombus; each candidate shows the position of its line in the scan (`Parallel
diagonal scan`_, b + 4; one line per cycle in sensor-node); the multi-camera rhombus has the same
shape at 8 times the size::

           u:  -4 -3 -2 -1  0 +1 +2 +3 +4
    v = -2      .  .  .  .  8  .  .  .  .
    v = -1      .  .  4  5  6  7  8  .  .
    v =  0      0  1  2  3  4  5  6  7  8        center (0, 0) is on line 4
    v = +1      .  .  0  1  2  3  4  .  .
    v = +2      .  .  .  .  0  .  .  .  .

Line 0 is (-4, 0), (-2, 1), (0, 2): parallel to the lower-left side; the lines advance to the right
and every fourth line is the first moved by (2, -1), parallel to the other pair of sides.

Best two
--------

Per list, the coarse results are the candidate with the lowest KEY (``BEST1``) and the candidate
with the lowest KEY among the others (``BEST2``), KEY as in `MV order and tie-breaks`_ with the
coarse cost and the candidate's quarter-pel MV. Ties on cost fall to the smaller distance
``|mvd.x| + |mvd.y|`` from PMV_X, then to the smaller mv.y, then the smaller mv.x (raster order);
the result does not depend on the scan. Every window has at least 15 distinct candidates, so
BEST2 always exists and differs from BEST1 (the ime unit still defines BEST2 = BEST1 for a window
of one candidate, which no configuration has; refinement then drops the duplicate).

Parallel diagonal scan
----------------------

As in the reference paper (Section IV.B), candidates are evaluated a line at a time, each line
parallel to one pair of rhombus sides, and the lines follow each other along the other pair.
Here a *line* is the set of window candidates with the same ``b = u - 2v``; the candidates of line b
are ``(b + 2v, v)`` for consecutive v, from ``vmin(b)`` to ``vmax(b)``, spaced (2, 1), parallel to
the sides ``u - 2v = +/-SX``. The lines are scanned in increasing b, from ``b_first`` to
``b_last``; line b + 4 is line b moved by (2, -1), parallel to the sides ``u + 2v = +/-SX``::

    P rhombus:    b = -SX .. SX              vmin = Max(-SY, ceil((-SX - b) / 4))
                                             vmax = Min( SY, floor((SX - b) / 4))
    B rectangle:  b = -(SXB + 2 SYB) .. SXB + 2 SYB
                                             vmin = Max(-SYB, ceil((-SXB - b) / 2))
                                             vmax = Min( SYB, floor((SXB - b) / 2))

(The divisions are by constant powers of two on the scan counter.) Line lengths: multi-camera P
has 65 lines, 17 of 17 candidates (b a multiple of 4) and 48 of 16; multi-camera B has 65 lines per
list of 1 to 17 candidates (17 only for b = 0); sensor-node P and B have 9 lines of at most 3.

Processing element (PE) ``p = v & (NPE - 1)`` evaluates candidate (b + 2v, v). A line of at most NPE
candidates takes one cycle; a line of NPE + 1 candidates (multi-camera only) takes two: first
v = vmin .. vmin + NPE - 1, then v = vmin + NPE alone (on PE ``vmin & (NPE - 1)``). Evaluation
cycles per window::

    multi-camera P:   65 lines + 17 second cycles = 82          (1,057 candidates)
    multi-camera B:   65 lines +  1 second cycle  = 66 per list (561 candidates)
    sensor-node P:     9 lines                    =  9          (21 candidates)
    sensor-node B:     9 lines                    =  9 per list (15 candidates)

In multi-camera P, line b = -23 has v = -2 .. 13 (16 candidates, PEs 14, 15, 0, .., 13), u =
-27, -25, .., 3; line -22 is the same set moved one grid column right; line -20 has v = -3 .. 13
(17 candidates, two cycles).

Shift array
-----------

The reference pixels are held in a shift array of rows, one row register per subsampled reference
row the window uses (relative rows ``y = -SY .. SY + 3``: 36 rows multi-camera P, 8 sensor-node P;
for B one half per list, ``y = -SYB .. SYB + 3``: 2 x 20 rows multi-camera, 2 x 6 sensor-node).
Each row register holds 10 pixels ``R_y[0..9]`` and shifts left by one per *step*, taking one new
pixel at ``R_y[9]``. At step t (t = 0, 1, ...), row y takes the subsampled pixel at relative column
``x = 2y + b_first - 6 + t`` (absolute ``GX + g.x + x``, row ``GY + g.y + y``). A pixel whose
column lies outside the window's bounding box, x outside ``[-SX, SX + 3]`` (P) or ``[-SXB, SXB +
3]`` (B), is not read and enters as zero; no candidate ever taps it, and the store need not hold
it.

Line b is evaluated after step ``t = b - b_first + 9``. Then ``R_y[k]`` holds relative column
``b + 2y - 6 + k``, and candidate (u, v) = (b + 2v, v) reads its 4x4 block at fixed taps,
independent of b::

    pixel (u + c, v + r) = R_{v + r}[6 - 2r + c]          r, c = 0..3

    row v   : R[6..9]      . . . . . . X X X X
    row v+1 : R[4..7]      . . . . X X X X . .
    row v+2 : R[2..5]      . . X X X X . . . .
    row v+3 : R[0..3]      X X X X . . . . . .

so PE p multiplexes only among the rows of the v values it serves (at most three). Steps 0..8 fill
the array (no evaluation); one step per cycle, except that the array holds for the second cycle
of a 17-candidate line.

Stair-shaped loads and the subsampled-store banking
---------------------------------------------------

The companion subsampled store (doc/belt.rst) holds words of 4 x 2 subsampled pixels
(FV_SUB_WORD_COLS = 4, FV_SUB_WORD_ROWS = 2), partition ``(k, m)`` covering absolute grid columns
4k .. 4k + 3 and rows 2m, 2m + 1. Row 2m + 1 of a partition reaches column 4k two steps before row
2m does (the array's columns advance two per row), so each partition is first needed at step::

    t(k, m) = 4 (k - m) + K0          K0 = 2 (GY + g.y) - (GX + g.x) - b_first + 4

All partitions with the same ``d = k - m`` (a *stair*: consecutive k, consecutive m, one partition
per partition row) are first needed at the same step, and stairs follow each other every 4 steps::

    grid rows   2m..2m+1  [k  ]
                2m+2..+3      [k+1]
                2m+4..+5          [k+2]        stair d: partitions (k + j, m + j)
                2m+6..+7              [k+3]    -> banks k+j, all different
                   ...                    ...

Load schedule: stair d is read in two cycles, its upper ceil(n/2) partitions (smaller m) at step
``t(d) - 3`` and the rest at step ``t(d) - 2`` (a read belongs to the first cycle of its step); a
read word is in the array's row-pair buffer two steps later, in time for step t(d). Only
partitions inside the window's bounding box are read (at most 18 per stair
multi-camera P, 10 multi-camera B, 4 sensor-node P, 3 sensor-node B). Each row pair buffers at most
three partitions (the one being shifted in, the next, and the one just read). The earliest stair
has ``t(d) >= -5``, so reads start at step -8: eight read-only prologue cycles precede step 0.

**Subsampled-store banking (the rule is doc/belt.rst's, companion subsampled store)**:

- The word of partition (k, m) (k is its tile column) is in bank ``z & (NBS - 1)``, where z is the
  low part of the ring position of tile column k in the belt's column ring (doc/belt.rst). The
  ring positions of a segment's tile columns are consecutive, so consecutive k lie in consecutive
  banks, modulo NBS; one read per bank per cycle. A half stair has at most 9 consecutive k
  (multi-camera, NBS = 16) or 2 (sensor-node, NBS = 4), so both reads are conflict-free. The rfc
  unit maps the absolute column of a request (FV_SRQ SPX) to z from the MB's lease (z0).
- B frames use the same banks for both lists (L1 at address offset FV_SUB_B_L1_BASE). The two
  lists are therefore searched one after the other, never in the same cycle (below).
- Words for every partition inside the bounding box of any legal window are present when the
  coarse search of the MB starts (the lease and fill rules of doc/belt.rst).

(The per-word address inside a bank is doc/belt.rst's; fv_belt.vh names it FV_SUB_*.)

Pipeline and cycle count
------------------------

Per evaluation cycle, each active PE forms the 16 absolute differences, their sum, the shift, the
MV cost (LR of the two len_se values) and the key; a comparator tree keeps the best two of the
cycle and merges them with the running best two. The pipeline from the last evaluation to the
final BEST1/BEST2 is at most 12 cycles (the budget below counts 12). For B, the L1 scan reads
the same subsampled banks as L0, so it starts after L0's: L1 step -8 is issued in the cycle after
L0's last evaluation cycle, and L1's prologue and fill are not hidden (L0's pipeline tail
overlaps them)::

    multi-camera P:  8 prologue + 9 fill + 82 evaluation + 12 pipeline          = 111 cycles
    multi-camera B:  8 + 9 + 66 (L0) + 8 + 9 + 66 (L1) + 12                     = 178 cycles
    sensor-node P:   8 + 9 + 9 + 12                                             =  38 cycles
    sensor-node B:   8 + 9 + 9 (L0) + 8 + 9 + 9 (L1) + 12                       =  64 cycles

All within the 200-cycle stage budget (multi-camera B with 22 cycles margin). The scan starts when
the center is known, which needs PMV from final neighbor MVs (the architecture's neighbor
scoreboard); the wait is not part of these counts.

Refinement
==========

Candidates
----------

Converted to full-pel, in this order (the index n is used by the tie-break):

- **P**: n = 0 ``C0 = 4 (g + BEST1)``, n = 1 ``C1 = 4 (g + BEST2)``, n = 2 the predictor
  ``C2 = Clip3(c - (SRX, SRY), c + (SRX, SRY), (PMV + 2) >> 2)`` (PMV rounded to the nearest
  full-pel, halves up, clamped to the coarse window's bounding box so that its region is in the
  belt). If C2 equals C0 or C1 it is dropped and refinement evaluates two windows. C0 and C1 always
  differ.
- **B**: per list X, ``4 (g_X + BEST1_X)`` and ``4 (g_X + BEST2_X)``: four candidates, n = 0, 1
  (L0) and 2, 3 (L1). They always differ within a list. The predictor is not refined separately in
  B frames (budget); when the center is not clamped, the coarse window contains the grid point
  nearest PMV, and that point's refinement window contains PMV's full-pel rounding.

Windows overlap when candidates are close; a position evaluated in two windows has the same costs
in both.

Window, SAD tree and costs
--------------------------

Around each candidate C the 35 full-pel positions ``m = C + (dx, dy)``, dx = -3..3, dy = -2..2. For
each position the SAD tree forms the sixteen 4x4 SADs::

    SAD4[bx][by](m) = sum over i, j = 0..3 of Abs(Cur(4bx + i, 4by + j) - Ref(X0 + m.x + 4bx + i,
                                                                             Y0 + m.y + 4by + j))

and from them the nine partition SADs: 8x8 quadrant q = sum of its four 4x4 SADs; 16x8 top/bottom
= quadrants 0 + 1 / 2 + 3; 8x16 left/right = quadrants 0 + 2 / 1 + 3; 16x16 = all four (at most
65,280). The cost of partition P at position m::

    COST_R(P, m) = SAT(SAD_P(m) + MVC(4 m))

with MVC against PMV_X (the 16x16 predictor, for every partition).

Best per partition
------------------

For each partition P (and, in B frames, each list separately over that list's two windows) the
result is the (m, n) with the lowest key ``{KEY(4 m, COST_R(P, m)), n}``: lowest cost, then the
MV order of `MV order and tie-breaks`_, then the lower candidate index n. n only decides which
window *owns* an MV found in two windows; the MV and cost are the same. Results per partition:
``MI_P`` (full-pel MV), ``CI_P`` (cost), ``N_P`` (owning window) and its offset ``(dx_P, dy_P)``.

Costs kept for fractional search
--------------------------------

For every partition P and list, the eight neighbor costs of the best position in its owning
window: ``COST_R(P, MI_P + (ex, ey))`` for ex, ey in {-1, 0, 1}, not both 0, where the neighbor
position is inside the owning window (``|dx_P + ex| <= 3`` and ``|dy_P + ey| <= 2``); a neighbor
outside the owning window is *unavailable* (even if another window evaluated it). The refinement
unit keeps the costs of all positions of every window (a cost store of 35 positions x 9
partitions per window) and reads these eight after the scan; the fractional search uses them only
for the partitions of the two filtered types.

28 x 26 region
--------------

For each candidate C the refinement loads the region of reference columns ``X0 + C.x - 6`` to
``X0 + C.x + 21`` and rows ``Y0 + C.y - 5`` to ``Y0 + C.y + 20`` (FV_BELT_REGION_W x
FV_BELT_REGION_H = 28 x 26), as in the reference paper (Section IV.D)::

    column:  C.x-6   C.x-3                        C.x+18  C.x+21
    row C.y-5  +-------------------------------------------------+
               |  6-tap margin, 3 columns / 3 rows on each side  |
    row C.y-2  |     +-------------------------------------+     |
               |     | SAD window 22 x 20: the 16x16 block  |     |
               |     | at dx = -3..3, dy = -2..2 covers     |     |
               |     | columns C.x-3 .. C.x+18,             |     |
               |     | rows    C.y-2 .. C.y+17              |     |
    row C.y+17 |     +-------------------------------------+     |
    row C.y+20 +-------------------------------------------------+
                     (columns relative to X0, rows relative to Y0)

The region is read as the 4 x 4 partitions of the belt that intersect it (7 or 8 partition columns
and rows, at most 64): multi-camera 16 per cycle, any 4 x 4 group of partitions in one cycle (the
belt banking ``(px & 3) + 4 (py & 3)``), at most 4 cycles; sensor-node 4 per cycle, any 2 x 2
group in one cycle (requirement on the sensor-node banking of doc/belt.rst: bank ``(px & 1) + 2
(py & 1)``), at most 16 cycles. The SAD window uses the inner 22 x 20; the rest is the 6-tap
margin: a half-pel sample at x + 1/2 needs x - 2 .. x + 3, so every half-pel position within 1/2 of
any window position reads only region pixels. The fractional search therefore never reads outside
the region of the owning window, and no edge case exists there. The regions are handed to the
fractional search with the results (the fractional search makes no belt read), and the luma MC of
reconstruction reads the belt under the MB's lease.

Schedule
--------

One position per cycle (256 absolute differences per cycle, the same datapath in both
configurations), positions of a window in column order (dx outer, dy inner, as the reference
paper's column of five, Section IV.D), windows in candidate order; the region load of window n + 1
overlaps the evaluation of window n (ping-pong region buffers). The SAD tree, the MV-cost add and
the per-partition comparison are pipelined in at most 10 stages after the region buffer read::

    multi-camera P:  4 load + 2 read latency + 3 x 35 + 10 = 121 cycles
    multi-camera B:  4 + 2 + 4 x 35 + 10                    = 156 cycles
    sensor-node P:  16 + 2 + 3 x 35 + 10                    = 133 cycles
    sensor-node B:  16 + 2 + 4 x 35 + 10                    = 168 cycles

(with C2 dropped, 35 cycles fewer). All within 200 cycles. The region loads of windows 1..3 (4 or
16 cycles) hide under the 35 evaluation cycles of the previous window.

Mode filtering
==============

Of the four partition types, exactly **two** go on to fractional search (the reference paper
filters 4 modes of 12 or 16, Section V; here a mode is a partition type over all windows, and two
types fill the fractional budget below). The integer type costs (exact sums, 22 bits, no
saturation)::

    P:  TC(16x16) = CI_0       TC(16x8) = CI_1 + CI_2
        TC(8x16)  = CI_3 + CI_4                TC(8x8) = CI_5 + CI_6 + CI_7 + CI_8
    B:  the same with CI_P replaced by Min(CI_P(L0), CI_P(L1))

The two types with the lowest TC are selected; equal TC falls to the type order 16x16, 16x8, 8x16,
8x8 (larger partitions first). Filtering is evaluated at the end of refinement, so that its result
is also the fall-back output when fractional search is off. The selected types are handed on in
type order (not cost order).

Fractional search
=================

For each selected type, each of its partitions P and each list X (both lists in B frames) the
fractional search refines ``MI_P`` to quarter-pel with the directional 5T12S pattern of the
reference paper (Section V.A), using the LPT-DCT cost (Section V.B).

Half-pel interpolation
----------------------

Exactly the standard's luma sample interpolation (clause 8.4.2.2.1) on the integer samples of the
owning window's region: the 6-tap filter (1, -5, 20, 20, -5, 1)::

    b1 = E - 5 F + 20 G + 20 H - 5 I + J     (horizontal; h1 likewise vertical)
    b  = Clip1((b1 + 16) >> 5)               h = Clip1((h1 + 16) >> 5)
    j1 = cc - 5 dd + 20 h1 + 20 m1 - 5 ee + ff   (the horizontal filter over the unrounded
                                                  vertical intermediates; the same value as the
                                                  vertical filter over b1 values)
    j  = Clip1((j1 + 512) >> 10)

Intermediate precision: b1, h1, m1, s1 are exact in 15 bits signed (-2,550 .. 10,200); j1 is exact
in 20 bits signed (-204,000 .. 433,500); no intermediate rounding or clipping. The sample plane of
an integer or half-pel offset (ox, oy) in {-2, 0, 2} (quarter-pel units) of the partition's
integer MV MI is the array of samples, over the partition's pixels (x, y) of the MB, at positions
``(X0 + MI.x + x + ox/4, Y0 + MI.y + y + oy/4)``: the integer sample G for (0, 0), b for a
horizontal half, h for a vertical half and j for both (a half offset of -2 is the half sample of
the integer position to the left or above).

Corner costs and direction
--------------------------

The four corners of the square of the integer neighbors, index 0 = (-1, -1), 1 = (+1, -1),
2 = (-1, +1), 3 = (+1, +1), each with the sum of the refinement costs of the corner and its two
closest integer neighbors (the reference paper averages the three; the sum orders the corners in
the same way and needs no division)::

    CS(ex, ey) = C(ex, ey) + C(ex, 0) + C(0, ey)          22 bits, C = kept neighbor cost
    CU(ex, ey) = 1 when any of the three is unavailable, else 0

Corner key ``{CU, CS, index}``, lowest wins (an unavailable corner ranks after every available
one; at least one corner is always available since the window is 7 x 5). In CS an unavailable
cost counts as FV_COST_MAX, the value the refinement record carries for it, so two unavailable
corners are ordered by CS and then by index. ``D1`` is the corner with
the lowest key; ``D2`` the one with the lower key of the two corners adjacent to D1 on the square
(the corners that differ from D1 in one sign).

The 12 candidates
-----------------

If D2 shares D1's x sign, the main axis is x with s = sign of D1.x and t = sign of D1.y; if it
shares D1's y sign, the main axis is y with s = sign of D1.y and t = sign of D1.x. The 12
candidates form a trapezoid (the reference paper, Section V.A): its long side (5 points) lies half
a pel from the integer position along the main axis, toward s; its short side (3 points) runs
from the integer position half a pel toward D1 (across the main axis, toward t); the 4 points
between complete it. In quarter-pel offsets from 4 MI, main axis x (for main axis y exchange the
two coordinates of every offset)::

    T (5 transforms):   (0, 0)  (0, 2t)  (2s, -2t)  (2s, 0)  (2s, 2t)
    Q (7 averages):     quarter        sources (coefficients averaged)
                        (0, t)         (0, 0)   + (0, 2t)
                        (s, 0)         (0, 0)   + (2s, 0)
                        (s, 2t)        (0, 2t)  + (2s, 2t)
                        (2s, t)        (2s, 0)  + (2s, 2t)
                        (2s, -t)       (2s, 0)  + (2s, -2t)
                        (s, t)         (2s, 0)  + (0, 2t)
                        (s, -t)        (0, 0)   + (2s, -2t)

Example D1 = (+1, +1) (down right), D2 = (+1, -1) (up right): main axis x, s = t = +1
(x to the right, y down, one column or row per quarter pel; I = integer MV, T = transform,
q = averaged)::

          -2  -1   0  +1  +2   (x, quarter-pel)
     -2    .   .   .   .   T
     -1    .   .   .   q   q
      0    .   .   I   q   T        T at (0,0) (0,2) (2,-2) (2,0) (2,2)
     +1    .   .   q   q   q        q at (0,1) (1,-1) (1,0) (1,1) (1,2) (2,-1) (2,1)
     +2    .   .   T   q   T

Every quarter source pair is the pair of integer or half samples the standard averages for that
quarter sample (clause 8.4.2.2.1, samples a, c, d, n, f, i, k, q, e, g, p, r), except (s, -t): the
standard averages (2s, 0) and (0, -2t), and (0, -2t) is not transformed, so the cost uses the
other diagonal pair, (0, 0) and (2s, -2t). The approximation is in the cost only; mode decision
and reconstruction use the standard's samples.

The twelve offsets of all eight direction cases (quarter-pel, (x, y), y down; T the five
transformed, Q the seven averaged)::

    D1 (-1,-1)  D2 (+1,-1)  axis y
        T  (-2,-2) (0,-2) (2,-2) (-2,0) (0,0)
        Q  (-1,-2) (1,-2) (-2,-1) (-1,-1) (0,-1) (1,-1) (-1,0)
    D1 (-1,-1)  D2 (-1,+1)  axis x
        T  (-2,-2) (0,-2) (-2,0) (0,0) (-2,2)
        Q  (-1,-2) (-2,-1) (-1,-1) (0,-1) (-1,0) (-2,1) (-1,1)
    D1 (+1,-1)  D2 (-1,-1)  axis y
        T  (-2,-2) (0,-2) (2,-2) (0,0) (2,0)
        Q  (-1,-2) (1,-2) (-1,-1) (0,-1) (1,-1) (2,-1) (1,0)
    D1 (+1,-1)  D2 (+1,+1)  axis x
        T  (0,-2) (2,-2) (0,0) (2,0) (2,2)
        Q  (1,-2) (0,-1) (1,-1) (2,-1) (1,0) (1,1) (2,1)
    D1 (-1,+1)  D2 (+1,+1)  axis y
        T  (-2,0) (0,0) (-2,2) (0,2) (2,2)
        Q  (-1,0) (-2,1) (-1,1) (0,1) (1,1) (-1,2) (1,2)
    D1 (-1,+1)  D2 (-1,-1)  axis x
        T  (-2,-2) (-2,0) (0,0) (-2,2) (0,2)
        Q  (-2,-1) (-1,-1) (-1,0) (-2,1) (-1,1) (0,1) (-1,2)
    D1 (+1,+1)  D2 (-1,+1)  axis y
        T  (0,0) (2,0) (-2,2) (0,2) (2,2)
        Q  (1,0) (-1,1) (0,1) (1,1) (2,1) (-1,2) (1,2)
    D1 (+1,+1)  D2 (+1,-1)  axis x
        T  (2,-2) (0,0) (2,0) (0,2) (2,2)
        Q  (1,-1) (2,-1) (1,0) (0,1) (1,1) (2,1) (1,2)

In every case each Q candidate takes its two sources from the main-axis-x list above (with the
coordinates of the offsets exchanged for main axis y): the standard's pair, except for the one
diagonal Q candidate on the side away from D1, which uses (0, 0) and the far corner of T.

LPT-DCT
-------

For each 8x8 block of the partition (its offset (bx, by) in the MB, bx, by in {0, 8}) and each T
candidate, the residual ``r[y][x] = Cur(bx + x, by + y) - plane(bx + x, by + y)`` (9 bits
signed) is transformed with the first four basis rows of the standard's 8x8 integer transform
(the High-profile transform whose inverse is the standard's transformation process for residual
8x8 blocks), scaled by 8 to integers::

    C0 = (  8,  8,  8,  8,  8,  8,  8,  8 )
    C1 = ( 12, 10,  6,  3, -3, -6,-10,-12 )
    C2 = (  8,  4, -4, -8, -8, -4,  4,  8 )
    C3 = ( 10, -3,-12, -6,  6, 12,  3,-10 )

    stage 1 (rows):     T1[y][k] = (sum over x = 0..7 of Ck[x] * r[y][x] + 4) >> 3    k = 0..3
    stage 2 (columns):  F[l][k]  = (sum over y = 0..7 of Cl[y] * T1[y][k] + 4) >> 3   l = 0..3

Only the upper-left 4x4 coefficients are formed (the low-pass truncation of the reference paper,
Section V.B): stage 1 produces 8 x 4 values, stage 2 processes half the columns of a full
transform. Ranges: ``T1`` in [-2040, 2040] (13 bits signed), ``F`` in [-16320, 16320] (15 bits
signed). For a flat residual e, F[0][0] = 64 e, the block's SAD, and the other coefficients are 0.

Quarter-pel coefficients: for a Q candidate with sources A and B, per block and coefficient::

    FQ[l][k] = (FA[l][k] + FB[l][k]) >> 1

(floor, the coefficient-domain counterpart of the standard's ``(A + B + 1) >> 1``: for residuals,
``Cur - ((A + B + 1) >> 1) = (rA + rB) >> 1``.)

Costs and final choice
----------------------

::

    LPT(block) = sum over l, k = 0..3 of Abs(F[l][k])          at most 261,120 (18 bits)
    LPT_P(cand) = sum of LPT over the 8x8 blocks of partition P    (4, 2 or 1 blocks; 20 bits)
    COST_F(P, cand) = SAT(LPT_P(cand) + MVC(4 MI_P + offset))

Blocks of a partition: 16x16 all four, 16x8 top {0, 1} and bottom {2, 3}, 8x16 left {0, 2} and
right {1, 3}, 8x8 one (quadrant numbering as PIDX 5..8). The result of partition P and list X is
the candidate of the twelve with the lowest ``KEY(mv, COST_F)`` (cost, distance from PMV_X, mv.y,
mv.x): ``MF_P`` (quarter-pel) and ``CF_P``. The integer position (0, 0) is one of the twelve, so
the fractional result is never worse than the integer one by this cost.

Bi-prediction (B frames)
========================

For each partition P of each selected type, after both lists' fractional results, the
bi-prediction cost uses the averaged prediction of the two results, with the standard's default
weighted prediction (clause 8.4.2.3.1)::

    planeX   = the sample plane of MF_P(LX): the T plane, or for a Q candidate
               (planeA + planeB + 1) >> 1 of its two source planes (the pair used for its cost)
    predBI   = (plane0 + plane1 + 1) >> 1                         per sample
    COST_BI  = SAT(LPT_P(Cur - predBI) + MVC_L0(MF_P(L0)) + MVC_L1(MF_P(L1)))

with the same LPT-DCT per 8x8 block and the MV costs against PMV_L0 and PMV_L1. The prediction
direction of the partition is the lowest of ``CF_P(L0)``, ``CF_P(L1)``, ``COST_BI``; equal costs
go to L0, then L1, then Bi (FV_PD_L0, FV_PD_L1, FV_PD_BI). The MVs of the unused list are not
handed on.

Delivered results and the fractional-search enable
==================================================

Motion search delivers per MB (record layout in doc/interfaces.rst): the two selected partition
types; per partition of those types the quarter-pel MV (P) or the direction and the MVs of the
lists it uses (B), and the cost of each. Mode decision (doc/algorithms-coding.rst) recomputes its
own costs with the exact prediction and uses only the types, directions and MVs.

**Fractional-search enable** ``FME_ON = CFG_FME_EN and CTRL.FME_EN``: CFG_FME_EN is a configuration
constant of ``rtl/include/fv_cfg_*.vh`` (1 in both shipped configurations; 0 builds the bypass
only) and CTRL.FME_EN a global control bit (doc/registers.rst; reset 1; reads 0 when CFG_FME_EN is
0). The value is sampled when a frame's first MB is dispatched and held for the frame in the
frame-parameter table (field FME, doc/architecture.rst; the context RAM keeps it for a preempted
frame, FME_ON of doc/formats.rst); the model takes it as a per-frame input. With FME_ON = 0 the
fme unit passes the refinement results to mode decision through its fme-to-md handoff (one
register stage, doc/interfaces.rst), and the delivered results are exactly:

- the same two types (mode filtering is unchanged);
- per partition and list, the MV ``4 MI_P`` (zero fraction) and the cost ``CI_P``;
- B: direction L0 when ``CI_P(L0) <= CI_P(L1)``, else L1; Bi is never delivered.

The fall-back costs are SAD-based, the fractional ones LPT-based; both only rank candidates inside
motion search.

Cycle budgets
=============

Per MB, steady state, against the 200-cycle stage budget of the architecture:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - unit
     - arithmetic
     - multi-camera
     - sensor-node
   * - coarse, P
     - 8 + 9 + evaluation + 12
     - 8 + 9 + 82 + 12 = 111
     - 8 + 9 + 9 + 12 = 38
   * - coarse, B
     - 8 + 9 + eval(L0) + 8 + 9 + eval(L1) + 12
     - 8 + 9 + 66 + 8 + 9 + 66 + 12 = 178
     - 8 + 9 + 9 + 8 + 9 + 9 + 12 = 64
   * - refinement, P
     - load + 2 + 35 x windows + 10
     - 4 + 2 + 105 + 10 = 121
     - 16 + 2 + 105 + 10 = 133
   * - refinement, B
     - load + 2 + 35 x 4 + 10
     - 4 + 2 + 140 + 10 = 156
     - 16 + 2 + 140 + 10 = 168
   * - fractional, P
     - 8 + 5 x 4 x 2 + 24
     - 8 + 40 + 24 = 72
     - 72
   * - fractional, B
     - 8 + 2 x 40 + 24 + 32 + 24
     - 168
     - 168

Fractional arithmetic: the fractional datapath (identical in both configurations) interpolates,
forms the residual and transforms one 8x8 block of one T candidate per cycle, pipelined with a
latency of at most 24 cycles to the partition's final compare. Fourteen cycles read the kept
neighbor costs and decide the directions of all partitions. A type covers the whole MB, so it needs
4 blocks x 5 T candidates = 20 block transforms per list; two types give 40 (P) and 80 for two
lists (B). The Q candidates cost only the coefficient averages, pipelined behind the transforms.
Bi-prediction needs, per 8x8 block of the two types (8 blocks), up to two source planes per list
(4 interpolation cycles) and one transform: 32 cycles, started when the L1 results are final (one
more pipeline latency), then its own latency. With FME_ON = 0 the unit adds one register stage.
The fractional rows of the table are the planning estimate; the built sequence (doc/fme.rst, job
sequencer) takes P 88 and B 171 cycles per MB multi-camera, P 89 and B 178 sensor-node, measured
by ``fv_fme_frac_multicam`` and ``fv_fme_frac_sensor``, within the 200-cycle stage budget.

Differences from the reference paper
====================================

- Sizes: P rhombus +/-128 x +/-64 (32 x 16 subsampled) instead of +/-208 x +/-104 (52 x 26); B
  rectangles +/-64 x +/-32 per list instead of +/-106 x +/-54; sensor-node +/-16 x +/-8 and +/-8 x
  +/-4.
- Parallelism and budget: 16 coarse candidates per cycle (one diagonal line, 4 sensor-node) instead
  of about 105 (a stair of lines); stages of 200 cycles instead of 28; refinement one position per
  cycle instead of five; a line of 17 takes two cycles.
- Coarse loads: one 10-pixel register per reference row with stairs of 4 x 2 words read every four
  steps; consecutive partition columns are in different banks, as in the paper's IMEC cache, with
  the bank taken from the column's ring position in the belt (doc/belt.rst); B frames search the
  two lists one after the other on the same banks.
- Refinement: B refines the best two per list (four, as the paper) without a predictor candidate;
  P drops a predictor equal to a coarse result.
- Mode filtering: two partition types per MB (over all windows) instead of four modes of twelve
  or sixteen.
- 5T12S: the corner costs are sums, not averages; the trapezoid, its source pairs and all
  tie-breaks are this project's definitions.
- LPT-DCT: the basis is the standard's 8x8 integer transform with the rounding above; quarter
  coefficients are floor averages.
- Bi-prediction cost, the direction decision, the level, frame and belt clamps, the MV-order
  tie-break and the fractional-search enable are this project's.
- The belt (doc/belt.rst) slides within a group of four MB rows and the center is clamped to
  constant limits, where the paper's belt spans the frame width and pulls back the vertical
  component only (Section VI.A); MB reordering, frame interleaving and reference compression are
  not in this release.

Summary of constants
====================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - name
     - value
   * - subsampled pixel
     - ``sum(4x4) >> 6``, 6 bits
   * - coarse cost
     - ``SAT((SAD6 << 6) + MVC)``
   * - MV cost
     - ``(LAMBDA[QP] * (len_se(mvd.x) + len_se(mvd.y)) + 8) >> 4``, against PMV of the 16x16
       partition
   * - tie-break key
     - cost, ``|mvd.x| + |mvd.y|``, mv.y, mv.x (then window index in refinement)
   * - center
     - ``(PMV + 8) >> 4`` grid units, clamps level, frame, belt
   * - coarse windows
     - P ``|u| + 2|v| <= SX``; B ``|u| <= SXB, |v| <= SYB``
   * - coarse results
     - two per list
   * - refinement candidates
     - P three (predictor dropped when a duplicate), B four
   * - refinement window, region
     - +/-3 x +/-2; 28 x 26 at (C.x - 6, C.y - 5)
   * - partition types to fractional search
     - two
   * - fractional candidates
     - 12 (5 transformed) per partition and list
   * - LPT-DCT
     - rows C0..C3 of the 8x8 integer transform, ``(+4) >> 3`` after each stage
   * - quarter coefficients
     - ``(FA + FB) >> 1``
   * - bi-prediction
     - ``(plane0 + plane1 + 1) >> 1``, direction ties L0, L1, Bi
