Fulmar-VENC
===========

Fulmar-VENC is an eight-channel H.264/AVC Main-profile (CAVLC) video encoder IP: pixels in
memory to an Annex B byte stream, 3840x2160 at 60 frames per second in aggregate,
hierarchical motion estimation with a sliding reference cache, deadline scheduling of
channels, a 128-bit AXI4 master and an APB4 register port. It ships in two configurations,
multi-camera and sensor-node.

This specification comes before the RTL: the RTL and the reference model are written from it
independently and must agree.

Pages of the specification (reStructuredText, each readable on its own with docutils; a page
refers to another by its file name):

- ``architecture.rst``: units, clock domains, coding order, slices, the MB pipeline, the
  frame-parameter table, ordering and error handling
- ``interfaces.rst``: every interface between units, to the signal
- ``formats.rst``: memory formats (descriptor, tiles, staging slots, bitstream ring, save area)
  and the context RAM
- ``belt.rst``: the sliding reference cache
- ``algorithms-me.rst``: motion-estimation algorithms
- ``algorithms-coding.rst``: intra, mode decision, transform, rate control, bitstream syntax
- ``registers.rst``: the register map (it includes the generated ``registers_table.rst``)
- ``integration.rst``: ports, clocks, resets, memory and bring-up for the SoC integrator
- ``testplan.rst``: features, cover points and tests
- ``known-issues.rst``: features not built, missed targets, failing tests, checks not run

Unit microarchitecture pages, one per unit, are added with the units: ``sched.rst``, ``mem.rst``,
``src.rst``, ``refc.rst``, ``ime.rst``, ``fme.rst``, ``md.rst``, ``tq.rst``, ``nbr.rst``,
``dbf.rst``, ``ec.rst``, ``rc.rst`` and ``common.rst``. Until a page exists, the pages above that
name it (for example doc/refc.rst) refer to what it will fix; this index lists it when it is
written. Written so far:

- ``sched.rst``: the channel scheduler's command processor (descriptor rings, checks, channel
  choice, MB sequencer, retirement)
- ``sched_regs.rst``: the register file of sched, its clock-domain crossing and the interrupt
- ``mem.rst``: the memory port
- ``src.rst``: source fetch and subsampler
- ``refc.rst``: sliding reference cache
- ``ime.rst``: coarse integer search
- ``fme.rst``: refinement and fractional search
- ``tq.rst``: transform, quantization and reconstruction
- ``md.rst``: mode decision
- ``nbr.rst``: neighbor context and motion-vector prediction
- ``mc.rst``: motion compensation (stage 6a of the reconstruction unit)
- ``ec.rst``: CAVLC coder and NAL packer
- ``dbf.rst``: deblocking filter
- ``rc.rst``: rate control

Verification pages:

- ``mutants.rst``: the deliberate one-line faults of ``make mutants``, their draw and results
