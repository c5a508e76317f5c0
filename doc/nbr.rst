Neighbor context and motion-vector prediction (nbr)
===================================================

This page is the microarchitecture of rtl/nbr (modules ``fv_nbr_*``). The interfaces are those
of doc/interfaces.rst (neighbor context interface, neighbor scoreboard, MB command,
frame-parameter table lookup, memory-port client interface for the clients colr and colw, abort,
status and frame done); the algorithms are those of doc/algorithms-coding.rst (macroblock order,
neighbors and availability; motion vector predictors; P_Skip; B candidates) and
doc/algorithms-me.rst (cost, the 16x16 predictor PMV); the colocated record is that of
doc/formats.rst (colocated motion data). Clause numbers are those of the H.264 standard
(ITU-T Recommendation H.264, "Advanced video coding for generic audiovisual services").

.. contents::
   :local:
   :depth: 1

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Module
     - Latency
     - Function
   * - ``fv_nbr``
     - see below
     - unit top: frame-parameter table lookups, instances, the ports of doc/interfaces.rst
   * - ``fv_nbr_store``
     - 2 cycles
     - line buffers (fv_ram_1r1w), left and diagonal registers per group row, the ME-final and
       coding-final write-back pipelines, the scoreboard counters, the motion report
   * - ``fv_nbr_qry``
     - 4 cycles
     - query input registers, round-robin arbiter, the four-stage query pipeline, response
       FIFOs with credits
   * - ``fv_nbr_mvp``
     - 1 register
     - one motion-vector predictor (clause 8.4.1.3: directional rules and median), two stages
   * - ``fv_nbr_colr``
     - see below
     - colocated reads of B frames: MB commands, address pipeline, client colr, the colocated
       buffer (fv_ram_1r1w, 16 records)
   * - ``fv_nbr_colw``
     - see below
     - colocated writes of I and P frames: record FIFO, address pipeline, client colw,
       write-response tracking, the done events

Ports of fv_nbr
---------------

Parameters: the 23 configuration parameters of every unit (NUM_CH, MAX_WIDTH, MAX_HEIGHT,
P_SR_X, P_SR_Y, B_SR_X, B_SR_Y, IME_CAND, RFC_BANKS, BELT_BYTES, P_BELT_ROWS, P_BELT_COLS,
B_BELT_ROWS, B_BELT_COLS, GROUP_ROWS, GROUP_SKEW, ROWS_IN_TURN, AXI_DATA_W, AXI_ADDR_W,
AXI_ID_W, MAX_RD_OUT, MAX_WR_OUT, FRAMES_IN_FLIGHT), mapped to the CFG_* names of
``fv_cfg_derived.vh``. Widths below are those localparams. Every signal is in the core clock
domain.

.. list-table::
   :header-rows: 1
   :widths: 30 20 8 42

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - core clock; core reset, active low, asynchronous
   * - ``sch_ftab``, ``sch_ftab_vld``
     - FV_TAG_N x FV_FTB_W, FV_TAG_N
     - in
     - frame-parameter table (CH, MBWM1, COLW, COLR are read)
   * - ``sch_nbr_mbc_valid/ready/data``
     - 1, 1, FV_MBH_W
     - in, out, in
     - MB commands (colocated reads of B frames)
   * - ``ime_nbr_pq_valid/ready/data``, ``ime_nbr_pr_valid/ready/data``
     - 1, 1, FV_MBH_W; 1, 1, FV_NPR_W
     - in, out, in; out, in, out
     - 16x16 predictor query and response
   * - ``md_nbr_cq_valid/ready/data``, ``md_nbr_cr_valid/ready/data``
     - 1, 1, FV_MBH_W; 1, 1, FV_NCR_W
     - in, out, in; out, in, out
     - context query and response
   * - ``md_nbr_mq_valid/ready/data``, ``md_nbr_mr_valid/ready/data``
     - 1, 1, FV_NMQ_W; 1, 1, FV_NMR_W
     - in, out, in; out, in, out
     - MVP query and response
   * - ``tq_nbr_nq_valid/ready/data``, ``tq_nbr_nr_valid/ready/data``
     - 1, 1, FV_MBH_W; 1, 1, FV_NNR_W
     - in, out, in; out, in, out
     - neighbor total_coeff query and response
   * - ``md_nbr_wm_valid/ready/data``
     - 1, 1, FV_NWM_W
     - in, out, in
     - ME-final write-back
   * - ``tq_nbr_wc_valid/ready/data``
     - 1, 1, FV_NWC_W
     - in, out, in
     - coding-final write-back
   * - ``nbr_sb_me_nxt``, ``nbr_sb_cf_nxt``
     - FV_TAG_N x (FV_POS_W + 1) each
     - out
     - scoreboard counters (registers)
   * - ``nbr_sch_mot_valid``, ``nbr_sch_mot_data``
     - 1, FV_MOT_W
     - out
     - motion report event (registers)
   * - ``nbr_sch_done_valid``, ``nbr_sch_done_tag``
     - 1, FV_TAG_W
     - out
     - run-done event (registers)
   * - ``colr_mem_ar_valid/ready/data``
     - 1, 1, FV_MRQ_W
     - out, in, out
     - colocated read requests (client colr, CLI = FV_CLI_COLR)
   * - ``mem_colr_r_valid``, ``mem_colr_r_ready``, ``mem_colr_r_data``, ``mem_colr_r_last``,
       ``mem_colr_r_resp``
     - 1, 1, FV_MEM_DATA_W, 1, FV_MRSP_W
     - in, out, in, in, in
     - colocated read data; ``mem_colr_r_ready`` is constant 1
   * - ``colw_mem_aw_valid/ready/data``
     - 1, 1, FV_MRQ_W
     - out, in, out
     - colocated write requests (client colw, CLI = FV_CLI_COLW)
   * - ``colw_mem_w_valid``, ``colw_mem_w_ready``, ``colw_mem_w_data``, ``colw_mem_w_strb``,
       ``colw_mem_w_last``
     - 1, 1, FV_MEM_DATA_W, FV_MEM_STRB_W, 1
     - out, in, out, out, out
     - colocated write data; strobes all ones
   * - ``mem_colw_b_valid``, ``mem_colw_b_resp``
     - 1, FV_MRSP_W
     - in
     - write responses, one per write request, in order

``sch_ftab_vld`` and ``mem_colr_r_resp`` are read by the bound checker only: nbr processes
aborted frames and error responses like any other (doc/architecture.rst, error handling by
draining). Every output valid and every output data signal is driven from a register. Every
ready is driven from registers of nbr and never from the valid or data of its own interface.

Storage
-------

All neighbor data of an MB is written by the MB's two write-backs and read by the queries of
later MBs. The ordering argument that lets one storage serve every channel and tag in flight:

- write-backs of each kind are applied in coding order across runs (the pipeline is in order);
- every read of neighbor data for MB p happens before the write-back of MB p of the same kind
  (ime's and md's queries of MB p before md's ME-final write-back of p; md's and tq's queries
  before tq's coding-final write-back of p), and after the write-backs of the neighbors
  (scoreboard wait, or FIN = 0 and the answer is not used);
- neighbors never cross a run: a run starts at a group boundary of a best-effort frame, which
  is a slice boundary, so the first row of a run has no neighbor above, and real-time runs are
  whole frames.

Hence a store indexed by MB column holds, when MB (x, r) is served, the bottom data of (x, r - 1)
at column x (B) and of (x + 1, r - 1) at column x + 1 (C): the next MB to write column x is
(x, r) itself and the next to write column x + 1 comes later in coding order. Column x - 1,
however, already holds A = (x - 1, r), which overwrote D = (x - 1, r - 1). D is therefore
captured when A is written back: the write-back of (x - 1, r) first reads the old content of
column x - 1 and copies D's corner data into the diagonal register of group row r. The left
neighbor's right-column data is kept in the left register of group row r (FV_MBH_GROW). The
row above is row r - 1 of the group, or row 3 of the previous group for row 0 (every group but
the last of a frame has four rows); in rows-in-turn order the same holds with the skew equal
to the width.

.. list-table:: Storage (multi-camera / sensor-node)
   :header-rows: 1
   :widths: 22 26 52

   * - Store
     - Size
     - Content per entry
   * - ME-final line buffer
     - 2 banks x 128 / 11 words x 136 bits, fv_ram_1r1w
     - bottom data of the latest ME-final MB of the column: motion elements of quadrants 2
       and 3 for L0 and L1, Intra4x4 modes of blocks 10, 11, 14, 15
   * - coding-final line buffer
     - 2 banks x 128 / 11 words x 297 bits, fv_ram_1r1w
     - PCM flag, total_coeff of luma blocks 10, 11, 14, 15, Cb 2, 3, Cr 2, 3, the bottom rows
       EBY, EBCB, EBCR
   * - ME-final left registers
     - 4 x 136 flip-flops
     - motion elements of quadrants 1 and 3 for L0 and L1, Intra4x4 modes of blocks 5, 7,
       13, 15 of the latest MB of the group row
   * - coding-final left registers
     - 4 x 297 flip-flops
     - PCM flag, total_coeff of luma blocks 5, 7, 13, 15, Cb 1, 3, Cr 1, 3, the right columns
       ERY, ERCB, ERCR
   * - ME-final diagonal registers
     - 4 x 60 flip-flops
     - motion elements of quadrant 3 for L0 and L1 of D
   * - coding-final diagonal registers
     - 4 x 25 flip-flops
     - PCM flag, EBY[15], EBCB[7], EBCR[7] of D

Column x lives in bank x mod 2 at word floor(x / 2), so the columns x and x + 1 of one query
are read in the same cycle from the two banks. A motion element is 30 bits: REF at bits 1..0,
MV at bits 29..2 (x low). Element order in the bottom word: (q2, L0), (q2, L1), (q3, L0),
(q3, L1), then the four modes (4 bits each, left to right), then nothing else; left words:
(q1, L0), (q1, L1), (q3, L0), (q3, L1), modes top down; diagonal words: (q3, L0), (q3, L1).
Coding-final words: PCM at bit 0, the eight total_coeff values (5 bits each, in the order of
FV_NNR_NA / FV_NNR_NB), then the 16 luma samples, the 8 Cb samples and the 8 Cr samples
(element 0 at the lowest bits). The bank depth is ceil(FV_MAX_MBW / 2); a word index beyond it
(only possible from registers that have not been reset yet) selects word 0, so no address
leaves the array.

Write-back pipelines
--------------------

Both write-backs have the same two-stage pipeline on their own line buffer, with an encoded
stage register (IDLE, S0, S1), so that the read of s0 and the write of s1 exclude each other in
every register state:

#. s0 (the cycle after the transfer): read the old word of column MBX.
#. s1: write the new bottom word into column MBX, the new right-column word into the left
   register of GROW, and the diagonal part of the old word into the diagonal register of GROW;
   at the same edge the scoreboard counter of TAG becomes POS + 1 (0 when FV_MBF_RUN_LAST is
   set).

``md_nbr_wm_ready`` is high when neither stage holds a write-back and the ME-final FIFO (below)
has room; ``tq_nbr_wc_ready`` when neither stage holds a write-back, the ME-final FIFO holds an
entry (the MB's own ME-final record) and the colocated write FIFO has room. A write-back that
transfers at edge t is applied at edge t + 2 and its counter is visible from edge t + 2: a
query granted after that reads the new data (doc/interfaces.rst, neighbor scoreboard). One
write-back of each kind takes 3 cycles.

ME-final FIFO. The ME-final write-back also pushes (at s1) the MB's own motion summary into a
four-entry FIFO: TAG, POS, MBK, REF[8], the L0 MVs of the four quadrants and the L1 MV of
quadrant 0. The coding-final write-back of the same MB pops it (at s1): the colocated record
and the motion report need the MB's own final motion, which the line buffer may already have
replaced (rows-in-turn order with a width of one MB). The bound checker asserts that TAG and
POS of the head equal those of the coding-final write-back.

Coding-final form. For the coding-final users (SKMV, direct, MVP, I4A, I4B) a neighbor whose
coding-final PCM flag is set is intra: REF = FV_REFIDX_NONE and MV = 0 for both lists, and its
Intra4x4 modes read as 2. The predictor PMV of ime uses the ME-final motion without this
override (doc/interfaces.rst, ME-final versus coding-final).

Motion report. At s1 of every coding-final write-back of a P or B frame nbr pulses
``nbr_sch_mot_valid`` (the cycle after the edge) with TAG, POS, MBY, INTER = 1 when MBK is an
inter kind and PCM = 0, PF[l] = INTER and REF[l] of quadrant 0 is not FV_REFIDX_NONE, MVY[l] =
the vertical MV of quadrant 0 of list l when PF[l], else 0.

Scoreboard
----------

``nbr_sb_me_nxt[t]`` and ``nbr_sb_cf_nxt[t]`` are registers, reset to 0, written only at s1 of
the write-back of their kind: POS + 1, or 0 when the write-back carries FV_MBF_RUN_LAST.

Query service
-------------

Each query interface has a one-entry input register: ``*_ready`` is high when it is empty. A
round-robin arbiter (fv_arb_rr, requesters pq, cq, mq, nq) grants one query per cycle among the
full input registers that are eligible:

- the response FIFO of the query's kind has a free credit (three credits per kind: the FIFO's
  capacity, counted from the grant to the transfer of the response);
- for a context query of a B frame (FT = FV_FTYPE_B), the head entry of the colocated buffer is
  filled;
- no write-back is in s0 or s1 (the line buffers' read ports and the registers are then in use
  or being written).

Pipeline (edge numbers relative to the query transfer at edge t):

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Stage
     - Edge
     - Work
   * - in
     - t
     - the query enters its input register
   * - Q0
     - t + 1 (earliest)
     - grant; read both line buffers at columns MBX and MBX + 1 and, for a context query of a
       B frame, the colocated buffer's head entry (popped); FIN from the scoreboard counters
       of this cycle
   * - Q1
     - t + 2
     - line-buffer words, left and diagonal registers of GROW: neighbors A (left register),
       B (column MBX), C (column MBX + 1), D (diagonal register); the coding-final override;
       unavailable neighbors (MBH AVL) zeroed; colZeroFlag of the four colocated words
   * - Q2
     - t + 3
     - per predictor: the neighbor sources of the partition (table below), the C-to-D
       substitution, refIdx matches, the directional rule, the three median comparisons
   * - Q3
     - t + 4
     - predictor results; P_Skip and direct selection; the response record enters the kind's
       response FIFO (fv_fifo_sync, capacity 3, registered output)

The response is valid from edge t + 4 at the earliest (4 cycles), and later by the cycles the
query waits for its grant: at most 4 cycles per pending write-back pair plus 3 per other query
ahead of it in the round-robin order, and, for a B context query, the colocated read. Responses
of one kind leave in query order. The scoreboard counters sampled in Q0 reflect every
write-back applied before the line-buffer read of that cycle, so FIN = 1 proves the data read
is final.

FIN: for pq, DEPV = 0 or ``nbr_sb_me_nxt[TAG] > DEP`` in Q0; for cq, DEPV = 0 or
``nbr_sb_cf_nxt[TAG] > DEP`` in Q0. md and tq send their queries only after that wait, so FIN is
1 for them; the bound checker asserts that cq and nq queries are sent only after the wait and
that every cr response has FIN = 1 (nr has no FIN field).

Neighbor sources of the predictors. A, B, C, D are the 4x4 blocks of clause 8.4.1.3.2 for the
partition; ``X.qn`` is quadrant n of neighbor MB X, ``cur.qn`` quadrant n of the current MB
from the MVP query (REF[2n + l], MV[2n + l]); "B avail" means the availability of MB B.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 20 16 14

   * - Partition (k)
     - A
     - B
     - C
     - D
     - Directional
   * - 16x16 (0)
     - A.q1
     - B.q2
     - C.q2
     - D.q3
     - none
   * - 16x8 top (0)
     - A.q1
     - B.q2
     - C.q2
     - D.q3
     - B
   * - 16x8 bottom (1)
     - A.q3
     - cur.q0
     - unavailable
     - A.q1
     - A
   * - 8x16 left (0)
     - A.q1
     - B.q2
     - B.q3 (B avail)
     - D.q3
     - A
   * - 8x16 right (1)
     - cur.q0
     - B.q3
     - C.q2
     - B.q2 (B avail)
     - C
   * - 8x8 q0 (0)
     - A.q1
     - B.q2
     - B.q3 (B avail)
     - D.q3
     - none
   * - 8x8 q1 (1)
     - cur.q0
     - B.q3
     - C.q2
     - B.q2 (B avail)
     - none
   * - 8x8 q2 (2)
     - A.q3
     - cur.q0
     - cur.q1
     - A.q1
     - none
   * - 8x8 q3 (3)
     - cur.q2
     - cur.q1
     - unavailable
     - cur.q0
     - none

A predictor (fv_nbr_mvp) takes the three neighbors A, B and C after the substitution of D for an
unavailable C; an unavailable neighbor has refIdx -1 and MV 0, and an available neighbor with
refIdx -1 (intra, or the list unused) MV 0. With target refIdx ``ref``: the directional rule of
the partition, when its neighbor has refIdx ``ref``, gives that neighbor's MV; otherwise, when B
and C are both unavailable and A is available, B and C take A's values; then exactly one
neighbor with refIdx ``ref`` gives its MV, else the component-wise median. A target refIdx of
FV_REFIDX_NONE gives MV 0.

Responses:

- pr (FV_NPR): PMV[l] = the 16x16 predictor of list l with refIdx 0 from ME-final data;
  PMV[1] = 0 unless FT = FV_FTYPE_B; FIN.
- cr (FV_NCR): FIN. SKMV (P frames, else 0): 0 when A or B is unavailable, or when A.q1 or
  B.q2 has L0 refIdx 0 and MV (0, 0), else the 16x16 predictor of L0 (coding-final). Direct
  (B frames; otherwise DREF = FV_REFIDX_NONE and DMV = 0): refIdxL = 0 when any of A.q1, B.q2
  and C (C.q2, or D.q3 when C is unavailable) has refIdx 0 in list L, else -1 (MinPositive over
  values 0 and -1); when both are -1 both become 0 with zero MVs (directZero); DMV[2q + l] =
  0 when refIdxL = -1, directZero, or colZeroFlag of quadrant q, else the 16x16 predictor of
  list l with refIdx 0 (coding-final). colZeroFlag of quadrant q: colocated word q has L0 = 1
  and -1 <= MVX, MVY <= 1. I4A: modes of blocks 5, 7, 13, 15 of A; I4B: blocks 10, 11, 14, 15
  of B; 2 for a PCM neighbor. TOP, TCB, TCR: B's bottom rows; TRT: C's EBY[0..3]; LFT, LCB,
  LCR: A's right columns; TLY, TLCB, TLCR: D's corner samples. Fields of unavailable neighbors
  are zero.
- mr (FV_NMR): MVP[2k + l] for the partitions of PT (16x16: k = 0; 16x8 and 8x16: k = 0, 1;
  8x8: k = 0..3) with target refIdx REF[2q + l] of the partition's first quadrant q (16x16: 0;
  16x8: 0, 2; 8x16: 0, 1; 8x8: k); coding-final data; other elements 0.
- nr (FV_NNR): NA from A's left register, NB from B's line-buffer word; zero where unavailable.

Colocated reads (B frames)
--------------------------

``sch_nbr_mbc_ready`` is high when the colocated buffer has a free slot and address stage 0 or
address stage 1 is empty (stage 0 then moves on in the same cycle); it does not depend on the
command's frame type. For an MB command with FT = FV_FTYPE_B nbr allocates a slot (in command
order) and forms the record address in three registered stages: ``MBY x (MBWM1 + 1)``, plus
MBX, then ``COLR + 16 x index`` (MBWM1 and COLR from the table entry of TAG); the read request
(ADDR, LEN = 16 / FV_MEM_BEAT_B - 1, CH, TAG, TAGV = 1, CLI = FV_CLI_COLR) is valid from edge
t + 3 for a command taken at edge t and waits in its register for ``colr_mem_ar_ready``. Other
MB commands are taken and dropped. The read data (one beat of 128
bits, or two of 64 bits, low half first) fills the slots in request order (reads of one client
return in order); the record is written into the buffer at its last beat. A context query of a
B frame pops the head slot in Q0. The buffer holds 16 records (the MBs between dispatch and
mode decision, about 12 in steady state, plus the read latency); when it is full, MB commands
wait, which stalls sch's dispatch for a while but cannot deadlock: the head slot always belongs
to the next B-frame MB of md. The bound checker asserts that the head's TAG and POS equal those
of the context query that pops it; md therefore sends exactly one context query per MB, in
coding order.

Colocated writes (I and P frames)
---------------------------------

At s1 of every coding-final write-back fv_nbr_store hands the MB's header and colocated record
to fv_nbr_colw (combinational during s1, so the FIFO state is current when the next
write-back is accepted). For an I or P frame the record enters a two-entry FIFO: word q =
0x2000_0000 for an intra MB (PCM set, or MBK an intra kind), else MVX, MVY of quadrant q's L0
MV with L0 = 1 when REF L0 of quadrant q is 0 (word 0 otherwise). Three registered address
stages follow (as for reads, base COLW), then the writer (states IDLE, AW, DATA) takes one
record at a time: the write request (LEN = 16 / FV_MEM_BEAT_B - 1, CH, TAG, TAGV = 1, CLI =
FV_CLI_COLW) valid from edge t + 5 after the hand-off at edge t when the writer is idle, then
the data beats from a register after the request's transfer (low half first), strobes all
ones, ``w_last`` on the final beat. Write requests do not wait for earlier responses: an
eight-entry FIFO holds the tags of the requests whose responses are outstanding (a request
waits only when it is full), and each write response pops it and decrements the tag's count.
The response code is not acted upon (mem reports errors to sch; aborted writes return
FV_MRSP_DROP).

Done events. A tag's run is done when its last MB (FV_MBF_RUN_LAST) has been seen and every
colocated write of the tag has its response: for I and P frames the flag is set at the request
transfer of the last MB's write, for B frames at s1 of the last MB's coding-final write-back.
``nbr_sch_done_valid`` pulses for one such tag per cycle (lowest tag first), from a register, in
the cycle after the condition first holds.

Cycles per MB
-------------

Per MB: the ME-final and coding-final write-backs take 3 cycles each; the queries of one MB
(one pq, or more after FIN = 0; one cq; one or more mq; one nq) take one grant cycle each and
answer 4 cycles later; a colocated read or write is one request and one or two beats. All of it
is far inside the 200-cycle stage budget of doc/architecture.rst. The query paths are pipelined
(one grant per cycle across the kinds); a single kind with a free credit can be granted every
other cycle (its input register refills after the grant).

Checkers
--------

dv/assert/nbr/fv_nbr_chk.sv, bound by dv/assert/nbr/fv_nbr_bind.sv to every fv_nbr: known
control values; valid and data held until the transfer on every input and output stream; one
response per query, in order (counts per kind), FIN = 1 on cr responses, cq and nq queries only
after the coding-final wait; the one-hot grant; no line-buffer read during a write-back; the
ME-final FIFO head matching the coding-final write-back; the colocated head matching the
context query; write beats only after the request and exactly LEN + 1 of them; the done event
only for a tag with no outstanding write; the scoreboard counters non-decreasing except the
return to 0.

Requirements on the clients
---------------------------

- md sends exactly one context query per MB, in coding order (B-frame queries pop the
  colocated buffer; the checker compares TAG and POS), and each MB's ME-final write-back before
  tq can complete the MB's coding-final write-back (``tq_nbr_wc_ready`` waits for it).
- md and tq send their queries only after the scoreboard wait of doc/interfaces.rst; ime may
  query at MB entry and repeats the query after a FIN = 0 answer.
- MVP queries carry FV_REFIDX_NONE for lists a quadrant does not use; the MVP of a partition
  whose first quadrant has FV_REFIDX_NONE in list l is 0.

Unused elements
---------------

PMV[1] is 0 unless FT = FV_FTYPE_B; SKMV is 0 unless FT = FV_FTYPE_P; DREF is
FV_REFIDX_NONE and DMV 0 unless FT = FV_FTYPE_B; MVP elements of partitions that PT does not
have are 0.

Verification status
-------------------

Run on the files as they are here, in both configurations: Verilator ``--lint-only -Wall``
with lint/verilator_waivers.vlt and slang with lint/slang.flags (no warning), the Verible format
check with lint/verible.flags (clean), the Yosys read_slang elaboration of syn/elab.tcl with
fv_nbr as the top (no latch, loop, undriven or multiply driven net, no warning), and ORFS
synthesis of fv_nbr alone with syn/fv_unit.sdc in the multi-camera configuration (500 MHz,
a quarter period of input and output delay; the line buffers map to 16 fakeregfile_128x64
macros), timed with OpenSTA at the slow corner before placement: worst setup slack +508 ps,
on the path from the frame-parameter table through the colocated-read row product
(MBY x (MBWM1 + 1)).

A bring-up smoke test kept outside the repository drives frames of I, P and B types in each
configuration's coding order, three seeds per configuration, from random initial state with
the nbr checker and the common-cell checkers bound: sequential and pipelined (ime, md and tq as
three threads with the scoreboard waits and FIN = 0 retries), frames one MB wide and full
width, one slice or several; ME-final and coding-final write-backs back to back (a transfer
in the first cycle ready returns); and heavy back-pressure on the colocated memory ports
(requests and write beats accepted one cycle in eight, read data after 10 to 40 cycles, write
responses after 20 to 60 cycles, so that the colocated buffer fills and MB commands wait).
Every response is compared with the reference model's motion-vector code (predictor, P_Skip,
spatial direct, MVP) and with the written neighbor data; colocated records, motion reports and
done events are checked.

The unit tests of dv/unit/nbr (``fv_nbr_multicam``, ``fv_nbr_sensor``, ``fv_nbr_break_all`` in
dv/tests.list), written from this page, check every response, colocated request and record,
counter change, motion report and run-done event against the reference model or the
testbench's records of the write-backs. They cover I, P and B frames with every slice height,
aborted and preempted frames, and a reset under traffic, with the checker bound;
``fv_nbr_break_all`` passes only when each of nine deliberate faults in the expected values is
caught.
