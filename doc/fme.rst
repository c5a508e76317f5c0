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
cost, the fme-to-md handoff) is not specified on this page yet and not built
(doc/known-issues.rst).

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
longer bounds the stage. fme instances the region buffer as one fv_ram_1r1w of ``2 x 16 x
2,048`` / ``2 x 64 x 512`` bits (64 Kbit in both configurations, about 8 % less than the 280
words of the old map) and the source buffer as one of ``2 x 24 x 128`` bits.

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
