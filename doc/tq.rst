Transform, quantization and reconstruction (tq)
===============================================

This page is the microarchitecture of the transform, quantization and reconstruction half of
rtl/tq (modules ``fv_tq_*``): stage 6b of the MB pipeline without motion compensation. The
algorithms are those of doc/algorithms-coding.rst (Transform and quantization, The I_PCM bound,
the carrier rules); the interfaces to md, nbr, vlc and dbf are those of doc/interfaces.rst.
Motion compensation (``fv_mc_*``, stage 6a and the luma and chroma interpolation) is a separate
part of the unit; this page fixes only the prediction handoff it feeds (`Interfaces`_).

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Module
     - Latency
     - Function
   * - ``fv_tq_fwd4``
     - 2
     - 4x4 forward core transform, one whole block (16 samples) per cycle; stage 1 rows,
       stage 2 columns
   * - ``fv_tq_quant``
     - 3
     - quantization of 16 lanes: product W x MF; magnitude plus rounding (one three-input add);
       shift by qbits, clamp to 2063, sign. Modes: 4x4, AC (lane 0 forced to 0), DC (class a,
       2 f, qbits + 1), zero (skip MBs)
   * - ``fv_tq_dequant``
     - 2
     - scaling of 16 lanes: product c x v; shift and rounding by mode (4x4, luma DC of clause
       8.5.10, chroma DC of clause 8.5.11.2), saturation to 18 bits
   * - ``fv_tq_inv4``
     - 4
     - inverse core transform with (x + 32) >> 6; rows (two stages), then columns (two stages)
   * - ``fv_tq_had4``
     - 4
     - 4x4 Hadamard of the Intra16x16 DC terms, forward (final >> 1) or inverse
   * - ``fv_tq_had2``
     - 2
     - 2x2 Hadamard of the chroma DC terms (forward and inverse are the same transform)
   * - ``fv_tq_blk4``
     - 5 / 12
     - block pipeline for the Intra4x4 loop of md: residual and prediction in; levels after 5
       cycles, reconstructed samples after 12 cycles; one block per cycle
   * - ``fv_tq_bits``
     - 7
     - length bound BLK of one residual_block_cavlc (CT bound, trailing-one signs, exact level,
       total_zeros and run_before lengths) and TotalCoeff, one block per cycle
   * - ``fv_tq_bound``
     - 2 after the last block
     - header bits, coded_block_pattern, carrier conversion, BITS and the I_PCM decision
   * - ``fv_tq_qp_tab``
     - 0
     - QP_DIV6, QP_MOD6 and the chroma QP table (constant tables, no divider)
   * - ``fv_tq_mbdp``
     - fixed schedule
     - MB datapath, forward pass: input buffers, strip registers, fwd4, Hadamards, quant, level
       store, copy to vlc's buffer, bits and bound
   * - ``fv_tq_mbinv``
     - fixed schedule
     - MB datapath, inverse pass: DC scaling, dequant, DC substitution, inv4, reconstruction,
       dbf buffer writes, edges, PCM write cycles
   * - ``fv_tq_mb``
     - 109 cycles per MB
     - stage control: handoffs, scoreboard wait, nbr query, carrier tracking, output records

Every datapath module is fully pipelined without back-pressure: a sideband travels with each
block, valid bits are reset, data registers load only with a valid block. Arithmetic is two's
complement on unsigned vectors with explicit sign extension; products keep the low bits of the
two's complement product, which are exact because every product fits its width.

Block diagram
-------------

::

        md_tq_wr_*  --> [src RAM 2x24x128] ----+
                    --> [intra pred RAM]  --+  |        (half = address MSB)
        mc_tq_wr_*  --> [inter pred RAM]  --+--+--> residual row (16 lanes)
                                               |        |
                                               |   [F strip regs x2] -> block emit
                                               |        |
                                               |     fwd4 --+--> WD / chroma DC regs
                                               |        |   |      |          |
                                               |        |   |    had4 fwd   had2 fwd
                                               |        v   v      v          v
                                               |       quant (24 blocks + 3 DC blocks)
                                               |        |
                                               |   [level store 27x192] --> zig-zag --> tq_vlc_wr_*
                                               |        |        \
                                               |      bits ----> bound --> decision (PCM, cbp)
                                               |        |
                                               |   had4 inv / had2 inv -> dequant (DC) -> dcY, dcC
                                               |        |
                                               |   level store -> dequant -> DC subst -> inv4
                                               |                                  |
                                               +--> [pred strip] ---> Clip1(pred + r) or source
                                                                                  |
                                                         [out strip] --> tq_dbf_wr_*, edges

Block latency of the Intra4x4 loop
----------------------------------

``fv_tq_blk4`` takes one 4x4 block per cycle (9-bit residual, 8-bit prediction, QP, intra
flag) and returns:

- the 16 levels, position order, **5 cycles** after the input (fwd4 2 + quant 3);
- the 16 reconstructed samples **12 cycles** after the input (+ dequant 2 + inv4 4 +
  reconstruction 1).

The reconstruction latency, 12 cycles, is the part of the serial Intra4x4 loop that tq
contributes per block; md's prediction and mode search add theirs. The prediction is carried in
a delay line inside the module, so the caller presents it with the residual. Stages hold at
most one add level: the widest is the three-input rounding add of quant stage 2 (31 bits);
the last inv4 stage adds three terms of 22 bits; fwd4 holds two adds of at most 15 bits per
stage. Multiplies have a stage of their own: by a 14-bit table constant (quant stage 1) and by
a 5-bit table constant (dequant stage 1).

MB schedule
-----------

``fv_tq_mbdp`` runs every MB on one fixed schedule, counted by ``tq_cyc`` from the first cycle
of the run state (cycle 0). Nothing in the schedule waits: every pipeline has a fixed latency,
and all waits are outside the run (header, scoreboard, prediction, free output halves, nbr
response, output handshakes).

Read order. The 24 source and prediction words of an MB are read in *strip order*: luma
strips 0..3 (rows 4s..4s + 3, words 4s..4s + 3), chroma strip 4 (Cb rows 0..3 and Cr rows 0..3:
words 16, 17, 20, 21) and chroma strip 5 (words 18, 19, 22, 23). A strip holds four 4x4
blocks; emission index e = 4s + b: luma raster blocks (x = b, y = s), then Cb0 Cb1 Cr0 Cr1,
Cb2 Cb3 Cr2 Cr3. A chroma strip covers four rows of Cb and Cr, which are exactly four rows of
dbf's interleaved CbCr buffer.

.. list-table:: Forward pass and decision
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - 0 .. 23
     - read source and prediction word of strip-order index ``tq_cyc``
   * - 1 .. 24
     - residual row (16 lanes of source minus prediction) into strip buffer ``s mod 2``
   * - 5 + e
     - emission of block e (e = 0..23) from the completed strip; fwd4 input at 6 + e
   * - 8 + e
     - fwd4 output: DC term captured (luma WD, chroma DC); quant input
   * - 28 / 31, 32
     - had4 forward of WD (output 32); had2 forward of Cb (output 33) and Cr (output 34)
   * - 32, 33, 34
     - quant input of the luma DC, Cb DC and Cr DC blocks
   * - 11 + e, 35, 36, 37
     - quant outputs: level store write (address FV_CBLK_*), fv_tq_bits input
   * - 35 / 36, 37
     - had4 inverse of the luma DC levels (output 39); had2 inverse of Cb and Cr (38, 39)
   * - 38, 39, 40
     - dequant of the Cb DC, luma DC and Cr DC values (outputs 40, 41, 42: dcC, dcY)
   * - 12 + 2k
     - level store read for the copy, k = 0..26 (emission order, then luma, Cb, Cr DC)
   * - 13 .. 66
     - copy into vlc's buffer: word 2b + c holds scan indices 8c..8c + 7 of block b
   * - 18 + e, 42, 43, 44
     - fv_tq_bits outputs: BLK and TotalCoeff per block into fv_tq_bound
   * - 45
     - all blocks presented (``tq_fin``)
   * - 47
     - decision event: I_PCM, coded_block_pattern, converted kind

.. list-table:: Inverse pass (T = 67)
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - T + e
     - level store read of block e (e = 0..23)
   * - T + 1 + e
     - dequant input (4x4 mode); output at T + 3 + e, lane 0 replaced by dcY (Intra16x16
       luma) or dcC (chroma)
   * - T + 7 + e
     - inv4 output: residual (saturated to 10 bits, which leaves Clip1(pred + r) unchanged)
       into residual strip ``s mod 2``
   * - T + 7 + 4s + k
     - read prediction (or, for I_PCM, source) word k of strip s; data at T + 8 + 4s + k into
       the prediction strip; for I_PCM the source word is also written into vlc's buffer at its
       FV_SRCW address (after the level copy, which ends at 66)
   * - T + 12 + 4s
     - reconstruction of strip s: 64 samples Clip1(pred + r), or the source for I_PCM
   * - T + 13 .. T + 36
     - dbf buffer writes, word j = 4s + k, one per cycle; reconstructed edges captured
   * - 104
     - last cycle of the run

Budget. Per MB the control spends 1 cycle accepting md's header (idle), at least 1 cycle in
the wait state (scoreboard and inter prediction), 105 cycles of schedule (0..104), at least 1
cycle for the nbr response and at least 1 cycle to hand over the two headers and the write-back:
**109 cycles per MB** when nothing downstream stalls, against the 200-cycle stage budget of
doc/architecture.rst (91 cycles of margin). The run could overlap the forward pass of one MB
with the inverse pass of the previous one if the budget ever required it; the level store,
strip buffers and dequant are each used in one pass only, except the dequant's three DC jobs,
which sit at cycles 38 to 40.

Quantization and DC paths
-------------------------

- QP: luma blocks and the luma DC block use QP_row (FV_MBH_QP); chroma blocks and the chroma DC
  blocks use QPc = Table 8-15 (Clip3(0, 51, QP + CQPO)) with CQPO from the frame-parameter table
  entry of the MB's tag. Rounding: F_INTRA for FV_MBK_I4 and FV_MBK_I16 (and I_PCM), F_INTER
  for every other kind.
- Intra16x16: luma blocks are quantized in AC mode; WD[i][j] is the DC term of the block at
  (x = 4j, y = 4i); YD = (H WD H) >> 1 is quantized in DC mode. Other kinds: all 16 positions;
  the luma DC block is quantized with zero forcing and coded nowhere.
- Chroma: AC mode for the eight blocks; c = [[W0, W1], [W2, W3]] per component, YC = H2 c H2
  quantized in DC mode (lanes 0..3).
- Skip kinds (P_Skip, B_Skip): every level is forced to zero (md's skip test guarantees it);
  reconstruction is the prediction.
- Inverse: dcY = clause 8.5.10 scaling of H c H (LevelScale = 16 v[r6][a]); dcC =
  ((f LevelScale) << QPc/6) >> 5; every 4x4 block d = (c v) << QP/6 with lane 0 replaced by the
  DC value for Intra16x16 luma and for chroma.

Size bound and I_PCM
--------------------

``fv_tq_bits`` computes BLK per block exactly as doc/algorithms-coding.rst (The I_PCM bound)
defines it: CT is the longest Table 9-5 entry over the four nC columns (exact nC = -1 entry for
chroma DC), then TrailingOnes sign bits, the level lengths with the suffixLength adaptation of
clause 9.2.2 (the first non-trailing level reduced by 2 when TrailingOnes < 3), total_zeros
(Tables 9-7, 9-8, 9-9a) and run_before (Table 9-10). Kinds: 16 coefficients (4x4 and luma DC,
zig-zag order), 15 coefficients (AC blocks: scan indices 1..15), chroma DC (c0..c3).

``fv_tq_bound`` adds len_ue(mb_type) (Intra16x16: with the final cbp), sub_mb_type lengths,
the prediction bits (16 x (1 or 4) + len_ue(intra_chroma_pred_mode) for Intra4x4;
len_ue(intra_chroma_pred_mode) for Intra16x16; len_se of every used mvd component for inter
kinds, lists by PD), len_ue of the coded_block_pattern codeNum (Table 9-4, Intra_4x4 column
for Intra4x4, Inter column otherwise; not for Intra16x16), QPD (11 for the carrier, else 1,
when mb_qp_delta is present) and the coded blocks: luma quadrants by their cbp bits (Intra16x16:
the DC block always, the 16 AC blocks when CodedBlockPatternLuma is 15), both chroma DC blocks
when CodedBlockPatternChroma >= 1, the eight AC blocks when it is 2. ``BITS > 3200`` selects
I_PCM. A non-carrier skip MB has no macroblock_layer and never falls back.

Carrier. ``fv_tq_mb`` keeps one *pending carrier* flag per group row (FV_MBH_GROW). At the
header of a column-0 MB the candidate flag is FV_MBF_QPD; at a later column it is the row's
pending flag. The candidate is the carrier unless it falls back to I_PCM, in which case the
pending flag stays set for the next MB of the row. A carrier P_Skip is coded as P_L0_16x16 with
MVD[0] as md delivers it, a carrier B_Skip as B_Direct_16x16; a carrier of another
non-Intra16x16 kind with cbp 0 gets cbp 16 (both chroma DC blocks coded with TotalCoeff 0).
The conversion happens before the bound, so the bound counts the converted MB.

Outputs. FV_TVH: MBK final (FV_MBK_IPCM after a fallback; the converted kind otherwise), PT
and PD after the conversion, SPT, REF, MVD, I16M, I4C, CIM from md, CBP (0 for skip and
I_PCM), NNZ[27] (TotalCoeff per block; 16 for I_PCM), NA and NB from nbr. The MBH copy in FV_TVH,
FV_TDH and FV_NWC carries FV_MBF_QPD = 1 exactly for the row's actual carrier (tq clears it on a
candidate that fell back and sets it on the MB that inherits the role), so vlc knows where to
leave the carrier's insertion point. FV_TDH: NZ[16] (1 for I_PCM). FV_NWC: PCM, NNZ[24]
(16 for I_PCM, the AC count for Intra16x16 luma), edges of the written reconstruction.

Interfaces
----------

All handoffs follow doc/interfaces.rst (Stage handoff). Buffers instanced in tq:

- md to tq (FV_MDB map): two ``fv_ram_1r1w`` of 64 x 128 bits with the half as address MSB, one
  for the source words (0..23) and one for the intra prediction words (24..47), so that source
  and prediction are read in the same cycle.
- mc to tq (inter prediction, internal to the unit): ``mc_tq_wr_en``, ``mc_tq_wr_half``,
  ``mc_tq_wr_addr`` (FV_SRCW_AW bits), ``mc_tq_wr_data`` (the MB's luma and chroma prediction
  in FV_SRCW layout, bi-prediction averaged), header stream ``mc_tq_hdr_valid``,
  ``mc_tq_hdr_ready``, ``mc_tq_hdr_data`` (FV_MBH of the MB), release ``mc_tq_rel``; same
  ownership rules as a stage handoff, one ``fv_ram_1r1w`` of 64 x 128 bits. mc delivers one
  prediction for every MB whose kind is FV_MBK_P_SKIP or above (every inter kind, skip and
  direct included), in MB order; intra MBs have none.
- tq to vlc and tq to dbf: tq writes the halves through ``tq_vlc_wr_*`` and ``tq_dbf_wr_*`` and
  keeps a free count per consumer (2 after reset, minus header transfers, plus releases one cycle
  after the pulse). An MB starts only when both counts are at least 1.

Streams to nbr: ``tq_nbr_nq_*`` (sent when the run starts, after ``nbr_sb_cf_nxt[TAG] > DEP``
or DEPV = 0), ``tq_nbr_nr_*`` (captured during the run), ``tq_nbr_wc_*`` (offered with the two
headers). All valids come from registers; ``md_tq_hdr_ready`` and ``mc_tq_hdr_ready`` depend
only on tq's state, free counts and the scoreboard, never on the valid they answer.

Stage control states: IDLE (accept md's header when both output halves are free), WAIT
(scoreboard; inter prediction header), RUN (schedule 0..104), NNR (nbr response), OUT (headers
to vlc and dbf and the write-back; on completion release md's half and, for inter kinds, mc's
half).

Checkers
--------

dv/assert/tq/fv_tq_chk.sv, bound by dv/assert/tq/fv_tq_bind.sv to every fv_tq_mb: known
control values, state range, valid and data held until the transfer on every stream, per-half
ownership models of the four handoffs (writes only to the producer's write half and never to a
half the consumer owns, no write while the header is offered, reads only of owned halves,
releases only of owned halves), one nbr response per query, and the query only after the
scoreboard wait. The common cells carry their own checkers (dv/assert/common).

Decisions and open points
-------------------------

- Full-block datapath (16 lanes per cycle) instead of one row per cycle: it gives the Intra4x4
  loop its 12-cycle block latency and lets the MB datapath reuse the same modules.
- The carrier flag in the output MBH copies (above) is tq's choice where doc/interfaces.rst
  does not say how vlc learns that a column-0 MB fell back to I_PCM and a later MB carries
  mb_qp_delta.
- A carrier P_Skip at a column above 0 needs mvd = skip MV - 16x16 MVP. doc/interfaces.rst says
  md delivers MVD zero for skip kinds; tq uses MDR MVD[0] as given, so md must deliver that
  difference in MVD[0] for every P_Skip for the conversion to be right.
- ``fv_tq_bits`` computes its counts with adder trees, OR trees and log-depth priority
  encoders; its two suffixLength stages each hold a chain of eight small steps, and the
  dequant's luma DC rounding stage holds one add of 28 bits plus a shift: these are the paths to
  watch when the unit is synthesized.
- Not run yet: synthesis and timing of the unit, the committed unit testbench, formal.
