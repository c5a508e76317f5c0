Refinement and fractional search (fme)
======================================

This page is the microarchitecture of rtl/fme: stage 3 (refinement, modules ``fv_rfn*``, prefix
rfn) and stage 4 (fractional search, modules ``fv_fme*``, prefix fme) of the MB pipeline. Every
value the unit hands on is defined by doc/algorithms-me.rst (Motion-vector cost, Refinement,
Mode filtering, Fractional search); the interfaces are those of doc/interfaces.rst (Coarse
search to refinement, Refinement to fractional, Stage handoff, Belt read ports: block reads,
Source queue outputs) with the change to the refinement-to-fractional handoff that
`Handoff from refinement to fractional search`_ fixes. This page fixes how the unit computes
them, its storage, its timing and its cycle counts for both configurations. The refinement
follows "A 1.59Gpixel/s Motion Estimation Processor with -211-to-211 Search Range for UHDTV
Video Encoder" (Zhou et al.), Section IV.D (variable-block-size refinement, 28 x 26 region per
candidate).

The fractional search (``fv_fme*``: half-pel interpolation, 5T12S, LPT-DCT, bi-prediction
cost, the fme-to-md handoff) is specified in `Fractional search`_; `Fractional build status`_
states which of its parts are built.

.. contents::
   :local:
   :depth: 1

Refinement modules
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Module
     - Latency
     - Function
   * - ``fv_rfn``
     - see `Cycles per MB`_
     - refinement top: record FIFO, MB contexts and admission, handoff halves and free count,
       source copy, result start, FV_RFH header
   * - ``fv_rfn_pred``
     - combinational
     - predictor candidate C2 of a P MB, formed as the record enters the FIFO
       (`Window table`_)
   * - ``fv_rfn_setup``
     - combinational
     - refinement candidates of one MB and their window indices (`Window table`_)
   * - ``fv_rfn_load``
     - NB + belt latency + ox + oy + 1
     - block reads of each window's 32 x 32 region, block writes into fme's buffer, the
       aligned 22 x 20 shadow (`Region loads`_)
   * - ``fv_rfn_arr``
     - 1
     - position sequencer, active reference array, current-MB array, 256 absolute
       differences (`Reference array and positions`_)
   * - ``fv_rfn_tree``
     - 4
     - SAD tree: row sums, 4x4, 8x8, the nine partition SADs (`SAD tree pipeline`_)
   * - ``fv_rfn_mvc``
     - 4
     - MV cost and tie-break distance of a position, aligned with the SAD tree
   * - ``fv_rfn_best``
     - 7
     - costs, neighbor-cost line, best position per partition and list
       (`Cost line and neighbor costs`_, `Best per partition`_)
   * - ``fv_rfn_res``
     - 3 + 9 or 18
     - mode filter and result entry writes (`Mode filter and result writes`_)

``fv_rfn_mvc`` uses the lambda table of the coarse search, ``fv_ime_lambda`` (rtl/ime), so that
both stages read one table. The file list is ``rtl/fme/rfn.f``.

Parameters and elaboration checks
---------------------------------

``fv_rfn`` takes the configuration as the parameters of every unit (``NUM_CH`` ..
``FME_EN``, mapped to the ``CFG_*`` names for rtl/include). It uses the P search range (the
predictor clamp), the block read side ``FV_RD_BLK`` (16 multi-camera, 8 sensor-node) and the
coordinate widths; the datapath is the same in both configurations. Elaboration stops when
``FV_CFG_ERR`` is not zero, ``FV_RD_BLK`` is neither 16 nor 8, ``FV_NREGION`` is not 4,
``FV_MV_W`` is not 14, ``FV_COST_W`` is not 20, ``FV_PIX_X_W`` differs from ``FV_PIX_Y_W`` or a
search range exceeds 1,024. ``fv_rfn_load`` checks ``FV_BRD_W = 8 FV_RD_BLK^2`` and the
request layout, ``fv_rfn_res`` that the FV_RFR fields fit the record.

Handoff from refinement to fractional search
--------------------------------------------

Bandwidth. The handoff of doc/interfaces.rst writes its pixel buffer one 16-byte word per cycle:
4 regions x 64 words plus 24 source words, 280 write cycles per MB, above the 200-cycle stage
budget, and the region words would have to be cut out of the belt's block responses (2,048 bits
multi-camera, 512 bits sensor-node) one row at a time. The refinement hands the regions over in
the form the belt returns them instead: the pixel buffer becomes two buffers.

- **Region buffer** (new, ``rfn_fme_bw_*``): words of one block read, ``FV_BRD_W`` bits (2,048
  / 512). Region r, block (bx, by) of the region (bx, by in 0 .. NBS - 1, NBS = 32 /
  ``FV_RD_BLK`` = 2 / 4) at word ``r NB + NBS by + bx`` (NB = NBS^2 = 4 / 16 blocks per region),
  block pixel (i, j) at bits ``[8 (FV_RD_BLK j + i) +: 8]``: exactly the ``rfn_rfc_brd_rdata``
  of the read of partition (RX / 4 + bx FV_RD_BLK / 4, RY / 4 + by FV_RD_BLK / 4). Per half 16 /
  64 words; one write per block read, so an MB writes 16 (multi-camera) or 64 (sensor-node)
  words, each in the cycle its block returns.
- **Source buffer** (``rfn_fme_wr_*``, the FV_RFB map reduced to the source): 24 words of 128
  bits, FV_SRCW layout from word 0, written one word per cycle.

The two buffers have separate write ports and are written in parallel; an MB's writes take at
most 64 cycles (sensor-node region blocks) and overlap the 35-cycle windows, so the handoff no
longer bounds the stage. fme holds the region buffer in banks of fv_ram_1r1w, one per block
column, addressed by {half, r, by} (`Fractional search`_, input buffers; 64 Kbit in both
configurations, about 8 % less than the 280 words of the old map) and the source buffer as one of ``2 x 24 x 128`` bits.

Signals (P = rfn, C = fme), in addition to those of doc/interfaces.rst (Stage handoff):

.. list-table::
   :header-rows: 1
   :widths: 26 16 12 46

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``rfn_fme_bw_en``
     - 1
     - P -> C
     - region buffer write strobe
   * - ``rfn_fme_bw_half``
     - 1
     - P -> C
     - half
   * - ``rfn_fme_bw_addr``
     - 6
     - P -> C
     - word ``r NB + NBS by + bx``
   * - ``rfn_fme_bw_data``
     - FV_BRD_W (2048 / 512)
     - P -> C
     - one block as read from the belt
   * - ``rfn_fme_wr_addr``
     - FV_SRCW_AW (5)
     - P -> C
     - source word, FV_SRCW layout

``rfn_fme_bw_en`` and ``rfn_fme_bw_data`` are the belt's ``rfn_rfc_brd_rvalid`` and
``rfn_rfc_brd_rdata`` passed through (both leave registers in rfc); the address and half come
from rfn registers. The other write ports (``rfn_fme_wr_*``, ``rfn_fme_rw_*``) are registered
in rfn.

Producer rule. The handoff keeps the ownership rules of doc/interfaces.rst with one addition
for the producer: **when its free count is 2 (C owns no half), P may start writing the half
``wh ^ 1`` for the next MB before the header of half ``wh`` has transferred.** C's rules are
unchanged; P still raises headers in half order and never writes a half C owns. rfn uses the
rule to load the next MB's first region while the current MB's last window evaluates, which
hides the first region load whenever fme has released its halves.

Window table
------------

``fv_rfn_setup`` turns the record at the FIFO head into up to four windows, in the order and
with the drops of doc/algorithms-me.rst (Refinement, Candidates). The predictor candidate C2 is
formed by ``fv_rfn_pred`` from the record as it enters the two-entry record FIFO and stored
beside it (24 bits), so that the window table at the FIFO head only compares and compacts:

- P (LUSE 01): C0 = CMV[0] and C1 = CMV[1] (full-pel, the quarter-pel value shifted right by
  2), C1 dropped when equal to a kept C0; C2 = Clip3(CTR - (SRX, SRY), CTR + (SRX, SRY), (PMV[0]
  + 2) >> 2), dropped when equal to a kept C0 or C1.
- B (LUSE 11): CMV[0], CMV[1] (list 0), CMV[2], CMV[3] (list 1); the second of a list dropped
  when equal to the first.
- I (LUSE 00): no window.

A candidate whose CVLD bit is 0 is not refined. The kept candidates are numbered n = 0, 1, ...
in this order (compaction: n is the number of kept candidates before it); n is the window index
of the tie-break, the region index of the header and the REG field of the results. The
reference model numbers the windows in the same way. rfn requires every searched list to have
at least one window (ime delivers two candidates per list); the checker asserts it.

Region loads
------------

For window n with candidate C (full-pel) of the MB at (X, Y) = (16 MBX, 16 MBY), ``fv_rfn_load``
forms, on 16-bit arithmetic cut to the coordinate width, ``x0 = X + C.x - 6`` and ``y0 = Y +
C.y - 5``; the region origin is ``(RX, RY) = (x0 & ~3, y0 & ~3)`` (doc/interfaces.rst, FV_RFH
RX, RY) and the window's offset in the region ``(ox, oy) = (x0 & 3, y0 & 3)``. It issues the NB
block reads of the region in raster order of the blocks, partition (RX / 4 + bx FV_RD_BLK /
4, RY / 4 + by FV_RD_BLK / 4), list of the window, one request per cycle while
``rfn_rfc_brd_ready`` is high. The 32 x 32 region contains the 28 x 26 area of the candidate;
with the center clamps of doc/algorithms-me.rst and the lease geometry of doc/belt.rst the whole
region lies inside the MB's lease columns and the belt's rows in both configurations and frame
types (the extreme cases end exactly on the last lease column or belt row).

Each response (in order, counted k = 0 .. NB - 1) is written to fme's region buffer at word
``n NB + k`` of the MB's half, and, in the same cycle, into the *shadow*: a register array of 25
x 23 pixels holding region columns 3 .. 27 and rows 3 .. 25. Shadow pixel (c, r) takes block
pixel ``(RC mod B, RR mod B)`` of block ``(RC / B, RR / B)`` with (RC, RR) = (c + 3, r + 3), B =
``FV_RD_BLK``: a fixed wire per pixel and a write enable per block, no data multiplexer. After
the last response the shadow shifts up by oy rows, one per cycle, then left by ox columns, one
per cycle; its top-left 22 x 20 pixels are then the SAD window of the candidate, columns X +
C.x - 3 .. X + C.x + 18 and rows Y + C.y - 2 .. Y + C.y + 17 (the 22 x 20 area of
doc/algorithms-me.rst, 28 x 26 region). The loader marks the shadow full with the window's
information (n, list, C, first and last window of the MB, first window of its list, the
list's PMV, the row QP) and loads the next window once ``fv_rfn_arr`` has taken the shadow.

The loader takes a new MB only when it has loaded every window of the previous one. A window's
load takes NB request cycles, the belt latency (7 cycles from the request transfer to the
response with the port granted at once, doc/refc.rst) and ox + oy + 1 alignment cycles: 4 + 6 +
7 = 17 cycles multi-camera and 16 + 6 + 7 = 29 sensor-node at most, with requests accepted at
once; it overlaps the 35 evaluation cycles of the previous window.

Reference array and positions
-----------------------------

``fv_rfn_arr`` holds the *active array* (22 x 20 pixels) and the current MB (16 x 16 pixels, 16
rows written by the source copy). Taking a window copies the shadow into the active array. The
window's 35 positions then issue on consecutive cycles in column order, dx = -3 .. 3 outer and
dy = -2 .. 2 inner, as doc/algorithms-me.rst (Refinement, Schedule) requires. Position (dx, dy)
compares current row j with active row dy + 2 + j, columns 0 .. 15 (a 5:1 row multiplexer per
pixel); in the cycle of the fifth dy the active array shifts left by one column, so the next dx
reads columns 0 .. 15 again and no column multiplexer exists. The next window is taken in the
cycle of the last position, so the windows of an MB and of consecutive MBs follow without a gap
whenever the shadow is full.

The first window of an MB is taken only from an idle sequencer and when the current-MB array
holds that MB and the compare pipeline is free (`Control and hazards`_). s1 registers the 256
absolute differences ``|Cur - Ref|`` (8 bits each) and the position's quarter-pel MV ``4 (C +
(dx, dy))``, the list's PMV, the row QP and an 11-bit information word (dx + 3, dy + 2, n,
list, first position of its list in the MB, last position of the MB).

SAD tree pipeline
-----------------

All stages are registers loaded on their valid bit; one position per cycle:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Stage
     - SAD path (``fv_rfn_arr``, ``fv_rfn_tree``)
     - MV-cost path (``fv_rfn_mvc``)
   * - s1
     - 256 absolute differences (row select, 8-bit compare and subtract)
     - MV, PMV, QP of the position
   * - s2
     - 64 row sums of four (10 bits)
     - mvd per component (15 bits)
   * - s3
     - 16 4x4 SADs (12 bits)
     - ``|mvd|`` per component, ``LAMBDA[QP]``
   * - s4
     - 4 8x8 quadrant SADs (14 bits)
     - se(v) lengths, distance ``|mvd.x| + |mvd.y|`` (16 bits)
   * - s5
     - nine partition SADs (16 bits): 16x16 = q0 + q1 + q2 + q3, 16x8 q0 + q1 and q2 + q3,
       8x16 q0 + q2 and q1 + q3, 8x8 q0 .. q3
     - ``MVC = (LAMBDA R + 8) >> 4``, R the sum of the two lengths
   * - s6
     - nine costs ``COST_R = SAD + MVC`` (at most 70,119, below 2^20, so SAT never limits),
       tie-break tail; entry 0 of the cost line
     -
   * - s6 + 6
     - entry 6 of the cost line compared with the best registers
     -

Every stage holds at most a two-level add of operands up to 22 bits, an 8-bit subtract and a
5:1 multiplexer, or a 64-bit magnitude compare and a 2:1 multiplexer (the best registers). A
position issued in cycle t is in s1 after the edge ending cycle t, in entry 0 of the cost line
after the edge ending t + 5, in entry 6 during cycle t + 12, and the best registers take it at
the end of that cycle: 12 register stages from the array read to the best registers.
doc/algorithms-me.rst (Refinement, Schedule) counts at most 10 stages; the 6 line stages that
wait for the following positions (`Cost line and neighbor costs`_) make the difference, which
costs latency only (the positions still issue one per cycle).

Cost line and neighbor costs
----------------------------

doc/algorithms-me.rst keeps the costs of every window position (35 positions x 9 partitions
per window) and reads the eight neighbor costs of each best position after the scan. rfn
obtains the same values without a cost store RAM: the nine costs of each position enter a
13-entry *cost line* (entry 0 newest; 13 x 9 x 20 bits) that shifts every cycle in which a
position enters or a valid position is still in the line. Positions of a window enter on
consecutive cycles with index p = 5 (dx + 3) + (dy + 2), so when position p sits at entry 6 its
eight neighbors sit at fixed entries (FV_NC_* order):

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - FV_NC
     - (ex, ey)
     - position
     - entry
   * - MM, ZM, PM
     - (-1,-1), (0,-1), (+1,-1)
     - p - 6, p - 1, p + 4
     - 12, 7, 2
   * - MZ, PZ
     - (-1,0), (+1,0)
     - p - 5, p + 5
     - 11, 1
   * - MP, ZP, PP
     - (-1,+1), (0,+1), (+1,+1)
     - p - 4, p + 1, p + 6
     - 10, 5, 0

A neighbor outside the owning window (``dx + ex`` outside -3 .. 3 or ``dy + ey`` outside -2 ..
2, decided from the compared position's dx and dy) reads FV_COST_MAX; every neighbor inside the
window is at its entry because the window's 35 positions are consecutive in the line. Entries
of another window, another MB or a gap between windows are read only where the neighbor is
unavailable. The eight values are those of doc/algorithms-me.rst (Costs kept for fractional
search): for the best position of the partition in its owning window.

Best per partition
------------------

``fv_rfn_best`` holds, per list (2) and partition (9), the best key ``{COST_R, |mvd.x| +
|mvd.y|, mv.y, mv.x}`` (64 bits, MV components with inverted sign bits, so that one unsigned
compare orders them as doc/algorithms-me.rst, MV order and tie-breaks), the window index and the
eight neighbor costs. The compared entry updates the registers of its list when its key is
strictly lower, or when it is the first position of its list in the MB (which starts the MB
without a clear). Windows of a list arrive in increasing n, so a position met again in a later
window (same MV, same cost) keeps the lower n: the last term of the refinement key. The result
does not depend on the order of evaluation.

``mb_done`` pulses in the cycle after the compare of the MB's last position, when the best
registers are final.

Mode filter and result writes
-----------------------------

``fv_rfn_res`` starts for the oldest MB context: for an MB with windows after its ``mb_done``,
for an MB without windows after its source copy, and in both cases only when the previous
header has transferred. F1 registers CI per partition (B: ``Min(CI(L0), CI(L1))``), F2 the four
type costs TC (22-bit exact sums), F3 the two types of lowest TC (a type is kept when fewer
than two types beat it, by lower TC or equal TC and lower type) in type order. The writer then
writes one FV_RFR entry per cycle, list 0 first, entries 9 l + PIDX for every searched list:
VLD for the partitions of the kept types, REG = the owning window n (the region of the header),
MV (quarter-pel), COST, NC[8]. An MB without windows writes the nine list-0 entries with all
fields 0 (VLD 0) and types 16x16, 16x8. The header FV_RFH (MBH, LUSE, TYP, PMV, and per region
RVLD, RLST, RX, RY; unused regions 0) is registered two cycles after the last entry write and
offered until fme takes it; the transfer hands the half over.

Control and hazards
-------------------

- Contexts. Up to two MBs are admitted and not yet handed over; each context holds the MB
  header, LUSE, both PMVs, the half, the window table and a source-copied flag. An MB is
  admitted from the FIFO head when fewer than two contexts are held, the free count exceeds the
  number of contexts (the producer rule), the loader has loaded every window of the previous
  MB and the source copy of the previous MB is done. Its half is ``wh`` when no context is
  held, else ``wh ^ 1``. The header transfer frees the oldest context, toggles ``wh`` and
  decrements the free count; ``rfn_fme_rel`` increments it in the next cycle.
- Source copy. After admission, rfn reads the MB's 24 source words (``src_rfn_rd_*``, one per
  cycle, data one cycle later) and writes them into the source buffer of the MB's half; the
  16 luma rows also go into the current-MB array. An MB with windows waits until the array is
  free: from the issue of the previous MB's last position on. The copy takes 26 cycles; its
  end raises ``src_rfn_rel_valid`` with the slot (slots are released in record order).
- Current MB. The array holds one MB: ready when its 16th row is written, free again in the
  cycle after the MB's last position issues.
- Compare pipeline. The first position of an MB issues only after the previous MB's filter has
  registered its types. The writer then reads the list-0 best registers in the next 9 cycles,
  while the new MB's first compare updates them 12 cycles after its first issue at the
  earliest. A window of
  list 1 that starts an MB (an MB without list-0 windows) also waits until the writer is idle.
  The checker asserts that no compare of a list happens while the writer reads that list.
- Stalls. Belt back-pressure only delays requests; responses come in order without
  back-pressure. ``rfn_fme_hdr_ready`` low holds the header, the results of the next MB and,
  through the context count, admission.

Cycles per MB
-------------

With W windows (P: 2 or 3, B: 4), an MB's positions take 35 W cycles. Between the last position
of one MB and the first of the next, the current-MB array is reloaded: 1 cycle to the first read,
16 rows, 1 cycle to ``cur_rdy`` and 1 cycle to the first issue, about 20 cycles, during which
the compare pipeline drains (13 cycles) and the filter runs (3 cycles). The next MB's first
region is loaded during the previous MB's last window when the free count allows it (producer
rule). Steady state, belt answering at once, fme taking each header at once and releasing its
half at once:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - MB
     - multi-camera
     - sensor-node
   * - P, 3 windows
     - 35 x 3 + 20 = 125
     - 35 x 3 + 20 = 125
   * - P, 2 windows
     - 35 x 2 + 20 = 90
     - 35 x 2 + 20 = 90
   * - B, 4 windows
     - 35 x 4 + 20 = 160
     - 35 x 4 + 20 = 160
   * - I
     - 26 (source copy) + 9 entries + 3
     - the same

Measured on the bench described in `Verification status`_: 40 consecutive MBs, interval
between header transfers, P 118 to 125 cycles (MBs with a dropped predictor window included),
B 160 cycles, in both configurations. Every figure is within the 200-cycle stage budget
(doc/architecture.rst). When fme still holds a half as the last window of an MB starts, the next
MB's admission waits for the header transfer and its first region load (up to 17 / 29 cycles)
adds to the interval; by the arithmetic above, B 160 + 29 = 189 cycles sensor-node in that case
(not measured).

Latency from admission to the header: source copy and first region load in parallel (up to 26
or 29 cycles), 35 W positions, 13 cycles to the last compare, 1 to ``mb_done`` and the start,
3 filter cycles, 9 or 18 entry writes, 2 cycles to the header: P 3 windows about 177, B about
229 cycles.

Storage
-------

Flip-flops, both configurations (the datapath is shared): shadow 25 x 23 x 8 = 4,600, active
array 22 x 20 x 8 = 3,520, current MB 2,048, s1 absolute differences 2,048, SAD tree 640 + 192
+ 56 + 144, cost line 13 x 180 = 2,340 with its information and tail line, best registers 18 x
226 = 4,068, filter 180 + 88, contexts 2 x about 280, record FIFO 2 x (FV_IRC_W + 24). No RAM: every
array is read in full in each cycle or shifted, so a RAM wrapper does not apply. The region and
source buffers of the handoff are in fme.

Size: Yosys generic synthesis of ``fv_rfn`` (``synth -flatten``, no technology mapping),
multi-camera: 101,761 cells, of which 21,563 flip-flops. The sensor-node configuration has the
same datapath (doc/algorithms-me.rst requires 256 absolute differences per cycle in both), so
its refinement is of the same size.

Timing
------

Every register-to-register path holds at most one narrow add or compare chain after a
multiplexer: the 5:1 row select and the 8-bit absolute difference (s1), two-level adds of up to
16-bit operands (s2 .. s5), the 18-bit cost add, the 64-bit key compare with the 2:1 update
multiplexer, the 11 x 6 rate multiply with its add, the 22-bit type sums and compares. The
window table is split in two cycles: the predictor rounding and clamp (15-bit adds and
compares) before the record FIFO, the equality compares and the four-slot compaction after it.
Synthesis and timing have not been run on the unit.

Checker
-------

``dv/assert/fme/fv_rfn_chk.sv``, bound by ``fv_rfn_bind.sv``: no unknown control; valid and
data held on ``ime_rfn_rec``, ``rfn_rfc_brd`` and ``rfn_fme_hdr`` until the transfer; block
responses only for outstanding requests and requests only while the loader loads; source slots
released in record order; no write (source, region or result) to a half fme owns or to the half
of an offered header; releases only of owned halves; free count at most 2 and at least the number
of contexts; positions of a window on consecutive cycles; no compare of a list while the writer
reads that list; at least one window for each searched list, list 0 first.

Verification status
-------------------

Run: Verilator ``--lint-only -Wall`` with lint/verilator_waivers.vlt and slang with
lint/slang.flags on ``fv_rfn`` in both configurations (no warning); Yosys ``read_slang``,
``hierarchy -check``, ``proc``, the latch check and ``check -assert`` on ``fv_rfn`` in both
configurations (no problem). A bench that is not part of the repository compared every header,
result entry, region block and source word with the reference model's motion search
(dv/model, ``fvm_dpi_me_run``: its coarse results drive the record, its refinement results are
expected), 200 MBs per run (P, B, I and mixed, with random belt back-pressure and latency,
header back-pressure and release delays, random initial state), seeds 1 to 12, both
configurations, checker bound: no mismatch and no assertion failure. The unit tests
``fv_rfn_multicam`` and ``fv_rfn_sensor`` (dv/unit/rfn, in make test) check the same against the
model: every header, result entry, region block and source word, with random belt latency and
back-pressure, and print the interval per MB with ideal timing (P 125 cycles with three windows,
90 with two, B 160, I 28, in both configurations).

Fractional search
-----------------

Stage 4 of the MB pipeline (``fv_fme*``, prefix fme) takes each MB that rfn hands over, runs
the fractional search of doc/algorithms-me.rst (Fractional search, Bi-prediction, Delivered
results) on the partitions of the two filtered types, or its bypass when FME_ON is 0, and hands
the MB to mode decision through the fme-to-md handoff (doc/interfaces.rst, Fractional to mode
decision). The sections below fix the interfaces, buffers, sequencing, datapath and cycle
counts. `Fractional build status`_ states which parts are built.

Fractional modules
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Module
     - Latency
     - Function
   * - ``fv_fme``
     - see `Fractional cycles per MB`_
     - unit top: the rfn-to-fme buffers (region banks, source, result RAMs per list), the
       input header queue and release, FME_ON lookup, the choice of path per MB, the fme-to-md
       producer side (write half, free count, FV_FMH header)
   * - ``fv_fme_byp``
     - 2 (RAM read, one register stage)
     - bypass sequencer: source copy and FV_FMR entries from the FV_RFR entries
       (`Bypass`_)
   * - ``fv_fme_frac``
     - see `Fractional cycles per MB`_
     - fractional path: sequencer, interpolation, LPT-DCT, candidate choice, bi-prediction,
       the FMB copy and FMR writes of the path, completion (`Fractional path writes`_)
   * - ``fv_fme_seq``
     - 14 to the job table
     - job sequencer: source and result reads, current MB, directions into the job table,
       block tasks, window queue, plane issue (`Job sequencer`_)
   * - ``fv_fme_dir``
     - 3
     - corner sums, corner keys, D1, D2, main axis and the 12 offsets of one partition and
       list (`Direction`_)
   * - ``fv_fme_win``
     - NR + 4 (NR block rows)
     - 14 x 14 integer window of one 8x8 block from the region banks, a new window every NR
       cycles (`Block windows`_)
   * - ``fv_fme_intp``
     - 5
     - 8 x 8 sample plane of one offset: horizontal pass, vertical pass, rounding
       (`Interpolation`_)
   * - ``fv_fme_lpt``
     - 7
     - residual, LPT-DCT rows and columns, the block's coefficient set (`LPT-DCT pipeline`_)
   * - ``fv_fme_qsel``
     - 10 after a job's last T4 set
     - the 7 quarter coefficient sets of a block, the 12 block sums, accumulation per job, MV
       costs, COST_F, then the 12-way key compare (`Candidate costs and choice`_)
   * - ``fv_fme_bi``
     - 1 (predBI), 5 after the last block's coefficients
     - result table, bi-prediction plane, its cost and the direction of a B partition
       (`Bi-prediction`_)

The file list is ``rtl/fme/fme.f``: the modules above, the common cells they use
(``fv_fifo_sync``, ``fv_ram_1r1w``), ``fv_rfn_mvc`` (the refinement's MV-cost pipeline, reused
by ``fv_fme_qsel``) and the lambda table ``fv_ime_lambda`` of the coarse search, so that all
three stages read one table. The refinement's list stays ``rtl/fme/rfn.f``.

Fractional parameters and elaboration checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fv_fme`` takes the configuration as every unit does (``NUM_CH`` .. ``FME_EN``, mapped to
the ``CFG_*`` names). It uses ``FV_RD_BLK`` (block side of a region word), ``FV_TAG_N`` (the
frame-parameter table) and ``CFG_FME_EN``. Elaboration stops when ``FV_CFG_ERR`` is not zero,
``FV_RD_BLK`` is neither 16 nor 8, ``FV_NREGION`` is not 4, ``FV_RFG_NB * FV_NREGION`` exceeds
``2^FV_RFG_AW``, ``FV_RFR_AW`` is not 5, ``FV_FMR_AW`` is not 4, ``FV_MV_W`` is not 14 or
``FV_COST_W`` is not 20, or ``CFG_FME_EN`` is neither 0 nor 1.

Fractional interfaces
~~~~~~~~~~~~~~~~~~~~~

All as doc/interfaces.rst and `Handoff from refinement to fractional search`_; fme is the
consumer C of the rfn-to-fme handoff and the producer P of the fme-to-md handoff.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 34

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``sch_ftab``, ``sch_ftab_vld``
     - FV_TAG_N x FV_FTB_W, FV_TAG_N
     - sch -> fme
     - frame-parameter table; fme reads FV_FTB_FME of the MB's tag
   * - ``rfn_fme_bw_en/half/addr/data``
     - 1, 1, FV_RFG_AW, FV_BRD_W
     - rfn -> fme
     - region block writes (FV_RFG map)
   * - ``rfn_fme_wr_en/half/addr/data``
     - 1, 1, FV_RFB_AW, FV_BUF_W
     - rfn -> fme
     - source words (FV_RFB map, FV_SRCW layout)
   * - ``rfn_fme_rw_en/half/addr/data``
     - 1, 1, FV_RFR_AW, FV_RFR_W
     - rfn -> fme
     - result entries 9 l + pidx (FV_RFR)
   * - ``rfn_fme_hdr_valid/ready/data``
     - 1, 1, FV_RFH_W
     - rfn -> fme, fme -> rfn, rfn -> fme
     - header; ready is high while fme holds fewer than two headers
   * - ``rfn_fme_rel``
     - 1
     - fme -> rfn
     - release of the oldest owned half (registered)
   * - ``fme_md_wr_en/half/addr/data``
     - 1, 1, FV_FMB_AW, FV_BUF_W
     - fme -> md
     - source words (FV_FMB, FV_SRCW layout), from registers (see below)
   * - ``fme_md_rw_en/half/addr/data``
     - 1, 1, FV_FMR_AW, FV_FMR_W
     - fme -> md
     - result entry pidx (FV_FMR), from registers (see below)
   * - ``fme_md_hdr_valid/ready/data``
     - 1, 1, FV_FMH_W
     - fme -> md, md -> fme, fme -> md
     - header FV_FMH (MBH, LUSE, TYP[2], PMV[2], copied from FV_RFH), registered
   * - ``fme_md_rel``
     - 1
     - md -> fme
     - md releases its oldest half

fme writes every FV_FMB word (0 .. 23) and every FV_FMR entry (0 .. 8) of each MB, zero for
an entry whose partition is not of a delivered type, so md never reads a stale entry.

The write ports come from the output registers of the two paths (bypass and fractional path)
through one 2:1 multiplexer per bit, selected by the fractional path's strobe: the strobes of
the idle path are low (reset, and between its MBs), and only one path works on an MB at a time.

Input buffers
~~~~~~~~~~~~~

The rfn-to-fme buffers are instanced in fme (doc/interfaces.rst, stage handoff), all as
``fv_ram_1r1w`` with the half as the address MSB:

- **Region banks.** The FV_RFG words are split over ``NBS = FV_RFG_NBS`` banks (2 / 4) by
  block column: word ``a = r NB + NBS by + bx`` goes to bank ``bx = a & (NBS - 1)`` at address
  ``{half, r, by}`` (``{half, a >> log2 NBS}``; bits of ``rfn_fme_bw_addr`` above ``r`` are
  0). Each bank holds ``2 x 4 NBS`` words of ``FV_BRD_W`` bits (2 x 8 x 2,048 / 2 x 16 x 512
  bits; 64 Kbit in total in both configurations). One read of all banks at ``{half, r, by}``
  returns one block row of region r: 32 columns by ``FV_RD_BLK`` rows.
- **Region-bank write stage.** fme registers each ``rfn_fme_bw_*`` write (strobe decoded per
  bank, address, data) and the write lands in its bank at the next edge, one cycle after the
  write cycle. Each bank is split by bits into slices, one ``fv_ram_1r1w`` each: 5 slices of
  410 bits (the last 408) multi-camera, 2 of 256 bits sensor-node, each on at most 9 / 6
  fakeregfile macros. Every slice has its own copy of the write strobe and address registers,
  so no register drives the write inputs of more than 9 macros and an input port drives only
  the registers (10 / 8 copies). The data register (``FV_BRD_W`` bits, one copy) loads every
  cycle without an enable and drives the data inputs of one slice per bank. Ordering: rfn
  raises a header at the earliest in the cycle after its last write to the half, so the
  transfer is at the earliest at the end of that cycle, the edge at which the delayed write
  lands; fme reads a half only after its header has transferred, so every read of a region
  bank follows the writes of its half. Writes to a released half land one cycle later than
  issued, after fme's last read of it.
- **Source.** One RAM of ``64 x 128`` bits at ``{half, word}`` (words 24 .. 31 unused).
- **Results.** One RAM per list, ``32 x FV_RFR_W`` bits at ``{half, pidx}``: an rfn write of
  entry ``e`` goes to list 0 at pidx e when e < 9, else to list 1 at pidx e - 9. Entry p of
  both lists is read in one cycle.

The source and result read ports are shared by the two paths (only one path works on an MB);
the region banks are read only by the fractional path, all at one address with a read enable
per bank (`Block windows`_).

Input header queue and release. rfn's headers enter a two-entry queue (``fv_fifo_sync``);
``rfn_fme_hdr_ready`` is high while it holds fewer than two, so fme owns at most two halves.
The head header is the MB in work; its half is the read half ``rh``. The head leaves the queue
when fme has issued its last read of the half: for the bypass in the cycle of its last source
read; for the fractional path in the cycle after its last region-bank read (``rd_last`` of
``fv_fme_seq``, which follows the source and result reads). ``rfn_fme_rel`` pulses in the next
cycle and ``rh`` toggles. The RAM read ports hold their last data, so a release right after the
last read edge is safe.

FME_ON. When the head MB starts, fme selects table entry MBH.TAG of ``sch_ftab`` and registers
``fme_on = CFG_FME_EN & FTB_FME`` for the MB. An MB with FME_ON = 1 and LUSE not 00 runs the
fractional path; an MB with FME_ON = 0 or LUSE 00 (I MB, whose nine list-0 entries are all
zero) takes the bypass.

Output handoff (fme to md)
~~~~~~~~~~~~~~~~~~~~~~~~~~

fme keeps the producer state of doc/interfaces.rst (Stage handoff): write half ``wh`` (reset
0) and free count (reset 2). An MB starts only when the free count is at least 1, no FV_FMH
header is offered and both paths are idle, so every write of the MB goes to half ``wh`` while
fme owns it. The header is registered from the head FV_FMH fields in the cycle after the path's
``wr_last`` and offered until md takes it; the transfer toggles ``wh`` and decrements the free
count; ``fme_md_rel`` increments it in the next cycle. ``fme_md_hdr_ready`` low only holds the
header and, through it, the start of the next MB.

Bypass
~~~~~~

``fv_fme_byp`` serves an MB with fme_on = 0 (or LUSE 00). Step k = 0 .. 23 reads source word k
and, for k < 9, result entry k of both lists; the cycle after each read registers the output
write (the one register stage of doc/algorithms-me.rst, Delivered results):

- FV_FMB word k = source word k.
- FV_FMR entry p from the list entries E0 = FV_RFR(L0, p), E1 = FV_RFR(L1, p): when E0.VLD is
  0 the entry is all zero; else VLD 1 and, for a P MB (LUSE bit 1 clear) PD = L0, MV[0] =
  E0.MV, MV[1] = 0, COST = E0.COST; for a B MB PD = L0, MV[0] = E0.MV, COST = E0.COST when
  ``E0.COST <= E1.COST``, else PD = L1, MV[1] = E1.MV, COST = E1.COST, and the other list's MV
  is 0. E1 is used only for B MBs (list-1 entries of a P MB are not written by rfn).

The last read (k = 23) ends the MB's use of the input half (the queue pops, the release
follows in the next cycle); each write is offered two cycles after its read (RAM output, output
register) and the header in the cycle after the last write. The regions are not read.

Job sequencer
~~~~~~~~~~~~~

``fv_fme_seq`` runs one MB of the fractional path in three overlapping parts.

Start phase. Step k = 0 .. 23 after the start reads source word k of the input half and, for
k < 9, entry k of both result RAMs (one read per cycle, cycles 1 to 24 after the start cycle).
Each source word is handed on as FMB word k (`Fractional path writes`_) and the luma words 0 ..
15 are kept as the *current MB* (16 x 128 bits, pixel i of row j at ``[128 j + 8 i +: 8]``).
Each entry pair goes, in the cycle after its read, into the *job table* (MV = 4 MI, REG, per
list and pidx) and into ``fv_fme_dir`` (one instance per list), whose offsets enter the table
three cycles later. An entry with VLD 0 in list 0 (a partition of no delivered type; list 1
carries the same VLD bits) produces an all-zero FV_FMR write and is left out of the *VLD
mask*. The job table is complete 14 cycles after the start cycle.

Block tasks. A request generator then walks the block tasks in a fixed order:

- main tasks: partitions p of the VLD mask in increasing pidx (that is type 0, then type 1),
  per partition list 0 then (B) list 1, per list the blocks of the partition in quadrant order
  (16x16: 0, 1, 2, 3; 16x8: 0, 1 / 2, 3; 8x16: 0, 2 / 1, 3; 8x8: its quadrant). A job (p, l)
  is the run of its blocks;
- bi-prediction tasks (B MBs): partitions p in increasing pidx, per block the window of the
  list-0 result, then the window of the list-1 result. The tasks of partition p wait until the
  results of both its jobs are in the result table.

Each task requests one block window from ``fv_fme_win``: region REG of the job and ``(u0, v0)
= (X0 + MI.x + bx - 3 - RX, Y0 + MI.y + by - 3 - RY)`` (formed modulo 2^16; the low five bits
are exact since 0 <= u0 <= 17 and 0 <= v0 <= 15 by the region rule), with the task's tag (bi,
list, pidx, quadrant, first and last block of the partition).

Window queue. Windows enter a queue of three entries (``fv_fifo_sync``, two entries and an
output register). A window is requested only while fewer than three windows are requested and
not yet issued, so the queue never overflows and the reader needs no back-pressure; with the
reader's latency of NR + 4 cycles and five issue cycles per window, three credits keep the
issue busy.

Plane issue. The head window goes to ``fv_fme_intp`` on consecutive cycles: for a main task
five planes, offsets T0 .. T4 of the job (the plane tag carries the T index c); for a
bi-prediction task two planes, the source offsets A, B of the list's chosen candidate (a T
candidate gives its own offset twice; a Q candidate its source pair), tagged k = 2 list + j.
The window leaves the queue with its last plane. The plane tag (13 bits: bi, list, pidx,
quadrant, c or k, first, last) travels through the interpolation and the LPT-DCT.

The start phase ends with ``rd_last``: the cycle after the last region-bank read of the MB, when
every task has been requested and the reader has issued its reads.

Direction
~~~~~~~~~

For each job ``fv_fme_dir`` takes the FV_RFR entry's eight neighbor costs and forms in three
register stages:

- d1: the four corner sums ``CS`` (22 bits, three 20-bit costs) and flags ``CU`` (a cost equal
  to FV_COST_MAX is unavailable: the refinement writes FV_COST_MAX exactly for the neighbors
  outside the window, and an available cost never reaches FV_COST_MAX since it is at most
  70,119);
- d2: the corner keys ``{CU, CS, index}`` (25 bits), D1 by a 4-way compare, the two adjacent
  keys;
- d3: D2, the main axis, s, t and the twelve quarter-pel offsets (T0 .. T4, Q0 .. Q6 of
  doc/algorithms-me.rst, The 12 candidates, in that order).

Outputs: D1 and D2 as corner indices, the main axis (``out_axis_y``) and offset c (0 .. 11 for
T0 .. T4, Q0 .. Q6) with x at bits ``[6 c +: 3]`` and y at ``[6 c + 3 +: 3]``, signed quarter
pels. The Q source pairs are the fixed T indices (0, 1), (0, 3), (1, 4), (3, 4), (3, 2), (3, 1),
(0, 2) for Q0 .. Q6, so they are not carried.

Block windows
~~~~~~~~~~~~~

A block task covers one 8x8 block (bx, by in {0, 8}) of a partition. The samples of all
offsets in {-2, 0, 2}^2 lie in the 14 x 14 integer window with top-left ``(X0 + MI.x + bx - 3,
Y0 + MI.y + by - 3)``, at ``(u0, v0)`` in region REG. ``fv_fme_win`` reads the block rows ``v0 /
B .. (v0 + 13) / B`` of the region (B = FV_RD_BLK; a shift, not a divide): NR = 1 or 2 reads
multi-camera, 2 or 3 sensor-node, one per cycle from all banks at ``{half, REG, by}``, keeps the
returned rows (32 columns each) in row slots, then shifts the rows by ``v0 & (B - 1)`` and the
columns by u0 and registers the 14 x 14 window: ``out_valid`` NR + 4 cycles after the request.
A request is accepted while the reader is idle and in the cycle of its last read, so a window
can be requested every NR cycles; the slots of the next window are written only after the
previous window's rows are selected. Only the banks that hold window columns are read: bank b
(columns B b .. B b + B - 1) when ``u0 <= B b + B - 1`` and ``u0 + 13 >= B b``, decided at the
request. The read enables therefore differ per bank, and each enable net drives only the RAM
macros of its own bank (the unread banks' rows in the slots are stale and are never selected).

Interpolation
~~~~~~~~~~~~~

``fv_fme_intp`` forms the 8 x 8 plane of one offset (ox, oy) from a 14 x 14 window (pixel (c,
r) at bits ``[8 (14 r + c) +: 8]``, c, r = 0 .. 13 for block pixels -3 .. 10) in five stages, one
block per cycle, with one arithmetic for all nine offsets (x, y = 0 .. 7 the block's sample;
offset codes 0, 1, 2 for -2, 0, +2):

- i1 (i1a pair sums e + j, f + i, g + h and G; i1b combine; horizontal pass, 13 rows x 8
  columns, window rows ``ry + {0 .. 12}`` with ``ry = 1`` for
  oy = 2, else 0): ``H = b1``, the horizontal 6-tap over window columns ``cx + x + {0 .. 5}``
  (``cx = 1`` for ox = 2, else 0) for a half ox, ``H = 32 G`` with G at window column x + 3 for
  ox = 0; 15 bits signed;
- i2 (i2a pair sums of H; i2b combine; vertical pass, 8 x 8): ``V`` = the vertical 6-tap over
  H rows ``y + {0 .. 5}`` for a half oy, ``V = 32 H`` of H row y + 3 for oy = 0; 20 bits signed;
- i3: ``sample = Clip1((V + 512) >> 10)``.

This equals the standard's samples: G for (0, 0) (``(1024 G + 512) >> 10 = G``), b for a half ox
(``(32 b1 + 512) >> 10 = (b1 + 16) >> 5``), h likewise for a half oy, and j for both (``V = j1``,
the horizontal 6-tap first, as doc/algorithms-me.rst allows).

LPT-DCT pipeline
~~~~~~~~~~~~~~~~

``fv_fme_lpt`` takes one 8 x 8 plane and the current block (16 rows of the current MB are held
in registers, loaded from the source RAM while the directions are formed) per cycle, in seven
stages. Each pass uses the symmetry of the basis (C0, C2 even: ``Ck[7 - x] = Ck[x]``; C1, C3
odd: ``Ck[7 - x] = -Ck[x]``), so a dot product of 8 becomes one of 4:

- l1: residual ``r = Cur - sample`` (9 bits signed, 64 subtracts);
- l2 .. l4: rows. l2 butterflies ``e = r[x] + r[7 - x]``, ``o = r[x] - r[7 - x]`` (x = 0 .. 3);
  l3 the 128 constant products ``Ck[x] e`` (k even) or ``Ck[x] o`` (k odd); l4 the four-term
  sums, ``T1[y][k] = (sum + 4) >> 3`` (13 bits signed);
- l5 .. l7: columns, the same three steps over y: ``F[l][k] = (sum + 4) >> 3`` (15 bits
  signed).

Sums are exact in 20 bits signed. The output is the block's 16 coefficients, F[l][k] at bits
``[15 (4 l + k) +: 15]``, with the job, block and candidate index as a tag.

Candidate costs and choice
~~~~~~~~~~~~~~~~~~~~~~~~~~

``fv_fme_qsel`` keeps the T0 .. T3 coefficient sets of the block in work and, in the cycle the
T4 set arrives, q1 registers the five T sets and the seven quarter sets ``FQ = (FA + FB) >> 1``
of the fixed source pairs; q2 forms the magnitudes and the four-term sums (16 bits), q3 the
twelve ``LPT(block)`` sums (18 bits), q4 the job's twelve accumulators (20 bits; loaded by the
job's first block). For the job's last block, q1 also registers the twelve candidate MVs ``4 MI
+ offset`` (from the job table), the list's PMV and the row QP, and twelve instances of
``fv_rfn_mvc`` form ``MVC = LR(QP, R)`` and the distance ``|mvd.x| + |mvd.y|`` in four stages,
aligned with the accumulators after one wait cycle. q5 forms ``COST_F = SAT(LPT + MVC)`` and the
keys ``KEY(mv, COST_F)`` (cost 20, distance 16, mv.y and mv.x with inverted sign, 64 bits, as
refinement); a comparator tree picks MF and CF in four stages (12 -> 6 -> 3 -> 2 -> 1), with
the candidate index and its MV cost as payload. Keys of different MVs differ, so the tree's
grouping does not matter.

Results. A P job's result is the FV_FMR entry (VLD 1, PD L0, MV[0] = MF, MV[1] = 0, COST = CF).
Every job's result (B included) also enters the sequencer's candidate table (for the
bi-prediction source offsets) and the result table of ``fv_fme_bi``.

Bi-prediction
~~~~~~~~~~~~~

For a B partition, once both lists' results are known, each of its blocks gets two windows
(list 0's and list 1's region at the list's MI) and four planes: P0, P1 the source planes of
MF(L0), P2, P3 those of MF(L1) (`Job sequencer`_). ``fv_fme_bi`` keeps P0 .. P2 and, with P3,
forms ``predBI = (((P0 + P1 + 1) >> 1) + ((P2 + P3 + 1) >> 1) + 1) >> 1`` per sample:
``(A + B + 1) >> 1`` of a Q candidate's source planes (the plane itself for a T candidate, where
A = B) and then ``(plane0 + plane1 + 1) >> 1`` of doc/algorithms-me.rst. predBI goes through
``fv_fme_lpt`` (its plane input is shared: predBI leaves ``fv_fme_bi`` one cycle after a bi
plane, when the interpolation outputs no T plane, since every T plane of the MB was issued
before the first bi plane); b1 forms the magnitudes and four-term sums of the coefficients, b2
LPT(block), b3 the partition's accumulator; after the last block, b4 ``COST_BI = SAT(LPT +
MVC_L0(MF_L0) + MVC_L1(MF_L1))`` with the MV costs kept with the results, and b5 the
direction: the lowest of CF(L0), CF(L1), COST_BI, ties L0, L1, Bi. The FV_FMR entry is VLD 1,
PD, the MVs of the used lists (the other 0) and COST of the direction.

Fractional path writes
~~~~~~~~~~~~~~~~~~~~~~

``fv_fme_frac`` writes, through its output registers, FMB word k one cycle after the
sequencer holds source word k (cycles 4 to 27 after the start), the all-zero FMR entries of the
partitions of no delivered type (start phase), and the FMR entry of each delivered partition:
for P when its job result leaves ``fv_fme_qsel``, for B when ``fv_fme_bi`` decides its
direction. At most one entry source is active in a cycle (the zero entries are written before
the first result; P and B results belong to different MBs). ``wr_last`` pulses two cycles after
the last write, once the FMB copy, the reads of the input half and one result per delivered
partition are done.

Fractional cycles per MB
~~~~~~~~~~~~~~~~~~~~~~~~

Bypass: counted from the cycle in which the MB starts (``mb_start``, cycle 0), the 24 reads take
cycles 1 to 24, ``rfn_fme_rel`` pulses in cycle 25, the last write is offered in cycle 26 and
the header in cycle 27. With md taking the header at once, the next MB can start in cycle 28:
28 cycles per MB, within the 200-cycle stage budget.

Fractional path: the job table is complete in cycle 14; the first window request follows, the
first window is issued NR + 5 cycles later (reader and queue), then one block per 5 cycles: 2
types x 4 blocks = 8 blocks per list (40 issue cycles for P, 80 for B). The last T plane reaches
the FMR write 5 (interpolation) + 7 (LPT-DCT) + 10 (candidate choice) + 1 (output register)
cycles after its issue. For B the bi-prediction tasks of the first partitions start right after
the main tasks (their results are known by then), 2 issue cycles per window and one window per
NR cycles from the reader, 16 windows for the 8 blocks; the last partition's tasks wait for its
list-1 result; its predBI costs follow after 5 + 1 + 7 + 5 + 1 cycles. Measured on the bench of
`Fractional verification status`_, cycle of ``wr_last`` (header offered one cycle later, next
MB start one more cycle later with md taking the header at once):

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - MB
     - multi-camera
     - sensor-node
   * - P (FME_ON = 1)
     - ``wr_last`` in cycle 85 or 86: at most 88 cycles per MB
     - cycle 87: 89 cycles per MB
   * - B (FME_ON = 1)
     - cycle 169: 171 cycles per MB
     - cycle 176: 178 cycles per MB
   * - I, or FME_ON = 0
     - cycle 26: 28 cycles per MB
     - the same

The figures do not depend on the partition types (two types always cover 8 blocks per list).
All are within the 200-cycle stage budget. doc/algorithms-me.rst (Cycle budgets) estimates 72
(P) and 168 (B); the difference is the direction phase (14 cycles, not 8), the window reader and
queue latency before the first issue, the 1-cycle wait for the MV costs and the output
register, and for sensor-node the 3-row window reads of the bi-prediction tasks.

Fractional storage
~~~~~~~~~~~~~~~~~~

RAMs (fv_ram_1r1w): region banks 64 Kbit, source 8 Kbit, results 2 x 32 x 211 bits.
Flip-flops, main items: input header queue 2 x FV_RFH_W; region-bank write stage FV_BRD_W data and
one strobe and address copy per slice (10 x 5 / 8 x 6); current MB 2,048; job table 18 x 102;
block-window reader row slots 2 x 16 x 256 (multi-camera) or 3 x 8 x 256 (sensor-node), row stage
14 x 256, window 1,568; window queue 3 x 1,578; interpolation 13 x 8 x (3 x 10 + 8) + 13 x 8 x 15 +
64 x (3 x 16 + 15) + 64 x 20 + 512; LPT-DCT 64 x 9 + 64 x 20 + 128 x 20 + 32 x 13 + 32 x 20 + 64 x
20 + 240; candidate choice 4 x 240 (T sets) + 12 x 240 (q1) + 12 x 64 x 16 / 16 + 12 x 18 + 12 x
20, twelve MV-cost pipelines, 12 x 81 (q5) and the compare tree; bi-prediction 3 x 512 planes, 512
predBI, result table 18 x 61; output registers (one FMB word, one FMR entry, the FMH header).

Fractional timing
~~~~~~~~~~~~~~~~~

The bypass holds a 2:1 multiplexer per output bit and one 20-bit compare between the RAM output
and the output registers. The fractional path keeps each stage to one add level of a few
operands or one compare: the 6-tap filters are split into pair sums and combines for each
pass; the constant products of the LPT-DCT have their own stages; the quarter sets, the
magnitude sums, the accumulators, the cost add and each level of the key compare tree are
separate stages. The job-table multiplexers (18 entries) ahead of the window coordinate adds and of
the plane offsets are the longest control paths. The region banks' read enables are one net per
bank, each driving only that bank's macros; their write strobe and address come from one
register copy per slice, each driving at most 9 macros (`Input buffers`_). Synthesis and timing: see `Fractional verification
status`_.

Fractional checker
~~~~~~~~~~~~~~~~~~

``dv/assert/fme/fv_fme_chk.sv``, bound to ``fv_fme`` by ``fv_fme_bind.sv``: no unknown control;
the ``rfn_fme_hdr`` and ``fme_md_hdr`` streams hold valid and data until the transfer; fme holds
at most two rfn halves and releases only owned halves; rfn writes only halves fme does not own;
fme writes only its write half while it owns it and never the half of an offered header; the md
free count stays in 0 .. 2; every MB writes all 24 FMB words and 9 FMR entries before its
header; the frame tag of a started MB is valid; and an MB with FME_ON = 1 and LUSE not 00 is
not served by the bypass (``a_fme_on_served``).

``dv/assert/fme/fv_fme_frac_chk.sv``, bound to ``fv_fme_frac`` by the same file: no unknown
control; a start only while idle; ``rd_last`` and ``wr_last`` only while busy; the window queue
credits at most 3 and every delivered window accepted; T planes 1 .. 4 of a window issue in the
cycle after plane c - 1, and the second source plane of a bi-prediction window after the first;
at most one LPT-DCT input and one FMR entry source per cycle; writes only while busy; never
more result entries than delivered partitions.

Fractional build status
~~~~~~~~~~~~~~~~~~~~~~~

Built and connected: every module of `Fractional modules`_. An MB of a frame with FME_ON = 1
and LUSE not 00 runs the fractional path; FME_ON = 0 frames and I MBs take the bypass.

Fractional verification status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: Verilator ``--lint-only -Wall`` with lint/verilator_waivers.vlt and slang with
lint/slang.flags on ``fv_fme`` (rtl/fme/fme.f) in both configurations (no warning); Yosys
``read_slang``, ``hierarchy -check``, ``proc``, the latch check and ``check -assert``
(syn/elab.tcl) on ``fv_fme`` in both configurations (no problem); Verible format check of the
unit's files. Benches that are not part of the repository, from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), checkers bound:

- ``fv_fme`` against the reference model: MBs of random frames (1 to 6 by 1 to 4 MBs; flat,
  noise and smooth textures with global motion and noise; P, B and I; 80 % of the MBs in
  FME = 1 frames), each searched by the model's motion search (dv/model, ``motion_search``)
  with random PMVs and QP; the handoff carries the model's refinement results, its windows'
  32 x 32 regions (edge-replicated outside the frame) and the source; every FMB word, FMR entry
  and FMH header is compared with the model's delivered results (fractional, or the bypass for
  FME = 0 and I). 300 MBs per run, seeds 1 to 6 with random header back-pressure and md
  release delays and seeds 7, 8 without, both configurations: no mismatch and no assertion
  failure. The runs covered all four partition types and the three directions (L0, L1, Bi) of
  B partitions; the cycle figures of `Fractional cycles per MB`_ were measured on them.
- ``fv_fme_intp`` and ``fv_fme_lpt``: random blocks (random, extreme and saturating pixel
  values; all nine offsets) compared sample for sample and coefficient for coefficient with the
  reference model's luma interpolation and LPT-DCT through DPI-C: no mismatch.
- One-line faults in the fractional modules (a quarter source pair, the sign inversion of the
  key's MV, the predBI rounding, the direction tie rule, the window margin, the block order of
  a partition, the window reader's accept condition) each made the model bench fail.

Synthesis: ``make synth SYNTH_TOP=fv_fme SYNTH_F=rtl/fme/fme.f SYNTH_SDC=syn/fv_unit.sdc``
(multi-camera, ASAP7, 2 ns, syn/fv_unit.sdc: a quarter period of input and output delay,
BUFx2 drive on the inputs, clock uncertainty; data paths only, ideal clocks, no buffering of
high-fanout nets before placement). The run on the present RTL: 396,955 cells (52,837
flip-flops; the region banks, source and result RAMs on fakeregfile macros), chip area
63,037 um2 before placement; at the slow corner worst setup slack +243.0 ps, total negative
slack 0. The worst path is a read-address bit of the region banks: one gate after the block
window reader's register drives the read addresses of all 90 macros of both banks (450 fF,
unbuffered until placement). The region-bank write inputs, behind their register copies, and
the per-bank read enables have more than +900 ps (every write input of the 32 x 46 macros
+917.1 ps or more, the worst being a result RAM's address from ``rfn_fme_rw_addr``; read
enables +947.3 ps, from a separate OpenSTA query of the same netlist). At the fast corner the
worst hold slack is -62.8 ps, input ports into the source RAM's macros (0 minimum input delay
against the macros' 50 ps hold time; hold repair comes with the layout flow). The sensor-node
configuration and the layout flow were not run on the unit.

The unit tests ``fv_fme_bypass_multicam``, ``fv_fme_bypass_sensor``, ``fv_fme_frac_multicam``
and ``fv_fme_frac_sensor`` (dv/unit/fme, in ``make test``, written from this page) drive the
rfn-to-fme handoff from the reference model's refinement results and compare every FV_FMH
header, FMB word and FMR entry with the model's delivered results, under random write order,
md back-pressure, release delays and a reset under traffic, with the checkers bound. With ideal
timing they measure 28 cycles per bypass MB, 88 / 89 per fractional P MB and 171 / 178 per
fractional B MB (multi-camera / sensor-node).
