Memory formats
==============

This chapter defines every data structure that Fulmar-VENC reads or writes in system memory,
and the per-channel context RAM. The RTL and the reference model are written from it
independently and must agree bit for bit. The localparams of ``rtl/include/fv_fmt.vh`` carry
every offset, field position and size named here; the belt store is in ``doc/belt.rst`` and
``rtl/include/fv_belt.vh``. Register names (``CH_*``) are those of ``doc/registers.rst``; status
codes are its FSTAT codes, client IDs those of ``doc/interfaces.rst``.

Conventions
-----------

- Memory is byte-addressed and little-endian: a 32-bit word at offset *o* holds bits 7:0 at
  byte *o*. Bit *n* of a field is bit *n* of the word that holds it. "Word" means 32 bits unless
  a section says otherwise.
- Addresses are 40 bits (``CFG_AXI_ADDR_W``). A descriptor field that holds an address holds
  address bits 39:8 in one 32-bit word: the buffer it points to is 256-byte aligned.
- Reserved fields and reserved bits are written as zero by software; hardware ignores them on
  read and writes zero into those it writes.
- MB coordinates: ``mbx`` (column, 0 at the left) and ``mby`` (row, 0 at the top);
  ``W_mb`` and ``H_mb`` are the coded frame's width and height in MBs. ``mbaddr = mby * W_mb +
  mbx`` is the raster MB address. Every multiplication in address formulas is by a value fixed
  for the frame; the RTL forms the products incrementally.
- Motion vectors are quarter-pel, two's complement, 14 bits per component (``FV_MV_W``).
- ``x mod n`` is the non-negative remainder; ``floor`` rounds toward minus infinity.

Frame descriptor ring
---------------------

Each channel has one descriptor ring in memory, described by its registers:

- ``CH_DESC_BASE``: address of descriptor 0. It must be 128-byte aligned (the descriptor
  size).
- ``CH_DESC_SIZE.ENTRIES`` = *N*, the number of descriptors (2 to 65,535). Descriptor *i*
  (0 <= *i* < *N*) is at ``CH_DESC_BASE + 128 * i``.
- ``CH_DESC_HEAD`` (software, the doorbell): index after the last descriptor software has
  written. Software writes descriptors *i* in order, then writes HEAD = *i* + 1 (0 after
  *N* - 1). A write that changes HEAD starts fetching.
- ``CH_DESC_TAIL`` (hardware): index of the oldest descriptor not yet completed. Hardware
  advances it by one (from *N* - 1 to 0) after the write response of that descriptor's status
  area has returned.
- Descriptors TAIL .. HEAD - 1 (cyclically) belong to hardware. The ring is empty when HEAD =
  TAIL and full when (HEAD + 1) mod *N* = TAIL; one entry always stays unused.
- Hardware may read any descriptor from TAIL up to HEAD - 1 ahead of its use (for the
  scheduler's deadline comparison and the frame overlap of a channel switch), and reads each
  descriptor exactly once per submission. Frames of one channel are coded and completed in
  ring order. Software must not modify a descriptor that belongs to hardware.

The descriptor is 128 bytes (``FV_DSC_BYTES``), read with one burst; its status area
(offsets 0x60 to 0x7F) is written with one burst at frame end.

Descriptor layout
~~~~~~~~~~~~~~~~~

======  =============  ====================================================================
Offset  Name           Content
======  =============  ====================================================================
0x00    CTRL           frame control (below)
0x04    PIC            [15:0] IDR_PIC_ID, [31:16] POC
0x08    DEADLINE       [31:0] absolute deadline in ticks of ``TIMER.TICK``
0x0C    QP             [5:0] QP, [8] QP_OVR; other bits reserved
0x10    CROP_XY        [15:0] CROP_X, [31:16] CROP_Y: top-left luma pixel of the picture
0x14    CROP_WH        [15:0] CROP_W, [31:16] CROP_H: picture size in luma pixels
0x18    STRIDE         [15:0] Y_STRIDE, [31:16] C_STRIDE: source line pitch in bytes
0x1C    STAB_N         [15:0] slice table entries (0: no slice table); [31:16] reserved
0x20    SRC_Y          source luma plane (address bits 39:8)
0x24    SRC_CB         NV12: interleaved CbCr plane; I420: Cb plane
0x28    SRC_CR         I420: Cr plane; NV12: ignored
0x2C    STAB           slice table (address bits 39:8); ignored when STAB_N = 0
0x30    L0_Y           L0 reference, tiled luma (P and B)
0x34    L0_C           L0 reference, tiled CbCr (P and B)
0x38    L0_COL         L0 reference, colocated data; not read in this release
0x3C    reserved
0x40    L1_Y           L1 reference, tiled luma (B)
0x44    L1_C           L1 reference, tiled CbCr (B)
0x48    L1_COL         L1 reference, colocated data (B: read for spatial direct)
0x4C    reserved
0x50    REC_Y          reconstruction output, tiled luma (every frame)
0x54    REC_C          reconstruction output, tiled CbCr (every frame)
0x58    REC_COL        colocated data output (I and P frames; ignored for B)
0x5C    reserved
0x60    STAT0          status, written by hardware (below)
0x64    ERR_ADDR       status: bus error address bits 31:0
0x68    BYTE_COUNT     status: bytes of the frame published in the bitstream ring
0x6C    STAT3          status: [15:0] SLICES published, [31:16] ring index of this descriptor
0x70    T_START        status: ``TIMER.TICK`` when the frame's first MB was dispatched
0x74    T_END          status: ``TIMER.TICK`` when the frame completed
0x78    RING_END       status: [27:0] ``CH_BS_WR_PTR`` after the frame's last published slice
0x7C    reserved       status area, written as zero
======  =============  ====================================================================

Addresses of buffers a frame does not use (L0 for I frames, L1 for I and P frames, SRC_CR for
NV12, REC_COL for B frames) are ignored.

A B frame's L0 and L1 may name the same picture (after an IDR frame that is alone in the decoded
picture buffer both lists hold it). Hardware takes L0 and L1 as one picture exactly when L0_Y =
L1_Y; software then sets L0_C = L1_C to that picture's chroma buffer (not checked), and L1_COL is
its colocated data. Two different L0_Y and L1_Y buffers are two pictures, whatever they hold. The
command processor decides this at frame start (frame-parameter field SAMEREF, doc/architecture.rst)
and the deblocking filter's boundary strength then compares pictures, not lists
(doc/algorithms-coding.rst, Deblocking). Prediction, motion-vector prediction and direct mode
work by list as the standard defines them and do not use it.

CTRL word
~~~~~~~~~

=======  ==========  ========================================================================
Bits     Name        Meaning
=======  ==========  ========================================================================
1:0      TYPE        0 I, 1 P, 2 B; 3 is illegal
2        IDR         1: IDR picture (TYPE must be I); frame_num is 0, idr_pic_id = IDR_PIC_ID
3        SPS_PPS     1: write SPS and PPS before the first slice (always done when IDR = 1)
4        FMT         0 NV12, 1 I420 (planar 4:2:0)
7:5      reserved
9:8      SLICE_H     0 one MB row, 1 one group (four MB rows), 2 whole frame, 3 the channel
                     default ``CH_STREAM.SLICE_H``
11:10    DBF_IDC     disable_deblocking_filter_idc 0, 1 or 2; 3 is illegal
15:12    reserved
19:16    ALPHA       slice_alpha_c0_offset_div2, 4-bit two's complement, -6 to +6
23:20    BETA        slice_beta_offset_div2, 4-bit two's complement, -6 to +6
31:24    reserved
=======  ==========  ========================================================================

I and P frames are reference frames (nal_ref_idc 3 for IDR, 2 otherwise); B frames are not.
frame_num is 0 at an IDR frame and increases by one (mod 256) after each reference frame.
pic_order_cnt_lsb is POC[7:0]. ALPHA and BETA are written in the slice header only when
DBF_IDC is not 1 and are then used by the deblocking filter.

QP_OVR = 1 codes every MB of the frame at QP (slice QP = QP, no per-row change); as in
fixed-QP mode, the frame's coded sizes do not enter the rate controller's buffer state, while
its MBs still advance the coding-order index of the K-position rule
(``doc/algorithms-coding.rst``).
QP_OVR = 0 leaves QP to the channel's rate control and QP is ignored.

Source picture
~~~~~~~~~~~~~~

The coded frame is ``W_mb = ceil(CROP_W / 16)`` by ``H_mb = ceil(CROP_H / 16)`` MBs. Coded luma
pixel (*i*, *j*), 0 <= *i* < 16 W_mb, 0 <= *j* < 16 H_mb, is the source byte at::

    SRC_Y * 256 + (CROP_Y + j') * Y_STRIDE + CROP_X + i'
    i' = min(i, CROP_W - 1),  j' = min(j, CROP_H - 1)

Coded chroma pixel (*i*, *j*), 0 <= *i* < 8 W_mb, 0 <= *j* < 8 H_mb, with
``i' = min(i, CROP_W/2 - 1)``, ``j' = min(j, CROP_H/2 - 1)``, ``row = CROP_Y/2 + j'``,
``col = CROP_X/2 + i'``:

- NV12: Cb at ``SRC_CB * 256 + row * C_STRIDE + 2 * col``, Cr at the next byte.
- I420: Cb at ``SRC_CB * 256 + row * C_STRIDE + col``, Cr at ``SRC_CR * 256 + row * C_STRIDE +
  col``.

Pixels beyond the crop are therefore copies of the last picture column and row. The SPS
carries frame_cropping_flag = 1 when CROP_W or CROP_H is not a multiple of 16, with
frame_crop_left_offset = frame_crop_top_offset = 0, frame_crop_right_offset = (16 W_mb -
CROP_W) / 2 and frame_crop_bottom_offset = (16 H_mb - CROP_H) / 2.

Descriptor checks
~~~~~~~~~~~~~~~~~

A descriptor fails with FSTAT BAD_DESCRIPTOR, and nothing is coded, when any of these holds:
TYPE = 3; IDR = 1 with TYPE other than I; DBF_IDC = 3; ALPHA or BETA outside -6 to +6; QP_OVR =
1 with QP > 51; the effective slice height is "whole frame" on a best-effort channel; CROP_W or
CROP_H zero or odd; CROP_X or CROP_Y odd; 16 W_mb > ``CFG_MAX_WIDTH`` or 16 H_mb >
``CFG_MAX_HEIGHT``; Y_STRIDE or C_STRIDE not a multiple of 16; Y_STRIDE < CROP_X + CROP_W; on a
non-IDR frame while CH_STATUS.NEED_IDR is 0, W_mb or H_mb different from those of the channel's
last IDR frame. A non-IDR
frame while the channel needs an IDR frame (``CH_STATUS.NEED_IDR``) completes with FSTAT
NEED_IDR and nothing coded.

Status area
~~~~~~~~~~~

STAT0:

======  ========  ================================================================
Bits    Name      Meaning
======  ========  ================================================================
7:0     CODE      FSTAT code: 0 OK, 1 BUS_ERROR, 2 ABORTED, 3 STAGING_OVERFLOW,
                  4 BAD_DESCRIPTOR, 5 NEED_IDR, 6 SKIPPED_LATE
11:8    CLIENT    BUS_ERROR: client ID (AXI ID) of the failing burst; else 0
13:12   RESP      BUS_ERROR: 2 SLVERR, 3 DECERR; else 0
14      WRITE     BUS_ERROR: 1 the failing burst was a write; else 0
15      reserved
23:16   ERR_HI    BUS_ERROR: start address bits 39:32 of the failing burst; else 0
30:24   reserved
31      DONE      written as 1
======  ========  ================================================================

ERR_ADDR holds address bits 31:0 of the first failing burst of the frame (0 when CODE is not
BUS_ERROR). BYTE_COUNT counts the bytes of the frame's published slices, SPS and PPS included;
a slice that was not complete when the frame ended with an error is discarded and not counted.
Frames that code nothing (BAD_DESCRIPTOR, NEED_IDR, SKIPPED_LATE) have BYTE_COUNT = 0, SLICES =
0 and T_START = T_END. The status area is written as one 32-byte burst; software learns that it
is valid from ``CH_DESC_TAIL`` (or the FRAME_DONE / FRAME_ERR interrupt), not from DONE alone.

Slice table
~~~~~~~~~~~

When STAB_N > 0, hardware writes one 16-byte record per published slice *k* < STAB_N at
``STAB * 256 + 16 k``; slices beyond STAB_N are published without a record. Record *k* is
written after the write responses of the slice's bytes and before that slice's SLICE_DONE
interrupt; its own write response has returned before the interrupt is raised. A slice is
published only when that response is OKAY: a record write that the memory port completes
without writing it (the frame aborted in the meantime, or the soft-reset drain) or that returns
an error drops the slice like any incomplete slice (not counted in SLICES and BYTE_COUNT,
CH_BS_WR_PTR not moved, the packer's offset *W* back at the slice's first byte). So every
published slice *k* < STAB_N has its record in memory.

======  ========  ===========================================================================
Offset  Name      Content
======  ========  ===========================================================================
0x0     RING_OFS  [27:0] ring offset of the slice's first byte (the start code of its first
                  NAL unit: the SPS when the slice carries SPS and PPS)
0x4     LEN       [31:0] bytes of the slice's NAL units (SPS and PPS included), start codes
                  and emulation prevention bytes included
0x8     MB        [15:0] first_mb_in_slice, [31:16] MBs in the slice
0xC     INFO      [5:0] slice QP, [8] SPS_PPS (SPS and PPS precede the slice), [9] LAST
                  (last slice of the frame), [31:16] ring index of the frame's descriptor
======  ========  ===========================================================================

A slice's bytes occupy ring offsets RING_OFS, RING_OFS + 1, ... modulo the ring size.

Tiled reconstruction
--------------------

Reconstructed frames (REC_Y, REC_C, and the L0 and L1 references that were written by earlier
frames) cover the coded size (W_mb by H_mb MBs, the pixels beyond the crop included) and hold
deblocked pixels.

Luma: one 256-byte tile per MB, tiles in raster MB order. Pixel (*i*, *j*) of MB (mbx, mby),
0 <= *i*, *j* < 16, is at::

    REC_Y * 256 + 256 * (mby * W_mb + mbx) + 16 * j + i

A tile row (16 bytes) is one 128-bit beat; the tile is one 16-beat burst at 128 bits (32 beats
at 64 bits). The luma buffer is 256 * W_mb * H_mb bytes.

Chroma: one 128-byte tile per MB (8 rows of 16 bytes, Cb and Cr interleaved), raster MB order.
Chroma pixel (*i*, *j*) of MB (mbx, mby), 0 <= *i*, *j* < 8, is at::

    Cb: REC_C * 256 + 128 * (mby * W_mb + mbx) + 16 * j + 2 * i
    Cr: the next byte

The chroma buffer is 128 * W_mb * H_mb bytes.

Colocated motion data
---------------------

I and P frames write 16 bytes per MB at ``REC_COL * 256 + 16 * mbaddr``, raster MB order; B
frames read them from L1_COL for spatial direct prediction. Word *c* (byte offset 4 *c*)
describes one corner 4x4 block of the MB: *c* = 0 the block at luma offset (0, 0), 1 at (12, 0),
2 at (0, 12), 3 at (12, 12), that is, the corner block of 8x8 quadrant *c* that
direct_8x8_inference_flag = 1 selects.

=======  =====  ============================================================================
Bits     Name   Meaning
=======  =====  ============================================================================
13:0     MVX    L0 motion vector, horizontal (0 for intra MBs)
27:14    MVY    L0 motion vector, vertical (0 for intra MBs)
28       L0     1: the block is predicted from L0 with refIdxL0 = 0; 0: refIdxCol = -1
29       INTRA  1: the MB is intra (the same value in all four words)
31:30    -      reserved, zero
=======  =====  ============================================================================

In a P frame every inter MB (P_Skip included) has L0 = 1, INTRA = 0. In an I frame every word
is 0x2000_0000. The B frame's colZeroFlag for quadrant *c* is 1 exactly when word *c* has L0 = 1,
-1 <= MVX <= 1 and -1 <= MVY <= 1 (the L1 reference is always a short-term frame).

Row staging slots
-----------------

Each MB row's CAVLC output goes to a staging slot of its channel; the NAL packer joins the rows
of a slice in raster order. Slots are defined by the channel's registers:

- slot *s* (0 <= *s* < ``CH_STG_SLOT_CNT.COUNT``) starts at ``CH_STG_BASE + s *
  CH_STG_SLOT_SIZE.BYTES``; COUNT is 4 to 16 (``FV_STG_SLOT_W`` = 4 bits of slot index) and
  SLOT_SIZE a multiple of 256 bytes below 1 MB (``FV_STG_SZ_W`` = 20 bits).
- The channel's MB rows take slots in dispatch order, cyclically: the row dispatched after the
  row in slot *s* takes slot *s* + 1 (0 after COUNT - 1). The slot counters (context RAM,
  STG_WR and STG_RD) start at 0 when ``CH_CTRL.EN`` is set and run on across frames.
- A group (or, at the last group of a frame, its rows) is dispatched only when as many slots as
  it has rows are free. The packer frees a slot after it has read the row's body; rows of an
  aborted frame are freed without packing.
- A row is ready for the packer when the write responses of its body, its I_PCM point table
  entries and its header have returned; the header is written after the body.

Slot layout: a 32-byte header at offset 0, the I_PCM point table at offset 32 with room for
PCMCAP = 4 ceil(W_mb / 4) entries of 4 bytes, then the body from slot offset BODY = 32 + 4 PCMCAP
(a multiple of 16; 1,056 for W_mb = 256, 128 for W_mb = 22).

=======  ==========  ====================================================================
Offset   Name        Content
=======  ==========  ====================================================================
0x00     BITS        [31:0] body length in bits
0x04     SKIP        [15:0] LEAD_SKIP: skipped MBs before the row's first coded MB;
                     [31:16] TRAIL_SKIP: skipped MBs after the row's last coded MB
0x08     MBS         [15:0] MB_COUNT (W_mb), [23:16] ROW (mby), [25:24] frame tag
0x0C     QPD_POS     [31:0] body bit offset at which the packer inserts mb_qp_delta
0x10     INFO        [5:0] ROW_QP, [13:8] END_QP, [16] CARRIER, [17] FIRST (first row of its
                     slice), [18] LAST (last row of its slice)
0x14     SEQ         [15:0] row sequence number of the channel (rows since CH_CTRL.EN rose, mod
                     65,536)
0x18     PCMN        [15:0] PCM_COUNT: entries of the I_PCM point table (I_PCM MBs of the row)
0x1C     reserved
=======  ==========  ====================================================================

- A row without any coded MB has LEAD_SKIP = MB_COUNT, TRAIL_SKIP = 0 and BITS = 0. In I slices
  LEAD_SKIP = TRAIL_SKIP = 0.
- ROW_QP is the QP of the row's MBs (one QP per row). END_QP is written equal to ROW_QP; the
  packer does not use it (it tracks QP\ :sub:`Y` itself, below, since a later row without a
  carrier leaves QP\ :sub:`Y` at the previous row's value, which the coder does not know).
- CARRIER = 1 when the row is not the first row of its slice: its carrier MB (the row's first
  MB, or the MB that ``doc/algorithms-coding.rst`` names for the I_PCM case) has its
  mb_qp_delta left out of the body, and QPD_POS is the body bit offset where it belongs. With
  CARRIER = 0, QPD_POS is 0 and ignored.

Body: the row's slice_data() bits as RBSP (no emulation prevention), MSB first in bytes: body
bit *n* is bit 7 - (*n* mod 8) of slot byte BODY + floor(*n* / 8). The body holds the syntax
elements of the row's MBs in order, including the mb_skip_run values between coded MBs of the
row, except: the mb_skip_run before the row's first coded MB, the mb_skip_run after its last
coded MB, the carrier MB's mb_qp_delta and the pcm_alignment_zero_bits of I_PCM MBs. The bits
after the body's last bit up to the end of the last written bus beat are zero; bytes beyond it
are not written.

I_PCM point table: entry *i* (0 <= *i* < PCM_COUNT), the 32-bit word at slot offset 32 + 4 *i*,
is the body bit offset PCM_POS[*i*] right after the mb_type of the row's *i*-th I_PCM MB, where
the packer inserts pcm_alignment_zero_bits; the entries increase with *i*. Entries at *i* >=
PCM_COUNT are not written. The coder writes an entry when it codes the I_PCM MB (a partial-beat
write). The segment ends of ``doc/algorithms-coding.rst`` (row staging and joining) are QPD_POS
(insert mb_qp_delta), the PCM_POS entries (byte-align) and BITS (end of row); QPD_POS never
equals a PCM_POS entry (the carrier is not I_PCM and has bits after its insertion point).

Overflow: a row whose body would pass the slot end (more than SLOT_SIZE - BODY bytes) is
truncated: no byte beyond the slot is written, and the frame is aborted with FSTAT
STAGING_OVERFLOW. With the Main-profile bound of 3,200 bits per macroblock_layer, and at most one
bit more per MB for the mb_skip_run values inside the body (a run of *s* skipped MBs takes at
most 1 + 2 *s* bits), the body of a row has at most 3,201 W_mb bits; a slot of at least BODY +
401 W_mb + 16 bytes (rounded up to 256: 103,936 bytes for W_mb = 256, 9,216 for W_mb = 22) never
overflows.

Joining rows (the packer, per slice): with ``pend = 0`` and ``qp_prev`` = slice QP = ROW_QP of
the slice's first row, for each row in raster order:

1. If LEAD_SKIP < MB_COUNT: in P and B slices write ue(pend + LEAD_SKIP); then write body bits
   [0, BITS) in order, and at each segment end on the way: at QPD_POS (CARRIER = 1) write
   se(ROW_QP - qp_prev) and set ``qp_prev = ROW_QP``; at each PCM_POS[*i*] write zero bits up to
   the next byte boundary of the RBSP (none when already aligned). Then ``pend = TRAIL_SKIP``.
2. Else ``pend = pend + MB_COUNT``.

A row without a carrier leaves ``qp_prev`` unchanged (its MBs are all I_PCM, or it is the slice's
first row, whose QP is the slice QP). After the slice's last row: if pend > 0, write ue(pend);
then rbsp_slice_trailing_bits. The slice header before the first row carries slice_qp_delta =
slice QP - 26. Rate control keeps every ROW_QP of a slice within 12 of the slice QP, so
ROW_QP - qp_prev lies in -24 to +24, inside the standard's -26 to +25.

Bitstream ring
--------------

Each channel writes its Annex B byte stream into one ring:

- base ``CH_BS_BASE`` (256-byte aligned), size *S* = ``CH_BS_SIZE.BYTES`` (a multiple of 256);
  offsets are 28-bit byte offsets 0 .. *S* - 1; byte offset *o* is at ``CH_BS_BASE + o``.
- Stream byte *n* + 1 follows byte *n* at the next offset; offset *S* - 1 is followed by 0.
- ``CH_BS_WR_PTR`` (hardware, published): offset after the last byte of the last published
  slice. A slice is published when the write responses of all its bytes (and of its slice
  record) have returned; WR_PTR is then updated, and after it the SLICE_DONE interrupt is
  raised. Slices are published in stream order.
- ``CH_BS_RD_PTR`` (software): offset of the next byte software will consume. Software reads
  bytes RD_PTR .. WR_PTR - 1 (cyclically) and then advances RD_PTR; it never moves RD_PTR past
  WR_PTR. The ring is empty when RD_PTR = WR_PTR.
- The packer writes at its internal offset *W* (context PK_WP), which runs ahead of WR_PTR by
  the bytes of the slice in progress. Free space is ``(RD_PTR - W - 1) mod S``. The packer starts
  a slice only when the free space holds the slice's byte bound (doc/ec.rst, NAL packer:
  admission), or the ring is empty (frame slices: only an empty ring), and writes each burst
  only when the free space holds it. A channel whose next slice is not admitted waits
  (``CH_STATUS.RING_STALL``, interrupt RING_STALL) while other channels' packing, and this
  channel's CAVLC into staging, go on. A slice started on an empty ring but larger than the ring
  (against the rule below) waits for space inside the packer (RING_STALL too) that cannot come,
  since RD_PTR cannot pass WR_PTR before the slice is published; the packer serves one slice at
  a time, so while it waits no slice of any other channel is packed either (their CAVLC goes on
  into staging until their slots are full). Only ``CH_ABORT`` of the channel or
  ``CTRL.SOFT_RST`` ends that wait: the slice is then dropped like any slice of an aborted frame
  (nothing of it published, WR_PTR unchanged, *W* back at its first byte) and the other
  channels' packing resumes (doc/registers.rst, abort sequence).
- Write bursts are at most 256 bytes and never cross a 256-byte boundary, so none crosses the
  ring end; a beat's unused bytes have their strobes low. The last beat of one slice and the
  first of the next may be the same beat, written twice with disjoint strobes.
- Emulation prevention and start codes are produced on the byte sequence before addressing, so
  the ring wrap never changes them.
- A slice must fit in the ring: *S* must exceed the largest slice in bytes (slices are
  published whole). A stall with RD_PTR = WR_PTR can only end by CH_ABORT (or soft reset),
  which drops the slice.

Software sees slice boundaries in two ways: the slice table of the frame (record *k* gives
offset and length of slice *k*), and ``CH_BS_WR_PTR`` read at each SLICE_DONE interrupt.

Deblocking save area
--------------------

When a best-effort channel is preempted at a group boundary and its frame has DBF_IDC = 0, the
next group's top MB edges are filtered across the slice boundary on resume. The deblocking
filter then writes, for each MB column of the group's last MB row, 128 bytes at
``CH_SAVE_BASE + 128 * mbx`` (``W_mb * 128`` bytes in all), and reads them back before the
resumed group's first row is deblocked. With DBF_IDC = 1 or 2 nothing is saved.

======  ======  =============================================================================
Offset  Size    Content
======  ======  =============================================================================
0       64      luma rows 12, 13, 14, 15 of the MB, 16 bytes each, pixel *i* at byte
                16 * (row - 12) + *i*
64      32      CbCr rows 6 and 7 of the MB, 16 bytes each, interleaved as in the chroma tile
96      16      deblocking data word (128 bits, below)
112     16      reserved
======  ======  =============================================================================

The pixels are those after every filtering of the run (the MB's own edges and its right
neighbor's left edge) and before the top-edge filtering of the MB below. At that point the tiles
of those MBs hold rows 0..11 (CbCr rows 0..5); rows 12..15 (6, 7) are in the save area only and
are written by the resumed run.

Deblocking data word (bit positions in the 128-bit little-endian word at offset 96):

=======  ======  ==========================================================================
Bits     Name    Meaning
=======  ======  ==========================================================================
5:0      QP      qP of the MB for deblocking: QP\ :sub:`Y`, or 0 for I_PCM
6        INTRA   the MB is intra
10:7     NZ      bit 7 + *k*: the luma 4x4 block at (4 *k*, 12) has non-zero coefficients
68:11    Q0      motion record of the bottom-left 8x8 quadrant
126:69   Q1      motion record of the bottom-right 8x8 quadrant
127      -       reserved, zero
=======  ======  ==========================================================================

Motion record (58 bits, offsets from its LSB): [0] predFlagL0, [1] predFlagL1, [15:2] L0 MVX,
[29:16] L0 MVY, [43:30] L1 MVX, [57:44] L1 MVY. An MV whose flag is 0 is zero; intra MBs have
an all-zero record.

Context RAM
-----------

The command processor holds one 1,024-bit record per channel (eight 128-bit words), written when
a frame is preempted and read when it resumes; between frames it holds the channel's running
state. All fields are reset to zero when ``CH_CTRL.EN`` is set, except NEED_IDR (set to 1).
Bit *b* of the record is bit *b* mod 128 of word floor(*b* / 128).

=========  ===========  ================================================================
Bits       Name         Meaning
=========  ===========  ================================================================
15:0       DESC_IDX     ring index of the frame in progress
16         ACTIVE       a frame is started and not finished (preempted included)
17         NEED_IDR     the next frame must be an IDR frame
25:18      NEXT_ROW     mby of the first row of the next group to dispatch
33:26      FRAME_NUM    frame_num of the frame in progress (of the next frame when idle)
49:34      POC          POC of the frame in progress
57:50      WMB_M1       W_mb - 1 of the current sequence (from the last IDR frame)
65:58      HMB_M1       H_mb - 1 of the current sequence
81:66      SLICE_IDX    index of the next slice of the frame (slice table)
82         SEQ_OK       an SPS and PPS have been written since CH_CTRL.EN
83         FME_ON       fractional search of the frame in progress (``doc/algorithms-me.rst``)
95:84      -            reserved
127:96     T_START      ``TIMER.TICK`` at the frame's first MB dispatch
131:128    D16_L0       next group's belt offset for L0 (P and B), signed, 16-row units
135:132    D16_L1       next group's belt offset for L1 (B), signed, 16-row units
143:136    STG_WR       next staging slot to assign
151:144    STG_RD       next staging slot to pack
160:152    STG_USED     slots assigned and not yet freed
176:161    STG_SEQ      row sequence number of the next row
255:177    -            reserved
291:256    RC_VBUF      rate control VBUF: virtual-buffer deviation, 1/16 bit, signed
307:292    RC_NDONE     rate control N_DONE: MBs counted since the last reset, mod 2^16
323:308    RC_NDISP     rate control N_DISP: index of the next MB to dispatch, mod 2^16
329:324    RC_QPPREV    rate control QP_PREV: QP of the previous row of the frame
335:330    RC_QPSLICE   rate control QP_SLICE: QP of the current slice's first row
336        RC_FIRST     rate control FIRST: the next row is the first of its frame
511:337    -            reserved
539:512    PK_WP        packer: internal ring offset *W*
567:540    PK_SSTART    packer: ring offset of the slice in progress
599:568    PK_FBYTES    packer: bytes of the frame published so far
607:600    PK_SLOT      packer: slot of the row in progress
615:608    PK_ROWS      packer: rows of the slice still to pack
631:616    PK_SKIP      packer: pending skip run (pend)
637:632    PK_QP        packer: qp_prev
639:638    PK_ZEROS     packer: emulation prevention count of consecutive zero bytes (0..2)
666:640    PK_BITPOS    packer: next body bit of the row in progress
673:667    PK_ACC       packer: pending output bits, MSB aligned (bit 673 first)
676:674    PK_ACCN      packer: number of pending output bits (0..7)
680:677    PK_STATE     packer: step of the slice in progress (``doc/ec.rst``)
685:681    PK_BEATN     packer: bytes held in PK_BEAT (0..16)
686        PK_INSL      packer: a slice is in progress
687        PK_QPDONE    packer: the carrier's mb_qp_delta of the row in progress is written
696:688    PK_PCMI      packer: next I_PCM point table entry of the row in progress
767:697    -            reserved
895:768    PK_BEAT      packer: partial output beat, byte *k* at bits 768 + 8 *k* + 7 .. 768 + 8 *k*
1023:896   -            reserved
=========  ===========  ================================================================

The belt offsets D16_L0 and D16_L1 are final at a group boundary (``doc/belt.rst``: the average
covers only MBs of the finished group), so no partial averaging state needs saving. The
rate-control fields are exactly the rate state of ``doc/algorithms-coding.rst`` (rate control,
state per channel) except SIZE_Q, the queue of up to K = 32 sizes of 12 bits not yet counted,
which rc holds per channel beside the record; rc may hold the RC fields in its own per-channel
storage with this layout (``doc/interfaces.rst``, rate control). The packer fields
belong to the NAL packer, which may hold them in its own per-channel RAM with this layout; it
packs a preempted channel's staged rows independently of the channel's scheduling. The packer
keeps per channel only PK_WP, STG_RD and SLICE_IDX; the slice-state fields PK_SSTART to PK_BEAT
are not used, because slices are never suspended (the admission rule above).
