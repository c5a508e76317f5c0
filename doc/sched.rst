Channel scheduler and command processor (sched)
===============================================

This page is the microarchitecture of the command-processor half of rtl/sched (modules
``fv_sch_*`` other than the register file, the APB crossing and the interrupt logic). The
contracts it implements are those of doc/interfaces.rst; memory formats are doc/formats.rst's.

.. contents::
   :local:
   :depth: 1

Register file boundary
----------------------

The register file half of sched (``fv_sch_regs*``, ``fv_sch_apb*``, ``fv_sch_irq*``) holds the
APB4 slave, the APB-to-core crossing, the core-domain copies of the shadow registers and the
interrupt status, enable and summary. The command processor (``fv_sch_cmd`` and the modules
below it) holds every core-domain register of doc/registers.rst except the register copies:
the timer, the descriptor tails, the channel status, the bitstream write pointers, the error
capture and the counters. The two halves meet at the signals below, all in the core domain.
Per-channel signals are flattened vectors: channel n at ``[n * W +: W]`` for a field of W bits.

Register copies (register file to command processor). Registers in the register file's core
side; a level changes only when the crossing applies a write. A ``_wr`` signal is a one-cycle
pulse in the cycle the write is applied (the new value is visible from the same cycle).

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - Width
     - Meaning
   * - ``sch_reg_en``
     - 1
     - CTRL.EN: 0 stops new frame starts (frames in flight finish)
   * - ``sch_reg_fme_en``
     - 1
     - FME_ON = CFG_FME_EN and CTRL.FME_EN (the register file forms the AND)
   * - ``sch_reg_soft_rst``
     - 1
     - CTRL.SOFT_RST reads 1: no new frame start and no new MB dispatch; the register file
       waits for ``sch_stat_idle`` (and the memory port's idle) before it resets the domains;
       at the top level it is also the memory port's ``sch_drain`` (doc/mem.rst)
   * - ``sch_reg_tdiv``, ``sch_reg_tdiv_wr``
     - 16, 1
     - TIMER_PRESCALE.DIV; the pulse restarts the prescaler count
   * - ``sch_reg_ch_en``
     - NUM_CH
     - CH_CTRL.EN. The register file clears it itself on a CH_ABORT write and on soft reset;
       the command processor sees the rising edge and resets the channel's context
       (doc/formats.rst, context RAM: NEED_IDR = 1, slot counters 0, CH_DL_MISS 0)
   * - ``sch_reg_abort``
     - NUM_CH
     - pulse: a CH_ABORT write with ABORT = 1 applied. The register file sets CH_ABORT.ABORT
       and clears it when the ABORT_DONE cause of the channel arrives on ``sch_irq_ev``
   * - ``sch_reg_class``
     - NUM_CH
     - CH_CLASS.CLASS (FV_CLS_*)
   * - ``sch_reg_late_skip``
     - NUM_CH
     - CH_DL_POLICY.LATE_SKIP
   * - ``sch_reg_quantum``
     - NUM_CH x 8
     - CH_WRR_WEIGHT.QUANTUM (1..255 groups)
   * - ``sch_reg_desc_base``
     - NUM_CH x FV_MEM_ADDR_W
     - CH_DESC_BASE_HI and _LO as one byte address (bits 6:0 zero)
   * - ``sch_reg_desc_size``, ``sch_reg_desc_size_wr``
     - NUM_CH x 16, NUM_CH
     - CH_DESC_SIZE.ENTRIES; the pulse clears CH_DESC_TAIL (held here) and the fetch index;
       the register file clears CH_DESC_HEAD itself
   * - ``sch_reg_desc_head``
     - NUM_CH x 16
     - CH_DESC_HEAD, the doorbell: fetching starts when it differs from the fetch index
   * - ``sch_reg_stg_base``, ``sch_reg_stg_size``, ``sch_reg_stg_cnt``
     - NUM_CH x (FV_MEM_ADDR_W, FV_STG_SZ_W, 5)
     - CH_STG_BASE as a byte address, CH_STG_SLOT_SIZE in bytes, CH_STG_SLOT_CNT.COUNT
   * - ``sch_reg_save_base``
     - NUM_CH x FV_MEM_ADDR_W
     - CH_SAVE_BASE as a byte address
   * - ``sch_reg_level``, ``sch_reg_cqpo``, ``sch_reg_slice_h``
     - NUM_CH x (8, 5, 2)
     - CH_STREAM.LEVEL_IDC, CHROMA_QP_OFS, SLICE_H
   * - ``sch_reg_rcm``
     - NUM_CH x 2
     - CH_RC_MODE.MODE (copied into the frame-parameter table field RCM)
   * - ``sch_reg_bs_size_wr``
     - NUM_CH
     - pulse: CH_BS_SIZE written; clears CH_BS_WR_PTR (held here)
   * - ``sch_reg_err_clr``
     - NUM_CH
     - pulse: a write of CH_ERR_INFO with VALID = 1 (W1C) applied

The other register copies (``sch_reg_qos``, ``sch_reg_rate``, ``sch_reg_depth``,
``sch_reg_depth_wr`` for mem; the bitstream ring and read pointer for nal; ``CH_RC_*`` for rc)
go from the register file to those units directly; the command processor does not use them.

Core-domain register values (command processor to register file). All are registers; a read
through the crossing returns the value in its service cycle. The register file builds the
register words from these fields (CH_STATUS from the ``sch_stat_*`` status bits, CH_ERR_INFO
from the error fields, and so on) and decides PSLVERR (the lock rule uses ``sch_stat_busy``).

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - Width
     - Register field
   * - ``sch_stat_tick``
     - 32
     - TIMER.TICK
   * - ``sch_stat_idle``
     - 1
     - no frame tag valid, no frame being started, no descriptor read or status write
       outstanding (GSTATUS.IDLE together with the memory port's idle)
   * - ``sch_stat_tail``
     - NUM_CH x 16
     - CH_DESC_TAIL
   * - ``sch_stat_busy``, ``_need_idr``, ``_ring_stall``, ``_desc_empty``, ``_preempted``
     - NUM_CH each
     - CH_STATUS.BUSY, NEED_IDR, RING_STALL, DESC_EMPTY, PREEMPTED
   * - ``sch_stat_last_status``, ``sch_stat_last_desc``
     - NUM_CH x 8, NUM_CH x 16
     - CH_STATUS.LAST_STATUS, LAST_DESC
   * - ``sch_stat_bs_wr_ptr``
     - NUM_CH x 28
     - CH_BS_WR_PTR
   * - ``sch_stat_err_addr``
     - NUM_CH x FV_MEM_ADDR_W
     - CH_ERR_ADDR_HI and _LO
   * - ``sch_stat_err_cli``, ``_err_resp``, ``_err_wr``, ``_err_vld``
     - NUM_CH x (4, 2, 1, 1)
     - CH_ERR_INFO.CLIENT, RESP, WRITE, VALID
   * - ``sch_stat_ref_bytes``
     - NUM_CH x 32
     - CH_REF_BYTES
   * - ``sch_stat_dl_miss``
     - NUM_CH x 16
     - CH_DL_MISS

Interrupt events (command processor to interrupt logic), a stream:

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - Width
     - Meaning
   * - ``sch_irq_ev_valid``, ``sch_irq_ev_ready``
     - 1, 1
     - event record handshake (interfaces.rst stream rules)
   * - ``sch_irq_ev_ch``
     - FV_CH_W
     - channel
   * - ``sch_irq_ev_cause``
     - 6
     - causes, in CH_INT_STATUS bit order: 0 SLICE_DONE, 1 FRAME_DONE, 2 FRAME_ERR,
       3 ABORT_DONE, 4 RING_STALL, 5 DESC_EMPTY (one or more bits set)

The command processor keeps a pending cause set per channel: a cause is added in the cycle
after the state it reports has been published on the ``sch_stat_*`` outputs (descriptor
status write response returned, tail advanced, write pointer updated), and the pending sets
are offered to ``sch_irq_ev`` in round-robin order over the channels. A cause raised again
before its record has been taken merges into the same record; as CH_INT_STATUS bits are
sticky, no interrupt is lost. ``sch_irq_ev_ready`` low delays the records only, never the
command processor. RING_STALL comes from ``nal_sch_stall`` and SLICE_DONE from
``nal_sch_sdn`` (after CH_BS_WR_PTR has taken the slice's WPTR), both passed through the
same pending sets.

Structure
---------

.. code-block:: text

   sch_reg_* copies                                                    sch_stat_*, sch_irq_ev
        |                                                                      ^
        v                                                                      |
   fv_sch_dma ---- descriptor slots, deadlines ---> fv_sch_arb (EDF tree, WRR) |
     |  ^  (client desc: ring reads,                   | choice               |
     |  |   status writes)                             v                      |
     |  +---- completion records ---- fv_sch_ret <-- fv_sch_start ---> fv_sch_ftab -> sch_ftab,
     |            (retirement, abort,     ^   ^        | run start            sch_abort
     |             errors, counters)      |   |        v
     |                                    |   +---- fv_sch_seq ---> MB commands (src, rfc, nbr)
     +--> fv_sch_ev (cause records)       |        |    ^   ^       group-start events, row QP
                                          |        v    |   |       requests
                 done reports, mem_sch_err,   fv_sch_d16 (belt offset from nbr_sch_mot)
                 slice done, ring stall       fv_sch_timer (TIMER.TICK)

``fv_sch_cmd`` instantiates the modules below and forms the candidate vector; it holds no
other logic. Every module follows doc/interfaces.rst for its unit-level streams: valid and
payload from registers, ready never depending on the same interface's valid.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Function
   * - ``fv_sch_timer``
     - TIMER.TICK: a prescaler counts 0 .. TIMER_PRESCALE.DIV, the tick advances when it wraps
       (every DIV + 1 core cycles); a TIMER_PRESCALE write restarts the prescaler.
   * - ``fv_sch_dma``
     - descriptor fetch per channel, the descriptor buffer, status write-back, CH_DESC_TAIL,
       CH_STATUS.LAST_*, CH_DL_MISS, the FRAME_DONE / FRAME_ERR / DESC_EMPTY causes
   * - ``fv_sch_arb``
     - channel choice: earliest deadline first among real-time candidates, round-robin among
       best-effort candidates (the quantum is counted by the sequencer)
   * - ``fv_sch_start``
     - frame start engine: descriptor checks, frame-parameter table entry, run start, immediate
       completion of failing descriptors, NEED_IDR, frame_num, the last IDR frame's size
   * - ``fv_sch_ftab``
     - the FV_TAG_N-entry frame-parameter table and the ``sch_abort`` levels
   * - ``fv_sch_seq``
     - MB sequencer: group-start events, coding order, MB headers, row QP requests, staging
       slot assignment, preemption, run end
   * - ``fv_sch_d16``
     - belt offset d16 of the next group from the motion reports (doc/belt.rst)
   * - ``fv_sch_ret``
     - per-tag retirement, per-channel frame records, first error cause, abort, error capture,
       CH_BS_WR_PTR, RING_STALL, BUSY, CH_REF_BYTES, the completion records
   * - ``fv_sch_ev``
     - pending interrupt causes per channel and the ``sch_irq_ev`` record stream

Descriptor fetch and status write-back (fv_sch_dma)
---------------------------------------------------

Each channel holds at most one descriptor in hardware: the one at CH_DESC_TAIL, in a slot of
the descriptor buffer (``fv_ram_1r1w``, NUM_CH x 128 bytes, one data beat per word). A channel
needs a fetch when CTRL.EN, CH_CTRL.EN, no soft reset, its slot is empty, no fetch of it is
open, no status write of it is queued and CH_DESC_TAIL differs from CH_DESC_HEAD (the
doorbell). A round-robin arbiter (``fv_arb_rr``) picks among the real-time channels that need a
fetch, or among all of them when no real-time channel does. The read request is one burst of
128 bytes (8 beats at 128 bits, 16 at 64 bits) at ``CH_DESC_BASE + 128 * TAIL`` on client
desc with TAGV = 0; up to four descriptor reads are open, their channels kept in request
order in a small FIFO (reads of one client return in order). Every beat is written into the
buffer (``r_ready`` is always 1); the DEADLINE word is captured into a per-channel register
for the arbiter; after the last beat the slot is full. A burst with an SLVERR or DECERR beat
marks the slot as failed with its first error response (the memory port reports the burst on
``mem_sch_err`` too, which the error capture of fv_sch_ret records).

A completion record (from fv_sch_ret: a frame that ran, or a descriptor completed at once)
enters an eight-entry FIFO and is written as the 32-byte status area (doc/formats.rst, status
area) of descriptor TAIL: one AW request, the beats, then the write response. On the write
response, in the same cycle: CH_DESC_TAIL advances (N - 1 to 0), the slot empties,
CH_STATUS.LAST_STATUS and LAST_DESC take the frame's code and index, and CH_DL_MISS counts a
real-time frame that ended after its deadline (saturating; cleared when CH_CTRL.EN rises). One
cycle later the causes go to fv_sch_ev: FRAME_DONE for codes OK and SKIPPED_LATE, FRAME_ERR for
the other codes except ABORTED (which reports ABORT_DONE instead, below), and DESC_EMPTY when
the new TAIL equals HEAD. STAT3 carries the ring index; ERR_ADDR and STAT0.ERR_HI the failing
burst's address. The status write's own response code is not inspected: a failing status
write is reported by the memory port and captured in CH_ERR_* like every bus error.

A CH_DESC_SIZE write clears CH_DESC_TAIL (the register file clears HEAD). A fetched descriptor
of a channel whose CH_CTRL.EN is 0 and that no frame uses is dropped, so software may rewrite
the ring while the channel is disabled; it is fetched again after the channel is enabled.

Channel choice (fv_sch_arb)
---------------------------

A channel is a *candidate* when no soft reset is pending and either (new frame) CTRL.EN and
CH_CTRL.EN are 1, its slot is full, and it has no frame in flight (started and not yet
completed, or with its completion record not yet taken by fv_sch_dma, or with a status write
queued), or (resumption) it has a preempted frame that has no error cause. A best-effort channel
is a candidate only while its next group could start at once (``seq_grp_rdy``, registered, from
the MB sequencer): for a new frame, none of the channel's staging slots is in use; for a
resumption, the channel has as many free staging slots as the frame's next group has rows and,
for a P or B frame, the channel's belt offset d16 is final. So a best-effort run never waits
before its first group (MB sequencer, run end, below); a best-effort frame that is not ready
does not count as waiting for the quantum rule (``st_wait_be``) and gives way to every other
candidate.

Real-time candidates enter a comparator tree with one level per pipeline stage (three levels
at eight channels, registered candidates in front): two entries compare by the signed 32-bit
difference of their DEADLINE words, so the order is right across the timer wrap when the
deadlines lie within 2^31 ticks of each other; ties go to the lower channel. The result is one
to four cycles old (``1 + log2`` of the padded channel count). Best-effort candidates are served
by ``fv_arb_rr``: the grant (registered) is the next best-effort candidate after the one served
last; ``arb_be_take`` moves the pointer. The weight is CH_WRR_WEIGHT.QUANTUM, a number of
groups per turn, counted by the sequencer (below). A turn also ends at a group whose next group
cannot start at once and cannot be waited for (run end, below): a best-effort channel with
CH_STG_SLOT_CNT 4 ends its run at every four-row group whose next group has four rows, so its
turn is one group whatever its quantum, and software that wants the quantum honoured gives the
channel at least five slots. A real-time candidate always goes before a
best-effort one. NUM_CH is checked at elaboration (1 to 8).

Frame start and descriptor checks (fv_sch_start)
------------------------------------------------

When the MB sequencer has no run and a tag is free for the choice (tag reserve, below), the engine
takes the arbiter's choice (the earliest-deadline real-time candidate, else the best-effort one) if
that channel is still a candidate. A best-effort choice is not taken while a real-time frame waits
that the arbiter does not offer yet (``st_wait_rt`` below: its descriptor fetch is open, or its
candidate is still in the comparator tree). A checked best-effort start commits (writes the table
entry) only when the run's first MB would be dispatched at once: every MB command issued so far has
been taken by src (the header register and the src FIFO are empty), the rfc and nbr FIFOs have room
and src takes a command (``seq_disp_ok``, registered). Until then it waits, and it is given up when
a real-time frame has started to wait or the channel is no longer a candidate. A real-time start
commits at once, as it is never given up: its MBs queue behind those of the previous run. The
round-robin grant is taken only when a best-effort choice commits (table write or immediate
completion), so a start given up keeps its turn. So a best-effort run is committed shortly before
its first MB is dispatched, and a real-time frame whose doorbell comes before that commit starts
before it (Real-time start latency, below). The engine reads the first 96 bytes of the slot (six
beats at 128 bits) into registers, then checks in two registered stages:

1. W_mb and H_mb (CROP_W and CROP_H rounded up to 16), CROP_X + CROP_W, DEADLINE - TICK, the
   effective slice height (CTRL.SLICE_H, or CH_STREAM.SLICE_H for code 3), the descriptor's
   address;
2. the outcome: ``BUS_ERROR`` when the fetch failed; else ``BAD_DESCRIPTOR`` when any check of
   doc/formats.rst (descriptor checks) fails: TYPE 3, IDR with TYPE other than I, DBF_IDC 3,
   ALPHA or BETA outside -6 .. +6, QP_OVR with QP above 51, whole-frame slices on a
   best-effort channel, CROP_W or CROP_H zero or odd, CROP_X or CROP_Y odd, 16 W_mb above
   CFG_MAX_WIDTH or 16 H_mb above CFG_MAX_HEIGHT, Y_STRIDE or C_STRIDE not a multiple of 16,
   Y_STRIDE below CROP_X + CROP_W, and on a non-IDR frame while CH_STATUS.NEED_IDR is 0,
   W_mb or H_mb different from the last IDR frame's; else ``NEED_IDR`` for a non-IDR frame while
   CH_STATUS.NEED_IDR is 1; else ``SKIPPED_LATE`` for a B frame of a real-time channel with
   CH_DL_POLICY.LATE_SKIP = 1 whose deadline has passed (DEADLINE - TICK negative); else OK.

A failing descriptor completes at once through the completion record (``st_imm_*``): BYTE_COUNT
0, SLICES 0, T_START = T_END = TICK, RING_END = CH_BS_WR_PTR; for BUS_ERROR, STAT0.CLIENT is
DESC, RESP the fetch's response and ERR_ADDR the descriptor's address. Every code other than
SKIPPED_LATE sets NEED_IDR. Nothing is dispatched and no tag is allocated for it.

An OK descriptor, in the next cycles: the table entry (all FV_FTB fields, from the descriptor
and the channel registers of that moment, doc/architecture.rst, frame-parameter table) is
assembled, written into the free tag (``ft_wr_en``), its valid bit rises one cycle later, and
``st_run_valid`` starts the run one cycle after that. The frame start also records per channel:
frame_num of the frame (0 for IDR), frame_num of the next frame (+1 mod 256 after I and P
frames), the last IDR frame's W_mb and H_mb (and NEED_IDR = 0) for an IDR frame, level_idc and
chroma_qp_index_offset of the SPS and PPS in force (taken from CH_STREAM when the frame writes
SPS and PPS), the slice height, rate-control mode and FME_ON of the frame for its resumptions.
A resumption (a preempted frame) reads the same slot and writes a new entry with RUNR = 1,
RUNY0 = the next group row, and the frame's saved values; it is not checked again.

Tag reserve. Best-effort runs hold at most FV_TAG_BE = FV_TAG_N - 2 (2) tags at once: a
best-effort choice is taken only while fewer than FV_TAG_BE valid entries of the table belong to
best-effort runs (CLS = 0; ``st_be_tag_ok``, registered from the valid bits and a per-tag class
bit written with the entry), while a real-time choice takes any free tag. A run's tag retires
only after its last slice has been published (Retirement, below), so a best-effort run whose
bitstream ring stays full holds its tag for as long as software leaves the ring full, and
preempted segments and resumptions each take a new tag; the reserve keeps two tags that such
runs can never hold, enough for one real-time run to start while the run before it drains. A
real-time frame therefore never waits for a tag held by a best-effort run; it may wait for the
retirement of a real-time run (bounded by that run's drain once its own ring is read). The
start engine is serial and the count includes the entry it has just written (the entry's valid
bit rises two cycles after the write, before the engine can take its next choice), so the
bound is never exceeded; the bound checker asserts it (``a_be_tags``).

Pre-checks. While the sequencer is busy or no tag is free for the choice, the engine checks the
fetched descriptors of the other candidates (lowest channel first, no tag, no table write): a
failing descriptor completes at once as above; a passing one is marked and is not pre-checked again
while it stays in its slot. A marked descriptor starts when the arbiter chooses it, and is checked
again then (the late-skip test depends on the time). So a bad descriptor never waits for another
channel's frame.

Waiting frames (``st_wait_rt``, ``st_wait_be``, registered), for the choice above and the
sequencer's run-end decision (below). A real-time channel waits from its doorbell: its
descriptor fetch is open (``dma_fetch_open``: the tail descriptor is needed or its read is in
flight) or its fetched descriptor makes it a new-frame candidate, pre-checked or not. A
best-effort frame waits only with a descriptor that has passed a pre-check, or as a preempted
frame, so a failing best-effort descriptor never preempts a best-effort run; a failing
real-time descriptor may end a best-effort run at a group boundary, which then resumes. A
best-effort frame waits (``st_wait_be``) only while a best-effort tag would be free for it
(``st_be_tag_ok``: fewer than FV_TAG_BE best-effort entries valid, the running run's own
included), so the quantum rule never ends a run for a frame that could not start.

CH_CTRL.EN rising sets NEED_IDR and frame_num 0. A frame ending with any error code, and any
immediate completion other than SKIPPED_LATE, sets NEED_IDR.

Frame-parameter table (fv_sch_ftab)
-----------------------------------

FV_TAG_N (4) entries of FV_FTB_W bits in registers, with a valid bit and an abort bit each.
An entry is written only while it is free (valid and pending bits low); its valid bit rises one
cycle after the write, so every field is stable before any unit sees the entry valid, and the
entry does not change while valid. Retirement (``ft_clr``, one tag per cycle) clears the valid and
abort bits. ``sch_abort[t]`` is set for every valid tag of a frame that has an error cause and
held until the tag retires. The lowest free tag is taken at run start; best-effort runs hold at
most FV_TAG_BE of the FV_TAG_N entries (tag reserve, above).

MB sequencer (fv_sch_seq)
-------------------------

The sequencer codes one run at a time; a run is one frame of a real-time channel, or the groups
of a best-effort frame between two switch points. Per group (four MB rows, fewer at the bottom
of the frame):

1. Wait until the channel has as many free staging slots as the group has rows (CH_STG_SLOT_CNT
   minus the slots assigned and not yet freed by ``nal_sch_free``), and, for a P or B frame
   after the frame's first group, until the belt offset d16 of the previous group is final
   (the group wait; a best-effort run reaches it only when both hold already: run end and group
   readiness, below).
   Then assign the rows' staging slots in turn (slot counter modulo CH_STG_SLOT_CNT) and arm
   fv_sch_d16 with the group's first position and count limit (P and B frames).
2. Compute the belt tops BT / 16 per list as doc/belt.rst gives (belt position: ``Y_s + d16 -
   TOP_OFS`` clamped to ``-TOP_OFS .. max(-TOP_OFS, H_mb + TOP_OFS - ROWS)``, in MB rows) in three
   registered steps, and send the group-start event (TAG, CH, FT, GY0, ROWS, BTOP, RUNF, FRMF).
   In rows-in-turn order (sensor-node) every row is a segment: one event per row with RIT = 1,
   RROW and that row's belt top, all with the group's d16.
3. Walk the coding order (doc/architecture.rst, MB coding order): wavefront, step t = 0, 1, ...,
   rows r = 0 .. R - 1, x = t - 2 r, positions outside the frame skipped; or rows in turn,
   raster inside the group. Before the first MB of every row the sequencer sends the row QP
   request (TAG, CH, FT, POS, MBY, FRM0, SLC0) and waits for rc's answer; the first MB of a
   segment waits until its group-start event has been taken by rfc.
4. Each MB header (FV_MBH) is registered, then pushed into three FIFOs, one per consumer
   (src, rfc, nbr), when all three have room; each FIFO holds five headers (four entries and
   the output register), so the consumers may drift apart by that much, and one MB per cycle
   leaves at most.

Header fields: POS counts from 0 at the frame's first MB in coding order (kept across
preemption); the availability bits follow the slice (A: x > 0; B: the row above is in the slice;
C: B and x < W_mb - 1; D: B and x > 0); DEPV = A or B; DEP is the position of A when A is
available (A is always the latest coded of A, B and C in both orders), else of C when
available, else of B; the flags are those of doc/interfaces.rst (QPD: x = 0 in a row that is not
the slice's first); QP is the row's answer; STG the row's slot; BTOP the segment's belt tops.
Slices: one row (every row starts a slice), one group (row 0 of every group) or the frame (row
0 of the frame). SLC_LAST marks the last MB of the slice in coding order.

Run end. A run ends after the frame's last MB. A best-effort run also ends after the last MB of a
group when a real-time frame waits (``st_wait_rt``, from its doorbell), when its groups in this
run reach the quantum and another best-effort frame waits (a pre-checked descriptor or a preempted
frame that is ready, channel choice above), or when its next group cannot start at once and the
group's last MB cannot wait for it (below). The decision is taken when the group's last MB is
issued into the header register. A best-effort run that would continue holds that MB, and takes
the decision again in every cycle it holds it, until the next group can start at once:

* the channel has as many free staging slots as the next group has rows (``g_slots`` of the next
  group: CH_STG_SLOT_CNT minus the slots assigned and not yet freed);
* for a P or B frame, the belt offset d16 of this group is final (``d16_ok``, Belt offsets below);
* while a real-time channel is enabled (CH_CTRL.EN and CH_CLASS real-time), every MB before it
  has been taken by src, src takes commands and src would take two commands in a row
  (``src_sch_room2``: two free source slots, src's set-up free and its request engine idle), so
  that the next group's first MB is taken by src as soon as the sequencer issues it (at the
  earliest 7 cycles after the last MB), not one MB fetch later; the cost is src's request
  engine idle for up to one MB fetch at such a group boundary.

A real-time frame that starts to wait while the MB is held, or the quantum rule, therefore ends
the run at that MB, whatever the slots, the belt offset or the ring of the best-effort channel.
The hold never waits for itself: the slots it waits for are held by rows whose last MBs have
been issued (the held MB is the last of its group in coding order, and the packer frees slots
in slot order, doc/ec.rst), and d16 counts only MBs before the last FV_BELT_AVG_EXCL of the
group. The one case the held MB's own row blocks is a next group that needs every slot of the
channel (CH_STG_SLOT_CNT minus one below the next group's rows: COUNT = 4 and a four-row group):
there the run ends at the group when the slots are not free at the decision, and the frame is
preempted and resumes when they are (channel choice above). Once a best-effort run has continued
past a group, its next group starts at once: the group-start event follows the last MB after
4 cycles (the group wait, GCALC, GBT and GSEND) and the group's first MB after the row QP
answer. A real-time run waits for its slots and belt offset in the group wait as before (it is
never preempted).

When the run ends before the frame does, the frame is *preempted* (CH_STATUS.PREEMPTED), its
next group row and position are kept per channel, with its frame type and H_mb - 1 for the
readiness of its next group (``seq_grp_rdy``), and it becomes a candidate for resumption.
Real-time runs are never preempted. An aborted run (``sch_abort`` of its tag) ends at the last MB
of its current group (the group whose slots are assigned; an abort before a group start ends the
run at the last MB of the next group), flagged FRM_LAST, RUN_LAST, GRP_LAST and SLC_LAST, so that
every unit sees the end of the run. The group is completed because every staging slot assigned at
its start must receive a row record: vlc writes a row's record only at its ROW_LAST MB
(doc/ec.rst, fv_vlc_mb), and the packer frees slots in slot order, each after its record
(doc/ec.rst, row queue and slice order); a run cut inside the group would leave the slots of its
unfinished rows without records and stop the channel's packing, so the run's RUN_LAST record, and
with it the tag's retirement, would never come. The group's remaining MBs are coded as usual and
discarded by the packer (their writes are dropped by mem); the drain costs at most one group of
MBs. The run end is reported to fv_sch_ret (``seq_end``, with "frame ended" for the last MB or an
abort).

Group readiness (``seq_grp_rdy``, one bit per channel, registered): 1 for a channel without a
preempted frame when none of its staging slots is in use; for a channel with a preempted frame,
when CH_STG_SLOT_CNT minus its slots in use is at least the rows of the frame's next group
(``min(4, H_mb - next group row)``) and, for a P or B frame, ``d16_ok`` of the channel is 1. The
bound checker asserts that a best-effort run in the group wait always has its slots and belt
offset (``a_be_gwait``), so that it leaves the wait in the next cycle.

Belt offsets (fv_sch_d16)
-------------------------

One accumulator per tag, armed at every group start of a P or B frame with the group's first
position pos0 and the limit lim = pos0 + (MBs of the group) - FV_BELT_AVG_EXCL. Every motion
report (``nbr_sch_mot``) of the tag with pos0 <= POS < lim whose MB is inter in its final form
adds, per list X with predFlagLX = 1, the vertical MV of its top-left 4x4 block to s_X and 1 to
n_X. The report with POS = lim - 1 (or the arm itself when lim <= pos0, giving d16 = 0)
completes the group; a four-stage pipeline then forms q = number of k in 1..6 with
abs(s) >= 32 n (2k - 1), which equals min(6, floor((abs(s) + 32 n) / (64 n))), and d16 = sign(s)
q (0 when n = 0), and writes it with a valid flag into the channel's registers. The next arm
of the channel clears the flag. d16 of a frame's group 0 is 0.

Retirement, frame records, abort and errors (fv_sch_ret)
--------------------------------------------------------

Per tag: allocated at run start, with the run's channel; it retires in the cycle after the
sequencer's run end and the three done reports (``dbf_sch_done``, ``nbr_sch_done``,
``nal_sch_sdn`` with RLAST = 1) have all arrived, one tag per cycle; the table entry is freed.

Per channel, a frame record: started (CH_STATUS.BUSY is the OR of the started record, the completion
record in its two registered stages and the channel's status write queued or in flight in
fv_sch_dma; the last falls at the edge where the status write's response advances CH_DESC_TAIL, so
BUSY never reads 0 before TAIL has moved past the frame), runs in flight, dispatch ended, first
error cause, bus error details, T_START (the tick of the frame start, replaced by the tick of the
frame's first MB accepted on the src stream), deadline, RING_END (CH_BS_WR_PTR at the frame start,
then the WPTR of each published slice), SLICES and BYTES (from the published slices), reference
tiles (``rfc_sch_fill``, 256 bytes each, copied into CH_REF_BYTES at frame end). The frame completes
when its dispatch has ended, no run of it is in flight and no slice length of it is still in the
length steps below; its completion record (code, bus error details, BYTE_COUNT = BYTES, SLICES,
T_START, T_END = TICK, RING_END, the deadline miss flag) goes to fv_sch_dma after two registered
stages.

BYTE_COUNT follows doc/formats.rst (status area): the bytes of the frame's published slices,
SPS and PPS included (they belong to the frame's first slice); a dropped slice (ABT = 1) is
not counted. It is a sum of slice lengths, not RING_END minus the start offset: a frame may
hold more bytes than the ring (only each slice must fit, doc/formats.rst, bitstream ring), and
a frame whose bytes fill the ring exactly ends where it started. The length of a published
slice is its WPTR minus CH_BS_WR_PTR before it (the offset after the previous published slice;
a dropped slice leaves the ring writer at its first offset, doc/ec.rst, abort), taken modulo
CH_BS_SIZE by one conditional addition of CH_BS_SIZE when the subtraction borrows (CH_BS_SIZE
is any multiple of 256, not only a power of two, so the offset bits are never masked); a slice
has 1 to CH_BS_SIZE - 1 bytes, so one addition suffices and a length of 0 never occurs. Three
registered steps, one add each: L1 the 28-bit subtraction and its borrow, L2 the conditional
addition, L3 the 32-bit accumulation into the channel's BYTES (cleared at the frame start). A
slice is counted only while its channel has a frame started, like SLICES and RING_END. The
length steps add at most one cycle to the completion of a frame whose last slice was just
published.

First cause (only while the frame has none): a bus error report with TAGV = 1 of the channel
(BUS_ERROR), ``vlc_sch_ovf`` of one of its tags (STAGING_OVERFLOW), a CH_ABORT write or a soft
reset (ABORTED). A frame with a cause raises ``sch_abort`` for each of its valid tags; the MB
sequencer ends the run (above), the units drain (doc/architecture.rst, error handling by
draining), and the frame completes with that code once its runs have retired. A preempted
frame with a cause is dropped: its dispatch ends without a resumption.

CH_ABORT: the register file clears CH_CTRL.EN; the channel's frame in flight (if any) gets the
cause ABORTED. ABORT_DONE is raised when the channel has no frame started, no completion record
and no status write queued, and the start engine is not working on it; the register file then
clears CH_ABORT.ABORT. The fetched descriptor of the disabled channel is dropped (above).

The memory port makes one report per frame with a bus error, the first error's (doc/mem.rst,
error routing), so every frame with an error gets the cause BUS_ERROR unless it had a cause
already, and none other. Error capture (CH_ERR_ADDR_*, CH_ERR_INFO): every ``mem_sch_err``
report of a channel whose
VALID is 0 is recorded (address, client, response, direction) and sets VALID, whatever its
TAGV; a CH_ERR_INFO write with VALID = 1 clears it. The capture registers reset to 0. A bus
error report on the DESC client (TAGV = 0) is captured only: a failing descriptor read already
completes its descriptor with BUS_ERROR through the slot (above), and a failing status write
has no frame left to abort.

Also held here: CH_BS_WR_PTR (takes WPTR of every published slice, ``nal_sch_sdn`` with ABT = 0;
cleared by a CH_BS_SIZE write), CH_STATUS.RING_STALL (set by ``nal_sch_stall``, cleared by the
next published slice), and the SLICE_DONE and RING_STALL causes, raised one cycle after the
state they report.

Interrupt causes (fv_sch_ev)
----------------------------

Four sources (status write-back, abort completion, slice done, ring stall) add causes to a
pending set per channel; the sets are offered in round-robin order over the channels, one record
(channel and 6-bit cause set) at a time, on ``sch_irq_ev``. A cause raised again before its
record is taken merges into the set. Each source raises its cause after the state it reports is
visible on ``sch_stat_*``.

Frame ordering
--------------

The frames of one channel are started one at a time: a channel is a new-frame candidate only
when its previous frame has completed and its status area has been written (write response
returned). A frame completes only after its runs have retired, that is after dbf has reported
every tile write's response and nbr every colocated write's response. So a P or B frame, whose
references are earlier frames of its channel, starts only after every write of its reference
frames has its response, and a B frame reads colocated data only after those writes are
acknowledged (doc/architecture.rst, ordering rules). Frames of different channels overlap in the
pipeline: a best-effort run commits once src has taken the previous run's last MB and can take
the next one, a real-time run at once, while the MBs of the previous run are still in the
pipeline.

Real-time start latency
-----------------------

T_START of a frame is the dispatch of its first MB: the cycle src takes its MB command. A
best-effort group is in progress from its run's commit (the table write of a best-effort start) or
a continuing run's decision (the issue of the previous group's last MB) to the dispatch of its last
MB; its end is the dispatch of its last MB. At multi-camera the four one-row slices of a group are
coded together and end with the group. Rule: a real-time frame whose doorbell reaches the command
processor (its CH_DESC_HEAD copy changes) while a best-effort group is in progress, or while none
is and no best-effort run has been committed, starts before any further best-effort group. The
best-effort run ends at the group in progress, for its quantum or because the real-time frame
already waits when the group's last MB is issued (for a run that would continue, that is where the
MB is dispatched, or later while it is held for the next group's slots or belt offset: run end,
above); a best-effort start not yet committed is given up; and the real-time run starts once the
sequencer has issued that last MB and the real-time descriptor has been fetched and checked. Its
first MB then follows the group's last MB to src, or, when no group is in progress, is dispatched
after its descriptor fetch (one read on client desc: 100 AXI cycles of read latency and the
crossings), the start engine's latency, the group-start event and the row QP answer. A best-effort
run is committed, or continued past a group, only when that group can start at once, so the
interval between a commit or a continuing decision and the group's first MB is fixed (the
group-start event 7 cycles after a commit, 4 after a continuing decision, then the row QP request
and its answer and 3 cycles, Latencies below), and a real-time frame rung in it waits for that one
group. At multi-camera that is well within the current one-row slice plus 1,500 cycles of the
doorbell; at sensor-node (64-bit port, four reads outstanding) the real-time frame's first MB may
also wait for a src slot after the group's end, about one MB fetch at 100-cycle reads, which brings
it close to the 1,500 (below). The top-level tests ``fv_venc_enc_rt_start_multicam`` (quantum 1,
one-group frames), ``fv_venc_enc_rt_start_q2_multicam`` (quantum 2, two-group frames),
``fv_venc_enc_rt_start_p_*`` (best-effort IDR, P and B frames, quanta 1 and 2) and
``fv_venc_enc_rt_held_ring_*`` (a best-effort channel whose bitstream ring stays full, so that its
next group's staging slots do not come free), ``fv_venc_enc_rt_tag_*`` (best-effort runs holding
tags behind full rings) check the bound with 100-cycle reads; ``make perf`` measures it
(``fv_venc_enc_rt_start_perf_multicam``).

Context state
-------------

The context record of doc/formats.rst (context RAM) is held as per-channel registers of the
modules that use it, not as one RAM: DESC_IDX is CH_DESC_TAIL (fv_sch_dma); ACTIVE the frame
record (fv_sch_ret); NEED_IDR, FRAME_NUM, WMB_M1, HMB_M1 and FME_ON (with the slice height and
rate-control mode of the frame in progress) in fv_sch_start; NEXT_ROW, the next position, STG_WR
and STG_USED in fv_sch_seq; D16_L0 and D16_L1 in fv_sch_d16; T_START in fv_sch_ret. The RC_*
fields belong to rc and the PK_* fields to nal (doc/interfaces.rst, rate control; the packer
fields of doc/formats.rst). POC is taken from every descriptor and not kept. SLICE_IDX, SEQ_OK,
STG_RD and STG_SEQ are not held in sched: the slice table and the staging row sequence belong
to nal and vlc. CH_CTRL.EN rising resets
NEED_IDR (to 1), frame_num, the staging slot counters and CH_DL_MISS.

Operation at the top level
--------------------------

fv_venc instantiates the register file, the command processor, the memory port, source fetch
(src), rate control (rc) and the MB pipeline fv_venc_pipe (refc, ime, rfn, fme, md, nbr, mc,
tq, dbf, vlc, nal); every input of the command processor above is driven by its unit. A frame
then runs as this page states, end to end:

* its descriptor is fetched on client desc, checked, and either completes at once (failing
  codes) or starts a frame: table entry, CH_STATUS.BUSY, GSTATUS.IDLE low;
* the sequencer waits for staging slots, sends the group-start events and row QP requests,
  which rfc and rc take, and issues the MB commands to src, rfc and nbr; the pipeline reads the
  source (client SRC) and writes the reconstruction (RECW), colocated data (COLW), row staging
  (STGW) and, through the packer, the bitstream ring and slice table (STGR, BSW);
* the tag retires after the run end and the done reports of dbf, nbr and nal; the frame's
  completion record is written as its status area, CH_DESC_TAIL advances, and SLICE_DONE (per
  published slice), FRAME_DONE and DESC_EMPTY are raised; GSTATUS.IDLE returns to 1;
* a frame slice of a real-time channel waits for an empty bitstream ring (doc/formats.rst,
  bitstream ring): the frame stays in flight with CH_STATUS.RING_STALL while other channels'
  frames are fetched, checked, coded and completed;
* CH_ABORT of a channel with a started frame sets its cause ABORTED; the run ends, the units
  drain, the frame completes with FSTAT ABORTED and ABORT_DONE is raised after its status
  write; CTRL.SOFT_RST then finds the command processor idle and completes.

CH_CTRL.EN cleared while a frame is in flight lets that frame finish (BUSY stays 1 until its
status is written and CH_DESC_TAIL has advanced) and stops further fetches of the channel. Its
rising edge resets the channel's context, the staging slot counters included (register
copies, above); the register file refuses a write that sets EN while BUSY is 1 with PSLVERR
(doc/registers.rst, rule 8), so the reset never drops the count of the slots a frame in flight
still holds.

The top-level tests ``fv_venc_top_desc_*`` and ``fv_venc_top_rst_*`` (``dv/tests.list``) check
these sequences through the pins; the encoding tests ``fv_venc_enc_*`` check the byte streams.

Latencies (core cycles)
-----------------------

* doorbell (HEAD copy changed) to the descriptor read request: 1 (the AR register);
* last descriptor beat to slot full: 1; slot full to the start engine's choice: up to 5 (the
  arbiter's candidate registers and comparator tree);
* src taking the last MB of a run, with room in src and the other FIFOs, to the table write of
  a checked best-effort start waiting for it: 2 (``seq_disp_ok`` register, then the commit);
* choice to table write: 1 + beats read (6 at 128 bits, 12 at 64 bits) + 4; the entry's valid
  bit rises two cycles after the write, in the cycle of the run start;
* run start to the first group-start event: 5 for a best-effort run (the group wait and the
  belt top steps; a real-time run may wait for its slots); to the first row QP request one
  more; a continuing best-effort run's last MB of a group (its issue into the header register)
  to the next group-start event: 4 (the group wait, GCALC, GBT and GSEND); QP answer to the
  first MB command on the streams: about 3 (header register, FIFO); then one MB per cycle at
  most, each row start waiting for its QP answer;
* failing descriptor: choice to completion record 1 + beats + 4, record to AW request 2, write
  response to TAIL 1, to the interrupt record about 3 more;
* last done report of a frame's last run to its status write request: about 6.

These figures come from the RTL structure. Measured at the top level
(``fv_venc_enc_rt_start_multicam``, 100-cycle reads, TIMER_PRESCALE 0): a real-time frame rung
with no best-effort group in progress is dispatched 171 cycles after its CH_DESC_HEAD write
completes on APB, and one rung during a group 155 to 170 cycles after src has taken the group's
last MB (154 to 264 in ``fv_venc_enc_rt_start_q2_multicam``; 196 to 321 with the 512x64
frames of ``fv_venc_enc_rt_start_perf_multicam``; at most 298 with best-effort P and B frames in
``fv_venc_enc_rt_start_p_multicam`` and 1,478 at sensor-node in
``fv_venc_enc_rt_start_p_sensor``). With the best-effort channel's ring full, a real-time frame
is dispatched 170 cycles (multi-camera) and 186 cycles (sensor-node) after its CH_DESC_HEAD
write (``fv_venc_enc_rt_held_ring_*``). In ``fv_venc_enc_rt_start_q2_multicam`` the first MB of
a continuing best-effort run's next group (IDR frames) is taken by src 14 cycles after the
previous group's last MB.

Verification
------------

The bound checker ``dv/assert/sched/fv_sch_chk.sv`` (bound to fv_sch_cmd by fv_sch_bind.sv) asserts
the stream rules of every stream the command processor drives, the frame-parameter table rules, the
MB command order and flags on each stream, each segment's group-start event taken by rfc before the
segment's first MB is pushed (events may run ahead), at most one row QP request open, the staging
slot count, the descriptor client's burst shapes and the interrupt records; a run starts only on an
idle sequencer, a best-effort run commits only with ``seq_disp_ok`` (a_be_commit), a pre-check never
starts one, and a completion record is made only for a channel whose slot is full; CH_STATUS.BUSY
falls only in a cycle where CH_DESC_TAIL changes (a_busy_tail), and CH_CTRL.EN rises only while BUSY
is 0 (a_en_rise_idle, the register file's rule 8). For the group readiness of best-effort runs
(run end, group readiness, above) it computes the free slots, the group's rows and the belt-offset
condition itself and asserts that a best-effort run in the group wait has them (a_be_gwait), that
a best-effort run starts only with them (a_be_start_rdy), that a best-effort candidate has
``seq_grp_rdy`` (a_be_cand_rdy) and, without a preempted frame, no slot in use (a_be_rdy_new, one
cycle of lag allowed for the register), and that a best-effort run's group-start event comes at
most 5 cycles after its run start and 4 after the issue of the previous group's last MB
(a_be_grp_gap). The checker is bound in every run of the command processor's unit testbench
(``fv_sch_cmd_*``, with phases for the held and ended runs: doc/testplan.rst) and of every
top-level test of ``dv/tests.list``; the top-level tests that exercise the sequencer's run ends
are the real-time start tests (``fv_venc_enc_rt_start_*``), the held-ring tests
(``fv_venc_enc_rt_held_ring_*``), the abort and soft-reset tests of a held or preempted frame
(``fv_venc_enc_held_*``), the tag-reserve tests (``fv_venc_enc_rt_tag_*``: four or two
best-effort channels whose runs stop behind full rings, then a real-time frame) and the encoding
tests of several channels. The checker also asserts that at most FV_TAG_BE valid table entries
belong to best-effort runs (``a_be_tags``) and that a best-effort run starts only while fewer
than FV_TAG_BE did before it (``a_be_tag_start``).
