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
configurations and passes the designer's smoke simulations (below). The NAL packer (top
``fv_nal``, file list ``rtl/ec/nal.f``) is written: sequencer, row joiner, bit packer and
slice-table writer around the three earlier blocks ``fv_nal_hdr``, ``fv_nal_ep`` and
``fv_nal_ring``; it is lint-clean (Verilator -Wall, slang) in both configurations, Yosys
read_slang elaborates it without latch, loop or driver error, and it passes smoke simulations
run in a private build folder (`NAL packer`_); it is connected at the top level
(rtl/top/fv_venc_pipe.v) and moves one memory beat per cycle end to end. One limit is open: the
slice-state save and restore of the context record's PK_* fields is not built (ring space is
reserved per slice instead, `NAL packer`_, admission). Unit tests in
``make test``: ``fv_vlc_res`` (residual coder), ``fv_vlc`` (the whole coder), ``fv_vlc_pack``
(bit packer and staging writer with fv_nal_ep and fv_nal_ring), ``fv_vlc_pack_hdr`` (the same
with fv_nal_hdr's parameter sets and slice headers), ``fv_nal_multicam`` and ``fv_nal_sensor``
(the packer top, `Verification of the packer`_).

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
     - 367
     - SPS, PPS and slice header as (code, length) pairs, one syntax element per cycle
   * - ``fv_nal_ep``
     - 409
     - start codes and emulation prevention, one beat per cycle
   * - ``fv_nal_ring``
     - 340
     - ring writer: 256-byte block bursts, wraparound, free-space check against RD_PTR, stall
       event, discard of a dropped slice's blocks, slice done after the last write response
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
   MB header, SEQ (a per-channel row counter in vlc, incremented per row-end record and set to
   0 at the rising edge of the channel's CH_CTRL.EN, register copy ``sch_reg_ch_en``, which
   software raises only with no frame of the channel in flight, doc/sched.rst).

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

The packer works off the MB pipeline on the rows in staging memory. It takes the row-done
records of fv_vlc (``vlc_nal_row``, FV_ROWR), packs each channel's rows in slice order into
Annex B NAL units and writes them into the channel's bitstream ring (client BSW); it reads
the slots through client STGR, releases each slot after reading it (``nal_sch_free``), writes
the slice-table record and reports every slice to sch (``nal_sch_sdn``, FV_SDN) and every
ring stall (``nal_sch_stall``). The syntax is that of doc/algorithms-coding.rst (bitstream;
row staging and joining), the slot, ring and slice-table layouts those of doc/formats.rst.

::

    vlc_nal_row --> fv_nal_seq: row queue RAM {channel, slot}, channel choice (round robin),
                    ring-space admission, slice order, join jobs, slot release, stall events
                      |  header requests        | join jobs            | ring slice start
                      v                         v                      |
                   fv_nal_hdr             fv_nal_join <-- STGR reads   |
                      |  pairs                  |  fields (up to a beat)
                      +----------> mux <--------+                      |
                                    |  (left-aligned field, length, align, first, last)
                                    v                                  v
                   fv_nal_bpk (NAL unit beats) -> fv_nal_ep (start codes, 0x03, ring-aligned
                   beats) -> fv_nal_ring (two-bank burst buffer) -> BSW
                                                                       | slice report
                                                                       v
                                            fv_nal_stab: slice-table record (BSW), nal_sch_sdn

.. list-table:: Modules of the packer
   :header-rows: 1
   :widths: 18 10 72

   * - Module
     - Lines
     - Function
   * - ``fv_nal``
     - 653
     - packer top: the blocks below, pair-source multiplexer (header pairs left aligned),
       NAL-unit and byte counts of the ring slice, client BSW multiplexer (ring bursts,
       slice-table record), record packing
   * - ``fv_nal_seq``
     - 832
     - row queue, channel choice, admission, slice sequencer, join jobs, slot release, stall
       events, per-channel slot counter (STG_RD), slice index (SLICE_IDX) and ring offset
   * - ``fv_nal_join``
     - 466
     - STGR reads of the I_PCM point table and the body, body chunks of up to a beat,
       inserted codes
   * - ``fv_nal_bpk``
     - 131
     - fields to NAL unit beats (funnel shifter at the running bit offset), byte alignment,
       first and last marks
   * - ``fv_nal_stab``
     - 179
     - slice-table record write, its response in the drop decision, slice-done record, direct
       reports of discarded run ends
   * - ``fv_nal_hdr``
     - 367
     - SPS, PPS and slice header as (code, length) pairs, one syntax element per cycle
   * - ``fv_nal_ep``
     - 409
     - start codes and emulation prevention on a whole beat per cycle (prefix network),
       realignment into ring-aligned output beats
   * - ``fv_nal_ring``
     - 340
     - ring writer: 256-byte block bursts from a two-bank burst buffer RAM, wraparound,
       free-space check against RD_PTR, discard of a dropped slice's blocks, stall event, slice
       report after the last write response, offset return of a slice dropped after it

Line counts include headers, port lists, declarations and comments; fv_nal_seq has about 370
lines of logic, the others less.

Interfaces
~~~~~~~~~~

Those of doc/interfaces.rst (CAVLC, row staging and the NAL packer; memory-port clients STGR
and BSW; frame-parameter table lookup; abort). Beside them fv_nal takes the register copies
``sch_reg_ch_en`` (CH_CTRL.EN: its rising edge empties the channel's row queue and sets the
slot counter to 0), ``sch_reg_stg_cnt`` (CH_STG_SLOT_CNT.COUNT), ``sch_reg_bs_base``,
``sch_reg_bs_size``, ``sch_reg_bs_rd_ptr`` and ``sch_reg_bs_size_wr`` (the ring registers of
doc/registers.rst, bitstream ring consumption). From the frame-parameter table entry of a
row's tag it uses CH, FT, IDR, HDR, MBWM1, MBHM1, CROPW, CROPH, CQPO, FNUM, POC, IDRID, LEVEL
(the SPS, PPS and slice-header fields), STGB and STGSZ (slot address), SLH (admission), STAB,
STABN and DIDX (slice table). All STGR and BSW requests carry the row's channel and tag with
TAGV = 1, so mem drops those of an aborted frame.

Row queue and slice order
~~~~~~~~~~~~~~~~~~~~~~~~~

Each row record is written into one RAM word at {CH, STG} (fv_ram_1r1w, NUM_CH x 16 words of
the record fields but END_QP) with a valid flag per word in registers; ``vlc_nal_row_ready`` is
always 1, because a slot holds at most one record until the packer frees it. Per channel, the
next row to pack is the one in slot STG_RD (context STG_RD): sch assigns slots cyclically in
dispatch order, so slot order is raster order within each slice whatever the arrival order of
the records. STG_RD advances modulo CH_STG_SLOT_CNT.COUNT after each row.

Slots are freed in slot order: a joined row's slot after the last beat of its body (and I_PCM
point table) has been received; an all-skipped or discarded row's slot at once, but only after
the previous row's slot is freed. sch counts free slots and assigns them cyclically, so a slot
freed out of order could be reassigned while the joiner still reads an older one.

Admission
~~~~~~~~~

A channel whose next row starts a slice (FV_RWF_SLC_ROW0) is a candidate; a round-robin
arbiter (fv_arb_rr) picks one, the sequencer reads its row record and the table entry of its
tag and checks in five registered steps whether the ring has room for the slice:

- bytes of the first row: B1 = floor((NBITS + 8 PCMN + 64) / 8) + 1 before emulation
  prevention (the body, up to seven alignment bits per I_PCM point, the leading skip run,
  the carrier's mb_qp_delta, a final skip run and the trailing bits), B1 + floor(B1 / 2) + 5
  after it (at most one 0x03 per two input bytes, a start code);
- each further row of a group slice (SLH = GROUP): at most STGSZ + W_mb + 8 input bytes (the
  body never passes the slot), so R = (STGSZ + W_mb + 8) x 3/2 + 5 output bytes;
- need = 192 (SPS, PPS and slice header with start codes and emulation prevention) +
  B1 x 3/2 + 5, plus 3 R for a group slice;
- free = (RD_PTR - W - 1) mod S, W the channel's ring offset (context PK_WP).

The slice starts when need <= free, or when the ring is empty (free = S - 1: a slice fits in
the ring by the rule of doc/formats.rst, bitstream ring). A frame slice (SLH = FRAME, real-time
channels only) starts only on an empty ring. Otherwise the channel is passed over: its rows
stay in staging and the arbiter moves to the next channel; ``nal_sch_stall`` is raised once per
waiting slice (CH_STATUS.RING_STALL, interrupt RING_STALL). A slice admitted by need <= free
never waits for ring space, so a full ring holds only its channel's packing (the requirement's
channel switching) while other channels' packing and this channel's CAVLC into staging go on.
A slice admitted to an empty ring but larger than the ring (software broke the rule that a
slice fits) reaches a burst that fv_nal_ring's free-space check holds: fv_nal_ring raises its
stall event once (``nal_sch_stall``, the channel's RING_STALL), and since the packer serves one
slice at a time, no other channel is packed until the channel's frame is aborted (CH_ABORT, or
soft reset, which aborts every frame), which drops the slice (`Abort`_).

Consequence for the context record (doc/formats.rst, context RAM): no slice is ever suspended,
so the slice-state fields PK_SSTART, PK_ROWS, PK_SKIP, PK_QP, PK_ZEROS, PK_BITPOS, PK_ACC,
PK_ACCN, PK_STATE, PK_BEATN, PK_INSL, PK_QPDONE, PK_PCMI and PK_BEAT are not kept; the packer
keeps per channel only W (in fv_nal_ring, mirrored in fv_nal_seq), STG_RD and SLICE_IDX. A
slice never spans a preemption point (frame slices are refused on best-effort channels,
doc/sched.rst, frame start), so preemption needs no packer state either. The price: with
group slices and rings of a few slot sizes, a channel waits for ring space before its ring is
actually full (the reservation counts three further rows at slot size); frame slices wait
for an empty ring. Building the suspend and resume of a slice (ring writer flush at a beat,
PK_BEAT) is not done.

Slice sequence
~~~~~~~~~~~~~~

1. Ring slice start (fv_nal_ring: channel, tag, CH_BS_BASE, CH_BS_SIZE); the ring slice holds
   three NAL units when the frame's table entry has HDR = 1 and the slice's first row is MB
   row 0, else one.
2. Header requests to fv_nal_hdr: SPS and PPS (those three-unit slices), then the slice header
   (first_mb_in_slice = MBY x W_mb by one 8 x 9 multiply, slice QP = ROW_QP of the first row,
   frame_num, POC, idr_pic_id, deblocking fields from the table). The pair multiplexer takes
   fv_nal_hdr's pairs until the last request has left fv_nal_hdr, then fv_nal_join's.
3. Rows in slot order, each waiting for its record: a row of an aborted frame (``sch_abort`` of
   its tag) or with RWF_OVF is discarded and the slice marked dropped; an all-skipped row
   (LEAD >= W_mb) adds W_mb to pend; any other row becomes a join job with ue(pend + LEAD)
   (P and B slices) and dqp = ROW_QP - qp_prev, after which pend = TRAIL and, with CARR,
   qp_prev = ROW_QP (doc/formats.rst, joining rows). The slot address STGB + slot x STGSZ
   (one 4 x 20 multiply) and the body offset 32 + 16 ceil(W_mb / 4) take one step each.
4. After the row flagged SLC_LAST (or RUN_LAST, FRM_LAST), the slice-end job: ue(pend) when
   pend > 0 in a P or B slice, then rbsp_slice_trailing_bits.
5. The sequencer waits for the slice's report to be taken by sch, then updates W, SLICE_IDX
   (0 at a slice that starts at MB row 0) and takes the next choice.

A row outside any slice that is not a slice's first row, or whose frame is aborted at
admission, is discarded; if it carries RUN_LAST, fv_nal_stab reports the run's end directly
(ABT = 1, RLAST = 1, WPTR = W), so sch can retire the tag.

fv_nal_join
~~~~~~~~~~~

Per row job: 3 cycles of set-up (ue(v) and se(v) codes: codeNum + 1 and a 16-bit highest-bit
encoder), then the read plan: ceil(4 PCMN / beat) beats of the I_PCM point table at slot
offset 32, then ceil(NBITS / 8 / beat) beats of the body, in bursts of at most 32 beats that
never cross 4 KB, all requested at once (mem holds a request until its return buffer has room
for the burst). Table beats go into an fv_ram_1r1w of ceil(PCMCAP / entries per beat) words
(64 x 128 bits multi-camera, 12 x 64 bits sensor-node); body beats into one beat register,
refilled in the cycle its last bits leave. The body starts on a beat boundary (the slot is
256-byte aligned, the body offset a multiple of 16). The walk keeps the body bit position and
the bits to the next segment end; each segment end takes four steps (table read, candidate
registers, minimum, distance): the next I_PCM point, the carrier's QPDP or NBITS. In the body,
one chunk per cycle: the bits from the position to the end of its beat or to the segment end
(1 to DATA_W bits), left aligned (the beat in stream order, slot byte 0 first and each byte
MSB first, shifted left by the bit offset in the beat), so a stretch without segment ends goes
out at a beat per cycle and a segment end inside a beat costs one extra chunk. Every field is
left aligned in DATA_W bits (bit DATA_W - 1 first) with a length of 0 to DATA_W: ue(lead) and
se(dqp) codes are aligned in their set-up step (shift by 31 - 2 n of the 2 n + 1-bit code). At
a QPDP end the se(dqp) field, at an I_PCM point an align field (length 0, pad to the byte
boundary). ``jn_free`` pulses when every beat of the row has been received; ``jn_err`` when a
beat returned an error (the slice is then dropped).

fv_nal_bpk
~~~~~~~~~~

The header generator's pairs (right aligned, at most 32 bits) are left aligned in fv_nal
(shift by 32 - length) on their way in; the joiner's fields already are. Stage A registers the
field with the bits past its length cleared; stage B is a funnel shifter: it places the field
after the fill of a 2 DATA_W-bit buffer (shift by 0 to DATA_W) while one beat of DATA_W bits
leaves per cycle into the output register (bytes in stream order, the first in the top byte,
with its byte count). A field is taken when the fill after the leaving beat is at most DATA_W
bits; a field marked first (a NAL unit header) only when the buffer is empty, so every NAL unit
starts a beat, and that beat is marked first; after a field marked last the buffer's remaining
bytes leave as the NAL unit's last beat (full or partial, marked last), and no field is taken
before it has left. An align field rounds the fill up to a multiple of 8 (the buffer bits beyond
the fill are cleared on every placement). Since the slice header and the slice data share the
buffer, the I_PCM alignment is taken from the real bit position of the RBSP; a row's first
field is placed at the bit offset where the previous row's last field ended, so the join needs
no byte alignment of the rows (the skip-run merge, the carrier's mb_qp_delta and the I_PCM
alignment are fields like any other).

Bytes into the ring writer
~~~~~~~~~~~~~~~~~~~~~~~~~~

fv_nal_ep works on the NAL unit beats of fv_nal_bpk, a whole beat per cycle, in seven
registered stages:

- S1 input register. Each byte position i is a map of the zero count z (0, 1 or 2 zero bytes
  emitted before it inside the NAL unit) to the count after it: a 0x00 byte maps 0 to 1, 1 to 2
  and 2 to 1 (at 2 it gets a 0x03 first), any other byte maps every count to 0, a position past
  the beat's byte count is the identity. A byte at most 0x03 gets a 0x03 before it when the
  count before it is 2.
- S2, S3: the inclusive prefix compositions of the maps (bytes 0..i), a Kogge-Stone network
  of distances 1 and 2 (before S2) and 4 and 8 (before S3); a composition is three 3:1
  selections of 2 bits.
- S4: the count carried in (0 at a beat marked first, the start code restarts it; else the
  count after the previous beat) through each prefix gives the count before every byte, hence
  the insertion flags; the count carried out is the full prefix applied to the count carried in
  (one 3:1 selection, the only loop of the unit). The count therefore runs across beats, row
  joins and the ring wrap, which the unit never sees.
- S5: each byte's position in the expanded beat, i + 4 (start code, at a beat marked first) +
  the insertions at or before it, a prefix sum (distances 1, 2, 4, 8, 4-bit adds); the expanded
  byte count.
- S6: the expanded beat (at most DATA_W / 8 + DATA_W / 16 + 4 bytes): the start code
  00 00 00 01 in front of a beat marked first, each byte at its position and its 0x03 one
  before it, every expanded byte an AND-OR over the beat's bytes.
- S7: a byte funnel of three beats packs the expanded beats into output beats aligned to the
  ring: at the ring slice start (``ep_arm_*``, with the byte lane of the channel's W from
  fv_nal_ring) the funnel holds as many placeholder bytes as the lane, so output byte j of a
  beat goes to lane j and the first beat's leading strobes are low. An expanded beat is taken
  when the funnel's fill plus its count is at most three beats (without counting the beat
  leaving, so the condition is from registers only); a beat leaves whenever the funnel holds a
  full one, and after the ring slice's last input beat (marked ``ep_in_send`` by fv_nal's count
  of NAL units) the rest leaves as the slice's last output beat.

The pipeline moves as a whole whenever S7 takes its expanded beat or S6 is empty, so
``ep_in_ready`` depends on registers only. fv_nal counts the slice's bytes from the output
beats' byte counts (slice-table LEN). fv_nal_ring writes each beat into the bank of its
256-byte block (word {bank, beat index}, strobes beside the data) of an fv_ram_1r1w of two
blocks; a bank is closed at its block end or the slice's last beat and issued as one burst
while the other bank fills; its beats are read one cycle ahead of the beat channel, the RAM's
output register holding the beat until it is taken.

Slice done and slice table
~~~~~~~~~~~~~~~~~~~~~~~~~~

fv_nal_ring reports the slice after the write response of its last burst; it counts its bursts
without a response in 7 bits, enough for the ORD_DEPTH + 3 requests (at most 67) that the memory
port lets one write client have (doc/interfaces.rst, response tracking). fv_nal_stab then,
when the slice is not dropped and k < STAB_N, writes the 16-byte record at STAB + 16 k on BSW
(one beat multi-camera, two beats sensor-node; all strobes; doc/formats.rst, slice table:
RING_OFS = W at the slice start, LEN, MB = first_mb_in_slice and W_mb x rows, INFO = slice QP,
SPS_PPS, LAST = FRM_LAST of the last row, DIDX), waits for its write response and offers
FV_SDN (CH, TAG, WPTR, RLAST = RUN_LAST of the last row, ABT = dropped). Only then does the
sequencer start another slice, so fv_nal_stab owns BSW exactly while the ring writer has
nothing outstanding, and the write responses need no routing tag. The report reaches sch after
the record's response, and sch raises SLICE_DONE after it has taken WPTR (doc/sched.rst), so
the record is in memory before the interrupt.

The record write is issued under the slice's tag after the ring writer's drop decision, so the
frame can be aborted (CH_ABORT, a bus error of another client of the frame, soft reset) between
the two: the memory port then completes the write locally with FV_MRSP_DROP and writes nothing
(doc/mem.rst, error routing), or it returns an error. fv_nal_stab therefore takes the record's
response as part of the decision: any response other than FV_MRSP_OKAY makes the report
ABT = 1 with WPTR = the slice's first offset, and ``stab_undo`` (one cycle, with the report's
hand-over to the sequencer) returns fv_nal_ring's offset W of the channel to that first offset
(the ring writer still holds it, no other slice having started). Nothing else the packer
writes under a frame's tag follows the decision: the ring bursts all precede it (each
response other than OKAY drops the slice, ``bsw_err`` of fv_nal).

Abort
~~~~~

A slice is dropped when a row of it is discarded (aborted tag, overflowed row), when a read of
it or a ring write of it returned an error or FV_MRSP_DROP, when ``sch_abort`` of its tag is
set at the ring writer's report, or when its slice-table record write returns anything but
FV_MRSP_OKAY (`Slice done and slice table`_). A dropped slice is still completed through
fv_nal_ring (the slice-end job closes it), has no slice-table record (or one that was not
written) and is reported with ABT = 1, so sch does not move CH_BS_WR_PTR. fv_nal_ring's
``ring_drop`` input is a level (fv_nal_seq: a discarded row or failed read of the slice, or
``sch_abort`` of its tag; fv_nal: an error ring write response); fv_nal_ring keeps it in a
flag of the slice from the first cycle it is seen. While the slice is marked dropped, every
closed bank of the burst buffer that has not been issued is discarded instead of written
(one cycle, no space check, no BSW request), so a dropped slice never waits for ring space; at
the slice's end the report carries ring_sdn_drop = 1 and W returns to the slice's first offset,
so the channel's next slice is written where the dropped one started and its WPTR never covers
the dropped bytes. A burst already requested still completes with its beats and response.
The packer's other waits end on their own: memory-port responses (staging read beats, ring
and record write responses) always come, since the port completes the requests of an aborted
tag and every request under the soft-reset drain locally (doc/mem.rst, error routing and
soft-reset drain); row records come for every slot sch assigned (doc/sched.rst, run end); an
admission wait holds no slice and gives way to the round robin.

Ring-space wait. A slice larger than its ring (admitted to an empty ring) stops at a burst
that the free space never holds, with the sequencer in one of the slice's states (the joiner
and the slice-end job wait behind the ring writer) and no other channel packed. When ``sch_abort`` of its tag rises (CH_ABORT; soft
reset, which aborts every frame in flight; a bus error of another client of the frame), the
waiting bank is discarded in the next cycle and the slice drains as above: fv_nal_ep and
fv_nal_join move one beat per cycle into banks that are discarded as they close, the join
jobs of the slice's later rows are not issued (their rows are discarded), the slice-end job
closes it, and fv_nal_stab reports it with ABT = 1. After a dropped slice's report, and after a
discarded row of an aborted frame that is not the run's last, the sequencer stays on the
channel when its next row record is queued (states Q_WAIT and Q_DISC go through Q_STAY to
Q_RD instead of the channel choice), so the run's remaining rows are discarded and its RUN_LAST row is reported
(direct report, ABT = 1, RLAST = 1) before any other channel's slice starts; sch then retires
the tag and completes the frame (doc/sched.rst, retirement). Then the round robin resumes.

Bound of the ABORT_DONE time for that case (doc/registers.rst, abort sequence: T_AD = 400 +
ceil(L / B) + 4 P + 16 R + 8 Q + 2 M core cycles), by the terms of the path, with every MB of
the run out of the pipeline at the write:

- the CH_ABORT write's crossing into the core (at most two PCLK cycles of the APB access, 10
  core cycles, and the synchronizer and service, 4), the register copy's pulse, the cause and
  ``sch_abort`` (3);
- the slice's remaining bytes: at most ceil(L / B) + 1 ring beats at one per cycle, 4 cycles
  per segment end in fv_nal_join (each I_PCM point, the carrier's mb_qp_delta and the body end
  of each row: 4 P + 8 R), per row 7 cycles of record read and job issue and one staging read
  round trip (M, counted once: reads of an aborted tag not yet issued complete locally in 2
  cycles; a read already issued returns within M); the pipeline of fv_nal_join, fv_nal_bpk,
  fv_nal_ep and fv_nal_ring (about 15 cycles), the slice report and its hand-over (3);
- per remaining row of the run: record read, table lookup, slot-order free and the sequencer
  steps (Q_STAY, Q_RD, Q_RDW, Q_F, Q_ADR, Q_DISC: 6 cycles), the direct report of the last
  (3): 8 Q;
- sch: retirement, the length steps and completion stages, the status write request (about
  12 cycles), the status write's round trip (M), CH_DESC_TAIL and the ABORT_DONE event (about
  5), its crossing to the register file (at most four PCLK cycles, 20 core cycles).

The fixed parts add up to about 100 core cycles; the bound states 400 for them. It assumes
that no other channel's slice is in the packer at the write, which holds while the aborted
channel's slice waits (the packer serves one slice at a time). Not built: a suspension of the
waiting slice that would let the other channels pack while it waits.

Since slots are freed in slot order, each after its row record, the packer drains an aborted
run only if every slot that sch assigned to it receives a record and the run's last record
carries RUN_LAST. vlc writes a record at a row's ROW_LAST MB only (fv_vlc_mb), so sch ends an
aborted run at the last MB of its current group, never inside it (doc/sched.rst, run end);
fv_ec_chk checks that every RUN_LAST MB is a ROW_LAST MB.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

One memory beat per cycle end to end (16 bytes multi-camera, 8 sensor-node): one body chunk
of up to a beat per cycle in fv_nal_join (one more per segment end inside a beat: an I_PCM
point, the carrier's mb_qp_delta), one beat per cycle out of fv_nal_bpk, through fv_nal_ep (the
emulation-prevention bytes and start codes widen a beat; the funnel holds the input for a cycle
when they pile up beyond three beats) and into fv_nal_ring, whose two banks let one block's
burst go out while the next fills. A burst's request follows the previous burst's last beat,
so a full 256-byte block takes its beats plus two cycles (18 cycles for 16 beats multi-camera,
34 for 32 sensor-node) when the memory port takes every request and beat at once: 8/9 and
16/17 of the beat rate on long slices.
Per slice, from the choice: about 9 cycles to admission, 20 cycles per header (SPS, PPS, slice),
then per row 7 cycles of record read and job issue plus the first STGR read latency (fv_nal_join
takes a row's job, and starts its reads, only after the previous row's last chunk, so the read
latency is not hidden), 4 cycles per segment end; fv_nal_ep adds 7 cycles and fv_nal_ring a
block's beats before its burst; the slice report follows the last ring write response and,
with a record, one more write round trip, and the next slice starts only after it.
Measured by ``make perf`` (``fv_venc_enc_perf_multicam``, 1280x720, one-row slices): slice-done
latency from the last MB's coarse-search entry to the SLICE_DONE interrupt worst 4,070 core
cycles (IDR frame mean 3,188.6, P frame mean 1,524.4) against the requirements' 2,500: the
target is missed (doc/known-issues.rst); overlapping the rows (a row's reads before the
previous row's last chunk, the head row streamed while vlc writes it) is not built.

Timing
~~~~~~

Designed for one 32-bit add per stage: the admission steps (one add or compare each, 30-bit),
the slot multiply (4 x 20) and first_mb multiply (8 x 9) in their own steps. The beat path:

- fv_nal_join's chunk: a 23-bit compare of the bits left with the bits to the beat end, the
  left shift of the beat by its bit offset (0 to DATA_W - 1, a log-depth shifter of
  DATA_W bits) and its 23-bit walk add.
- fv_nal_bpk's placement: a 9-bit subtract (fill after the leaving beat), the funnel shift of
  the field by 0 to DATA_W into 2 DATA_W bits, the mask and OR; its input ready depends on the
  registered ``ep_in_ready`` only.
- fv_nal_ep: two composition levels per stage (S2, S3), the count's 3:1 selection and the
  insertion flags (S4), four levels of 4-bit adds (S5), the 16:1 AND-OR scatter (S6), the
  funnel's byte shift by 0 to 47 bytes with its 7-bit compare (S7). No stage ripples across the
  beat's bytes.
- fv_nal_ring: the 28-bit offset add and compare per beat, the free-space subtract and compare
  of a closed bank, the burst buffer RAM's read one cycle ahead.

Unit synthesis (``make synth SYNTH_TOP=fv_nal SYNTH_F=rtl/ec/nal.f SYNTH_SDC=syn/fv_unit.sdc``,
multi-camera parameters, 2 ns clock, quarter-period input and output delays) of the beat-wide
packer with the drop of a waiting slice and the record response in the drop decision: 43,970
cells, worst setup slack +321.9 ps at the slow corner before placement (data paths only; the
worst path runs from the CH_BS_RD_PTR input through fv_nal_ring's free-space subtract and
compare to its stall flag).

Verification of the packer
~~~~~~~~~~~~~~~~~~~~~~~~~~

Unit tests ``fv_nal_multicam`` and ``fv_nal_sensor`` (dv/unit/nal, in ``make test``, written
from this page, doc/formats.rst and doc/interfaces.rst), fv_nal with fv_nal_chk and the
common-cell checkers bound, at the multi-camera and sensor-node parameters from random initial
state: staging slots in a memory model with random row bodies (skip runs, carriers, I_PCM
points, all-skipped rows) and random back-pressure; I, P and B frames with one-row, one-group
and whole-frame slices, SPS and PPS at IDR and on request, cropping, slice tables shorter and
longer than the slice count; three channels (two at sensor-node) whose rings wrap inside NAL
units, frames drawn until emulation-prevention sequences straddle the ring end. The expected
bytes come from the reference model's SPS, PPS and slice NAL writer over DPI-C with the slice
data joined from doc/formats.rst; a software reader with random pauses checks every ring
byte, WPTR at each slice end, the slice-done records, the slice table and the slot release
order, while the first channel's reader is held so that its ring stays full as the others
pack. Faults: one frame aborted mid-slice, one staging read and, per channel, one ring write
answered with SLVERR (those frames then aborted). A run prints its counts (for
``fv_nal_multicam``: 259 slices published, 15 ring wraps, 4 emulation-prevention sequences
across the ring end).

Further phases of the same bench, each a test of its own in ``make test`` (dv/tests.list,
selected by plusargs of fv_nal_ut_env; ``<config>`` is multicam or sensor):

- ``fv_nal_<config>_err``: every error response is DECERR, and one frame (group slices) has a
  row after its slice's first that overflowed its slot (RWF_OVF, NBITS past the slot, the body
  written to the slot end only); sch's abort of that frame comes only after the packer has
  released the row, so the flag alone must drop the slice. ``fv_nal_<config>_ovf_first``: the
  same with the first row of a one-row slice that is not the frame's last (the dropped slice's
  report, ABT = 1 and RLAST = 0, then the direct run-end report).
- ``fv_nal_<config>_en``: on the last channel CH_CTRL.EN falls and rises twice, each time with
  the channel idle and its ring drained (as software does it), the slot counter away from 0
  before the rise, a new CH_STG_SLOT_CNT, and before the second rise a CH_BS_SIZE write (WPTR
  back to 0); the frames after each rise start at slot 0 with an IDR frame.
- ``fv_nal_<config>_rst``: rst_n asserted once at a random cycle with a staging read and a ring
  write outstanding; then new channels, frames and rings from a fresh start, all checked.
- ``fv_nal_<config>_wrap``: smaller rings, and frames drawn again until the ring end has fallen
  after the first, second and third byte of a start code 00 00 00 01 and of an
  emulation-prevention sequence 00 00 03 xx; the reader counts the six positions on the real
  ring offsets and each must be hit.
- ``fv_nal_<config>_tput``: no back-pressure anywhere (memory ready at every cycle, read data
  without gaps, slice-done ready, readers without pauses, no held ring, 16 staging slots,
  records at once, no faults); prints the ring write beats per cycle within the ring slices'
  windows (first to last beat of each slice) and sustained (slices of 64 beats or more, from
  their fifth beat to their last). ``fv_nal_<config>_tput_target`` fails when the sustained
  figure is below one beat per cycle (Throughput and latency above).
- ``fv_nal_<config>_susp``: while the first channel's reader is held, the bytes written into its
  ring must reach within one beat of the ring size: a slice suspended at a full ring, not
  refused at admission (Admission above: not built).
- ``fv_nal_<config>_rec_abort``: on every channel, frames 12 and 20 write a record for every
  slice and are aborted at the request of one slice's record write, before the memory model
  takes it, so the write completes with FV_MRSP_DROP: that slice must be reported with ABT = 1,
  its record must stay untouched, the rest of the frame ends with the direct run-end report and
  the channel's next published slice must start where the dropped one did (its WPTR and
  bytes).
- ``fv_nal_<config>_ring_abort``: the second channel's ring is 512 bytes and its frame 14 has
  a first (group) slice of at least twice the ring; 0 to 200 cycles after that slice's
  ring-writer stall event (with beats of the slice written) the frame is aborted; the slice
  must be reported dropped within 100 + 2 ceil(L / B) + 4 P + 16 R + 200 cycles of the abort
  (the packer's part of the ABORT_DONE bound, `Abort`_, with the bench's beat gaps and
  latencies), and every channel must then complete.

Results (``make test`` lines, run on the beat-wide packer of this page): ``_err``, ``_en``,
``_rst`` and ``_wrap`` pass in both configurations, ``_ovf_first`` fails in both
(doc/known-issues.rst); on the byte-wide packer before it the same passed (the sensor-node
``_rst`` and ``_wrap`` were not run on it) and ``fv_nal_multicam_ovf_first`` failed alike. Ring write beats per cycle without
back-pressure, sustained figure (``fv_nal_multicam_tput``, ``fv_nal_sensor_tput``): 0.193
multi-camera and 0.430 sensor-node on the beat-wide packer (0.053 and 0.114 on the byte-wide
one); the window figure 0.323 and 0.487. Each row in the window still costs its record read,
job set-up and first staging read latency (2 to 30 cycles in the bench's memory), so
``_tput_target`` fails. A held ring filled to 2,553 of 4,096 bytes and 657 of 3,072 on both
packers (``fv_nal_multicam_susp``, ``fv_nal_sensor_susp``, failing: no suspend).

Before these tests, the designer's bench in a private build folder ran the same kind of
traffic (12 seeds per configuration); its abort runs failed until ``ring_drop`` was added to
fv_nal_ring, after which they passed. The beat-wide fv_nal_join, fv_nal_bpk, fv_nal_ep and
fv_nal_ring are checked by these unit tests (in their whole path, with fv_nal_chk bound) and
by ``fv_vlc_pack`` and ``fv_vlc_pack_hdr``, which feed fv_nal_ep one-byte beats (one NAL unit
per ring slice) into fv_nal_ring; there is no separate bench of each of them.

Bound checker ``dv/assert/ec/fv_nal_chk.sv`` (bound to every fv_nal by
``dv/assert/ec/fv_nal_bind.sv``): stream stability of the slice-done record, the STGR and BSW
requests and beats, the join jobs, header requests, both field sources, the beat streams and
the ring slice start; the row stream always ready, each record for a slot not held, each
release of a held slot; pair lengths; the pair source leaving fv_nal_hdr only when it holds no
pair; no more read beats than requested; write beats after their request, w_last on the
request's final beat, responses never ahead of bursts, strobes never all low; no STGR burst
across 4 KB and no BSW burst across a 256-byte boundary; WPTR inside the ring; each published
slice moves WPTR past the channel's previous published WPTR (0 after a CH_BS_SIZE write) by
exactly its byte count (the slice-table LEN) modulo the ring size, with 1 to S - 1 bytes, and a
dropped slice leaves it in place (the rule by which sched sums the slices of a frame into
BYTE_COUNT, doc/sched.rst, retirement); no slice published after a ring write response or a
slice-table record response of it other than OKAY (a_pub_ring_ok, a_pub_rec_ok); no
ring-space wait and no ring burst issued while ``sch_abort`` of the slice's tag is set
(a_wait_abort, a_issue_abort); the two stall sources never in the same cycle; cover points on
stalls (both sources), back-pressure, dropped slices, discarded banks, record writes not
written and alignment pairs.

Verification
------------

Run by the designer in a private build folder (not part of the project): fv_nal_hdr against a
C++ model of the three syntax structures (3,000 random requests: cropping, all frame types,
IDR, deblocking idc 0..2, negative offsets, output back-pressure); the earlier byte-wide
fv_nal_ep against a model of the insertion rule (300 NAL units rich in zero bytes,
back-pressure on both sides); the earlier byte-input fv_nal_ring with 128-bit beats against a
ring model (300 slices on three channels with rings of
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
STGW request and beat, and row-done streams; pair lengths at most 32; an MB header with
RUN_LAST also carries ROW_LAST (a run, aborted runs included, ends at a row end, so every row
that holds a staging slot gets its row record; abort below); LEAD + TRAIL at most the MB count; at most two owned halves and releases only of owned halves; each beat after its
request, w_last on every beat, responses never ahead of beats; one size event per MB, never
ahead of its header; cover points on back-pressure of each stream. The FIFOs, skid buffers and
RAMs carry the common-cell checkers.
