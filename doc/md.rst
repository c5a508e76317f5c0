Intra prediction and mode decision (md)
=======================================

This page is the microarchitecture of rtl/md (modules ``fv_md_*``): stage 5 of the MB
pipeline. For every MB it evaluates P_Skip or B direct, the inter partition types delivered by
fractional search with exact motion-compensated luma prediction and exact MV predictors,
Intra16x16, the serial Intra4x4 loop with reconstructed-edge forwarding, and the chroma intra
mode; it makes the final mode decision, writes the MB's ME-final motion back to nbr and hands
the MB to reconstruction. Every decision is defined by doc/algorithms-coding.rst (Costs, Intra
prediction, Intra16x16 decision, Intra4x4 decision, Chroma intra decision, Inter, skip and
direct candidates, Final mode decision) and doc/algorithms-me.rst (Lambda table and rate
function, MC-reachable range); the interfaces are those of doc/interfaces.rst (Fractional to
mode decision, Neighbor context interface, Neighbor scoreboard, Belt read ports, Mode decision
to reconstruction, Stage handoff, Frame-parameter table lookup). This page fixes how the unit
computes them, its buffers, its internal interfaces and its cycle schedule. Clause numbers are
those of the H.264 standard (ITU-T Recommendation H.264, "Advanced video coding for generic
audiovisual services").

.. contents::
   :local:
   :depth: 1

Structure
---------

md is two sub-stages in series, each holding one MB:

- **F (candidates)**: takes the MB from fme, copies its source, sends the context query after
  the coding-final scoreboard wait (for the next MB already while F holds the current one,
  `Context look-ahead and chroma reads`_), derives the P_Skip or direct motion and its MC
  reachability, sends the chroma reads of that motion at the context response, reads the belt
  and interpolates the exact luma prediction of every inter candidate, runs the skip test
  (luma and chroma), computes SATD costs of the inter candidates,
  Intra16x16 and the chroma intra modes, queries the exact MV predictors and keeps the best
  candidate other than Intra4x4 in the fixed evaluation order.
- **L (Intra4x4 loop and decision)**: runs the serial Intra4x4 loop with ``fv_tq_blk4`` of
  rtl/tq, compares J_I4 with F's best, writes the md to tq buffer half and the FV_MDR header,
  and sends the ME-final write-back.

F of MB p + 1 runs while L of MB p runs. The split is what makes the budget: the Intra4x4 loop
alone takes 188 cycles (`L: Intra4x4 loop`_) and depends only on the context response, so it
cannot share a 200-cycle slot with the inter prediction work of the same MB, which also waits
for the context response (the skip and direct MVs and the MV predictors come from it). L
therefore starts an MB's loop when F starts the MB (the context is then present), not when F
has finished it: the loop and F's candidate work of the same MB run side by side, and L
decides when both are done. This matters most where the context of an MB waits for the
previous MB: in the rows-in-turn order of the sensor-node configuration (doc/architecture.rst)
the left neighbour is the previous MB in coding order, so its coding-final write-back, and with
it the context, comes only after md's header of that MB; the time per MB there is the chain
context response, loop, decision, header, reconstruction's coding-final write-back, scoreboard,
context query and response, and md keeps its own part of it to the loop plus a few cycles
(`Cycle budget`_).

::

   fme_md_hdr/wr/rw --> fv_md_fin: [FMB RAM 2x32] [FMR RAM 2x16], source copy,
                              |    context wait, query, capture
                              v
                     +--------------------------------------------------+
                     | F: fv_md_f (control)                             |
   nbr cq/cr <-----> |   fv_md_fin   entry, copy, context               |
                     |   fv_md_fmot  slot motion; fv_md_reach MC test   |
                     |   fv_md_fjob  prediction jobs of the 3 slots     |
   md_rfc_brd <----> |   fv_md_brarb + 4 x fv_md_breg (two per list)    |
                     |   4 x fv_md_interp  luma quarter-pel, 1 row/cycle|
                     |   fv_md_pst   prediction store, bi average       |
   md_mc_crd  <----> |   fv_md_crq   chroma reads at the context        |
                     |     response, fv_md_cmc, chroma store (2 MBs)    |
                     |   fv_md_intra Intra16x16 and chroma decisions:   |
                     |     fv_md_i16p, 2 x fv_md_cip (fv_md_plane),     |
                     |     4 x fv_md_satd4, 5 x fv_md_lr                |
   nbr mq/mr <-----> |   fv_md_fcost fv_md_satd, fv_md_skip, fv_md_mvp, |
                     |     fv_md_rate, fv_md_lr, fv_md_dec              |
                     +--------------------------------------------------+
                              | loop start, result FIFO (2 entries), FLB RAM 2x48
                              v
                     +--------------------------------------------------+
                     | L: fv_md_l (control)                             |
                     |   fv_md_i4loop: fv_md_i4pred, 9 x fv_md_satd4,   |
                     |                 fv_md_i4cmp, fv_tq_blk4          |
                     |   J_I4 < BJ   final comparison                   |
                     |   fv_md_out   md_tq writes, FV_MDR, FV_NWM       |
                     +--------------------------------------------------+
                              |                     |
                  md_tq_wr/hdr/rel            md_nbr_wm

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Module
     - Latency
     - Function
   * - ``fv_md``
     - see `Cycle budget`_
     - unit top: fme to md buffers, F, the F to L transfers and buffer, L, frame-parameter table
       lookups, the ports of doc/interfaces.rst
   * - ``fv_md_lr``
     - 1
     - LR(QP, R) = (LAMBDA[QP] R + 8) >> 4 (``fv_ime_lambda`` table), saturated to the cost
       width; one product stage
   * - ``fv_md_satd4``
     - 4
     - SATD4 of one 4x4 block of source and prediction: difference and row Hadamard; column
       Hadamard; absolute values and a 16-to-4 partial sum; final sum, ``+ 1 >> 1``
   * - ``fv_md_i4pred``
     - 0
     - the nine Intra4x4 predictions of one block from its 13 neighbor samples and their
       availability, and the allowed-mode mask (combinational; the loop registers them)
   * - ``fv_md_i4cmp``
     - 2
     - J4(m) = SATD4 + LR(1 or 4) with the mask; pairwise compares (stage 1), one-hot winner,
       prediction and residual selection for ``fv_tq_blk4`` (stage 2)
   * - ``fv_md_i4loop``
     - 188 per MB (with no wait for the context in cycle 5), one MB every 181 cycles
     - the serial Intra4x4 loop: block schedule, neighbor line registers with reconstructed-edge
       forwarding, predIntra4x4PredMode, nine ``fv_md_satd4``, ``fv_md_i4cmp``,
       ``fv_tq_blk4``, J_I4 accumulation, coded modes I4C, chosen prediction strips
   * - ``fv_md_fin``
     - 26 (copy), context 4 after the wait
     - F entry: the FMB and FMR RAMs, header, copy of the 24 source words into F's source
       registers and the FLB half, the nine FMR entries, fme release, scoreboard wait, context
       query and response capture, for the MB in F or, once its context is in, for the header
       fme offers next (two context registers)
   * - ``fv_md_mvp``
     - query 1 after the job; result 1 after the response (plain), B_8x8 6 per quadrant
     - F: MVP query sequencer (one query per delivered type, four for B_8x8, one for P_Skip)
       with the B_8x8 quadrant decisions and J_B8x8; `MVP sequencer as built`_
   * - ``fv_md_rate``
     - 5
     - F: mvd of every coded partition and list, len_se and len_ue sums (mb_type by Table 7-13
       or 7-14, sub_mb_type), bits per partition, R, LR(QP, R) and J = SATD + LR
   * - ``fv_md_reach``
     - 2
     - F: MC-reachable test of the eight MVs of a derived candidate (P_Skip or direct)
   * - ``fv_md_breg``
     - BRD_LAT + NX NY + 1 to the first row
     - F: belt block reads of the prediction jobs of one interpolator, its two region buffers
       and the window-row stream (one 21-sample row a cycle)
   * - ``fv_md_interp``
     - 6 after window row r + 5
     - F: quarter-pel luma interpolation (clause 8.4.2.2.1) of one block of one list, one output
       row of up to 16 samples a cycle from a stream of 21-sample window rows; two instances
       per list
   * - ``fv_md_cmc``
     - 2 after area row r + 1
     - F: chroma prediction of one list for the skip test (clause 8.4.2.2.2), one row of eight
       Cb and eight Cr samples a cycle from the 9x9 areas
   * - ``fv_md_skip``
     - 34
     - F: skip test: one block a cycle (16 luma, 8 chroma) through a residual register,
       ``fv_tq_fwd4`` and ``fv_tq_quant`` (inter rounding; AC mode for chroma), the chroma DC
       through ``fv_tq_had2`` and a second ``fv_tq_quant`` (DC mode); OR of all levels
   * - ``fv_md_plane``
     - 4
     - plane-prediction constants b, c and 16 (p[-1, N-1] + p[N-1, -1]) + 16 for N = 16
       (Intra16x16) or 8 (chroma): weighted differences, two partial-sum stages, K H + 32 >> 6
   * - ``fv_md_i16p``
     - ready 5 after prep, then 1
     - F: Intra16x16 prediction generator (four modes), one 16x4 strip a cycle; DC in two
       stages; plane lane terms b (x - 7) and A16 + c (y - 7) registered after the constants
   * - ``fv_md_cip``
     - ready 5 after prep, then 1
     - F: chroma prediction generator of one component (four modes), the 8x8 block in a cycle;
       the four DC values of clause 8.3.4.1 to 8.3.4.3
   * - ``fv_md_intra``
     - 63
     - F: Intra16x16 and chroma intra decisions on a fixed schedule (F: candidates, Intra
       costs) with its own four ``fv_md_satd4``; J_I16, m16, the chroma mode, and the 24
       prediction words of the chosen modes for the FLB
   * - ``fv_md_satd``
     - 10
     - F: SATD of one inter candidate: four ``fv_md_satd4``, one 8x8 quadrant a cycle; SATD8
       of the quadrants and the sums of every partition type (16x16, 16x8, 8x16)
   * - ``fv_md_f``
     - one MB at a time, `F as built`_
     - F control: entry (``fv_md_fin``), MB start, frame-table fields, slot-0 reachability,
       the FLB write port and the FLB half count, the loop start, F's best as an FV_MDR record,
       the push to L
   * - ``fv_md_fmot``
     - 0
     - F: motion of the three slots (PT, PD and MV per partition, REF and MV per quadrant),
       slot 0's reachability request, merged direct lists (combinational)
   * - ``fv_md_fjob``
     - jobs the cycle after the start
     - F: prediction-job sequencer (slots 0, 1, 2, partitions in order, one job per used list
       to that list's ``fv_md_breg``) and per-slot row counts (slot complete)
   * - ``fv_md_brarb``
     - 1
     - F: the block-read port shared by the two ``fv_md_breg``: round-robin choice into an
       output register, owner FIFO steering the in-order responses
   * - ``fv_md_pst``
     - 1
     - F: prediction store: luma of the three slots, bi-prediction average on the write with a
       flag per row half
   * - ``fv_md_crq``
     - first request 1 after the start; a row 2 after beat r + 1
     - F: chroma reads of slot 0 of each MB at its context response (at most four requests, the
       distinct MVs per list), ``fv_md_cmc`` fed from the beats as they arrive, the chroma
       prediction store of two MBs (the MB in F and the next), released by F's push
   * - ``fv_md_cla``
     - start 5 after the context response
     - F: chroma look-ahead: at every context response, that MB's slot-0 motion (its own
       ``fv_md_fmot``), MC reachability (its own ``fv_md_reach``) and the start of
       ``fv_md_crq`` when slot 0 is usable
   * - ``fv_md_fcost``
     - 2 after the last cost
     - F: SATD order, skip test, MVP job order, rates of the plain slots, J(direct) and the
       decision without Intra4x4 (``fv_md_satd``, ``fv_md_skip``, ``fv_md_mvp``,
       ``fv_md_rate``, ``fv_md_lr``, ``fv_md_dec``)
   * - ``fv_md_l``
     - loop start to decision 189 (no context wait)
     - L: the loop-start port and the result FIFO (``fv_fifo_sync``, two entries), two
       decision slots,
       ``fv_md_i4loop``, the comparison J_I4 < BJ, the final FV_MDR and FV_NWM records,
       ``fv_md_out``; `L sub-stage as built`_
   * - ``fv_md_dec``
     - 2
     - F: the decision among skip, B_Direct_16x16, the two delivered types (ordered by
       partition type), Intra16x16 and, when present, Intra4x4 in the fixed order, a later
       candidate winning only when strictly lower: pairwise compares (stage 1), one-hot winner
       (stage 2); F uses it without Intra4x4 for its best
   * - ``fv_md_out``
     - 1 word a cycle; header 1 after a decision with nothing left to copy (inter, skip, an
       intra MB copied early), up to 27 after a full prediction copy
     - L: md to tq writes (source, prediction groups, early copies of intra-certain MBs), the
       FV_MDR header, the FV_NWM write-back, the Intra4x4 prediction buffer I4B; `L sub-stage
       as built`_

Build state of this page: see `Status`_.

Ports of fv_md
--------------

Parameters: the 24 configuration parameters of every unit (NUM_CH, MAX_WIDTH, MAX_HEIGHT,
P_SR_X, P_SR_Y, B_SR_X, B_SR_Y, IME_CAND, RFC_BANKS, BELT_BYTES, P_BELT_ROWS, P_BELT_COLS,
B_BELT_ROWS, B_BELT_COLS, GROUP_ROWS, GROUP_SKEW, ROWS_IN_TURN, AXI_DATA_W, AXI_ADDR_W,
AXI_ID_W, MAX_RD_OUT, MAX_WR_OUT, FRAMES_IN_FLIGHT, FME_EN), mapped to the CFG_* names of
``fv_cfg_derived.vh``. The unit has no block-read latency parameter: its block reads work
with any response latency (the budget below assumes BRD_LAT = 7, doc/refc.rst, read
pipeline), with at most 16 reads outstanding (``fv_md_brarb``). Every signal is in the core
clock domain.

.. list-table::
   :header-rows: 1
   :widths: 32 22 8 38

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - core clock, asynchronous active-low reset
   * - ``sch_ftab``, ``sch_ftab_vld``
     - FV_TAG_N x FV_FTB_W, FV_TAG_N
     - in
     - frame-parameter table; md reads CQPO (chroma QP offset) of the MB's tag
   * - ``fme_md_wr_en/half/addr/data``
     - 1, 1, FV_FMB_AW, FV_BUF_W
     - in
     - source words into the FMB RAM (FV_SRCW layout)
   * - ``fme_md_rw_en/half/addr/data``
     - 1, 1, FV_FMR_AW, FV_FMR_W
     - in
     - result entries into the FMR RAM (entry pidx)
   * - ``fme_md_hdr_valid/ready/data``
     - 1, 1, FV_FMH_W
     - in, out, in
     - header (MBH, LUSE, TYP[2], PMV[l])
   * - ``fme_md_rel``
     - 1
     - out
     - release of the oldest fme half
   * - ``nbr_sb_cf_nxt``
     - FV_TAG_N x (FV_POS_W + 1)
     - in
     - coding-final scoreboard
   * - ``md_nbr_cq_*``, ``md_nbr_cr_*``
     - FV_MBH_W, FV_NCR_W
     - out, in
     - context query and response
   * - ``md_nbr_mq_*``, ``md_nbr_mr_*``
     - FV_NMQ_W, FV_NMR_W
     - out, in
     - MVP query and response
   * - ``md_nbr_wm_valid/ready/data``
     - 1, 1, FV_NWM_W
     - out, in, out
     - ME-final write-back
   * - ``md_rfc_brd_valid/ready/data``, ``md_rfc_brd_rvalid/rdata``
     - 1, 1, FV_BRQ_W, 1, FV_BRD_W
     - out, in, out, in, in
     - belt block reads
   * - ``md_mc_crd_valid/ready/data``, ``md_mc_crd_rvalid/rdata``
     - 1, 1, MD_CRQ_W, 1, MD_CRD_W
     - out, in, out, in, in
     - chroma reference reads of the skip test (F: candidates, Chroma reference for the skip test;
       proposed addition to doc/interfaces.rst)
   * - ``md_tq_wr_en/half/addr/data``
     - 1, 1, FV_MDB_AW, FV_BUF_W
     - out
     - md to tq buffer (FV_MDB map)
   * - ``md_tq_hdr_valid/ready/data``
     - 1, 1, FV_MDR_W
     - out, in, out
     - header
   * - ``md_tq_rel``
     - 1
     - in
     - release of md's oldest written half

All output valids and data are driven from registers; every ready md drives depends only on
md's registers.

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Buffer
     - Realization
     - Contents
   * - FMB (fme to md pixels)
     - ``fv_ram_1r1w`` 64 x 128, half = address bit 5 (word 32 h + a)
     - source words 0..23 (FV_SRCW), written by fme
   * - FMR (fme to md results)
     - ``fv_ram_1r1w`` 32 x FV_FMR_W, word 16 h + pidx
     - FV_FMR entries 0..8, written by fme
   * - F source registers
     - 24 x 128 flip-flops, enable per word
     - the MB's source for every SATD of F and the skip test (read 64 samples a cycle)
   * - region buffers (per ``fv_md_breg``)
     - 2 regions x 24 rows x 192 bits, flip-flops in 8-sample chunks (a block response writes
       the chunks it covers in one cycle; a window row is read in one cycle)
     - the partition cover of a prediction job's window (at most 24 x 24 samples, `F:
       candidates`_, Belt reads); two, so that the reads of the next job overlap the streaming
       of the current one. 9 Kbit per instance, four instances
       (two per list): the largest flip-flop array of the unit; each row is a register of its
       own, so that synthesis keeps no memory array (the flow refuses arrays above 4,096 bits)
   * - prediction store (``fv_md_pst``)
     - 16 x 128 flip-flops per candidate slot, three slots (skip or direct, type 0, type 1); one
       average flag per slot, row and 8-sample half
     - luma prediction of each inter candidate (rows 0..15), bi-prediction averaged
   * - chroma store (``fv_md_crq``)
     - 2 entries x 8 x 128 flip-flops (1 Kbit each, one register per row half), one average
       flag per entry, row and 4-sample half; per entry the request count and rows written
     - slot 0's chroma prediction (words 16..23 in FV_SRCW layout) of the MB in F and of the
       next MB, bi-prediction averaged
   * - context registers (``fv_md_fin``)
     - 2 x FV_NCR_W flip-flops
     - the context response of the MB in F and of the header fme offers next
   * - F to L result
     - two-entry register FIFO of MD_FLR_W bits
     - `F to L handoff`_ (the loop start has no buffer: L takes it in the cycle it is offered)
   * - FLB (F to L pixels)
     - ``fv_ram_1r1w`` 112 x 128, address {half, word}: half 0 at 0..47, half 1 at 64..111
       (words 48..63 unused, so that the half is address bit 6 without an adder)
     - source (0..23), Intra16x16 prediction of the chosen mode m16 (24..39), chroma intra
       prediction of the chosen mode (40..47, FV_SRCW chroma rows)
   * - I4B (Intra4x4 prediction)
     - four ``fv_ram_1r1w`` 8 x 128 (one per 4x4 block column x), word {half, block row y}
     - the chosen prediction of every Intra4x4 block, written by the block event; one read of
       the four RAMs gives one luma row of the MB (`L sub-stage as built`_)
   * - L line registers
     - flip-flops
     - Intra4x4 neighbor samples (`L: Intra4x4 loop`_)

The prediction store is flip-flops because the SATD datapath reads a whole 8x8 quadrant of one
candidate and the same quadrant of the source in one cycle, and the B_8x8 decision reads the
direct and the search quadrant of the same position in consecutive cycles.

F: candidates
-------------

Entry (``fv_md_fin``). F accepts ``fme_md_hdr`` when it is free (``fme_md_hdr_ready`` is high
in the free state only; F is freed by ``md_fin_done`` when it has pushed the MB to L). Cycle 0
is the header transfer. In cycles 1..24 it reads the 24 FMB words (one a cycle) into the F
source registers and, one cycle later, writes them to the FLB (words 0..23 of the MB's half);
in cycles 1..9 it reads the nine FMR entries into the candidate registers. In cycle 26 it
registers ``fme_md_rel`` (the pulse is in cycle 27) and toggles its read half: fme may then
write that half for MB p + 2 while F still works on MB p. The MB is present to the rest of F
(``md_fin_mb_valid``) from the cycle after the copy and the context are both complete, at cycle
27 at the earliest. The frame type comes from MBH FT; QP from MBH QP; CQPO from the table entry
of TAG. The FLB write port is shared with ``fv_md_intra``'s prediction writes, which begin at
cycle 39 of ``fv_md_intra`` (started at cycle 1 at the earliest), after the copy's last write
(cycle 25).

Context. The context machine of ``fv_md_fin`` serves the MB in F while its context is not in,
and otherwise the header that fme offers next (``fme_md_hdr_valid`` high, not yet taken: fme
holds it and its payload until the transfer): it waits until DEPV = 0 or ``nbr_sb_cf_nxt[TAG] >
DEP`` for that MB's MBH (the wait rule of doc/interfaces.rst; states idle, wait, query,
response) and then offers ``md_nbr_cq`` with the MBH (valid from a register, held until ready);
exactly one context query per MB in coding order (nbr's colocated FIFO relies on it), since the
machine only turns to the next header once the context of the MB in F is in. A header taken
while its query or response is in progress continues as the MB in F. The response (FIN = 1,
asserted by the checker) is captured whole into the context register of its MB (the MB in F, or
the next header's, which becomes the MB in F's at the header transfer); the Intra4x4 fields
and luma edges of the MB in F go to L's loop (`F to L handoff`_), which takes them in its cycle
5. The MB is present to the rest of F from the cycle after the response transfer when the copy
is complete by then, and at cycle 27 when the context was in before its header transfer.
Every response transfer also starts ``fv_md_cla`` and ``fv_md_crq`` for its MB (`Context
look-ahead and chroma reads`_); the machine leaves its idle state only while they can take it.

Candidate list. From the header and the response, in this order (the slot numbers are the
prediction store slots):

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Slot
     - Candidate
     - Motion
   * - 0
     - P_Skip (P) or direct (B)
     - P: SKMV, L0, 16x16, used when MC-reachable. B: DREF[l], DMV[2q + l] per quadrant; usable
       when every MV of a used list is MC-reachable (doc/algorithms-me.rst, MC-reachable
       range, with BT = MBH BTOP[l], K and ROWS of the frame type's belt)
   * - 1
     - delivered type TYP[0]
     - FMR entries of its partitions: PD, MV[l]
   * - 2
     - delivered type TYP[1]
     - the same; a B_8x8 type keeps per quadrant the search motion, and the direct choice
       uses slot 0's quadrant
   * - --
     - Intra16x16, chroma intra
     - none (I, P and B frames)

MC reachability (``fv_md_reach``): s1 the row bounds BT - Y0 + 2 and BT + ROWS - Y0 - 19 of
each list (BT = 16 BTOP[l], Y0 = 16 MBY) and VMAX of the frame's level_idc, s2 the comparisons
of the eight MVs (element 2q + l; P_Skip uses element 0) with those bounds and the column
bounds -16 K + 2 .. 16 K - 3 (K = FV_BELT_P_K or FV_BELT_B_K); the candidate is usable when
every MV of a used list passes.

Prediction jobs. Each inter candidate becomes a list of *jobs*: one (list, MV, rectangle) per
partition and used list (16x16, 16x8, 8x16 or 8x8 rectangles). Direct motion has at most two
distinct MVs per list (mvLX and the zero MV where colZeroFlag applies, clause 8.4.1.2.2); its
quadrants become one 16x16 job when all four use the same MV, else four 8x8 jobs. Jobs are
issued in *steps*, in slot order, then partition order: a step issues the jobs of one partition
(one per list its direction uses) to the ``fv_md_breg`` and ``fv_md_interp`` pair of instance n
of each such list, in one cycle once every one of those ``fv_md_breg`` takes a job; n is 0 for the
MB's first step and alternates from step to step, so consecutive partitions are read and
interpolated on different instances and the streaming of one overlaps the other. The two
instances of a list never hold jobs of the same partition, so they never write the same samples
of the prediction store.

Belt reads (``fv_md_breg``). A job of w x h samples (w, h = 8 or 16) at (4 px4, 4 py4) inside
the MB has the integer window columns ``WX .. WX + w + 4`` and rows ``WY .. WY + h + 4``, with
``WX = X + 4 px4 + ix - 2``, ``WY = Y + 4 py4 + iy - 2`` (ix = mv.x >> 2, iy = mv.y >> 2,
X = 16 MBX, Y = 16 MBY). Its *region* is the partition cover of that window: the (w + 8) x
(h + 8) block at RX = 4 floor(WX / 4), RY = 4 floor(WY / 4). As WX - RX is 0..3, the window's
last column WX + w + 4 lies in partition w / 4 + 1 of the region and never beyond it, so the
region holds exactly the partitions the window touches. Read rule: every block read of a job
lies inside its region. The region is read as NX x NY blocks of FV_RD_BLK x FV_RD_BLK at pixel
offsets (8 i, 8 j) from (RX, RY), i < NX, j < NY, NX = (w + 8 - FV_RD_BLK) / 8 + 1 and NY
likewise with h: at multi-camera (FV_RD_BLK = 16) a 16x16 job takes 2 x 2 reads that overlap by
8 samples, 16x8 2 x 1, 8x16 1 x 2 and 8x8 one read; at sensor-node (FV_RD_BLK = 8) 3 x 3, 3 x 2,
2 x 3 and 2 x 2. Requests go one a cycle on ``md_rfc_brd`` while ``ready``, i fastest (read
(i, j) at PX = RX / 4 + 2 i, PY = RY / 4 + 2 j); responses arrive in order BRD_LAT or more
cycles later and are written into the job's region buffer (job number mod 2; the buffer must be
free, that is, its previous job has streamed its last row); where reads overlap, both write
the same reference samples. Why this keeps every read inside the MB's lease and its belt rows:
a job's window lies inside the MC-reachable footprint of its MV (columns X + ix - 2 .. X + ix +
18, rows Y + iy - 2 .. Y + iy + 18, doc/algorithms-me.rst, MC-reachable range), since 4 px4 + w
<= 16 and 4 py4 + h <= 16; the lease columns and the belt rows are multiples of 16 pixels, so
the partition cover of anything inside them is inside them; and every MV md uses is
MC-reachable (motion search's by the belt clamp, the skip and direct MVs by ``fv_md_reach``).
The fill engine issues the reads of one job at a time; the next job's reads may start as soon as
the current job's requests are issued (and the next job's buffer is free), with the current
job's responses still outstanding: responses come in request order and fill the buffers in job
order, each with its own read counts. The stream engine sends the current job's rows meanwhile:
it takes the jobs in order once their buffer is full and sends window rows 0 .. h + 4, one a
cycle; a job whose buffer is full when the previous job's last row leaves follows it in the next
cycle. Region reuse (a job whose window lies in the region already held skips its reads) is not
built; it would save block-port accesses for jobs with nearby MVs.

Interpolation (``fv_md_interp``, two per list, each fed by its own ``fv_md_breg``).
``fv_md_breg`` streams a job's integer window from the region buffer one row a cycle, aligned to
21 samples (window row i is reference row
iy - 2 + i, columns ix - 2 .. ix + 18; an 8-wide job uses the first 13), into its
interpolator (the job's instance of the step rule above; the L0 and L1 jobs of a bi-predicted
partition use the same instance index and are issued in the same cycle). Stages: s1 the row and
the horizontal pair sums; s2 b1 of the row, pushed with the row into six-row windows; from the
sixth row of a job on, every push starts an output row r = i - 5: s3 the vertical pair sums
(samples for h1 at 17 columns, b1 for j1), s4 h1 and j1, s5 ``b = Clip1((b1 + 16) >> 5)`` of
rows r and r + 1, h of columns x and x + 1, ``j = Clip1((j1 + 512) >> 10)``, s6 the sample or
the average of Table 8-12 selected by (xFrac, yFrac). Output row r is valid 6 cycles after
window row r + 5; a job of height h takes h + 5 cycles of streaming. The bi-prediction
average ``(p0 + p1 + 1) >> 1`` of the two lists' rows is formed on the write into the
candidate's slot of the prediction store.

Skip test (``fv_md_skip``). It starts when slot 0's luma and chroma prediction is complete
(start transfer in cycle 0; prediction and source held on its inputs in FV_SRCW layout until
done). Cycles 1..24 feed one block a cycle: the 16 luma 4x4 blocks, then Cb 0..3 and Cr 0..3
(chroma4x4BlkIdx order): residual register (source minus prediction, 9 bits), ``fv_tq_fwd4``,
``fv_tq_quant`` with F_INTER (4x4 mode with QP for luma, AC mode with QPc for chroma). The DC
terms of each component's four blocks are collected and pass through ``fv_tq_had2`` and a
second ``fv_tq_quant`` in DC mode (Cb in cycles 24..29, Cr in 28..33). The test passes when
every level is zero (an OR over all lanes, accumulated); the result event is in cycle 34, and
the next start is accepted in cycle 35. QPc is Table 8-15 of Clip3(0, 51, QP + CQPO)
(``fv_tq_qp_tab``).

Chroma reference for the skip test. The skip test needs the exact chroma prediction of the skip
or direct motion, and chroma is not in the belt (doc/architecture.rst, reference data). md
reads it through ``md_mc_crd``, a read port served by mc's chroma fetch (client CFETCH) and
proposed for doc/interfaces.rst: a request carries LIST, TAG and the top-left integer chroma
sample (CX, CY) = (8 MBX + (mvC.x >> 3), 8 MBY + (mvC.y >> 3)) of a 9x9 area (mvC = the luma
MV in eighth chroma samples, clause 8.4.1.4); mc clamps the coordinates to the coded picture
(the padding rule of doc/algorithms-coding.rst, Motion compensation), reads the covering chroma
tiles and returns nine ``rvalid`` beats in request order, beat r holding Cb samples 0..8 of area
row r in bits [71:0] and Cr samples 0..8 in bits [143:72] (MD_CRD_W = 144). MD_CRQ_W = 1 (LIST)
+ FV_TAG_W + 2 x (FV_PIX_X_W - 1). The port has no back-pressure on responses; md reserves the
buffer entry before the request. md sends the requests of every distinct (list, MV) of slot 0
as soon as the context response has arrived and the candidate is known to be usable; a P MB has
one request, a B MB at most four. As the context of the next MB arrives while F still holds the
current one, those reads run during the current MB's F work (`Context look-ahead and chroma
reads`_). ``fv_md_cmc`` (one per list) then forms the prediction from
the nine beats, one row of eight Cb and eight Cr samples a cycle: ``((8 - xF)(8 - yF) A + xF
(8 - yF) B + (8 - xF) yF C + xF yF D + 32) >> 6``, in two stages (the four weights and the row
pair; the four products and the sum with the shift); output row r is valid two cycles after
area row r + 1. The bi-prediction average is formed on the write into slot 0.

SATD of the inter candidates (``fv_md_satd``). Four ``fv_md_satd4`` read one 8x8 quadrant of
the source and of a prediction a cycle (start transfer in cycle 0, quadrants in cycles 1..4,
the result event in cycle 10): SATD8 of each quadrant and the partition sums (SATD16; 16x8 top
and bottom; 8x16 left and right; at most 522,240, so no saturation). Order: slot 0, slot 1,
slot 2, each once its prediction is complete. The intra costs have their own four units in
``fv_md_intra`` (below), so that they run while the inter predictions are still being formed.

Rates and MVPs (``fv_md_mvp``). MVP queries are sent in this order, each when its inputs are
known: slot 1 (REF and MV of its partitions), slot 2 unless it is B_8x8, and for P_Skip the
16x16 query (PT 16x16) that gives MVD[0] = SKMV - MVP for tq's carrier conversion. A B_8x8
slot needs its quadrants in order: for quadrant q the query carries the chosen motion of
quadrants 0..q - 1 and the search motion of q; the response gives MVP for q, then Jq(search) =
SATD8 + LR(len_ue(sub_mb_type) + mvd bits) is compared with Jq(direct) = SATD8(direct) +
LR(len_ue(0)), direct winning ties, before the next query; direct not usable leaves only the
search choice. mvd components use 15-bit differences; ``len_se`` is a leading-one detector.
``fv_md_rate`` turns a candidate (PT, PD per partition, MVs, the MVPs of the response, SATD)
into its mvds, the bits of each partition (sub_mb_type length for 8x8 types plus the len_se of
its mvd components: the Jq terms of B_8x8), R with len_ue(mb_type), and J = SATD + LR(QP, R),
saturating, in five pipelined stages.

Intra costs (``fv_md_intra``). J_I16 = D16(m16) + LR(QP, len_ue(mbt_I16(m16))), m16 the lowest
D16 (lower mode on ties); chroma: Jc(m) = SATD(Cb) + SATD(Cr) + LR(QP, len_ue(m)), lowest wins,
lower mode on ties; only allowed modes compete. Fixed schedule from the start transfer (cycle
0, when the context is present): the generators ``fv_md_i16p`` and two ``fv_md_cip`` (Cb, Cr)
take the context edges in cycle 0 and are ready in cycle 5, as are the five LR values
LR(QP, 1, 3, 5, 7, 9) (every mode-bit length used: len_ue(mbt_I16) is 3 or 5 in I slices, 5
or 7 in P, 9 in B; len_ue of the chroma mode 1, 3, 3, 5). Cycles 5..20 generate the 16x4 strips
of luma modes 0..3 (four strips each), cycles 21..28 the Cb and Cr blocks of chroma modes 0..3;
modes that are not allowed are generated and ignored. Four ``fv_md_satd4`` take the four 4x4
blocks of each strip or 8x8 block in the cycle after its generation; the sum of the four is
registered and accumulated per mode (last in cycle 34). Cycle 35 compares D16 and forms Jc,
cycle 36 forms J_I16 and the chroma choice. Cycles 37..53 regenerate the strips of m16 (one
every four cycles) and write the 16 luma words (cycles 38..53, presented one cycle later),
cycle 53 the chroma blocks of the chosen mode, written as words 16..23 in cycles 54..61;
the done event with J_I16, m16 and the chroma mode is in cycle 63. F writes these 24 words to
FLB words 24..47 of the MB's half.

F's best (``fv_md_dec`` with Intra4x4 absent). In the order of doc/algorithms-coding.rst, Final
mode decision, step 2, without I4:
P slice: P types in the order 16x16, 16x8, 8x16, 8x8 (slot 1 and 2 by that order), then I16;
B slice: B_Direct_16x16 (slot 0 when usable), the delivered types in the order 16x16, 16x8,
8x16, B_8x8, then I16; I slice: I16. A later candidate replaces the best only when strictly
lower. When the skip test passes (P_Skip or B_Skip), the MB is that skip kind and F marks the
record so that L skips the loop.

F as built
----------

``fv_md_f`` and the modules it instantiates realize `F: candidates`_ with these differences
from the plan above, all in the direction of fewer units and one MB at a time:

- ``fv_md_brarb`` shares ``md_rfc_brd`` between the four ``fv_md_breg`` (round-robin into an
  output register, the priority moving to the requester after the winner; a 16-entry owner FIFO
  steers the in-order responses and limits the reads outstanding).
- No buffer of raw beats: the nine beats of each ``md_mc_crd`` response go straight into one
  ``fv_md_cmc`` as they arrive (the port has no back-pressure, and the beats of all requests
  arrive in request order), and its rows are written into the entry of the request's MB in
  ``fv_md_crq``'s chroma store with the request's quadrant mask.
- Bi-prediction averaging in ``fv_md_pst``: each interpolator writes the rows of its own jobs
  (a row counter per interpolator); a
  bi-predicted row half is stored as is by the first list and averaged with the stored half
  by the second (a flag per slot, row and half), or averaged with the other list's row when
  both arrive in the same cycle. The two lists' jobs therefore need not run in lockstep.
- Direct motion is slot 0 with PT 8x8 and the direction of DREF in every quadrant; a list
  whose four quadrant MVs are equal is read and interpolated once as a 16x16 job.

Loop start. Once ``fv_md_fin``'s copy is complete (the FLB half holds the source), F offers the
MB's loop start to L (`F to L handoff`_), in the first cycle L can take it; F's own work
starts only after that start, so that ``fv_md_fin`` holds the MB and its context until the loop
has taken the context (F pushes its result at least 60 cycles after its start).

Sequence per MB (cycle 0 = the cycle F starts the MB: ``fv_md_fin`` presents it, after its copy
and its context, and its loop has started): cycle 0 registers CQPO and level_idc of the MB's tag
and starts ``fv_md_intra`` and LR(QP, 1); cycle 1 offers slot 0's MVs to ``fv_md_reach``; its
result (cycle 3) makes the slots known and starts ``fv_md_fjob`` and, for a usable slot 0,
F's use of the chroma store (cycle 4: the oldest entry is this MB's; its chroma is complete
when the entry holds eight rows per request); the costs see the slots from cycle 5, when
``fv_md_fjob`` and the chroma entry no longer show the previous MB's completion. Then, each as soon as its inputs are
present:

- ``fv_md_satd`` takes the lowest slot whose prediction is complete among the slots that
  need it (slots 1 and 2; slot 0 in B frames for J(direct) = SATD16 + LR(QP, 1) and for the
  B_8x8 quadrant costs);
- ``fv_md_skip`` takes slot 0 once its luma and chroma are complete;
- ``fv_md_mvp`` takes the plain jobs in the order slot 1, slot 2, P_Skip's 16x16 query
  (their motion is known at the start), a B_8x8 slot once its SATD and slot 0's are in;
- ``fv_md_rate`` takes each plain slot once its MVPs and SATD are in (J = SATD16 + LR);
- ``fv_md_dec`` decides when ``fv_md_intra`` is done, the skip test is done (usable slot 0),
  every delivered type has its J, P_Skip's MVP is in (P) and J(direct) is in (B).

F's best as FV_MDR: skip and direct kinds carry PT 16x16, PD and SPT zero, REF and MV of slot
0 per quadrant (REF = FV_REFIDX_NONE and MV 0 for an unused list) and, for P_Skip, MVD[0] =
SKMV - MVP16; a delivered type carries its PT, the PD of its partitions, REF and MV per
quadrant and the mvds of ``fv_md_rate`` (B_8x8: PD, REF, MV and mvd of ``fv_md_mvp``); an
Intra16x16 winner MBK = FV_MBK_I16 (L clears the inter fields). I16M and CIM always carry the
chosen modes. The record is registered two cycles after the last cost and offered to L; its
transfer frees ``fv_md_fin`` (``md_fin_done``) and toggles F's FLB half.

FLB. F may take a header only while one of the two FLB halves is free (a count, 2 after reset,
decremented by each header transfer and incremented by ``md_l_flb_rel``), so that the copy
of ``fv_md_fin`` (words 0..23) and the intra prediction words of ``fv_md_intra`` (24..47,
which begin after the copy) always write a half that L no longer reads.

Context look-ahead and chroma reads
-----------------------------------

The skip test needs slot 0's chroma, and its reads (about 130 core cycles at a 100-cycle AXI
read latency, doc/mem.rst) would otherwise lie on F's path from the context response to the
push. md therefore issues them one MB ahead:

- ``fv_md_fin`` queries the context of the next MB as soon as the context of the MB in F is in
  and fme offers the next header (the scoreboard wait applies to it as to any query); in the
  multi-camera group order the next MB's neighbours were coded several MBs earlier, so its
  response usually arrives while F starts the current MB.
- At every context response transfer ``fv_md_cla`` registers that MB's MBH (tag, position,
  frame type, belt tops), SKMV, DREF and DMV and the level_idc of its tag; its own
  ``fv_md_fmot`` (no FMR entries) and ``fv_md_reach`` give slot 0's motion and its MC
  reachability, exactly as F computes them for the same MB, and five cycles after the transfer
  it starts ``fv_md_crq`` when slot 0 is usable: the MB takes the next entry of the chroma store
  and its requests go out on ``md_mc_crd``; otherwise it takes no entry. The requests of one MB go out before the next MB's context query (the context machine
  leaves its idle state only while ``fv_md_cla`` holds no MB and every request of ``fv_md_crq``
  has been transferred, and ``fv_md_crq``'s next entry is free), so the requests and their
  responses are in coding order.
- A request FIFO (eight entries: two MBs of four requests) holds each request's entry, quadrant
  mask, chroma MV fraction and bi flag from its transfer to its ninth beat; ``fv_md_cmc`` takes
  the fraction of the head request, and its rows go into that entry.
- F, once it has started the MB and found slot 0 usable, uses the oldest entry: the chroma is
  complete when that entry holds eight rows per request; the skip test reads it from there.
  F's push releases the entry.

Two entries suffice: an entry is taken at the MB's context response, which comes after the
previous MB's header transfer into ``fv_md_fin`` and so after the push of the MB before it.
The skip test's decision is unchanged: the same motion, the same samples, the same averaging
(``(p0 + p1 + 1) >> 1`` on the write, a flag per entry, row and half).

F to L handoff
--------------

Two transfers per MB. The *loop start* (``md_l_st``) in the cycle F starts the MB: F starts an
MB only while L can start its loop in the same cycle (the next decision slot and its I4B half
are free and ``fv_md_i4loop`` is idle); it carries the FLB half, the MBH and the context fields
below. The *result* (``md_l_push``, a two-entry register FIFO of MD_FLR_W bits) when every F
result is present and the FLB writes are done; results come in coding order, like the starts,
and each goes to the oldest slot without one. Fields:

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Transfer
     - Meaning
   * - FLB half
     - start
     - the MB's half of the FLB (F alternates)
   * - MBH
     - start, result
     - MB header (QP, AVL, FT, TAG, POS, ...); the result carries it in its FV_MDR record
   * - I4A[4], I4B[4]
     - start
     - context Intra4x4 neighbor modes
   * - TOP[16], TRT[4], TLY, LFT[16]
     - start
     - context luma edges (unfiltered reconstruction of B, C, D, A)
   * - SKIP
     - result
     - 1: the skip test passed; the MB is P_Skip or B_Skip and the loop's result is not used
   * - BMBK, BPT, BPD[4], BSPT[4], BREF[8], BMV[8], BMVD[8]
     - result
     - F's best candidate (MBK, partition type, directions, sub-partitions, per-quadrant
       REF and MV, per-partition mvd) as FV_MDR encodes them; for skip the derived motion and,
       for P_Skip, MVD[0] = SKMV - MVP16
   * - BJ
     - result
     - cost of F's best (FV_COST_W)
   * - I16M, CIM
     - result
     - chosen Intra16x16 and chroma modes

Every MB runs the loop, skip MBs included (SKIP is known only at the result): the loop's
interval of 181 cycles is below the stage budget, and the loop no longer waits for F.

L: Intra4x4 loop
----------------

Block schedule. Block (x, y) (4x4 column x, row y of the MB) depends on its left, top and
top-left blocks and on its top-right block when that block precedes it in luma4x4BlkIdx order
(doc/algorithms-coding.rst, Availability). A block is issued 19 cycles after the latest issue
of the blocks it depends on (the block pipeline below), one block per cycle at most. This gives
the fixed issue table below, in loop cycles counted from the start transfer (cycle 0); the
source rows of block k are read in loop cycles I - 9 .. I - 6 when it is the first of a pair
issued in consecutive cycles, otherwise I - 5 .. I - 2 (I its issue cycle). The issue
register set of block k is k mod 2; the next block using a set is issued at least 19 cycles
later.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 36

   * - k
     - (x, y)
     - luma4x4BlkIdx
     - issue cycle I
     - latest dependencies
   * - 0
     - (0, 0)
     - 0
     - 6
     - context only
   * - 1
     - (1, 0)
     - 1
     - 25
     - (0, 0)
   * - 2, 3
     - (2, 0), (0, 1)
     - 4, 2
     - 44, 45
     - (1, 0); (1, 0) as top-right
   * - 4, 5
     - (3, 0), (1, 1)
     - 5, 3
     - 63, 64
     - (2, 0); (0, 1)
   * - 6, 7
     - (2, 1), (0, 2)
     - 6, 8
     - 83, 84
     - (1, 1); (1, 1) as top-right
   * - 8, 9
     - (3, 1), (1, 2)
     - 7, 9
     - 102, 103
     - (2, 1); (0, 2)
   * - 10, 11
     - (2, 2), (0, 3)
     - 12, 10
     - 122, 123
     - (1, 2); (1, 2) as top-right
   * - 12, 13
     - (3, 2), (1, 3)
     - 13, 11
     - 141, 142
     - (2, 2); (0, 3)
   * - 14
     - (2, 3)
     - 14
     - 161
     - (1, 3)
   * - 15
     - (3, 3)
     - 15
     - 180
     - (2, 3)

The dependency chain has ten steps (x + 2y = 0 .. 9); where both blocks of a step depend on the
second block of the previous step (steps 4, 6 and 8), the pair slips by one cycle, so the last
block issues at 6 + 9 x 19 + 3 = 180.

Block pipeline. Cycle c is the loop cycle in which a block is issued: its issue registers load
at the end of c:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Valid in
     - Stage
   * - c + 1
     - P: issue registers of set k mod 2: the nine predictions of ``fv_md_i4pred`` and the
       allowed mask from the neighbor samples (line registers, or the reconstruction of
       ``fv_tq_blk4`` forwarded in the cycle it is valid), predIntra4x4PredMode, the block's
       source strip (four rows read from FLB before the issue), QP, LR(QP, 1) and LR(QP, 4);
       held until the set's next issue
   * - c + 2 .. c + 5
     - S1..S4: nine ``fv_md_satd4`` in parallel (SATD4 of each mode)
   * - c + 6
     - C1: ``fv_md_i4cmp`` stage 1: J4(m) = SATD4(m) + LR (20 bits, saturating; disallowed
       modes are excluded by the mask), the 36 pairwise ``<=`` compares
   * - c + 7
     - C2: one-hot winner (lowest J4, lower mode on ties), chosen mode, its prediction and
       residual selected; this register is ``fv_tq_blk4``'s input (QP_row, intra)
   * - c + 19
     - ``tq_rec_valid``: the 16 reconstructed samples (12 cycles after the input); the
       dependent blocks' P stage uses them in this cycle, and the line registers take them
       at its end

Hence the dependency distance 19 = 1 (P) + 4 (SATD) + 2 (compare and select) + 12
(``fv_tq_blk4``).
The levels of ``fv_tq_blk4`` (5 cycles) are not used by md: tq recomputes them identically.

Neighbor line registers (per MB, loaded from the context in loop cycle 5):

- ``TOPL[0..19]``: the row above each block column: TOP[0..15] and TRT[0..3] of the context; a
  block's reconstruction writes its bottom row into TOPL[4x .. 4x + 3].
- ``LEFTL[0..15]``: the column left of each block row: LFT[0..15]; a block's reconstruction
  writes its right column into LEFTL[4y .. 4y + 3].
- ``CORN[x][y]``: the top-left sample of block (x, y): TLY for (0, 0), TOP[4x - 1] for y = 0,
  LFT[4y - 1] for x = 0, else the bottom-right reconstructed sample of block (x - 1, y - 1),
  captured when that block reconstructs (before blocks (x - 1, y) and (x, y - 1) overwrite
  TOPL and LEFTL).

Top-right samples of block (x, y): TOPL[4x + 4 .. 4x + 7] when available (y = 0 and x < 3: MB B;
(3, 0): MB C; inside the MB: blocks 2, 6, 8, 9, 12, 10, 14 only), else TOPL[4x + 3] replicated
(clause 8.3.1.2). Availability of top, left and top-left follows MBH AVL for the MB edges and
is always true inside the MB. TOPL[4x + 4 ..] of a top-right block inside the MB is still that
block's bottom row when the block reads it, because the block below the top-right block is
issued later.

Modes. predIntra4x4PredMode = 2 when the left or top block is in an unavailable MB
(dcPredModePredictedFlag), otherwise Min(mode A, mode B), with the chosen mode of a block of
this MB or I4A / I4B of the context (2 for a neighbor MB that is not Intra4x4). The chosen mode
of a block is known at C2 (c + 7), well before the dependent block's P stage (c + 19). I4C =
{mode == pred, mode < pred ? mode : mode - 1} (3 low bits; 0 when equal).

Results. At C2 of every block the loop reports the block (luma4x4BlkIdx, chosen mode, chosen
prediction; ``md_i4_blk_*``). J_I4 = the saturating sum of the 16 J4 plus LR(QP,
len_ue(mbt_I4)) (the sum starts from LR plus the J4 of block 0, so no clear is needed between
MBs), reported with the chosen modes I4M and the coded modes I4C, both in luma4x4BlkIdx order,
in loop cycle 188 (``md_i4_done_*``, one cycle after C2 of block 15). L collects the chosen
prediction in a strip register (4 rows x 16 samples) and writes words 24 + 4y .. 27 + 4y of
the md to tq half when the strip's last block has passed C2.

Loop occupancy. After the issue of block 15 (loop cycle 180) no block of the MB reads a line
register. The loop accepts the next start in cycle 181: the interval is 181 cycles, the latency
188. Everything a later block of the old MB still needs travels in its issue register set, and
the reconstructions of the old MB that arrive after the new start are not written (an epoch
bit in ``fv_tq_blk4``'s sideband tells them apart); the first compare output of the new MB
(cycle 181 + 13) comes after the last one of the old MB (cycle 187).

Context wait. The context is taken in loop cycle 5, after block 0's source rows have been read
(cycles 1..4) and before its issue (cycle 6): cycle 5 lasts until ``md_i4_ctx_valid`` is high,
and the line registers, I4A and I4B load from the context fields in the cycle it is taken. So L
starts an MB's loop as soon as its source is in the FLB, and where the context comes later (the
rows-in-turn chain of `Structure`_) block 0 issues in the cycle after the context is present.
Loop cycles below and in the issue table count from the start with cycle 5 taken as one cycle;
a wait in cycle 5 delays every later event of the MB by its length.

Interface of ``fv_md_i4loop`` (inside L): start stream ``md_i4_start_valid/ready`` with QP, frame
type and MBH AVL (ready only in the idle state, from a register); context level
``md_i4_ctx_valid`` with TOP, TRT, TLY, LFT, I4A, I4B (held by L from the context response of the
started MB until F has finished that MB); source read port ``md_i4_src_rd_en``,
``md_i4_src_rd_row`` (luma row 0..15 of the MB) with ``md_i4_src_rd_data`` one cycle later (L
maps it to FLB words 0..15 of the MB's half); events ``md_i4_blk_*`` and ``md_i4_done_*``.

L: decision and outputs
-----------------------

Decision. With SKIP set the MB is P_Skip or B_Skip. Otherwise I4 wins when J_I4 < BJ
(strictly, one comparator: Intra4x4 is the last candidate of the order, so this is the rule of
``fv_md_dec`` applied to all candidates), else F's best stands (Intra16x16 before Intra4x4 on
equal cost; inter before intra). The FV_MDR header takes MBH, MBK, PT, PD, SPT, REF, MV, MVD
from the winner (intra: REF = FV_REFIDX_NONE, MV and MVD zero), I16M, I4C (Intra4x4 only, else
zero) and CIM (intra kinds only).

md to tq writes (``fv_md_out``), into half ``wh`` while md's free count is at least 1: the 24
source words (from FLB, while the loop runs), then the prediction of an intra winner: luma
words 24..39 (the Intra16x16 prediction from FLB 24..39, or the Intra4x4 prediction from I4B)
and the chroma intra prediction (FLB 40..47 to 40..47). Inter and skip MBs write only the
source. The prediction words go in six groups of four (luma block rows 0..3 as groups 0..3,
words 40..43 and 44..47 as groups 4 and 5), one word a cycle, a group never interrupted.
Early copies: once the MB's result is in and F's best is Intra16x16 without SKIP, the winner is
intra whatever J_I4 is, so while the MB waits for its decision L copies its chroma groups and,
as each Intra4x4 block row is complete in I4B (its block (3, y) chosen), that luma group. J_I4
only grows: when the loop's running sum (LR(QP, len_ue(mb_type)) plus the J4 of the blocks
chosen so far, ``md_i4_acc_cost``) reaches BJ after a block event, Intra4x4 cannot win, and
the early luma groups are the Intra16x16 prediction from FLB instead (replacing Intra4x4 rows
written before). The decision waits for a group in progress to end, then copies what is left:
for Intra4x4 every luma group not holding Intra4x4 rows; for Intra16x16 every luma group not
holding the Intra16x16 prediction; and the chroma groups not yet written. Every word of the half
is final at the header, and no prediction word is written for an MB that is not intra. The
Intra4x4 blocks go to I4B as the loop chooses them, so the loop never waits for a write half.
``md_tq_hdr_valid`` rises in the cycle after the last write; at the header transfer md toggles
``wh`` and decrements the free count; each ``md_tq_rel`` pulse increments it a cycle later.

ME-final write-back. ``md_nbr_wm`` carries MBH, MBK, REF[8] and MV[8] of the winner (skip and
direct: the derived motion; intra: REF = FV_REFIDX_NONE, MV = 0) and I4M[16] (the chosen
Intra4x4 modes, 2 for every other kind). It is offered with the decision, independently of the
md to tq header; L takes the next MB's decision only when both have been transferred.

MVP sequencer as built
----------------------

``fv_md_mvp`` takes one job at a time (``md_mvp_job_valid/ready``, ready in the idle state
only) and returns a result event (``md_mvp_res_valid``, data held until the next job).

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Signal
     - Width
     - Meaning
   * - ``md_mvp_job_b8``
     - 1
     - 1: a B_8x8 job (four queries with PT 8x8), 0: a plain job (one query with its PT)
   * - ``md_mvp_job_mbh``, ``_pt``
     - FV_MBH_W, FV_PT_W
     - MB header (the query's MBH; QP for the rates) and the PT of a plain job
   * - ``md_mvp_job_pd``
     - 4 x FV_PD_W
     - B_8x8: the search PD of each quadrant (L0, L1, Bi)
   * - ``md_mvp_job_ref``, ``_mv``
     - 8 x FV_REFIDX_W, 8 x FV_MV2_W
     - REF and MV of element 2q + l (the candidate's motion; for B_8x8 the search motion, REF 0
       for a used list, FV_REFIDX_NONE and MV 0 otherwise)
   * - ``md_mvp_job_duse``, ``_dref``, ``_dmv``
     - 1, 2 x FV_REFIDX_W, 8 x FV_MV2_W
     - B_8x8: direct usable, direct refIdx per list, direct MV of element 2q + l
   * - ``md_mvp_job_satd_s``, ``_satd_d``
     - 4 x FV_COST_W each
     - B_8x8: SATD8 of quadrant q of the search and of the direct prediction
   * - ``md_mvp_res_mvp``
     - 8 x FV_MV2_W
     - MVP of element 2k + l: the response (plain), or per quadrant q the response of query q
   * - ``md_mvp_res_pd``, ``_ref``, ``_mv``, ``_mvd``
     - 4 x 2, 8 x 2, 8 x 28, 8 x 30
     - B_8x8: the chosen PD (FV_PD_DIRECT for direct), REF, MV and mvd per quadrant (mvd zero
       for direct and unused lists); a plain job returns its own PD, REF and MV and mvd zero
       (``fv_md_rate`` forms its mvds)
   * - ``md_mvp_res_cost``
     - FV_COST_W
     - B_8x8: J_B8x8 = the saturating sum of the four chosen Jq, plus LR(QP, len_ue(22));
       zero for a plain job

Schedule. The query is valid in the cycle after the job transfer and held until ready;
``md_nbr_mr_ready`` is high while the sequencer waits for the response. A plain job's result
event follows the response by one cycle. For a B_8x8 quadrant, from the response: the mvds of
the used lists (15-bit differences of the sign-extended components), len_se of the four
components, the bits len_ue(sub_mb_type) (3 for L0 and L1, 5 for Bi) plus the len_se of the
used lists, LR(QP, bits) (``fv_md_lr``), Jq(search) and Jq(direct) = SATD8 + LR(QP, 1)
(saturating), then the choice
(direct when usable and Jq(direct) <= Jq(search)), which updates quadrant q's REF, MV, PD and
mvd before the next query is offered: one register stage each, 6 cycles from a response to the
next query. LR(QP, 1) and LR(QP, 9) are formed at the job transfer by two more ``fv_md_lr``.

L sub-stage as built
--------------------

``fv_md_l`` and ``fv_md_out`` realize `L: Intra4x4 loop`_ and `L: decision and outputs`_ with
the internal interfaces below (every signal in the core clock domain).

Loop start (``md_l_st_valid/ready`` and the fields; ``md_l_st_ready`` = next slot free, its I4B
half free and the loop idle, from L's registers; F raises ``md_l_st_valid`` for one cycle, only
with ready, and the loop takes the fields in that cycle) and result (``md_l_push_valid/ready``,
a two-entry ``fv_fifo_sync`` of MD_FLR_W = 1 + FV_MDR_W + FV_COST_W bits; ready depends on the
FIFO state only):

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Width
     - Meaning
   * - ``md_l_st_half``
     - 1
     - FLB half of the MB (F alternates; it writes a half again only after ``md_l_flb_rel``)
   * - ``md_l_st_mbh``
     - FV_MBH_W
     - MB header (QP, FT, AVL for the loop)
   * - ``md_l_st_i4a``, ``_i4b``, ``_top``, ``_trt``, ``_tly``, ``_lft``
     - 16, 16, 128, 32, 8, 128
     - the context fields of the loop start
   * - ``md_l_push_skip``
     - 1
     - SKIP: the loop's result is not used
   * - ``md_l_push_best``
     - FV_MDR_W
     - F's best as an FV_MDR record (MBH, MBK, PT, PD, SPT, REF, MV, MVD as `F to L handoff`_
       lists them; I16M and CIM the chosen Intra16x16 and chroma modes; I4C zero)
   * - ``md_l_push_bj``
     - FV_COST_W
     - BJ

Slots. L holds two decision slots (FLB half; the result: MB header record, BJ, SKIP; the loop
result J_I4, I4C, I4M; the flag J_I4 < BJ, registered when the later of the loop result and the
result arrives; the Intra4x4 block rows complete in I4B). A loop start fills slot ``sp`` (the
slot's I4B half is the slot number). A result goes to slot ``bp``, the oldest slot that holds an
MB without its result. Source copies are handed to ``fv_md_out`` in slot order, decisions in
slot order once the copy was handed over, the slot's loop is done and its result is in. The
loop's block and done events belong to the oldest slot with its loop pending: the done event
of an MB (loop cycle 188) precedes the first block event of the next (its cycle 13, at least
194 cycles after the first MB's start), and its last block event (187) follows the next start
(181). The source-row reads of the loop belong to the MB started last (a half register loaded
at the start), since every read of an MB precedes the issue of its block 15 (cycle 180). The
early-copy signals of ``fv_md_out`` (intra winner certain, block rows complete, I4B half) are
those of the oldest slot ``dp``, the MB whose source ``fv_md_out`` has copied last.

Decision record. Intra4x4 wins when SKIP = 0 and J_I4 < BJ. The FV_MDR header is F's best with
these replacements: Intra4x4: MBK = FV_MBK_I4, I4C from the loop; an intra winner: PT = 16x16,
PD, SPT, MV and MVD zero, REF = FV_REFIDX_NONE; I4C zero unless Intra4x4; I16M zero unless
Intra16x16; CIM zero unless intra. FV_NWM takes MBH, MBK, REF and MV of that header and I4M from
the loop (Intra4x4) or 2 for every element.

``fv_md_out``. A source job (``md_out_src_valid/ready``, FLB half) is taken when the stage is
idle (the previous header transferred) and owns a write half; it copies FLB words 0..23 to md
to tq words 0..23. While it then waits for the decision it makes the early group copies of
`L: decision and outputs`_ (``md_out_early_valid``, ``_strips``, ``_i4half``). A decision
(``md_out_dec_valid/ready``: prediction kind NONE, I16 or I4, I4B half, FV_MDR, FV_NWM) is
taken after the copy's last read, when no group copy is in progress and once the previous
FV_NWM was transferred; it copies the groups left (I16: luma from FLB 24..39; I4: luma from the
I4B rows; chroma from FLB 40..47). An FLB read is issued only in a cycle in which the loop does
not read FLB (``md_out_flb_busy``); the loop's reads have priority on the shared port. A write
is presented two cycles after its read (RAM, then the write register). The header is offered
in the cycle after the last write: the cycle after the decision when no group is left and no
write is in flight. ``md_out_flb_rel`` pulses after the MB's last FLB read and
``md_out_i4b_rel`` after its last I4B read, at the decision when the decision reads that buffer
no more; L frees the FLB half for F and the I4B half for the next MB of
that slot with them.

I4B. The block event carries luma4x4BlkIdx and the 16 chosen prediction samples; the block
(x, y) is written whole into the RAM of column x at word {half, y}. Luma row 4 y + j of the MB is
read from the four RAMs at word {half, y} and assembled from row j of each (32 bits each), so
every row is one read without a write mask or a strip register.

Cycle budget
------------

L per MB (loop cycles from the loop start, with no wait in cycle 5; no downstream stall):

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Cycle
     - MB kind
     - Event
   * - 0
     - all
     - loop start (the MB's source is in the FLB): per-MB constants (QP, LR(1), LR(4),
       availability)
   * - 1 .. 4, 5
     - all
     - block 0's source rows; the context is taken in cycle 5 (the cycle lasts until it is
       present)
   * - 6 .. 188
     - all
     - loop (every MB, skip included); J_I4 at 188
   * - 189
     - all
     - decision to ``fv_md_out`` once F's result is in (J_I4 < BJ registered with the later of
       the loop's done event and the result); FV_NWM offered at 190
   * - 190
     - inter, skip
     - header (the source words were written during the loop)
   * - 188 .. 194
     - Intra4x4 winner, F's best Intra16x16
     - chroma and block rows 0..2 copied early; block row 3 (complete at 187) in 188 .. 191,
       the decision when that group ends, header at 194
   * - 190 .. 208
     - Intra16x16 winner
     - chroma copied early; the four luma groups from FLB after the decision; header at 208
   * - 190 .. 216
     - Intra4x4 winner, F's best inter
     - the 24 prediction words after the decision; header at 216

The next MB's loop starts at cycle 181 of the current one at the earliest, so L accepts one MB
every 181 cycles and stays within the 200-cycle budget of doc/architecture.rst; the tail of an
MB overlaps the next MB's loop. The next MB's source copy to md to tq waits for the current MB's
header transfer, because the stage handoff lets md write only its current write half (``wh``
toggles at the header transfer, doc/interfaces.rst); it then takes 24 read cycles of the FLB
port not used by the loop, long before that MB's decision.

Rows in turn (sensor-node). The context query of MB p + 1 waits for the coding-final write-back
of MB p, its left neighbour, which reconstruction sends after md's header of MB p. md's part of
the resulting chain per MB is its header latency from the context response: the response
transfer, the context taken by the waiting loop in the same cycle, block 0's issue in the next,
then 182 loop cycles to J_I4, the decision and the header as above (the header one cycle after
the decision for inter and skip MBs and for intra MBs copied early). The rest of
the chain (reconstruction's coding-final write-back, nbr's scoreboard update, md's query and
nbr's response) is outside md; the unit tests model reconstruction's share as 4 cycles after
md's header. The Intra4x4 loop's latency, bound by the 19-cycle block dependency and the
12-cycle ``fv_tq_blk4``, is the floor of this chain.

F per MB, worst case (B MB, both lists, delivered types 16x8 and B_8x8 with bi-prediction,
direct with two MVs per list, no region reuse, multi-camera, block reads granted at once,
BRD_LAT = 7, chroma read latency R):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycles
     - Work
   * - 0 .. 26
     - header, FMR and source reads, fme release; context wait (0 in steady state), query,
       response at 6
   * - 7 .. 30
     - MC reachability (2), MVP query of slot 1 (from 3); Intra16x16 and chroma SATD (24
       cycles on the SATD datapath, from the context edges)
   * - 9 .. 9 + max(0, R - A) + 36
     - chroma of the direct MVs from the chroma store (reads issued A cycles before the MB's
       start, at its context response: `Context look-ahead and chroma reads`_), skip test
   * - 9 .. 150
     - prediction jobs per list: direct four 8x8 jobs (13 rows each), 16x8 two jobs (13), B_8x8
       four jobs (13): 130 rows of streaming, 65 on each of the list's two interpolators, plus
       their 6-cycle latency; 10 regions on the shared block port, per list 4 + 2 x 2 + 4 = 12
       reads at multi-camera (24 for both lists; the port serves md at least once every four
       accesses)
   * - to 170
     - SATD of slots 0..2 (12 cycles), B_8x8 quadrant decisions (4 x 8), best candidate, FLB
       intra prediction writes (24, overlapped), push to L

The worst-case F time of this plan is about 170 cycles with uncontended block reads and R - A
<= 130; P MBs need about half. F as built has the two interpolators per list of this plan and holds
one MB from its header to its push; its measured figures are in `Status`_. Contention on the
block port (rfn, mc and the fill writer share it, doc/refc.rst) and chroma read latency more
than 130 cycles above the look-ahead A lengthen F directly; these are the figures the unit test
must measure. The average over I, P and B frames, not the worst case, is what the
240-cycle target of doc/architecture.rst constrains, but every stage must hold 200 cycles in
steady state: a B MB of the worst kind above with heavy port contention can exceed it, and the
performance test reports the distribution.

Timing (2 ns)
-------------

- ``fv_md_satd4``: stage 1 holds the difference (9 bits) and both row butterfly levels (10 and
  11 bits); stage 2
  both column levels (12 and 13 bits); stage 3 the absolute values (13 bits) and a 16-to-4
  carry-save reduction with four final adds of 15 bits; stage 4 two add levels (16 and 17 bits),
  the ``+ 1`` and the shift.
- ``fv_md_i4cmp``: stage 1 one 20-bit add with saturation and the compares (36 comparators of
  20 bits in parallel, one level); stage 2 an 8-input AND per mode and a 9:1 one-hot multiplexer
  of 16 x 8 + 16 x 9 bits.
- ``fv_md_i4pred``: the longest mode (DDL, VR, HD, HU) is ``(a + 2b + c + 2) >> 2`` on 8-bit
  samples: two adds of 10 bits, behind a 2:1 forwarding multiplexer.
- ``fv_md_lr``: an 11 x 9-bit product (about a 16x16 multiply, 1.5 ns) and the rounding add.
- Interpolation: one 6-tap row sum (five adds of 13 to 15 bits as a 6-input carry-save tree
  and one carry-propagate add) per stage.
- Context look-ahead: ``fv_md_fin`` registers the MBH of the query (from fme's held header or
  its own header register), so the scoreboard compare and ``md_nbr_cq_data`` start from a
  register; ``fv_md_cla`` registers the tag's frame-table entry field at the response, and
  ``fv_md_fmot``'s slot-0 logic (MV equality compares) feeds ``fv_md_reach``'s first stage
  from registers. ``fv_md_crq``'s chroma store writes an 8-bit rounded average behind the
  row and mask decode (as the prediction store did), and F's read of the oldest entry adds a
  2:1 multiplexer ahead of ``fv_md_skip``'s residual register. None of this is synthesized yet
  (doc/known-issues.rst).

Checkers
--------

dv/assert/md/fv_md_chk.sv, bound by dv/assert/md/fv_md_bind.sv. Bound to ``fv_md_i4loop`` (the
module that exists): known control values after reset; the state and loop counter in range; a
start only in the idle state; loop cycle 5 held exactly while the context is not valid and every
other loop cycle followed by the next; a block issued only in the cycles of the issue table and
in its order; every ``fv_tq_blk4`` input followed by a reconstruction exactly 12 cycles later
and every compare output 7 cycles after an issue; the chosen mode allowed (its mask bit set);
the block events of an MB in the issue order; ``md_i4_done_valid`` exactly once per MB, one
cycle after the event of block 15.

dv/assert/md/fv_md_out_chk.sv, bound to ``fv_md_out``: known control values; the state in
range; valid and payload held until the transfer on ``md_out_src``, ``md_out_dec``,
``md_tq_hdr`` and ``md_nbr_wm``; the prediction-kind encoding; the md to tq ownership of
doc/interfaces.rst (an independent count of owned halves equal to the free count, at most 2; a
``md_tq_rel`` only for a half tq owns; writes only to ``wh``, while a half is owned, not while
the header is offered, below word 48; ``wh`` toggled by each header transfer); no FLB read in a
cycle the loop reads; FLB releases never in consecutive cycles.

dv/assert/md/fv_md_mvp_chk.sv, bound to ``fv_md_mvp``: known control values; state and step in
range; the job and query streams held until the transfer; one query outstanding at a time; a
response only to an outstanding query; each result after the last response of its job, with one
query for a plain job and four for a B_8x8 job.

dv/assert/md/fv_md_l_chk.sv, bound to ``fv_md_l``: known control values; a loop start offered
only with ready and with a known payload; the result stream held until ready; a loop start only
into an empty slot with a released I4B half, and always with the loop's start; a result only
into the oldest slot holding an MB without one; loop events only while a slot has its loop
pending; slot flags only on a slot that holds an MB; a decision only of the oldest slot, after
its copy, its loop and its result.

dv/assert/md/fv_md_crq_chk.sv, bound to ``fv_md_crq``: known control values; a start only while
the unit is idle; the request stream held until the transfer; an independent count of the
request FIFO within its eight entries and non-zero at every beat; at most two entries taken, a
release only of a taken entry; rows written only into a taken entry, never more than eight per
request of it; the oldest entry complete only with eight rows per request.

dv/assert/md/fv_md_top_chk.sv, bound to ``fv_md``: known control outputs after reset; every
output stream (context query, MVP query, ME-final write-back, belt reads, chroma reads, md to
tq header) holds valid and payload until the transfer; the fme to md handoff (at most two
halves held, a release only for a half held); exactly one context query per MB (for a header
taken and not yet queried, or for the header offered when every header taken has its query), sent only
after the scoreboard wait of doc/interfaces.rst (Neighbor scoreboard), and FIN = 1 on every
context response taken; a belt response only for a read outstanding and a chroma beat only for
a request outstanding (nine beats each); F's FLB free count at most 2. Block reads inside the
MB's lease are not checked by an assertion (md has no lease signal); the unit tests check every
block read against the lease columns and the belt rows of the MB in F.

Status
------

Written, lint-clean (Verilator -Wall with the project waivers, and slang; the modules with
configuration parameters, ``fv_md_fin``, ``fv_md_reach`` and ``fv_md_breg``, in both shipped
configurations) and elaborated by Yosys (``read_slang`` and the project's elaboration checks),
each as a top of its own: ``fv_md_lr``, ``fv_md_satd4``, ``fv_md_i4pred``, ``fv_md_i4cmp``,
``fv_md_i4loop`` (the Intra4x4 loop with ``fv_tq_blk4``), ``fv_md_plane``, ``fv_md_i16p``,
``fv_md_cip``, ``fv_md_intra``, ``fv_md_skip``, ``fv_md_fin``, ``fv_md_interp``, ``fv_md_cmc``,
``fv_md_rate``, ``fv_md_reach``, ``fv_md_dec``, ``fv_md_satd``, ``fv_md_breg``, ``fv_md_out``,
``fv_md_l`` and ``fv_md_mvp`` (the last three in both shipped configurations, Yosys also in
both). The checkers cover ``fv_md_i4loop``, ``fv_md_out``, ``fv_md_l``, ``fv_md_mvp``, ``fv_md_crq``
and ``fv_md``.

Checked by cycle-level simulations outside the project's test list (Verilator, random initial
state): ``fv_md_i4loop``, ``fv_md_intra``, ``fv_md_skip``, ``fv_md_interp``, ``fv_md_cmc``,
``fv_md_satd``, and ``fv_md_breg`` feeding ``fv_md_interp`` (against a belt-read model with
random latency and back-pressure, multi-camera parameters) against the reference model's
functions; ``fv_md_rate``, ``fv_md_reach`` and ``fv_md_dec`` against the rules of this page, of
doc/algorithms-me.rst and of doc/algorithms-coding.rst; ``fv_md_fin`` against its interface
rules.

``fv_md_out``, ``fv_md_l`` (which holds the F to L FIFO, ``fv_md_i4loop`` and ``fv_md_out``)
and ``fv_md_mvp`` were checked by cycle-level simulations outside the project's test list
(Verilator with ``--assert`` and the bound checkers of dv/assert/md and of the common cells,
random initial state, multi-camera parameters unless stated):

- ``fv_md_out``: 300 MBs per run, five seeds, the loop's FLB reads taking 0 to 80 percent of
  cycles, tq and nbr ready 20 to 100 percent; every md to tq half compared word for word (and
  the set of words written) at its header transfer, every FV_MDR and FV_NWM record and the
  release counts. Decision to header valid: 2 cycles for NONE, 27 for I16 and I4 without
  contention.
- ``fv_md_l``: 200 MBs per run, four seeds, and three seeds with sensor-node parameters; random
  I, P and B MBs with F's best random (skip, inter, Intra16x16) and BJ below, equal to and above
  the reference model's J_I4 (the model's Intra4x4 loop gives the expected J_I4, modes, coded
  modes and predictions); every header, write-back and md to tq half compared with the decision
  rule of this page. The runs took 165 to 172 cycles per MB from the first push to the last
  header; they include the bench's own F model, which pushes at random, so the figure bounds L's
  throughput from above rather than measuring it.
- ``fv_md_mvp``: 400 jobs per run, four seeds, about half B_8x8, with an nbr model whose query
  ready is high 20 to 100 percent of cycles and whose responses come 1 to 5 cycles after the
  query; every query's MBH, PT, REF and MV (chosen motion of the earlier quadrants, search
  motion of the others) and every result (PD, REF, MV, MVP, mvd, J_B8x8) compared with an
  independent computation of doc/algorithms-coding.rst (B candidates) using the reference
  model's LR. B_8x8 jobs took 41 to 54 cycles on average from the first query to the result.
- One-line faults, three per module, were each caught: FLB read while the loop reads, the free
  count at reset, the header one cycle early (``fv_md_out``); ``<=`` for ``<`` in J_I4 < BJ,
  the I4M default, the FLB half of the loop's reads (``fv_md_l``); ties to search, the
  sub_mb_type length, the direct REF not applied to the next query (``fv_md_mvp``).

The unit tests ``fv_md_multicam``, ``fv_md_multicam_b8bi`` and ``fv_md_sensor`` (dv/unit/md,
written from this page) run fv_md against the reference model; doc/known-issues.rst lists their
results.

``fv_md`` (with ``fv_md_f``, ``fv_md_fmot``, ``fv_md_fjob``, ``fv_md_brarb``, ``fv_md_pst``,
``fv_md_crq``, ``fv_md_cla``, ``fv_md_fcost`` and the FLB RAM) is written, lint-clean (Verilator -Wall with the
project waivers, and slang, in both shipped configurations) and elaborated by Yosys
(``read_slang`` and the project's elaboration checks, both configurations). It was checked by
cycle-level simulations outside the project's test list (Verilator with ``--assert`` and the
bound checkers of dv/assert/md and of the common cells, random initial state, multi-camera
parameters) against the reference model: frames encoded by the model (I, P and B, fixed QP 22 to
35 per frame, a moving procedural source), the bench playing fme (FMB, FMR and FMH from the
model's motion-search results), nbr (context responses from the model's coding-final data, MVP
responses from the model's predictor with the query's motion), rfc (block reads from the padded
reference reconstruction, in order, 7 to 10 cycles), mc (nine beats per chroma request, 20 to
80 cycles) and tq; every FV_MDR header, every md to tq half (source, and the intra prediction of
an intra winner) and every FV_NWM record was compared with the model's decision. 23 runs: six
seeds of five 8x4-MB frames (I P B P B) with the neighbors' and tq's ready high 100, 60 and 30
percent of cycles and the scoreboard advanced by md's own headers; two seeds of seven 12x8-MB
frames (ready 80 percent); three seeds with every neighbor coding-final at once. All matched
(4,704 MBs in all, with every kind md can choose). The sensor-node configuration was linted and
elaborated, not simulated.

Cycles per MB, from header to header of consecutive MBs of a frame (multi-camera, bench above):

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - I
     - P
     - B
   * - neighbors final at once, ready 100 %
     - 181
     - 191 to 201
     - 183 to 196
   * - scoreboard from md's headers, ready 100 %
     - 195
     - 201 to 217
     - 193 to 218
   * - scoreboard from md's headers, ready 30 %
     - 196
     - 225 to 243
     - 214 to 260
   * - 12x8 MBs, ready 80 %
     - 190
     - 190 to 195
     - 195 to 201

These figures are of the unit before the loop start moved to the MB's source copy (`F to L
handoff`_), when L started the loop only after F's push: I MBs were bound by the Intra4x4 loop
(181 cycles), P and B MBs by F followed by L.

Unit tests with the unit as this page describes it (dv/unit/md; measurement phase of each: an
8x4-MB I, P and B frame, every neighbour ready, BRD_LAT = 7, chroma read latency 40,
reconstruction's coding-final write-back 4 cycles after md's header; the mean is the
steady-state cycles per MB from the fifth MB's header to the last, the longest the longest
header-to-header interval in the same range, and the count of those 27 intervals above the
200-cycle stage budget):

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Test
     - I mean / longest / above
     - P mean / longest / above
     - B mean / longest / above
   * - ``fv_md_multicam``
     - 182.3 / 202 / 1
     - 180.9 / 207 / 2
     - 181.9 / 207 / 2
   * - ``fv_md_sensor``
     - 196.0 / 214 / 1
     - 193.7 / 219 / 2
     - 193.2 / 219 / 3

Every block read of these runs lay inside the lease columns and the belt rows of the MB (the
tests count the reads outside: 0 at both configurations), and every header, write-back and md
to tq word matched the model. With one interpolator per list the same measurement gave B 187.0
/ 215 (multi-camera) and 199.5 / 245 (sensor-node); the second interpolator per list took the B
means to 181.9 and 193.2 and the longest B intervals to 207 and 219. Sensor-node figures are set
by the rows-in-turn chain (`Cycle budget`_; 193 cycles per MB for a B MB whose F work ends
within the loop): MBs above it are Intra16x16 winners whose Intra4x4 cost reaches BJ only late,
Intra4x4 winners whose F best is inter (24 words after the decision) and inter MBs whose F work
still outlasts the loop. The per-MB intervals of the measurement phase are printed with
``+mb_trace``: in the sensor-node B frame the three above the budget are an Intra4x4 winner
(219) and two B inter MBs (201, delivered types 8x16 and B_8x8, and 203, types 16x16 and 16x8),
so B MBs above the 200-cycle budget remain.

The unit tests' chroma model answers in 20 to 80 cycles (40 in the measurement phase), inside
F's other work with or without the context look-ahead, so their figures do not show it; with
``+md_crd_lat=160`` (about a 100-cycle AXI read latency with the crossings and mc's planning)
``fv_md_multicam``'s measurement phase gave I 182.3, P 183.4, B 184.8 cycles per MB (longest
interval 202, 227, 236; run by hand, not in the test list). At the top level at a 100-cycle read
latency (``fv_venc_enc_lat100_multicam``, doc/testplan.rst; 512x64, IDR, P, B) the look-ahead
and the 128-beat CFETCH buffer took P MBs from 346.4 to 200.7 and B MBs from 357.5 to 206.2
core cycles per MB in steady state (I 197.5 both), with every MB bit-exact.

Found and fixed with this bench: ``fv_md_mvp`` counted sub_mb_type 3 (B_Bi_8x8) as 3 bits
instead of len_ue(3) = 5, so that a B_8x8 quadrant could prefer a bi-predicted search choice
over direct where the model chose direct; ``fv_md_breg`` kept its region buffers as one array,
which the synthesis flow refuses (each row is now a register of its own).

Not built: region reuse in ``fv_md_breg`` (every job reads its region).

Timing: an ORFS synthesis of the unit alone (``make synth SYNTH_TOP=fv_md SYNTH_F=rtl/md/md.f
SYNTH_SDC=syn/fv_unit.sdc``: 2,000 ps clock, 500 ps input and output delays, slow corner) of
the unit with the partition-cover reads of ``fv_md_breg``, the loop start at the source copy,
the context wait in loop cycle 5 and the early prediction copies, but before four later
changes (overlapped fills and back-to-back streaming in ``fv_md_breg``, the context taken from
the response itself, the running J_I4 with the early Intra16x16 copies), finished in 1 hour 48
minutes: 714,392 cells, 95,785 um2 (31 percent sequential), worst setup slack +327.1 ps and
total negative slack 0 at the slow corner; the worst paths run from ``fv_md_skip``'s residual
and ``fv_tq_fwd4`` registers into ``fv_tq_quant``'s product stage. The four later changes have
not been synthesized. Earlier runs stopped at the flow's memory limit (the region arrays as one
array) or did not finish.

Decisions and open points
-------------------------

- The Intra4x4 prediction goes to md to tq from I4B, by block rows, early only when the MB is
  intra for certain (F's best Intra16x16 without SKIP) and otherwise after the decision: the
  loop never depends on md owning a write half (a stalled tq cannot make the fixed-schedule loop
  lose a block row), no prediction word is written for an MB that is not intra, and an
  intra-certain MB's header follows its decision within a few cycles (`Cycle budget`_).
- Every MB runs the Intra4x4 loop, from the cycle its source is in the FLB, skip MBs included:
  SKIP is known only at F's result, and starting the loop with the MB rather than after F
  removes F's time from the rows-in-turn chain of the sensor-node configuration.
- The FLB is addressed {half, word} with half 1 at 64..111 (112 words) rather than 96 words with
  an offset add on every port.

- Two sub-stages (F and L): the Intra4x4 loop's 188 cycles and the inter prediction work both
  start from the context response, so one 200-cycle slot cannot hold both in series; in two
  sub-stages md holds two MBs, which the pipeline's in-order rule allows (doc/architecture.rst,
  the designers may split stage 5).
- Chroma reference for the skip test: doc/interfaces.rst gives md no chroma source, while the
  skip test of doc/algorithms-coding.rst quantizes the chroma residual. This page proposes the
  ``md_mc_crd`` port served by mc's chroma fetch (client CFETCH, so the client list of
  doc/mem.rst does not change); mc's page must add the arbitration between md's requests and
  its own. The alternative, a twelfth memory client for md, changes the memory port.
- md reads the belt for every inter candidate, not only for P_Skip and direct as the port table
  of doc/interfaces.rst says: the candidate costs use the exact MC prediction, and the fme to md
  buffer carries only the source.
- The fme to md buffer is released after the copy (cycle 26), so F's holding the MB does not
  hold fme.
- P_Skip's MVD[0] (skip MV minus the 16x16 MVP) is delivered for every P_Skip MB, as doc/tq.rst
  needs for the carrier conversion.
