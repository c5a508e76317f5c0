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
reference model and with ffmpeg's decode. B frames, preemption, the CBR and VBR regulators and
several channels under load are not yet exercised at the top level (doc/testplan.rst, status
planned).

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
  frames, preemption, several channels under load, the group-switch, ring-full preemption and
  read-error races, the regulators and the CBR and VBR modes.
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
- End-to-end scoreboard: frames that end with FSTAT BUS_ERROR, ABORTED or STAGING_OVERFLOW, and
  the row staging slots, are not checked; it checks frames that complete with FSTAT OK.
- The cycle watchdog cannot catch a hang inside a call that consumes no simulated time (model
  calls over DPI-C, ffmpeg); the test runner's time-out catches it.

Weaknesses
==========

- Memory port: a bus error that finds the same client's previous report still pending is only
  counted (``mem_sch_err_lost``); its frame is not aborted (doc/mem.rst, error routing).
- CAVLC: the per-channel row counter SEQ of the staging header needs a clear from sched when
  ``CH_CTRL.EN`` rises; the signal is specified (doc/ec.rst) but fv_vlc has no input for it yet.
- Soft reset: the drain with all write strobes low (doc/registers.rst, soft reset) is not built.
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
- ``make perf`` has no test of the real-time start latency or the regulators yet.

Timing at the slow corner against the clocks of the requirements, data paths only (the recovery
and removal checks of the unbuffered reset nets wait for the layout flow, syn/sta.tcl):

- ``make synth`` (bottom-up: one ORFS run per unit, the top level with the units as black
  boxes, OpenSTA of the assembled design; doc/integration.rst, synthesis), multi-camera:
  incomplete (19 December). On a machine loaded near 30 the unit runs at nice 10 advanced
  slowly: md's run (714,392 cells before its last changes) was stopped after 70 minutes, 36 of
  them in ABC's mapping, to free a synthesis slot, and rfc's run was stopped unfinished at the
  end of the work period. Synthesized with their instances' parameters: the top level, fme
  (the netlist of the same day's ``make synth SYNTH_TOP=fv_fme``, whose parameters equal the
  instance's), ime, rfn, nal, nbr, mem_port, sch_regs, sch_cmd, src and rc (figures in
  README.md). md, rfc, tq, mc, dbf and vlc were timed as port-only stubs (``syn/fv_synth.py
  --stub``): their inside and every path through their ports are not timed, and the script
  reports the run as incomplete. Over what was timed, worst setup slack: core_clk +351.8 ps
  (inside fme, as on its own), axi_aclk +1,552.6 ps (m_axi_rvalid to the R FIFO of mem_port),
  PCLK +6,581.4 ps (PADDR to sch_regs); no violating endpoint among the worst 2,000 of each
  path group. Worst paths between units among them: rfn to fme +358.5 ps (u_load.ld_rs to a
  reference-bank write address), sch_regs to sch_cmd +409.0 ps, nal to sch_cmd +543.4 ps, nal
  to mem_port +576.3 ps. Every crossing constraint found its registers (the Gray pointers and
  their shared most significant bits, the FIFO data arrays, the handshake toggles and
  payloads), and no path between two domains runs outside the crossing cells.
- ``make synth``, sensor-node configuration: not run; the multi-camera unit runs took the two
  synthesis slots of the machine until the end of the work period.
- The crossing check of ``make synth`` classifies a path between two clocks as covered by the
  name of the register it starts at (the crossing cells' registers); a register of another
  module with one of those names would pass unnoticed. The asynchronous FIFOs and the
  handshakes each get one bound (2000 ps), not one per direction.
- The summary's paths between units are taken from the worst 2,000 endpoints of each path
  group; a path between units with more slack than those is not listed.
- Units on their own with syn/fv_unit.sdc (2 ns, a quarter period of input and output delay),
  each by ``make synth SYNTH_TOP=<top> SYNTH_F=<file list> SYNTH_SDC=syn/fv_unit.sdc``:
  fv_tq_mb (rtl/tq/tq.f) +61.9 ps, fv_src (rtl/src/src.f) +761.2 ps, fv_rc (rtl/rc/rc.f)
  +666.4 ps, fv_rfc (rtl/refc/refc.f) +296.4 ps, fv_ime (rtl/ime/ime.f) +447.7 ps, fv_dbf
  (rtl/dbf/dbf.f) +123.2 ps, fv_vlc (rtl/ec/ec.f) +617.9 ps, fv_nal (rtl/ec/nal.f) +162.7 ps,
  fv_mc (rtl/tq/mc.f) +423.3 ps, fv_rfn (rtl/fme/rfn.f) +596.1 ps, fv_nbr (rtl/nbr/nbr.f)
  +508.5 ps, fv_fme (rtl/fme/fme.f) +351.8 ps (repeated on 19 December, unchanged),
  fv_md (rtl/md/md.f) +327.1 ps (before its last
  changes, above), fv_sch_cmd (rtl/sched/sched_cmd.f) +160.9 ps (before the aborted-run end
  change).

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
- synth: the bottom-up run of the multi-camera configuration is incomplete and the sensor-node
  configuration is not synthesized (above, timing).
