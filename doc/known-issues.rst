============
Known issues
============

Features of the first release not yet built, missed targets, failing tests, weaknesses and
checks not yet run, one line and a reason each. A release has none of the first three kinds.

Units not yet built or not yet at the top level
===============================================

At the top level: the register file, its crossing and the interrupt, the command processor
(sched), the memory port (mem), source fetch (src) and rate control (rc). APB accesses work as
doc/registers.rst states; descriptors are fetched, checked and completed with their status when
they fail a check; a valid frame starts, gets its first row QP from rc, waits for the
group-start event of the reference cache and never completes (doc/sched.rst, operation without
the pipeline units). Unit tests: ``fv_src_128``, ``fv_src_64`` (src), ``fv_rc``,
``fv_rc_narrow`` (rc).

Built but not yet instantiated in ``fv_venc``:

- tq (transform, quantization, reconstruction datapath; unit tests ``fv_tq_blk4``, ``fv_tq_mb``);
- ec (CAVLC coder, NAL header, emulation prevention and ring blocks; unit tests ``fv_vlc_res``,
  ``fv_vlc``, ``fv_vlc_pack``, ``fv_vlc_pack_hdr``; the packer top ``fv_nal``: ``fv_nal_multicam``,
  ``fv_nal_sensor``);
- refc (sliding reference cache; unit tests ``fv_rfc_multicam``, ``fv_rfc_sensor``);
- ime (coarse integer search; unit tests ``fv_ime_multicam``, ``fv_ime_sensor``,
  ``fv_ime_multicam_lat5``);
- dbf (deblocking filter; unit tests ``fv_dbf``, ``fv_dbf_sensor``);
- mc (motion compensation, stage 6a of tq; unit tests ``fv_mc_multicam``, ``fv_mc_sensor``);
- rfn (refinement half of fme; unit tests ``fv_rfn_multicam``, ``fv_rfn_sensor``);
- fme (fractional half with its FME_ON = 0 bypass; unit tests ``fv_fme_bypass_multicam``,
  ``fv_fme_bypass_sensor``, ``fv_fme_frac_multicam``, ``fv_fme_frac_sensor``).

Their timing on their own is under missed targets.

- sched: without the pipeline units a CH_ABORT of a started frame does not complete
  (ABORT_DONE is not raised: the group-start event stays offered and cannot be withdrawn); a
  hard reset clears it; a soft reset does not complete (its drain waits for sch_stat_idle, which
  stays 0 while the frame's tag is valid), against doc/sched.rst:
  ``fv_venc_top_rst_started_multicam`` and ``fv_venc_top_rst_started_sensor`` fail for this
  reason (dv/tests.known_fail).
- sched: the MB sequencer, preemption, the belt offsets, retirement and frame completion are
  tested by the unit testbench of the command processor (``fv_sch_cmd_*``, dv/unit/sched) only,
  not at the top level.
- sched: frames of one channel do not overlap in the pipeline: the next frame of a channel
  starts after the previous frame's status write response (the reference ordering), which
  loses the pipeline drain at each frame boundary of a single channel.
- sched: the context record is held as per-channel registers, not a RAM; SLICE_IDX, SEQ_OK,
  STG_RD and STG_SEQ are not held (they belong to nal and vlc, not yet at the top level).
- sched: CH_STATUS.BUSY can read 0 for a few cycles before CH_DESC_TAIL advances at the end of a
  status write.
- refc and ime are not connected at the top level yet: with refc there, sch would dispatch MBs
  and src and rfc would read the source and reference frames, while ime waits for nbr's
  predictor; the top-level tests check the behaviour without the pipeline units
  (doc/sched.rst) and are revised when the chain through nbr and rfn is connected.
- refc: sensor-node B fills need 198 cycles per column with memory streaming at full rate (6
  tiles of 32 beats), no margin under the 200-cycle stage budget.
- refc: the data of an SLVERR or DECERR fill read is written into the belt as returned; sch
  aborts the frame.
- ime: sensor-node B frames: the lease is 3 tile columns wide and a subsampled read has 4
  elements, so element 3 of every request lies one column right of the lease; ime discards it,
  but rfc reads a bank word there that a fill may write in the same cycle (doc/ime.rst, read
  requests); the interface and rfc need a change before ime and rfc are connected in the
  sensor-node configuration. ``fv_rfc_sensor_srd_partial`` fails for this reason
  (dv/tests.known_fail).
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
  ``fv_md_multicam`` checks 916 MBs of I, P and B frames against the model's decisions and
  measures 189.4 / 186.0 / 186.2 cycles per I / P / B MB with every neighbour ready.
- md: a job's 32x32 region (doc/md.rst, belt reads) is read whole while the MC-reachable rule
  bounds only the window; its last block row (column) can pass the belt's last row (the lease's
  right edge) by up to 8 pixels, against doc/interfaces.rst: ``fv_md_sensor`` fails
  (dv/tests.known_fail).
- md: sensor-node 282 / 274 / 290 cycles per I / P / B MB (``fv_md_sensor``), above the 200-cycle
  stage budget: F holds one MB from header to push with one interpolator per list, and in
  rows-in-turn order each context query waits for the previous MB's coding-final write-back.
- md: F holds one MB from header to push with one interpolator per list; on a bench outside the
  suite P MBs took 191 to 243 and B MBs 183 to 260 cycles per MB with the scoreboard driven from
  md's headers and random tq back-pressure (multi-camera), above the 200-cycle budget in several
  runs; a second interpolator per list and overlapping the next MB's copy are the planned fix.
- md: not timed on its own (its ORFS synthesis did not finish); region reuse in fv_md_breg is not
  built; the unit tests cannot check MBs that fall back to I_PCM (they refuse such frames);
  fv_md has no BRD_LAT parameter, which doc/md.rst (Ports of fv_md) lists.
- mc: sensor-node MBs with Bi in every quadrant take 193.8 cycles per MB with 100-cycle chroma
  reads (``fv_mc_sensor``; 6 cycles of margin under the 200-cycle stage budget).
- mc: the unit tests do not exercise FV_MRSP_DROP responses (aborted frames) or belt read
  latency beyond 8 cycles.
- nbr (neighbor context and motion-vector prediction): built (doc/nbr.rst), not yet at the top
  level; unit tests ``fv_nbr_multicam``, ``fv_nbr_sensor``, ``fv_nbr_break_all``. Not checked by
  them: the request timing of colr (t + 3) and colw (t + 5), ready independence from valid, the
  colocated buffer held full; PMV values of FIN = 0 answers are unspecified and not compared.
- ec: the packer does not suspend slices (no PK_* save and restore); it reserves ring space per
  slice, so a channel waits for space before its ring is full (group slices reserve three more
  rows at slot size; frame slices wait for an empty ring).
- ec: fv_nal_join starts a row's staging reads only after the previous row's last chunk, so each
  row adds one read latency; the 2,500-cycle slice-done latency is not measured.
- ec: the packer unit tests do not exercise reset under traffic, a CH_CTRL.EN rise mid-stream,
  the RWF_OVF path or DECERR responses (SLVERR only) (doc/ec.rst, verification of the packer).
- ec: the packer waits for a row record for every assigned staging slot and a RUN_LAST record
  for every run, aborted runs included; a record that never comes stops that channel's packing.
- ``fv_tq_blk4`` (the block-level tq pipeline) is used by fv_md_i4loop, which is not at the top
  level yet.

Tests and measurements
======================

- Every test of doc/testplan.rst with status planned: not written yet, because the units it
  exercises are not at the top level.
- Top-level encoding tests (IDR and P frames, NV12 and I420, crop, slice heights, panning,
  random AXI latency, ring wrap): not possible until the pipeline is at the top level.
- Switch-point cover points (cg_switch of dv/env/fv_env_cov.sv): not sampled; only the top-level
  environment's monitor of the scheduler produces them, and no top-level encoding test exists.
- Clamped-center cover points left_x_frame and top_x_frame: not hit by fv_env_sb_cover; the
  model's search does not produce them on its content (reason in dv/tests/fv_env_cov.bins), and
  they are neither shown reachable nor excluded.
- End-to-end scoreboard: frames that end with FSTAT BUS_ERROR, ABORTED or STAGING_OVERFLOW, and
  the row staging slots, are not checked; it checks frames that complete with FSTAT OK.
- The cycle watchdog cannot catch a hang inside a call that consumes no simulated time (model
  calls over DPI-C, ffmpeg); the test runner's time-out catches it.
- ``make perf``: ``dv/tests_perf.list`` holds no test yet, so the target has nothing to run and
  no figure is measured (cycles per MB, reference bytes per MB, frame-start and slice-done
  latency, regulator accuracy).

Weaknesses
==========

- Memory port: a bus error that finds the same client's previous report still pending is only
  counted (``mem_sch_err_lost``); its frame is not aborted (doc/mem.rst, error routing).
- CAVLC: the per-channel row counter SEQ of the staging header needs a clear from sched when
  ``CH_CTRL.EN`` rises; the signal is specified but not driven until sched's command processor
  is wired (doc/ec.rst).
- Soft reset: the drain with all write strobes low (doc/registers.rst, soft reset) is not built.
- ``CH_REF_BYTES``: counted from the fill reports of rfc, which nothing drives yet.
- Reference model: its staging-slot image follows an earlier revision of doc/formats.rst in
  places; the scoreboard compares byte streams and reconstructions only, not staging slots.
- Sensor-node: coding rows in turn makes every P and B MB wait for its left neighbor's mode
  decision (doc/architecture.rst); its throughput is bounded by that dependence.
- Verilator checks no X: the checkers' "no X on valid" rules cannot fire in Verilator runs; the
  random initial state is the substitute until the gate-level check runs.
- Verilator evaluates ``$stable`` and ``$past`` wrongly inside generate loops of more than one
  iteration: the checkers that need them per element are written without them.
- The SDC has no max-delay constraints on the handshake and asynchronous-FIFO crossing paths.
- Refinement to fractional handoff: one belt block per write (doc/interfaces.rst, FV_RFG).
- Top-level descriptor test: only client desc issues AXI bursts, so cross-ID reordering of the
  memory model is not exercised; SKIPPED_LATE, the non-IDR size check, STAGING_OVERFLOW and
  frame completion need the pipeline units.
- Top-level tests: parts (b), (d), (e) of ``fv_venc_top_desc_*`` and parts 4 and 5 of
  ``fv_venc_top_rst_*`` check doc/sched.rst, operation without the pipeline units; they change
  when the units take MB commands.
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

None measured so far: the throughput, latency and bandwidth targets are not measured yet (above).
Timing at the slow corner against the clocks of the requirements, data paths only (the recovery
and removal checks of the unbuffered reset nets wait for the layout flow, syn/sta.tcl):

- ``make synth`` (fv_venc_multicam as connected now: register file, command processor, memory
  port, source fetch, rate control): worst slack +379.6 ps; core 2 ns, AXI 2.5 ns, APB 10 ns.
- Units on their own with syn/fv_unit.sdc (2 ns, a quarter period of input and output delay),
  each by ``make synth SYNTH_TOP=<top> SYNTH_F=<file list> SYNTH_SDC=syn/fv_unit.sdc``:
  fv_tq_mb (rtl/tq/tq.f) +61.9 ps, fv_src (rtl/src/src.f) +761.2 ps, fv_rc (rtl/rc/rc.f)
  +666.4 ps, fv_rfc (rtl/refc/refc.f) +296.4 ps, fv_ime (rtl/ime/ime.f) +447.7 ps, fv_dbf
  (rtl/dbf/dbf.f) +123.2 ps, fv_vlc (rtl/ec/ec.f) +617.9 ps, fv_nal (rtl/ec/nal.f) +162.7 ps,
  fv_mc (rtl/tq/mc.f) +423.3 ps, fv_rfn (rtl/fme/rfn.f) +596.1 ps, fv_nbr (rtl/nbr/nbr.f)
  +508.5 ps, fv_fme (rtl/fme/fme.f) +351.8 ps.

Checks not yet run
==================

- coverage (90% of lines and branches, the test plan's cover points): not run; it starts once
  every unit runs at the top level.
- formal: the SymbiYosys proofs of dv/formal (arbiter, synchronous FIFO, credit counter) exist
  and ``make formal`` runs them, but they are not yet part of CI.
- mutants (30 one-line RTL faults): not run; they are drawn once the units exist.
- pnr (layout of the smallest configuration, gate-level reset check): not run; it needs the
  whole design.
- synth of the multi-camera configuration covers the units at the top level only (above); the
  sensor-node configuration is not synthesized.
