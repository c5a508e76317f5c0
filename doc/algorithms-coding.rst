.. _algorithms-coding:

======================================================
Coding algorithms: intra, mode decision, TQ, CAVLC, RC
======================================================

This chapter fixes every encoder decision between the end of fractional search and the byte
stream: intra prediction and its decisions, skip and direct candidates, the final mode decision,
transform and quantization, the I_PCM fallback, per-row QP and rate control, the exact stream
syntax, deblocking and motion compensation. The C++ reference model (dv/model) and the RTL are
written from this text independently and must agree bit for bit: every choice the encoder makes is
defined here with integer arithmetic and an explicit tie-break.

Companion chapters:

- doc/algorithms-me.rst: coarse, refinement and fractional search, the search-center and MC
  reachability clamps, the MV cost, the lambda table and the partition types that reach mode
  decision ("mode filtering").
- doc/formats.rst: descriptor, row staging slot, bitstream ring and colocated-data layouts.
- doc/interfaces.rst: the records passed between units.

"The standard" is ITU-T Rec. H.264, *Advanced video coding for generic audiovisual services*.
Where the standard fixes a process, this chapter cites the clause and states only the project's
inputs and choices; it does not restate the standard's tables.

.. contents::
   :local:
   :depth: 2

Conventions
===========

- All arithmetic is on integers. ``>>`` is an arithmetic right shift (floor toward minus
  infinity for negative values), ``<<`` a left shift. ``Abs``, ``Min``, ``Max``, ``Clip3(lo, hi,
  x)``, ``Clip1(x) = Clip3(0, 255, x)`` and ``Sign(x)`` (minus one, zero or one) are as in the
  standard, clause 5.7.
- No divide or modulo on data except by a power of two. ``QP/6`` and ``QP%6`` are read from two
  52-entry constant tables ``QP_DIV6[q] = floor(q / 6)`` and ``QP_MOD6[q] = q - 6 floor(q / 6)``.
- ``len_ue(k)`` is the length in bits of the Exp-Golomb code of codeNum k (clause 9.1):
  ``2 * floor(log2(k + 1)) + 1``, computed as a leading-one position, never a logarithm.
  ``len_se(v) = len_ue(v > 0 ? 2v - 1 : -2v)`` (clause 9.1.1).
- Costs are unsigned FV_COST_W = 20 bits. Every sum of costs saturates at 2^20 - 1; a saturated
  cost compares like any other value (ties then fall to the fixed evaluation order).
- Luma sample positions (x, y) inside a macroblock run 0..15; 4x4 luma blocks are numbered by the
  standard's luma4x4BlkIdx (clause 6.4.3), chroma 4x4 blocks by chroma4x4BlkIdx 0..3 in raster
  order of the 8x8 chroma block::

      luma4x4BlkIdx          chroma4x4BlkIdx (Cb and Cr each)
      +----+----+----+----+  +----+----+
      |  0 |  1 |  4 |  5 |  |  0 |  1 |
      +----+----+----+----+  +----+----+
      |  2 |  3 |  6 |  7 |  |  2 |  3 |
      +----+----+----+----+  +----+----+
      |  8 |  9 | 12 | 13 |
      +----+----+----+----+
      | 10 | 11 | 14 | 15 |
      +----+----+----+----+

- QP in this chapter is always the luma QP of the MB row being coded (QP_row, see
  `Per-row QP and the mb_qp_delta carrier`_); QPc is the chroma QP derived from it.
- "Source" samples are the current MB's luma and chroma as delivered by source fetch, including its
  edge replication beyond the frame's visible size (the coded picture is always a whole number of
  MBs; samples beyond the visible size are coded like any others and removed by frame cropping).

Macroblock order, neighbors and availability
============================================

Coding order
------------

The pipeline codes MBs in the group wavefront order of the architecture (section 4): a group is
four MB rows; in column step t = 0, 1, 2, ... rows r = 0..3 of the group code MB x = t - 2r when
0 <= x < PicWidthInMbs. The sensor-node configuration codes the rows of a group one after another
(raster order). Groups follow top to bottom. The byte stream is always in raster order (the NAL
packer joins the rows).

While all four rows are active in the steps concerned, MB (x, r) (coded in step t = x + 2r) sits
at position 4t + r plus a constant in the group's coding order, so its neighbors are this many
positions earlier (near the row ends, where fewer rows are active, the distances are smaller but the
neighbors are still earlier; in the sensor-node order A is 1 and B PicWidthInMbs positions
earlier)::

                 x-1           x            x+1
             +------------+------------+------------+
     row r-1 | D  step t-3| B  step t-2| C  step t-1|     D: 13 earlier   B: 9 earlier
             | 13 earlier |  9 earlier |  5 earlier |     C:  5 earlier   A: 4 earlier
             +------------+------------+------------+
     row r   | A  step t-1| cur step t |
             |  4 earlier |            |
             +------------+------------+

Every MB of the previous group precedes every MB of the current group. Therefore in both orders
every neighbor A, B, C and D of an MB precedes it in coding order, and every process of the
standard that reads neighbor data (intra prediction, Intra4x4PredMode prediction, motion vector
prediction, P_Skip and direct derivation, nC, deblocking) gets the same inputs as a raster-order
decoder. The encoder uses, for a neighbor, its *final* values: final mb_type after the I_PCM
fallback, final motion data, final TotalCoeff counts and unfiltered reconstructed samples (I_PCM:
the PCM samples). A unit that would read a neighbor value not yet final waits (scoreboard); it
never uses a provisional value.

Availability
------------

Availability is exactly the standard's (clause 6.4.8, 6.4.11, 6.4.12): a neighbor MB is available
if and only if it lies inside the picture and in the same slice. Slices are whole MB rows, so:

- the left neighbor A is unavailable only at x = 0;
- B is unavailable in the first MB row of every slice; C also at x = PicWidthInMbs - 1; D also at
  x = 0;
- constrained_intra_pred_flag is 0: inter MBs (including P_Skip and B_Skip) are available for intra
  prediction.

Inside an MB, blocks and partitions not yet decoded are unavailable as the standard defines
(clause 6.4.11.4, 6.4.11.7). For Intra4x4 this makes the top-right samples unavailable for
luma4x4BlkIdx 3, 7, 11, 13 and 15; for block 5 they come from MB C.

Costs
=====

SATD
----

For a 4x4 block of differences ``d[y][x] = source - prediction`` (signed, 9 bits)::

    t = H d H^T        H = | 1  1  1  1 |
                           | 1  1 -1 -1 |
                           | 1 -1 -1  1 |
                           | 1 -1  1 -1 |

    SATD4 = (sum over i, j of Abs(t[i][j]) + 1) >> 1

SATD of a larger area is the sum of the SATD4 of its 4x4 blocks on the 4x4 grid of the MB
(SATD8 for an 8x8 quadrant, SATD16 for the MB). SATD16 is at most 522,240 and fits the cost width.
The order of the Hadamard rows does not change the sum; any butterfly order gives the same value.

Rate term
---------

Every cost in this chapter is ``J = D + LR(QP, R)`` with D a luma SATD and R a bit count.
``LR(QP, R)`` is the cost of R bits at QP exactly as doc/algorithms-me.rst turns a bit count into a
cost for the MV cost (its lambda table, indexed as that document indexes it, and its fixed-point
rounding, if any). A motion-vector bit in motion search and a mode bit here therefore weigh the
same, and intra and inter costs share one scale. LR is applied to each bit count named below as a
whole (not bit by bit), and the sum with D saturates.

Distortion of chroma is not part of any MB-type cost; chroma enters only the chroma intra mode
decision and the skip test.

Intra prediction
================

Sample prediction is the standard's: Intra_4x4 clause 8.3.1.2 (nine modes), Intra_16x16 clause
8.3.3 (four modes), chroma clause 8.3.4 (four modes). Neighbor samples are the unfiltered
reconstruction (clause 8.3.1.2: samples prior to deblocking). Mode numbers are the standard's:

.. list-table:: Intra modes and the neighbors each needs
   :header-rows: 1
   :widths: 14 10 30 46

   * - block
     - mode
     - name
     - allowed only when available
   * - Intra4x4
     - 0
     - Vertical
     - top
   * - Intra4x4
     - 1
     - Horizontal
     - left
   * - Intra4x4
     - 2
     - DC
     - always (clause 8.3.1.2.3 selects the variant)
   * - Intra4x4
     - 3
     - Diagonal_Down_Left
     - top (top-right replaced by p[3, -1] when unavailable, clause 8.3.1.2)
   * - Intra4x4
     - 4, 5, 6
     - Diagonal_Down_Right, Vertical_Right, Horizontal_Down
     - top, left and top-left
   * - Intra4x4
     - 7
     - Vertical_Left
     - top (top-right replaced as for mode 3)
   * - Intra4x4
     - 8
     - Horizontal_Up
     - left
   * - Intra16x16
     - 0, 1, 2, 3
     - Vertical, Horizontal, DC, Plane
     - 0: top; 1: left; 2: always; 3: top, left and top-left
   * - chroma
     - 0, 1, 2, 3
     - DC, Horizontal, Vertical, Plane
     - 0: always; 1: left; 2: top; 3: top, left and top-left

A mode whose required samples are not available is not evaluated. DC is always allowed, so every
decision below has at least one candidate.

Intra16x16 decision
-------------------

For each allowed mode m in the order 0, 1, 2, 3: ``D16(m) = SATD16(source - pred16(m))``.
The chosen mode m16 is the one with the lowest D16; on equal D16 the lower mode number.
The MB-type cost is::

    J_I16 = D16(m16) + LR(QP, len_ue(mbt_I16(m16)))

where ``mbt_I16(m)`` is the mb_type value of Intra16x16 mode m with CodedBlockPatternLuma 0 and
CodedBlockPatternChroma 0 in the current slice type: 1 + m (I slice), 6 + m (P slice), 24 + m
(B slice) (Tables 7-11, 7-13, 7-14).

Intra4x4 decision: the serial loop
----------------------------------

The blocks are decided in luma4x4BlkIdx order 0..15. Block n is predicted from reconstructed
samples: those of neighbor MBs and those of blocks 0..n-1 of this MB *as reconstructed with their
chosen modes*. For each block:

1. predIntra4x4PredMode is derived as in clause 8.3.1.1 from the left and top 4x4 blocks
   (dcPredModePredictedFlag when either neighbor MB is unavailable; a neighbor MB that is not
   Intra4x4, including I_PCM, Intra16x16, P_Skip and every inter MB, contributes mode 2; blocks of
   this MB contribute their chosen modes).
2. For each allowed mode m in the order 0..8::

       J4(m) = SATD4(source - pred4(m)) + LR(QP, (m == predIntra4x4PredMode) ? 1 : 4)

   The chosen mode is the lowest J4; on equal J4 the lower mode number.
3. The block's residual with the chosen mode is transformed, quantized (intra rounding, QP_row),
   dequantized, inverse transformed and reconstructed exactly as in
   `Transform and quantization`_. Its reconstructed samples are forwarded to the prediction of the
   following blocks. The levels are the ones coded if the MB ends Intra4x4; the reconstruction
   stage reproduces them identically.

The MB-type cost is::

    J_I4 = sum over the 16 blocks of J4(chosen mode) + LR(QP, len_ue(mbt_I4))

with mbt_I4 = 0 (I slice), 5 (P slice), 23 (B slice). Coding of the modes:
prev_intra4x4_pred_mode_flag = 1 when the chosen mode equals the predicted mode, otherwise 0 and
rem_intra4x4_pred_mode = (mode < predicted) ? mode : mode - 1 (clause 8.3.1.1).

Chroma intra decision
---------------------

Computed once per MB that evaluates intra, and used when it ends intra (Intra4x4 and Intra16x16
alike). For each allowed mode m in the order 0, 1, 2, 3::

    Jc(m) = SATD of Cb (four 4x4 blocks) + SATD of Cr (four 4x4 blocks) + LR(QP, len_ue(m))

with pred from clause 8.3.4 on each 8x8 chroma block. The lowest Jc wins; ties go to the lower
mode number. Jc is not added to J_I16 or J_I4.

Inter, skip and direct candidates
=================================

Motion search (doc/algorithms-me.rst) delivers, for every partition type that passes its mode
filtering, the final motion of every partition: in P slices one L0 MV per partition; in B slices
the prediction direction (Pred_L0, Pred_L1 or BiPred) and the MVs of the used lists. Every
delivered MV is inside the MC-reachable range of doc/algorithms-me.rst. Reference indices are
always 0 (one reference per list). Mode decision does not change any delivered MV.

The luma prediction of a candidate is the exact motion-compensated prediction of
`Motion compensation`_ (not the approximation used inside fractional search); its distortion is
SATD over the partition areas.

Motion vector predictors
------------------------

The MVP of every partition and sub-macroblock partition is the standard's (clause 8.4.1.3, with
8.4.1.3.1 median, the directional rules for 16x8 and 8x16, and neighbor motion data from clause
8.4.1.3.2: an unavailable neighbor, or one inside this MB not yet decoded, is replaced as the
standard says; an intra neighbor, including I_PCM, gives refIdx -1 and MV 0). Partitions of a
candidate are processed in mbPartIdx order, and the MVP of a later partition uses the candidate's
own MVs of the earlier partitions. In B slices the MVP of each list uses that list's neighbor data.
``mvd = mv - mvp`` per component.

P candidates
------------

.. list-table:: P-slice inter candidates
   :header-rows: 1
   :widths: 22 12 66

   * - type
     - mb_type
     - rate R
   * - P_L0_16x16
     - 0
     - len_ue(0) + len_se of the two mvd components
   * - P_L0_L0_16x8
     - 1
     - len_ue(1) + len_se of the mvd components of both partitions
   * - P_L0_L0_8x16
     - 2
     - len_ue(2) + len_se of the mvd components of both partitions
   * - P_8x8
     - 3
     - len_ue(3) + 4 x len_ue(0) (sub_mb_type P_L0_8x8 for all four) + len_se of the eight mvd
       components

``J = SATD16(source - pred) + LR(QP, R)`` for each delivered type. P_8x8ref0 and sub-8x8
sub-macroblock partitions are never used. ref_idx_l0 is not coded (num_ref_idx_l0_active_minus1 is
0), so it adds no bits.

P_Skip
------

The P_Skip motion vector is the standard's (clause 8.4.1.1): MV 0 when MB A or MB B is unavailable,
or when A or B has refIdxL0 0 and MV (0, 0); otherwise the 16x16 MVP. P_Skip is a candidate only
when that MV lies inside the MC-reachable range of doc/algorithms-me.rst.

Skip test. With the skip MV, form the exact luma and chroma predictions, and quantize the residual
of all 16 luma 4x4 blocks (all 16 positions, inter rounding) and of both chroma components (AC of
the eight blocks and the two 2x2 DC blocks, inter rounding, QPc) as in
`Transform and quantization`_. The skip test passes when every level is zero. When it passes, the
MB is P_Skip and no other candidate is considered (see `Final mode decision`_).

B candidates (B slices)
-----------------------

Direct motion: spatial direct (direct_spatial_mv_pred_flag 1, clause 8.4.1.2.2) with
direct_8x8_inference_flag 1, the colocated picture RefPicList1[0] and its colocated motion read as
doc/formats.rst lays out (an intra colocated MB gives no motion, so colZeroFlag is 0 for it). The
derivation gives refIdxL0, refIdxL1 (each 0 or -1, both 0 with zero MVs when both neighbors give
-1) and the MVs per 8x8 quadrant. Direct motion is usable only when every MV it uses lies inside
the MC-reachable range; otherwise B_Skip, B_Direct_16x16 and B_Direct_8x8 are not candidates.

.. list-table:: B-slice inter candidates
   :header-rows: 1
   :widths: 24 18 58

   * - type
     - mb_type (Table 7-14)
     - rate R
   * - B_Direct_16x16
     - 0
     - len_ue(0)
   * - B_X_16x16 (X = L0, L1, Bi)
     - 1, 2, 3
     - len_ue(mb_type) + len_se of the mvd components of the lists used
   * - B_X_Y_16x8
     - 4 to 20 (even), by the two directions
     - len_ue(mb_type) + len_se of all mvd components
   * - B_X_Y_8x16
     - 5 to 21 (odd), by the two directions
     - len_ue(mb_type) + len_se of all mvd components
   * - B_8x8
     - 22
     - len_ue(22) + per quadrant as below

The prediction of a Bi partition is the default weighted average of `Motion compensation`_.

B_8x8 is built quadrant by quadrant in mbPartIdx order 0..3. For quadrant q the two choices are
B_Direct_8x8 (sub_mb_type 0, its direct motion) and the delivered 8x8 motion of the B_8x8 type
(sub_mb_type 1, 2 or 3 for L0, L1, Bi)::

    Jq(direct) = SATD8(source - pred_direct) + LR(QP, len_ue(0))
    Jq(search) = SATD8(source - pred_search) + LR(QP, len_ue(sub_mb_type) + len_se of its mvds)

The MVPs of quadrant q use the final motion of quadrants 0..q-1 (direct quadrants count with their
direct MVs, as the standard's neighbor derivation does). The lower Jq wins; ties go to direct.
When direct motion is not usable only the search choice exists. Then::

    J_B8x8 = sum of the four Jq + LR(QP, len_ue(22))

B_Skip: direct motion usable and the skip test (as for P_Skip, with the direct prediction) passes.

I_PCM
-----

I_PCM is never chosen by cost. It is the fallback of `The I_PCM bound`_.

Final mode decision
===================

Per MB, with all costs on the scale of `Costs`_:

1. **Skip.** P slice: if P_Skip is a candidate and its skip test passes, the MB is P_Skip. B slice:
   if direct motion is usable and its skip test passes, the MB is B_Skip. I slice: no skip.
2. **Cost comparison.** Otherwise the candidates are evaluated in this fixed order, each present
   only if it is a candidate (delivered by motion search, usable, or allowed by the slice type);
   the first candidate sets the best, and a later candidate replaces it only when its J is
   *strictly* lower:

   - I slice: I16x16, I4x4.
   - P slice: P_L0_16x16, P_L0_L0_16x8, P_L0_L0_8x16, P_8x8, I16x16, I4x4.
   - B slice: B_Direct_16x16, the delivered 16x16, 16x8 and 8x16 types in that order, B_8x8, I16x16,
     I4x4.

   On equal cost the earlier type wins: larger partitions before smaller, inter before intra,
   Intra16x16 before Intra4x4.
3. The winner goes to reconstruction with its motion (or intra modes and chroma mode), its
   per-partition MVPs and mvds as computed above.
4. The reconstruction stage may still change it: a row's carrier converts a skip or zero-cbp type
   (`Per-row QP and the mb_qp_delta carrier`_), and the bit bound may replace it by I_PCM
   (`The I_PCM bound`_).

Chroma intra mode: chosen by `Chroma intra decision`_ for the winning intra type.

Transform and quantization
==========================

Forward transform
-----------------

Residual ``X = source - prediction`` per 4x4 block (luma and chroma). The forward core transform::

    W = Cf X Cf^T      Cf = | 1  1  1  1 |
                            | 2  1 -1 -2 |
                            | 1 -1 -1  1 |
                            | 1 -2  2 -1 |

computed exactly in integers (no scaling, no rounding). Luma DC (Intra16x16 only): the 16 DC terms
W[0][0] form a 4x4 matrix ``WD[i][j]`` indexed by the block's spatial position (row i = y/4,
column j = x/4; the same assignment as clause 8.5.2), and::

    YD = (H WD H) >> 1          (H of `SATD`_; the shift is on each final element, floor)

Chroma DC: the DC terms of chroma4x4BlkIdx 0..3 of one component form ``c = [[W0, W1], [W2, W3]]``::

    YC = H2 c H2      H2 = | 1  1 |        (no shift)
                           | 1 -1 |

Quantization
------------

Constants (``q6 = QP_DIV6[qP]``, ``r6 = QP_MOD6[qP]``, qP = QP for luma, QPc for chroma)::

    qbits = 15 + q6

    MF[r6][class]   class a: (i, j) both even   b: both odd   c: otherwise
        r6 :     0      1      2      3      4      5
        a  : 13107  11916  10082   9362   8192   7282
        b  :  5243   4660   4194   3647   3355   2893
        c  :  8066   7490   6554   5825   5243   4559

    F_INTRA[q6] = floor(2^(15 + q6) / 3)      F_INTER[q6] = floor(2^(15 + q6) / 6)
        q6      :     0      1      2      3       4       5       6        7        8
        F_INTRA : 10922  21845  43690  87381  174762  349525  699050  1398101  2796202
        F_INTER :  5461  10922  21845  43690   87381  174762  349525   699050  1398101

f = F_INTRA[q6] for intra MBs (Intra4x4, Intra16x16) and F_INTER[q6] for inter MBs (every P and B
type, skip tests included). The tables are constants: no division is computed.

.. list-table:: Quantizers
   :header-rows: 1
   :widths: 30 70

   * - coefficients
     - level
   * - 4x4 luma of Intra4x4 and inter MBs (16 positions); AC positions of Intra16x16 luma and of
       chroma (15 positions)
     - ``Sign(W) * ((Abs(W) * MF[r6][class(i, j)] + f) >> qbits)``
   * - Intra16x16 luma DC (YD)
     - ``Sign(YD) * ((Abs(YD) * MF[r6][a] + 2 f) >> (qbits + 1))``
   * - chroma DC (YC), QPc
     - ``Sign(YC) * ((Abs(YC) * MF[r6][a] + 2 f) >> (qbits + 1))``

Sign handling: the magnitude is quantized and the sign of the input restored; an input of zero
gives zero. Magnitudes: Abs(W) <= 9,180 (14 bits), Abs(YD) <= 32,640 (15 bits), Abs(YC) <=
16,320 (14 bits); MF < 2^14; product plus rounding term fits 30 bits unsigned.

Level clamp (the only thresholding). Main profile limits level_prefix to 15 (clause 9.2.2.1), which
bounds the codable magnitude at 2063 for the least favorable suffixLength (a level coded with
suffixLength 1, or the first level with suffixLength 0 after three trailing ones, has levelCode at
most 4125). Every level, after quantization, is clamped::

    level = Sign(level) * Min(Abs(level), 2063)

The clamp applies to all blocks (and only matters at very low QP). Reconstruction uses the clamped
levels. No other coefficient elimination or thresholding is done: a single +-1 coefficient is coded
like any other.

Dequantization, inverse transform, reconstruction
-------------------------------------------------

Exactly the standard's, with flat scaling (Main profile, no scaling matrices: weightScale 16,
LevelScale4x4 = 16 x normAdjust4x4 of clause 8.5.9, the table ``v`` below):

- 4x4 residual blocks: scaling clause 8.5.12.1, transform clause 8.5.12.2, ``(h + 32) >> 6``. For
  flat scaling the scaling equals ``d = (c * v[r6][class]) << q6`` for every qP.
- Intra16x16 DC: clause 8.5.10 (inverse Hadamard, then the scaling with qP = QP_row), the results
  placed as the DC of each block by spatial position.
- chroma DC: clause 8.5.11 (2x2 transform, ``dcC = ((f * LevelScale(QPc % 6, 0, 0)) << (QPc / 6))
  >> 5``).
- Reconstruction: ``Clip1(pred + r)`` (clause 8.5.14). The reconstructed frame holds these samples
  before deblocking for intra prediction; the deblocked samples go to memory.

::

    v[r6] (normAdjust4x4, clause 8.5.9), classes as for MF
        r6 :  0   1   2   3   4   5
        a  : 10  11  13  14  16  18
        b  : 16  18  20  23  25  29
        c  : 13  14  16  18  20  23

Chroma QP
---------

``qPI = Clip3(0, 51, QP + chroma_qp_index_offset)`` and ``QPc`` from Table 8-15 of clause 8.5.8
(QPc = qPI below 30, then 29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38,
39, 39, 39, 39 for qPI = 30..51), stored as a 52-entry constant table. chroma_qp_index_offset is
the channel register (also written in the PPS).

Scan, coded_block_pattern and total_coeff
-----------------------------------------

- Scan: frame zig-zag (clause 8.5.6, Table 8-13). Intra16x16 AC and chroma AC blocks code scan
  positions 1..15 (15 coefficients), the others 0..15; Intra16x16 DC codes the 16 YD levels in
  zig-zag order of the YD matrix; chroma DC codes c0..c3 in raster order of the 2x2 matrix.
- CodedBlockPatternLuma bit b (8x8 quadrant b = 0..3, blocks 4b..4b+3): 1 when any level of those
  four blocks is nonzero. For Intra16x16 only AC levels count and the value is 0 or 15 (15 when any
  AC level of the MB is nonzero); the DC block is always coded.
- CodedBlockPatternChroma: 2 when any chroma AC level is nonzero, else 1 when any chroma DC level
  is nonzero, else 0.
- coded_block_pattern = CodedBlockPatternLuma + 16 x CodedBlockPatternChroma (except for the
  carrier rule below, which may set CodedBlockPatternChroma to 1 with zero DC).
- total_coeff of a 4x4 block (kept for nC of later MBs and for deblocking): the number of nonzero
  levels of the block as coded (Intra16x16: of its AC block, the DC excluded); 0 for a block in an
  8x8 quadrant whose CodedBlockPatternLuma bit is 0, for chroma AC blocks when
  CodedBlockPatternChroma is below 2, and for all blocks of P_Skip and B_Skip MBs; 16 for every
  block of an I_PCM MB (clause 9.2.1).

Per-row QP and the mb_qp_delta carrier
======================================

QP_row
------

Rate control gives one QP per MB row (`Rate control`_). Every MB of the row is quantized, decided
(LR, skip tests, Intra4x4 loop) and dequantized with QP_row. The slice QP is QP_row of the slice's
first row: ``slice_qp_delta = QP_row(first row) - 26``. All MBs of a slice's first row code
mb_qp_delta = 0 where the syntax element is present.

The carrier
-----------

In a slice of more than one row, every row after the first has a *carrier*: the first MB of the row
in raster order that is not I_PCM. The carrier must contain mb_qp_delta; its value is set when the
rows are joined (below). When the carrier's decided type would not contain mb_qp_delta it is coded
as the equivalent type, which changes no reconstructed sample:

.. list-table:: Carrier conversions
   :header-rows: 1
   :widths: 34 66

   * - decided type
     - coded as
   * - P_Skip
     - P_L0_16x16 with the skip MV (mvd = skip MV - 16x16 MVP), coded_block_pattern 16
   * - B_Skip
     - B_Direct_16x16, coded_block_pattern 16
   * - any other type (Intra4x4 or inter, B_Direct_16x16 included) whose coded_block_pattern is 0
     - the same type with coded_block_pattern 16
   * - Intra16x16
     - unchanged (Intra16x16 always contains mb_qp_delta)

With coded_block_pattern 16 both chroma DC blocks are coded with TotalCoeff 0 (coeff_token with
nC = -1) and no AC block is coded; total_coeff stays 0 for every block. The conversion happens in
the reconstruction stage, before the bit bound, so the bound counts the converted MB.

If the carrier candidate becomes I_PCM (bit bound), it is not the carrier: the carrier is the next
MB of the row that is not I_PCM. If every MB of the row is I_PCM the row has no carrier.

Who writes mb_qp_delta, and its value
-------------------------------------

The NAL packer writes the carrier's mb_qp_delta, as the architecture (section 4) says. It is the
only unit that can: the value depends on the QP in force at the end of the previous row in raster
order, and in the wavefront the previous row's last MB (and its I_PCM decisions) is coded long
after the carrier. The CAVLC coder leaves a marked insertion point in the row staging
(`Row staging and joining`_); the packer tracks the decoder's QP while it joins:

::

    at the slice header:        QPcur = QP_row(first row)
    for each later row r:       if row r has a carrier:
                                    write se(QP_row(r) - QPcur) at its insertion point
                                    QPcur = QP_row(r)
                                (no carrier: nothing, QPcur unchanged)

Every other MB that contains mb_qp_delta codes 0 (written by the CAVLC coder). Rate control keeps
every row QP of a slice within 12 of the slice QP, so ``QP_row(r) - QPcur`` lies in [-24, +24],
inside the standard's [-26, +25], and its se(v) code has at most 11 bits.

Resulting QP of every MB (decoder equals encoder):

- a non-I_PCM MB of row r: QPY = QP_row(r). In the first row it equals the slice QP; in a later
  row every non-I_PCM MB is the carrier or follows it.
- an I_PCM MB: QPY = the QPY of the previous MB in decoding order (mb_qp_delta inferred 0, clause
  7.4.5). Its own samples use no QP; deblocking uses qPp = 0 for it (clause 8.7.2); QP prediction
  of the following MBs is what the packer tracks in QPcur.

The I_PCM bound
===============

The macroblock_layer of every MB must not exceed 128 + RawMbBits = 128 + 3072 = 3,200 bits (Annex
A, clause A.3.1, for Main profile). Before committing an MB (after any carrier conversion) the
reconstruction stage computes this bound of its macroblock_layer size:

::

    BITS = len_ue(mb_type)
         + sub_mb_type bits (len_ue each)                         P_8x8, B_8x8
         + prediction bits: 16 x (1 or 4) + len_ue(intra_chroma_pred_mode)   Intra4x4
                            len_ue(intra_chroma_pred_mode)                   Intra16x16
                            len_se of every mvd component                    inter
         + len_ue(codeNum of coded_block_pattern, Table 9-4)      not Intra16x16
         + QPD                                                    when mb_qp_delta is present
         + sum over coded residual blocks of BLK

    QPD = 11 for the row's carrier, 1 otherwise (se(0))

    BLK (one residual_block_cavlc, clause 7.3.5.3.2 / 9.2):
         CT   coeff_token length: chroma DC: exact (nC = -1);
              other blocks: CTmax(TotalCoeff, TrailingOnes) = the longest of the four
              columns 0<=nC<2, 2<=nC<4, 4<=nC<8, 8<=nC of Table 9-5 for that pair
       + TrailingOnes                                             sign flags
       + exact level_prefix + level_suffix lengths (clause 9.2.2, suffixLength adaptation)
       + exact total_zeros length (Tables 9-7, 9-8, 9-9a) when TotalCoeff < maxNumCoeff
       + exact run_before lengths (Table 9-10)

mb_skip_run is not part of macroblock_layer and is not counted. Everything but coeff_token is
exact, since it depends only on the MB's own data; coeff_token is
bounded over nC so that the bound needs no neighbor counts. A block whose 8x8 (or chroma) cbp bit
is 0 is not coded and adds nothing; a coded block with TotalCoeff 0 adds CT only.

If ``BITS > 3200`` the MB becomes I_PCM. I_PCM always fits: mb_type (at most 11 bits for 48 in B
slices), at most 7 alignment bits and 3,072 sample bits.

An I_PCM MB writes mb_type (25 in I, 30 in P, 48 in B slices), pcm_alignment_zero_bit until
byte-aligned (inserted by the packer, `Row staging and joining`_), then the 256 luma samples in
raster order, the 64 Cb and the 64 Cr samples in raster order (clause 7.3.5), each u(8): the source
samples of the MB. Its effects, all by the standard's rules:

- reconstruction = the PCM samples (clause 8.3.5); neighbors predict from them;
- intra MB: neighbors see refIdx -1 and MV 0 for motion prediction; contributes mode 2 to
  Intra4x4PredMode prediction; colocated data marks it intra;
- total_coeff 16 for every luma and chroma block (nC of neighbors);
- deblocking: intra (bS 4 at MB edges, 3 inside), qPp = 0 (chroma: QPc of QPY 0);
- QP: as above; it is never a carrier;
- rate control counts its bits like any MB.

Rate control
============

State, registers and units
--------------------------

Per channel (fields of the rate-control registers; doc/registers.rst gives offsets and access):

.. list-table:: Rate-control inputs
   :header-rows: 1
   :widths: 24 12 64

   * - field (register)
     - width
     - meaning
   * - RC_MODE (CH_RC_MODE)
     - 2
     - 0 fixed QP, 1 CBR, 2 VBR; a write of 3 is refused with PSLVERR (doc/registers.rst), so
       the mode is never 3
   * - RC_QP_I, RC_QP_P, RC_QP_B (CH_RC_QP)
     - 6 each
     - nominal QP per frame type: the fixed QP, and the QP at zero buffer deviation
   * - RC_QP_MIN, RC_QP_MAX (CH_RC_QP_LIMIT)
     - 6 each
     - clamp (CBR, VBR); software keeps MIN <= MAX <= 51
   * - RC_DQP_ROW (CH_RC_QP_LIMIT)
     - 4
     - largest QP change from one row to the next in a frame (0..12)
   * - RC_TGT_MB_I, RC_TGT_MB_P, RC_TGT_MB_B (CH_RC_TGT_MB_I, _P, _B)
     - 24 each
     - target bits per MB by frame type, unsigned, in 1/16 bit
   * - RC_GAIN (CH_RC_GAIN)
     - 24
     - QP change per buffer deviation, unsigned, in 2^-32 QP per 1/16 bit

Software computes the targets without the hardware dividing anything: for a bit rate R (bit/s), a
frame rate F (frame/s), N MBs per frame and GOP weights (for example w_I = 4, w_P = 2, w_B = 1 over
a GOP of n_I, n_P, n_B frames)::

    RC_TGT_MB_X = round(16 * R * (n_I + n_P + n_B) * w_X / (F * N * (n_I w_I + n_P w_P + n_B w_B)))
    RC_GAIN     = round(2^28 * 6 / B)       (six QP steps when the deviation reaches B bits,
                                             B = one to two frames of bits is typical)

The registers are sampled at each frame's first MB dispatch and hold for that frame.

State per channel. This is the channel's rate state: VBUF, N_DONE, N_DISP, QP_PREV, QP_SLICE and
FIRST are the RC_* fields of the context record (doc/formats.rst, context RAM, the same widths);
SIZE_Q is held by rc per channel beside them. Preemption happens at a
group boundary, which is a slice boundary, and saves nothing beyond it: the state stays in place,
the sizes of the preempted channel's MBs still in flight keep arriving into its SIZE_Q and are
counted by the rule below, and the resumed channel continues exactly as if it had not been
preempted (its QPs depend on coding order only):

.. list-table:: Rate-control state
   :header-rows: 1
   :widths: 22 12 66

   * - state
     - width
     - meaning
   * - VBUF
     - 36, signed
     - virtual-buffer deviation, in 1/16 bit: sum over counted MBs of (16 x bits - target)
   * - N_DONE
     - 16
     - MBs counted into VBUF since the last reset, modulo 2^16
   * - N_DISP
     - 16
     - coding-order index, since the last reset, of the next MB to dispatch, modulo 2^16
   * - SIZE_Q
     - K x 12
     - sizes returned by CAVLC but not yet counted (at most K entries)
   * - QP_PREV
     - 6
     - QP of the previous row of the current frame
   * - QP_SLICE
     - 6
     - QP of the current slice's first row
   * - FIRST
     - 1
     - the next row is the first of its frame

MB size and counting
--------------------

The coded size of an MB is the number of bits of its macroblock_layer as the CAVLC coder writes it:
0 for P_Skip and B_Skip; without a carrier's mb_qp_delta and without pcm_alignment_zero_bits (both
written by the packer); I_PCM: mb_type bits + 3072. Slice headers and mb_skip_run are not counted
(software leaves room for them in the targets). Sizes reach rate control in coding order (at most
3,200, 12 bits).

Counting an MB of frame type X (its own frame's type)::

    VBUF = SAT36(VBUF + 16 * size - RC_TGT_MB_X)
    if RC_MODE == VBR and VBUF < 0:  VBUF = 0        (savings are not banked: VBR caps the rate)

In fixed-QP mode nothing is counted and VBUF holds.

The row QP and the K rule
-------------------------

K = 32. The QP of a row is computed when the row's first MB (coding-order index G since the last
reset) is dispatched, from VBUF after counting exactly the MBs with index 0..G-K and no later one
(when G < K, from the reset value). This is the definition; the implementation follows from it:

- dispatch of G waits until the size of MB G-K has returned and been counted;
- a returned size of MB i is counted only once the QP of every row whose first MB index G
  satisfies G <= i + K - 1 has been computed; until then it waits in SIZE_Q. Sizes are counted in
  index order. SIZE_Q never holds more than K - 1 sizes (they belong to MBs dispatched after
  G_next - K, where G_next is the next row start to be dispatched), and the rule cannot deadlock
  (a held size waits only for row starts whose own wait is on an earlier size).

K is at least the pipeline depth, so the wait is only a safeguard: between dispatch and the size's
return an MB passes the four-MB source queue and stages 2 to 7, each a ping-pong pair (4 + 2 x 6 =
16 MBs), plus the CAVLC output FIFO (at most 8 MBs) and the size path (2): 26 < 32. The QP is a
function of coding order alone, never of timing, so the model reproduces it exactly.

Computation (first MB of a row of frame type X)::

    fixed:  QP_row = Min(RC_QP_X, 51)
    CBR, VBR:
        dq     = Clip3(-51, 51, (VBUF * RC_GAIN) >> 32)      60-bit signed product, floor
        qp     = Clip3(RC_QP_MIN, RC_QP_MAX, RC_QP_X + dq)
        if not FIRST:
            qp = Clip3(QP_PREV - RC_DQP_ROW, QP_PREV + RC_DQP_ROW, qp)
        if the row is not the first row of its slice:
            qp = Clip3(QP_SLICE - 12, QP_SLICE + 12, qp)
        QP_row = qp
    then: QP_PREV = QP_row; FIRST = 0; if first row of a slice: QP_SLICE = QP_row

Each later clamp interval contains QP_PREV, which satisfies the earlier ones, so the result always
lies in [RC_QP_MIN, RC_QP_MAX] and within 12 of the slice QP. In one-row slices every row is the
first of its slice and QP_row is the slice QP. At a frame's first MB FIRST is set to 1 (set before
its first row's QP).

Reset (IDR)
-----------

The rate state is reset at IDR frames only; a non-IDR I frame continues the channel's state
like a P frame (with its own RC_QP_I and RC_TGT_I). At the dispatch of an IDR frame's first MB:
VBUF = 0, N_DONE = 0,
N_DISP = 0, SIZE_Q emptied, FIRST = 1. Sizes that later return from MBs of earlier frames are
discarded (they carry the older frame tag). The first rows of the IDR frame therefore get RC_QP_I
clamped to [RC_QP_MIN, RC_QP_MAX] (the initial QP). An aborted channel restarts with an IDR frame
and so with a reset.

Bitstream
=========

Byte stream and NAL units
-------------------------

Annex B (clause B.1): every NAL unit is preceded by the four bytes 00 00 00 01 (zero_byte and
start_code_prefix_one_3bytes). No access unit delimiter, SEI, VUI or filler. Per frame, in order:
SPS and PPS (before every IDR frame and when the descriptor requests them), then the frame's slices
in increasing first_mb_in_slice.

.. list-table:: NAL unit headers (forbidden_zero_bit 0, clause 7.3.1)
   :header-rows: 1
   :widths: 30 18 18 34

   * - NAL unit
     - nal_ref_idc
     - nal_unit_type
     - header byte
   * - SPS
     - 3
     - 7
     - 0x67
   * - PPS
     - 3
     - 8
     - 0x68
   * - IDR slice (I)
     - 3
     - 5
     - 0x65
   * - non-IDR I slice
     - 2
     - 1
     - 0x41
   * - P slice
     - 2
     - 1
     - 0x41
   * - B slice (non-reference)
     - 0
     - 1
     - 0x01

Bits are written most significant first. Descriptors u(n), ue(v), se(v), me(v) are those of clause
7.2.

Emulation prevention (clause 7.4.1)
-----------------------------------

Applied by the packer to every NAL unit's bytes after the start code (header byte and RBSP), as one
continuous byte sequence, independent of where the bytes fall in the ring (the state carries
across the ring wrap)::

    Z = 0                                   at the first byte after each start code
    for each byte b of the NAL unit:
        if Z == 2 and b <= 0x03:  emit 0x03; Z = 0
        emit b
        Z = (b == 0x00) ? Z + 1 : 0

Every RBSP here ends with rbsp_stop_one_bit, so the last byte is nonzero and no 0x03 is appended at
the end. Start codes are written unchanged.

Sequence parameter set (clause 7.3.2.1.1)
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 44 12 44

   * - syntax element
     - descriptor
     - value
   * - profile_idc
     - u(8)
     - 77
   * - constraint_set0_flag .. constraint_set5_flag
     - 6 x u(1)
     - 0, 1, 0, 0, 0, 0
   * - reserved_zero_2bits
     - u(2)
     - 0 (so the byte after profile_idc is 0x40)
   * - level_idc
     - u(8)
     - the channel's level register
   * - seq_parameter_set_id
     - ue(v)
     - 0
   * - log2_max_frame_num_minus4
     - ue(v)
     - 4
   * - pic_order_cnt_type
     - ue(v)
     - 0
   * - log2_max_pic_order_cnt_lsb_minus4
     - ue(v)
     - 4
   * - max_num_ref_frames
     - ue(v)
     - 2: a B frame's list 0 and list 1 hold the past and the future reference frame, so the
       decoded picture buffer keeps two reference frames; P frames still refer to the most
       recent one only (num_ref_idx_l0_active_minus1 0)
   * - gaps_in_frame_num_value_allowed_flag
     - u(1)
     - 0
   * - pic_width_in_mbs_minus1
     - ue(v)
     - ceil(width / 16) - 1
   * - pic_height_in_map_units_minus1
     - ue(v)
     - ceil(height / 16) - 1
   * - frame_mbs_only_flag
     - u(1)
     - 1
   * - direct_8x8_inference_flag
     - u(1)
     - 1
   * - frame_cropping_flag
     - u(1)
     - 1 when width or height is not a multiple of 16, else 0
   * - frame_crop_left_offset, frame_crop_right_offset, frame_crop_top_offset,
       frame_crop_bottom_offset
     - 4 x ue(v)
     - present when frame_cropping_flag is 1: 0, (16 ceil(width/16) - width) >> 1, 0,
       (16 ceil(height/16) - height) >> 1 (CropUnitX = CropUnitY = 2)
   * - vui_parameters_present_flag
     - u(1)
     - 0
   * - rbsp_trailing_bits
     -
     - stop bit 1, zero bits to the byte boundary

width and height are the frame's visible size; both are even (the 2-sample crop unit of 4:2:0).
Profile 77 has no chroma_format_idc and no scaling lists in the SPS.

Picture parameter set (clause 7.3.2.2)
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 12 38

   * - syntax element
     - descriptor
     - value
   * - pic_parameter_set_id
     - ue(v)
     - 0
   * - seq_parameter_set_id
     - ue(v)
     - 0
   * - entropy_coding_mode_flag
     - u(1)
     - 0
   * - bottom_field_pic_order_in_frame_present_flag
     - u(1)
     - 0
   * - num_slice_groups_minus1
     - ue(v)
     - 0
   * - num_ref_idx_l0_default_active_minus1
     - ue(v)
     - 0
   * - num_ref_idx_l1_default_active_minus1
     - ue(v)
     - 0
   * - weighted_pred_flag
     - u(1)
     - 0
   * - weighted_bipred_idc
     - u(2)
     - 0
   * - pic_init_qp_minus26
     - se(v)
     - 0
   * - pic_init_qs_minus26
     - se(v)
     - 0
   * - chroma_qp_index_offset
     - se(v)
     - the channel's register (-12..12, default 0)
   * - deblocking_filter_control_present_flag
     - u(1)
     - 1
   * - constrained_intra_pred_flag
     - u(1)
     - 0
   * - redundant_pic_cnt_present_flag
     - u(1)
     - 0
   * - rbsp_trailing_bits
     -
     - (no transform_8x8_mode_flag or later fields)

Slice header (clause 7.3.3)
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 10 18 36

   * - syntax element
     - descriptor
     - present
     - value
   * - first_mb_in_slice
     - ue(v)
     - always
     - (first row of the slice) x PicWidthInMbs
   * - slice_type
     - ue(v)
     - always
     - 7 (I), 5 (P), 6 (B)
   * - pic_parameter_set_id
     - ue(v)
     - always
     - 0
   * - frame_num
     - u(8)
     - always
     - 0 at IDR; a per-channel counter incremented after each reference frame (I, P), modulo 256;
       a B frame uses the current counter
   * - idr_pic_id
     - ue(v)
     - IDR
     - from the descriptor
   * - pic_order_cnt_lsb
     - u(8)
     - always
     - descriptor POC modulo 256
   * - direct_spatial_mv_pred_flag
     - u(1)
     - B
     - 1
   * - num_ref_idx_active_override_flag
     - u(1)
     - P, B
     - 0
   * - ref_pic_list_modification_flag_l0
     - u(1)
     - P, B
     - 0
   * - ref_pic_list_modification_flag_l1
     - u(1)
     - B
     - 0
   * - no_output_of_prior_pics_flag, long_term_reference_flag
     - u(1), u(1)
     - IDR
     - 0, 0
   * - adaptive_ref_pic_marking_mode_flag
     - u(1)
     - non-IDR I and P (nal_ref_idc 2)
     - 0
   * - slice_qp_delta
     - se(v)
     - always
     - QP_row(first row) - 26
   * - disable_deblocking_filter_idc
     - ue(v)
     - always
     - 0, 1 or 2 from the descriptor
   * - slice_alpha_c0_offset_div2, slice_beta_offset_div2
     - se(v), se(v)
     - idc != 1
     - from the descriptor (-6..6)

Nothing else is present: no field_pic_flag (frame_mbs_only_flag 1), no delta_pic_order_cnt_bottom,
redundant_pic_cnt, pred_weight_table, cabac_init_idc or slice_group_change_cycle. B slices have
nal_ref_idc 0 and therefore no dec_ref_pic_marking. All slices of a frame use the same
deblocking fields.

Slice data (clause 7.3.4)
-------------------------

I slices: macroblock_layer for every MB in raster order, then rbsp_slice_trailing_bits.

P and B slices: before every non-skipped MB one mb_skip_run ue(v) gives the number of skipped MBs
since the previous non-skipped MB of the slice (0 when none); after the slice's last non-skipped
MB, if skipped MBs follow, one final mb_skip_run gives their count and the slice data ends. No
mb_skip_run follows a slice whose last MB is not skipped. A skip run never crosses a slice boundary
and always crosses row ends inside a multi-row slice (`Row staging and joining`_).

rbsp_slice_trailing_bits = rbsp_trailing_bits: rbsp_stop_one_bit 1, then zero bits to the byte
boundary (no cabac_zero_word).

Macroblock layer (clause 7.3.5)
-------------------------------

::

    mb_type                                   ue(v)
    I_PCM:    pcm_alignment_zero_bit ...      f(1) until byte-aligned
              pcm_sample_luma[256]            u(8)  raster
              pcm_sample_chroma[128]          u(8)  Cb raster 8x8, then Cr
    P_8x8, B_8x8:
              sub_mb_type[4]                  ue(v)  quadrants 0..3
              mvd_l0 of each quadrant using L0        se(v) x, then y
              mvd_l1 of each quadrant using L1        se(v) x, then y
    other:    Intra4x4:   16 x (prev_intra4x4_pred_mode_flag u(1),
                                [rem_intra4x4_pred_mode u(3)]), intra_chroma_pred_mode ue(v)
              Intra16x16: intra_chroma_pred_mode ue(v)
              inter (not B_Direct_16x16):
                          mvd_l0 of every partition using L0, then mvd_l1 of every partition
                          using L1, partitions in mbPartIdx order, x then y, se(v)
    not Intra16x16:  coded_block_pattern      me(v)
    if CodedBlockPatternLuma > 0 or CodedBlockPatternChroma > 0 or Intra16x16:
              mb_qp_delta                     se(v)
              residual()

No ref_idx_l0 or ref_idx_l1 is present (one active reference per list) and no
transform_size_8x8_flag (Main profile). mb_type values: Table 7-11 (I slices: I_NxN 0,
Intra16x16 ``1 + mode + 4 x CodedBlockPatternChroma + 12 x (CodedBlockPatternLuma == 15)``, I_PCM
25), Table 7-13 (P slices: 0..3 as listed above; intra types 5 + the I value), Table 7-14 (B
slices: 0..22; intra types 23 + the I value). sub_mb_type: Table 7-17 (P_L0_8x8 = 0), Table 7-18
(B_Direct_8x8 0, B_L0_8x8 1, B_L1_8x8 2, B_Bi_8x8 3). coded_block_pattern codeNum: Table 9-4
(clause 9.1.2, ChromaArrayType 1), the Intra_4x4 column for Intra4x4 MBs and the Inter column for
every inter MB.

residual() (clause 7.3.5.3), ChromaArrayType 1: Intra16x16DCLevel (Intra16x16 only); then for each
8x8 quadrant with its CodedBlockPatternLuma bit set, its four 4x4 blocks in luma4x4BlkIdx order
(Intra16x16ACLevel, 15 coefficients, or LumaLevel4x4, 16); then if CodedBlockPatternChroma is not
0 the Cb DC block and the Cr DC block (4 coefficients each); then if it is 2 the four Cb AC blocks
and the four Cr AC blocks (15 each).

residual_block_cavlc (clause 7.3.5.3.2, 9.2)
--------------------------------------------

Coding of one block is fully determined by its levels and nC; the encoder makes no choice:

- TotalCoeff = number of nonzero levels; TrailingOnes = number of consecutive levels of magnitude
  1 counted from the last nonzero level in scan order backward, at most 3, stopping at the first
  magnitude other than 1.
- nC (clause 9.2.1): chroma DC nC = -1; otherwise from the left (A) and upper (B) 4x4 blocks of
  the same component, with availability as in `Availability`_ (outside the picture or in another
  slice: unavailable); nN is the neighbor block's total_coeff (0 for P_Skip, B_Skip and blocks of
  an uncoded quadrant, 16 for I_PCM); both available: ``(nA + nB + 1) >> 1``; one: that one;
  none: 0. Intra16x16DCLevel uses the neighbors of block 0. Blocks inside the MB are used as the
  standard's neighbor derivation gives them (clause 6.4.11.4, 6.4.11.5 for chroma).
- coeff_token: Table 9-5, column by nC (0 <= nC < 2, 2 <= nC < 4, 4 <= nC < 8, 8 <= nC, -1).
- trailing_ones_sign_flag: 1 for negative, in reverse scan order.
- levels (clause 9.2.2) in reverse scan order: suffixLength starts at 1 when TotalCoeff > 10 and
  TrailingOnes < 3, else 0; the first non-trailing-one level is coded with its magnitude reduced by
  one when TrailingOnes < 3 (levelCode minus 2); level_prefix and level_suffix from levelCode with
  the escapes of suffixLength 0 (level_prefix 14 with a 4-bit suffix, 15 with a 12-bit suffix) and
  level_prefix at most 15; suffixLength becomes 1 after the first level when it was 0, and
  increments when the magnitude exceeds 3 << (suffixLength - 1), up to 6. The clamp of
  `Quantization`_ guarantees level_prefix <= 15.
- total_zeros (Tables 9-7, 9-8; chroma DC 9-9a) when TotalCoeff < maxNumCoeff.
- run_before (Table 9-10) for each coefficient but the last while zeros remain.

Row staging and joining
=======================

The CAVLC coder writes each MB row into its row staging slot (layout: doc/formats.rst) and the
packer joins the rows of a slice in raster order. The coder does not know the bit position at which
its row will start, the QP in force before it, nor the skip count at its start, so it writes no
mb_skip_run at the row start or end, no carrier mb_qp_delta and no pcm_alignment_zero_bit. A row
record therefore carries:

- LEAD: the number of skipped MBs before the row's first non-skipped MB (the row width when all are
  skipped; 0 in I slices);
- TRAIL: the number of skipped MBs after the row's last non-skipped MB;
- ALL_SKIP: no non-skipped MB in the row;
- QP_ROW and HAS_CARRIER;
- the row's bits from the first non-skipped MB's mb_type to the end of the last non-skipped MB,
  with the mb_skip_runs between non-skipped MBs inside the row already coded, split into segments;
  each segment ends with one action: *insert the carrier's mb_qp_delta* (the position of the
  carrier's mb_qp_delta: after its coded_block_pattern; Intra16x16: after its
  intra_chroma_pred_mode), *byte-align* (right after an I_PCM mb_type;
  the next segment starts with the 384 PCM bytes) or *end of row*.

The slot of doc/formats.rst (row staging slots) holds these items: LEAD_SKIP and TRAIL_SKIP (LEAD
and TRAIL; ALL_SKIP is LEAD_SKIP = MB_COUNT), ROW_QP, CARRIER (HAS_CARRIER), the body (the row's
bits) and the segment ends as body bit offsets: QPD_POS for the mb_qp_delta insertion and the
PCM_POS table (PCM_COUNT entries, increasing) for the byte-align points; the end of row is BITS.
All these offsets are distinct. The row-done record of doc/interfaces.rst carries the same values
(QPDP, PCMN).

The packer, per slice::

    write the slice header (slice_qp_delta = QP_ROW(first row) - 26)
    S = 0; QPcur = QP_ROW(first row)
    for each row in raster order:
        if ALL_SKIP:  S = S + LEAD
        else:
            if P or B slice:  write ue(S + LEAD)
            for each segment: copy its bits; then
                insert mb_qp_delta:  write se(QP_ROW - QPcur); QPcur = QP_ROW
                byte-align:          write 0 bits to the next byte boundary of the RBSP
            S = TRAIL
    if P or B slice and S > 0:  write ue(S)
    write rbsp_slice_trailing_bits

Example, a P slice of three rows, eight MBs wide (s: skipped MB, n: non-skipped MB, p: I_PCM
mb_type, pcm: its 384 sample bytes, c: the carrier up to its coded_block_pattern, r: the carrier's
residual, ``|`` a segment end)::

    row 0:  s s n s n n s s   LEAD 2 TRAIL 2   n ue(1) n ue(0) n |end
    row 1:  p c s s n s s s   LEAD 0 TRAIL 3   p |align pcm ue(0) c |qpd r ue(2) n |end
    row 2:  c s s s s s s s   LEAD 0 TRAIL 7   c |qpd r |end

    slice data:  ue(2) n ue(1) n ue(0) n
                 ue(2) p [zero bits] pcm ue(0) c se(d1) r ue(2) n
                 ue(3) c se(d2) r
                 ue(7) rbsp_slice_trailing_bits

The RBSP starts after the one-byte NAL header, so byte alignment in the RBSP equals alignment in the
NAL unit before emulation prevention. In a multi-row slice every row after the first starts with its
carrier or an I_PCM MB, so its LEAD is 0 and the skip run written before it is the previous row's
trailing run (merged across the row end), and an all-skipped row can only be a slice's first row.

Deblocking
==========

The standard's process (clause 8.7), with these inputs and choices:

- Result: equal to the standard's MB-by-MB process in increasing MB address. The wavefront order
  gives the same result, because each MB's filtering needs only its left, top and top-right
  neighbors filtered before it (the top-right MB's left-edge filtering modifies the top MB's right
  columns), and all three precede it in coding order.
- Per MB: luma vertical edges left to right (x = 0, 4, 8, 12), then luma horizontal edges top to
  bottom (y = 0, 4, 8, 12); chroma (Cb and Cr alike) vertical edges x = 0, 4, then horizontal edges
  y = 0, 4 (transform_size_8x8_flag 0: every 4x4 edge is filtered).
- filterLeftMbEdgeFlag = 0 when x = 0 or disable_deblocking_filter_idc = 1; otherwise 1 (slices are
  whole rows, so the left MB is always in the same slice). filterTopMbEdgeFlag = 0 when the MB is
  in the picture's top row, when idc = 1, or when idc = 2 and the MB is in the first row of its
  slice; otherwise 1 (with idc 0 the top edges of a slice's first row are filtered against the
  slice above). filterInternalEdgesFlag = 0 only when idc = 1.
- bS (clause 8.7.2.1; frame MBs only, so mixedModeEdgeFlag is 0 and no field rules apply): 4 on an
  MB edge with an intra MB (including I_PCM) on either side; 3 on an internal edge of an intra MB;
  2 when either 4x4 luma block has total_coeff > 0 (for chroma edges the bS of the corresponding
  luma edge is used); 1 when the two blocks use different reference pictures or a different number
  of MVs, or, for the same pictures, an MV component differs by 4 or more in quarter luma samples
  (vertical as well as horizontal), with the standard's pairing rules for two MVs per block; else 0.
  Mixed edges in this project: P_Skip and B_Skip MBs are inter with their derived motion; a
  converted carrier MB has total_coeff 0 in every luma block; an L0-only block beside an L1-only
  block uses different pictures (bS 1); the colocated picture is irrelevant to bS.
- qPp, qPq: the QPY of each MB (`Who writes mb_qp_delta, and its value`_), 0 for an I_PCM MB;
  chroma uses the QPc of each side's QPY with chroma_qp_index_offset (clause 8.7.2.2, 8.5.8).
- filterOffsetA = slice_alpha_c0_offset_div2 << 1, filterOffsetB = slice_beta_offset_div2 << 1 from
  the descriptor; alpha', beta' from Table 8-16 and tC0' from Table 8-17 (clause 8.7.2.2); bS < 4
  filter clause 8.7.2.3, bS 4 filter clause 8.7.2.4.
- Intra prediction of later MBs reads the unfiltered samples; the filtered samples are the
  reference and the written reconstruction.

Motion compensation
===================

- Luma (clause 8.4.2.2.1): quarter-sample MVs; half samples by the 6-tap filter (1, -5, 20, 20, -5,
  1) with ``Clip1((b1 + 16) >> 5)`` and the centre sample ``Clip1((j1 + 512) >> 10)``; quarter
  samples by ``(a + b + 1) >> 1`` of the two samples the standard names.
- Chroma (clause 8.4.2.2.2): chroma MV = luma MV in eighth chroma samples (clause 8.4.1.4, frame
  pictures); ``((8 - xF)(8 - yF) A + xF (8 - yF) B + (8 - xF) yF C + xF yF D + 32) >> 6``.
- Reference padding: integer sample coordinates are clamped to the coded picture,
  ``Clip3(0, 16 PicWidthInMbs - 1, x)`` and ``Clip3(0, 16 PicHeightInMbs - 1, y)`` for luma,
  ``8 PicWidthInMbs - 1`` and ``8 PicHeightInMbs - 1`` for chroma: the MB-aligned picture, not
  the cropped one. The belt's boundary padding and the chroma fetch's padding produce exactly these
  samples.
- Bi-prediction (B): default weighted prediction (weighted_bipred_idc 0, clause 8.4.2.3.1),
  ``(predL0 + predL1 + 1) >> 1`` per sample, luma and chroma.
- The prediction used for the mode decision costs, the skip tests and the reconstruction are the
  same samples.

Summary of constants
====================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constant
     - value
   * - coefficient level clamp
     - 2063
   * - macroblock_layer limit
     - 3,200 bits (128 + RawMbBits, RawMbBits = 3,072)
   * - carrier mb_qp_delta bound in the bit bound
     - 11 bits
   * - rate-control lag K
     - 32 MBs in coding order
   * - slice QP window
     - slice QP +- 12
   * - VBUF
     - 36-bit signed, 1/16 bit, saturating
   * - cost width
     - 20 bits, saturating
