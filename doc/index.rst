Fulmar-VENC
===========

Fulmar-VENC is an eight-channel H.264/AVC Main-profile (CAVLC) video encoder IP: pixels in
memory to an Annex B byte stream, 3840x2160 at 60 frames per second in aggregate,
hierarchical motion estimation with a sliding reference cache, deadline scheduling of
channels, a 128-bit AXI4 master and an APB4 register port. It ships in two configurations,
multi-camera and sensor-node.

This specification comes before the RTL: the RTL and the reference model are written from it
independently and must agree.

.. toctree::
   :maxdepth: 2
   :caption: Specification

   architecture
   interfaces
   formats
   belt
   algorithms-me
   algorithms-coding
   registers
   integration
   testplan
   known-issues

.. toctree::
   :maxdepth: 1
   :caption: Unit microarchitecture

   sched
   mem
   src
   refc
   ime
   fme
   md
   tq
   nbr
   dbf
   ec
   rc
   common
