Sliding reference cache (refc)
==============================

This page is the microarchitecture of rtl/refc (modules ``fv_rfc_*``, unit prefix rfc): the
belt store, its fill engine, the leases and the read ports. doc/belt.rst fixes the geometry, the
ring of physical columns, the fill and entry rules, the padding and the two stores; this page
fixes how the RTL realizes them, with every latency and ordering a test can observe. The
interfaces are those of doc/interfaces.rst (Group-start event, MB command, Belt read ports,
Lease interface, Memory-port client interface, Frame-parameter table lookup, Abort, status and
frame done); the names K, FT, NTC, TR, SLIDE, L, R, F are doc/belt.rst's. The design follows
the cache organization of "A 1.59Gpixel/s Motion Estimation Processor with -211-to-211 Search
Range for UHDTV Video Encoder" (Zhou et al.), sections IV.C, IV.D and VI.

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Function
   * - ``fv_rfc``
     - unit top: the five blocks below and the column-command queue (``fv_fifo_sync``, 4
       entries) between the fill requester and the fill writer
   * - ``fv_rfc_lease``
     - MB-command intake, pending and held lease queues, entry rule, left bound, read context
   * - ``fv_rfc_fetch``
     - fill requester: group-start queue (4 events), column walk in ring order, fill rule,
       tile reads on the FILL client, ring restart
   * - ``fv_rfc_fill``
     - fill writer: tile assembly from read beats, vertical, left and right padding, zero
       tiles of aborted frames, the column bound R and the segment count
   * - ``fv_rfc_bank``
     - full-resolution store: ``CFG_RFC_BANKS`` one-port banks (``fv_ram_sp``), bank
       arbitration, the three block-read ports and the 2-D cyclic shifter
   * - ``fv_rfc_sub``
     - companion subsampled store: ``FV_SUB_BANKS`` 1R1W banks (``fv_ram_1r1w``), sixteen
       averagers, the coarse-search read port
   * - ``fv_rfc_avg``
     - one 4x4 averager, (sum of 16 pixels) >> 6, two pipeline stages

The unit takes the same configuration parameters as ``fv_venc`` (the ``CFG_*`` names without
the prefix) and includes ``fv_cfg_derived.vh``, ``fv_defs.vh``, ``fv_if.vh`` and ``fv_belt.vh``.
Elaboration stops when ``FV_BELT_CFG_OK`` is not 1 or the read widths do not match one word per
bank (``fv_rfc_bank``, ``fv_rfc_sub``).

Ports
-----

All interface signals are doc/interfaces.rst's; rfc drives the ready of every stream it
consumes from registers only (none depends on the same stream's valid or data).

.. list-table::
   :header-rows: 1
   :widths: 30 22 10 38

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - core clock; asynchronous active-low reset (core domain)
   * - ``sch_ftab``, ``sch_ftab_vld``
     - FV_TAG_N x FV_FTB_W, FV_TAG_N
     - in
     - frame-parameter table; rfc reads MBWM1, MBHM1 and REFY[0..1] of the tag of each
       group-start event and MBHM1 of each MB command; ``sch_ftab_vld`` is not used (events
       and commands come only for valid entries)
   * - ``sch_abort``
     - FV_TAG_N
     - in
     - abort level per tag, sampled per column (Abort)
   * - ``sch_rfc_mbc_valid/ready/data``
     - 1, 1, FV_MBH_W
     - in, out, in
     - MB commands
   * - ``sch_rfc_grp_valid/ready/data``
     - 1, 1, FV_GRP_W
     - in, out, in
     - group-start events (one per segment: a group at multi-camera, a row at sensor-node)
   * - ``ime_rfc_lease_valid/ready/data``
     - 1, 1, FV_LSQ_W
     - in, out, in
     - lease acquire
   * - ``mc_rfc_rel_valid/data``
     - 1, FV_LSR_W
     - in
     - lease release event
   * - ``ime_rfc_srd_valid/ready/data``, ``_rvalid``, ``_rdata``
     - 1, 1, FV_SRQ_W, 1, FV_SRD_W
     - in, out, in, out, out
     - subsampled reads
   * - ``rfn_rfc_brd_*``, ``md_rfc_brd_*``, ``mc_rfc_brd_*``
     - 1, 1, FV_BRQ_W, 1, FV_BRD_W each
     - in, out, in, out, out
     - block reads (valid, ready, data, rvalid, rdata)
   * - ``fill_mem_ar_valid/ready/data``
     - 1, 1, FV_MRQ_W
     - out, in, out
     - FILL client read requests (CLI = FV_CLI_FILL)
   * - ``mem_fill_r_valid/ready/data/last/resp``
     - 1, 1, FV_MEM_DATA_W, 1, FV_MRSP_W
     - in, out, in, in, in
     - FILL client read data
   * - ``rfc_sch_fill_valid``, ``rfc_sch_fill_tag``
     - 1, FV_TAG_W
     - out
     - event: one 256-byte reference read issued (its AR transfer), for CH_REF_BYTES
       (doc/sched.rst)
   * - ``rfc_idle``
     - 1
     - out
     - level: no segment queued or in progress, no column command queued, no tile being
       written, no lease held and no ring position live

The unit has no write client: the belt is written only from FILL read data.

Lease bookkeeping (``fv_rfc_lease``)
------------------------------------

MB commands. A command of an I frame is taken (ready as for any command) and dropped. A
command of a P or B frame enters the *pending queue* (``fv_fifo_sync``, 8 entries) with its
TAG, POS, MBX, kind (B or not), belt tops BTOP[0..1], a *bottom-row* flag, a *segment-end* flag
and a 4-bit *segment number*:

- segment start: GRP_FIRST at multi-camera, ROW_FIRST at sensor-node; the segment number of
  the first inter command after reset is 0, and it increments at every segment start of an
  inter command;
- bottom row: the group's row 3 or the frame's last MB row (MBY = MBHM1) at multi-camera;
  every row at sensor-node;
- segment end: GRP_LAST at multi-camera, ROW_LAST at sensor-node.

``sch_rfc_mbc_ready`` is the pending queue's ``in_ready`` (low only while 8 commands wait).

Grant. ``ime_rfc_lease_ready`` is high when all of these hold:

1. the pending queue is not empty;
2. the entry rule holds for its head: with ``age`` = (segments completed by the fill writer
   - head's segment number) mod 16, either age = 0 and R > MBX + K (the writer's column bound,
   below), or 1 <= age <= 7 (the head's segment is complete); ages 8 .. 15 mean the segment has
   not been filled yet;
3. fewer than FV_LEASE_DEPTH (16) leases are held.

ready is a function of registers only: it does not look at the acquire's data. doc/interfaces.rst
requires the acquire to be the oldest MB command without a lease; ime sends acquires in coding
order, so the head is that command; the bound checker asserts that TAG and POS of every granted
acquire equal the head's (``a_lease_head``). At the grant the head moves to the *held queue*
(``fv_fifo_sync``, 16 entries) and its belt tops and kind become the read context.

Release. Every ``mc_rfc_rel_valid`` pulse pops the held queue (releases are in coding order;
the checker asserts the released TAG and POS equal the oldest held lease, ``a_release_order``,
and that a lease is held, ``a_release_held``). A release of a bottom-row MB moves the left
bound at the next edge:

- not the segment end: x_b = x_b + 1, and the left bound's ring position L\ :sub:`pos` and
  slot advance by 1 (freed positions ``lse_adv`` = 1);
- the segment end: x_b = 0, and L\ :sub:`pos` advances by FT to the next segment's base
  position B\ :sub:`s+1` = B\ :sub:`s` + W_mb + 2K (``lse_adv`` = FT).

A release of any other row leaves the bound unchanged. The slot advance is one add and one
conditional subtract of NTC; the 4- or 5-bit ring-position bits z(L) advance by the same amount
modulo ``FV_SUB_BANKS`` x ``FV_SUB_COLSETS``.

Read context. The read ports translate absolute tile columns with the left bound instead of a
per-MB p0: for a tile column c of the current lease segment, slot(c) = slot(L) + (c - L), with
one conditional subtract of NTC, and z(c) = z(L) + (c - L) modulo the power of two. This equals
doc/belt.rst's p0 rule because the positions of one segment are consecutive and every column a
held lease covers satisfies L <= c and c - L < NTC (c < F and F - L\ :sub:`pos` <= NTC). A
single context serves all held leases because they always belong to one segment: a segment's
first MB needs FT positions beyond the previous segment's last MB's lease, and 2 FT > NTC in
every configuration (doc/belt.rst, Group switch), so it is granted only after the previous
segment's last release. The context holds L (signed tile column, x_b - K), slot(L), z(L), the
belt tops of the latest grant, its kind and H, the rightmost lease column granted in the lease
segment: at a grant, H becomes MBX + K when the MB's segment number differs from that of the
previous grant, and max(H, MBX + K) otherwise (one add and one compare, registered at the grant
edge; reset: H = 0). In the multi-camera wavefront the latest grant is not always the rightmost
one (a bottom-row MB follows a top-row MB further right), hence the maximum. Every tile column
L .. H is complete (the entry rule of the grant that set H gives R > H) and live (its position
lies in [L\ :sub:`pos`, F)), so no fill writes it while it stays in that range. A read sees the
context of the cycle in which it is transferred; an MB's reads follow its grant.

Fill requester (``fv_rfc_fetch``)
---------------------------------

Group-start events enter a 4-entry queue (``sch_rfc_grp_ready`` is its ``in_ready``). The
requester takes one event at a time; an event of an I frame is dropped in one cycle. For a P or
B event it registers TAG, CH, kind, BTOP[0..1] (from the event) and MBWM1, MBHM1, REFY[0..1]
(from the table entry of TAG), then in three cycles computes per list the in-frame belt tile
rows tr_lo = max(0, -BTOP) .. tr_hi = min(TR - 1, H_mb - 1 - BTOP), the product max(BTOP, 0)
x W_mb (one multiply per segment, registered on both sides) and the tile index of (tr_lo,
column 0): REFY / 256 + max(BTOP, 0) x W_mb.

Ring restart. When the segment's kind (P or B) differs from the previous inter segment's, the
requester waits until no ring position is live (every lease of the previous kind released,
``fch_live`` = 0), then restarts the ring: slot 0, ring-position bits 0, and a one-cycle
``fch_ring_rst`` that resets slot(L) and z(L) in the lease block. The first inter segment after
reset starts at slot 0.

Column walk. Positions c + K = 0 .. W_mb + 2K - 1 of the segment, in order. For each:

1. *Admit* (at least one cycle): wait until ``fch_live`` < NTC (the fill rule: ``fch_live`` =
   F - L\ :sub:`pos`, incremented at each admission and decremented by ``lse_adv``). At the
   admission edge the column's slot and ring-position bits are taken and advanced (one
   conditional wrap at NTC), ``sch_abort[TAG]`` is sampled for the column, and for position 0
   the segment's base slot and bits are kept.
2. *Command* (columns 0 .. W_mb - 1 + K, not the left padding): a column command is offered to
   the command queue and held until taken. It carries the kind, right-padding flag (c >= W_mb),
   zero flag (abort sampled), column-0 flag, last-in-frame-column flag (c = W_mb - 1),
   segment-end flag (c = W_mb - 1 + K), the position c + K, the column's slot and bits, the
   segment's base slot and bits, and tr_lo, tr_hi of both lists. Columns c < 0 send no command:
   the writer fills them after column 0.
3. *Reads* (columns 0 .. W_mb - 1 of a frame not aborted): one read per in-frame tile, L0's
   tile rows tr_lo .. tr_hi in increasing order, then (B) L1's; ADDR = 256 x (tile index),
   tile index = base[l] + c + (tr - tr_lo) x W_mb (the row step adds W_mb), LEN =
   FV_TILE_Y_BEATS - 1 (16 beats at 128 bits, 32 at 64 bits), CH and TAG of the event,
   TAGV = 1, CLI = FV_CLI_FILL. One request per cycle while ``fill_mem_ar_ready`` is high;
   ``rfc_sch_fill_valid`` pulses with ``rfc_sch_fill_tag`` = TAG at every AR transfer.
4. *Next* (one cycle).

So a column costs 3 cycles plus one per read at least, and a left-padding position 2 cycles.
The requester runs ahead of the writer by up to the 4 commands of the queue and of the live
positions the fill rule allows (SLIDE columns beyond the newest lease in steady state,
doc/belt.rst, Progress): this is the fill look-ahead, which hides the memory latency.

Fill writer (``fv_rfc_fill``)
-----------------------------

The writer takes one column command at a time and assembles its tiles one by one; a finished
tile moves into the 2,048-bit *write buffer*, which the two stores write (Tile write) while the
next tile is assembled. For each belt of the column (L0, then L1 in a B frame) it visits the
belt tile rows in this order:

1. tile row tr_lo, from read data;
2. tile rows 0 .. tr_lo - 1 (above the frame): every pixel row is pixel row 0 of tile tr_lo;
3. tile rows tr_lo + 1 .. TR - 1: rows up to tr_hi from read data, rows below the frame with
   every pixel row equal to pixel row 15 of tile tr_hi.

A tile from read data takes the FILL client's beats in order (``mem_fill_r_ready`` is high only
while the writer collects a tile, and for the tile's last beat only while the write buffer is
free; beat b holds tile bytes FV_MEM_BEAT_B x b onwards, that is pixel row b at 128 bits, half
of row floor(b / 2) at 64 bits); reads return in request order, so the beats are the tiles in
the order above. The writer counts the beats itself: the tile's last beat is beat
FV_TILE_Y_BEATS - 1, and the checker asserts that ``mem_fill_r_last`` comes with it. The
response code is not used: an aborted frame's reads that mem completes locally return zero data
(FV_MRSP_DROP), and an errored read's data is written as returned (sch aborts that frame). A
column with the zero flag takes no data and writes zero tiles in every tile row.

Edges. As the tiles of column 0 move to the write buffer the writer keeps, per belt tile row,
the 16 pixels at X = 0 of each pixel row (after the vertical padding); from column W_mb - 1 it
keeps those at X = 16 W_mb - 1, and from each column's tiles tr_lo and tr_hi their pixel rows 0
and 15. After column 0's tiles it writes the K left-padding columns -K .. -1 (slots base slot +
0 .. K - 1, every belt tile row of every belt), each tile with every pixel row equal to the kept
X = 0 pixel of that row; a right-padding column (c >= W_mb) is written from the pixels kept at
X = 16 W_mb - 1. The kept pixels are those of the same segment: column 0 and W_mb - 1 precede every
padding column of the segment in the command order. Left and right padding of a zero-flag column
are zero tiles.

Column bound. The writer counts R + K in ``fil_rdone``: it is 0 at the start of a segment; when
the last tile of column 0's left padding has been written by both stores it becomes K + 1
(R = 1); when the last tile of column c > 0 has been written it becomes c + K + 1. When the
segment-end column is written, the segment count (4 bits, modulo 16) increments and
``fil_rdone`` returns to 0 for the next segment. The entry rule of the lease block compares with
these registers (one edge after the column's last write).

Tile cost: the writer chooses the source of the next tile (read data or generated) at the edge
where the current tile moves to the write buffer, and takes the next column command at the
edge where the previous command's last tile moves, so no cycle is spent between two tiles: a
tile from read data takes FV_TILE_Y_BEATS cycles of beats at the least (it moves to the write
buffer at the edge of its last beat, and the next tile's first beat can be taken in the next
cycle), also across columns; a generated tile moves in the first cycle the write buffer is
free. The write buffer is busy for the write (5 cycles at 16 banks, 8 at 4 banks, without bank
contention) and free one cycle later, so a tile from read data costs 16 cycles (multi-camera)
or 32 (sensor-node), the beats of the memory port at full rate, and hides the write of the tile
before it; generated tiles come one per 6 or 9 cycles.

Tile write
----------

``fil_tw_valid`` rises in the cycle after a tile moved into the write buffer, with the tile, its
kind, list, slot, ring-position bits and belt tile row, all held until both stores have
reported done (``bnk_tw_done`` and ``sub_tw_done`` pulse once each; the writer keeps a flag per
store). The buffer is free in the cycle after the later done, so ``fil_tw_valid`` is low for at
least one cycle between two tiles (both stores restart on it).

- Bank store: the write requests the bank arbiter (below) PPB times (1 at 16 banks, 4 at 4
  banks), one word per bank each; ``bnk_tw_done`` pulses in the cycle of the last bank write,
  the fifth cycle of the tile's offer (counting the cycle ``fil_tw_valid`` rises as the first)
  when every grant is immediate at 16 banks, the eighth at 4 banks.
- Subsampled store: the sixteen averagers start in the first cycle, the upper word (partition
  rows 0 and 1) is written at the edge ending the third cycle and the lower word (rows 2 and 3)
  at the edge ending the fourth, with ``sub_tw_done`` in the fourth cycle.

Both stores are written from the same tile, so a column is never valid in one store and stale
in the other.

Full-resolution store (``fv_rfc_bank``)
---------------------------------------

Banks. ``CFG_RFC_BANKS`` one-port banks of 128-bit words, depth ``FV_BELT_BANK_DEPTH`` (512 or
120), bank (px mod D) + D (py mod D) with D = ``FV_BELT_BANK_DIM``; word address BASE_b + (p x
TR + tr) x PPB + q (doc/belt.rst, Bank mapping and word layout). At 16 banks a bank is 65,536
bits and maps to fakeram macros; at 4 banks 15,360 bits.

Arbitration. One access of all banks per cycle: a tile-write word set or one block read.
Requesters are the fill writer and the three block-read ports (rfn, md, mc); ``fv_arb_rr``
grants round-robin, so a waiting requester is served after at most three other accesses. Each
port has a skid buffer (``fv_skid``): ``*_brd_ready`` is its registered "not full", so a port
can issue a request every cycle and keeps its throughput at one request per granted cycle.

Read pipeline. Request transferred at edge t; in the cycle after it the skid presents it to the
arbiter; when granted at once:

====  =====================================================================================
Edge  Stage
====  =====================================================================================
t+1   s1: request registered (list, tile column PX / 4, frame tile row PY / 4, PX mod 4,
      PY mod 4, port, kind)
t+2   s2: column offset c - L and slot(L), belt tile row PY / 4 - BTOP[list] (the left
      bound's column and slot are sampled in the same cycle, so a release between two reads
      never mixes them)
t+3   s3: slots p0 = slot(L) + (c - L) (one conditional wrap) and p1 = p0 + 1 (wrap), tile
      rows tr0 and tr0 + 1
t+4   s4: BASE + p x TR for both slots (a constant multiply: a shift or one add); per bank,
      the partition it holds in the D x D group, (px0 + ((bx - px0) mod D), py0 + ((by - py0)
      mod D)), its column (p0 or p1), tile row (tr0 or tr0 + 1) and word q; word address
      registered
t+5   bank access
t+6   s6: 2-D cyclic shift by (PX mod D, PY mod D) into spatial order, block registered
====  =====================================================================================

``*_brd_rvalid`` is high in the cycle after edge t + 6 (the requester samples it at edge t + 7)
with ``*_brd_rdata`` valid in that cycle only; each cycle the request waits in arbitration adds
one cycle. Responses of one port come in request order; responses never collide (one access per
cycle), so at most one ``*_brd_rvalid`` is high per cycle. Block pixel (i, j) is at bits
[8 (FV_RD_BLK j + i) +: 8]. A read whose columns or rows are outside the requesting MB's lease
or belt rows returns unspecified data (the requester must not issue it).

Write pipeline: the same stages with the writer's slot and tile row in place of the
translation; bank (bx, by) at write cycle w takes the tile's partition (bx, by) (16 banks) or
(2 (w mod 2) + bx, 2 floor(w / 2) + by) (4 banks).

Subsampled store (``fv_rfc_sub``)
---------------------------------

Banks. ``FV_SUB_BANKS`` (16 or 4) 1R1W banks of 48-bit words, depth ``FV_SUB_BANK_DEPTH`` (80 or
48): 3,840 and 2,304 bits, on flip-flops under every technology (below the 4,096-bit macro
threshold). Word placement is doc/belt.rst's: bank z mod ``FV_SUB_BANKS``, column set
floor(z / ``FV_SUB_BANKS``), address SBASE_b + wr x ``FV_SUB_COLSETS`` + cs, L1 at
``FV_SUB_B_L1_BASE``.

Read. ``ime_rfc_srd_ready`` is constant high. In the request cycle the unit forms z0 = z(L) +
(SPX - L) (the low ``FV_SUB_POS_W`` bits), and for bank b the element k = (b - z0) mod
``FV_SUB_BANKS``, its column set floor((z0 + k) / ``FV_SUB_BANKS``) mod ``FV_SUB_COLSETS``, its
word row SPY[k] - 2 BTOP[list] and the address; the banks read at the transfer edge t.
``ime_rfc_srd_rvalid`` is high in the cycle after edge t, with element k of
``ime_rfc_srd_rdata`` taken from bank (z0 + k) mod ``FV_SUB_BANKS`` in that cycle (a rotation
multiplexer after the bank outputs); the requester samples both at edge t + 1. One request per
cycle, no bank conflict for any request (consecutive columns are in consecutive banks). This
one-cycle response is what ``fv_ime`` is built for (doc/algorithms-me.rst, Pipeline and cycle
count).

Elements outside the live columns. In the request cycle the unit also forms SPX - L and H -
SPX (two subtracts of ``FV_SPX_W`` bits). Element k is read only when its tile column SPX + k
lies in L .. H, that is -(SPX - L) <= k <= H - SPX; for any other element the read enable of its
bank (z0 + k) mod ``FV_SUB_BANKS`` is low at edge t, and the element is zero in
``ime_rfc_srd_rdata`` (a mask registered at edge t with the rotation). An element inside L .. H
returns the belt's data of its column and word row, also where that column lies outside the
requesting MB's own lease (it is complete and live). This covers the sensor-node B reads: FT =
3 < 4 elements and SPX is the lease's first column, so element 3 lies one column right of the
lease; for the newest lease that column may be the one the fill writer is writing, and the
element returns zero. Rows are not masked: every element's word row must lie in the list's belt
rows (doc/interfaces.rst).

Write: see Tile write. A write and a read at the same edge never address the same word: the
written column lies right of H (at or beyond column R > H) and within NTC positions of
L\ :sub:`pos` (fill rule), and the banks read only columns L .. H, whose positions differ from
it by less than NTC <= ``FV_SUB_BANKS`` x ``FV_SUB_COLSETS`` and so have other ring-position
bits; the RAM checker asserts it.

Averager (``fv_rfc_avg``): stage 1 adds the four pixels of each row (four 10-bit sums), stage 2
adds the row sums and keeps bits 11:6 of the 12-bit total.

Abort
-----

A frame's abort (``sch_abort[TAG]``) changes only the fill data, never the bookkeeping. It is
sampled when each column of the frame's segment is admitted: a column admitted with the abort
bit set issues no read and writes zero tiles. The left padding columns follow column 0's flag
(they are written with it); a right-padding column has its own flag and, when it is clear,
replicates the kept pixels of column W_mb - 1, which may be zero. Bounds, segment counts, leases
and releases behave as for any frame, so the MBs of an aborted frame drain through the pipeline
(doc/architecture.rst, Errors and abort) and no state needs flushing. Reads already issued
complete from mem (locally with FV_MRSP_DROP and zero data when mem has not issued them); their
data is written as returned.

Reset
-----

``rst_n`` empties every queue, clears the states (requester idle, writer idle, no tile on offer,
no read in flight in the pipelines), the live count, the segment numbers (the first inter
segment gets number 0), the bound (x_b = 0, slot(L) = 0, z(L) = 0) and the column bound. The
banks and the datapath registers are not reset; nothing reads a bank word before a fill has
written it (entry rule), and every datapath register is loaded before use.

Cycle budget per MB
-------------------

Figures from the pipeline above (an analysis, not a measurement; the unit test measures them):

- Multi-camera: a segment is a group; one new tile column per column step of the wavefront,
  which codes up to four MBs (800 cycles at 200 cycles per MB). The writer needs, per P column
  with every tile row in the frame, 16 x 16 = 256 cycles, per B column 20 x 16 = 320 cycles
  (the 128-bit beats of the tiles), plus the bank contention a write meets under full read
  load (up to 3 cycles per tile, hidden while the next tile's beats arrive); the requester's
  reads of the next columns overlap the writes (look-ahead), so memory latency is hidden once
  SLIDE columns are ahead. A group start costs the fetch of columns 0 .. K and the left
  padding: P 12 x 256 + 11 x 16 x 6 = 4,128 cycles, B 9 x 320 + 8 x 20 x 6 = 3,840 cycles, after
  the previous group's leases have drained (doc/belt.rst, Group switch).
- Sensor-node: a segment is an MB row; one column per MB. Per column the writer needs 3 x 32 =
  96 cycles for P and 6 x 32 = 192 cycles for B (two belts), against the 200-cycle stage
  budget: these are the beat cycles of the 64-bit bus itself (6 tiles of 32 beats), so no
  writer can fill a B column with every tile row in the frame in fewer than 192 cycles, and B
  fills keep up only with the data streaming at full rate (8 cycles of margin). Columns with a
  tile row outside the frame need fewer beats (4 tiles: 128 cycles).
- Subsampled reads: one per cycle, never stalled. Block reads: one access per cycle shared by
  the three ports and the writer.

Timing
------

Every stage holds a few narrow (at most 10-bit) adds or compares after registers, plus
multiplexers: the column and tile-row subtracts of s2, the slot translation of s3 (6-bit add,
compare and subtract, then a 5-bit increment and compare), the base, constant-multiply and
tile-row adds (9 bits) and the bank-word selection (3-bit adds, 2:1 multiplexers) of s4, the
shifter (16:1 word multiplexers) of s6; in the subsampled read cycle, a 4- or 5-bit z0 add,
a 16:1 row multiplexer, a 7-bit subtract and add and the flip-flop bank's read multiplexer,
and beside them the live-column mask (two ``FV_SPX_W``-bit subtracts, a constant add or subtract
per element, a 16:1 selection per bank read enable); at a grant, the lease column MBX + K and
its compare with H; in the requester, one multiply of a 10-bit by a 9-bit operand per segment
between registers. The averager splits its 16-input sum over two stages.

Checker
-------

``dv/assert/refc/fv_rfc_chk.sv``, bound to every ``fv_rfc`` by ``fv_rfc_bind.sv``, asserts:
known control signals; valid and data held until the transfer on ``sch_rfc_mbc``,
``sch_rfc_grp``, ``ime_rfc_lease``, ``ime_rfc_srd``, the three block-read ports,
``fill_mem_ar`` and ``mem_fill_r``; the subsampled response exactly one cycle after each request
and ready constant high; a block response only for a request taken, at most one per cycle; a
one-hot bank grant; every fill read one 256-byte tile of the FILL client with TAGV set,
``r_last`` on exactly the last beat, data only with a read outstanding and one
``rfc_sch_fill`` event per read; the lease grant for the pending head (TAG, POS), fewer than 16
held, releases only with a lease held and in coding order; the fill rule (live positions never
above the segment kind's NTC); the tile and its place stable until both stores are done, and
each store's done once per tile; per block-read port (``a_brd_rfn_in_belt``,
``a_brd_md_in_belt``, ``a_brd_mc_in_belt``), every request transferred lies in the live
columns L .. H and in the belt rows [BTOP, BTOP + TR) of its list, with LIST = 0 in a P frame,
and every subsampled request's element rows lie in the list's belt rows
(``a_srd_in_belt_rows``): the rules of doc/interfaces.rst (Belt read ports) as far as the unit
can see them (it knows the union of the held leases, not the requesting MB), and the bound
that keeps every bank address inside its bank. The common-cell checkers (FIFOs, skid buffers,
arbiter, RAMs) bind to the instances inside the unit.

What was run
------------

Verilator ``--lint-only -Wall`` with ``lint/verilator_waivers.vlt`` and slang with
``lint/slang.flags`` on ``fv_rfc`` in both configurations (the sensor-node one through parameter
overrides), and the Yosys elaboration script ``syn/elab.tcl`` on ``fv_rfc`` in both: clean. A
bring-up simulation outside the repository drove both configurations through P, I, B and P
frames with random belt offsets, a memory model with random latency and back-pressure and
in-order releases, with the checkers bound, and compared every block and subsampled read with
an independent model of the padded reference frames; it is not the unit test, which is written
from this page. With a memory that returns every beat at once, that simulation measured 163
cycles per column for the multi-camera P belt of a 6-row frame (6 tiles from read data, 10
generated: 6 x 17 + 10 x 6.1) and 76 cycles per column for the sensor-node P belt of its first
row (2 tiles from read data, 1 generated), and block reads answered at edge t + 7 (t + 8 when a
fill write won the arbitration).

The unit tests ``fv_rfc_multicam`` and ``fv_rfc_sensor`` (dv/unit/refc), written from this page,
doc/belt.rst and doc/interfaces.rst, run in ``make test``; with ideal memory they measure 256 (P)
and 320 (B) cycles per tile column at multi-camera with every tile row in the frame, and 96 and
192 at sensor-node (averages over the frames 229.3, 290.0, 88.3 and 176.7), the beat cycles of
the tiles. They also count the block and subsampled reads of a segment issued after the next
segment's first fill write (the cycle the writer takes the last beat of that segment's first
tile): 0 in both frame kinds at multi-camera and in P frames at sensor-node, as doc/belt.rst
(Group switch) predicts for NTC < 3K + 2; 225 of the sensor-node B reads in ``fv_rfc_sensor``. ``fv_rfc_sensor_srd_partial`` adds sensor-node B subsampled reads that
cover the 3-column lease with 4 elements (SPX one column left of the lease or at its first
column); it checks every element inside L .. H against the reference, also those outside the
MB's own lease, and every other element zero, and requires some of the latter. ``make synth
SYNTH_TOP=fv_rfc SYNTH_F=rtl/refc/refc.f SYNTH_SDC=syn/fv_unit.sdc`` (multi-camera parameters,
slow corner, 2 ns) gives a worst setup slack of +296.4 ps, in the bank store's access stage
(the same figure before and after the fill writer streamed consecutive tiles without a select
cycle); the
live-column mask register of the subsampled port has +791.1 ps.
