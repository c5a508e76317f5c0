============
Known issues
============

Features of the first release not yet built, missed targets, failing tests and checks not yet
run, one line and a reason each. A release has none of the first three kinds.

Units not yet built
===================

Until these units exist, ``fv_venc`` holds its outputs idle: no AXI request, every APB access
ends with ``PSLVERR``, ``irq`` low.

- sched (channel scheduler and command processor, registers, interrupts, abort): not built yet;
  the register map (doc/registers.rst) is specified first.
- mem (memory port, regulators, QoS, AXI4 master): not built yet; its interfaces are being
  specified.
- src (source fetch and subsampler): not built yet.
- refc (sliding reference cache): not built yet; the belt format is being specified.
- ime (coarse integer search): not built yet.
- fme (refinement and fractional search): not built yet.
- md (intra prediction and mode decision): not built yet.
- tq (transform, quantization, reconstruction, motion compensation): not built yet.
- nbr (neighbor context and motion-vector prediction): not built yet.
- dbf (deblocking filter): not built yet.
- ec (CAVLC coder and NAL packer): not built yet.
- rc (rate control): not built yet; the algorithm is specified in doc/algorithms-coding.rst.

Tests and measurements
======================

- Every test of doc/testplan.rst with status planned: not written yet, because the units it
  exercises do not exist.
- The throughput and latency figures (cycles per MB, reference bytes per MB, frame-start
  latency, slice-done latency, regulator accuracy): not measured; they need the whole pipeline.
- ``fv_venc_drv_test`` (driver against a register model): runs by hand, not yet in
  ``dv/tests.list``.

Checks not yet run
==================

- coverage (90% of lines and branches, the test plan's cover points): not run; it starts once
  every unit runs at the top level.
- formal (SymbiYosys proofs of the arbiters, FIFOs and credit counters): not run yet.
- mutants (30 one-line RTL faults): not run; they are drawn once the units exist.
- pnr (layout of the smallest configuration, gate-level reset check): not run; it needs the
  whole design.
- synth (synthesis and timing of multi-camera): not meaningful until the units exist.
