# Fulmar-VENC

Fulmar-VENC is an eight-channel H.264/AVC Main-profile (CAVLC) video encoder IP for edge vision
SoCs: pixels in memory to an Annex B byte stream, hierarchical motion estimation with a sliding
reference cache, deadline scheduling of channels, a 128-bit AXI4 master and an APB4 register
port, for ASAP7 at 500 MHz core clock. The specification is in `doc/` (reStructuredText, start
at `doc/index.rst`); what is not built yet, and every test or check that fails or has not run,
is listed in `doc/known-issues.rst`.

Every unit of the first release is connected at the top level in both configurations, and the
block encodes IDR, P and non-reference B frames end to end: the top-level encoding tests compare
every byte of the bitstream ring, every status area and every reconstructed frame with the
reference model, and ffmpeg's decode of each stream with the reconstruction. Top-level tests also
cover CBR and VBR rate control, the per-channel regulators and AxQOS, SLVERR and DECERR on one
channel's reads and writes while another codes, per-channel abort (also of a slice larger than
its ring, and between a slice's last ring write and its slice-table record), soft reset, test
mode, the real-time start latency with four loaded best-effort channels, and the preemption of
best-effort IDR, P and B frames by real-time ones and their resumption, bit-exact
(`fv_venc_enc_rt_start_q2_multicam`, `fv_venc_enc_rt_start_p_*`), also while the best-effort
channel's bitstream ring stays full (`fv_venc_enc_rt_held_ring_*`) and while best-effort runs
stopped behind full rings hold frame tags (`fv_venc_enc_rt_tag_*`), and an abort while the
reconstruction writes' responses come thousands of cycles late (`fv_venc_enc_abort_late_b_*`).

## Block diagram

```
   PCLK (100 MHz)  |              core_clk (500 MHz)                       | axi_aclk (400 MHz)
                   |                                                       |
   APB4 -->+------+|   +--------------------------------------------+     |
           | APB4 ||   | sch: shadows, core registers, descriptor   |     |
           | slave|<=HS=>| rings, EDF / WRR, MB sequencer, context  |     |
           | regs ||   | RAM, frame-parameter table, abort          |     |
   irq  <--+------+|   +--+--------+--------+--------+---------------+     |
                   |      |MB cmd  |MB cmd  |group   |row QP    ^ done,     |
                   |      v        v        v start  v          | errors    |
                   |   +-----+  +-----+  +------+  +----+       |           |
                   |   | src |  | nbr |  | rfc  |  | rc |<-- sizes (vlc)    |
                   |   +--+--+  +--+--+  +--+---+  +----+                   |
                   |      |sub MB  |pred   |subsampled and block reads,     |
                   |      v        v       v leases                         |
                   |  [2 ime]->[3 rfn]->[4 fme]->[5 md]->[6 tq]-+->[7 vlc]->[nal]
                   |                                            +->[7 dbf]  |
                   |                                                       |
                   |  +--------------------------------------------------+ |   +--------+
                   |  | mem: client ports, token buckets, write credits, |<=AF=>| AXI4   |--> AXI
                   |  | return buffers, error routing                    | |   | master |
                   |  +--------------------------------------------------+ |   +--------+

   HS: fv_sync_handshake (register accesses in, interrupt events out)
   AF: fv_fifo_async (AR, AW, W toward AXI; R, B toward the core)
```

## What is built

| Part | State |
|---|---|
| Specification (`doc/`) | architecture, interfaces, memory formats, belt geometry, algorithms, register map, integration, test plan, a microarchitecture page per unit |
| Common cells (`rtl/common`) | FIFOs, synchronizers, arbiter, skid buffer, credit counter, RAM and clock-gate wrappers with the ASAP7 macro mapping; unit tests, bound checkers, SymbiYosys proofs of the FIFO, arbiter and credit counter |
| Top level (`rtl/top`) | `fv_venc` with the register file and interrupt, command processor, memory port, source fetch and rate control; `fv_venc_pipe` with the MB pipeline: reference cache, coarse search, refinement and fractional search, mode decision, neighbor context, motion compensation, transform and reconstruction, deblocking, CAVLC coder and NAL packer; the two configuration wrappers |
| Unit testbenches | every unit against the reference model or the specification (`dv/unit`) |
| Reference model (`dv/model`) | whole-encoder C++ model (I, P, B), standalone encoder checked by ffmpeg decoding, DPI-C layer |
| Verification environment (`dv/agents`, `dv/env`, `dv/tests`) | AXI4 slave memory model, APB4 agent, protocol checkers, frame producer, moving textures, scoreboard, covergroups, each with self-tests that show they fail on a wrong input; top-level register, descriptor, reset and encoding tests |
| Software (`sw/`) | register header and a small driver, generated from `sw/regs/fv_venc_regs.csv` |

## Configurations

| Configuration | Top module | File list | Channels | Max width | AXI data | Reads / writes outstanding |
|---|---|---|---|---|---|---|
| multi-camera | `fv_venc_multicam` | `rtl/fv_venc_multicam.f` | 8 | 4096 | 128 bits | 32 / 16 |
| sensor-node | `fv_venc_sensor` | `rtl/fv_venc_sensor.f` | 2 | 352 | 64 bits | 4 / 4 |

## Build and test

The test command is

    make lint test elab coverage formal mutants

(`make lint`: Verilator `-Wall`, slang and the Verible format check on both configurations;
`make test`: the tests of `dv/tests.list`, failures listed in `dv/tests.known_fail` reported but
not counted; `make elab`: the Yosys elaboration check of both configurations; `make coverage`:
line and branch coverage of `rtl/` against 90% and the cover points of
`dv/coverage/fv_venc_enc_cov.bins`, from the data `make test` leaves; `make formal`: the
SymbiYosys proofs of `dv/formal`; `make mutants`: the 30 deliberate one-line faults of
`dv/mutants` (doc/mutants.rst), each in a copy of the tree against its killing test).
`.ci/run` installs the packages the checks use (ffmpeg, python3-docutils, perl, python3-click,
ccache), runs the same targets, prints each one's wall time and, last, the test runner's
`N passed, N failed`, and exits non-zero when any target fails.

`make test` (`dv/run_tests.py`) runs as many tests at once as it has cores (those `taskset`
leaves it), bounded by the available memory over the peak resident size of one whole-encoder
build or run; `JOBS=<n>` sets the count. Every top-level test on `tb_fv_venc_top` shares one
whole-encoder model per configuration, built once per run before its tests; every Verilator
build compiles through ccache (`build/ccache`). `make perf` runs the 1280x720 measurements of
`dv/tests_perf.list`; `make synth` synthesizes each configuration bottom-up on ASAP7 through the
OpenROAD flow scripts (`FLOW_HOME`): one run per unit with its instance's parameters, then the
top level with the units as black boxes, then OpenSTA of the design assembled from the unit
netlists at the slow corner, so the paths between units are timed (doc/integration.rst,
synthesis); with `SYNTH_TOP`, `SYNTH_F` and `SYNTH_SDC` it synthesizes one module on its own.
`make ff-arrays` lists the flip-flop registers above 4 Kbit of each configuration.

## Measured results

Each figure names the target that measured it; the requirements' targets and every miss are in
`doc/known-issues.rst`. The memory model (dv/agents/axi) runs in one of three settings, named in
each row:

- *default*: read and write latency drawn per burst from 1 to 24 AXI cycles, ARREADY, AWREADY
  and WREADY high in 70% of cycles, R and B beats withheld in 20% of the cycles where one could
  be offered, responses of different IDs reordered and their read beats interleaved;
- *100-cycle*: every read answered 100 AXI cycles after its AR transfer (to its first R beat),
  every READY high, no withheld beats;
- *ideal*: every response after one AXI cycle, every READY high, no withheld beats, in order.

| Figure | Value | Memory model | Measured by |
|---|---|---|---|
| Core cycles per MB, 1280x720 IDR + P, multi-camera (target 240) | 205.3 (I 185.7, P 224.9) | default | `make perf` (`fv_venc_enc_perf_multicam`) |
| Core cycles per MB, 1280x720 IDR + P, multi-camera (target 240) | 232.5 (I 202.2, P 262.8: the P frame alone missed) | 100-cycle | `make perf` (`fv_venc_enc_perf_lat100_multicam`) |
| Core cycles per MB, 1280x720 I, P, then the B frame between them (target 240) | 223.2 over the three (B 259.3: the B frame alone missed) | default | `make perf` (`fv_venc_enc_perf_b_multicam`) |
| Core cycles per MB, 1280x720 I, P, then the B frame between them (target 240) | 247.1 over the three: missed (P 262.8, B 276.4) | 100-cycle | `make perf` (`fv_venc_enc_perf_b_lat100_multicam`) |
| Core cycles per MB in steady state, 512x64 I, P, B (target 240) | I 197.5, P 200.7, B 206.2 | 100-cycle | `make test` (`fv_venc_enc_lat100_multicam`) |
| Luma reference bytes per MB, panning P frame, 1280x720 (target 1,100) | 978.5 | default and 100-cycle | `make perf` (`fv_venc_enc_perf_multicam`, `fv_venc_enc_perf_lat100_multicam`) |
| Slice-done latency from the last MB's coarse-search entry (target 2,500) | worst I 4,070 and P 1,787: missed | default | `make perf` (`fv_venc_enc_perf_multicam`) |
| Slice-done latency from the last MB's coarse-search entry (target 2,500) | worst I 5,128 and P 2,046: missed | 100-cycle | `make perf` (`fv_venc_enc_perf_lat100_multicam`) |
| Real-time start, doorbell to first MB dispatch after the end of the best-effort group in progress (target 1,500), four best-effort channels of 512x64 frames, quantum 1 | worst 321 | 100-cycle | `make perf` (`fv_venc_enc_rt_start_perf_multicam`) |
| Real-time start as above, best-effort runs of quantum 2 (two groups each, preempted at a group boundary) | worst 264 | 100-cycle | `make test` (`fv_venc_enc_rt_start_q2_multicam`) |
| Real-time start as above, best-effort IDR, P and B frames, quanta 1 and 2 | worst 298 (multi-camera), 1,478 (sensor-node, one best-effort channel) | 100-cycle | `make test` (`fv_venc_enc_rt_start_p_multicam`, `_sensor`) |
| Real-time start, doorbell to first MB dispatch, while the best-effort channel's bitstream ring stays full (target 1,500) | 170 (multi-camera), 186 (sensor-node) | 100-cycle | `make test` (`fv_venc_enc_rt_held_ring_*`) |
| Regulators, fullest 10,000-cycle window of four channels against the byte budget (target within 5%) | 100.31%, 101.12%, 101.83%, 101.82% (CH_REG_RATE 176, 224, 288, 352) | ideal | `make perf` (`fv_venc_enc_regul_perf_multicam`) |
| Regulators, noisy frames, every 10,000-cycle window (target at most 105%) | fullest 104.26%, 103.31%, 97.99%, 87.85% | ideal | `make test` (`fv_venc_enc_regwin_multicam`) |
| Regulators, sustained share of the byte budget of one channel with requests waiting, CH_REG_RATE 32 and 64 (target within 5%) | multi-camera 59.6% and 82.5%, sensor-node 81.4% and 93.0%: missed. The gain (doc/mem.rst) is within 5% from CH_REG_RATE 150 (multi-camera) and 80 (sensor-node); there the share over the test's span is 92.5% and 94.4%, a request waiting in 91.6% and 96.7% of it. Fullest 10,000-cycle window at most 103.7% | ideal | `make test` (`fv_venc_enc_regul_low_multicam`, `_sensor`) |
| Memory port, R and W beats per AXI cycle without backpressure | 1.0000 and 1.0000 | unit bench | `make test` (`fv_mem_128`) |
| Coarse search, cycles per MB, P / B (budget 200) | 111 / 178 (multi-camera), 36 / 62 (sensor-node) | unit bench | `make test` (`fv_ime_multicam`, `fv_ime_sensor`) |
| Transform and reconstruction, cycles per MB (budget 200) | 109.0 | unit bench | `make test` (`fv_tq_mb`) |
| Deblocking, cycles per MB (budget 200) | 126.7 | unit bench | `make test` (`fv_dbf`) |
| Mutants killed | 29 of 30, 1 waived | | `make mutants` |
| `.ci/run` wall time on a clean clone, two cores / six cores (`taskset`) | 1,457 s on eight cores (lint 97, test 957 with 211 passed, 0 failed and 7 known failures, elab 121, coverage 3, formal 2, mutants 273); earlier trees: 3,323 s on two cores, 1,245 s on six | | `.ci/run` |
| Timing of the multi-camera configuration assembled from its unit netlists, syn/fv_venc.sdc | setup at the slow corner: core +40.1, AXI +1,397.6, APB +6,029.2 ps; hold at the fast corner: core -22.0, AXI -5.8, APB -1.5 ps, missed (registers into RAM macros and input ports, before the layout flow's hold repair); no path between two domains outside the crossing cells | | `make synth` (complete bottom-up run, fv_sch_cmd, fv_dbf and fv_nal synthesized again after their last change, `doc/known-issues.rst`) |

CH_REG_RATE 1 to 31 are refused (PSLVERR).

### Synthesis (ASAP7, multi-camera, `make synth`)

Cells, flip-flops and memory macros of each unit's ORFS netlist, synthesized with the parameters
of its instance (cells are standard cells, flip-flops included, macros excluded). The netlists
are those of a complete bottom-up `make synth SYNTH_CONFIGS=multicam` run (every unit and the top
level, about two hours at three jobs, fv_md most of it) of the tree before the tag reserve and
the deblocking filter's write-engine and line-buffer changes, with `fv_sch_cmd`, `fv_dbf` and
`fv_nal` synthesized again (the units whose RTL changed since) and the assembled design timed
again by the run's OpenSTA steps (`doc/known-issues.rst`, timing). The
registers above 4 Kbit that stay in flip-flops (`make ff-arrays`) are listed in
`doc/known-issues.rst`.

| Unit (instance) | Cells | Flip-flops | Macros | Macro bits |
|---|---|---|---|---|
| `fv_md` (u_venc.u_pipe.u_md) | 996,822 | 117,533 | 4 | 24,576 |
| `fv_fme` (u_venc.u_pipe.u_fme) | 396,853 | 52,837 | 102 | 155,392 |
| `fv_ime` (u_venc.u_pipe.u_ime) | 123,111 | 16,900 | 0 | 0 |
| `fv_rfn` (u_venc.u_pipe.u_rfn) | 150,899 | 21,569 | 0 | 0 |
| `fv_rfc` (u_venc.u_pipe.u_rfc) | 452,997 | 75,854 | 128 | 1,048,576 |
| `fv_tq_mb` (u_venc.u_pipe.u_tq) | 137,669 | 13,182 | 11 | 31,936 |
| `fv_mc` (u_venc.u_pipe.u_mc) | 88,074 | 14,359 | 53 | 115,392 |
| `fv_dbf` (u_venc.u_pipe.u_dbf) | 92,606 | 9,103 | 38 | 294,912 |
| `fv_vlc` (u_venc.u_pipe.u_vlc) | 44,868 | 7,829 | 2 | 16,384 |
| `fv_nal` (u_venc.u_pipe.u_nal) | 43,916 | 5,762 | 8 | 30,464 |
| `fv_nbr` (u_venc.u_pipe.u_nbr) | 68,420 | 14,030 | 16 | 131,072 |
| `fv_mem_port` (u_venc.u_mem_port) | 122,559 | 22,598 | 27 | 59,904 |
| `fv_sch_regs` (u_venc.u_sch_regs) | 36,902 | 7,495 | 0 | 0 |
| `fv_sch_cmd` (u_venc.u_sch_cmd) | 74,484 | 14,144 | 2 | 8,192 |
| `fv_src` (u_venc.u_src) | 30,376 | 4,589 | 4 | 32,768 |
| `fv_rc` (u_venc.u_rc) | 18,696 | 2,454 | 2 | 16,384 |
| top level (reset synchronizers, wiring) | 27 | 8 | 0 | 0 |
| **total** | 2,879,279 | 400,246 | 397 | 1,965,952 |

The timing of each unit synthesized on its own and of the assembled design, with the SDC's port
delays, drive, load and clock uncertainty, is listed in `doc/known-issues.rst`.
