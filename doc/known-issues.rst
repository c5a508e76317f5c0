============
Known issues
============

Features of the first release not yet built, missed targets, failing tests, weaknesses and
checks not yet run, one line and a reason each. A release has none of the first three kinds.

Units and the top level
=======================

Every unit of the first release is instantiated in ``fv_venc`` in both configurations: the
register file, the command processor (sched), the memory port (mem), source fetch (src) and
rate control (rc) in rtl/top/fv_venc.v, and the MB pipeline (refc, ime, rfn, fme, md, nbr, mc,
tq, dbf, vlc, nal) in rtl/top/fv_venc_pipe.v. The top-level encoding tests (``fv_venc_enc_*``,
doc/testplan.rst) code IDR, P and non-reference B frames of one or two channels end to end,
bit-exact with the reference model and with ffmpeg's decode. Several channels under load run in
``fv_venc_enc_regul_multicam`` and the real-time start tests, and best-effort IDR, P and B
frames are preempted by real-time frames and resumed bit-exact in
``fv_venc_enc_rt_start_q2_multicam`` (IDR), ``fv_venc_enc_rt_start_p_*`` (IDR, P and B) and
``fv_venc_enc_rt_held_ring_*`` (a best-effort channel whose bitstream ring stays full).

Figures of the encoding tests (small frames of at most 128 MBs, so the pipeline never reaches
its steady state; these are not the requirements' 1280x720 figures, which ``make perf``
measures): core cycles per MB 552.2 (``fv_venc_enc_ipp_multicam``) and 716.7
(``fv_venc_enc_ipp_sensor``), against the requirements' 240; luma reference bytes per MB 256
and 512. B frames: 818.5 and 816.3 core cycles per MB (``fv_venc_enc_ipb_multicam``, 12 MBs
each), 1,020.2 and 1,013.8 (``fv_venc_enc_ipb_sensor``, 6 MBs each). Each frame of a channel
starts after the previous frame's last write response (below), and a small frame is mostly
pipeline fill and drain. The luma reference bytes that the B-frame tests print count each
reference buffer's reads over the whole run, where several frames read the same buffer, so they
are not per-frame figures there.

- sched: the refusal of CH_CTRL.EN while CH_STATUS.BUSY is 1 (doc/registers.rst, PSLVERR rule
  8) is decided in fv_sch_regs_core, which the bench of ``fv_sch_regs_copy_sensor`` does not
  contain, so that test does not check it; ``fv_venc_top_desc_*`` checks the refused write with
  a frame in flight, ``fv_venc_regs_*`` an EN write while EN is 1, and the bound assertion
  a_en_rise_idle of fv_sch_chk (every ``fv_sch_cmd_*`` and top-level run) that EN never rises
  while BUSY is 1.
- sched: a bus-error report aborts the frame of the report's channel (fv_sch_ret), not of its
  tag: a report still in the memory port after its frame completed would abort the channel's
  next frame. The memory port passes a report on within a few cycles (sch takes it at once)
  while a frame completes only after its last write response, so the case is not reachable in
  the tests, but the tag is not compared.
- sched: belt offsets (d16) other than 0 reach the top level only in
  ``fv_venc_enc_rt_start_p_*`` (14 groups at multi-camera, 2 at sensor-node, belt tops compared
  with the model's): a nonzero offset needs a previous group of more than 32 MBs (multi-camera; 8
  at sensor-node) and a frame tall enough that the belt top is not clamped, beyond the other
  encoding tests' frame sizes; the command processor's unit testbench covers -6 to +6.
- sched: at multi-camera no continuing best-effort run has held a group's last MB for the belt
  offset in any top-level run (``fv_venc_enc_rt_start_p_multicam`` counts 0 holds over 27 P and
  B runs): d16 leaves out the group's last 32 MBs, more than the pipeline holds, so that hold is
  exercised at the top level at sensor-node only (12 holds, 7 doorbells in one) and at
  multi-camera by the command processor's unit testbench (phase held).
- sched: frames of one channel do not overlap in the pipeline: the next frame of a channel
  starts after the previous frame's status write response (the reference ordering), which
  loses the pipeline drain at each frame boundary of a single channel.
- sched: the context record is held as per-channel registers, not a RAM; SLICE_IDX, SEQ_OK,
  STG_RD and STG_SEQ are not held (they belong to nal and vlc).
- sched: SAMEREF (L0 and L1 one picture) is decided on L0_Y = L1_Y alone; a B descriptor with
  L0_Y = L1_Y and L0_C != L1_C is not refused (a software rule of doc/formats.rst), and two
  different L0_Y and L1_Y buffers that hold copies of the decoder's one reference picture are
  deblocked as two pictures, which differs from the decoder's picture where an L0-only block
  meets an L1-only block.
- sched: a best-effort run commits only once src has taken the previous run's last MB, and while a
  real-time channel is enabled a continuing best-effort run issues its group's last MB only then and
  only once src's request engine is idle with two free slots (up to one MB fetch of idle requests in
  src; at the two such boundaries of ``fv_venc_enc_rt_start_q2_multicam`` the next group ended in
  the same cycle as with the hold for one slot), so at those group boundaries the next group-start
  event, and with it rfc's belt fill, no longer overlaps the drain of the MB command FIFOs; the cost
  per boundary has not been measured on its own (without an enabled real-time channel a continuing
  run does not wait).
- refc: sensor-node B fills need 192 cycles per column with every tile row in the frame and
  memory streaming at full rate (``fv_rfc_sensor``; 176.7 on average over its B frame), 8 cycles
  under the 200-cycle stage budget; the 180 aimed at is below the 192 beat cycles of the six
  tiles on the 64-bit bus (6 x 32 beats), which no fill writer can go under with this belt
  geometry.
- refc: the data of an SLVERR or DECERR fill read is written into the belt as returned; sch
  aborts the frame.
- fme: the fractional search takes P 88 / 89 and B 171 / 178 cycles per MB (multi-camera /
  sensor-node; ``fv_fme_frac_*``), above the 72 / 168 estimates of doc/algorithms-me.rst (Cycle
  budgets), within the 200-cycle stage budget; about 395,000 cells and 50,700 flip-flops in ORFS
  synthesis (multi-camera), the block-window row buffers and window queue about 17,000 of them.
- Refinement: 12 register stages from the array read to the best registers, against the 10 of
  doc/algorithms-me.rst (latency only); generic synthesis gives about 102,000 cells and 21,600
  flip-flops in both configurations (256 absolute differences per cycle everywhere), large for
  the sensor-node layout.
- Refinement: the interval per MB is 35 windows + 20 cycles (P 125, B 160) with the 7-cycle block
  read of doc/refc.rst, not the 2-cycle read that doc/algorithms-me.rst budgets; measured by
  ``fv_rfn_multicam`` and ``fv_rfn_sensor`` (P 125 with three windows, 90 with two, B 160, I 28).
- md (mode decision; unit tests ``fv_md_multicam``, ``fv_md_multicam_b8bi``, ``fv_md_sensor``):
  ``fv_md_multicam`` checks I, P and B frames against the model's decisions and measures 182.3
  / 180.9 / 181.9 cycles per I / P / B MB (longest interval 202 / 207 / 207) with every
  neighbour ready; ``fv_md_sensor`` 196.0 / 193.7 / 193.2 (longest 214 / 219 / 219).
- md: sensor-node MBs average 193 to 196 cycles (``fv_md_sensor``), a few under the 200-cycle
  stage budget: in rows-in-turn order each MB's context waits for the previous MB's coding-final
  write-back, so the time per MB is md's context-to-header latency (the Intra4x4 loop, about 184
  cycles) plus reconstruction's write-back latency, which the unit test models as 4 cycles; at
  the top level the sensor-node configuration exceeds 200 cycles per MB by about tq's latency.
- md: with two interpolators per list, B MBs still exceed the 200-cycle stage budget in steady
  state: 2 of 27 B header-to-header intervals at multi-camera (longest 207,
  ``fv_md_multicam``) and 3 of 27 at sensor-node (longest 219, ``fv_md_sensor``). The
  sensor-node ones (``+mb_trace``) are an Intra4x4 winner (219) and two inter MBs whose F work
  still ends after the loop (201 with delivered types 8x16 and B_8x8, 203 with 16x16 and 16x8);
  the multi-camera ones were not traced. The earlier random-back-pressure
  figures (P up to 243) were not re-measured; the unit tests measure with every neighbour ready
  only.
- md: synthesized with all of its RTL in the complete ``make synth`` run (996,822 cells,
  117,533 flip-flops; alone it misses setup from an input port, below, timing); ``make
  ff-arrays`` has not been run since the context look-ahead and the chroma store (``fv_md_cla``,
  the second context register of 857 bits in ``fv_md_fin``, the two-entry chroma store of 2 Kbit
  in ``fv_md_crq``); region reuse in fv_md_breg is not built; the unit tests cannot check MBs that
  fall back to I_PCM (they refuse such frames); fv_md has no BRD_LAT parameter, which doc/md.rst
  (Ports of fv_md) lists.
- md: the chroma reads of the skip and direct candidates leave F's path only where the next
  MB's context arrives while F holds the current MB (doc/md.rst, Context look-ahead and chroma
  reads): the look-ahead is one MB and waits for fme to offer the next header. In the
  rows-in-turn order of the sensor-node configuration the next MB's context waits for the
  current MB's coding-final write-back, so there the reads stay on F's path; the sensor-node
  configuration has not been measured at a 100-cycle read latency, and its CFETCH return buffer
  keeps 32 beats (doc/mem.rst, sizes).
- md unit tests: their chroma model answers in 20 to 80 cycles (40 in the measurement phase),
  so the tests of the list do not measure the look-ahead at a 100-cycle AXI read latency; one
  run by hand with ``+md_crd_lat=160`` gave P 183.4 and B 184.8 cycles per MB (longest interval
  227 and 236, above the 200-cycle stage budget), and the top-level
  ``fv_venc_enc_lat100_multicam`` measures it (below).
- mc: sensor-node MBs with Bi in every quadrant take 193.8 cycles per MB with 100-cycle chroma
  reads (``fv_mc_sensor``; 6 cycles of margin under the 200-cycle stage budget).
- mc: the unit tests do not exercise FV_MRSP_DROP responses (aborted frames) or belt read
  latency beyond 8 cycles.
- nbr (neighbor context and motion-vector prediction, doc/nbr.rst): unit tests
  ``fv_nbr_multicam``, ``fv_nbr_sensor``, ``fv_nbr_break_all``. Not checked by them: the request
  timing of colr (t + 3) and colw (t + 5), ready independence from valid, the
  colocated buffer held full; PMV values of FIN = 0 answers are unspecified and not compared.
- ec: the packer does not suspend slices (no PK_* save and restore); it reserves ring space per
  slice, so a channel waits for space before its ring is full (group slices reserve three more
  rows at slot size; frame slices wait for an empty ring).
- ec: a slice larger than its ring (admitted to an empty ring, against the rule of
  doc/formats.rst, bitstream ring) holds the packing of every channel until CH_ABORT of its
  channel or a soft reset drops it; there is no suspension of the waiting slice.
- ec: the ABORT_DONE bound of doc/registers.rst (abort sequence, a slice waiting for ring space)
  is derived from the RTL's structure; its fixed part (400 core cycles) is an estimate with
  margin over the sum of the path's stages, not a count of every register on the path. The
  packer bench checks only the packer's part (``fv_nal_<config>_ring_abort``: the dropped
  report came 68 cycles after the abort multi-camera, bound 540, and 130 sensor-node, bound
  692, on one seed each). At the top level ``fv_venc_enc_big_slice_multicam`` and ``_sensor``
  check the whole bound for one case (a 48x32 noise frame's first slice of 1,190 bytes in a
  512-byte ring, M taken as the specification's 100 core cycles for the memory model's latency
  of at most 24 AXI cycles): ABORT_DONE read 155 and 210 core cycles after the CH_ABORT write,
  bounds 711 and 785, one seed each. No top-level test ends such a wait by CTRL.SOFT_RST: those
  tests write it only when the abort does not complete.
- ec: ``fv_venc_enc_stab_abort_multicam`` and ``fv_venc_enc_stab_bus_error_multicam`` count a
  frame as hitting the window between a slice's last ring response and its slice-table record
  write when sch_abort rises 7 core cycles or more after that response on AXI (the response's
  crossing and the ring writer's report, which the specification does not give in cycles) and
  the record never reaches AXI; on one seed each, 7 of 24 and 11 of 48 frames hit it.
- rc: the rate state now resets at IDR frames only (the table entry's IDR bit), but no unit
  test codes a non-IDR I frame (the fv_rc bench's I frames are all IDR frames).
- ec: fv_nal_join starts a row's staging reads only after the previous row's last chunk, so each
  row adds one read latency, and a row is packed only after its row record (no interface
  publishes vlc's written offset per slot, so the head row cannot stream while vlc writes it;
  see the slice-done latency under missed targets).
- ec: fv_nal_ring issues a burst's request only after the previous burst's last beat, so a
  full 256-byte block costs two cycles beyond its beats (8/9 of the beat rate multi-camera,
  16/17 sensor-node, doc/ec.rst, throughput and latency).
- ec: an overflowed row (RWF_OVF) that is the first row of its slice gets no dropped-slice
  report of its own: with sch's abort coming after the row's release, the packer sends one
  report with ABT = 1 and RLAST = 1 for the frame where doc/ec.rst (slice sequence) gives the
  slice's report (ABT = 1, RLAST = 0) and then the direct run-end report, so the frame has one
  report fewer (``fv_nal_multicam_ovf_first``, ``fv_nal_sensor_ovf_first``, failing on the
  beat-wide packer, the multi-camera one on the byte-wide packer too; dv/tests.known_fail). An
  overflowed row later in a slice drops the slice as specified (``fv_nal_<config>_err``).
- ec: ring write rate without back-pressure (``fv_nal_<config>_tput``, sustained figure: slices
  of 64 beats or more from their fifth beat; rows of up to 300 body bytes, the bench's read
  latency 2 to 30 cycles): beat-wide packer 0.193 beats per cycle multi-camera, 0.430
  sensor-node (byte-wide packer 0.053 and 0.114, about one byte per cycle). The target of one
  beat per cycle (doc/ec.rst) is missed (``fv_nal_<config>_tput_target``, another seed: 0.253
  and 0.422 beat-wide, 0.058 and 0.112 byte-wide; dv/tests.known_fail): each row still costs
  its record read, job set-up and first staging read latency, which the window includes.
- ec: a held ring fills to 2,553 of 4,096 bytes (multi-camera) and 657 of 3,072 (sensor-node)
  on the byte-wide and on the beat-wide packer, not to within one beat of full
  (``fv_nal_<config>_susp``, dv/tests.known_fail): slices are reserved at admission, not
  suspended.
- ec: the packer bench does not reach the queue-emptying part of a CH_CTRL.EN rise (it raises
  EN, as software does, only on an idle channel, so no record is queued at the rise), applies
  one reset per run, and measures throughput on random rows of at most 300 body bytes only.
- ec: the packer waits for a row record for every assigned staging slot and a RUN_LAST record
  for every run; sch therefore ends an aborted run at its current group's last MB (doc/sched.rst,
  run end), so an abort drains after at most one group of MBs (not measured in cycles).
- nbr: its unit testbench still builds aborted runs that end one MB after the abort in mid-row
  (dv/unit/nbr/fv_nbr_ut_frame.svh), where sch now ends them at the group's last MB.
- Every test of doc/testplan.rst with status planned is not written yet: at the top level the
  scheduling test of EDF and WRR (``fv_venc_sched_multicam``), the frame-error, interrupt and
  group-switch race tests, and make pnr.
- coverage: the encoding tests miss, accepted in dv/coverage/known_misses, the clamped center
  ``bin:cg_center.x_side_cause.bottom_x_frame`` (the panning tests clamp bottom centers by the belt
  only); the environment's self-test ``fv_env_sb_cover`` hits it against the model alone.
  ``bin:cg_center.cp_side.top`` and ``bin:cg_center.x_side_cause.top_x_belt`` are hit by
  ``fv_venc_enc_big_slice_sensor`` (48x32 noise). Line and branch coverage of the RTL from ``make
  test``: 97.6% of lines and 98.8% of branches (``make coverage``, in the eight-core clean-clone run
  of ``.ci/run`` of this tree; the top-level tests on the shared models carry no line points), every
  unit folder at 93.3% of lines (rtl/ec) and 95.9% of branches (rtl/sched) or more.
- Clamped-center cover points left_x_frame and top_x_frame: not hit by fv_env_sb_cover; the
  model's search does not produce them on its content (reason in dv/tests/fv_env_cov.bins), and
  they are neither shown reachable nor excluded.
- End-to-end scoreboard: frames that end with FSTAT STAGING_OVERFLOW, and the row staging
  slots, are not checked. Frames planned to end with BUS_ERROR, ABORTED or NEED_IDR are checked
  (code, a published prefix of their slices, nothing published past RING_END); their
  reconstructions are not compared, and the client and address of a bus error are the test's
  to check (``fv_venc_enc_bus_error_multicam``).
- ``fv_venc_enc_bus_error_multicam``: each injected error hits its frame's first bursts of the
  client, so every failed frame published no slice (BYTE_COUNT 0); the rule that a failed frame
  publishes only a prefix of its slices is exercised with published slices by the aborts of
  ``fv_venc_enc_abort_multicam`` only (1 and 2 slices of 12). The faulty channel's P frames
  (testsrc2 at 48x32) are all P_Skip; the test requires inter MBs of the clean channel only.
- ``fv_venc_enc_abort_multicam``: ABORT_DONE was serviced 13,370 and 4,675 core cycles after
  the CH_ABORT writes (P and I frame of 32x192, best-effort frames of another channel between
  them); the drain is checked as at most two groups' slices published, not in cycles (the
  specification gives none).
- Rate control: doc/rc.rst and doc/algorithms-coding.rst state no tolerance of the coded size
  against the target bit rate for CBR or VBR (a gap in the specification);
  ``fv_venc_enc_rc_multicam`` prints the coded bits per MB against the target and checks none.
  In its run (seven P frames of 48x64, a scene change at frame 4, target 160 bits per MB) the
  CBR channel's P frames averaged 230.0 bits per MB and the VBR channel's 85.4 (the fixed-QP
  channel's 85.8): with K = 32 the row QPs follow the buffer about three frames late, which
  eight frames of 12 MBs cannot settle.
- Rate control at the top level runs in the multi-camera configuration only
  (``fv_venc_enc_rc_multicam``); CBR and VBR of the sensor-node configuration are exercised by
  the rate-control unit tests (``fv_rc``, ``fv_rc_narrow``) only.
- ``fv_venc_enc_soft_rst_multicam``: CH_BS_WR_PTR returns to 0 with the core, so slices of a
  frame cut by the soft reset that are published after the last ring read before the CTRL
  write are not seen; the drain check allows 16 AXI cycles after the CTRL write completes for
  the request's crossing (the specification gives no figure).
- The cycle watchdog cannot catch a hang inside a call that consumes no simulated time (model
  calls over DPI-C, ffmpeg); the test runner's time-out catches it.

Weaknesses
==========

- sched: a best-effort channel with CH_STG_SLOT_CNT 4 ends its run at every four-row group whose
  next group has four rows (doc/sched.rst, run end): its WRR turn is one group whatever its
  quantum, and each such group costs a resumption (descriptor slot read, table write, a new tag,
  and with DBF_IDC 0 the deblocking save and restore); the cost has not been measured in make
  perf, whose channels have eight slots.
- sched: while a best-effort run holds its group's last MB for slots that its full ring keeps,
  another best-effort channel waits too, until a real-time frame waits or the held run's groups
  reach its quantum (then the run ends there); with a large quantum a best-effort channel whose
  ring software does not read delays the other best-effort channels that long
  (``fv_venc_enc_held_abort_*`` checks exactly this with quantum 255).
- sched: best-effort runs hold at most two of the four frame tags (doc/sched.rst, tag reserve).
  Two best-effort runs whose rings software leaves full therefore stop every other best-effort
  channel until one of those rings is read (``fv_venc_enc_rt_tag_multicam``: channels 2 and 3
  start only after the rings of channels 0 and 1 are read), and while an older best-effort run
  still holds its tag a running best-effort run continues past its quantum, because the frame
  that waits for it does not count as waiting (doc/sched.rst, waiting frames). The throughput cost
  with rings that software reads in time has not been measured on its own (``make perf`` runs one
  channel at a time).
- sched: a real-time frame never waits for a tag held by a best-effort run, but it still waits for
  tags held by real-time runs, without bound when their own rings stay full.
- sched: while a best-effort choice is held back by the tag reserve the start engine pre-checks
  other descriptors, so a real-time frame that the arbiter does not offer yet may start one
  pre-check (about 14 cycles) later.
- sched, sensor-node: switch points are group boundaries and sensor-node codes the four rows of
  a group in turn, so a real-time frame rung early in a best-effort group waits for the rest of
  the group, several one-row slices: 24,638 to 26,486 cycles after the doorbell in
  ``fv_venc_enc_rt_tag_s16_sensor`` (within 833 of the group's end). The tests measure from the
  end of the group in progress, as doc/sched.rst (real-time start latency) states the rule; the
  requirement's bound with four best-effort channels applies to multi-camera, the configuration
  with eight channels.
- command processor unit test, phase tags: its nal model withholds the best-effort runs' RLAST
  slice reports but lets slot frees through, so the held frames keep asking to resume (a full
  ring also stops the frees); the quantum check accepts either outcome when a best-effort tag
  comes free inside the issue window of the group's last MB, and the case of a waiting frame
  that does not count for lack of a tag is reached at sensor-node only in phase wrr on some
  seeds.
- ``fv_venc_enc_rt_tag_sensor`` and ``_b_sensor``: sensor-node has two channels, so these run one
  best-effort channel with CH_STG_SLOT_CNT 16 preempted group by group rather than four or two
  best-effort channels; with the tag reserve both stop after two runs and differ only in frame
  height.
- sched: a continuing best-effort run holds its group's last MB until the belt offset of the
  group is final, so that MB enters the pipeline later than before by the wait (0 at
  multi-camera in every top-level run, up to a few hundred cycles at sensor-node, where d16
  leaves out only the last 8 MBs); ``make perf`` measures the throughput with this hold.
- sched checker: a_be_rdy_new allows ``seq_grp_rdy`` one cycle of lag behind the slots in use
  (the flag is registered), so a flag wrong for exactly one cycle passes; a_be_cand_rdy and
  a_be_start_rdy fire in no test of ``dv/tests.list`` and no planted fault of ``dv/mutants``
  exercises them: they were seen to fire only on hand-broken copies of the RTL (not committed),
  a_be_start_rdy only with the unit testbench's slot frees slowed. a_be_gwait and the probe of
  ``fv_venc_enc_rt_start_p_*`` name the sequencer's state codes (Q_GWAIT = 1, Q_EMIT = 5): a
  re-encoding of that state would leave them judging the wrong cycles.
- ``fv_venc_enc_rt_start_p_sensor``: worst real-time start 1,478 cycles after its reference
  point against the 1,500 (the real-time frame's first MB waits for a src slot, about one MB
  fetch on the 64-bit port at 100-cycle reads); another seed may exceed it. The requirement
  states the figure with four best-effort channels, that is for multi-camera. The sensor-node B
  frames of that test are mostly intra (163 of 192 MBs) and few partitions are bi-predicted.
- ``fv_venc_enc_rt_held_ring_*``: one seed per variant; the noise frames code every MB as
  I_PCM, so the residual CAVLC path is hardly exercised; the doorbell point is found as a
  4,000-cycle gap in the best-effort channel's source reads (the largest gap between its earlier
  reads was 172 cycles); the exact stop point of the best-effort run relies on the ring admitting
  one row slice at a time.
- command processor unit test, phase held: its real-time start bound (123 cycles at
  multi-camera, 137 at sensor-node) is summed from the latencies of doc/sched.rst with 16 cycles
  of slack, and holds the models' ready signals high during the start; the RING_STALL report of
  that phase is made by the testbench, not by a model of the packer.
- CAVLC: the clear of the per-channel row counter SEQ at a ``CH_CTRL.EN`` rise (fv_vlc input
  ``sch_reg_ch_en``) is not exercised by any test: ``fv_vlc`` holds the input high and no
  top-level test re-enables a channel and compares staging headers.
- Soft reset at the top level: ``fv_venc_top_rst_*`` checks that no AXI burst starts during
  the drain; ``fv_venc_enc_soft_rst_multicam`` (a frame of each of two channels in flight)
  checks that no write beat with a strobe set is taken on AXI later than 16 AXI cycles after the
  CTRL write completes (the specification gives no figure for the request's crossing), the
  registers after the reset and a bit-exact restart. Neither records whether a write burst was
  in its data phase at the reset, so the WSTRB-zero completion of such a burst is checked only by
  the memory-port unit test (phase drain) and the bound assertion a_drain_wstrb of fv_mem_chk.
- ``fv_venc_enc_held_soft_rst_*`` and ``_pre_*``: at the CTRL.SOFT_RST write the best-effort
  channel waits for ring space and the other channel is idle or not started, so the write-strobe
  drain check sees no write beat after the write (0 in every run); those tests check the
  reset's completion, the registers after it and the restart. ``fv_venc_enc_held_abort_*``: reads
  of an aborted frame not yet issued complete inside the block, so their check that no source
  byte of the rows after the aborted run is read on AXI cannot see a group coded after the abort;
  the row-record count (no row record of those rows before ABORT_DONE) does.
- Reference model: its staging-slot image follows an earlier revision of doc/formats.rst in
  places; the scoreboard compares byte streams and reconstructions only, not staging slots.
- Sensor-node: coding rows in turn makes every P and B MB wait for its left neighbor's mode
  decision (doc/architecture.rst); its throughput is bounded by that dependence.
- Coverage counts only elaborated code: generate branches that no tested configuration selects
  carry no point. --coverage-line is in every unit and top-level sv build: builds about a third
  slower, simulation about 1.7 times slower on a unit test; UNOPTFLAT is waived in those builds
  (dv/coverage/fv_cov.vlt), where line points make Verilator report false loops.
- Verilator checks no X: the checkers' "no X on valid" rules cannot fire in Verilator runs; the
  random initial state is the substitute until the gate-level check runs.
- Verilator evaluates ``$stable`` and ``$past`` wrongly inside generate loops of more than one
  iteration: the checkers that need them per element are written without them.
- Refinement to fractional handoff: one belt block per write (doc/interfaces.rst, FV_RFG).
- Top-level descriptor test: SKIPPED_LATE, the non-IDR size check and STAGING_OVERFLOW are not
  exercised; its valid frames are IDR frames of at most 64x48 pixels.
- CH_STATUS.DESC_EMPTY after a soft reset with CH_DESC_HEAD not 0 is not specified and not
  checked.
- Top-level tests start with test_en = 1 for two PCLK cycles in reset: two-state simulation
  gives no falling edge to a reset net that starts at 0, and test_en bypasses the reset
  synchronizers so that every reset net sees one.
- Packer path test: without the packer top, a NAL unit of ``fv_vlc_pack`` is one row's body with
  rbsp_trailing_bits; the row join (skip runs, carrier mb_qp_delta, I_PCM alignment) is not
  tested.
- ``fv_vlc`` runs in the multi-camera configuration only; ``fv_vlc_pack`` with the 128-bit,
  three-channel parameters only.
- Deblocking unit test: error responses (SLVERR, DECERR), aborted frames and frames wider than 6
  MBs or taller than 8 rows are not exercised.
- B frames with one picture in both lists at the top level (``fv_venc_enc_dbf_pic_*``): the
  content gives 6 (multi-camera) and 28 (sensor-node) segments between an L0-only and an
  L1-only block of the one picture, but only 1 (sensor-node) and 0 (multi-camera) between two
  bi-predicted blocks, so the rule for two MVs of the same picture is checked at the top level on
  one segment; the deblocking unit tests cover it (doc/testplan.rst).
- Outstanding writes per memory-port client (``fv_mem_chk`` a_wr_oq_max, a_wr_out_max): the
  order-queue bound ORD_DEPTH + 1 is reached by RECW and STGW in
  ``fv_venc_enc_abort_recw_sensor`` (a copy with the bound lowered by one fails there); the
  request bound ORD_DEPTH + 3 is not reached by any test (dbf issues one burst at a time, peak
  ORD_DEPTH + 2; at multi-camera its 16-entry tag FIFOs hold RECW and DBSV to 16).
- Late write responses (``fv_venc_enc_abort_late_b_*``, ``fv_dbf_late_b*``): the top-level test
  bounds ABORT_DONE only by 100,000 cycles after the latency returns to normal (it came before the
  latency returned in every run); it exercises the RECW tag FIFO only, not DBSV (no preemption or
  save in its input), and its sensor-node line cannot reach the 16-entry limit (the memory port
  allows 7 there). The deblocking unit test reaches 16 on RECW and DBSV with at most two tags
  outstanding at once, not three or four.
- Source fetch: the latencies of doc/src.rst and the look-ahead of four MBs are not checked by
  its unit test.
- Rate control: a resumed run's requests (FRM0 = 0 under a new tag) are specified in
  doc/rc.rst but not exercised by its unit test; the unit test's check that some request waited
  for the size of G - 32 depends on the seed (seed 66 does not reach it).
- Memory-port unit testbench: not checked are the bucket refill by a CH_REG_DEPTH write, that
  local completions are not charged, mem_sch_err_merged saturation, that a frame's report
  carries its first error in time (the bench checks that it is one of the frame's error
  bursts, exactly one per frame), the latency table rows other
  than the local completion, and the moment a CH_QOS change takes effect; a request already in
  the port at its frame's abort is checked only as completed locally or matched on AXI.
- Testbench code (dv/unit, dv/tests, dv/env) is not lint-clean under Verilator -Wall and slang
  -Weverything (unused class members, sign conversions, constructor arguments named like
  members); the lint target covers the RTL.
- refc, ideal memory: multi-camera P 256 and B 320 cycles per tile column with every tile row in
  the frame (budget 800); sensor-node P 96, B 192 (budget 200), measured by ``fv_rfc_multicam``
  and ``fv_rfc_sensor`` (``make test``).
- refc: the next segment's first fill read and write can come while the previous segment's
  last MBs still read only where NTC >= 3K + 2 (doc/belt.rst, Group switch), which the sensor-node
  B belt meets and the multi-camera P and B belts and the sensor-node P belt do not within the
  belt stores of the requirements (they would need 35, 26 and 11 tile columns); a smaller K or a
  column-0 buffer outside the ring would be needed and is not specified. So the group-switch race
  of the requirements is reached at multi-camera only through its padding positions, and the
  switch costs the fill of columns 0 .. K after the last release. Reads of the old segment
  issued after the next segment's first fill write: P 0, B 0 (``fv_rfc_multicam``); P 0, B 225
  (``fv_rfc_sensor``), B 1,046 (``fv_rfc_sensor_srd_partial``).
- Verilator 5.052: nonblocking writes to one interface signal from a module process and from a
  class (virtual interface) lose the module's write, and several variable part-select writes to
  one vector in a time step keep only the last; testbenches drive each signal from one place.
- Command processor unit test: EDF order is checked at multi-camera only (two channels never
  offer two real-time candidates at once); T_START is checked to within one tick; HDR of a
  resumed run's table entry (0), RUNF and FRMF of rows-in-turn row events after the first, DEP
  with DEPV = 0 and CH_REF_BYTES after a frame that did not end OK are not stated by the
  specification and not checked; soft reset, FME_ON = 0 and a failing status write are not
  exercised.
- Coarse search: at sensor-node the level clamp never decides a center (the belt interval is a
  point in P and cannot straddle the level bound in B), and the horizontal level clamp never
  decides one in either configuration; both act only on extreme predictors in the unit test.
- Line length (100 columns) is not checked by a tool; the format check does not enforce it.

Missed targets
==============

Measured by ``make perf`` (dv/tests_perf.list, 1280x720 IDR and P frames of a panning texture,
one-row slices, multi-camera):

- Slice-done latency (``fv_venc_enc_perf_multicam``): worst 4,070 core cycles from the last
  MB's coarse-search entry to the SLICE_DONE interrupt, target 2,500 (with the packer at one
  memory beat per cycle). IDR frame mean 3,188.6, worst 4,070 (about 3,000 for the first rows of
  a group, 3,400 to 3,500 for the fourth); P frame mean 1,506.4, worst 1,770. The packer still
  starts a row only after its row record and after the previous row's last chunk, so the read
  latency and a row's whole packing follow the row's last MB (doc/ec.rst, throughput and
  latency).
- ``fv_venc_enc_perf_b_multicam`` (I, P two texture steps later, then the B frame between them,
  L0 the I frame and L1 the P frame; beat-wide packer, md's context look-ahead): the B frame
  codes at 1280x720 bit-exact with the model and ffmpeg; slice-done latency I mean 3,195.8 worst
  4,085 (missed), P mean 1,517.4 worst 1,907, B mean 1,743.2 worst 2,064 (met); cycles per MB I
  185.7, P 224.8, B 259.5 (the B frame alone above 240), 223.3 over the three frames (met).
- ``fv_venc_enc_perf_group_multicam`` (one-group slices): slice-done latency I mean 3,365.8
  worst 4,044 (missed), P mean 1,708.5 worst 1,790 (met); 205.2 core cycles per MB; bit-exact.
- ``fv_venc_enc_perf_frame_multicam`` (frame slices on a real-time channel): slice-done latency
  I 4,031 (missed), P 1,735 (met); 205.1 core cycles per MB; bit-exact.
- ``make perf`` on this tree before the line buffer's registered write port, which adds no cycle
  to the deblocking filter's states (``fv_dbf`` 126.7 cycles per MB before and after; every line
  of dv/tests_perf.list, one run at two jobs, 20 December; the P frame of
  ``fv_venc_enc_perf_b_multicam`` 224.8): the figures above and below
  stand within 0.2 cycles per MB and a few tens of cycles of latency:
  ``fv_venc_enc_perf_multicam`` 205.3 (I 185.7, P 224.9), slice-done I worst 4,070, P worst
  1,787; ``fv_venc_enc_perf_b_multicam`` 223.2 (B 259.3); ``fv_venc_enc_perf_lat100_multicam``
  232.5 (I 202.2, P 262.8), slice-done I worst 5,128, P worst 2,046;
  ``fv_venc_enc_perf_b_lat100_multicam`` 247.1 (P 262.8, B 276.4), I worst 5,068;
  ``fv_venc_enc_rt_start_perf_multicam`` worst 321; ``fv_venc_enc_regul_perf_multicam``
  100.31%, 101.12%, 101.83%, 101.82%; ``fv_venc_enc_perf_sensor`` 441.2 (no sensor-node target).
- Regulators at low ``CH_REG_RATE`` (``fv_venc_enc_regul_low_multicam`` and ``_sensor``, make
  test; one channel alone, ideal memory, IDR and P frames of 32x32): the requirement's 5% below
  the byte budget is missed below the rates where the gain g of doc/mem.rst reaches 0.95 r
  (CH_REG_RATE 150 multi-camera, 80 sensor-node). Share of the budget over the span of the
  channel's requests: multi-camera 59.55% at 32 and 82.49% at 64 (g / r 59.38% and 82.81%),
  sensor-node 81.35% and 92.97% (81.25% and 93.75%); at 150 / 80 92.52% and 94.44%, a request
  waiting in 91.60% and 96.72% of the span (the frames leave gaps), 101.01% and 97.65% over the
  cycles with a request waiting. Fullest 10,000-cycle window 84.48% to 103.68% (at most 105%,
  met). A burst of the maximum length is 41% / 20% of the budget at rate 32, so a regulator of
  whole bursts cannot keep every window at most 5% above the budget and the sustained share
  within 5% below it; splitting the bursts of low-rate channels is not built. The share over the
  cycles with a request waiting reads above g / r, because a debt is partly paid in cycles
  without a request, so its 105% check is weaker than the window check.
- At a 100-cycle read latency (100 AXI cycles from the AR transfer to its first R beat, no
  back-pressure), ``fv_venc_enc_lat100_multicam`` (make test; 512x64, 32 x 4 MBs, one-row
  slices, panning texture, IDR, P, B; steady state from the luma tile writes of the middle half
  of each frame's MBs) measures I 197.5, P 200.7, B 206.2 core cycles per MB (target 240, met;
  before md's context look-ahead and the 128-beat CFETCH buffer: P 346.4, B 357.5). Its whole
  frames, T_END - T_START of a 128-MB frame with pipeline fill and drain, take 212.1, 252.5 and
  284.6 cycles per MB.
- Cycles per MB at 1280x720 with the memory model's defaults (1 to 24 AXI cycles of read
  latency, READY 70%), ``fv_venc_enc_perf_multicam`` after md's context look-ahead and the
  128-beat CFETCH buffer: 205.2 over IDR + P (I 185.7, P 224.7; before them 216.7, I 186.9, P
  246.6), target 240 met by both frames; with the B frame (``fv_venc_enc_perf_b_multicam``)
  223.3 over the three frames, B 259.5 (before: 236.3, B 275.3), the B frame alone above 240.
  Luma reference reads: 978.5 bytes per MB on the panning P frame (target 1,100, met).
- Cycles per MB at 1280x720 at a 100-cycle read latency (every read answered 100 AXI cycles after
  its AR transfer, no back-pressure): ``fv_venc_enc_perf_lat100_multicam`` 232.6 over IDR + P
  (I 202.2, P 263.0), ``fv_venc_enc_perf_b_lat100_multicam`` 247.3 over I, P and B (B 276.6),
  target 240: the I + P average meets it, the P and B frames alone and the three-frame average
  do not. Both tests fail (dv/tests.known_fail): the three-frame average, and the slice-done
  latency of the IDR frame (worst 5,128 and 5,068 cycles, target 2,500; P worst 2,046 and 2,302,
  B worst 2,289, met). The 512x64 frames of ``fv_venc_enc_lat100_multicam`` reach P 200.7 and
  B 206.2 at the same latency, and the I frame also slows at 1280x720 (202.2 against 185.7
  with the defaults) although md reads no chroma for it, so another latency-bound path at
  1280x720 remains. It is not the CFETCH return buffer: a trial build with 256 beats (not kept)
  gave the same I 202.2 and P 263.0.
- What sets the P and B MB period at a 100-cycle read latency, from handshake counters in scratch
  builds (not kept) of ``fv_venc_enc_perf_b_lat100_multicam`` with a 1280x192 frame (I 204.1, P
  244.0, B 258.9 core cycles per MB there), steady-state P MBs:

  - Downstream of md: md offers its tq header and waits about 108 cycles per MB for tq to take
    it; tq waits about 109 cycles per MB for mc's header. mc starts an MB's luma reads and
    chroma fetch when it sees md's header offered (doc/mc.rst), and its header to tq follows
    about 219 cycles later (first chroma beat about 141 cycles after the first request, the
    beats, then about 40 cycles of interpolation and writes); tq then runs the MB in about
    107 cycles. md offers its next header only after tq has taken the previous one, so mc's
    fetch of an MB overlaps only part of tq's work on the MB before it.
  - In md: L's Intra4x4 loop of MB n + 1 starts about 26 cycles after L's decision of MB n,
    because F takes MB n + 1 only after its push of MB n and then copies the source (27
    cycles) before it starts; F's start to push takes about 176 cycles on a P MB and the loop
    189 cycles, so md's own period is about 205 to 215 cycles per P MB.
  - Upstream of md: fme's next header waits about 37 cycles per P MB for md's F (fme starts
    an MB only once its offered header is taken, doc/fme.rst). A one-entry header register
    in md (trial build, not kept) removed that wait but left the period unchanged: 1280x192 P 244.3,
    B 257.9; 1280x720 (make perf) ``fv_venc_enc_perf_lat100_multicam`` P 263.2,
    ``fv_venc_enc_perf_b_lat100_multicam`` P 263.3, B 274.2, 246.6 over the three frames, and
    the worst I slice-done latency rose to 5,317 and 5,314 cycles (one MB more in flight).
  - Not the belt fills: FILL and SRC return buffers of 128 beats (trial, not kept) left the
    1280x192 P frame at 246.2 and B at 264.6, although the FILL requests then waited less for
    the port.

  Reaching 240 at this latency needs mc to see an MB's motion earlier than md's tq header
  offer, or md's F to take and copy the next MB while it finishes the current one; neither is
  built.
- ``fv_venc_enc_perf_sensor`` (352x288 IDR + P; the requirements state no sensor-node figure,
  so it only prints) passes since md's region reads: 443.8 core cycles per MB (I 307.0, P 580.7),
  739.6 luma reference bytes per MB on the P frame, slice-done latency worst 5,174 cycles (IDR
  frame; P frame worst 1,933).
- Real-time start latency (``fv_venc_enc_rt_start_perf_multicam``, make perf: four best-effort
  channels of three 512x64 IDR frames each, one group per frame, quantum 1, reads answered 100
  AXI cycles after their AR handshake, a 32x32 real-time frame rung at a seeded point of each of
  the 12 groups: five in the middle, six in the group's last 1,500 cycles, one between groups):
  T_START at most 321 core cycles after the end of the best-effort group in progress at the
  doorbell, or after the doorbell when none was (bound 1,500, met; at most 171 with the 256x64
  frames of ``fv_venc_enc_rt_start_multicam`` in make test). 512x64 is the largest frame that
  the encoding tests' channel helper holds (128 MBs), not 1280x720.
- Real-time start latency with quantum 2 (``fv_venc_enc_rt_start_q2_multicam``, make test: four
  best-effort channels with quantum 2 and two 256x128 IDR frames each, two groups per frame,
  100-cycle reads, a real-time doorbell in the last MBs of 13 of the 15 groups before the last,
  none in a group that follows a doorbell rung after the previous group's end, two of them 45
  and 90 cycles after the end of a frame's first group): T_START at most 260 core
  cycles after the reference point (bound 1,500, met); the two rung after a group's end come
  31 and 76 cycles into the continuing run's next group, which starts 14 cycles after the
  previous group's end, and start 246 and 259 cycles after that group's end.
- ``make perf``'s regulator measurement ``fv_venc_enc_regul_perf_multicam`` (ten frames on each
  of four channels, CH_REG_DEPTH 64), run alone through ``dv/tests_perf.list`` (``make perf``'s
  -O1 build): fullest 10,000-core-cycle windows 100.31%, 101.12%, 101.83% and 101.82% of the
  budgets (CH_REG_RATE 176, 224, 288, 352).
- Regulators (``fv_venc_enc_regul_multicam``, make test, two frames on each of four channels,
  CH_REG_DEPTH 64): the fullest 10,000-core-cycle window of each channel held 100.31%, 101.12%,
  101.83% and 101.35% of its budget (CH_REG_RATE 176, 224, 288, 352), within the requirements'
  5%. The test reads the 5% as no window above 105% of the budget and the fullest window at
  95% or more: the channels take turns in the pipeline, so a window in which a channel is not
  being coded holds far less than its budget (down to 16 bytes), which no regulator can change.
- Regulators with an always-ready AXI memory and noisy 48x48 frames (``fv_venc_enc_regwin_*``,
  make test): fullest windows 104.26%, 103.31%, 97.99% and 87.85% of the budgets in
  multi-camera (the rate-352 channel shares the pipeline and does not reach its budget),
  103.68% and 102.86% in sensor-node (CH_REG_RATE 176, 224). The bound of doc/mem.rst
  (regulators) holds at the AXI address transfers only while AWREADY and ARREADY stay high: an
  interconnect that stalls them can release up to eight queued requests of a channel together.
  Below CH_REG_RATE 299 (multi-camera) / 150 (sensor-node) the bucket gains up to 14 / 7 1/256
  byte per cycle less than the rate (at 176 in multi-camera 170), the price of a 512-byte burst
  in a budget whose 5% is smaller than the burst.
  AxQOS matched CH_QOS on every burst of that run.
- ``fv_venc_enc_axi_limits_multicam`` fails: with 300 to 400 AXI cycles of read latency and
  four channels coding 64x48 frames, at most 20 reads were outstanding on AXI (limit 32, never
  exceeded) and 16 writes (reached, never exceeded); since the read slots were never all taken,
  the drain of reconstruction and bitstream writes under a read flood (write rate, longest wait
  of a reserved write) was not measured. Not analysed: the reads of one frame's clients may be
  bounded below 32 by their return buffers and order queues (doc/mem.rst, sizes; the run's
  reads averaged under two beats), in which case the stimulus, not the port, must change (more
  channels or clients reading at once). AxQOS matched CH_QOS on every burst of that run.

Timing against the clocks of the requirements with syn/fv_venc.sdc and syn/fv_unit.sdc (ports:
a quarter period maximum and 0 minimum delay, BUFx2_ASAP7_75t_R drive, 3.898 fF load; clock
uncertainty 5 % of the period for setup, 20 ps for hold), data paths only (the recovery and
removal checks of the unbuffered reset nets wait for the layout flow, syn/sta.tcl), ideal
clocks, no buffering of high-fanout nets and no hold repair (both come with the layout flow);
setup at the slow corner, hold at the fast corner:

- Netlists: a complete bottom-up ``make synth SYNTH_CONFIGS=multicam SYNTH_JOBS=3`` run (every
  unit and the top level synthesized with its instance's parameters, about two hours at three
  jobs on a loaded machine, fv_md most of it, both corners timed) of the tree before the tag
  reserve (doc/sched.rst) and the deblocking filter's tag-FIFO wait and registered line-buffer
  write port (doc/dbf.rst); then fv_sch_cmd, fv_dbf and fv_nal, the units whose RTL changed
  since, synthesized again by the same ORFS step with the other units' netlists kept (a run's
  stamp covers every source of the configuration, so ``make synth`` itself would have
  synthesized all of them again), and the assembled design timed again by the OpenSTA and
  summary steps of syn/fv_synth.py. The sensor-node configuration is not synthesized.
- A first re-synthesis of fv_dbf with the tag-FIFO wait alone missed setup by -13.7 ps (32
  endpoints), from the state register through the write-address multiplexer of the line buffer,
  whose last gate drove the write addresses of all 32 macros (160 fF); the tree before had
  +76.1 ps on that path. The line buffer's write port is now registered (doc/dbf.rst), and that
  path is no longer among the worst 2,000 core_clk endpoints of the assembled design.
- Assembled design, setup (slow corner): core_clk +40.1 ps (inside tq, u_mbdp.u_fwd4's output
  valid into the quantizer's product registers), axi_aclk +1,397.6 ps (m_axi_rvalid to the R
  FIFO), PCLK +6,029.2 ps; no violating endpoint among the worst 2,000 of each path group. No
  endpoint inside fv_sch_cmd, fv_dbf or fv_nal is among the worst 2,000 core_clk endpoints, so
  each has more than +294.3 ps (the 2,000th); those three units were not timed alone with
  their new netlists (the units-alone figures below are of the netlists before). Every
  crossing constraint found its registers and no path between two domains runs outside the
  crossing cells.
- Assembled design, hold (fast corner): misses at core_clk -22.0 ps, axi_aclk -5.8 ps and PCLK
  -1.5 ps: registers into the fakeram or fakeregfile inputs (the macros' 50 ps hold time is
  above a flip-flop's clock-to-output) and input ports (AXI inputs into the R FIFO's registers,
  PENABLE into the APB slave's state); no miss between standard-cell registers. These need
  hold buffers, which the layout flow inserts after clock-tree synthesis; ``make pnr`` has not
  run.
- Units alone with syn/fv_unit.sdc (syn/sta.tcl on each netlist of that run), worst setup slack
  (slow corner) / hold slack (fast corner), ps: md -112.3 / -62.8, fme +243.0 / -62.8, ime
  +339.6 / -10.0, rfn +490.0 / -11.6, rfc +196.4 / -27.0, tq_mb +40.1 / -62.8, mc +323.3 /
  -44.9, dbf +76.1 / -62.8, vlc +505.9 / -62.8, nal +228.1 / -62.8, nbr +401.3 / -18.6,
  mem_port +486.2 / -28.6 (its clk domain only; the AXI side is timed in the assembled design),
  sch_regs +1,022.7 / -12.0 (likewise), sch_cmd +20.3 / -62.8 (from the sch_reg_soft_rst input
  port), src +635.4 / -44.9, rc +634.9 / -21.8. Every unit misses hold: input ports into
  registers (the 0 minimum input delay with no neighbour's clock-to-output) and registers into
  the macros (as above). md misses setup alone (total negative slack -1,750.6 ps), every
  violating path from the input port fme_md_hdr_valid, with the quarter period of input delay,
  into the Intra4x4 prediction registers (u_l.u_i4.md_i4_p_pred_q): about 1.5 ns of md's logic
  behind an unregistered input; from fme's register the assembled design meets. Not mended:
  the port's fan-in into the I4 predictor would need a register stage in md.
- fme alone (``make synth SYNTH_TOP=fv_fme SYNTH_F=rtl/fme/fme.f SYNTH_SDC=syn/fv_unit.sdc``,
  slow corner): the worst setup path, +243.0 ps, is a read-address bit of the region banks, one
  gate driving the read addresses of all 90 macros (450 fF, a 3.2 ns transition before
  placement); it meets only because nothing else is on that path, and it waits for the layout
  flow's buffering (not run). The write inputs of the banks have their own register copies
  (doc/fme.rst, Input buffers).
- The crossing check of ``make synth`` classifies a path between two clocks as covered by the
  name of the register it starts at (the crossing cells' registers); a register of another
  module with one of those names would pass unnoticed. The asynchronous FIFOs and the
  handshakes each get one bound (2000 ps), not one per direction.
- The summary's paths between units are taken from the worst 2,000 endpoints of each path
  group; a path between units with more slack than those is not listed.

Flip-flop registers above 4 Kbit (``make ff-arrays``, both configurations; the memory passes of
the synthesis flow leave them as flip-flops). Each belongs behind the RAM wrappers or needs a
reason to stay in flip-flops:

- md, fv_md_breg (two instances, u_f.g_list[0] and [1]): the row registers
  g_buf.g_row[].g_used.g_chunk[].chunk_q, 9,216 bits each, both configurations.
- fme, fv_fme_win (u_frac.u_seq.u_win): cp_buf, 8,192 bits (multi-camera), 6,144 (sensor-node).
- sched, fv_sch_regs_apb (u_sch_regs.u_regs_apb): the channel register words
  g_ch[].g_reg[].word_q, 7,424 bits (multi-camera; under 4 Kbit with the sensor-node
  configuration's two channels).
- md, fv_md_pst (u_f.u_pst): g_yu[].q, 6,144 bits, both configurations.
- rfn, fv_rfn_load (u_load): shd, 4,600 bits, both configurations.

Checks not yet run
==================

- coverage: the shared whole-encoder models of the top-level tests (kind top in dv/tests.list:
  the register, descriptor, reset-under-traffic and encoding tests) carry covergroups but no
  line points: line points slow the whole encoder's simulation about fourfold. The RTL's line
  and branch figures come from the unit tests and the reset smoke tests ``fv_venc_reset_*``
  (their own whole-encoder builds, with line points); see the coverage line above for the
  figures of ``make coverage``.
- reset smoke tests: ``fv_venc_reset_*`` keep their own harness and whole-encoder build
  (tb_fv_venc_reset; two of the four whole-encoder builds of ``make test``): it drives the AXI
  response payloads at random while their valids stay low, where tb_fv_venc_top serves the AXI
  port with the memory agent, and the test class is written against that harness's interface.
- CI time: ``.ci/run`` (make lint test elab coverage formal mutants) on a clean clone of this
  tree's RTL and tests on the eight-core machine, with the last OpenSTA steps of a synthesis run
  beside it for its first minutes: 1,457 s (lint 97 s, test 957 s with 211 passed, 0 failed and 7
  known failures, elab 121 s, coverage 3 s, formal 2 s, mutants 273 s with 29 killed and 1
  waived), under the half-hour aim of the requirements. An earlier run of the same tests (before
  the line buffer's registered write port) beside a ``make perf`` run and three synthesis jobs
  took 2,037 s. Not measured on this tree: a run on two cores (an earlier
  tree, with fewer tests, took 3,323 s there).
- Top-level test times (``make test`` in a six-core run of an earlier tree): the 37 tests on the
  shared models take 556 s of run time together; the longest are ``fv_venc_enc_ipb_mix_sensor`` 49
  s, ``fv_venc_regs_multicam`` 48 s (every register of eight channels through the APB port at the
  stated PCLK, its check's content) and ``fv_venc_enc_rc_multicam`` 40 s. The two shared models
  built in 213 s (multi-camera) and 186 s (sensor-node), the reset smoke tests' builds in 172 s and
  160 s. No test's content was cut: the time goes to the whole encoder's per-cycle evaluation, which
  the shared models run at -O1 without line points. The longest unit tests (build included) are
  ``fv_md_multicam`` 147 s, ``fv_md_sensor`` 141 s and ``fv_md_multicam_b8bi`` 134 s.
- Test runner memory bound: peak resident sizes (largest process, /usr/bin/time -v and the
  runner's own count) of a whole-encoder build 1,209 MB (shared multi-camera model at -O1;
  1,094 MB at -O0) and 2,218 MB for the reset smoke test's build with line points, of a
  whole-encoder run 67 to 68 MB (encoding tests) and 14 to 33 MB (register, descriptor and reset
  tests). The runner reads the available memory once, at its start; it does not follow what
  other users of the machine take during the run.
- mutants: ``make mutants`` (doc/mutants.rst) runs the 30 drawn faults of dv/mutants/mutants.tsv
  in .ci/run: 29 killed, 1 waived (fv_dbf_mem, unreachable from fv_dbf; no eqy proof run), in
  248 s at 6 jobs and 732 s at 2 jobs in the runs above; mutant 9, whose killing test
  ``fv_venc_top_desc_sensor`` needs a whole-encoder build of the mutated copy, is the longest.
- pnr (layout of the smallest configuration, gate-level reset check): not run; it needs the
  whole design.
- synth: the sensor-node configuration is not synthesized; the multi-camera figures above come
  from one complete ``make synth`` run of the tree before the sequencer's group readiness, with
  fv_sch_cmd synthesized again for it (above, timing), not from one ``make synth`` run of this
  tree.
