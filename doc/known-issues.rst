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
doc/testplan.rst) code IDR and P frames of one or two channels end to end, bit-exact with the
reference model and with ffmpeg's decode. B frames and preemption are not yet exercised at the
top level (doc/testplan.rst, status planned).

Figures of the encoding tests (small frames of at most 128 MBs, so the pipeline never reaches
its steady state; these are not the requirements' 1280x720 figures, which ``make perf``
measures): core cycles per MB 552.2 (``fv_venc_enc_ipp_multicam``) and 716.7
(``fv_venc_enc_ipp_sensor``), against the requirements' 240; luma reference bytes per MB 256
and 512. Each frame of a channel starts after the previous frame's last write response (below),
and a small frame is mostly pipeline fill and drain.

- sched: CH_CTRL.EN set while CH_STATUS.BUSY is 1 resets the staging slot counters under the
  frame in flight (fv_sch_seq's count of slots in use wraps; fv_sch_chk a_stg_used); the
  register rules accept the write.
- sched: preemption and the belt offsets are tested by the command processor's unit testbench
  only; retirement and frame completion run in ``fv_venc_top_*`` and the encoding tests.
- sched: frames of one channel do not overlap in the pipeline: the next frame of a channel
  starts after the previous frame's status write response (the reference ordering), which
  loses the pipeline drain at each frame boundary of a single channel.
- sched: the context record is held as per-channel registers, not a RAM; SLICE_IDX, SEQ_OK,
  STG_RD and STG_SEQ are not held (they belong to nal and vlc).
- sched: CH_STATUS.BUSY can read 0 for a few cycles before CH_DESC_TAIL advances at the end of a
  status write.
- refc: sensor-node B fills need 198 cycles per column with memory streaming at full rate (6
  tiles of 32 beats), no margin under the 200-cycle stage budget.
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
  ``fv_md_multicam`` checks 912 MBs of I, P and B frames against the model's decisions and
  measures 182.3 / 183.0 / 187.0 cycles per I / P / B MB (longest interval 202 / 211 / 215) with
  every neighbour ready; ``fv_md_sensor`` 196.0 / 195.7 / 199.5 (longest 214 / 221 / 245).
- md: sensor-node B MBs average 199.5 cycles (``fv_md_sensor``), 0.5 under the 200-cycle stage
  budget: in rows-in-turn order each MB's context waits for the previous MB's coding-final
  write-back, so the time per MB is md's context-to-header latency (the Intra4x4 loop, about 184
  cycles) plus reconstruction's write-back latency, which the unit test models as 4 cycles; at
  the top level the sensor-node configuration exceeds 200 cycles per MB by about tq's latency.
- md: F holds one MB with one interpolator per list (a second interpolator is not built); B MBs
  whose F work outlasts the loop reach 245 cycles (``fv_md_sensor``). The earlier
  random-back-pressure figures (P up to 243) were not re-measured; the unit tests measure with
  every neighbour ready only.
- md: synthesized alone before its last four changes (``make synth SYNTH_TOP=fv_md
  SYNTH_F=rtl/md/md.f SYNTH_SDC=syn/fv_unit.sdc``: worst slack +327.1 ps, 714,392 cells); those
  changes (overlapped block reads, context from the response, the running J_I4) are not
  synthesized; region reuse in fv_md_breg is not built; the unit tests cannot check MBs that
  fall back to I_PCM (they refuse such frames); fv_md has no BRD_LAT parameter, which doc/md.rst
  (Ports of fv_md) lists.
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
- ec: fv_nal_join starts a row's staging reads only after the previous row's last chunk, so each
  row adds one read latency (see the slice-done latency under missed targets).
- ec: the packer unit tests do not exercise reset under traffic, a CH_CTRL.EN rise mid-stream,
  the RWF_OVF path or DECERR responses (SLVERR only) (doc/ec.rst, verification of the packer).
- ec: the packer waits for a row record for every assigned staging slot and a RUN_LAST record
  for every run; sch therefore ends an aborted run at its current group's last MB (doc/sched.rst,
  run end), so an abort drains after at most one group of MBs (not measured in cycles).
- nbr: its unit testbench still builds aborted runs that end one MB after the abort in mid-row
  (dv/unit/nbr/fv_nbr_ut_frame.svh), where sch now ends them at the group's last MB.
- Every test of doc/testplan.rst with status planned is not written yet: at the top level B
  frames, preemption, several channels under load, the group-switch and ring-full preemption
  races, and the aborts of a preempted and of an idle channel.
- coverage: the top-level encoding tests miss the B-frame cover points
  (``bin:cg_mb.cp_kind.b_*``, ``bin:cg_part.x_part_stype.*_x_b``,
  ``bin:cg_slice.x_stype_height.b_x_*``; no top-level B-frame test yet) and the switch points
  (``bin:cg_switch.cp_point.*``; nothing samples cg_switch: the top-level environment has no
  monitor of the scheduler's channel switches), accepted in dv/coverage/known_misses.
- coverage: the encoding tests also miss, accepted in dv/coverage/known_misses: the Intra16x16
  vertical and plane modes (``bin:cg_i16.cp_mode.vertical``, ``bin:cg_i16.cp_mode.plane``; on
  their content, the ramps of ``fv_venc_enc_qp_multicam`` included, the model chooses
  horizontal and DC only); the clamped centers ``bin:cg_center.cp_side.top``,
  ``bin:cg_center.x_side_cause.bottom_x_frame`` and ``bin:cg_center.x_side_cause.top_x_belt``
  (the panning tests move left, right and down only); ring wraps inside a start code and at a
  slice end (``bin:cg_ring.cp_wrap.start_code``, ``bin:cg_ring.cp_wrap.slice_end``; the ring
  test sizes its ring for a wrap inside 00 00 03). The environment's self-test
  ``fv_env_sb_cover`` hits them against the model alone. Line and branch coverage of the RTL
  from ``make test``: 98.0% of lines and 99.2% of branches (``make coverage``), every unit folder
  at 93.6% of lines or more.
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
- ``fv_venc_enc_soft_rst_multicam``: CH_BS_WR_PTR returns to 0 with the core, so slices of a
  frame cut by the soft reset that are published after the last ring read before the CTRL
  write are not seen; the drain check allows 16 AXI cycles after the CTRL write completes for
  the request's crossing (the specification gives no figure).
- The cycle watchdog cannot catch a hang inside a call that consumes no simulated time (model
  calls over DPI-C, ffmpeg); the test runner's time-out catches it.

Weaknesses
==========

- Memory port: a bus error that finds the same client's previous report still pending is only
  counted (``mem_sch_err_lost``); its frame is not aborted (doc/mem.rst, error routing).
- CAVLC: the per-channel row counter SEQ of the staging header needs a clear from sched when
  ``CH_CTRL.EN`` rises; the signal is specified (doc/ec.rst) but fv_vlc has no input for it yet.
- Soft reset: the drain with all write strobes low (doc/registers.rst, soft reset) is not built.
  ``fv_venc_enc_soft_rst_multicam`` fails on it: with a frame of each of two channels in flight,
  4 write beats with WSTRB set are taken on AXI later than 16 AXI cycles after the CTRL write
  completes; both frames end with FSTAT ABORTED written in their status areas, and 4 beats are
  their two 32-byte status writes, so these are most likely the status write-backs (the test
  does not tell W beats by client). The specification does not settle whether they may be
  written: doc/sched.rst makes a soft reset an ABORTED cause (the frame completes with its
  status), doc/registers.rst drops the write data of frames in flight. Everything else of the
  test passes (registers after the reset, the restart bit-exact with the model and ffmpeg).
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
- The SDC has no max-delay constraints on the handshake and asynchronous-FIFO crossing paths.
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
- Source fetch: the latencies of doc/src.rst and the look-ahead of four MBs are not checked by
  its unit test.
- Rate control: a resumed run's requests (FRM0 = 0 under a new tag) are specified in
  doc/rc.rst but not exercised by its unit test; the unit test's check that some request waited
  for the size of G - 32 depends on the seed (seed 66 does not reach it).
- Memory-port unit testbench: not checked are the bucket refill by a CH_REG_DEPTH write, that
  local completions are not charged, mem_sch_err_lost saturation, the latency table rows other
  than the local completion, and the moment a CH_QOS change takes effect; a request already in
  the port at its frame's abort is checked only as completed locally or matched on AXI.
- Testbench code (dv/unit, dv/tests, dv/env) is not lint-clean under Verilator -Wall and slang
  -Weverything (unused class members, sign conversions, constructor arguments named like
  members); the lint target covers the RTL.
- refc, ideal memory: multi-camera P 273 and B 341 cycles per tile column with every tile row in
  the frame (budget 800); sensor-node P 100, B 199 (budget 200), measured by ``fv_rfc_multicam``
  and ``fv_rfc_sensor`` (``make test``).
- refc at multi-camera: the next group's first fill read can come only after the previous group's
  last release (3K + 1 >= NTC for P and B), so the group-switch race of the requirements is
  reached only with its padding positions; the unit test sees reads of a segment during the next
  one's fills at sensor-node only.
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

- Slice-done latency (``fv_venc_enc_perf_multicam``): worst 21,096 core cycles from the last
  MB's coarse-search entry to the SLICE_DONE interrupt, target 2,500. IDR frame mean 13,698: the
  first row of a group about 7,500, each further row of the group about 4,000 to 4,800 more, at
  about 4,660 bytes per slice (the packer joins a group's rows one after the other at about one
  byte per cycle). P frame mean 1,669, worst 2,603.
- Cycles per MB at 1280x720: 216.7 over IDR + P (I 186.9, P 246.6); the average meets the 240
  of the requirements, the P frame alone does not; B frames not measured. Luma reference reads:
  978.5 bytes per MB on the panning P frame (target 1,100, met).
- ``fv_venc_enc_perf_sensor``: at 352x288 md's block reads reached tile row 3 of the 48-row P
  belt (rfc bank address out of range, fv_ram_sp_chk); md now reads only the partitions of each
  job's window (doc/md.rst), which made the small sensor-node encoding tests pass, but this run
  has not been repeated since. The requirements state no sensor-node figure, so it only prints.
- ``make perf`` has no test of the real-time start latency yet. Its regulator measurement
  ``fv_venc_enc_regul_perf_multicam`` (ten frames on each of four channels) passed when run
  with the -O0 build of the encoding tests (not through ``make perf``'s -O1 build; the figures
  are core cycles and bytes, so they do not depend on it): fullest 10,000-core-cycle windows
  104.49%, 102.95%, 102.68% and 102.28% of the budgets (CH_REG_RATE 176, 224, 288, 352).
- Regulators (``fv_venc_enc_regul_multicam``, make test, two frames on each of four channels,
  CH_REG_DEPTH 64): the fullest 10,000-core-cycle window of each channel held 103.80%, 102.77%,
  102.40% and 102.40% of its budget (CH_REG_RATE 176, 224, 288, 352), within the requirements'
  5%. The test reads the 5% as no window above 105% of the budget and the fullest window at
  95% or more: the channels take turns in the pipeline, so a window in which a channel is not
  being coded holds far less than its budget (down to 16 bytes), which no regulator can change.
  AxQOS matched CH_QOS on every burst of that run.
- ``fv_venc_enc_axi_limits_multicam`` fails: with 300 to 400 AXI cycles of read latency and
  four channels coding 64x48 frames, at most 20 reads were outstanding on AXI (limit 32, never
  exceeded) and 16 writes (reached, never exceeded); since the read slots were never all taken,
  the drain of reconstruction and bitstream writes under a read flood (write rate, longest wait
  of a reserved write) was not measured. Not analysed: the reads of one frame's clients may be
  bounded below 32 by their return buffers and order queues (doc/mem.rst, sizes; the run's
  reads averaged under two beats), in which case the stimulus, not the port, must change (more
  channels or clients reading at once). AxQOS matched CH_QOS on every burst of that run.

Timing at the slow corner against the clocks of the requirements, data paths only (the recovery
and removal checks of the unbuffered reset nets wait for the layout flow, syn/sta.tcl):

- ``make synth`` of the whole multi-camera configuration with the pipeline connected: not
  measured. The first run was killed by the machine's out-of-memory handler during Yosys's
  optimization (10.6 GB peak after an hour, with other builds running); a second run with
  SYNTH_HIERARCHICAL=1 had not finished its gate mapping after more than two hours. The last
  figure of the top level, before the pipeline was connected (register file, command processor,
  memory port, source fetch, rate control), was +379.6 ps; core 2 ns, AXI 2.5 ns, APB 10 ns.
  Every unit's own figure is below; the paths between units are not timed.
- Units on their own with syn/fv_unit.sdc (2 ns, a quarter period of input and output delay),
  each by ``make synth SYNTH_TOP=<top> SYNTH_F=<file list> SYNTH_SDC=syn/fv_unit.sdc``:
  fv_tq_mb (rtl/tq/tq.f) +61.9 ps, fv_src (rtl/src/src.f) +761.2 ps, fv_rc (rtl/rc/rc.f)
  +666.4 ps, fv_rfc (rtl/refc/refc.f) +296.4 ps, fv_ime (rtl/ime/ime.f) +447.7 ps, fv_dbf
  (rtl/dbf/dbf.f) +123.2 ps, fv_vlc (rtl/ec/ec.f) +617.9 ps, fv_nal (rtl/ec/nal.f) +162.7 ps,
  fv_mc (rtl/tq/mc.f) +423.3 ps, fv_rfn (rtl/fme/rfn.f) +596.1 ps, fv_nbr (rtl/nbr/nbr.f)
  +508.5 ps, fv_fme (rtl/fme/fme.f) +351.8 ps, fv_md (rtl/md/md.f) +327.1 ps (before its last
  changes, above), fv_sch_cmd (rtl/sched/sched_cmd.f) +160.9 ps (before the aborted-run end
  change).

Checks not yet run
==================

- coverage: the whole-encoder builds of the encoding tests carry covergroups but no line points
  (FV_ENV_LINE=0 in dv/tests.list): line points slow their simulation about fourfold; the RTL's
  line and branch figures come from the unit tests and the other top-level tests.
- CI time: ``.ci/run`` (make lint test elab coverage formal) took about 62 minutes with two jobs
  on a shared machine, over the half-hour aim of the requirements; the whole-encoder builds
  (about ten minutes each at -O0) and the top-level sv tests with line points dominate.
- mutants: ``make mutants`` (doc/mutants.rst) runs the 30 drawn faults of dv/mutants/mutants.tsv:
  29 killed, 1 waived (fv_dbf_mem, unreachable from fv_dbf; no eqy proof run); 2,344 s at -j 2
  on a loaded machine, measured on the committed tree plus ``fv_sch_regs_copy_sensor``. It is
  not in .ci/run: with the test suite and coverage it would pass CI's two-hour limit.
- pnr (layout of the smallest configuration, gate-level reset check): not run; it needs the
  whole design.
- synth of the whole multi-camera configuration with the pipeline did not complete (above); the
  sensor-node configuration is not synthesized.
