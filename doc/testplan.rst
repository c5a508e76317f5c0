=========
Test plan
=========

This plan maps the features of the requirements to cover points and to the tests that exercise
them. A test's name is its name in ``dv/tests.list`` (``dv/tests_perf.list`` for the performance
figures), where ``<name> <kind> <config> <top module> <file list> <seed> [plusargs...]`` registers
it. A test passes when it exits 0 and prints ``TEST PASSED <name>`` as its final line.

Status:

planned
    The test does not exist yet.
registered
    The test is in ``dv/tests.list``; its result is the one ``make test`` reports (this page does
    not record results).
exists (not yet registered)
    The test exists and runs by hand; it is not in ``dv/tests.list`` yet.

The runner (dv/run_tests.py) runs the tests of a list at once on the cores it may use, bounded
by memory, and makes each shared build once per run, under a lock, before its tests. The
top-level tests on tb_fv_venc_top (register, descriptor, reset-under-traffic and encoding tests)
are of kind ``top``: one whole-encoder model per configuration, built with ``FV_TB_ENC`` from
``dv/tests/fv_venc_enc_<config>.f`` (C++ at -O1) with covergroups, serves all of them, and
``+fv_test=<x>`` chooses the test. The reset smoke tests ``fv_venc_reset_*`` keep their own
harness (tb_fv_venc_reset) and build: it drives the AXI response payloads at random while their
valids stay low, where tb_fv_venc_top serves the AXI port with the memory agent, and its test
class is written against that harness's interface.

Every top-level test builds with ``--x-assign unique --x-initial unique``, runs with
``+verilator+rand+reset+2`` and a fixed seed, has a cycle watchdog and asserts its results;
assertions (bound checkers in ``dv/assert``) are on in every run. Expected values come from the
reference model or from an independent implementation, never from the design.

The five races the requirements name and their tests: a predictor pointing outside the belt or
frame (``fv_venc_enc_pan_*``), a group switch while old-segment reads are in flight
(``fv_venc_group_switch_multicam``, status planned: not written yet), preemption with a full
bitstream ring (``fv_venc_enc_rt_held_ring_*``), a reference-read error on one channel while
another runs (``fv_venc_enc_bus_error_multicam``) and emulation prevention straddling the ring
wrap (``fv_venc_enc_ring_wrap_ep_multicam``). Each of the written tests also checks that the race
really happened in its run: the panning test that its plan holds centers clamped by the frame and
by the belt, the held-ring test that the ring is full (RING_STALL) at the real-time doorbell and
the best-effort frame preempted, the ring test that some wrap falls inside a 00 00 03 sequence.

The host-side driver test runs from the repository root with::

    mkdir -p build/sw && gcc -std=c99 -Wall -Wextra -Werror -O2 -I sw sw/fv_venc_drv.c \
      sw/test/fv_venc_drv_test.c -o build/sw/fv_venc_drv_test && build/sw/fv_venc_drv_test \
      sw/regs/fv_venc_regs.csv rtl/include/fv_cfg_multicam.vh rtl/include/fv_cfg_sensor.vh

Common cells
============

Unit testbenches of the common cells (dv/unit/common), random traffic with backpressure from random
initial state; the bound checkers of dv/assert/common run in each.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - Synchronous FIFO: order, full, empty, simultaneous push and pop
     - fill levels 0, 1, depth-1, depth; push on full refused
     - ``fv_fifo_sync``
     - sv
     - registered
   * - Asynchronous FIFO: order across unrelated clocks, Gray pointers, reset
     - clock ratios 1:4 to 4:1; full and empty flags from each side
     - ``fv_fifo_async``
     - sv
     - registered
   * - Handshake synchronizer: one transfer per request, payload stable
     - back-to-back requests; requests during the acknowledge
     - ``fv_sync_handshake``
     - sv
     - registered
   * - Two-flop synchronizer and reset synchronizer
     - asynchronous assertion, deassertion after two edges, test_en bypass
     - ``fv_sync_2ff``, ``fv_rst_sync``
     - sv
     - registered
   * - Round-robin arbiter: fairness, one-hot grant
     - every requester granted within N grants; grant held under no request change
     - ``fv_arb_rr``
     - sv
     - registered
   * - Credit counter: never below zero or above the maximum
     - credit 0 and maximum; return and take in the same cycle
     - ``fv_credit``
     - sv
     - registered
   * - Skid buffer: no loss, no duplication under backpressure
     - ready toggling every cycle
     - ``fv_skid``
     - sv
     - registered
   * - RAM wrappers: read-during-write behavior, macro composition
     - depths and widths above 4,096 bits (macro path) and below
     - ``fv_ram_sp``, ``fv_ram_sp_asap7``, ``fv_ram_1r1w``, ``fv_ram_1r1w_asap7``
     - sv
     - registered
   * - Clock-gate wrapper: enable latched while the clock is low, test enable forces the clock
     - enable changes in both clock phases; test_en high
     - ``fv_clk_gate``, ``fv_clk_gate_asap7``
     - sv
     - registered

Verification components
=======================

The AXI memory model, the APB agent and the bound protocol checkers test themselves
(dv/tests/fv_agents_test.sv); the frame producer, the end-to-end scoreboard and the covergroups
of dv/env test themselves against the reference model alone (dv/tests/tb_fv_env_*.sv). Each
``fv_agents_break_<fault>`` run injects one rule violation on purpose and passes only when the
named checker rules report it (``+fv_expect_violation``): this shows that each checker can fail.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - AXI memory model and APB agent: random latency, reordering, backpressure, wait states,
       error injection, 128-bit and 64-bit data
     - every response kind; reordering across IDs; PSLVERR
     - ``fv_agents_128``, ``fv_agents_64``
     - sv
     - registered
   * - Protocol checkers fail on a wrong input: WLAST, 4 KB crossing, burst type, size,
       payload stability, hold, outstanding limits, stray R and B, APB setup, stability,
       PSLVERR and read strobes
     - one injected violation per run
     - ``fv_agents_break_*`` (15 tests)
     - sv
     - registered
   * - Frame producer: lavfi testsrc2, mandelbrot and smptebars; moving textures (pan, vertical,
       conveyor beyond +/-64, zoom); NV12 and I420 with stride and crop; descriptors, doorbell,
       CH_DESC_TAIL, CH_BS_WR_PTR and CH_BS_RD_PTR
     - every coded sample at its descriptor address; every descriptor field; ring full and HEAD
       wrap; the model fed from memory codes the stream of the model fed from the file
     - ``fv_env_producer``
     - cmd
     - registered
   * - End-to-end scoreboard against a ring and reconstruction writer fed from the model: every
       ring byte in order across the wrap, WR_PTR on slice ends, status area, untiled
       reconstruction, ffmpeg decode equal to the reconstruction, both configurations
     - wrap inside a start code, inside 00 00 03, at a slice end; BYTE_COUNT of a frame larger
       than the ring
     - ``fv_env_sb_self``, ``fv_env_sb_sensor``
     - cmd
     - registered
   * - Scoreboard fails on a wrong input: one ring byte, one reconstruction pixel, the ring wrap
       offset, the published WR_PTR
     - one injected fault per run
     - ``fv_env_sb_break_*`` (4 tests)
     - cmd
     - registered
   * - Covergroups from the model's per-MB decisions: MB kinds, partitions per slice type,
       Intra4x4, Intra16x16 and chroma modes, QP, clamped centers per side and cause, slice type
       and height, ring wrap kinds
     - the bins of dv/tests/fv_env_cov.bins
     - ``fv_env_sb_cover``
     - cmd
     - registered

Unit testbenches
================

The hardest units have testbenches of their own; expected values come from the reference model
(dv/model) over DPI-C.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - Memory port: 32 / 4 reads and 16 / 4 writes outstanding, one AXI ID per client,
       return-buffer reservation, 4 KB bursts, cross-ID reordering, backpressure, reserved
       write slots, regulators, QoS, R and W at one beat per AXI cycle, SLVERR/DECERR routing
       (one report per frame, no error lost), aborted frames drained, soft-reset drain with
       WSTRB all zero, reset under traffic
     - outstanding count at each limit; every return buffer full; reordering across IDs; a
       client holding r_ready low; regulator empty and full; error on each client, read and
       write; first error inside a burst; errors of several clients and two frames while a
       report is pending; local completion with the bucket in debt; a write burst in its data
       phase at the drain
     - ``fv_mem_128``, ``fv_mem_64``, ``fv_mem_128_err``, ``fv_mem_64_err``,
       ``fv_mem_128_clk``, ``fv_mem_64_clk``
     - sv
     - registered
   * - Memory-port testbench checkers fail on a wrong expectation or stimulus (read and write
       data, AXI matching, error codes, drop, reports, limits, shared slots, burst rules, QoS,
       return buffers, rate, regulator, hang, idle, local-completion latency)
     - one broken checker per run
     - ``fv_mem_break_*`` (17 tests)
     - sv
     - registered
   * - Reference cache: fill order and addresses (only the reference frame's tiles, 4 KB rule),
       padding on all four edges, leases (entry rule, 16 held, one segment held, release order),
       fill rule, B split and ring restart, subsampled store, block-read latency, abort draining
       to idle, reset under traffic, cycles per tile column with ideal memory, reads of a segment
       issued after the next segment's first fill write (counted per frame kind)
     - belt tops clamped above and below the frame; frames narrower than the lease; I frames
       between P and B; B after B; reads at lease and belt edges; abort mid-frame with reads
       completed as zero data; sensor-node B reads partly outside the lease (elements outside the
       live columns L .. H read zero, inside them the reference, also outside the MB's own lease)
     - ``fv_rfc_multicam``, ``fv_rfc_sensor``, ``fv_rfc_sensor_srd_partial``
     - sv
     - registered
   * - Coarse search: center (rounding, level, frame, belt clamps), P rhombus and B windows,
       best two with tie-breaks, predictor query with FIN = 0 and the scoreboard wait, lease,
       subsampled read rules and SRD_LAT, record fields against the model, reset under traffic,
       cycles per MB with ideal timing
     - every clamp on each side of each component in P and B; level-decided centers
       (multi-camera); flat pictures (cost and distance ties); 14-bit extreme predictors; frames
       one MB wide or high; sensor-node B elements outside the lease; SRD_LAT 1 and 5
     - ``fv_ime_multicam``, ``fv_ime_sensor``, ``fv_ime_multicam_lat5``
     - cmd
     - registered
   * - Transform, quantization and reconstruction against the model: the block pipeline of the
       Intra4x4 loop and the MB datapath (every MB kind, carriers, I_PCM bound)
     - all QPs; intra and inter rounding; DC Hadamards; I_PCM within 200 bits of the bound;
       cycles per MB against the stage budget
     - ``fv_tq_blk4``, ``fv_tq_mb``
     - cmd
     - registered
   * - Refinement against the model: windows (drops, predictor clamp, compaction), region
       reads and block writes, partition costs, best per partition with tie-breaks and window
       ownership, neighbor costs, mode filter, result entries, header, source copy and slot
       release, producer rule of the handoff, cycles per MB
     - P with 2 and 3 windows, B, I, mixed; equal costs across windows; belt back-pressure and
       latency; header back-pressure; late and early releases; random initial state
     - ``fv_rfn_multicam``, ``fv_rfn_sensor``
     - cmd
     - registered
   * - Fractional search against the model: bypass (source copy, entry rule with the L0/L1 tie,
       header copy), FME_ON lookup by tag, I MBs in FME_ON = 1 frames, fractional path
       (directions, 5T12S, LPT-DCT, quarter averages, MV costs, bi-prediction, direction ties),
       both handoffs (ownership, producer rule, release order), reset under traffic, cycles per MB
     - I, P, B with FME 0 and 1 in one run; table entries reused by later frames; words fme must
       ignore; ties CF(L0) = CF(L1), CF(L1) = COST_BI, CF(L0) = COST_BI; unavailable neighbor
       costs; integer, half and quarter winners; md back-pressure, long releases; random
       initial state
     - ``fv_fme_bypass_multicam``, ``fv_fme_bypass_sensor``, ``fv_fme_frac_multicam``,
       ``fv_fme_frac_sensor``
     - cmd
     - registered
   * - Neighbor context against the model: 16x16 predictor (ME-final), P_Skip, spatial direct
       with colocated records, MVP of every partition type with the directional rules, Intra4x4
       modes, pixel edges, total_coeff, I_PCM override, scoreboard publication and FIN,
       colocated reads and writes, motion reports, done events, both coding orders, cycles per MB
     - A, B, C, D each unavailable at frame and slice edges; C replaced by D; frames one MB wide;
       tag reuse across runs; FIN = 0 retries; back-to-back write-backs of one column;
       back-pressure on every response and memory port; aborted frames (DROP responses);
       best-effort frames preempted into two runs; reset under traffic; random initial state
     - ``fv_nbr_multicam``, ``fv_nbr_sensor``
     - cmd
     - registered
   * - Neighbor-context testbench checks fail on a wrong expectation (predictor, P_Skip, direct,
       neighbor data, MVP, total_coeff, colocated write data, counter timing, motion report)
     - one deliberate fault per check
     - ``fv_nbr_break_all``
     - cmd
     - registered
   * - Mode decision against the model: Intra4x4 loop (issue table, forwarding, predicted
       modes, J_I4), Intra16x16 and chroma decisions, skip test, luma and chroma MC of
       candidates, MC reachability, mvd and rate, decision order, fme and nbr handoffs, cycles
       per MB, L slots and md-to-tq ownership under tq back-pressure, B_8x8 MVP sequence
     - all 9 Intra4x4 modes and availability combinations, all 16 luma and 64 chroma
       fractions, cost ties, skip pass and fail, B_8x8 direct or searched per quadrant,
       back-pressure on every port; every belt block read inside the MB's lease columns and belt
       rows; the longest header-to-header interval and the intervals above the stage budget
     - ``fv_md_multicam``, ``fv_md_multicam_b8bi``, ``fv_md_sensor``
     - cmd
     - registered
   * - Motion compensation: luma 6-tap and quarter positions, chroma eighth positions with
       picture clamping, Bi average, chroma fetch plan (uniform and per-quadrant regions, 4 KB,
       64- and 128-bit beats), lease release order and timing, prediction handoff ownership, md
       chroma reads
     - all 16 luma fractions, all 64 chroma fractions, MVs outside every picture edge, every
       partition type and direction mix, intra and I-frame MBs interleaved, back-pressure on
       every port, cycles per MB
     - ``fv_mc_multicam``, ``fv_mc_sensor``
     - cmd
     - registered
   * - NAL packer: row queues, slice order, admission against ring space, row join (skip runs,
       carrier mb_qp_delta, I_PCM alignment), SPS, PPS and slice header, slice table, slice done,
       slot release, abort
     - full ring on one channel while others pack; emulation prevention across the ring end;
       aborted frame mid-slice; slot release order; each published slice advances the write
       pointer by its length (checker property a_sdn_adv of fv_nal_chk)
     - ``fv_nal_multicam``, ``fv_nal_sensor``
     - cmd
     - registered
   * - NAL packer faults and control: DECERR responses (staging read, ring write), a row that
       overflowed its slot (RWF_OVF) later in a slice and as a slice's first row, CH_CTRL.EN
       falling and rising on an idle channel (slot counter back to 0, new CH_STG_SLOT_CNT,
       CH_BS_SIZE write), reset under traffic
     - the overflow flag alone drops the slice (sch aborts only after the row's release); the
       slot counter away from 0 before each rise; reset with a staging read and a ring write
       outstanding, then a fresh run checked in full
     - ``fv_nal_<config>_err``, ``fv_nal_<config>_ovf_first``, ``fv_nal_<config>_en``,
       ``fv_nal_<config>_rst`` (config multicam, sensor)
     - cmd
     - registered
   * - NAL packer ring ends, throughput and full ring: the ring end after each byte of a start
       code and of an emulation-prevention sequence; ring write beats per cycle without
       back-pressure; a held ring filled to within one beat (slice suspended at a full ring)
     - start code 00 00 00 01 split after byte 1, 2, 3; 00 00 03 xx split after byte 1, 2, 3
       (counted on the real ring offsets); beats per cycle within ring slices and sustained
       (slices of 64 beats and more, from their fifth beat), target one beat per cycle
       (doc/ec.rst); fill of the held ring
     - ``fv_nal_<config>_wrap``, ``fv_nal_<config>_tput`` (printed),
       ``fv_nal_<config>_tput_target``, ``fv_nal_<config>_susp`` (config multicam, sensor)
     - cmd
     - registered
   * - NAL packer drops after the ring writer's report and at a ring-space wait: a frame
       aborted at the request of a slice-table record write; a slice larger than its ring
       aborted while it waits for space
     - the record write completed with FV_MRSP_DROP drops its slice (ABT = 1, record untouched,
       the next slice written where it started); the waiting slice's dropped report within the
       packer's part of the ABORT_DONE bound (doc/ec.rst, abort), the other channels complete;
       checker properties a_pub_rec_ok, a_pub_ring_ok, a_wait_abort, a_issue_abort
     - ``fv_nal_<config>_rec_abort``, ``fv_nal_<config>_ring_abort`` (config multicam, sensor)
     - cmd
     - registered
   * - Command processor against the specification: coding order and every MB header field,
       group-start events, row QP requests, table entries, descriptor fetch and checks, status
       areas, EDF and WRR, preemption and resumption, abort, bus-error abort, staging
       overflow, frame ordering, status registers, interrupt records; phase held: a best-effort
       run whose next group's staging slots (full ring) or belt offset (late motion reports) do
       not come ends at the group or holds its last MB, and a real-time frame rung then starts
       within the bound of doc/sched.rst (real-time start latency) before they come; tag
       reserve: at most FV_TAG_BE valid table entries of best-effort runs in every cycle, a tag
       valid while its run's done reports are due, the quantum rule counting a waiting
       best-effort frame only while a best-effort tag is free; phase tags: best-effort runs
       whose RLAST slice reports the nal model holds (full rings) keep their tags, real-time
       frames rung then start within the bound, every frame completes once the reports come
     - short last groups, one-MB-wide, one-row, widest and tallest frames; slices of a row, a
       group, the frame, the default; d16 -6 to +6; every FSTAT code; deadlines across the
       signed wrap; quanta 1 to 3; a failing descriptor during a best-effort run; a dropped
       fetched descriptor; CH_STG_SLOT_CNT 4, 5 and 8 with the slot frees held; a P frame with
       its motion reports held; four best-effort channels (sensor-node: one, resumed at every
       group) holding tags behind held reports, a run that goes on past its quantum as no
       best-effort tag is free, three real-time frames in a row
     - ``fv_sch_cmd_multicam``, ``fv_sch_cmd_sensor``; ``fv_sch_cmd_tags_multicam``,
       ``fv_sch_cmd_tags_sensor`` (phase tags alone)
     - sv
     - registered
   * - Command processor testbench self-test: a wrong row QP, wrong-sign motion reports, a
       corrupted status word, a corrupted descriptor beat and a doubled fill report are reported
     - one fault per test
     - ``fv_sch_cmd_break_qp``, ``fv_sch_cmd_break_mot``, ``fv_sch_cmd_break_stat``,
       ``fv_sch_cmd_break_fetch``, ``fv_sch_cmd_break_fill``
     - sv
     - registered
   * - Source fetch: crop, edge replication, NV12 and I420, 4 KB split, beat alignment, reads
       inside the picture rows, slot words and 4x4 averages against the model, slot order,
       r_ready rule, DROP and bus-error responses, reset under traffic, cycles per MB
     - 128- and 64-bit; rows split at 4 KB; NV12 odd-row bubble; aborted frames; overlapping
       tags
     - ``fv_src_128``, ``fv_src_64``
     - cmd
     - registered
   * - Rate control: CBR, VBR, fixed QP, QP_OVR; I (IDR), P, B; interleaved channels; slices of
       one row, one group, the frame; K rule; stale sizes; VBUF saturation; reset under traffic
     - requests that wait for G - 32; stale sizes discarded; lower saturation; frames one MB
       wide
     - ``fv_rc``, ``fv_rc_narrow``
     - cmd
     - registered
   * - Deblocking filter: boundary strength, edge order, idc 0, 1, 2, slice edges, tile writes
       once per frame, save and restore of a preempted run, both group orders and port widths;
       B frames whose two lists are one picture (SAMEREF)
     - bS 0 to 4 (each at least 100 segments); idc 0, 1, 2; slices of a row, a group, the
       frame; runs interleaved and back to back; restore before the save's done event; reset
       under traffic; cycles per MB against the stage budget; with one picture in both lists
       an L0-only block beside an L1-only block at bS 0 and 1, bi-predicted blocks near only
       when paired across the lists (at least 40 segments each)
     - ``fv_dbf``, ``fv_dbf_sensor``
     - cmd
     - registered
   * - Deblocking filter with withheld write responses: at most 16 RECW and 16 DBSV writes
       without a response (each client's tag FIFO), one done event per run, with its tag, only
       after every write of that tag has its response (counted per tag from the requests seen),
       tiles and save records against the model
     - requests and beats taken at once; RECW responses withheld for 2,000 to 8,000 cycles, DBSV
       responses for 8,000 to 30,000 from a save on, then released in order; frames up to 16 MBs
       wide, idc 0 mostly, runs split and interleaved: the saves of two runs and a resumed run's
       restore behind withheld responses; reach: 16 writes without a response on each client,
       of at least two tags (peaks printed)
     - ``fv_dbf_late_b``, ``fv_dbf_late_b_sensor``
     - cmd
     - registered
   * - Generated constant tables equal their generators' output (CAVLC code tables, deblocking
       threshold tables)
     - coeff_token, total_zeros, run_before, coded_block_pattern; alpha', beta', tC0' for every
       index
     - ``fv_vlc_tables_gen``, ``fv_dbf_tab_gen``
     - cmd
     - registered
   * - CAVLC coder: residual_block_cavlc, macroblock_layer of every MB kind, nC contexts,
       carriers, I_PCM, skip runs, staging slots, row records, MB sizes
     - every coeff_token table; level prefix 14 and 15; total_zeros tables; every MB kind;
       reset under traffic; cycles per MB against the stage budget; RUN_LAST only on a ROW_LAST
       MB (checker property a_run_row_end of fv_ec_chk)
     - ``fv_vlc_res``, ``fv_vlc``
     - cmd
     - registered
   * - Row staging and packer path: bit packer and staging writer, start codes, emulation
       prevention, bitstream ring with wraparound and full-ring wait, slice done; SPS, PPS and
       slice headers
     - slot overflow; emulation prevention across the ring end; ring wraps; stall events;
       reset under traffic; non-IDR I slices as reference slices (NAL header 0x41,
       adaptive_ref_pic_marking_mode_flag) in ``fv_vlc_pack_hdr``
     - ``fv_vlc_pack``, ``fv_vlc_pack_hdr``
     - cmd
     - registered

Top-level function
==================

Each test runs fv_venc (through a wrapper) in the layered environment: AXI memory model, APB agent,
frame producer, end-to-end scoreboard against the reference model; ffmpeg decodes every stream and
its output must equal the reconstruction read back from memory.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - Reset: every output known and idle after reset
     - all outputs after reset from random state; every register's reset value without PSLVERR;
       unmapped addresses with PSLVERR
     - ``fv_venc_reset_multicam``, ``fv_venc_reset_sensor``
     - sv
     - registered
   * - Bound checkers at the top level: the concurrent assertions on handshakes, FIFOs, credits,
       one-hot selects, buffer ownership and ordering of every unit (sched, mem, src, rc, refc,
       ime, rfn, fme, md, nbr, mc, tq, dbf, vlc, nal) and of the common cells, bound by module
       name to the unit instances inside fv_venc and fv_venc_pipe, in both configurations
     - one checker instance per unit instance in each build; the units' neighbours are the real
       units instead of the unit testbenches' models; a deliberate fault on the tq to vlc buffer
       half, applied to a copy of the tree, is reported by the tq checker in
       ``fv_venc_enc_ipp_multicam``
     - every test of dv/tests/fv_venc_enc_test.f (``fv_venc_enc_*``) and of
       dv/tests/fv_venc_top_test.f (``fv_venc_regs_*``, ``fv_venc_top_*``)
     - cmd, sv
     - registered
   * - Descriptor rings at the top level: descriptor checks, NEED_IDR, fetch and status-write
       errors, error capture, valid frames coded and completed, pre-checks, frame order, ring
       stall, abort of a started frame
     - every invalid field class on every channel; SLVERR and DECERR fetch; SLVERR status write;
       valid frames end OK with SLICES, BYTE_COUNT, RING_END, NAL units and slice-table records
       consistent with the ring; CH_CTRL.EN cleared with a frame in flight and set again while
       BUSY (PSLVERR); BUSY read 0 only with CH_DESC_TAIL advanced; a frame slice
       waiting for an empty ring while another channel's descriptors and frame complete; a
       later frame of another channel completes after an earlier one; CH_ABORT of a frame
       waiting for ring space and of a frame being coded; every pipeline burst inside its
       client's buffers
     - ``fv_venc_top_desc_multicam``, ``fv_venc_top_desc_sensor``
     - sv
     - registered
   * - IDR plus P frames of one channel
     - MB types, partitions, intra modes, QP
     - ``fv_venc_enc_ipp_multicam``, ``fv_venc_enc_ipp_sensor``,
       ``fv_venc_enc_ipp_fast_pclk_multicam`` (PCLK at the core clock's 500 MHz)
     - cmd
     - registered
   * - A non-IDR I frame as the reference of the next P frame: I (IDR, POC 2), P (POC 4), I
       (non-IDR, POC 6), P (POC 8), one-row slices
     - bit-exact with the model and ffmpeg's decode; from the ring bytes: NAL header 0x65, then
       0x41 for the other three frames, frame_num 0 to 3, pic_order_cnt_lsb the POC,
       adaptive_ref_pic_marking_mode_flag 0
     - ``fv_venc_enc_ref_i_multicam``, ``fv_venc_enc_ref_i_sensor``
     - cmd
     - registered
   * - NV12 and I420 input with stride
     - both formats; stride larger than width
     - ``fv_venc_enc_src_nv12_multicam``, ``fv_venc_enc_src_i420_multicam``
     - cmd
     - registered
   * - Size not a multiple of 16, cropping
     - frame_cropping_flag 1; edge padding right and bottom
     - ``fv_venc_enc_crop_sensor``, ``fv_venc_enc_crop_multicam``
     - cmd
     - registered
   * - One-row, one-group and whole-frame slices
     - slice heights; mb_qp_delta on the first MB of later rows; skip-run merge across rows
     - ``fv_venc_enc_slice_row_multicam``, ``fv_venc_enc_slice_group_multicam``,
       ``fv_venc_enc_slice_frame_multicam``
     - cmd
     - registered
   * - Panning content; predictor outside the belt and outside the frame (race)
     - clamped centers on each side; padded partitions; every block read inside the live columns
       and belt rows (fv_rfc_chk a_brd_*_in_belt)
     - ``fv_venc_enc_pan_multicam``, ``fv_venc_enc_pan_sensor``
     - cmd
     - registered
   * - Random AXI latency, cross-ID reordering and backpressure
     - latency 0 to 400 cycles; ready low up to 50 cycles
     - ``fv_venc_enc_axi_random_multicam``, ``fv_venc_enc_axi_random_sensor``
     - cmd
     - registered
   * - Bitstream ring wrapping inside a NAL unit, emulation prevention straddling the wrap (race)
     - wrap inside a start code, inside 00 00 03, at a slice end; BYTE_COUNT of a frame larger
       than the ring
     - ``fv_venc_enc_ring_wrap_ep_multicam``
     - cmd
     - registered
   * - One channel's bitstream ring left unread (CH_BS_RD_PTR not moved) while another channel's
       frames complete bit-exact; rings sized for wraps inside a start code and at a slice end
     - the held real-time channel's frame slice waits (CH_STATUS.RING_STALL, RING_STALL
       interrupt) while the best-effort channel completes every frame; cg_ring.cp_wrap
       start_code and slice_end; every planned wrap read by the scoreboard
     - ``fv_venc_enc_ring_full_multicam``
     - cmd
     - registered
   * - Deblocking idc 0, 1 and 2 with alpha and beta offsets
     - each idc in I and P frames; offsets -6, 0, 6; idc 2 with slice boundaries inside the frame
       (one-row and group slices)
     - ``fv_venc_enc_dbf_idc_multicam``, ``fv_venc_enc_dbf_idc_sensor``
     - cmd
     - registered
   * - Intra16x16 and chroma intra modes on flat content; QP from 4 to 46 (descriptor QP)
     - cg_mb QP bands 0-9, 10-19, 30-39, 40-51; cg_i16 modes; cg_chroma modes
     - ``fv_venc_enc_qp_multicam``
     - cmd
     - registered
   * - Intra16x16 vertical and plane on content made for them (a plane above vertical stripes,
       one group slice)
     - cg_i16 vertical and plane (the plan must hold both, from the model's decisions)
     - ``fv_venc_enc_i16_multicam``
     - cmd
     - registered
   * - B frames with spatial direct mode: one channel coding I P B B P (each B after both its
       references, POC in display order, frame_num unchanged by the B frames); two channels at
       once (best-effort and real-time) moving in all four directions with vertical motion,
       one-row, group and whole-frame slices, random AXI latency, reordering and back-pressure
     - B_Skip or B_Direct_16x16, coded B MBs and bi-prediction (from the model's decisions: the
       plan must hold them); cg_mb B kinds, cg_part B partitions, cg_slice B heights; the colocated data read
       from the L1 reference's buffer (a read before its write response or of the wrong buffer
       changes the stream); belt tops of every group-start event against the model's (offsets
       of 0 only, doc/known-issues.rst)
     - ``fv_venc_enc_ipb_multicam``, ``fv_venc_enc_ipb_sensor``,
       ``fv_venc_enc_ipb_mix_multicam``, ``fv_venc_enc_ipb_mix_sensor``
     - cmd
     - registered
   * - B frames whose L0 and L1 name one picture: an IDR frame (POC 0), then B frames with
       POC 2, 4 and 6 whose descriptors name the IDR frame's buffers in both lists, 64x48,
       moving texture
     - luma edge segments between an L0-only and an L1-only block of the one picture with MVs
       less than 4 quarter samples apart and no coefficients (bS 0; counted from the model's
       MB data, printed, at least one), and between two bi-predicted blocks (printed);
       reconstruction against the model and ffmpeg's decode
     - ``fv_venc_enc_dbf_pic_multicam``, ``fv_venc_enc_dbf_pic_sensor``
     - cmd
     - registered
   * - Preemption of a best-effort channel with a full bitstream ring (race)
     - the switch at the group boundary the best-effort run has reached while its ring is full
       (RING_STALL at the doorbell): its run ends there, the frame preempted, the real-time frame
       coded, the preempted frame resumed after its ring is read (its deblocking state saved and
       restored, DBF_IDC 0) and bit-exact; the real-time start rows above give the checks
     - ``fv_venc_enc_rt_held_ring_multicam``, ``fv_venc_enc_rt_held_ring_sensor``,
       ``fv_venc_enc_rt_held_ring_s8_multicam``, ``fv_venc_enc_rt_held_ring_s8_sensor``
     - top
     - registered
   * - Preemption, group by group, of a best-effort channel with 16 staging slots whose
       bitstream ring stays full (race)
     - its runs end at the real-time doorbells and each resumption takes a new tag, until the
       tag reserve holds it (FV_TAG_BE best-effort tags, RING_STALL and PREEMPTED at a later
       doorbell); resumed after the ring read (DBF_IDC 0) and bit-exact; the real-time start row
       below gives the checks
     - ``fv_venc_enc_rt_tag_s16_multicam``, ``fv_venc_enc_rt_tag_s16_sensor``
     - top
     - registered
   * - Group switch with old-segment reads in flight (race)
     - new-group fills while leases of the old group are held
     - ``fv_venc_group_switch_multicam``
     - sv
     - planned
   * - Reference-read error on one channel while another runs (race), and bus errors on the
       channel's other reads and its writes
     - SLVERR and DECERR on the SRC, FILL, CFETCH and STGR reads and the COLW, RECW, STGW and BSW
       writes of one frame each; FSTAT BUS_ERROR with client, response, direction and a failing
       burst's address, the same in CH_ERR_*; only a prefix of slices published, nothing past
       RING_END; NEED_IDR of the next P frame; recovery at the next IDR frame; the other
       channel bit-exact throughout (COLR: B frames, not injected)
     - ``fv_venc_enc_bus_error_multicam``
     - cmd
     - registered
   * - Reset under traffic
     - CTRL.SOFT_RST with a descriptor read, then a status write outstanding; the three resets
       with a write and an APB crossing read outstanding; restart; valid frames coded after the
       resets; a started frame aborted and drained, then soft reset, then frames coded again
     - ``fv_venc_top_rst_multicam``, ``fv_venc_top_rst_sensor``,
       ``fv_venc_top_rst_started_multicam``, ``fv_venc_top_rst_started_sensor``
     - sv
     - registered
   * - Test mode: every reset net follows its pin (doc/integration.rst, design for test)
     - with test_en = 1, each pin raised and lowered alone and all three together; CTRL.SOFT_RST
       written: the soft-reset request rises and the unit and AXI reset nets stay with their pins;
       each net compared with its pin at every rising edge of the three clocks
     - ``fv_venc_top_test_en_multicam``, ``fv_venc_top_test_en_sensor``
     - sv
     - registered
   * - Scheduling: EDF among real-time channels, WRR among best-effort channels
     - EDF order; WRR quanta 1 and 4; deadline wrap
     - ``fv_venc_sched_multicam``
     - sv
     - planned
   * - Rate control: fixed QP, CBR, VBR, row QP
     - ten frames per mode with a scene change, one-group slices; row QPs inside the clamp and
       the DQP_ROW and slice limits, not constant under CBR and VBR, constant in fixed-QP mode;
       coded bits per MB printed against the target (no tolerance specified, doc/known-issues.rst)
     - ``fv_venc_enc_rc_multicam``
     - cmd
     - registered
   * - Memory port at the top level: regulators, AxQOS, outstanding limits, reserved write slots
     - four channels with unequal CH_REG_RATE, every 10,000-cycle window; CH_QOS on every burst;
       32 reads and 16 writes outstanding reached and never exceeded; reconstruction and bitstream
       writes while every read slot is taken (long read latency); an always-ready AXI memory
       with noisy 48x48 frames (bursts of the maximum length), four / two channels, every
       sliding 10,000-cycle window at most 105% of the budget
     - ``fv_venc_enc_regul_multicam``, ``fv_venc_enc_axi_limits_multicam``,
       ``fv_venc_enc_regwin_multicam``, ``fv_venc_enc_regwin_sensor``
     - cmd
     - registered
   * - Frame errors: staging overflow, bad descriptor, NEED_IDR, late skip
     - each FSTAT code
     - ``fv_venc_frame_errors_multicam``
     - sv
     - planned

Registers, interrupts, software
===============================

Register tests use the generated rtl/include/fv_regs.vh and sw/fv_venc_regs.h only for names;
expected values come from sw/regs/fv_venc_regs.csv.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - Register map: reset values, access types, reserved bits, PSLVERR cases, PSTRB merge, wait
       states
     - every register read after reset; each PSLVERR rule; partial strobes on multi-byte fields;
       wait states within the bound at the clock ratio (doc/registers.rst; 5 at the stated
       clocks, 11 with PCLK at the core clock's 500 MHz)
     - ``fv_venc_regs_multicam``, ``fv_venc_regs_sensor``, ``fv_venc_regs_fast_pclk_multicam``
       (PCLK 500 MHz)
     - sv
     - registered
   * - Core-domain register copies: every copied field, byte addresses and sizes, side effects
       (abort, soft reset, size writes), write pulses, reset under traffic
     - every copied register written 20 times or more; SOFT_RST written and held; every pulse
       seen
     - ``fv_sch_regs_copy_sensor``
     - sv
     - registered
   * - Interrupts: six causes per channel, W1C, enable, summary, irq level
     - each cause raised and cleared; cause raised during service stays pending
     - ``fv_venc_irq_multicam``
     - sv
     - planned
   * - Abort sequence and soft reset
     - abort of a P and an I frame at their first slice while another channel codes; ABORT_DONE,
       CH_ABORT and CH_CTRL.EN 0, NEED_IDR, no FRAME_ERR, a prefix of slices published, at most
       two groups' rows; restart with an IDR frame; soft reset with two channels' frames in flight:
       write beats with WSTRB low, registers after it, restart (aborts of preempted and idle
       channels: not yet)
     - ``fv_venc_enc_abort_multicam``, ``fv_venc_enc_soft_rst_multicam``
     - cmd
     - registered
   * - Abort with reconstruction writes in flight (sensor-node, two channels, 32x48 I and P
       frames, random read latency, long write latency)
     - CH_ABORT of channel 1 at its P frame's first RECW burst on AXI, so that the frame's
       locally completed RECW bursts queue behind an AXI one; RECW requests issued with more than
       CFG_MAX_WR_OUT writes outstanding at dbf's client port (counted, printed, at least one);
       FSTAT ABORTED, ABORT_DONE, restart with an IDR frame; channel 0 bit-exact throughout
     - ``fv_venc_enc_abort_recw_sensor``
     - top
     - registered
   * - Abort with late reconstruction-write responses (two real-time channels, one-group frames,
       128x64 multi-camera, 64x64 sensor-node): from b's 90th to 98th of 112 RECW bursts the
       RECW writes are answered 6,000 to 9,000 AXI cycles late, CH_ABORT of b 400 to 800 core
       cycles later, a's P frame waiting behind b's frame; ``_early``: every RECW write 1,500 to
       4,000 AXI cycles late, CH_ABORT at b's first to eighth RECW burst; the default latency
       again 30,000 core cycles after the abort
     - at dbf's RECW client port at most 16 requests without a response (its tag FIFO), peak
       printed; reached: 16 while mem's port is ready (multi-camera), above CFG_MAX_WR_OUT
       (sensor-node); some of b's RECW bursts completed locally; FSTAT ABORTED without
       FRAME_ERR, ABORT_DONE and CH_ABORT 0 within 100,000 core cycles of the latency's return;
       a's P frames, b's IDR and P frames bit-exact; no bound-checker assertion
     - ``fv_venc_enc_abort_late_b_multicam``, ``fv_venc_enc_abort_late_b_early_multicam``,
       ``fv_venc_enc_abort_late_b_sensor``
     - top
     - registered
   * - A slice larger than its bitstream ring (512 bytes, one-row slices of 48x32 noise at QP 0)
       ended by CH_ABORT while another channel waits behind it, WR_PTR = RD_PTR not 0
     - BUSY and RING_STALL before the abort; ABORT_DONE within the T_AD bound of the abort
       sequence; frame ABORTED with nothing published, CH_BS_WR_PTR unchanged; the other
       channel's four frames, then an IDR frame of the channel at the old WR_PTR, bit-exact and
       decoded by ffmpeg; no ABORT_DONE: CTRL.SOFT_RST must complete
     - ``fv_venc_enc_big_slice_multicam``, ``fv_venc_enc_big_slice_sensor``
     - top
     - registered
   * - CH_ABORT or CTRL.SOFT_RST of a best-effort frame whose unread 2,048-byte ring holds its
       next group's staging slots (one-row slices of 48-wide noise at QP 10, quantum 255): the
       run holding its second group's last MB (CH_STG_SLOT_CNT 8, 48x192), or the frame
       preempted at its first group (_pre: COUNT 4, 48x128); another channel meanwhile
       (best-effort rung while the MB is held, real-time coded while the frame is preempted)
     - held: the MB's source bytes and the later rows unread, BUSY, RING_STALL, PREEMPTED 0, the
       other channel not started; preempted: PREEMPTED and RING_STALL 1, the other channel's
       frames complete; abort: ABORT_DONE within the T_AD bound of the abort sequence (from the
       write, or from the run's last row record in the packer), ring unread until then, FSTAT
       ABORTED with a prefix of slices, PREEMPTED 0, no row of the frame after the run; soft
       reset: the checks of ``fv_venc_enc_soft_rst_multicam``; then an IDR frame of the channel
       and the other channel's frames bit-exact and decoded by ffmpeg
     - ``fv_venc_enc_held_abort_multicam``, ``_sensor``, ``fv_venc_enc_held_abort_pre_*``,
       ``fv_venc_enc_held_soft_rst_*``, ``fv_venc_enc_held_soft_rst_pre_*``
     - top
     - registered
   * - CH_ABORT, or a bus error of the frame's RECW, COLW or STGW writes, swept over 0 to 60 core
       cycles across a slice's last ring write responses and its slice-table record write (24
       and 48 IDR frames, STAB_N = 8, tables pre-filled with a marker)
     - every slice covered by CH_BS_WR_PTR has its record when WR_PTR is read; records
       0 .. SLICES - 1 as doc/formats.rst gives them, the others still the marker; BYTE_COUNT and
       RING_END of the published slices; no slice published whose last ring response came after
       sch_abort rose; frames that hit the window (sch_abort after the last ring response,
       record never on AXI) counted, and a sweep without one fails
     - ``fv_venc_enc_stab_abort_multicam``, ``fv_venc_enc_stab_bus_error_multicam``
     - top
     - registered
   * - Group-start events running ahead of the MB commands (sensor-node, rows in turn)
     - a best-effort channel of 16x80 frames (one MB per row) and a real-time channel of 32x48
       frames, doorbells back to back (BE I, RT I, BE P, RT P, ...); the checker rule
       sch_grp_first (a segment's first MB pushed only after its own event was taken by rfc);
       streams and reconstructions against the model and ffmpeg
     - ``fv_venc_enc_grp_first_sensor``
     - top
     - registered
   * - Driver against a register model; header offsets against the description
     - every register and field of the description; ring wrap; ISR clears only read causes
     - ``fv_venc_drv_test``
     - cmd
     - registered
   * - Generated tables up to date
     - gen_regs.py --check (run first by ``fv_venc_drv_test``)
     - ``fv_venc_drv_test``
     - cmd
     - registered
   * - Reference model against ffmpeg
     - model streams decoded by ffmpeg equal the model reconstruction (I, P and B cases, both
       configurations); the DPI-C layer reproduces the standalone encoder; the model's own
       library self-test
     - ``fvm_enc_ffmpeg``, ``fvm_dpi_check``, ``fvm_selftest``
     - cmd
     - registered

Throughput and latency (make perf, multi-camera, 1280x720)
==========================================================

Measured in core cycles by the environment; each test fails when its target (the requirements'
figure) is missed. The requirements state these targets at multi-camera only: the sensor-node
run codes the configuration's largest frame (352x288) and prints the same figures without a
target. Each test states the memory model it ran with. "100-cycle read latency" means 100 AXI
cycles from the AR transfer to its first R beat (the memory model's rd_lat_min = rd_lat_max =
100), as doc/mem.rst sizes the port; those runs have no back-pressure (READY always high, no R
or B gaps, no reordering). The other runs use the memory model's defaults: 1 to 24 AXI cycles
from the AR transfer to the first R beat, each READY high in 70% of cycles, R and B gaps in 20%
of cycles, cross-ID reordering and interleaving.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - I, P and B frames average at most 240 core cycles per MB
     - per frame and overall (I and P frames; I, P and B with ``fv_venc_enc_perf_b_multicam``)
     - ``fv_venc_enc_perf_multicam``, ``fv_venc_enc_perf_b_multicam``;
       ``fv_venc_enc_perf_sensor`` (352x288, figures only)
     - cmd
     - registered
   * - The same at a 100-cycle read latency (100 AXI cycles from the AR transfer to its first R
       beat)
     - per frame and overall, I and P, and I, P and B (1280x720); in make test an IDR, P and B
       frame of 512x64 (32 x 4 MBs, one-row slices, panning texture) per frame type, steady
       state from the reconstructed luma tile writes of the middle half of the frame's MBs
     - ``fv_venc_enc_perf_lat100_multicam``, ``fv_venc_enc_perf_b_lat100_multicam``;
       ``fv_venc_enc_lat100_multicam`` (make test)
     - cmd, top
     - registered
   * - Luma reference reads at most 1,100 bytes per MB on panning P frames
     - CH_REF_BYTES against the memory model's count
     - ``fv_venc_enc_perf_multicam``; ``fv_venc_enc_perf_sensor`` (352x288, figures only)
     - cmd
     - registered
   * - Real-time frame start within the current one-row slice plus 1,500 cycles of its doorbell,
       four best-effort channels loaded, 100-cycle read latency (100 AXI cycles from the AR
       transfer to its first R beat). At multi-camera the four one-row slices of a group are
       coded together and end with the group: a real-time frame's first MB is dispatched within
       1,500 cycles of the end of the best-effort group in progress at its doorbell, or of the
       doorbell when none is in progress
     - doorbell (CH_DESC_HEAD write completed on APB) to T_START (src takes the frame's first MB
       command; the status area's T_START agrees), the group in progress (from src taking its
       GRP_FIRST MB to src taking its GRP_LAST MB); doorbells in the middle of a group, in its
       last 1,500 cycles, around the next run's choice and just after the group's end; worst
       against 1,500
     - ``fv_venc_enc_rt_start_multicam`` (``dv/tests.list``: four best-effort channels of two
       256x64 IDR frames, eight chosen points), ``fv_venc_enc_rt_start_q2_multicam`` (quantum 2,
       256x128 frames, a doorbell in the last MBs of each group, preempting at the first);
       ``fv_venc_enc_rt_start_perf_multicam`` (512x64 frames, three per channel, a seeded point
       in every group)
     - top, cmd
     - registered
   * - The same with best-effort IDR, P and B frames: a continuing best-effort run holds its
       group's last MB until the belt offset d16 of that group is final, a real-time frame that
       waits ends the run there, and the preempted P and B frames resume bit-exact
     - doorbell (the command processor's CH_DESC_HEAD copy changes) to T_START, the group in
       progress (from its run's commit or the continuing decision at the previous group's last
       MB to src taking its GRP_LAST MB); seeded doorbells in a group's last MBs, just after its
       end, in its middle, and aimed at a belt-offset wait seen by the sequencer probe; per run
       the cycles a group's last MB is held for d16 and the doorbells that land in a hold; a
       best-effort group's last MB issued while a real-time frame waits carries RUN_LAST; no
       further best-effort group before the real-time frame; no best-effort group wait for d16;
       belt tops against the model; worst against 1,500
     - ``fv_venc_enc_rt_start_p_multicam`` (four best-effort channels of five 256x128 frames,
       I P B B P, quantum 1, 2, 1, 2), ``fv_venc_enc_rt_start_p_sensor`` (one best-effort channel
       of five 96x256 frames)
     - top
     - registered
   * - Real-time frame start within 1,500 cycles of its doorbell while a best-effort channel's
       bitstream ring stays full (race: preemption with a full bitstream ring), 100-cycle read
       latency: the best-effort run stops at a group end whose next group's staging slots are
       held by rows the full ring cannot take
     - best-effort 48x128 noise IDR frame at QP 10 (CH_STG_SLOT_CNT 4; 48x192 with 8, three
       groups), 2,048-byte ring, one-row slices, CH_BS_RD_PTR not moved; the real-time 32x32 IDR
       frame rung 4,000 cycles after the best-effort channel's last source read, its ring read
       30,000 cycles later: RING_STALL at the doorbell, doorbell to T_START (src taking the
       frame's first MB; the status area's T_START agrees) against 1,500, the real-time frame
       complete before the ring read, CH_STATUS.PREEMPTED 1 while it waits or runs, the
       best-effort frame resumed after the ring read and bit-exact
     - ``fv_venc_enc_rt_held_ring_multicam``, ``fv_venc_enc_rt_held_ring_sensor``,
       ``fv_venc_enc_rt_held_ring_s8_multicam``, ``fv_venc_enc_rt_held_ring_s8_sensor``
     - top
     - registered
   * - Real-time frame start within 1,500 cycles of its doorbell while best-effort runs stopped
       behind full bitstream rings hold frame tags (tag reserve), 100-cycle read latency
     - best-effort 48-pixel-wide noise IDR frames at QP 10, quantum 1, one-row slices, 2,048-byte
       rings, CH_BS_RD_PTR not moved (every row slice fits the ring, no two consecutive ones do:
       from the model); case a: four channels with CH_STG_SLOT_CNT 4, 48x192; case b: two with
       8, 48x192; sensor-node (two channels): one channel with 16, 48x256 (a) or 48x288 (b),
       preempted group by group by real-time frames handed over at the first MB of each of its
       runs (at most three); the measured real-time 32x32 IDR frame rung 6,000 cycles after the
       best-effort channels' last source read, their rings read 30,000 cycles later: at the
       doorbell at least FV_TAG_BE table entries valid for best-effort runs (CLS), of that many
       channels or all, each channel BUSY and RING_STALL, no best-effort frame done (the case
       reached); never more than FV_TAG_BE such entries; doorbell to T_START (src taking the
       frame's first MB; the status areas' T_START agree) against 1,500 and before the ring
       read, no best-effort group started in between, the real-time frame complete before the
       ring read; every best-effort frame preempted, resumed after the ring read and bit-exact
     - ``fv_venc_enc_rt_tag_multicam``, ``fv_venc_enc_rt_tag_sensor``,
       ``fv_venc_enc_rt_tag_b_multicam``, ``fv_venc_enc_rt_tag_b_sensor``
     - top
     - registered
   * - Real-time frames started within the current one-row slice plus 1,500 cycles of their
       doorbells while one best-effort channel with 16 staging slots and a full bitstream ring
       is preempted group by group, 100-cycle read latency: its runs hold their tags until the
       ring is read, and the tag reserve keeps tags for the real-time frames
     - best-effort 128x256 noise IDR frame at QP 10 (four groups), CH_STG_SLOT_CNT 16,
       4,096-byte ring, one-row slices, CH_BS_RD_PTR not moved; six real-time 16x16 frames (I,
       then P), each rung once the one before has completed, early in a best-effort group or
       once the best-effort channel has stopped; the ring read 30,000 cycles after the last
       doorbell: T_START (src taking the frame's first MB; the status area's T_START agrees)
       against 1,500 after the end of the group in progress at the doorbell (or the doorbell),
       every real-time frame complete before the ring read, at most FV_TAG_BE best-effort table
       entries valid (harness probe), the best-effort frame resumed after the ring read and
       bit-exact
     - ``fv_venc_enc_rt_tag_s16_multicam``, ``fv_venc_enc_rt_tag_s16_sensor``
     - top
     - registered
   * - Slice NAL unit in memory with its interrupt within 2,500 cycles of its last MB entering
       coarse search
     - per slice (from the src-to-ime handshake of the slice's last MB to the irq edge of its
       SLICE_DONE event record); worst (checked) and mean per frame type, I, P and B (a planned
       type that does not complete fails as not run); one-row, one-group and frame slices
     - ``fv_venc_enc_perf_multicam`` (I, P, one-row), ``fv_venc_enc_perf_b_multicam`` (I, P, B),
       ``fv_venc_enc_perf_group_multicam``, ``fv_venc_enc_perf_frame_multicam``;
       ``fv_venc_enc_perf_sensor`` (352x288, figures only)
     - cmd
     - registered
   * - Regulators hold each channel within 5% of its byte budget over 10,000 cycles
     - every window of 10,000 cycles, every channel (four channels, ten frames each); worst
       deviation per channel printed; always-ready AXI with noisy frames in both configurations
     - ``fv_venc_enc_regul_perf_multicam``; ``fv_venc_enc_regwin_multicam``,
       ``fv_venc_enc_regwin_sensor`` (make test)
     - cmd
     - registered
   * - Regulators at low CH_REG_RATE: the share of its budget that a channel with requests
       always waiting moves, against the gain g of doc/mem.rst (regulators)
     - one channel alone on an always-ready AXI memory, IDR and P frames back to back at
       CH_REG_RATE 32, 64 (CH_REG_DEPTH 64 and 4,096) and 150 / 80 (multi-camera / sensor-node);
       share over the span and over the cycles with a request waiting (at least g / r less 2
       points, at most 105%), fullest 10,000-cycle window at most 105%, gated by the regulator
       in most of the span; g / r, both shares and the fullest window printed
     - ``fv_venc_enc_regul_low_multicam``, ``fv_venc_enc_regul_low_sensor`` (make test)
     - top
     - registered

Sign-off checks (later)
=======================

Run once every unit runs at the top level.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 6 8

   * - Feature
     - Cover points
     - Test
     - Kind
     - Status
   * - Coverage: 90% of RTL lines and branches, exclusions with reasons; covergroups on MB types,
       partitions, intra modes, clamped centers, QP, switch points
     - make coverage: line and branch points of rtl/ per unit folder and in total; the bins of
       dv/coverage/fv_venc_enc_cov.bins (section Coverage below)
     - ``coverage``
     - make
     - exists (in CI)
   * - Formal: arbiters, FIFOs, credit counters proven by SymbiYosys, the same properties run as SVA
       in Verilator
     - make formal (proofs of fv_fifo_sync, fv_arb_rr and fv_credit; the other arbiters, FIFOs
       and counters are checked by their bound SVA only)
     - ``formal``
     - make
     - exists (in CI)
   * - Mutants: 30 one-line faults, half in control logic, each caught by a named test
     - make mutants (dv/mutants/mutants.tsv, doc/mutants.rst)
     - ``mutants``
     - make
     - exists (in CI)
   * - Layout of the smallest configuration: routed, no DRC, no negative slack at both corners;
       gate-level reset check in Icarus
     - make pnr
     - ``pnr``
     - make
     - planned


Coverage
========

``make coverage`` (dv/coverage/fv_cov_report.py) measures the tests of ``dv/tests.list`` as
``make test`` ran them (``COVERAGE_LIST`` names another list; ``FV_BUILD_ROOT`` the tests'
build folder, as for the runner). CI runs it after ``make test``.

Instrumentation
    The unit and sv builds of the tests have ``--coverage-line``: the sv builds of
    dv/run_tests.py (the reset smoke tests' whole-encoder builds included), the DPI-C unit tests
    (dv/unit/tq/fv_ut_dpi_run.sh) and the environment self-tests (dv/tests/fv_env_run.sh, which
    also keeps ``--coverage-user`` for the covergroups). The shared whole-encoder models of the
    kind ``top`` tests carry the covergroups (``--coverage-user``) and no line points: line
    points slow the whole encoder's simulation about fourfold, and the RTL's line and branch
    figures come from the unit tests and the reset smoke tests.
    dv/coverage/fv_cov.vlt turns coverage off for dv/ and Verilator's standard library, so that
    only the RTL carries line and branch points. Toggle coverage is not collected: the
    requirements ask for lines and branches. Each run writes ``coverage.dat`` into its test
    folder, outside the ``obj/`` folder that the runner deletes after a pass; the runner deletes
    the file before a run and renames it ``coverage_failed.dat`` when the test fails, so only
    passed runs count.
Figures
    verilator_coverage merges the data files. A line point is a statement block and a branch
    point an arm of an if, case or conditional operator, as Verilator counts them; a point is
    hit when any instance of its module hit it in any test. The report gives each RTL file,
    each unit folder (rtl/<unit>) and the total, each against 90% of the line points and 90% of
    the branch points, and lists every point not hit (``_coverage/uncovered.txt`` beside the
    tests' folders). Code that no tested parameter set elaborates carries no point and is not
    counted; an RTL file with procedural code and no point at all is reported as not elaborated
    and is a miss.
Exclusions
    dv/coverage/exclusions lists the points that cannot be reached by design, each with its
    reason: constant functions called only in localparam expressions, and behaviour that the
    block's contract forbids and a bound checker asserts never happens. An entry names the
    file, the point kind and the text of the source line (or a whole function); an entry that
    matches no point fails the target.
Cover points
    The bins of dv/coverage/fv_venc_enc_cov.bins (MB kinds, QP ranges, partitions per slice
    type, Intra4x4, Intra16x16 and chroma modes, clamped centers per side and cause, slice type
    and height, ring wrap kinds, switch points) must be hit by the top-level encoding tests
    (``fv_venc_enc_*``) together. The model-driven bins of dv/tests/fv_env_cov.bins stay the
    check of ``fv_env_sb_cover``.
Verdict
    The target fails on a missing data file of a test that builds RTL (known failures of
    dv/tests.known_fail excepted), a tool failure or an unparsed line, and on each figure below
    90%, file not elaborated or bin not hit that dv/coverage/known_misses does not list with its
    reason; every key of that file must also stand in doc/known-issues.rst.
