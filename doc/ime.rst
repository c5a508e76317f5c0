Coarse integer search (ime)
===========================

This page is the microarchitecture of rtl/ime (modules ``fv_ime*``): stage 2 of the MB
pipeline. For every MB of a P or B frame it queries the 16x16 predictor, acquires the MB's
belt lease, clamps the search center and searches the subsampled reference in the P rhombus or
the two B rectangles, keeping the best two candidates per list. Every value it hands on is
defined by doc/algorithms-me.rst (4x4 averaging to 6-bit pixels, Motion-vector cost, Search
center, Coarse search); the interfaces are those of doc/interfaces.rst (Source queue outputs,
Belt read ports, Lease interface, Coarse search to refinement, Neighbor context interface,
Neighbor scoreboard, Frame-parameter table lookup). This page fixes how the unit computes
them, its timing and its cycle counts, to the cycle, for both configurations. The hierarchy
follows the coarse search of "A 1.59Gpixel/s Motion Estimation Processor with -211-to-211
Search Range for UHDTV Video Encoder" (Zhou et al.), Sections III.A, IV.A and IV.B.

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Module
     - Latency
     - Function
   * - ``fv_ime``
     - see `Cycle count`_
     - unit top: front end, scan engine (controller, shift array, NPE PEs, comparator tree),
       record output register
   * - ``fv_ime_fe``
     - 10 from the final predictor
     - MB entry, frame entry, predictor query and scoreboard wait, lease acquire, per list
       one ``fv_ime_ctr`` and one ``fv_ime_setup``, the row QP's ``LAMBDA``
   * - ``fv_ime_ctr``
     - 3
     - search center of one list: rounding to the grid, level clamp; frame clamp; belt clamp
   * - ``fv_ime_setup``
     - 5
     - scan constants of one list: absolute center; array rows, box, K0; stair counters and
       lease columns; first stair; descriptors of its two reads
   * - ``fv_ime_scan``
     - 1 to the first request
     - scan controller: steps, stair preparation, read requests, response bookkeeping, shift
       array control, candidates of each PE
   * - ``fv_ime_stair``
     - 0
     - pairs of one stair inside the window's bounding box, split into its two reads
   * - ``fv_ime_rdesc``
     - 0
     - descriptor of one read: element-0 column, rotation, diagonal row, pair mask
   * - ``fv_ime_sarr``
     - 0 (view)
     - four stair slots of 4 x 2 words per row pair and the shift array of 10-pixel rows
   * - ``fv_ime_pe``
     - 6
     - one candidate per cycle: SAD6, MV cost, cost with saturation, ordering key
   * - ``fv_ime_tree``
     - log2 NPE + 1
     - pipelined best-two comparator tree over the NPE keys of a cycle, running best two per
       list
   * - ``fv_ime_b2m``
     - 0
     - best-two merge of two ordered key pairs (three comparisons, two selection levels)
   * - ``fv_ime_lambda``
     - 0
     - the LAMBDA table of doc/algorithms-me.rst (constant table)

The unit is one design for both configurations; every size below is a parameter derived from
the ``CFG_*`` values through rtl/include.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity (grid units are 4 pixels)
     - Name
     - multi-camera
     - sensor-node
   * - candidates per cycle, elements per read
     - NPE (``CFG_IME_CAND``)
     - 16
     - 4
   * - P rhombus ``|u| + 2 |v| <= SX``
     - SX, SY
     - 32, 16
     - 4, 2
   * - B rectangle per list ``|u| <= SXB, |v| <= SYB``
     - SXB, SYB
     - 16, 8
     - 2, 1
   * - evaluation cycles P, B per list
     - E
     - 82, 66
     - 9, 9
   * - lease reach P, B (tile columns)
     - K (``FV_BELT_*_K``)
     - 11, 8
     - 3, 1
   * - shift-array rows, row pairs
     - NR = 2 SY + 4, NP = SY + 3
     - 36, 19
     - 8, 5
   * - subsampled read latency of rfc
     - ``SRD_LAT``
     - parameter, 1 .. 8
     - parameter, 1 .. 8

``SRD_LAT`` is a parameter of ``fv_ime`` (default 1): the number of cycles from the transfer of a
subsampled read request to its ``ime_rfc_srd_rvalid`` cycle (1: the next cycle). The top level
sets it to the latency rfc states for its read port. Elaboration checks: SRX = 2 SRY for both
frame kinds, all ranges multiples of 4, NPE a power of two equal to ``FV_SUB_BANKS``, 48-bit
subsampled words, ``FV_BELT_CFG_OK``, 1 <= ``SRD_LAT`` <= 8 (the bound keeps a late-written
stair slot from being overwritten, `Read latency and stalls`_).

Block diagram
-------------

::

      src_ime_mb ---> +------------------ fv_ime_fe ------------------+
      sch_ftab ------>| MB regs -> table lookup -> pq / lease          |<--> ime_nbr_pq/pr
      nbr_sb_me_nxt ->| fv_ime_ctr x2 (3) -> fv_ime_setup x2 (5)      |<--> ime_rfc_lease
                      +------------------------+-----------------------+
                                               | prepared MB (rdy / take)
                      +------------------------v-----------------------+
                      | fv_ime_scan: steps, stairs, requests           |<--> ime_rfc_srd
                      |   |  meta data (SRD_LAT)      rdata            |
                      |   v                             v              |
                      | fv_ime_sarr: 4 stair slots -> NR rows x 10 px  |
                      |   | after-step view                            |
                      |   v                                            |
                      | fv_ime_pe x NPE (6) -> fv_ime_tree (log2 NPE+1)|
                      +------------------------+-----------------------+
                                               | best two per list
                                               v
                                     record register ---> ime_rfn_rec

Interfaces
----------

All streams follow doc/interfaces.rst (Conventions). What the unit adds:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Interface
     - Behaviour of ime
   * - ``src_ime_mb``
     - ready is high exactly when the front end is idle (a register decode, never dependent
       on valid). One MB is accepted at a time; the next one only after the scan engine has
       taken the current one.
   * - ``sch_ftab``
     - read in the cycle after the MB transfer (tag multiplexer): MBWM1, MBHM1, LEVEL;
       ``sch_ftab_vld`` is not read (an MB's entry is valid while the MB is in flight).
   * - ``ime_nbr_pq`` / ``ime_nbr_pr``
     - P and B frames only. The query (data: the MB header) is valid from the second cycle
       after the MB transfer; pr ready is high while the query is answered. On a response
       with FIN = 0 the front end waits until ``nbr_sb_me_nxt[TAG] > DEP`` and sends the query
       again; on FIN = 1 it keeps PMV[0] and PMV[1]. One query is outstanding at a time.
   * - ``ime_rfc_lease``
     - P and B frames only; valid from the same cycle as the first query, data TAG, POS, MBX,
       MBY of the MB; held until granted. The center computation starts only when both the
       final predictor and the grant are present. Acquires are in coding order.
   * - ``ime_rfc_srd``
     - requests only during the MB's scan, at most one per cycle; the response is taken
       ``SRD_LAT`` cycles after the transfer, without back-pressure. A request that is not
       accepted stalls the whole scan for that cycle. Request rules: `Read requests`_.
   * - ``ime_rfn_rec``
     - one FV_IRC record per MB, in coding order, from an output register; the engine loads
       the next record only when the register is empty or transfers in that cycle.

FV_IRC fields as delivered:

- MBH, SLOT: as received from src.
- LUSE: 01 in P frames, 11 in B frames, 00 in I frames.
- PMV[l]: the predictor of list l from the FIN = 1 response (unclamped); zero for an unused list.
- CTR[l]: ``16 g`` per component (g the clamped grid center of doc/algorithms-me.rst, search
  center), i.e. quarter-pel with four zero low bits; zero for an unused list.
- CVLD[2l + k]: LUSE[l]. CMV[2l + k]: ``16 (g + (u, v))`` of BEST1 (k = 0) and BEST2 (k = 1);
  CCOST[2l + k]: their coarse costs ``SAT((SAD6 << 6) + MVC)``; all zero for an unused list.
  BEST2 is BEST1 when a window has a single candidate (no shipped window has fewer than 15).
- I-frame MBs: no query, no lease, no scan; the record carries MBH, SLOT and LUSE = 00, every
  other field zero.

Front end
---------

States of ``fv_ime_fe`` (3-bit register, reset IDLE)::

    IDLE --src transfer--> TAB --I frame--> RDY --take--> IDLE
                            |
                            +--P/B: raise pq and lease--> QRY --pq transfer--> RSP
    RSP --pr, FIN = 0--> SBW --nbr_sb_me_nxt[TAG] > DEP (or DEPV = 0)--> QRY
    RSP --pr, FIN = 1, lease held--> CTR      RSP --pr, FIN = 1, no lease--> LSW --grant--> CTR
    CTR --constants of both lists ready--> RDY --take--> IDLE

The lease valid is a separate register, raised in TAB and cleared by its grant, so the grant
may come in any state. TAB also registers the level class (VMAX 64 for level_idc <= 10, 128 for
<= 20, 256 for <= 30, else 512) and ``LAMBDA[QP]`` of the MB's row QP.

Center (``fv_ime_ctr``, one per list, both lists in parallel; P frames compute list 1 too and
drop it), in 14-bit signed grid arithmetic:

1. ``g = (pmv + 8) >> 4``; level clamp with the bounds of doc/algorithms-me.rst (grid_lo,
   grid_hi of the P or B ranges and the level class, constants); the frame bounds
   ``-4 (mbx + 1) .. 4 (W_mb - mbx)`` and ``-4 (mby + 1) .. 4 (H_mb - mby)``; the belt bounds
   ``+/- CLAMP_X / 4`` and ``CY_MIN / 4 - 4 (mby - BTOP[l]) .. CY_MAX / 4 - 4 (mby - BTOP[l])``.
2. frame clamp.
3. belt clamp (last). The result is held until the next MB.

Scan constants (``fv_ime_setup``, 5 stages, per list), with (GXc, GYc) = (4 mbx + g.x, 4 mby +
g.y), the window ranges (SXw, SYw) = (SX, SY) in P frames and (SXB, SYB) in B frames and
``b_first = -SX`` (P) or ``-(SXB + 2 SYB)`` (B):

- array row 0 is grid row ``R0 = GYc - SY`` in both frame kinds (the array has the P size; a
  B window uses rows SY - SYB .. SY + SYB + 3); ``par = R0 & 1``, ``m0 = R0 >> 1``: row pair
  p covers grid rows ``2 (m0 + p)`` and ``2 (m0 + p) + 1``, array rows ``2p - par`` and
  ``2p + 1 - par``;
- box columns (partition columns, 16 pixels each) ``klo = (GXc - SXw) >> 2`` to
  ``(GXc + SXw + 3) >> 2``, ``kb`` of them; box pairs ``jb_lo = (par + SY - SYw) >> 1`` to
  ``jb_hi = (par + SY + SYw + 3) >> 1``;
- ``K0 = 2 GYc - GXc - b_first + 4``, ``w0 = -5 - K0`` (the value of w at the first step);
  the stair of the first step ``e0 = (w0 >> 2) + m0 - klo``;
- lease bounds of element 0 relative to klo: ``llo = mbx - K - klo``, ``lhi = mbx + K - NPE +
  1 - klo`` when ``2K + 1 >= NPE``, else ``lhi = llo``; box pair rows ``m0 + jb_lo``,
  ``m0 + jb_hi``;
- the pairs and read descriptors of the first stair ``e0 + (w0 & 2 ? 1 : 0)``.

Scan controller
---------------

Steps. A list is scanned in steps ``s = S0 .. s_last``, ``S0 = -(7 + SRD_LAT)``, ``s_last =
8 + lines`` (lines = 2 SX + 1 in P, 2 (SXB + 2 SYB) + 1 in B). One step per cycle, with two
exceptions: the second cycle of a line of NPE + 1 candidates repeats the step (the array holds),
and a cycle whose request is not accepted repeats everything (stall). Steps below 0 only read;
steps 0 and above shift the array; steps 9 .. s_last evaluate line ``b = b_first + s - 9``. In a
B frame the L1 scan's first step follows L0's last evaluation cycle; the lists share the
subsampled banks, so they never overlap.

Stairs and phases. ``w = s - K0 + 2 + SRD_LAT``; phase ``w & 3``, slot ``(w >> 2) & 3``. Stair
e (relative to klo; absolute stair d = klo + e - m0) holds the pairs j with ``jb_lo <= j <=
jb_hi`` and ``0 <= e + j <= kb - 1``: pair j is the word of partition column ``klo + e + j``
and pair row ``m0 + j``. Its first ``ceil(n / 2)`` pairs form the upper read, the rest the lower
read (``fv_ime_stair``). In phase 1 the controller forms the pairs of the next stair, in phase
2 their two descriptors (``fv_ime_rdesc``); the step of phase 0 requests the upper read and the
step of phase 1 the lower read; the step whose phase is 0 has the stair counter advanced.
Stair d is first needed at step ``t(d) = 4 d + K0``; its upper word is in its slot from step
``t(d) - 1``, its lower word from step ``t(d)``. Requests are issued only for steps ``s <=
s_last - 1 - SRD_LAT`` (later stairs are never shifted in) and only for reads with pairs.

Read requests
-------------

For a read of pairs ``j .. j + n - 1`` of stair e:

- ``fr = e + j``; ``sr = Max(llo, Min(fr, lhi))``; ``dl = fr - sr`` (0 .. NPE - n);
- LIST = the list scanned; ``SPX = klo + sr``;
- ``SPY[k] = Clip3(m0 + jb_lo, m0 + jb_hi, m0 + j - dl + k)`` for k = 0 .. NPE - 1.

Elements ``dl .. dl + n - 1`` are the read's pairs (element ``dl + i`` is pair ``j + i``, on the
stair's diagonal); the others are filler, lie on the same diagonal clipped to the box rows and
are discarded. Consequences, all asserted by the checker: every element's row is inside the
box rows and so inside the list's belt rows (the belt clamp of doc/algorithms-me.rst); SPX is
inside the MB's lease; when the lease is at least NPE columns wide (``2K + 1 >= NPE``: both
multi-camera frame kinds and sensor-node P) all NPE elements are inside the lease columns.
Sensor-node B has K = 1, a lease of 3 tile columns and reads of 4 elements: SPX is the
lease's first column and element 3 lies one column right of the lease; rfc returns that element
as zero when its column lies right of every held lease, else the belt's data (doc/refc.rst,
subsampled store).

Response. The response of a request is written ``SRD_LAT`` cycles after its transfer into
stair slot ``(w >> 2) & 3`` of the requesting step: element k is rotated to position
``(k + j - dl) mod NPE`` and pair p (of the read's pairs) takes position ``p mod NPE``.

Read latency and stalls
-----------------------

The meta data of a request (slot, rotation, pair mask) travels in an ``SRD_LAT``-stage shift
register that advances every cycle, since responses come a fixed number of cycles after the
transfer whether or not the scan stalls. A stall or hold therefore writes a word earlier in
step terms, never later. Slot d mod 4 is read by the array from step t(d) to t(d) + 5 (the
bottom rows take its four columns at t(d) .. t(d) + 3, the top rows two steps later); stair d + 4
is requested at step t(d) + 14 - SRD_LAT at the earliest, so with ``SRD_LAT <= 8`` no slot is
overwritten while in use, for any pattern of stalls.

Shift array
-----------

``fv_ime_sarr`` holds, per stair slot and row pair, one 48-bit word (4 x 2 subsampled pixels,
pixel (i, h) at bits ``6 (4h + i)``) and NR rows of ten 6-bit pixels. At a step every row shifts
left by one and takes at tap 9 the next pixel of its pair's word: bottom rows (h = 1) slot and
pixel ``q = w - (2 + SRD_LAT)`` (slot ``(q >> 2) & 3``, pixel ``q & 3``), top rows (h = 0) ``q - 2``.
Which array rows are bottom rows follows ``par``. The PEs see the array's next state (its D
input) in a step cycle and the array itself otherwise, so the evaluation of line b in the cycle
of step ``b - b_first + 9`` sees row y holding relative columns ``b + 2y - 6 .. b + 2y + 3`` as
doc/algorithms-me.rst (Shift array) states.

Processing elements
-------------------

PE p evaluates the candidate ``(b + 2v, v)`` with ``v = vmin + ((p - vmin) mod NPE)`` when
``v <= vmax`` (first cycle of a line), or ``v = vmin + NPE`` on PE ``vmin mod NPE`` (second
cycle of a line of NPE + 1 candidates). Its block is ``R_{v + r}[6 - 2r + c]``, r, c = 0..3; a
PE multiplexes among the at most three array rows of the v values it serves. Pipeline
(registers after each stage):

1. block select, 16 absolute differences with the current MB's ``Cur6``; ``mvd = 16 (g + (u, v))
   - pmv`` per component (15 bits);
2. four sums of four differences; ``|mvd|``;
3. SAD6 (10 bits); per component ``e = 0`` for zero, else ``msb + 1``; distance ``|mvd.x| +
   |mvd.y|``;
4. ``LAMBDA * (1 + ex + ey)`` (11 x 5 bits);
5. ``MVC = (product + 4) >> 3``, which equals ``(LAMBDA R + 8) >> 4`` with ``R = 2 (1 + ex +
   ey) = len_se(mvd.x) + len_se(mvd.y)``;
6. ``cost = SAT((SAD6 << 6) + MVC)`` and the key.

Key (57 bits, unsigned, lower wins): ``{0, cost[19:0], dist[15:0], gv', gu'}`` where gv and gu
are the 10-bit grid components ``g + (u, v)`` with the sign bit inverted. The grid value orders
exactly as the quarter-pel MV (a factor 16), so this is KEY of doc/algorithms-me.rst (MV order
and tie-breaks); an idle PE outputs the all-ones key.

Comparator tree and best two
----------------------------

``fv_ime_tree``: level 1 merges the PE keys in pairs, each further level merges two ordered
pairs with ``fv_ime_b2m`` (``m1 = Min(a1, b1)``; ``m2 = Min(a2, b1)`` when ``a1 < b1``, else
``Min(a1, b2)``), one level per stage, log2 NPE stages; a final stage merges the cycle's pair
into the running pair of its list. The first evaluation cycle of a list replaces the running
pair, so nothing is cleared between lists or MBs. Keys are unique, so the result is BEST1 and
BEST2 of doc/algorithms-me.rst (Best two) whatever the order of evaluation.

Cycle count
-----------

Counted from the cycle of a list's first step (S0) to the cycle ``ime_rfn_rec_valid`` rises,
both included, with every request accepted at once, ``rfn`` ready and the next MB prepared:

- P: ``(7 + SRD_LAT) + 9 + E + (8 + log2 NPE)``;
- B: ``2 ((7 + SRD_LAT) + 9 + E) + (8 + log2 NPE)``.

The tail ``8 + log2 NPE`` is 6 PE stages, log2 NPE tree stages, the running merge, the
list-complete flag and the record register. The interval between two records of consecutive P
or B MBs equals the count (the scan engine takes the next MB in the cycle the record rises and
starts it in the next cycle); the front end prepares the next MB during the scan, so the
predictor wait, the lease grant and the 10 front-end cycles are hidden unless they last longer.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Frame kind, SRD_LAT
     - multi-camera P
     - multi-camera B
     - sensor-node P
     - sensor-node B
   * - 1
     - 8 + 9 + 82 + 12 = 111
     - 2 (8 + 9 + 66) + 12 = 178
     - 8 + 9 + 9 + 10 = 36
     - 2 (8 + 9 + 9) + 10 = 62
   * - 5
     - 12 + 9 + 82 + 12 = 115
     - 2 (12 + 9 + 66) + 12 = 186
     - 12 + 9 + 9 + 10 = 40
     - 2 (12 + 9 + 9) + 10 = 70

All within the 200-cycle stage budget. doc/algorithms-me.rst (Pipeline and cycle count) counts
8 prologue cycles, which is the case ``SRD_LAT = 1``, and a 12-cycle tail, which sensor-node
undercuts by two cycles. I-frame MBs: one record every 3 cycles (MB transfer, table lookup,
take; the record rises two cycles after the take). A stall adds one cycle per refused request.

Reset and initial state
-----------------------

``rst_n`` clears the front-end state and valids, the engine state, the scan controller's state
and request valid, the response-due flags, the PE and tree stage valids and the record valid.
Datapath registers (MB copies, centers, constants, stair slots, array rows, keys) load with
enables and are read only after a load.

Checker
-------

``dv/assert/ime/fv_ime_chk.sv`` (bound to every ``fv_ime`` by ``fv_ime_bind.sv``) asserts: no
unknown control and no unknown data while valid; valid and data held until the transfer on all
six streams; one predictor query outstanding and responses only to a query; a subsampled
response exactly ``SRD_LAT`` cycles after each request transfer; requests only during a scan
under a granted lease, LIST 0 in P frames, every element's row inside the list's belt rows,
element 0 inside the lease and the first ``Min(NPE, 2K + 1)`` elements inside the lease columns;
at most three leases held (front end, engine, output register); the record's LUSE per frame
type, CVLD per LUSE, zero PMV and CTR of an unused list, grid alignment of CTR and CMV, each
center inside the belt clamp limits of doc/belt.rst, each candidate inside its window around
its center, and per list ``CCOST[best] <= CCOST[second]`` with two different MVs.

Verification status
-------------------

Run on this version:

- Verilator ``-Wall`` with lint/verilator_waivers.vlt and slang with lint/slang.flags on
  ``fv_ime`` with the parameters of each configuration: clean.
- Yosys read_slang elaboration check of ``fv_ime`` in each configuration (the checks of
  syn/elab.tcl: no latch, no combinational loop, no undriven or multiply driven net): clean.
- ``make synth SYNTH_TOP=fv_ime SYNTH_F=rtl/ime/ime.f SYNTH_SDC=syn/fv_unit.sdc`` (multi-camera
  parameters, ``SRD_LAT`` = 1; OpenSTA on the synthesized netlist at the slow corner, data
  paths, ideal clocks): worst setup slack +447.7 ps at the 2 ns clock; the worst path runs from
  ``ime_rfc_srd_ready`` (500 ps input delay) through the stall decision and the shift array's
  step select to a PE's stage-1 register.

- Unit tests ``fv_ime_multicam``, ``fv_ime_sensor`` (SRD_LAT 1) and ``fv_ime_multicam_lat5``
  (dv/unit/ime, ``make test``): every record field equal to the reference model, request rules
  held, cycles per MB with ideal timing 111 / 178, 36 / 62 and 115 / 186 (P / B; I MBs 3).

Not run: the sensor-node synthesis, placement and routing.
