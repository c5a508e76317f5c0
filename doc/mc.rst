Motion compensation (mc)
========================

This page is the microarchitecture of motion compensation, stage 6a of the reconstruction unit
(rtl/tq, modules ``fv_mc_*``, signal prefix ``mc``): the chroma reference fetch (memory-port
client CFETCH), luma motion compensation from the belt (block reads ``mc_rfc_brd``), chroma
motion compensation, the default bi-prediction average, the lease release (``mc_rfc_rel``), the
prediction handoff to ``fv_tq_mb`` (doc/tq.rst, Interfaces), and the chroma reference reads of
mode decision's skip test (``md_mc_crd``, doc/md.rst), served through the same client. The
algorithms are those of doc/algorithms-coding.rst (Motion compensation), clauses 8.4.2.2.1 and 8.4.2.2.2 of the
standard; the interfaces are those of doc/interfaces.rst.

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
   * - ``fv_mc``
     - see `Cycles per MB`_
     - stage top: observes md's header stream, three record queues, output-half claims,
       header to tq, write-port multiplexer
   * - ``fv_mc_lrd``
     - rfc latency, then 5 cycles from a job's last response to its first row
     - luma block reads per job, response buffer, footprint row streaming, lease release
   * - ``fv_mc_lflt``
     - 10 cycles per row
     - 6-tap and quarter-sample interpolation of an 8x8 quadrant, Bi average, luma words
   * - ``fv_mc_tap6``
     - 3
     - one unrounded 6-tap filter (1, -5, 20, 20, -5, 1)
   * - ``fv_mc_cfetch``
     - memory latency
     - chroma fetch plan, CFETCH requests, beat routing, the chroma buffer (two halves)
   * - ``fv_mc_chroma``
     - 5 cycles per job
     - eighth-sample bilinear interpolation, Bi average, chroma words
   * - ``fv_mc_crd``
     - memory latency
     - md's chroma reads: plan, bursts through fv_mc_cfetch, four-slot buffer, nine beats

Every datapath register loads with the valid of its stage; control state, counters and valid
bits are reset. Arithmetic is on unsigned vectors with explicit sign extension.

Block diagram
-------------

::

   md_tq_hdr (observed) --> capture --+--> [luma queue 2] --> fv_mc_lrd --> mc_rfc_brd_* (rfc)
        FV_MDR, frame table           |                        |  ^ rdata    mc_rfc_rel_*
                                      |                 [resp RAM 4 jobs]
                                      |                        | 13 rows per job
                                      |                   fv_mc_lflt (b1, h1, j1, quarter,
                                      |                        |        Bi, row assembly)
                                      |                        v
                                      +--> [fetch queue 2] --> fv_mc_cfetch --> CFETCH (mem)
                                      |                        | [chroma buffer 2 x 40 rows]
                                      +--> [chroma queue 2] --> fv_mc_chroma (bilinear, Bi,
                                                               |   8x8 Cb and Cr assembly)
   md_mc_crd_* (md) <--> fv_mc_crd --(bursts, beats)--> fv_mc_cfetch's request register
                   luma words 0..15 (priority) ---> mc_tq_wr_* <--- chroma words 16..23
                   [header queue 4] ---> mc_tq_hdr_* (FV_MBH) ;  mc_tq_rel <--- fv_tq_mb

How md's header reaches mc
--------------------------

md hands each MB to tq on ``md_tq_hdr_valid``, ``md_tq_hdr_ready`` and ``md_tq_hdr_data``
(FV_MDR, doc/interfaces.rst, mode decision to reconstruction). ``fv_mc`` takes the same three
nets as inputs and drives nothing on them; md and ``fv_tq_mb`` keep their handshake unchanged.
mc takes each offered header once, in the first cycle it sees ``md_tq_hdr_valid`` high
(``cp_new = md_tq_hdr_valid && !mc_seen``); ``mc_seen`` is set in that cycle and cleared at the
transfer (``md_tq_hdr_valid && md_tq_hdr_ready``). Because valid and data stay unchanged until
the transfer, the header is taken at the latest in its transfer cycle, and usually about one tq
period earlier, while tq still works on the previous MB: that lead is what hides the chroma
fetch latency (doc/architecture.rst, what absorbs bursts).

Headers of I frames (MBH FT = FV_FTYPE_I) are ignored: those MBs have no lease and no
prediction. For a P or B frame the captured record is

====== ===================================================================================
Field  Content
====== ===================================================================================
MBH    FV_MBH of the MB (TAG, CH, MBX, MBY, POS for the reads, the release and the header)
INTER  MBK >= FV_MBK_P_SKIP (every inter kind, skip and direct included)
REF    REF[2q + l] from FV_MDR (FV_REFIDX_NONE: list l does not predict quadrant q)
MV     MV[2q + l] from FV_MDR (final per-quadrant MVs, derived ones for skip and direct)
UNIF   bit l: every quadrant uses list l with the MV of quadrant 0 (chroma fetch reuse)
WM1    FV_FTB_MBWM1 of the tag's frame-table entry
HM1    FV_FTB_MBHM1
REFC   FV_FTB_REFC[0..1], chroma tile bases of L0 and L1 (bytes)
====== ===================================================================================

mc works per 8x8 quadrant from REF and MV alone, so it needs neither PT, PD nor SPT: every
partition type of this release (16x16, 16x8, 8x16, 8x8 with 8x8 sub-blocks, direct with
direct_8x8_inference) is a set of quadrants with one motion each. Every record goes into the
luma queue; inter records also into the fetch queue and the chroma queue (``fv_fifo_sync``,
two entries each).

Room. When md offers the header of inter MB n, md has a free half, so tq has released the half
of MB n - 2, so tq has finished n - 2 and mc has delivered its prediction and popped it from all
three queues (an intra MB n - 2 needs only its release, which the luma queue pops within a few
cycles of reaching it). Each queue therefore holds at most MB n - 1 when n arrives. The checker
asserts that every taken header finds room (``a_cap_room``).

Prediction handoff to tq
------------------------

mc is the producer of the mc to tq ping-pong handoff of doc/tq.rst (Interfaces); the buffer
(one ``fv_ram_1r1w`` of 64 x 128 bits, the half as address MSB) is instanced in ``fv_tq_mb``.

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 50

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``mc_tq_wr_en``
     - 1
     - mc -> tq
     - buffer write strobe
   * - ``mc_tq_wr_half``
     - 1
     - mc -> tq
     - half written (mc's write half wh)
   * - ``mc_tq_wr_addr``
     - FV_SRCW_AW (5)
     - mc -> tq
     - word, FV_SRCW layout: luma row j at word j; Cb rows 2k, 2k + 1 at 16 + k; Cr at 20 + k
   * - ``mc_tq_wr_data``
     - FV_BUF_W (128)
     - mc -> tq
     - 16 prediction bytes (byte 0 at [7:0]); the final, Bi-averaged prediction
   * - ``mc_tq_hdr_valid/ready/data``
     - 1, 1, FV_MBH_W
     - mc -> tq, tq -> mc, mc -> tq
     - the MB header of the prediction in the half; one per inter MB, in MB order
   * - ``mc_tq_rel``
     - 1
     - tq -> mc
     - pulse: tq releases its oldest half

mc writes all 24 words of a half for every inter MB (kinds FV_MBK_P_SKIP and above) and none
for intra MBs. Claim rule: the first luma job of an inter MB starts streaming, and so claims
the half, only when mc's free count (2 after reset, minus claims, plus releases one cycle after
the pulse) is at least 1 and every earlier header has been transferred; so every write goes to
the producer's write half of doc/interfaces.rst (Stage handoff, rules 2 and 3), never to a half
tq owns, and never to a half whose header is offered. The chroma words of an MB are written only
after its claim (a token counter). The header of the oldest claimed MB is offered from a
register once its 16 luma words and its 8 chroma words are written (counters of completed
luma and chroma MBs), at the earliest one cycle after the last write. Luma writes have priority
on the port; a chroma word waits for a cycle without a luma write.

Luma reads
----------

A *job* is one quadrant q (0..3, raster) of one list l with REF[2q + l] used, in the order
j = 2q + l; a quadrant with both lists is a Bi pair (list 0 first). For a job with MV
(mvx, mvy), the quadrant's integer position is X = 16 MBX + 8 (q mod 2) + (mvx >> 2),
Y = 16 MBY + 8 (q / 2) + (mvy >> 2), its fraction (mvx mod 4, mvy mod 4), and its 6-tap
footprint columns X - 2 .. X + 10, rows Y - 2 .. Y + 10 (13 x 13). The job reads the 16 x 16
area at partition (PX, PY) = (floor((X - 2) / 4), floor((Y - 2) / 4)), which holds the
footprint at offset (ox, oy) = ((X - 2) mod 4, (Y - 2) mod 4): one block read at multi-camera
(FV_RD_BLK = 16), four at sensor-node (FV_RD_BLK = 8: partitions (PX + 2 sx, PY + 2 sy), read
sx + 2 sy).

Lease. The area lies inside the partition cover of the MB-level footprint of the same MV
(columns 16 MBX + (mvx >> 2) - 2 .. + 18, doc/algorithms-me.rst, MC-reachable range): for the
left quadrants the area starts at the cover's first partition, for the right quadrants it
starts at floor((X - 2) / 4) = floor((16 MBX + (mvx >> 2) + 6) / 4) and ends 3 partitions
later, at floor((16 MBX + (mvx >> 2) + 18) / 4), the cover's last partition; rows likewise.
Lease columns and belt rows are multiples of 16 pixels, so the cover of a footprint inside them
is inside them too: every read of a usable MV lies in the MB's lease and belt rows.

Issue (``fv_mc_lrd``): per MB record, per job one setup cycle (geometry registered, an unused
job is skipped in one cycle) and one request per cycle; the request register holds its data
until ``mc_rfc_brd_ready``. A job's first request needs one of the SLOTS = 4 job slots of the
response buffer. After the MB's last request, the issuer waits until every response has
arrived (outstanding count 0), then pulses ``mc_rfc_rel_valid`` with TAG and POS and takes the
next record. An intra MB of a P or B frame is released as soon as the issuer reaches it (all
earlier responses are in by then); doc/interfaces.rst asks for the release "when reconstruction
starts", and the earlier release is equivalent because no read of the MB follows md's header.
Releases are therefore in coding order, one per MB of a P or B frame.

Response register: a block-read response (``mc_rfc_brd_rvalid`` and the block) enters a register
at ``fv_mc_lrd``'s input before anything else uses it, so the strobe from rfc loads only the
register's two valid flip-flops and the load enables of its block, not the write enables of the
RAM macros or the counter logic (rfc's driver of the port is sized by synthesis of rfc alone,
for no load outside it). The counters (responses of the job, outstanding reads, complete jobs,
write slot) count the registered responses; the RAM write enable is a copy of the register's
valid held inverted, so that synthesis keeps it apart from the valid that feeds the counters.

Response buffer: NSX = 16 / FV_RD_BLK ``fv_ram_1r1w`` of FV_BRD_W bits, one per 8-pixel column
group of the area, word slot NSX + sy (4 or 8 words). Responses come in request order without
back-pressure and are written one cycle after they arrive (from the response register); response
i of a job goes to RAM i mod NSX. The streamer takes a job when all its responses are in, reads
the rows of footprint row k = 0..12 one row per cycle (the RAM output holds the block between
reads), selects block row (oy + k) mod FV_RD_BLK, joins the column groups to 16 pixels and
shifts by ox to the 13 footprint pixels. Jobs stream back to back.

Streamer stages: R decides the read of row k (a job starts from the descriptor FIFO, the count
of complete jobs and ``lr_wr_ok``) and registers it; A reads the RAMs with read enable (the
valid of A, also the enable of D) and address straight from flip-flops, so the enable net that
reaches every RAM macro carries no logic; D selects and aligns; O is the register on
``lr_row_*``. A job's first row is on ``lr_row_*`` five cycles after its last response at the
earliest (response register, R, A, D, O). A slot is freed (``is_jobs_q``) at the edge of its
last read, and the next response into it is written at least three cycles later (a new job's
request, the rfc latency, the response register), so no read meets a write of the same word. The
write address comes from its own register, a copy of the write slot counter held inverted (so
that synthesis keeps it apart from the counter), so the counter's increment does not see the
load of the address net either.

Luma datapath
-------------

``fv_mc_lflt`` takes one footprint row per cycle (13 pixels, sideband: k, fraction, quadrant,
mode, last job) and produces output row r = k - 5 of the quadrant when row k >= 5 enters.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - h1..h3
     - b1 at the 8 output columns (8 ``fv_mc_tap6``, 9-bit taps, 15-bit result); raw columns
       2..10 delayed alongside
   * - w
     - six-row window (rows k - 5 .. k) of raw columns 2..10 and b1
   * - v1..v3
     - h1 at columns 2..10 (9 filters on raw pixels) and j1 at the 8 columns (8 filters on b1,
       21-bit result) over rows r .. r + 5; G, H, M, b1 of row r + 2 and of row r + 3 delayed
   * - c
     - b, s, h, m = Clip1((x + 16) >> 5), j = Clip1((j1 + 512) >> 10)
   * - q
     - operand pair by fraction (clause 8.4.2.2.1: G; d = G, h; h; n = M, h; a = G, b;
       e = b, h; i = h, j; p = h, s; b; f = b, j; j; q = j, s; c = H, b; g = b, m; k = j, m;
       r = m, s) and (a + b + 1) >> 1 (a full or half position averages a sample with itself)
   * - o
     - Bi: list 0 rows are held (8 x 64 bits), list 1 rows average with them,
       (p0 + p1 + 1) >> 1; a left quadrant's final row is held, the right quadrant's final row
       completes luma word 8 (q / 2) + r, written from a register
   * - (write)
     - ``mc_tq_wr_*``; ``lf_done`` with the MB's last luma word (quadrant 3, row 7)

Output row r of a job is written 10 cycles after footprint row r + 5 enters. Each stage holds
at most one add of three terms: the filter's pair sums, then 20 a and c - 5 b (shifts and a
three-input add), then one add.

Chroma fetch plan
-----------------

The chroma MV of list l is the luma MV in eighth chroma samples (clause 8.4.1.4, frame pictures):
integer part (mvx >> 3, mvy >> 3), fraction (mvx mod 8, mvy mod 8). Per inter MB and list l
used, ``fv_mc_cfetch`` fetches *regions*:

- UNIF[l] = 1 (all four quadrants use l with one MV: 16x16 partitions, skip, uniform direct):
  one region of 9 x 9 samples at (8 MBX + (mvx >> 3), 8 MBY + (mvy >> 3)), the union of the four
  quadrant footprints; this is the reuse of the plan: 18 beats at most instead of 40;
- otherwise one region of 5 x 5 samples per quadrant q using l, at (8 MBX + 4 (q mod 2) +
  (mvx >> 3), 8 MBY + 4 (q / 2) + (mvy >> 3)).

A region's columns and rows are clamped to the coded picture (0 .. 8 W_mb - 1, 0 .. 8 H_mb - 1):
xa, xb the clamped first and last column, ya, yb the clamped first and last row. Clamping is
monotone, so every sample the interpolation needs lies in xa .. xb by ya .. yb, at most 9
columns and 9 rows: at most two tile columns (tx0 = xa / 8, tx1 = xb / 8) and two tile rows
(ty0, ty1) of the chroma tiles of doc/formats.rst (Tiled reconstruction: 128 bytes per MB,
8 rows of 16 bytes, Cb and Cr interleaved). The region is fetched as at most four bursts, one
per (tile column, tile row), of the whole 16-byte tile rows it needs:

    ADDR = REFC[l] + 128 (ty W_mb + tx) + 16 (row mod 8), LEN = rows x BPR - 1

with BPR = 16 / FV_MEM_BEAT_B beats per tile row (1 / 2). A tile is 128-byte aligned (REFC is a
multiple of 256), so no burst crosses 4 KB; a burst has at most 8 rows (16 beats). Requests
carry CH and TAG of the MB, TAGV = 1 and CLI = FV_CLI_CFETCH. Worst case per MB (two lists,
four quadrant regions each, every region across two tile columns): 80 beats of 16 bytes, 1,280
bytes; a P MB with one MV reads at most 288 bytes.

Planner timing: per region P0 (origin, far corner), P1 (clamps), P2 (tile columns and rows,
the product ty0 x W_mb, one multiply registered on both sides), P3 (tile indices, rows per
burst), then one burst request per cycle; a skipped region costs one cycle. A route FIFO of
32 entries (half, side, first buffer row, last burst of the MB) is pushed with each request.

Chroma buffer: ``2 x BPR`` ``fv_ram_1r1w`` of FV_MEM_DATA_W bits and 80 words: RAM
2 s + p holds beat part p of side s (tile column tx0 is side 0, tx1 side 1); word = 40 h + row,
h the MB's half, row = rowbase + (sample row - ya), rowbase = 20 l for a UNIF region and
20 l + 5 q for a quadrant region. A read returns 256 bits: side 0 row at [127:0], side 1 row at
[255:128]. ``mem_cfetch_r_ready`` is always high (every beat has its place); each beat goes to
the word the route entry names; the last beat of the MB's last burst sets the arrival flag of
its half. Two halves let the fetch of MB n + 1 run while the chroma datapath reads MB n; a half
is released by the chroma datapath after its last read.

Chroma datapath
---------------

``fv_mc_chroma`` processes an MB once its half has arrived, job by job (order 2q + l, as luma):

- setup (three stages, overlapped with the rows of the previous job; the row engine takes a
  copy of the job's selects): S1: region origin (as the fetch plan, UNIF or quadrant), the
  quadrant block origin (Xq, Yq) = (8 MBX + 4 (q mod 2) + (mvx >> 3), 8 MBY + 4 (q / 2) + (mvy >> 3)), rowbase,
  fractions xF, yF, Bi mode; S2: clamped region origin (column rounded down to its tile),
  clamped sample columns Xq + i and rows Yq + i (i = 0..4); S3: column selects
  cc_i = clip(Xq + i) - 8 tx0 (0..15) and buffer rows rowbase + clip(Yq + k) - ya;
- rows k = 0..4, one buffer read per cycle; stage D picks Cb at byte 2 (cc mod 8) and Cr at the
  next byte of side cc / 8; stage H forms (8 - xF) A + xF B (11 bits) for four Cb and four Cr
  columns; stage V1 forms (8 - yF) x row r and yF x row r + 1 (14 bits each); stage V2 adds
  32 and shifts by 6; this equals ((8 - xF)(8 - yF) A + xF (8 - yF) B + (8 - xF) yF C +
  xF yF D + 32) >> 6 exactly (the sum is formed before the single rounding);
- Bi: list 0 rows are held and averaged with list 1, (p0 + p1 + 1) >> 1; final rows go into the
  8x8 Cb and Cr assembly registers (sample (x, y) at byte 8 y + x);
- after the last job the eight words (Cb 16..19, Cr 20..23; word 16 + k holds rows 2k and 2k + 1)
  are written when the MB's half is claimed and the luma path does not write; ``cr_done`` with
  the last.

Chroma reads for mode decision
------------------------------

doc/md.rst (Chroma reference for the skip test) reads the exact chroma reference of the P_Skip
and direct candidates through ``md_mc_crd``; mc serves it with ``fv_mc_crd`` through the CFETCH
client, since md has no memory client. The port (doc/interfaces.rst, Chroma reads for mode
decision):

.. list-table::
   :header-rows: 1
   :widths: 28 22 10 40

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``md_mc_crd_valid/ready/data``
     - 1, 1, 1 + FV_TAG_W + 2 (FV_PIX_X_W - 1)
     - md -> mc, mc -> md, md -> mc
     - request: LIST at bit 0, TAG, then CX and CY (signed, FV_PIX_X_W - 1 bits each): the
       top-left integer chroma sample of a 9 x 9 area
   * - ``md_mc_crd_rvalid``, ``md_mc_crd_rdata``
     - 1, 144
     - mc -> md
     - nine beats per request, in request order, without back-pressure: beat r holds Cb
       samples 0..8 of area row r at [71:0] (sample i at [8 i +: 8]) and Cr at [143:72]

Samples are clamped to the coded picture exactly as for mc's own chroma (Chroma fetch plan).
``md_mc_crd_ready`` is high while the planner is idle and one of four buffer slots is free
(slots are freed after their ninth beat), and does not depend on ``md_mc_crd_valid``. The
planner registers the request with its frame-table fields (CH, MBWM1, MBHM1, REFC[LIST]),
clamps the nine columns and rows, forms the tile indices and offers at most four bursts to
``fv_mc_cfetch``, whose request register takes one when mc's own plan does not load in that
cycle (mc's own plan has priority; it loads at most four bursts per region, so md's bursts are
never held back for long). The route entry marks the burst for ``fv_mc_crd``, whose buffer
(``2 x BPR`` ``fv_ram_1r1w``, 36 rows) takes its beats. Once a request's last beat is in, its
nine beats follow on consecutive cycles, two cycles after the reads. A request costs five
planning cycles plus one per burst, the memory latency and nine beats; requests overlap up to
the four slots.

Cycles per MB
-------------

Per MB, with J luma jobs (4 for one list, 8 for Bi in every quadrant) and R chroma regions:

- luma: J x (1 + NRD) issue cycles (NRD = 1 / 4) and J x 13 streaming cycles, first row 5
  cycles after the job's last response, which follows its request by the rfc latency (7 cycles
  when granted at once), last word 10 cycles after the last row; lease release 3 cycles after
  the last response at the earliest (response register, outstanding count, release register);
- chroma fetch: R x 5 planning cycles plus one cycle per burst, then the memory latency;
- chroma: 3 setup cycles, then J x 5 row cycles, about 6 cycles of drain, 8 write cycles.

Measured in the smoke bench described below (stand-in for tq that takes 106 cycles per MB,
CFETCH latency 100 cycles, belt latency 7 cycles, no back-pressure), steady state over 50 MBs,
on the design without the response register (one cycle less from a job's last response to its
first row; the unit tests' figures under Verification status are of the current design):

============================== ============== ==============
MB stream                      multi-camera   sensor-node
============================== ============== ==============
P, 16x16, one MV               134 cycles/MB  144 cycles/MB
B, Bi in every quadrant, 4 MVs 163 cycles/MB  192 cycles/MB
============================== ============== ==============

The period is that of mc and the tq stand-in together: md offers MB n + 1 only when tq has
released MB n - 1, so mc has one tq period (about 110 cycles) to fetch chroma for MB n + 1 with
the memory latency inside it. All four figures are inside the 200-cycle stage budget of
doc/architecture.rst; the sensor-node Bi case has 8 cycles of margin (64-bit beats double the
CFETCH beats).

Abort and errors
----------------

mc drains: an MB of an aborted frame runs through mc as usual (doc/architecture.rst, error
handling by draining). CFETCH reads of an aborted frame that mem has not issued complete with
FV_MRSP_DROP and zero data; an SLVERR or DECERR burst is used as returned (sch aborts the frame
on mem's error report). mc therefore needs no ``sch_abort`` input.

Ports of fv_mc
--------------

Configuration parameters as every unit (NUM_CH .. FME_EN). Ports: ``clk``, ``rst_n``;
``md_mc_crd_valid/ready/data/rvalid/rdata``;
``md_tq_hdr_valid``, ``md_tq_hdr_ready``, ``md_tq_hdr_data`` (inputs, observed);
``sch_ftab``, ``sch_ftab_vld``; ``mc_rfc_brd_valid/ready/data/rvalid/rdata``;
``mc_rfc_rel_valid/data``; ``cfetch_mem_ar_valid/ready/data``,
``mem_cfetch_r_valid/ready/data/last/resp``; ``mc_tq_wr_en/half/addr/data``,
``mc_tq_hdr_valid/ready/data``, ``mc_tq_rel``.

Checkers
--------

dv/assert/tq/fv_mc_chk.sv, bound by dv/assert/tq/fv_mc_bind.sv to every fv_mc: known control
values; valid and data held until the transfer on ``mc_rfc_brd``, CFETCH AR and ``mc_tq_hdr``;
room for every taken header (``a_cap_room``) and for the header queue; a list in every quadrant
of an inter MB; block-read responses only while reads are outstanding; the release only after
every response; CFETCH requests beat aligned, within 4 KB, with the client's ID and TAGV;
``r_ready`` high and a route entry for every beat; the producer's ownership model of the mc to
tq handoff (writes only to the write half while tq does not own it, never to the half whose
header is offered, releases only of owned halves); md's chroma reads: request held until
taken, response beats only while beats are owed (nine per request).

Verification status
-------------------

Run: Verilator -Wall with lint/verilator_waivers.vlt and slang with lint/slang.flags on fv_mc in
both configurations (clean); the Yosys elaboration check of syn/elab.tcl on fv_mc in both
configurations (passes); on the design without the response register, a smoke bench outside the
project (random P and B MBs on a 5 x 4 MB frame with MVs reaching outside the picture, belt and
memory models with random latency and back-pressure, a tq stand-in, 80 md chroma reads per run
checked against the clamped reference samples, expected predictions from the reference model's
``mc_partition`` of dv/model, the mc and common-cell checkers bound, 40 seeds per configuration
with a random initial state, every prediction byte equal). ORFS synthesis of fv_mc alone
(multi-camera configuration, ``make synth SYNTH_TOP=fv_mc SYNTH_F=rtl/tq/mc.f
SYNTH_SDC=syn/fv_unit.sdc``), timed by OpenSTA at the slow corner before placement: worst setup
slack +423.3 ps at the 2 ns clock, on the write address and the write enable of the luma
response buffer (unbuffered 225 fF nets from their registers to the RAM macros); 88,074 cells
and 14,359 flip-flops, of them 2,050 in the response register. Timed in the assembled
multi-camera design (doc/known-issues.rst, timing), the path from rfc's response strobe into mc
has +1,653.0 ps. The unit tests ``fv_mc_multicam`` and ``fv_mc_sensor`` (dv/unit/mc, in ``make
test``), written from this page, doc/tq.rst and doc/interfaces.rst: md header streams of every
MB kind, partition type and direction mix with intra and I-frame MBs interleaved, belt and
CFETCH responders (SLVERR and DECERR bursts used as returned), md chroma reads, a tq consumer
with delayed releases, reset under traffic; every prediction word against the model's
``mc_partition``, lease releases, read rules, all 16 luma and 64 chroma fractions and all four
picture edges covered. With tq at 106 cycles, CFETCH latency 100 and belt latency 7 they measure
131.7 and 160.2 cycles per MB multi-camera, 143.4 and 193.1 sensor-node (P 16x16, B Bi with four
MVs). Not exercised: FV_MRSP_DROP responses and belt latency beyond 8. Not run: the layout flow,
coverage.

Decisions and open points
-------------------------

- mc observes md's header stream instead of adding an md to mc stream: md and tq keep their
  handoff, and mc sees each header one tq period early.
- Luma per quadrant (16 x 16 area per job) instead of per partition: one read plan and one
  datapath for every partition type; a 16x16 partition costs four jobs (52 streaming cycles)
  instead of one larger job.
- The reference model (dv/model, fvm_mc) and doc/algorithms-coding.rst agree: reference
  samples clamped to the MB-aligned coded picture, the standard's operand pairs, the bilinear
  formula with one rounding, the default Bi average. No disagreement was found.
- The intra-MB release is earlier than doc/interfaces.rst states (above).
- The chroma datapath starts an MB when all its beats are in; starting each region as its own
  beats arrive would hide more of the memory latency if a later budget needs it.
