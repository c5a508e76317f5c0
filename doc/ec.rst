CAVLC coder and NAL packer (ec)
===============================

This page is the microarchitecture of rtl/ec: the CAVLC coder (modules ``fv_vlc*``, prefix
vlc), stage 7 of the MB pipeline, and the NAL packer (``fv_nal_*``, prefix nal), which works
off the pipeline on the rows in staging memory. The syntax, the CAVLC rules, the carrier rule,
I_PCM and the skip runs are those of doc/algorithms-coding.rst; the records and signals are
those of doc/interfaces.rst (reconstruction to CAVLC; CAVLC, row staging and the NAL packer;
memory-port client interface); the row staging slot and the bitstream ring are those of
doc/formats.rst.

.. contents::
   :local:
   :depth: 1

Status
------

The CAVLC coder (``fv_vlc`` and its submodules) is written, lint-clean in both shipped
configurations and passes the designer's smoke simulations (below). Of the NAL packer, three
building blocks are written and pass smoke simulations: the parameter-set and slice-header
generator ``fv_nal_hdr``, the start-code and emulation-prevention stage ``fv_nal_ep`` and the
bitstream ring writer ``fv_nal_ring``; the row joiner and the packer top (row queues, slice
order, slot release, slice-done records) are not written yet (`NAL packer`_ fixes their
interfaces and structure). Unit tests in ``make test``: ``fv_vlc_res`` (residual coder),
``fv_vlc`` (the whole coder), ``fv_vlc_pack`` (bit packer and staging writer with fv_nal_ep and
fv_nal_ring) and ``fv_vlc_pack_hdr`` (the same with fv_nal_hdr's parameter sets and slice
headers).

Block diagram
-------------

::

    tq_vlc_hdr (FV_TVH) ---+
    tq_vlc_wr (FV_TVB) --> |  fv_vlc_mb                 elements     fv_vlc_res
    sch_ftab ------------> |  TVB ping-pong RAM   -----------------> S1 S2 walker L1..L4 --+
                           |  MB sequencer                           R1 -> run FIFO ------+|
                           +--+-------------+                                   pairs    ||
                              | row begin   | row end                                    vv
                              v             v                    fv_vlc_pack  P1 P2 P3 P4 P5
                           +-----------------------------------------------+  write FIFO
                           |   (records)                                    +--> STGW aw / w
                           |                                                <--- STGW b
                           +--> vlc_nal_row (FV_ROWR), vlc_rc_sz (FV_RCS), vlc_sch_ovf

``fv_vlc`` instantiates the three stages in series and packs the records of its interfaces
(FV_MRQ for STGW, FV_RCS, FV_ROWR). The three stages speak one in-order stream: fv_vlc_mb
sends *elements* (a raw pair or a residual block), fv_vlc_res turns them into *pairs* (code,
length, command tag), fv_vlc_pack appends the pairs to row bit streams. Commands travel in the
same stream, so their order with the bits is exact without any side counting.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Module
     - Lines
     - Function
   * - ``fv_vlc``
     - 393
     - CAVLC coder top: fv_vlc_mb, fv_vlc_res, fv_vlc_pack; record packing
   * - ``fv_vlc_mb``
     - 734
     - handoff consumer (FV_TVB buffer in fv_ram_1r1w, header FIFO of two), macroblock_layer
       sequencer, skip runs, carrier, row records
   * - ``fv_vlc_mbdec``
     - 405
     - combinational syntax values for the sequencer: mb_type, ue(v)/se(v) codes, mvd and
       block masks, next block and its nC
   * - ``fv_vlc_res``
     - 818
     - residual_block_cavlc: coeff_token, trailing-one signs, levels, total_zeros, run_before
   * - ``fv_vlc_pack``
     - 705
     - four row contexts, bit packer, beat assembly, slot header and I_PCM point table, STGW
       writes, row-done order, MB sizes
   * - ``fv_nal_hdr``
     - 365
     - SPS, PPS and slice header as (code, length) pairs, one syntax element per cycle
   * - ``fv_nal_ep``
     - 89
     - start codes and emulation prevention, one output byte per cycle
   * - ``fv_nal_ring``
     - 294
     - ring writer: 256-byte block bursts, wraparound, free-space check against RD_PTR, stall
       event, slice done after the last write response
   * - ``fv_vlc_ctok``
     - table
     - Table 9-5 (coeff_token), generated
   * - ``fv_vlc_ztab``
     - table
     - Tables 9-7, 9-8, 9-9 (a) (total_zeros) and 9-10 (run_before), generated
   * - ``fv_vlc_cbpt``
     - table
     - Table 9-4 inverse (coded_block_pattern to codeNum), generated

Line counts include headers, declarations and comments; every module has less than 600 lines
of logic (fv_vlc_mb: 649 non-comment lines, of which about 140 are parameters, ports and
declarations).

Tables' origin. ``rtl/ec/fv_vlc_tables.py`` holds the standard's Tables 9-4, 9-5, 9-7, 9-8,
9-9 (a) and 9-10 as typed bit strings (ITU-T Rec. H.264, clause 9.1.2 and 9.2), checks that
every variable-length table is prefix free and that Table 9-4 is a permutation, and writes the
three table modules as case statements (then formatted with the project's Verible flags).
Run it from the repository root: ``python3 rtl/ec/fv_vlc_tables.py``.

Commands of the pair stream
---------------------------

A raw element's tag is a packer command (``PK_*`` in fv_vlc_pack and fv_vlc_mb); blocks leave
fv_vlc_res with tag 0.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Command
     - Tag
     - Action in fv_vlc_pack
   * - DATA
     - 0
     - append the code; count it in the MB size
   * - MBSEL
     - 1
     - select the row context code[1:0] (the MB's group row) for the following pairs
   * - ROWBEG
     - 2
     - start a row in the context: take the row-begin record (slot address, size, body offset
       32 + 16 ceil(W_mb / 4)); waits until P1..P5 are empty, because P5 still reads the
       context of the previous row in the same context
   * - QPD
     - 3
     - record the context's bit count as QPD_POS (the carrier's mb_qp_delta is left out)
   * - ALIGN
     - 4
     - record an I_PCM byte-align point: write the bit count as entry PCM_COUNT of the slot's
       I_PCM point table (slot offset 32 + 4 i) and count it
   * - ROWEND
     - 5
     - flush the partial word and beat, write the 32-byte header with the row-end record, push
       the row-done record behind the header's write response
   * - DATA_NC
     - 6
     - append the code without counting it (mb_skip_run)
   * - MBEND
     - 7
     - emit the MB's size event (FV_RCS) with the argument {tag, channel, position}

fv_vlc_mb: macroblock_layer sequencer
-------------------------------------

The header FIFO holds the headers of the halves vlc owns (at most two); the MB at its head is
coded from the FIFO output, and its half is released (``tq_vlc_rel``) after its last element.
One element per cycle, in this order (the states of the sequencer):

#. MBSEL with the group row; at the row's first MB, the slot address STGB + slot x STGSZ by
   four shift-and-add steps (one 24-bit add each), then ROWBEG with the row-begin record.
#. Skipped MB (P_Skip, B_Skip): only the row's skip count grows; MBEND (size 0).
#. Coded MB: in P and B slices, if the row already had a coded MB, ue(skip run) as DATA_NC;
   the first coded MB of a row records LEAD instead. ue(mb_type) (Tables 7-11, 7-13, 7-14,
   from MBK, PT, PD, I16M and CBP); I_PCM: ALIGN and 96 raw pairs of four samples from the
   buffer words 0..23; sub_mb_type x 4 (P_8x8: 0; B_8x8: 0 direct, PD + 1 otherwise);
   Intra4x4: 16 modes (1 or 4 bits) and ue(intra_chroma_pred_mode); Intra16x16:
   ue(intra_chroma_pred_mode); inter: se(mvd) of the used components, L0 of all partitions,
   then L1, x before y (a 16-bit mask and a lowest-set-bit encoder skip unused slots); me(cbp)
   (Intra_4x4 column for I_NxN, Inter column for inter MBs); mb_qp_delta: the carrier's QPD
   command, otherwise se(0); the coded residual blocks; MBEND.
#. At the row's last MB, ROWEND with the row-end record: LEAD and TRAIL (a row without coded
   MB: LEAD = W_mb, TRAIL = 0), MB_COUNT, ROW_QP, END_QP, CARRIER, the FV_RWF flags from the
   MB header, SEQ (a per-channel row counter in vlc).

Carrier. Per group row, vlc keeps whether the row needs a carrier (its first MB is not in the
first row of its slice, FV_MBF_SLC_ROW0 = 0) and whether it has been coded; the first non-I_PCM
MB of such a row is the carrier. tq has already converted it so that mb_qp_delta is present.

Residual blocks and nC. The coded blocks form a 27-bit mask in coding order (Intra16x16 DC,
luma 0..15 by CodedBlockPatternLuma, Cb and Cr DC when CodedBlockPatternChroma > 0, eight AC
blocks when it is 2); a lowest-set-bit encoder walks it. A block with NNZ 0 goes out at once
with zero levels; a coded block takes two buffer reads (words 2b and 2b + 1), a chroma DC block
one. AC blocks are shifted by one coefficient (the buffer holds scan index 0 as zero). nC
follows clause 9.2.1: the left and upper blocks inside the MB from the header's NNZ, outside
from NA and NB (FV_NNR order) when AVL says the neighbor is available; (nA + nB + 1) >> 1 with
both, the one available, else 0; chroma DC is nC = -1.

fv_vlc_res: residual_block_cavlc
--------------------------------

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - input register: levels to sign and 12-bit magnitude, nonzero and unit masks (limited to
       the block's coefficient count), nC column
   * - S2
     - TotalCoeff (popcount adder tree), the three highest nonzero coefficients by three
       log-depth highest-bit encoders, the position after the last nonzero one
   * - walker
     - first cycle of a block: coeff_token (fv_vlc_ctok) with the TrailingOnes signs appended,
       total_zeros into R1; then one nonzero coefficient per cycle, highest position first
       (highest-bit encoder, clear, one-hot magnitude select); raw elements pass in one cycle
   * - L1
     - suffixLength: the only loop of the level path (compare with 3 << (suffixLength - 1),
       increment); initialized by the coeff_token element
   * - L2
     - levelCode = 2 (Abs(level) - 1 - first) + sign (first: the level after fewer than three
       trailing ones)
   * - L3
     - escape decision (level_prefix 14 with a 4-bit suffix at suffixLength 0, 15 with a 12-bit
       suffix), prefix and suffix
   * - L4
     - code and length of the level pair
   * - R1
     - run_before of the previous coefficient (zerosLeft = its position minus the nonzero
       coefficients below it), fv_vlc_ztab lookup, greedy packing of total_zeros and
       run_before codes into pairs of up to 32 bits, run FIFO (eight entries)
   * - output
     - the level path's pairs, then the block's run FIFO entries (drain), into fv_skid
..

Trailing ones produce no level pair (their signs are in the coeff_token pair). A block with
total_zeros coded always has run FIFO entries; the last one carries end-of-block. In the rare
case where a block's final code does not fit the pending pair, R1 pushes twice over two cycles.

fv_vlc_pack: bit packer and staging writer
------------------------------------------

Four row contexts (the rows of a group are coded interleaved, MB by MB). Per context: fill of
the partial 32-bit word, body bit count, QPD_POS, PCM count, slot base, size and body offset
(P1 side); partial word (P4); beat buffer, word index, beat offset, overflow flag (P5).

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P1
     - command decode; fill + length (one 6-bit add, the only loop); bit count; word-complete
       flag
   * - P2
     - left alignment of the code in 32 bits (shift by 32 - length)
   * - P3
     - placement in a 64-bit window after the fill (shift by the fill)
   * - P4
     - OR into the context's partial word; a completed 32-bit word goes on
   * - P5
     - byte order (first stream byte at the lowest address), beat assembly, body beat writes,
       I_PCM table entries, ROWEND sequence (last beat, header beats), write FIFO
..

Writes are single-beat bursts of FV_MEM_BEAT_B bytes; the beat follows its request's transfer.
Body strobes stop at the slot end; a body word past the slot end is dropped and the row is
reported with RWF_OVF and ``vlc_sch_ovf``. A marker FIFO (one entry per write request) follows
the in-order write responses; the row-done record leaves after the response of its last header
beat, so nal never reads a row before all its staging writes are complete.

Throughput
----------

Per MB, in cycles (fv_vlc_mb issue; fv_vlc_res and fv_vlc_pack overlap with it):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - MB type
     - Cycles in fv_vlc_mb
   * - P_Skip, B_Skip
     - 4 (select, body, MBEND, release), + 6 at a row start, + 1 at a row end
   * - I_PCM
     - 6 + 97 (alignment point and 96 sample pairs)
   * - Intra4x4
     - 8 + 16 (modes) + per coded block 3, per zero block 1
   * - Intra16x16
     - 8 + Intra16x16 DC block + per coded block 3, per zero block 1
   * - P and B inter
     - 8 + 4 (8x8 sub types) + mvd components (2 per list and partition) + blocks as above
..

fv_vlc_res needs 1 + TotalCoeff walker cycles per block and emits 1 + (TotalCoeff -
TrailingOnes) + ceil(run bits / 32) pairs; fv_vlc_pack takes one pair per cycle. A fully
coded dense MB (24 coded 4x4 blocks, 200 nonzero levels) therefore needs about 270 cycles in
fv_vlc_res; the handoff's second half and the FIFOs absorb such bursts.

Measured (designer's smoke simulations, build folder only; random MB kinds including 10 %
I_PCM, no memory back-pressure, 100-cycle write responses, fv_vlc with its checkers bound):
about 61 to 68 cycles per MB at 1/24 nonzero density, 76 to 93 at 3/24 and 115 to 148 at
8/24 (about 130 nonzero levels per MB) for P, B and I frames. The handoff writer of the smoke
test needs 54 cycles per MB and limits the sparse cases. fv_vlc_res alone with no
back-pressure: 144,933 cycles for 17,500 blocks with 111,724 nonzero levels and 2,500 raw
elements (132,831 pairs, 0.92 pairs per cycle). These are not the requirements' 1280x720
performance figures, which need the top-level perf tests.

Timing
------

Each stage is designed for one 32-bit add plus routing at 2 ns: priority encoders are
suffix-OR networks, population counts adder trees, one-hot selections AND-OR trees (synthesis
runs without logic restructuring). Paths to watch when ``make synth`` first runs (not run
yet): the nC path of fv_vlc_mb (lowest-set-bit encoder of the block mask, block number, 27:1
NNZ multiplexer, one 6-bit add) and its ue(v) path (mvd select, negate, increment, leading-one
encoder), both into the element register; the R1 stage of fv_vlc_res (two 5-bit subtracts,
table, 32-bit shift by up to 11 and OR); the 40-bit address add in P5 of fv_vlc_pack.

NAL packer
----------

``fv_nal_hdr`` takes a request (SPS, PPS or slice; the frame-parameter and slice fields) and
emits one syntax element per cycle as a pair, absent elements costing a cycle without a pair:
SPS and PPS with the fixed values of doc/algorithms-coding.rst (frame cropping from the visible
size), rbsp_trailing_bits from its own bit position; the slice NAL header byte and
slice_header() (IDR, P and B variants, dec_ref_pic_marking, deblocking fields when the idc is
not 1). ``fv_nal_ep`` sits on the byte stream: a holding register, the start code before a
byte marked first, 0x03 before a byte of at most 3 after two zero bytes, the zero count
restarting at each start code; its input ready depends only on its registers and the output
ready.

``fv_nal_ring`` writes one slice at a time. It keeps each channel's internal offset W,
gathers the slice's bytes into a burst buffer that holds one 256-byte aligned block of the
ring (a burst therefore never crosses a 256-byte boundary, nor the ring end), issues the burst
only when its byte count fits the free space (RD_PTR - W - 1) mod S (the channel's stall
event once per waiting burst), and reports the slice with the offset after its last byte
after the response of its last burst. Its ring configuration inputs (base and size with the
slice, the read pointers as a per-channel vector, the size-write pulse) are to be connected to
the register file's copies, which doc/sched.rst leaves to the register file.

The rest is not written yet. Its interfaces are doc/interfaces.rst's (``vlc_nal_row`` is produced by
fv_vlc as specified; ``nal_sch_free``, ``nal_sch_sdn``, ``nal_sch_stall``; clients STGR and
BSW). Planned structure, following the architecture (section 7) and the context-RAM fields of
doc/formats.rst (PK_*):

* per-channel row queues (FV_ROWR records, one RAM, per-channel pointers), rows in raster order
  per channel; a channel with a full ring is skipped, its packer state saved to the context;
* ``fv_nal_hdr``: SPS, PPS (at IDR and on request) and slice header as pairs from the frame
  parameters; ``fv_nal_join``: STGR reads of the row body and I_PCM table, the join of
  doc/formats.rst (ue(pend + LEAD), se(ROW_QP - qp_prev) at QPD_POS, zero bits to the byte
  boundary at each I_PCM point, final ue(pend), rbsp_slice_trailing_bits), through a packer like
  fv_vlc_pack's P1..P4;
* ``fv_nal_ep``: start codes and emulation prevention on the byte stream with the zero count
  per channel (so it carries across the ring wrap and across row joins);
* ``fv_nal_ring``: beats into the ring with wraparound (bursts of at most 256 bytes, never
  across a 256-byte boundary), free space from CH_BS_RD_PTR, slice published and SLICE_DONE
  after the last write response.

Verification
------------

Run by the designer in a private build folder (not part of the project): fv_nal_hdr against a
C++ model of the three syntax structures (3,000 random requests: cropping, all frame types,
IDR, deblocking idc 0..2, negative offsets, output back-pressure); fv_nal_ep against a model of
the insertion rule (300 NAL units rich in zero bytes, back-pressure on both sides);
fv_nal_ring with 128-bit beats against a ring model (300 slices on three channels with rings of
512, 768 and 1,280 bytes, a software reader that checks every published byte and moves
RD_PTR, fast and slow readers so that bursts wait for space, random write-response delays;
burst alignment, 256-byte rule, strobes, w_last and WPTR checked); a C++
model of
residual_block_cavlc against fv_vlc_res (20,000 random elements per seed: all four nC
columns, chroma DC, AC blocks, levels up to 2,063, raw pairs, output back-pressure); fv_vlc_pack
against a memory model (interleaved rows, ROWBEG/QPD/ALIGN/ROWEND, overflow, random
write-response delays and back-pressure); fv_vlc as a whole against a C++ macroblock_layer
model (I, P and B frames, every MB kind, all partition types and directions, carriers, I_PCM,
skip runs, nC from random neighbor counts; body bits, slot header, I_PCM table, row records and
size events compared), with fv_ec_chk and the common-cell checkers bound. All of them were
built with ``--x-assign unique --x-initial unique`` and run with ``+verilator+rand+reset+2``;
the multi-camera and sensor-node parameter sets of fv_vlc both ran. The project's
unit tests (test plan: ``fv_vlc_res``, ``fv_vlc``, ``fv_vlc_pack``, ``fv_vlc_pack_hdr``) are
written from the specification against the reference model.

Bound checker ``dv/assert/ec/fv_ec_chk.sv`` (bound to every fv_vlc by
``dv/assert/ec/fv_ec_bind.sv``): stream stability of the header, element, pair, row-record,
STGW request and beat, and row-done streams; pair lengths at most 32; LEAD + TRAIL at most the
MB count; at most two owned halves and releases only of owned halves; each beat after its
request, w_last on every beat, responses never ahead of beats; one size event per MB, never
ahead of its header; cover points on back-pressure of each stream. The FIFOs, skid buffers and
RAMs carry the common-cell checkers.
