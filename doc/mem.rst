Memory port (mem)
=================

This page is the microarchitecture of rtl/mem (modules ``fv_mem_*``, signal prefix ``mem``).
The contracts it implements are doc/interfaces.rst's (memory-port client interface; abort,
status and frame done; channel configuration to units), doc/registers.rst's (CH_QOS,
CH_REG_RATE, CH_REG_DEPTH, error capture) and doc/architecture.rst's (clock domains and
crossings, error handling by draining). Widths and encodings are those of
``rtl/include/fv_cfg_derived.vh``, ``fv_defs.vh`` and ``fv_if.vh``. Values are given as
"multi-camera / sensor-node" where they differ.

.. contents::
   :local:
   :depth: 1

Block diagram
-------------

::

                        core_clk domain                             |   axi_aclk domain
                                                                    |
   client AR --[skid]--+-- local (aborted) --> order queue --+      |
   (7 read ports)      |                                     |      |
                       +-- eligible --> fv_mem_rd_arb --[AR reg]--AF--[AR reg]--> AR
                       |     (rr, read slots, QoS)           |      |
   client R  <--[mux]--+-- return buffer <-- R router <---------AF---------------- R
                  ^          (RAM + prefetch)                |      |
                  +--- local zero beats (FV_MRSP_DROP) ------+      |
                                                                    |
   client AW --[skid]--> fv_mem_wr (rr, slot pools) ------[AW reg]--AF--[AW reg]--> AW
   client W  ----------> owner mux --------------------------[W reg]--AF--[W reg]--> W
   client B  <-- order queue <-- B router <--------------------------AF------------- B
                                                                    |
   fv_mem_regul (token bucket per channel) -> gates both arbiters   |
   fv_mem_err (error state per tag and channel) -> mem_sch_err      |

   skid, reg: fv_skid    AF: fv_fifo_async (Gray pointers)    rr: fv_arb_rr

Modules (one per file):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - fv_mem_port
     - unit top: one named port set per client of doc/interfaces.rst, packing by client
       number, parameter checks, fv_mem_core and fv_mem_xing
   * - fv_mem_xing
     - the five crossing FIFOs (fv_fifo_async) and fv_mem_axi
   * - fv_mem_core
     - core domain: per-client instances, R and B routing, arbiters, regulators, errors, idle
   * - fv_mem_rd_cli
     - read side of one client: request skid, abort decision, order and info queues, return
       buffer, delivery in request order, local zero bursts, read error events
   * - fv_mem_rbuf
     - return buffer: fv_ram_1r1w, prefetch FIFO, beat reservation count
   * - fv_mem_rd_arb
     - read round-robin, read slots (fv_credit), AxQOS lookup, AR register, regulator charge
   * - fv_mem_wr_cli
     - write side of one client: request skid, abort decision, response order queue
   * - fv_mem_wr
     - write round-robin, the three write-slot pools (fv_credit), data-phase owner, W and AW
       registers, regulator charge
   * - fv_mem_regul, fv_mem_bucket
     - token bucket per channel with its gain and capacity stages, read and write phase
   * - fv_mem_err
     - error state per frame tag (first error's record, held until the tag is free) and per
       channel for untagged requests, round-robin onto ``mem_sch_err``, merged-event count
   * - fv_mem_axi
     - AXI domain: AR, AW, W registers onto AXI4, R and B into their FIFOs, response recoding

The file list is ``rtl/mem/mem.f`` (with the common cells it uses).

Ports beyond the client interfaces
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 20 10 44

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - 1, 1
     - in
     - core clock and synchronized core reset
   * - ``axi_clk``, ``axi_rst_n``
     - 1, 1
     - in
     - AXI clock and synchronized AXI reset (both resets are asserted together)
   * - ``sch_abort``
     - FV_TAG_N
     - in
     - frame of tag t aborted (doc/interfaces.rst)
   * - ``sch_tag_vld``
     - FV_TAG_N
     - in
     - frame-parameter table entry t valid (``sch_ftab_vld``, doc/interfaces.rst): the tag
       belongs to a frame; the error state of tag t is released while it is 0 (error routing)
   * - ``sch_drain``
     - 1
     - in
     - CTRL.SOFT_RST pending (``sch_reg_soft_rst``, doc/sched_regs.rst): no new AXI request,
       write bursts in their data phase finish with WSTRB all zero (soft-reset drain)
   * - ``sch_reg_qos``, ``sch_reg_rate``, ``sch_reg_depth``, ``sch_reg_depth_wr``
     - NUM_CH x (4, 16, 24, 1)
     - in
     - CH_QOS.AXQOS, CH_REG_RATE.RATE, CH_REG_DEPTH.DEPTH, pulse on a CH_REG_DEPTH write
       (doc/sched.rst, register copies)
   * - ``mem_sch_err_valid/ready/data``
     - 1, 1, FV_MERR_W
     - out
     - bus-error reports (doc/interfaces.rst)
   * - ``mem_sch_err_merged``
     - 8
     - out
     - saturating count of error events merged into an error state already set (a later error
       of a frame that has one, an untagged error of a channel whose report is pending); no
       register maps it
   * - ``mem_idle``
     - 1
     - out
     - registered: no request queued, no burst in its data phase, every read and write slot
       returned, no response waiting; the soft-reset sequence of sch waits for it
   * - ``m_axi_*``
     - AXI4
     - 
     - AXI4 master, AXI domain

Core-domain pipeline
--------------------

Read requests. A client request enters its own fv_skid (``cli_ar_ready`` is that register's
free flag). In the cycle its oldest request is visible the client logic decides:

* ``TAGV`` = 1 and ``sch_abort[TAG]`` = 1: the request completes locally. It leaves the skid
  and enters the client's order queue as a local burst; no arbitration, slot or regulator is
  involved. Its LEN + 1 beats are zero with ``r_resp`` = FV_MRSP_DROP and ``r_last`` on the
  final beat, delivered after every earlier burst of the client.
* otherwise the request is offered to the read arbiter once the return buffer has room for
  LEN + 1 beats (reservation rule below), the order queue has room and the channel's token
  bucket allows it (regulators).

fv_mem_rd_arb presents the offers to fv_arb_rr while a read slot is free (fv_credit of
MAX_RD_OUT) and its AR register (fv_skid) has room. The grant issues the request at the same
edge: the return-buffer beats are reserved, a read slot is taken, the order queue and the info
queue (address, channel, tag of AXI bursts) are pushed, and the AR record {QoS, ID, LEN, ADDR}
with ID = client number and QoS = ``sch_reg_qos[CH]`` enters the AR register, then the AR
crossing FIFO. One read is issued per core cycle.

Read data. The core side of the R crossing FIFO is read every cycle (``rq_ready`` = 1): every
beat has a reserved word in the return buffer of its ID, so read data never waits and a client
that holds ``r_ready`` low delays only itself. The beat is written into the return buffer with
its response; after the first SLVERR or DECERR beat of a burst every later beat of the burst
carries that code, and the first error beat raises the client's read error event (address,
channel and tag from the info queue, whose head is the oldest AXI burst of that client not yet
complete). The last beat returns the read slot and pops the info queue.

Return buffer (fv_mem_rbuf). An fv_ram_1r1w of the buffer depth (words of data, response and
last) written in arrival order, read into a two-entry prefetch FIFO (fv_fifo_sync with output
register) whenever the FIFO plus the read in flight leave room; its output is the client's
``r_*`` for AXI bursts. The client output selects the local-burst generator or the return
buffer by the head of the order queue, so AXI and local bursts leave in request order.

Write requests. A client request enters its fv_skid; its oldest request is offered to
fv_mem_wr with a drop flag (``TAGV`` and ``sch_abort[TAG]``). fv_mem_wr arbitrates round-robin
while no burst is in its data phase; an AXI request also needs a slot of its pool, the channel's
bucket and room in the AW register; a local request needs only order-queue room. The granted
client owns the write data path for exactly LEN + 1 beats: ``w_ready`` is high only for the
owner (from registers: owner, burst kind, W register), the beats of an AXI burst go to the W
register and the W crossing FIFO, the beats of a local burst are consumed and dropped. WLAST
on AXI comes from the beat count (the checker asserts the client's ``w_last`` agrees). At the
last beat the burst is pushed into the client's response order queue with its pool, address,
channel and tag.

Write responses. A local burst at the head of the order queue answers FV_MRSP_DROP at once; an
AXI burst at the head answers with the next response of its ID from the B crossing FIFO, which
the B router takes only while that client's head is an AXI burst (a local response at the head
goes first, one per cycle). The response returns the burst's slot to its pool; SLVERR or DECERR
raises the client's write error event. ``b_valid`` is a registered event, one per request, in
request order.

AXI-domain pipeline
-------------------

fv_mem_axi puts one fv_skid between each of the AR, AW and W crossing FIFOs and its AXI channel,
so every AXI output is a flip-flop and the channels run at one transfer per AXI cycle.
ARBURST/AWBURST = INCR, ARSIZE/AWSIZE = log2 of the bus bytes (4 / 3), ARLEN/AWLEN = LEN (at
most 31), ARLOCK/AWLOCK = 0, ARCACHE/AWCACHE = parameter AXI_CACHE (0011: normal non-cacheable
bufferable), ARPROT/AWPROT = parameter AXI_PROT (010: unprivileged, non-secure, data),
ARQOS/AWQOS = the channel's CH_QOS.AXQOS taken when the request was issued. RREADY and BREADY
are the R and B FIFOs' registered not-full flags; RRESP and BRESP are recoded to FV_MRSP_*
(OKAY and EXOKAY as OKAY, SLVERR, DECERR). W may reach the interconnect before its AW; AXI4
allows it and the write order is the AW order, since one burst is in its data phase at a time.

Crossing FIFOs (fv_fifo_async, two synchronizer stages): AR, AW and B XREQ_DEPTH = 4 entries;
W and R XFIFO_DEPTH = 8 entries, which covers the pointer round trip at 500 / 400 MHz, so R and
W sustain one beat per AXI cycle.

Arbitration
-----------

Both arbiters are fv_arb_rr over the eleven client numbers (clients without the direction are
tied off): the client served last has the lowest priority, and a client that keeps its request
up is served after at most ten others. A request is offered only when everything it needs is
free, so a grant is always taken in its cycle and no request waits on another client's
resource. Write bursts are held: the write arbiter grants again only after the owner's last
beat, so W beats of different bursts never interleave. Reads are never held (AR is one
transfer).

Credits and slots
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Counter
     - Size
     - Taken / returned
   * - read slots (fv_credit)
     - MAX_RD_OUT = 32 / 4
     - taken at read issue, returned when the burst's last beat is read from the R FIFO
   * - shared write slots
     - MAX_WR_OUT - FV_WR_RSV_REC - FV_WR_RSV_BS = 8 / 2
     - DESC, COLW, DBSV always; RECW, STGW, BSW when their own pool is empty
   * - RECW write slots
     - FV_WR_RSV_REC = 4 / 1
     - RECW only, used first
   * - STGW and BSW write slots
     - FV_WR_RSV_BS = 4 / 1
     - STGW and BSW only, used first
   * - return-buffer beats, per read client
     - RBUF_SRC_BEATS, RBUF_FILL_BEATS, RBUF_CF_BEATS (SRC, FILL, CFETCH), RBUF_BEATS
       (others)
     - LEN + 1 reserved at issue, one returned per beat taken by the client

Write slots are taken at the grant of an AXI write and returned when its response is read
from the B FIFO, into the pool recorded in the order queue. The reserved pools guarantee that
reconstruction and bitstream writes always find a slot once their own earlier bursts have
completed, whatever the other clients hold: at most 8 / 2 writes of other clients are ever
outstanding. Slots are counted from issue in the core domain to the response in the core
domain, so the AXI interface never has more than MAX_RD_OUT reads or MAX_WR_OUT writes
outstanding (the counts include requests still in the crossing FIFOs).

The return-buffer rule makes cross-ID reordering harmless: every beat the interconnect returns
has its word reserved, the R FIFO is always drained, so a slow client or a burst of one ID
never blocks the data of another ID.

Buffer sizes
------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Buffer
     - Size (defaults)
   * - return buffer, SRC and FILL
     - 64 beats each (1 KB at 128 bits; 512 B at 64 bits)
   * - return buffer, CFETCH
     - RBUF_CF_BEATS: 128 beats at multi-camera, 32 at sensor-node
   * - return buffer, DESC, COLR, DBSV, STGR
     - 32 beats each (one burst of the maximum length, the minimum doc/interfaces.rst allows)
   * - order queues (read and write, per client), info queue (read)
     - ORD_DEPTH + 1 entries (output register): 17 / 5 bursts in flight per client and
       direction (ORD_DEPTH = 16 / 4)
   * - request skid buffers
     - two entries per client and direction
   * - crossing FIFOs
     - AR, AW, B 4 entries; W, R 8 entries

Multi-camera return buffers total 2 x 64 + 128 + 4 x 32 = 384 beats of 131 bits (50,304
bits, in fv_ram_1r1w macros); the sensor-node instance passes RBUF_SRC_BEATS = RBUF_FILL_BEATS
= RBUF_CF_BEATS = 32 (224 beats of 67 bits). CFETCH serves two users whose reads overlap:
mc's chroma fetch of MB n (one 9 x 9 region per list with one MV: at most 18 beats per list)
and md's skip and direct reads of MB n + 1, issued at that MB's context response while md
still works on MB n (at most 18 beats per request, one request per list and distinct MV,
doc/md.rst). For a bi-predicted MB followed by a B MB with direct motion in both lists that is
2 x 18 + 2 x 18 = 72 beats in flight at once; 128 beats hold them and mc's worst MB (80 beats),
so at a 100-cycle AXI read latency neither user waits for room behind the other. At
sensor-node (64-bit beats, four reads outstanding) CFETCH keeps 32 beats. Throughput per client is bounded by its buffer: FILL with 64 beats keeps
four 256-byte tiles in flight, 1 KB per read round trip, about 7.9 bytes per core cycle at a
100-cycle AXI read latency (about 130 core cycles with the crossings), above the 4.3 bytes per
cycle that 1,024 bytes per MB at 240 cycles per MB need.

Regulators
----------

One fv_mem_bucket per channel, in units of 1/256 byte, holds each channel at most 5% above its
byte budget (``CH_REG_RATE`` / 256 x 10,000 bytes) over every 10,000 core cycles, for every
setting the register map accepts, and gives a channel that always has requests waiting the gain
g below per core cycle: within 5% below the budget from r = 150 / 80, g / r of it below
(doc/registers.rst, regulators; doc/known-issues.rst). Rate 0 disables the bucket (no gate,
no charge); requests of aborted frames that complete locally are not AXI requests and are
neither gated nor charged.

Symbols: r = ``sch_reg_rate`` (0, or ``FV_REG_RATE_MIN`` = 32 to 65,535; the register map refuses
1 to 31), D = ``sch_reg_depth``, L = the largest burst, 32 beats (512 / 256 bytes), B0 = two beats
(32 / 16 bytes), W = 10,000 cycles, S = 32 cycles of skew margin (below). All divisions are
shifts of constants; the port evaluates no divide.

* Gain per core cycle: g = r - max(0, K - floor(3r / 64)) with K = ceil(256 L / (W - 1 + S)) =
  14 / 7. The gain equals the rate from r = 299 / 150 up; below, the port keeps up to K / 256
  byte per cycle back (at r = 176 in multi-camera, 170 of 176; at r = 32, 19 / 26). g / r is at
  least 0.95 from r = 150 / 80 and is 59.4% / 81.3% at r = 32 and 82.8% / 93.8% at r = 64: the
  upper bound below needs the margin because a burst of L bytes is a large part of a low
  budget (41% / 20% at r = 32).
* Capacity: C = min(D, max(B0, floor(7r / 4) - L)) bytes. ``CH_REG_DEPTH`` above this bound is
  held at it.
* Rule: each core cycle the bucket gains g and is clamped at C; each AXI request of the
  channel, read or write, takes (LEN + 1) x beat bytes. A request is offered only while the
  channel's bucket is not negative and no charge of the channel is still on its way in, and a
  regulated channel offers reads and writes in alternate core cycles (one phase register for
  the port), so the read and write arbiters never issue for the same regulated channel in one
  cycle. A request larger than the bucket goes out; its debt (at most
  L) is paid back before the next request of the channel.
* Settings: r and D pass through three register stages (3r and 7r; g and max(B0, 7r / 4 - L);
  C). A write of ``CH_REG_DEPTH`` (``sch_reg_depth_wr``) or a change of ``sch_reg_rate`` sets
  the bucket to the new capacity four edges later, when the stages hold the new values; the
  channel's gate is closed until then.

Bound. Let requests t_1 < ... < t_n of one channel be issued in cycles spanning at most
W - 1 + S cycles. Each is issued with the bucket at least 0 after every earlier charge, the
bucket never exceeds C before t_1 and gains at most g (t_n - t_1) / 256 bytes up to t_n, and
the last request takes at most L, so their bytes are at most C + L + g (W - 1 + S) / 256. This
is at most 1.05 x r W / 256 (the budget plus 5%) in each case:

* g = r and C > B0: C + L <= 7r / 4, and 7r / 4 + 10,031 r / 256 = 40.93 r, below
  1.05 x 10,000 r / 256 = 41.02 r;
* g = r and C <= B0: g = r needs floor(3r / 64) >= K, so r >= 299 / 150, and
  B0 + L + 39.18 r <= 41.02 r holds from r >= 297 / 149;
* g < r (C <= B0 there, since 7r / 4 - L <= B0 below r = 311 / 156 and g < r only below
  299 / 150): g <= r - K + 3r / 64, so the bytes are at most
  B0 + L + 41.011 r - 39.18 K, and 39.18 K >= B0 + L (544 / 272 bytes) holds for K = 14 / 7.

Over all accepted rates and depths the largest bound is 104.97% of the budget (r = 299 in
multi-camera, checked exhaustively over every rate). At the test settings (D = 64):

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 24 24

   * - Configuration
     - r
     - g
     - C
     - bound, bytes
     - budget, bytes (bound)
   * - multi-camera
     - 176
     - 170
     - 32
     - 32 + 512 + 6,661.2
     - 6,875 (104.80%)
   * - multi-camera
     - 224
     - 220
     - 32
     - 32 + 512 + 8,620.4
     - 8,750 (104.74%)
   * - multi-camera
     - 288
     - 287
     - 32
     - 32 + 512 + 11,245.7
     - 11,250 (104.80%)
   * - multi-camera
     - 352
     - 352
     - 64
     - 64 + 512 + 13,792.6
     - 13,750 (104.50%)
   * - sensor-node
     - 176
     - 176
     - 52
     - 52 + 256 + 6,896.3
     - 6,875 (104.79%)
   * - sensor-node
     - 224
     - 224
     - 64
     - 64 + 256 + 8,777.1
     - 8,750 (103.97%)

The bound holds at the issue edge. S covers the variation of the delay from issue to the AXI
address transfer while AWREADY and ARREADY are high: the AR (AW) register, the 4-entry crossing
FIFO and the AXI register queue at most 8 requests of all channels, drained at one per AXI
cycle (10 core cycles), beside one AXI cycle of synchronizer phase; so the bound holds for the
bytes counted at the AXI address transfers too. An interconnect that holds AWREADY or ARREADY
low can release up to those 8 queued requests together, which no regulator in the port can
shape. A window in which software writes ``CH_REG_RATE`` or ``CH_REG_DEPTH`` may also hold the
capacity once more (the refill).

Pipeline: the arbiters register the issued request's channel and length at the issue edge t;
edge t + 1 forms the increment g - charge (one subtraction); edge t + 2 adds the increment to
the bucket. The bucket keeps beside itself the headroom C - bucket, so the clamp is decided by
the sign of headroom - increment, computed in parallel with bucket + increment: one adder and a
multiplexer per stage. The channel's gate is closed while a charge is in either stage, so every
request sees all earlier charges: a regulated channel issues at most one request per three core
cycles (a read and the next read at least four apart); unregulated channels are not held.
Bucket width: 24 + 8 + 2 = 34 bits (signed), increment 20 bits.

Error routing
-------------

* Read: the first SLVERR or DECERR beat of a burst marks the rest of the burst with that code
  (every beat reaches the client, the burst completes), and raises the client's read error
  event with the burst's start address, channel, tag and TAGV.
* Write: an SLVERR or DECERR response is passed to the client on ``b_resp`` and raises the
  client's write error event.
* fv_mem_err keeps the error state per frame tag, for the events with TAGV = 1: a bit ERR[t]
  and the record of the tag's first error event (client, channel, direction, response,
  address). An event of tag t sets ERR[t] and is recorded when ERR[t] is 0; it is merged (only
  counted in ``mem_sch_err_merged``) when ERR[t] is already 1, since the report of the first
  error aborts the whole frame. Events of several clients in one cycle are taken in client
  order: for each tag the lowest client number's event is recorded (a client's read event
  before its write event) and the others of that tag are merged. The report of tag t is
  pending from the edge that sets ERR[t] until ``mem_sch_err`` takes it; ERR[t] stays 1
  afterwards, so a frame makes exactly one report, whatever the number of its errors and
  clients. ERR[t] is cleared at the first edge where the report has been taken and
  ``sch_tag_vld[t]`` is 0 (the frame's tag is free: the frame has retired, so none of its
  requests is left in the port); an event in that cycle sets it again and is recorded.
* Untagged events (TAGV = 0: the DESC client's descriptor reads and status writes) have an
  error state per channel: a report pending bit and the record of the event that set it. An
  untagged event of a channel whose untagged report is pending is merged; once that report
  has been taken, the next untagged event of the channel makes a new report. One untagged
  event of each channel is taken per cycle in client order, the others of that cycle merged.
* Pending reports (FV_TAG_N tag reports and NUM_CH channel reports) leave round-robin through
  a registered stream with FV_MERR fields CLI, CH, TAG, TAGV, WR, RESP, ADDR. No event is lost:
  every error belongs to a report made or pending, and each frame with an error is aborted.
  For TAGV = 1 sch aborts the frame and sets ``sch_abort`` for its tags; for the DESC client
  (TAGV = 0) a failing descriptor read completes that descriptor with FV_ST_BUS_ERR and a
  failing status write is only captured in CH_ERR_* (doc/sched.rst).
* Drain: from the cycle ``sch_abort[TAG]`` is seen, the oldest request of a client that belongs
  to that tag is completed locally instead of issued: reads as zero beats with FV_MRSP_DROP,
  writes by consuming their LEN + 1 beats and answering FV_MRSP_DROP after the last one, both in
  request order with the client's AXI bursts. Requests already issued complete normally. No
  queue is flushed; requests of other tags and channels are not affected.

Soft-reset drain
----------------

While ``sch_drain`` is 1 (CTRL.SOFT_RST pending, doc/registers.rst, soft reset) the port
issues no new AXI request and completes every AXI transaction already issued:

* every request at the head of a client's skid buffer, of any tag and with TAGV 0 or 1,
  completes locally as an aborted frame's request does (reads: LEN + 1 zero beats with
  FV_MRSP_DROP; writes: the LEN + 1 beats consumed, FV_MRSP_DROP after the last), in request
  order with the client's earlier bursts; no arbitration, slot or regulator is involved;
* a write burst granted before the drain (its AW issued or in the AW register) keeps its data
  phase: the client's remaining beats are taken as usual and every beat that enters the W
  register while ``sch_drain`` is 1 carries WSTRB all zero, so the burst completes on AXI with
  its full beat count and WLAST and writes no byte; beats already in the W register or the W
  crossing FIFO at the drain's first edge leave as they are;
* read bursts already issued complete: their beats are taken from R as always and delivered to
  the clients; write responses of issued bursts are taken from B and delivered.

Requests granted at the edge where ``sch_drain`` rises are issued. ``mem_idle`` rises once
every issued burst has its last R beat or its B response and no request is queued; the
soft-reset sequencer of sch then resets the core and AXI domains (doc/sched_regs.rst).

Latency
-------

Cycle counts on an idle port, from the registers on each path (edges of the clock named):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Latency
   * - client AR (or AW) transfer to the crossing FIFO write
     - 2 core edges (request skid, AR/AW register)
   * - crossing FIFO write to ARVALID (AWVALID)
     - 2 to 3 AXI edges (pointer synchronizer, empty flag) plus 1 AXI edge (AXI register)
   * - client W beat transfer to WVALID
     - 1 core edge (W register), then as above
   * - first W beat after the AW transfer
     - ``w_ready`` from the cycle after the grant: the first beat can transfer 2 core edges
       after the AW transfer
   * - R transfer on AXI to client ``r_valid``
     - 2 to 3 core edges (crossing) until the beat is visible, then 3 core edges (return-buffer
       write, RAM read, prefetch register)
   * - B transfer on AXI to client ``b_valid``
     - 2 to 3 core edges (crossing), then 1 (registered event)
   * - read of an aborted frame: AR transfer to first ``r_valid``
     - 2 core edges when no earlier burst of the client is pending
   * - error beat or response to ``mem_sch_err_valid``
     - 2 core edges (pending report, output register) when the stream is free
   * - issue to the channel's bucket updated
     - 2 core edges

Without contention a read costs about 2 + 1 core cycles and 3 to 4 AXI cycles from the client
to ARVALID (about 16 ns) and 5 to 6 core cycles from RVALID back to the client (10 to 12 ns),
beside the interconnect's latency. Throughput: one AR and one AW per core cycle; R and W one
beat per AXI cycle; the write data path idles one core cycle between bursts (the grant), so
bursts of four beats or more keep W at the AXI rate, and single-beat writes (COLW records,
descriptor status) reach half the core rate.

Rules the port relies on
------------------------

* Clients keep bursts inside a 4 KB block and beat-aligned (doc/interfaces.rst puts the
  guarantee on the client); the port does not split bursts. The bound checker asserts it at
  every client port and on AR and AW.
* A client sends exactly LEN + 1 write beats with ``w_last`` on the last; the port ends the
  burst by its own count, so a wrong ``w_last`` cannot corrupt the AXI protocol (the checker
  flags it).
* The CLI field of a request is not read: the port's client number is the AXI ID (the checker
  asserts CLI equals it).
* The command processor holds ``sch_tag_vld[t]`` until the frame of tag t has retired, after
  every response of its requests (its error state is released only then), and raises
  ``sch_drain`` only as the soft reset's first step.

Checkers
--------

dv/assert/mem holds the bound SVA (``fv_mem_bind.sv``; the common cells' checkers are bound by
dv/assert/common/fv_common_bind.sv):

* ``fv_mem_chk`` on fv_mem_port: payload held until ready on every client AR, AW, W and R port
  and on AR, AW, W of AXI and on ``mem_sch_err``; CLI equal to the client number; beat-aligned
  bursts inside 4 KB at the clients and on AXI; exactly LEN + 1 read beats per burst in request
  order; ``w_last`` on beat LEN; no ``b_valid`` without an accepted request; per write client
  at most ORD_DEPTH + 1 bursts past their last beat without a response (the response order
  queue, local bursts of aborted frames included) and ORD_DEPTH + 3 requests without a response
  (two more in the request skid buffer); at most MAX_RD_OUT reads and MAX_WR_OUT writes
  outstanding on AXI; RLAST after ARLEN + 1 beats per ID; INCR of
  the bus size; one-hot grants and data-phase owner; each write-slot pool within its size and a
  reserved slot only for its clients; while ``sch_drain`` is 1 no read or AXI write is granted
  and every beat entering the W register has WSTRB zero.
* ``fv_mem_rbuf_chk``: free count within 0..depth, a reservation never above it, beats held
  plus beats reserved within the depth (no overflow), prefetch room for every RAM read.
* ``fv_mem_rd_cli_chk``: offers only for buffer-covered, non-aborted requests; grant and local
  completion exclusive; info queue never fuller than the order queue; read data only for an
  outstanding burst; local beats zero with FV_MRSP_DROP.
* ``fv_mem_bucket_chk``: gain and capacity equal to the formulas above (recomputed from the
  register values), bucket at most the capacity and at least -L, headroom equal to capacity
  minus bucket, gate open only for a non-negative bucket with no charge in flight, never for
  both directions of a regulated channel, a charge at most one burst; and, from the charges
  themselves, at most 1.05 x r x 10,000 / 256 bytes in every 10,032 consecutive cycles (10,000
  plus the skew margin) while the setting is unchanged and r is one the register map accepts.

Payload-hold checks inside generate loops compare with registered copies rather than $stable,
because Verilator 5.052 evaluates $stable and $past wrongly inside a generate loop of more than
one iteration.

What was run
------------

* ``verilator --lint-only -Wall`` and ``slang`` with lint/slang.flags (``-Weverything``) on
  fv_mem_port for both configurations' parameters (128-bit, 8 channels, 32/16 outstanding;
  64-bit, 2 channels, 4/4): clean, no waiver beyond the include-scheme UNUSEDPARAM one.
* Yosys ``read_slang``, ``hierarchy -check``, ``proc``, no latch cell, ``check -assert``: clean
  for both.
* A smoke simulation outside the project (Verilator, random initial state, assertions bound):
  writes from all six write clients, reads from all seven read clients with a random-latency,
  cross-ID-reordering, back-pressuring AXI memory, SLVERR and DECERR regions, aborted-frame
  reads and writes, and one regulator measurement, for both bus widths.
* The unit testbench (dv/unit/mem; tests ``fv_mem_128``, ``fv_mem_64`` and their error,
  clock-ratio and checker-break variants in dv/tests.list), written from this specification,
  passes for both configurations: data of every read and write, outstanding limits, reserved
  write slots, return-buffer bound, 4 KB rule, AxQOS, error routing and reports on every client,
  one report per error frame with errors of several clients and two frames while a report is
  pending (the rest merged, exactly the error frames aborted), drained aborted frames, the
  soft-reset drain (no AXI request after it, a burst in its data phase ended with WSTRB-zero
  beats, every later request completed locally), regulators within 1.4% over 10,000 cycles,
  and R and W at 1.0000 beats per AXI cycle at 500 / 400 MHz (``make test``). A copy of the
  design whose tag error state is released with its report (several reports per frame) fails
  ``fv_mem_128_err`` on the bench's one-report rule.
* The regulators at the top level (``make test``): ``fv_venc_enc_regwin_multicam`` and
  ``fv_venc_enc_regwin_sensor`` (always-ready AXI memory, noisy 48x48 IDR and P frames,
  CH_REG_DEPTH 64, bytes counted at the AR and AW transfers) held their fullest 10,000-cycle
  windows at 104.26%, 103.31%, 97.99% and 87.85% of the budgets (CH_REG_RATE 176, 224, 288,
  352) and at 103.68% and 102.86% (176, 224), every stream bit-exact with the model;
  ``fv_venc_enc_regul_multicam`` at 100.31% to 101.83%. ``fv_mem_bucket_chk`` (gain,
  capacity, one direction per cycle, the window bound) was on in every one of these runs; in
  the regul phase of ``fv_mem_128``, a copy of the design whose capacity is the plain
  CH_REG_DEPTH fails its window check (21,056 bytes in 10,032 cycles at RATE 512), and a copy
  whose writes ignore the phase fails its one-direction check.
