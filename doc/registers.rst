=========
Registers
=========

The encoder is programmed through one APB4 slave port (``PCLK`` domain): 32-bit data, byte
addresses on ``PADDR`` (16 bits at the top level), with ``PREADY`` wait states, ``PSLVERR`` and
``PSTRB``. ``PPROT`` is accepted and ignored.

The register description ``sw/regs/fv_venc_regs.csv`` is the single source of the map. The
command ``python3 sw/regs/gen_regs.py`` writes from it the C header ``sw/fv_venc_regs.h``, the
Verilog localparams ``rtl/include/fv_regs.vh`` and the tables of this page
(``doc/registers_table.rst``); ``python3 sw/regs/gen_regs.py --check`` fails when one of them is
stale. The driver ``sw/fv_venc_drv.c`` uses the header only.

Layout
======

- Global block: offsets 0x000 to 0x0FF.
- Channel n (0 to NUM_CH - 1): offsets 0x100 + n * 0x100 to 0x1FF + n * 0x100, the same layout
  in every channel. Multi-camera maps 0x100 to 0x8FF; sensor-node 0x100 to 0x2FF.
- Every other address of the 64 KB ``PADDR`` space is unmapped.

Access types
============

RO
    Read only. A write to a register whose fields are all RO gives ``PSLVERR``; RO fields of a
    register with writable fields ignore the written value.
RW
    Read and write.
W1C
    Reads the status; writing 1 clears the bit, writing 0 leaves it.
W1S
    Writing 1 starts a command and sets the bit; hardware clears it when the command has
    completed; writing 0 has no effect. Used for ``CTRL.SOFT_RST`` and ``CH_ABORT.ABORT``.
WO
    Writing 1 acts; reads return 0. Used for the interrupt test register ``CH_INT_SET``.

Reserved bits (bits of a register not covered by a field) read zero and ignore writes. The low
address bits of the aligned base registers read zero.

Access rules
============

Clock domains and wait states
-----------------------------

The register file sits in the APB domain; the core reads the values it uses from its own
domain. Every register has one of three domains (column Domain of the summary):

apb
    Held in the APB domain only (identification, configuration, interrupt status, enable and
    summary). Reads and writes complete without a wait state (``PREADY`` high in the access
    phase).
shadow
    Held in the APB domain and copied to the core domain on every write through the common
    request/acknowledge synchronizer (``fv_sync_handshake``). Reads complete without a wait
    state. A write holds ``PREADY`` low until the core domain has acknowledged it, so the next
    access (a doorbell in particular) sees every earlier write applied, and the core's checks
    (locked register, legal values) decide ``PSLVERR``.
core
    Held in the core domain (status, pointers, counters, timer, error capture). Reads and writes
    cross through the same synchronizer and hold ``PREADY`` low until the core answers.

A crossing access takes a synchronization into the core domain, the core's service and a
synchronization back. From the edge that ends the setup phase, the response leaves the core
within ``WAIT_CORE_CYCLES`` = 8 core periods (up to one period to the first core edge, one of
sampling uncertainty, two synchronizer stages, the capture, three cycles of service and the
response toggle); the response then takes at most ``WAIT_PCLK_CYCLES`` = 3 ``PCLK`` cycles
beyond the first ``PCLK`` edge after it (one of sampling uncertainty, the second synchronizer
stage and the capture). So an access completes within
``WAIT_PCLK_CYCLES`` + ceil(``WAIT_CORE_CYCLES`` x core period / ``PCLK`` period) wait states
at any allowed ratio (a core clock at least as fast as ``PCLK``, doc/integration.rst): 5 at the
stated clocks (core 500 MHz, APB 100 MHz), ``MAX_WAIT_STATES`` = 8 while the core clock runs at
least 1.6 times as fast as ``PCLK``, 11 with the core clock equal to ``PCLK``. Software must
not assume a fixed number of wait states. Only one access is in flight
at a time, as APB4 requires.

``PSLVERR``
-----------

An access completes with ``PSLVERR`` high, changes nothing and (for a read) returns zero when:

1. the address is unmapped: a gap, a channel at or above ``CFG0.NUM_CH``, an address at or
   above 0x1000, or ``PADDR[1:0]`` not zero;
2. it writes a register whose fields are all RO;
3. it writes a register marked lock (the setup registers: class, descriptor ring, staging, save
   area, bitstream ring base and size) while ``CH_CTRL.EN`` is 1 or ``CH_STATUS.BUSY`` is 1;
4. it writes a field with a legal range (column Range of the description) outside that range,
   or ``CH_RC_QP`` with ``QP_MIN`` above ``QP_MAX``, or ``CH_DESC_HEAD`` at or above
   ``CH_DESC_SIZE``, or ``CH_BS_RD_PTR`` at or above ``CH_BS_SIZE``, or
   ``CH_STREAM.LEVEL_IDC`` outside its configuration's legal range: 21 to 52 in multi-camera,
   11 to 52 in sensor-node (the lowest level whose vertical motion-vector range holds every
   vector the belt allows, doc/belt.rst, level constraint; ``FV_BELT_LEVEL_MIN``), or
   ``CH_REG_RATE.RATE`` from 1 to ``REG_RATE_MIN`` - 1 (regulators, below);
5. it writes a register marked full (``CTRL``, ``CH_CTRL``, ``CH_ABORT``, ``CH_DESC_HEAD``,
   ``CH_BS_RD_PTR``: registers whose write starts an action) with ``PSTRB`` other than 1111;
6. it sets ``CH_CTRL.EN`` while the channel setup is invalid: ``CH_DESC_SIZE`` below 2,
   ``CH_STG_SLOT_CNT`` below 4 or above 16, ``CH_STG_SLOT_SIZE`` or ``CH_BS_SIZE`` zero;
7. it accesses a shadow or core register other than ``CTRL`` while ``CTRL.SOFT_RST`` reads 1;
8. it writes ``CH_CTRL`` with ``EN`` = 1 while ``CH_CTRL.EN`` reads 0 and ``CH_STATUS.BUSY`` reads
   1: setting EN resets the channel's context (below), which the frame still in flight (after
   ``CH_CTRL.EN`` was cleared or ``CH_ABORT`` written) uses until its status is written back.
   Software sets EN again once BUSY reads 0. A ``CH_CTRL`` write with EN = 1 while EN reads 1
   changes nothing and completes without error.

Byte strobes
------------

``PSTRB`` is honored on every write. A byte lane whose strobe is 0 keeps its value: a multi-byte
field written with some of its strobes low takes the merged value (new bytes in the enabled
lanes, old bytes in the others), and that merged value is the one checked against the field's
legal range. W1C, W1S and WO bits in a disabled lane are taken as 0. A write with ``PSTRB``
0000 changes nothing and completes without error, except on full registers (rule 5 above).
Software that needs a multi-byte field to change atomically writes it with all its strobes set.

When values take effect
-----------------------

- Setup registers (lock): while the channel is disabled and idle; they are read when
  ``CH_CTRL.EN`` is set.
- ``CH_CTRL.EN``: setting it (0 to 1) resets the channel's context: ``CH_STATUS.NEED_IDR`` to 1,
  frame_num to 0, the staging slot counters and ``CH_DL_MISS``. The write is refused while
  ``CH_STATUS.BUSY`` is 1 (``PSLVERR`` rule 8), so it never changes a frame in flight.
  Clearing it stops further descriptor fetches; a frame in flight finishes.
- ``CH_STREAM.LEVEL_IDC`` and ``CHROMA_QP_OFS``: sampled at the dispatch of every frame that
  writes SPS and PPS (every IDR frame and every frame whose descriptor asks for them), so the
  stream never carries a PPS that disagrees with its slices. ``SLICE_H``: sampled at every
  frame dispatch; it is the slice height of a frame whose descriptor has ``CTRL.SLICE_H`` = 3
  (doc/formats.rst, CTRL word; codes 0 to 2 in the descriptor override it).
- ``CTRL.FME_EN``: sampled at every frame's first MB dispatch and held for the frame
  (doc/algorithms-me.rst, fractional-search enable); software normally leaves it at 1, and
  writes of ``CTRL`` keep it as read.
- Rate control (``CH_RC_*``): sampled at every frame dispatch; the rate state carried from frame
  to frame lives in the context RAM.
- ``CH_WRR_WEIGHT``, ``CH_DL_POLICY``: at the next scheduling decision. ``CH_QOS``: on the
  channel's next AXI request. ``CH_REG_RATE`` and ``CH_REG_DEPTH``: within four core cycles of
  the write reaching the core; a write of ``CH_REG_DEPTH``, or one that changes
  ``CH_REG_RATE``, refills the bucket then.
- ``TIMER_PRESCALE``: a write restarts the prescaler count.

Interrupts
==========

The block has one interrupt output, ``irq``: a level, active high, driven from a register in the
APB domain:

``irq = CTRL.IRQ_EN and (IRQ_SUMMARY.PEND != 0)``

Each channel has six causes. ``CH_INT_STATUS`` holds them (W1C), ``CH_INT_ENABLE`` enables each
one, ``CH_INT_SET`` sets them for software tests. ``IRQ_SUMMARY.PEND`` bit n is the OR of
channel n's enabled pending causes, ``IRQ_SUMMARY.RAW`` bit n the OR of its pending causes.

=============  ===============================================================================
Cause          Raised when
=============  ===============================================================================
SLICE_DONE     the last byte of a slice's NAL unit has its write response and
               ``CH_BS_WR_PTR`` has moved past it
FRAME_DONE     a frame has completed with status OK or SKIPPED_LATE (descriptor status written,
               ``CH_DESC_TAIL`` advanced)
FRAME_ERR      a frame has ended with an error status other than ABORTED and all its MBs and
               memory transactions have drained
ABORT_DONE     a ``CH_ABORT`` request has completed: nothing of the channel is in flight
RING_STALL     the channel's packing starts waiting for bitstream ring space
DESC_EMPTY     the channel has completed its last pending descriptor (TAIL reached HEAD)
=============  ===============================================================================

Events are produced in the core domain and carried to the APB domain as records (channel,
causes) through the common handshake synchronizer; a status bit is set a few ``PCLK`` cycles
after its event. The core publishes the state an event reports (write pointer, tail, status,
error capture) before it sends the event, so a read after the status bit is seen returns the
new state.

Service: read ``IRQ_SUMMARY``; for each channel with a ``PEND`` bit, read ``CH_INT_STATUS`` and
``CH_INT_ENABLE``, write the enabled set bits back to ``CH_INT_STATUS`` (clearing exactly what
was read, so a cause raised meanwhile stays pending), then act on them. ``irq`` falls in the
cycle after the last enabled cause is cleared.

Descriptor ring and doorbell
============================

Each channel's descriptor ring holds ``CH_DESC_SIZE`` descriptors (layout and size in
doc/formats.rst: 128 bytes each) at ``CH_DESC_BASE``, which is 128-byte aligned (address bits 6:0
read zero). ``CH_DESC_HEAD`` is written by software, ``CH_DESC_TAIL``
by hardware. Entries from TAIL to HEAD - 1 (modulo the size) belong to the hardware; the others
to software. The ring is empty when HEAD equals TAIL and full when HEAD + 1 equals TAIL modulo
the size (one entry stays unused). Writing ``CH_DESC_SIZE`` clears both pointers.

Doorbell sequence:

1. Read ``CH_DESC_TAIL``; free entries are (TAIL - HEAD - 1) modulo the size.
2. Write the descriptors into the entries from HEAD on (coding order, one per frame).
3. Make the memory writes visible to the encoder (write barrier or cache clean).
4. Write the new HEAD to ``CH_DESC_HEAD`` (all strobes). The write completes after the core has
   taken it; if the channel and ``CTRL.EN`` are enabled, the scheduler fetches the new
   descriptors.

Hardware advances ``CH_DESC_TAIL`` past a descriptor when its frame has ended (any status) and
its status has been written back; ``CH_STATUS.LAST_STATUS`` and ``LAST_DESC`` report it too.
``CH_STATUS.BUSY`` rises when a frame starts and falls in the same core cycle as
``CH_DESC_TAIL`` advances past the frame's descriptor, never before; it is also 1 while the
status of a descriptor that completes without starting a frame (a failing descriptor) is
written back. So a read of ``CH_STATUS`` with BUSY = 0 followed by a read of
``CH_DESC_TAIL`` returns a TAIL past every frame that BUSY reported before.
While the channel is disabled and idle, software may rewrite the entries from TAIL to HEAD - 1
and may write HEAD back to TAIL to drop them.

Abort sequence
==============

1. Write 1 to ``CH_ABORT.ABORT`` (all strobes). The scheduler clears ``CH_CTRL.EN``, stops
   dispatching the channel's MBs at the end of the current group and marks its frames in
   flight aborted. Their MBs already in
   the pipeline run to its end; the memory port drops their writes and the packer discards their
   rows; reads not yet issued complete locally with an error flag. A preempted frame of the
   channel is dropped at once.
2. Wait for ``ABORT_DONE`` (interrupt, or poll ``CH_ABORT.ABORT`` until it reads 0). Each
   aborted frame's descriptor has status ABORTED and TAIL has moved past it. Slices published
   before the abort stay in the bitstream ring; nothing of a slice that was not complete is
   published.
3. ``CH_STATUS.NEED_IDR`` is 1: the next frame of the channel must be an IDR frame. A non-IDR
   frame dispatched while NEED_IDR is set ends with status NEED_IDR without coding anything.
   The same holds after a frame error.
4. Rewrite or drop the pending descriptors (HEAD := TAIL), push an IDR descriptor, set
   ``CH_CTRL.EN`` and ring the doorbell.

Writing ``CH_ABORT`` while nothing of the channel is in flight clears ``CH_CTRL.EN`` and raises
``ABORT_DONE`` after the crossing. NEED_IDR is unchanged; setting CH_CTRL.EN sets it. Other
channels run on untouched throughout.

The abort also ends a slice of the channel that waits for bitstream ring space inside the packer
(a slice larger than its ring, doc/formats.rst, bitstream ring): the slice is dropped, the
run's remaining rows are discarded and its run end is reported, so the abort completes and the
other channels' packing, held behind that slice, resumes. Bound: when such a slice waits at
the ``CH_ABORT`` write and every MB of the aborted run has already left the MB pipeline (vlc,
dbf and nbr are done with it, so every row record of the run is in the packer), the
``ABORT_DONE`` cause reaches the register file, which clears ``CH_ABORT.ABORT`` in that
``PCLK`` cycle and sets ``CH_INT_STATUS.ABORT_DONE``, at most

    T_AD = 400 + ceil(L / B) + 4 P + 16 R + 8 Q + 2 M

core cycles after the first ``PCLK`` edge of the write's setup phase, where

- L: bytes of the waiting slice's NAL units, SPS and PPS included, with start codes and
  emulation prevention bytes (the LEN its slice-table record would have), B: bytes per memory
  beat (16 multi-camera, 8 sensor-node);
- P: I_PCM MBs of the slice, R: its MB rows, Q: rows of the aborted run after the slice;
- M: the longest round trip of one memory-port request in that time, in core cycles, from the
  client's request to its last read beat or its write response (one staging read of the
  slice's rows issued before the abort, and the descriptor status write).

doc/ec.rst (NAL packer, abort) derives the terms. For a one-row slice of three I_PCM MBs on a
48x32 frame (L at most 1,300 bytes, P = 3, R = 1, Q = 1) and M at most 100 core cycles (an
interconnect answering within 24 AXI cycles, without contention) T_AD is 718 core cycles
multi-camera and 799 sensor-node. When the run's MBs are still in the pipeline at
the write (the group's drain, doc/sched.rst, run end), the same bound holds from the arrival of
the run's last row record in the packer, plus the packing time of the slices of other channels
that the packer chooses before the aborted channel's remaining rows (round robin: at most one
per channel).

Bitstream ring consumption
==========================

The packer writes each channel's Annex B byte stream into its ring at ``CH_BS_BASE``,
``CH_BS_SIZE`` bytes long, wrapping to the base with no regard for NAL unit boundaries (a start
code or an emulation-prevention sequence may straddle the wrap). ``CH_BS_WR_PTR`` (hardware)
moves only at slice granularity: when the last write response of a slice has returned, and
before ``SLICE_DONE`` is raised. ``CH_BS_RD_PTR`` (software) is the offset of the next byte
software will read.

- Bytes available: (WR_PTR - RD_PTR) modulo the size.
- Free space: (RD_PTR - WR_PTR - 1) modulo the size; the ring never fills completely, so WR_PTR
  equal to RD_PTR means empty.
- Consumption: copy the available bytes (in two pieces when they wrap), then write the new
  ``CH_BS_RD_PTR`` (all strobes). The write completes after the core has taken it; a packer
  waiting for space resumes.
- When the ring is full the channel's packing stalls (``CH_STATUS.RING_STALL``, cause
  ``RING_STALL``); its CAVLC keeps writing row staging, so the channel still reaches its group
  boundary and can be preempted. Nothing is lost or overwritten. A slice larger than the ring
  stalls the packing of every channel until ``CH_ABORT`` of its channel (or soft reset) drops
  it (doc/formats.rst, bitstream ring).
- Writing ``CH_BS_SIZE`` (channel disabled and idle) clears both pointers.

Soft reset
==========

``CTRL.SOFT_RST`` stops frame starts and MB dispatch, marks every frame in flight ABORTED and
drains the AXI interface: from the write on, the memory port issues no new AXI request (every
request of any unit then completes inside the block without memory access, status writes of
descriptors included); a write burst whose address was already issued completes on AXI with
its full beat count and WSTRB all zero on every beat not yet passed to the AXI clock domain
(the write data of frames in flight is dropped, not corrupted); read bursts already issued
complete. Once the command processor and
the memory port are idle, the block resets the core and AXI domains. The APB register file keeps its values,
except that ``CTRL.EN`` and every ``CH_CTRL.EN`` are cleared and the core-domain registers return
to their reset values (pointers, status, counters, timer). The bit reads 1 until the reset is
complete. After it every channel has NEED_IDR set. Since every frame in flight is aborted, a
slice that waits for bitstream ring space is dropped as in the abort sequence, and the slice-table
record write of a slice being published completes without a write and drops that slice; the
command processor and the memory port therefore always become idle and the soft reset always
completes.

Deadlines, timer and regulators
===============================

``TIMER.TICK`` advances every ``TIMER_PRESCALE.DIV`` + 1 core cycles (1 us at reset). A
real-time descriptor carries an absolute deadline in ticks; deadlines are compared by the signed
32-bit difference, so they stay correct across the wrap when they lie within 2^31 ticks of the
timer. ``CH_DL_POLICY.LATE_SKIP`` chooses between coding a late frame (counted in
``CH_DL_MISS``) and skipping a late non-reference frame (counted there too, with FSTAT
SKIPPED_LATE).

The token-bucket regulator of a channel holds the channel's AXI requests (reads and writes, all
clients, each counted as burst length times beat bytes) at most 5% above its byte budget,
``CH_REG_RATE`` / 256 x 10,000 bytes, over every 10,000 core cycles, for every value the map
accepts. A channel that always has requests waiting moves g / 256 bytes per core cycle, with g =
``CH_REG_RATE`` - max(0, K - floor(3 ``CH_REG_RATE`` / 64)) and K = 14 / 7 (multi-camera /
sensor-node): the full rate from ``CH_REG_RATE`` 299 / 150, within 5% below the budget (g >= 0.95
``CH_REG_RATE``) from 150 / 80, and below those values g / ``CH_REG_RATE`` of it: 59.4% / 81.3% at
32 and 82.8% / 93.8% at 64. There the requirement's 5% below the budget is not met
(doc/known-issues.rst): a burst of the maximum length is 41% / 20% of the budget at 32, so a
regulator of whole bursts cannot hold every window both within 5% above and a sustained share within
5% below. ``CH_REG_RATE`` = 0 disables the regulator; other values below ``REG_RATE_MIN`` (32, 1/8
byte per core cycle) give ``PSLVERR`` (rule 4): there the budget of 10,000 cycles is too close to
one burst of the maximum length (512 bytes in multi-camera, 256 in sensor-node) for the bucket to
keep a useful gain. ``CH_REG_DEPTH`` takes any value; the port holds the bucket's capacity at most
at 7/4 x ``CH_REG_RATE`` bytes (what the rate gives in 448 core cycles) minus that burst, but not
below two beats unless ``CH_REG_DEPTH`` is smaller: the part of the 5% that a maximal burst leaves.
The bucket gains g / 256 bytes per core cycle (above). A request is issued only while the bucket is
not negative and takes its size from it; a request larger than the bucket can therefore always go
out, and its debt is paid back before the next request of the channel. A regulated channel issues
reads and writes in alternate core cycles. The exact rule and the arithmetic of the bound are in
doc/mem.rst (regulators). The bound holds at the AXI address transfers while the interconnect keeps
AWREADY and ARREADY high. A write of ``CH_REG_DEPTH``, or one that changes ``CH_REG_RATE``, refills
the bucket; a window that holds the refill may hold the capacity once more.

Error capture
=============

The memory port reports the first ``SLVERR`` or ``DECERR`` of each frame (every later error of
the frame, from any client, belongs to the same report and aborts nothing more) and every
error of the descriptor client (a descriptor read or status write; an error of a channel whose
previous descriptor-client report is still being passed on joins that report). On a report of
a channel while ``CH_ERR_INFO.VALID`` is 0, the core
records the burst's start address (``CH_ERR_ADDR_LO``/``HI``), its client (AXI ID: the client
numbers ``FV_CLI_*`` of ``rtl/include/fv_defs.vh``, listed in doc/interfaces.rst), its response
and direction, and sets ``VALID``. Further reports are not
recorded until software writes 1 to ``VALID``. The frame owning the burst ends with status
BUS_ERROR (``FRAME_ERR``); every frame with a bus error is aborted, whatever the number of
errors and clients at the same time, and no other frame is.

.. include:: registers_table.rst
