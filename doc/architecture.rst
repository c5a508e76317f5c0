Architecture
============

This page fixes the structure of Fulmar-VENC: units, clock domains and crossings, reset, the
macroblock (MB) coding order, slices, the MB pipeline, the frame-parameter table, ordering
rules, error handling and the room left for the next release. Signal-level contracts are in
doc/interfaces.rst; memory layouts, the context RAM and the belt in doc/formats.rst and
doc/belt.rst; algorithms in doc/algorithms-me.rst and doc/algorithms-coding.rst; registers in
doc/registers.rst. Names of widths and encodings are those of ``rtl/include/fv_cfg_derived.vh``,
``fv_defs.vh`` and ``fv_if.vh``.

Block diagram
-------------

::

   PCLK (100 MHz)  |              core_clk (500 MHz)                       | axi_aclk (400 MHz)
                   |                                                       |
   APB4 -->+------+|   +--------------------------------------------+     |
           | APB4 ||   | sch: shadows, core registers, descriptor   |     |
           | slave|<=HS=>| rings, EDF / WRR, MB sequencer, context  |     |
           | regs ||   | RAM, frame-parameter table, abort          |     |
   irq  <--+------+|   +--+--------+--------+--------+---------------+     |
                   |      |MB cmd  |MB cmd  |group   |row QP    ^ done,     |
                   |      v        v        v start  v          | errors    |
                   |   +-----+  +-----+  +------+  +----+       |           |
                   |   | src |  | nbr |  | rfc  |  | rc |<-- sizes (vlc)    |
                   |   +--+--+  +--+--+  +--+---+  +----+                   |
                   |      |sub MB  |pred   |subsampled and block reads,     |
                   |      v        v       v leases                         |
                   |  [2 ime]->[3 rfn]->[4 fme]->[5 md]->[6 tq]-+->[7 vlc]->[nal]
                   |                                            +->[7 dbf]  |
                   |                                                       |
                   |  +--------------------------------------------------+ |   +--------+
                   |  | mem: client ports, token buckets, write credits, |<=AF=>| AXI4   |--> AXI
                   |  | return buffers, error routing                    | |   | master |
                   |  +--------------------------------------------------+ |   +--------+

   HS: fv_sync_handshake (register accesses in, interrupt events out)
   AF: fv_fifo_async (AR, AW, W toward AXI; R, B toward the core)

The memory-port clients are sch, src, rfc, mc, nbr, dbf, vlc and nal
(client list in doc/interfaces.rst, memory-port client interface). The numbers 2 to 7 are pipeline
stages; stage 1 is src.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Unit
     - Prefix
     - Role
   * - sched
     - sch
     - Command processor: registers, descriptor rings, earliest-deadline-first (real-time)
       and weighted round-robin (best-effort) selection, the MB sequencer, the context RAM,
       the frame-parameter table, interrupts, per-channel abort, frame retirement.
   * - mem
     - mem
     - Memory port: client arbitration, per-channel token-bucket regulators, AxQOS, write
       credits, return-buffer reservation, the AXI-domain AXI4 master, error routing.
   * - src
     - src
     - Source fetch (NV12 or I420, stride, crop, edge padding), 4x4 averaging to 6 bits,
       the source queue (FV_SRC_SLOTS slots, at least four MBs ahead of coarse search).
   * - refc
     - rfc
     - Sliding reference cache: belts, fill engine with boundary padding, subsampled store,
       leases, read ports.
   * - ime
     - ime
     - Coarse integer search: rhombus (P) or two rectangular windows (B), diagonal scan,
       best two candidates per list.
   * - fme
     - rfn, fme
     - Refinement (variable-block-size SAD tree over +/-3 by +/-2 per candidate) and
       fractional search (half-pel filter, directional 12-candidate pattern, truncated DCT
       cost, bi-prediction cost).
   * - md
     - md
     - Mode decision: P_Skip and B direct, Intra16x16, serial Intra4x4 loop, chroma intra,
       final decision with exact MV predictors.
   * - tq
     - tq, mc
     - Chroma reference fetch, luma and chroma motion compensation, transform,
       quantization, inverse transform, reconstruction, CAVLC size bound and I_PCM fallback.
   * - nbr
     - nbr
     - Neighbor context: top-row and left storage, MV prediction, P_Skip, B spatial direct,
       colocated read and write, the neighbor scoreboard.
   * - dbf
     - dbf
     - Deblocking: boundary strength, edge order, line buffer, idc 0/1/2, tile writer,
       save and restore of a preempted frame's deblocking state.
   * - ec
     - vlc, nal
     - CAVLC coder into row staging; NAL packer: parameter sets, slice headers, row join,
       emulation prevention, bitstream rings.
   * - rc
     - rc
     - Rate control: CBR, VBR, fixed QP; one QP per MB row; per-channel rate state.

Top-level structure. ``fv_venc`` (rtl/top) holds the reset synchronizers, the register file with
its crossing (fv_sch_regs), the command processor fv_sch_cmd, the memory port fv_mem_port, source
fetch fv_src, rate control fv_rc and the MB pipeline ``fv_venc_pipe``.
``fv_venc_pipe`` is structure only: it instantiates fv_rfc, fv_ime, fv_rfn, fv_fme, fv_md,
fv_nbr, fv_mc, fv_tq_mb, fv_dbf, fv_vlc and fv_nal and connects them to each other and to the
ports of ``fv_venc`` as doc/interfaces.rst states, adding no register and no logic of its own.
The register file takes the synchronized hard core reset; every other core-domain unit, the
pipeline included, takes the unit reset, which the soft reset of doc/registers.rst also
asserts. The wrappers ``fv_venc_multicam`` and ``fv_venc_sensor`` fix the parameters of the two
configurations, which ``fv_venc`` checks at elaboration.

Clock domains and crossings
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Domain
     - Clock, reset
     - Contents
   * - core
     - core_clk 500 MHz, core_rst_n
     - Every unit above, the core-domain copies (shadows) of configuration registers, the
       core-domain registers (status, pointers, counters, timer) and the core side of mem.
   * - AXI
     - axi_aclk 400 MHz, axi_aresetn
     - The AXI4 master side of mem: AR/AW issue, W forwarding, R and B acceptance.
   * - APB
     - PCLK 100 MHz, PRESETn
     - The APB4 slave, the register file (doc/registers.rst: apb and shadow registers,
       interrupt status, enable and summary) and the irq output register.

Crossings (no other signal crosses a domain boundary):

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Path
     - Common cell
     - Content and rule
   * - core to AXI: read requests
     - fv_fifo_async
     - AR fields (address, length, ID = client, QoS), issued by the core side only after
       the client's return buffer has room for the whole burst and a read slot is free.
   * - core to AXI: write requests
     - fv_fifo_async
     - AW fields, issued only with a write credit.
   * - core to AXI: write data
     - fv_fifo_async
     - W data, strobes, last.
   * - AXI to core: read data
     - fv_fifo_async
     - R data, ID, response, last. The AXI side holds RREADY high whenever the FIFO has room;
       the core side always drains it into the reserved return buffers.
   * - AXI to core: write responses
     - fv_fifo_async
     - B ID and response; the core side always accepts.
   * - APB to core: register access
     - fv_sync_handshake
     - One request per access that needs the core: a write of a shadow register (copied to
       its core-domain shadow; doorbells are such writes) or any access of a core register.
       The core returns read data and the error flag with the acknowledge; PREADY stays low
       until it arrives (doc/registers.rst, wait states and PSLVERR).
   * - core to APB: interrupt events
     - fv_sync_handshake
     - Event records (channel, causes) that set interrupt status bits in the APB domain. The
       core publishes the state an event reports before it sends the event.
   * - quasi-static levels
     - fv_sync_2ff
     - Only single-bit levels that change while their receiver ignores them (doc/registers.rst
       names any); no multi-bit value crosses this way.

irq is driven from an APB-domain register (doc/registers.rst), so it needs no crossing.

Reset
-----

Each domain has its own active-low asynchronous reset input (core_rst_n, axi_aresetn,
PRESETn). Each is asserted asynchronously and deasserted synchronously to its clock by an
fv_rst_sync instance at the top level; test_en bypasses the synchronizers for scan. Control
state (valid bits, FSM state, pointers, counters, credits) is reset; datapath registers have
enables and are not reset. The block is reset as a whole: the integrator asserts all three
resets together and may release them in any order; the asynchronous FIFOs hold their
pointers in reset until both of their sides are out of reset (fv_fifo_async gives each side
a synchronized copy of the other side's reset). doc/integration.rst states the reset
sequence for software.

MB coding order
---------------

A **group** is CFG_GROUP_ROWS = 4 consecutive MB rows, starting at MB row 4g for group g.
Let W be the frame width in MBs and H its height in MBs. Group g has R_g = min(4, H - 4g)
rows; only the last group can be short. Groups are coded top to bottom, one after the other.
The order is the same for I, P and B frames.

Inside a group, with skew S:

* column step t runs 0, 1, ..., W - 1 + S (R_g - 1);
* within step t, rows r = 0, 1, ..., R_g - 1 in increasing order each code the MB
  x = t - S r of MB row 4g + r when 0 <= x <= W - 1 (otherwise that row codes nothing in
  the step).

S is CFG_GROUP_SKEW = 2 in the multi-camera configuration (wavefront). In the sensor-node
configuration (CFG_ROWS_IN_TURN = 1) S = W: the same formulas then code row 0 completely,
then row 1, and so on (raster order inside the group), against the same belt vertical offset;
doc/belt.rst describes the belt refill at each row.

Coding-order position. The position of MB (x, r) within its group is

.. math::

   q(x, r) = \sum_{r'=0}^{R_g-1} \min(\max(x + S (r - r'), 0), W)
             + \left|\{ r' < r : x + S (r - r') \le W - 1 \}\right|

and its position in the frame is ``pos = 4 W g + q(x, y - 4g)`` with g = floor(y / 4)
(all groups before the last have four rows). With S = W this gives q = r W + x. The MB
sequencer produces MBs in increasing pos; FV_MBH_POS carries it. The reference model uses
these formulas as its definition of the order.

Neighbor distances. In the steady state of a wavefront group (all four rows active, S = 2)
the neighbors of the MB at position p are at:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Neighbor
     - Position
     - Derivation
   * - A (left, x - 1, r)
     - p - 4
     - one step earlier, R = 4 MBs per step
   * - C (top-right, x + 1, r - 1)
     - p - 5
     - step t - (S - 1), one row earlier: (S - 1) R + 1
   * - B (top, x, r - 1)
     - p - 9
     - step t - S: S R + 1
   * - D (top-left, x - 1, r - 1)
     - p - 13
     - step t - S - 1: (S + 1) R + 1

For row 0 of a group the top neighbors lie in row 3 of the previous group, coded at least
W - 1 positions earlier. In rows-in-turn order the distances are A: 1, C: W - 1, B: W,
D: W + 1.

Why every neighbor is final in steady state. Mode decision (stage 5) writes the MB's chosen
motion data back to nbr when it finishes (ME-final); reconstruction (stage 6) writes the
final type, nonzero counts and reconstructed edges (coding-final). When each stage holds one
MB, the MB at position p enters coarse search (stage 2) when MB p - 4 enters stage 6, so A,
and the earlier C, B and D, have passed stage 5: the coarse-search center, which needs final
neighbor MVs, never waits. When MB p enters mode decision (stage 5), MB p - 4 has left stage 7,
so all coding-final data of its neighbors exists. The left neighbor at distance 4 is exactly
the depth from stage 2 to the end of stage 5; this is why the skew is 2 with four rows.

The guarantee is kept in every case (group ramp-up and ramp-down, short groups, narrow frames,
rows-in-turn order, a backed-up pipeline) by the **neighbor scoreboard**: each MB command
carries DEP, the position of its latest-coded available neighbor
(``DEP = max(pos(A), pos(C) if C is available, else pos(B))`` over available neighbors;
D always precedes B). Coarse search waits until nbr's ME-final count for the frame tag passes
DEP; mode decision and reconstruction wait for the coding-final count
(doc/interfaces.rst, neighbor scoreboard). Results therefore depend on the coding order only, never
on timing. In rows-in-turn order A is one position earlier, so every P and B MB of the
sensor-node configuration waits for its left neighbor's mode decision; its throughput is
bounded by that dependence (about the latency of stages 3 to 5 per MB), and the 240-cycle
target, which is stated for the multi-camera configuration, does not apply to it.

Slices
------

Slices are row-aligned. The slice height is per frame (FV_FTB_SLH): one MB row
(FV_SLH_ROW), one group (FV_SLH_GROUP; the short last group is one shorter slice) or the whole
frame (FV_SLH_FRAME). A best-effort channel uses one row or one group: a best-effort descriptor
whose effective slice height is the whole frame fails the descriptor checks (FV_ST_BAD_DESC,
doc/formats.rst). Every group boundary of a
best-effort frame is therefore a slice boundary and a preemption point; real-time frames are
never preempted. A switch to another channel happens only at a group boundary. At multi-camera
the four one-row slices of a group are coded together and end with the group: a real-time
frame's first MB is dispatched within 1,500 cycles of the end of the best-effort group in
progress at its doorbell, or of the doorbell when none is in progress (the real-time start
target; doc/sched.rst, real-time start latency).

Neighbors in another slice are unavailable (FV_MBH_AVL), so nothing but deblocking (with
disable_deblocking_filter_idc 0) crosses a slice boundary: that is why a preempted frame saves
only its deblocking state.

Rows of a slice are coded concurrently but appear in raster order in the byte stream: CAVLC
writes each row into its own staging slot, and the NAL packer joins the rows of a slice in
order, merges the trailing mb_skip_run of one row with the leading skip count of the next,
inserts the mb_qp_delta of each later row's first MB and the I_PCM alignment bits, and writes
the slice header, emulation prevention and trailing bits. The first MB of every row after the
first of a slice (FV_MBF_QPD) carries mb_qp_delta; a skip or zero-cbp MB there is coded as
the equivalent non-skip type with CodedBlockPatternChroma = 1 and all-zero chroma DC blocks
(doc/algorithms-coding.rst settles the I_PCM case). In one-row slices the row QP is the
slice QP.

The MB pipeline
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 22 12 60

   * - Stage
     - Name
     - Unit
     - Work per MB
   * - 1
     - Source fetch
     - src
     - Fetch luma and chroma (crop, pad), average 4x4 blocks to 6 bits, hold the MB in a
       source slot. The MB sequencer (sch) issues MB commands to src, rfc and nbr.
   * - 2
     - Coarse search
     - ime
     - 16x16 predictor from nbr (scoreboard wait), lease from rfc, subsampled search in
       the clamped window, best two candidates per list.
   * - 3
     - Refinement
     - rfn
     - Load a 32x32 region (holding the 28x26 refinement window and filter margin) per
       candidate, VBS SAD over +/-3 by +/-2, per-partition best integer MV and neighbor costs.
   * - 4
     - Fractional search
     - fme
     - Mode filter, half- and quarter-pel search on the stage-3 regions, bi-prediction cost.
       Bypassed (refinement results passed on through one register stage) when the frame's
       FME field is 0 (FME_ON = CFG_FME_EN and CTRL.FME_EN, doc/algorithms-me.rst).
   * - 5
     - Mode decision
     - md
     - Context and MV predictors from nbr (scoreboard wait), P_Skip / B direct, Intra16x16,
       Intra4x4 loop, chroma intra, final decision; ME-final write-back to nbr.
   * - 6
     - Reconstruction
     - tq (mc)
     - 6a chroma reference fetch for the final MVs; 6b luma MC from the belt (lease released
       after it), chroma MC, transform, quantization, reconstruction, CAVLC size bound and
       I_PCM fallback; coding-final write-back to nbr.
   * - 7
     - Entropy and deblocking
     - vlc, dbf
     - In parallel: CAVLC into the row's staging slot (the packer nal works per row, off the
       MB pipeline), and deblocking with the reconstructed tile writes.

Every stage finishes one MB in at most **200 core cycles** in steady state; the 40 cycles
left within the 240-cycle target cover group and channel switches, slice headers and bubbles.
The pipeline is in order: each stage takes MBs in position order, across frames in dispatch
order. Stages hand MBs over through ping-pong buffers (doc/interfaces.rst, stage handoff), so
each stage can hold one MB being produced while the next stage consumes the previous one.

What absorbs bursts:

* memory latency of source reads: the source queue (four MBs ahead of coarse search);
* memory latency of belt fills: the fill engine works ahead on the MB commands and the
  group-start event (look-ahead), limited only by leases;
* memory latency of chroma reads: the stage 6a buffer, filled while the previous MB is in 6b;
  for mode decision's skip test, md's chroma store, filled from the reads md issues at the next
  MB's context response while the current MB is in F (doc/md.rst), and the CFETCH return buffer
  sized for both users (doc/mem.rst);
* data-dependent CAVLC time: the vlc input ping-pong buffer and its staging-write FIFO (the
  average meets 200 cycles; a single MB may take longer);
* packing time: row staging in memory decouples nal completely from the pipeline; dispatch
  of a group waits for a free staging slot per row of the group, and a best-effort run whose
  next group cannot get them holds its group's last MB or ends there (doc/sched.rst, run end),
  so the pipeline never blocks on output space;
* write back-pressure: write credits reserved for reconstruction and bitstream writes.

Frame tags and the frame-parameter table
----------------------------------------

Every MB carries a FV_TAG_W = 2-bit **frame tag**: the index of its entry in the
frame-parameter table held by sch. A tag denotes one **run**: the groups of one frame
dispatched between two switch points (a whole frame for a real-time channel). Up to
CFG_FRAMES_IN_FLIGHT = 4 runs are in flight, since a channel switch overlaps the tail of
one run with the head of the next and a preempted frame may still be draining. A
preempted frame does not keep its tag: its tag is retired when its in-flight MBs have drained,
and its resumption takes a new tag with the same stream parameters and FV_FTB_RUNR = 1.
Best-effort runs hold at most FV_TAG_BE = CFG_FRAMES_IN_FLIGHT - 2 tags at once, since a run
whose bitstream ring stays full keeps its tag until software reads the ring; the two others
are left to real-time runs (doc/sched.rst, tag reserve).

Allocation: sch writes an entry only while the tag is free, then marks it valid before the
first MB command of the run. Retirement: the entry is released when dbf (all tiles'
write responses), nbr (all colocated writes' responses) and nal (all slices of the run
published, or discarded) have reported the run done (doc/interfaces.rst, abort, status and
frame done). While valid, an entry does not change. Units select fields by tag; they may copy
the fields they need at MB entry.

.. list-table::
   :header-rows: 1
   :widths: 12 18 40 30

   * - Field
     - Width
     - Meaning
     - Readers
   * - CH
     - FV_CH_W
     - channel
     - all
   * - FT
     - FV_FTYPE_W (2)
     - frame type I, P, B
     - all
   * - IDR
     - 1
     - IDR picture
     - nal, rc, nbr
   * - HDR
     - 1
     - SPS and PPS precede the frame (IDR or descriptor request)
     - nal
   * - CLS
     - FV_CLS_W (1)
     - channel class (real-time, best-effort)
     - mem, rc
   * - MBWM1, MBHM1
     - FV_MBX_W, FV_MBY_W
     - width and height in MBs minus 1
     - src, rfc, ime, nbr, mc, dbf, vlc, nal, rc
   * - CROPX, CROPY
     - FV_STRIDE_W (16) each
     - top-left source pixel of the picture
     - src
   * - CROPW, CROPH
     - FV_CROPW_W, FV_CROPH_W
     - picture size in pixels (W = ceil(CROPW / 16)); frame_cropping when not a multiple of 16
     - src, nal
   * - SFMT
     - FV_SFMT_W (1)
     - source format NV12 or I420
     - src
   * - SRCY, SRCU, SRCV
     - FV_MEM_ADDR_W each
     - source plane bases (SRCU is the CbCr plane for NV12; SRCV unused then)
     - src
   * - SSTRY, SSTRC
     - FV_STRIDE_W (16) each
     - source luma and chroma strides, bytes
     - src
   * - RECY, RECC
     - FV_MEM_ADDR_W each
     - reconstruction luma and chroma tile bases
     - dbf
   * - REFY[FV_NREF], REFC[FV_NREF]
     - FV_MEM_ADDR_W each
     - reference tile bases, [0] L0, [1] L1
     - rfc (luma), mc (chroma)
   * - SAMEREF
     - 1
     - 1: a B frame whose L0 and L1 are one picture (descriptor L0_Y = L1_Y, doc/formats.rst,
       descriptor layout); 0 for I and P frames and for B frames with L0_Y != L1_Y
     - dbf
   * - COLW, COLR
     - FV_MEM_ADDR_W each
     - colocated data write base (I, P) and read base (B: the L1 reference's data)
     - nbr
   * - QP, QPOVR
     - FV_QP_W (6), 1
     - descriptor QP and QP_OVR (code the whole frame at QP)
     - rc
   * - RCM
     - FV_RCM_W (2)
     - rate-control mode
     - rc
   * - SLH
     - FV_SLH_W (2)
     - slice height code (after the best-effort rule)
     - sch, vlc, nal
   * - DIDC, DALPHA, DBETA
     - 2, 4, 4
     - disable_deblocking_filter_idc, slice_alpha_c0_offset_div2, slice_beta_offset_div2
       (signed)
     - dbf, nal
   * - CQPO
     - 5
     - chroma_qp_index_offset (signed)
     - tq, dbf, nal
   * - FNUM, POC, IDRID
     - 8, 8, 16
     - frame_num, pic_order_cnt_lsb, idr_pic_id
     - nal
   * - LEVEL
     - 8
     - level_idc
     - nal
   * - STGB, STGSZ
     - FV_MEM_ADDR_W, FV_STG_SZ_W (20)
     - row staging area base and slot size in bytes
     - vlc, nal
   * - DBSV
     - FV_MEM_ADDR_W
     - deblocking save area base
     - dbf
   * - RUNR, RUNY0
     - 1, FV_MBY_W
     - the run resumes a preempted frame; first MB row of the run
     - dbf, nal
   * - FME
     - 1
     - FME_ON of the frame (doc/algorithms-me.rst), sampled at the frame's first MB dispatch; a
       resumed run takes it from the context RAM (FME_ON, doc/formats.rst)
     - fme
   * - STAB, STABN
     - FV_MEM_ADDR_W, 16
     - slice table byte address and entry count (descriptor STAB and STAB_N, doc/formats.rst,
       slice table); STABN = 0: no slice table
     - nal
   * - DIDX
     - 16
     - ring index of the frame's descriptor (INFO of the slice table records)
     - nal

sch writes every field, from the frame's descriptor (doc/formats.rst) and the channel's
registers (doc/registers.rst), taken at run start. The bit layout is FV_FTB_* in
``fv_if.vh``; FV_NREF leaves room for more reference indices.

Ordering rules
--------------

* A frame that reads a reference (P, B) is dispatched only after every tile write of that
  reference has its write response (the reference's runs are retired).
* A B frame is dispatched only after every colocated write of its L1 reference has its write
  response.
* A slice is published (ring write pointer, slice interrupt) only after the write response of
  its last byte; a staging row is reported done to nal only after its writes' responses.
* The pipeline is in order, and all write-backs to nbr are in position order, which is what
  makes a single per-tag count a complete scoreboard.
* Rate control answers a row's QP request only from sizes counted by the K-position rule
  (doc/interfaces.rst, rate control), so scheduling never changes a byte stream.

Error handling by draining
--------------------------

A frame is aborted by a bus error on any of its requests (SLVERR or DECERR), a software abort
of its channel or a staging-slot overflow (a bad descriptor is rejected before any MB is
dispatched). sch then sets the tag's bit of
FV_TAG_N-bit ``sch_abort`` (held until the tag retires) and stops dispatching the frame's MBs
after its current group.
No stage has a flush path; what each unit does with an aborted frame's MBs:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Behavior for MBs and requests of an aborted tag
   * - sch
     - Finishes the frame's current group (so that every assigned staging slot gets a row
       record) and dispatches no further MB of the frame; records the first cause (FV_ST_BUS_ERR,
       FV_ST_ABORTED, FV_ST_STG_OVF) in the status word; retires the tag when the done
       reports arrive; sets the channel's NEED_IDR (a following non-IDR frame completes with
       FV_ST_NEED_IDR, doc/formats.rst); raises the frame-error or abort-done interrupt.
   * - mem
     - Reads not yet issued on AXI complete locally with FV_MRSP_DROP and zero data, every
       beat delivered, last on the final beat; reads already issued complete normally.
       Writes not yet issued consume their data and return a local FV_MRSP_DROP response.
   * - src, rfc, nbr, mc
     - Process the (possibly garbage) read data as usual; no special state.
   * - ime, rfn, fme, md, tq
     - Process the MBs as usual; leases are acquired and released as usual.
   * - vlc
     - Codes the MBs and reports rows as usual (its writes are dropped by mem).
   * - nal
     - Discards the rows of the tag (frees their staging slots, writes nothing, publishes no
       slice) and reports the run done with ABT = 1.
   * - dbf
     - Filters and writes as usual (writes dropped); reports done when all responses are in.
   * - rc
     - Answers requests as usual; the channel's next frame is an IDR frame, which resets
       the rate state (doc/algorithms-coding.rst).

Every unit thus sees a normal MB stream and no stage can deadlock on an abort. Other
channels run on untouched; their tags have no abort bit.

Next release: room in the interfaces
------------------------------------

* Lossless reference compression: the belt fill path is a valid/ready stream from the FILL
  client's read data to the fill writer (doc/refc.rst), so a decompressor is inserted as one
  more stream stage; tiles keep their addresses (doc/formats.rst reserves the layout).
* A second entropy coder (CABAC): the reconstruction-to-CAVLC handoff is a generic ping-pong
  buffer with a header; a second consumer is selected per frame, and the row-done record to
  nal carries bit counts that any coder can fill.
* More reference indices: REF fields carry FV_REFIDX_W-bit ref_idx values, the table has
  FV_NREF reference slots; widening both adds references without changing record order.
* Hierarchical reference B frames and belt sharing across B frames: the frame tag and the
  ordering rules above are per reference, not per frame type.
