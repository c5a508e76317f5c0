# Fulmar-VENC

Fulmar-VENC is an eight-channel H.264/AVC Main-profile (CAVLC) video encoder IP for edge vision
SoCs: pixels in memory to an Annex B byte stream, hierarchical motion estimation with a sliding
reference cache, deadline scheduling of channels, a 128-bit AXI4 master and an APB4 register
port, for ASAP7 at 500 MHz core clock. The specification is in `doc/` (reStructuredText, start
at `doc/index.rst`); what is not built yet, and every test or check that fails or has not run,
is listed in `doc/known-issues.rst`.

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

The block is being built unit by unit; this list says what exists and runs today.

| Part | State |
|---|---|
| Specification (`doc/`) | architecture, interfaces, memory formats, belt geometry, algorithms, register map, integration, test plan |
| Common cells (`rtl/common`) | FIFOs, synchronizers, arbiter, skid buffer, credit counter, RAM and clock-gate wrappers with ASAP7 mapping; unit tests and bound checkers |
| Top level (`rtl/top`) | `fv_venc` with its final ports and the two configuration wrappers; the register file, the command processor and the memory port are connected: registers, interrupts, descriptor fetch and checks work |
| Units with unit tests against the reference model | tq (transform, quantization, reconstruction), the CAVLC residual coder of ec |
| Units built, not yet at the top level | tq, ec (CAVLC coder, NAL building blocks), src (source fetch), rc (rate control); see `doc/known-issues.rst` |
| Reference model (`dv/model`) | whole-encoder C++ model (I, P, B), standalone encoder checked by ffmpeg decoding, DPI-C layer |
| Verification environment (`dv/agents`, `dv/env`) | AXI4 slave memory model, APB4 agent, protocol checkers, frame producer, moving textures, scoreboard, covergroups, each with self-tests that show they fail on a wrong input |
| Software (`sw/`) | register header and a small driver, generated from `sw/regs/fv_venc_regs.csv` |

Until the MB pipeline is complete at the top level the block does not encode; the units not
yet at the top level are listed in `doc/known-issues.rst`.

## Configurations

| Configuration | Top module | File list | Channels | Max width | AXI data | Reads / writes outstanding |
|---|---|---|---|---|---|---|
| multi-camera | `fv_venc_multicam` | `rtl/fv_venc_multicam.f` | 8 | 4096 | 128 bits | 32 / 16 |
| sensor-node | `fv_venc_sensor` | `rtl/fv_venc_sensor.f` | 2 | 352 | 64 bits | 4 / 4 |

## Build and test

The test command is

    make lint test elab

(`make lint`: Verilator `-Wall`, slang and the Verible format check on both configurations;
`make test`: the tests of `dv/tests.list`; `make elab`: the Yosys elaboration check of both
configurations). `.ci/run` installs the packages the tests use (ffmpeg, python3-docutils) and
runs the same command. `make synth` runs ASAP7 synthesis and slow-corner timing through the
OpenROAD flow scripts (`FLOW_HOME`); `make formal` runs the SymbiYosys proofs of `dv/formal`.

## Measured results

Each figure names the target that measured it.

| Figure | Value | Target that measured it |
|---|---|---|
| tq MB datapath, cycles per MB (stage budget 200) | 109.0 | `make test` (`fv_tq_mb`) |
| tq MB datapath alone, worst slack at the slow corner, 2 ns clock | +61.9 ps | `make synth SYNTH_TOP=fv_tq_mb SYNTH_F=rtl/tq/tq.f SYNTH_SDC=syn/fv_unit.sdc` |

The throughput, latency and bandwidth targets of the requirements need the whole pipeline and
are not measured yet (`doc/known-issues.rst`).
