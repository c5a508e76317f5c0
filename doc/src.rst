Source fetch and subsampler (src)
=================================

This page is the microarchitecture of rtl/src (modules ``fv_src_*``): stage 1 of the MB
pipeline. src takes the MB commands of sch in coding order, reads each MB's luma and chroma
rows from the source picture through its memory-port client (``src``, AXI ID FV_CLI_SRC),
applies the crop and the edge replication of doc/formats.rst (source picture), stores the MB in
one of FV_SRC_SLOTS = 8 source slots in the FV_SRCW layout, computes the subsampled 4x4 averages
of doc/algorithms-me.rst (4x4 averaging to 6-bit pixels) and offers the subsampled MB to ime.
rfn reads the slot and releases it. The interfaces are those of doc/interfaces.rst: MB command,
frame-parameter table lookup, source queue outputs, memory-port client interface.

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Module
     - Latency
     - Function
   * - ``fv_src``
     - see below
     - unit top: MB command acceptance, slot queue, header and subsample FIFOs, slot RAM
   * - ``fv_src_setup``
     - 5 cycles
     - per-MB address set-up from the frame-parameter table: start address, byte offset,
       valid bytes, beats and valid rows of each plane
   * - ``fv_src_req``
     - 1 cycle per request
     - row request engine: one read request per cycle, 4 KB split, row records
   * - ``fv_src_asm``
     - 4 cycles
     - beat assembly, byte alignment, horizontal edge replication, chroma de-interleave,
       slot-RAM writes, MB completion
   * - ``fv_src_sub``
     - 1 cycle
     - 4x4 sums of the luma rows and the 6-bit truncation

Data flow
---------

::

   sch_src_mbc --> [accept] --> hdr FIFO (8) ---------------------------------+
                       |                                                       |
                       v                                                       v
                 [fv_src_setup] --> job --> [fv_src_req] --> src_mem_ar   [output] --> src_ime_mb
                                                 |                             ^
                                                 v row records (FIFO 32)       |
                    mem_src_r --> [fv_src_asm] --> slot RAM (256 x 128) --> src_rfn_rd
                                       |                                       |
                                       +--> [fv_src_sub] --> sub FIFO (8) -----+

Acceptance and slots
--------------------

src accepts an MB command when fewer than FV_SRC_SLOTS slots are in use and the set-up stage
is free. Acceptance takes the next slot (slots are used in cyclic order 0, 1, ..., 7, 0, ...),
pushes the MB header with its slot into the header FIFO and starts the set-up with the
frame-parameter table entry of the command's TAG (a 4:1 multiplexer, the fields registered at
acceptance). A slot is in use from its acceptance until rfn's release event for it; releases
come in coding order, so the oldest slot in use is always the one released (the bound checker
asserts ``src_rfn_rel_slot`` equals it). ``sch_src_mbc_ready`` depends on registered state only.
``src_sch_room2`` is high while at most FV_SRC_SLOTS - 2 slots are in use, the set-up stage is
free and the row request engine (fv_src_req) has no job: a command accepted then is taken by
the request engine as its set-up ends, so the set-up is free again 7 cycles after the
acceptance and a second command is accepted without waiting for a release or for the first
MB's requests. It depends on registered state only.

Set-up (fv_src_setup)
---------------------

For the MB at (mbx, mby), with the entry's CROP_X, CROP_Y, CROP_W, CROP_H, strides, plane bases
and format, the set-up computes in five registered steps (one multiply or one add per step):

#. ``lx = CROP_X + 16 mbx``; ``ly = CROP_Y + 16 mby``; ``n = min(16, CROP_W - 16 mbx)``;
   ``ry = min(16, CROP_H - 16 mby)``; ``cx = CROP_X / 2 + 8 mbx``; ``cy = CROP_Y / 2 + 8 mby``.
#. ``py = ly * Y_STRIDE``; ``pc = cy * C_STRIDE``.
#. ``ty = py + lx``; ``tc = pc + (NV12 ? lx : cx)``.
#. ``ay = SRC_Y + ty``; ``a0 = SRC_CB + tc``; ``a1 = SRC_CR + tc``.
#. per plane the byte offset in the first beat ``off = a mod FV_MEM_BEAT_B``, the valid bytes
   ``nb`` (luma and NV12 chroma: n; I420 chroma: n / 2), the beats per row
   ``cnt = ((off + nb - 1) >> log2(FV_MEM_BEAT_B)) + 1`` and the valid rows (luma ry, chroma
   ry / 2).

Because CROP_X, CROP_W and CROP_H are even (descriptor checks), n, ry, the chroma size and the
chroma row count are exact halves; because the plane bases are 256-byte aligned and the
strides multiples of 16, every row of a plane has the same offset ``off`` and beat count
``cnt``. Every beat read lies inside the row's ``Y_STRIDE`` (``C_STRIDE``) bytes, so src never
reads outside the source planes.

The result waits in a job register until the request engine takes it; the set-up then accepts
the next MB, so set-up overlaps the previous MB's requests.

Row requests (fv_src_req)
-------------------------

Planes are requested in the order luma (16 rows), then Cb (NV12: the CbCr plane; 8 rows), then
for I420 Cr (8 rows). Row r of a plane is read at ``a + min(r, rows - 1) * stride``: a row below
the picture (r >= rows) reads the last picture row again, which gives the vertical edge
replication of doc/formats.rst. A row is one burst of ``cnt`` beats from the beat-aligned
address, or two bursts when those beats cross a 4 KB boundary (the first up to the boundary,
the second from it). One request is issued per cycle (the request register is the AXI-request
stream's register); the first request of each row also pushes the row record (slot, plane, row,
off, nb, cnt, format, last row of the MB) into the row-record FIFO, which holds 32 rows; the
engine waits while it is full. Requests carry CH and TAG of the MB, TAGV = 1 and CLI =
FV_CLI_SRC. Per MB: 16 + 8 rows (NV12) or 16 + 16 rows (I420) of one to two beats at 128 bits
(one to three at 64 bits): at most 64 requests and 64 beats (128-bit) per MB, within the
200-cycle stage budget of doc/architecture.rst.

Assembly (fv_src_asm)
---------------------

Reads return in request order, so the oldest row record describes every beat that arrives.

#. Beats of a row are collected into a window of ``2`` (128-bit) or ``3`` (64-bit) beats; the
   row's last beat completes the window, which is registered with the row record.
#. Byte alignment: byte i (0..15) of the row is window byte ``off + i``.
#. Edge replication: byte i >= nb takes byte nb - 1 (luma, I420 chroma) or byte
   ``nb - 2 + (i mod 2)`` (NV12 chroma: the last CbCr pair). The result is registered.
#. Write: luma row r to word r of the slot. Chroma rows are paired: the even row is held, the
   odd row writes the word ``16 + r / 2`` (Cb) or ``20 + r / 2`` (Cr) with the even row in bytes
   0..7 and the odd row in bytes 8..15. An NV12 row holds both Cb (even bytes) and Cr (odd
   bytes), so its odd row writes two words: Cb at once and Cr in the next cycle. To keep that
   cycle free, ``mem_src_r_ready`` is low for the one cycle after the last beat of an odd NV12
   chroma row; it is high in every other cycle, so the unit accepts one beat per cycle
   otherwise.

The slot RAM is one fv_ram_1r1w of 256 words of 128 bits, word ``32 slot + w`` (words 24..31 of
each slot unused). The write port belongs to fv_src_asm; the read port to rfn
(``src_rfn_rd_*``, read data one cycle after ``rd_en``, FV_SRC_RD_LAT). rfn reads only slots it
has been offered, and src writes only the slot being assembled, which rfn has not been offered:
reads and writes never meet at one address.

Subsampling and output
----------------------

fv_src_sub adds the four pixels of each 4x4 column of a written luma row into four 12-bit
accumulators; after rows 3, 7, 11 and 15 it stores ``acc >> 6`` as elements 4q + p (q = r / 4,
p = 0..3) of the MB's 16 subsampled pixels and clears the accumulators. When the MB's last slot
word is written (its last chroma word) the 96 subsampled bits are pushed into the subsample
FIFO. ``src_ime_mb_valid`` is high when the subsample FIFO is not empty; the record is the
header FIFO's oldest entry (MB header and slot) with the subsample FIFO's oldest entry, both
from registered FIFO outputs. The transfer pops both. Both FIFOs hold eight entries, one per
slot, and can never overflow.

Latency and throughput
----------------------

Command acceptance to the first request: 6 cycles (set-up 5, request register 1). Last beat of
an MB to ``src_ime_mb_valid``: 6 cycles. One request per cycle and one beat per cycle, except
the one-cycle gap after each odd NV12 chroma row (four per MB).

Abort and errors
----------------

src has no abort logic of its own: reads of an aborted frame that the memory port completes
locally return zero beats with FV_MRSP_DROP in the usual count, and a burst with SLVERR or
DECERR returns its full beat count; src assembles these MBs like any other and passes them on,
and the later stages drain them (doc/architecture.rst, errors). The memory port reports the
error to sch.

Checkers
--------

dv/assert/src: stream rules of ``sch_src_mbc``, ``src_mem_ar`` and ``src_ime_mb`` (payload
stable while valid, valid held until ready); slots in use at most FV_SRC_SLOTS; release of the
oldest slot only; no read beat without a row record; read and write of the slot RAM never at
one address in one cycle.
