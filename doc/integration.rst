===========
Integration
===========

This page is for the SoC integrator: the ports of the block, its clocks and resets, the two
shipped configurations, the memory software must provide, the bring-up sequence, the timing
constraints expected at the boundary and the test mode.

Ports of fv_venc
================

All AXI and APB signals follow the AMBA AXI4 and APB4 specifications. Widths come from the
parameters (``AXI_ID_W`` = 4, ``AXI_ADDR_W`` = 40, ``AXI_DATA_W`` = 128 or 64,
``APB_ADDR_W`` = 16).

.. list-table::
   :header-rows: 1
   :widths: 24 8 12 56

   * - Port
     - Dir
     - Domain
     - Function
   * - ``core_clk``, ``core_rst_n``
     - in
     - core
     - Core clock (500 MHz) and its active-low asynchronous reset
   * - ``axi_aclk``, ``axi_aresetn``
     - in
     - AXI
     - AXI clock (400 MHz) and its active-low asynchronous reset
   * - ``PCLK``, ``PRESETn``
     - in
     - APB
     - APB clock (100 MHz) and its active-low asynchronous reset
   * - ``test_en``
     - in
     - static
     - DFT: forces every clock-gate enable on and bypasses the reset synchronizers; 0 in
       mission mode
   * - ``irq``
     - out
     - APB
     - Interrupt, level, active high, from a register (see doc/registers.rst)
   * - ``m_axi_aw*``: ``id addr len size burst lock cache prot qos valid ready``
     - out/in
     - AXI
     - AXI4 master write address channel (``awready`` in)
   * - ``m_axi_w*``: ``data strb last valid ready``
     - out/in
     - AXI
     - Write data channel (``wready`` in)
   * - ``m_axi_b*``: ``id resp valid ready``
     - in/out
     - AXI
     - Write response channel (``bready`` out)
   * - ``m_axi_ar*``: ``id addr len size burst lock cache prot qos valid ready``
     - out/in
     - AXI
     - Read address channel (``arready`` in)
   * - ``m_axi_r*``: ``id data resp last valid ready``
     - in/out
     - AXI
     - Read data channel (``rready`` out)
   * - ``PSEL PENABLE PWRITE PADDR PWDATA PSTRB PPROT``
     - in
     - APB
     - APB4 slave request; ``PPROT`` is ignored
   * - ``PRDATA PREADY PSLVERR``
     - out
     - APB
     - APB4 slave response

AXI master behavior: incrementing bursts only, ``AxLOCK`` 0 (no exclusive access), one ID per
internal client with responses reordered freely across IDs, at most ``CFG_MAX_RD_OUT`` reads
and ``CFG_MAX_WR_OUT`` writes outstanding, ``AxQOS`` from ``CH_QOS`` of the owning channel. A
read is issued only when its return buffer can take the whole burst, so ``rready`` stays high
for accepted bursts; the interconnect may stall any channel. ``SLVERR`` and ``DECERR`` abort only
the frame that owns the burst. Bursts do not cross 4 KB boundaries.

Clocks and resets
=================

- Three clock domains, asynchronous to each other: core (``core_clk``), AXI (``axi_aclk``) and
  APB (``PCLK``). The core clock must be at least as fast as ``PCLK``; the register wait-state
  bound depends on the ratio (doc/registers.rst, clock domains and wait states): at most 8
  ``PCLK`` wait states (``MAX_WAIT_STATES``) while the core clock runs at least 1.6 times as
  fast as ``PCLK``, 5 at the stated clocks, up to 11 with the core clock equal to ``PCLK``. The
  AXI clock has no ratio constraint.
- Every domain crossing inside the block goes through the common cells: asynchronous FIFOs with
  Gray pointers between core and AXI, the request/acknowledge handshake synchronizer between APB
  and core, two-flop synchronizers for quasi-static levels. The integrator adds none.
- Each reset is active low and asynchronous on assertion; inside, ``fv_rst_sync`` deasserts it
  synchronously to its own clock, two flops deep.
- Assert the three resets together (power-on or a system reset) and keep all three asserted
  until every clock runs and for at least 4 cycles of ``PCLK`` after that. Resetting one domain
  alone while the others run is not supported: use ``CTRL.SOFT_RST``, which drains the AXI
  interface before it resets the core and AXI domains.
- Clocks may be gated off only while the block is idle (``GSTATUS.IDLE`` 1, no register access
  in progress).

Configurations
==============

Two configurations ship. Each is a wrapper with the ports of ``fv_venc`` and no logic of its own,
which includes its configuration file and passes the values as parameters:

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Configuration
     - Top module
     - File list
     - Constants
   * - multi-camera
     - ``fv_venc_multicam``
     - ``rtl/fv_venc_multicam.f``
     - ``rtl/include/fv_cfg_multicam.vh``
   * - sensor-node
     - ``fv_venc_sensor``
     - ``rtl/fv_venc_sensor.f``
     - ``rtl/include/fv_cfg_sensor.vh``

Multi-camera: eight channels, widths to 4096, P search +/-128 by +/-64, B search +/-64 by +/-32
per reference, 128 KB belt store, 128-bit AXI with 32 reads and 16 writes outstanding.
Sensor-node: two channels, widths to 352, P search +/-16 by +/-8, four coarse candidates per
cycle, four reference banks, 8 KB belt, 64-bit AXI with 4 reads and 4 writes outstanding.

Select a configuration by its file list and top module, for example
``verilator --lint-only -f rtl/fv_venc_sensor.f --top-module fv_venc_sensor``. File lists carry
``+incdir+rtl/include`` and paths relative to the repository root, so tools run from there.
``fv_venc`` checks its parameters at elaboration; other parameter sets elaborate only if they
pass those checks and are not verified. Software reads the configuration from ``CFG0`` to
``CFG4``.

Memory requirements of the software
===================================

All addresses are encoder (AXI) addresses below 2^40. The layouts are in doc/formats.rst.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Area (per channel)
     - Size
     - Alignment
     - Registers
   * - Descriptor ring
     - ``CH_DESC_SIZE`` (2 to 65,535) times the descriptor size of doc/formats.rst (128 bytes)
     - 128 bytes
     - ``CH_DESC_BASE_LO/HI``, ``CH_DESC_SIZE``
   * - Row staging
     - ``CH_STG_SLOT_CNT`` (4 to 16; 8 recommended, so that a group is dispatched while the
       previous group's rows are packed) times ``CH_STG_SLOT_SIZE``; a slot holds one MB row's
       CAVLC output: the slot header and I_PCM point table of doc/formats.rst plus 401 bytes
       (3,200 bits, the Main-profile bound per macroblock, and the row's skip runs) per MB
       column of the widest frame and 16 bytes, rounded up to a multiple of 256 (103,936 bytes
       for 4096 pixels, 9,216 for 352); below 1 MB. A smaller slot aborts frames with status
       STAGING_OVERFLOW.
     - 256 bytes
     - ``CH_STG_BASE_LO/HI``, ``CH_STG_SLOT_SIZE``, ``CH_STG_SLOT_CNT``
   * - Context save area
     - Deblocking line buffer and top-row data of a preempted frame, for the widest frame of the
       channel (size formula in doc/formats.rst); needed by best-effort channels
     - 256 bytes
     - ``CH_SAVE_BASE_LO/HI``
   * - Bitstream ring
     - ``CH_BS_SIZE``, a multiple of 256 bytes; any size works (the ring wraps inside NAL units)
       but one smaller than a frame's output makes the channel stall on software
     - 256 bytes
     - ``CH_BS_BASE_LO/HI``, ``CH_BS_SIZE``

Per frame, through the descriptor: the source frame (NV12 or I420 raster, stride and crop), the
reconstructed frame written tiled (luma 16x16 tiles of 256 bytes, chroma CbCr tiles of 16 bytes
by 8 rows, raster MB order), the reference frames read tiled, and the colocated motion data
(16 bytes per MB). Reconstructed and colocated buffers are written by the encoder and must not
be touched by software while a frame that reads them is pending.

Software bring-up sequence
==========================

The driver (``sw/fv_venc_drv.c``) implements these steps over a register-access callback.

1. Release the resets as above. The register file is at its reset values; every channel is
   disabled with ``NEED_IDR`` set.
2. Read ``ID`` (``0x4656454E``) and ``VERSION.MAJOR``; read ``CFG0`` to ``CFG4`` for the channel
   count, size limits and bus width (``fv_venc_init``).
3. Optionally soft reset (``fv_venc_soft_reset``).
4. Program ``TIMER_PRESCALE`` for the deadline tick; set ``CTRL.EN`` and ``CTRL.IRQ_EN``
   (``fv_venc_start``).
5. Per channel, while it is disabled: class, deadline policy, WRR weight, QoS, descriptor ring,
   staging, save area, bitstream ring, stream parameters, regulator, rate control; clear
   ``CH_INT_STATUS``, set ``CH_INT_ENABLE``; set ``CH_CTRL.EN`` (``fv_venc_ch_setup``).
6. Write descriptors (the first one an IDR frame) and ring the doorbell (``fv_venc_desc_push``).
7. On ``irq``: service the causes (``fv_venc_isr``); on ``SLICE_DONE`` consume the bitstream ring
   (``fv_venc_bs_read``); on ``FRAME_DONE`` or ``DESC_EMPTY`` reuse the descriptor entries; on
   ``FRAME_ERR`` read ``CH_STATUS`` and ``CH_ERR_*`` and restart the channel with an IDR frame.

Timing constraints (syn/)
=========================

``syn/fv_venc.sdc`` constrains the block as delivered; an integrator's constraints are expected
to keep the same relations:

- ``core_clk`` 2.0 ns, ``axi_aclk`` 2.5 ns, ``PCLK`` 10.0 ns (ASAP7 libraries use picoseconds:
  2000, 2500, 10000), one port each.
- The three clocks are unrelated, but they are not declared as asynchronous clock groups: the
  paths that the crossing cells launch into another domain carry a datapath-only maximum delay
  (``set_max_delay -ignore_clock_latency``: the bound replaces the clock edges) of one period of
  the faster clock of the pair (2000 ps for core and AXI, 2000 ps for APB and core). These paths are the Gray pointers of
  ``fv_fifo_async`` to their synchronizers and its data array through the read port into the
  read domain, and the request and acknowledge toggles of ``fv_sync_handshake`` to their
  synchronizers and its held payload to the destination register. The bound keeps the bits of a
  Gray pointer or of a payload within one period of each other, so the first synchronizer stage
  sees the old or the new value, and the data ahead of the pointer or toggle that announces it.
  Any other path between the domains would be timed as a synchronous path against the nearest
  edges of the two clocks; ``make synth`` lists every such path (none are expected). Hold is not
  checked between the domains (``set_false_path -hold``): with an unknown phase every arrival
  order occurs, and the crossing cells tolerate any.
- Clock uncertainty on each clock: 5 % of the period for setup (100, 125 and 500 ps), 20 ps for
  hold, for the source's jitter and the skew to the SoC's flops.
- Input and output delays on every port, relative to the clock of the port's domain (AXI ports
  to ``axi_aclk``, APB ports and ``irq`` to ``PCLK``): at most a quarter of the period outside
  the block on each side (setup), at least 0 (hold: the SoC's flop launches or captures at the
  edge with no interconnect delay). Resets are timed as inputs of their domain.
- Every input other than the clocks is driven by ``BUFx2_ASAP7_75t_R`` (the platform's smallest
  buffer); every output drives 3.898 fF (the platform's ``ABC_LOAD_IN_FF``).
- ``test_en`` is held at 0 (``set_case_analysis``): in mission mode it is tied to 0, and the
  reset-synchronizer bypass and clock-gate enables are timed in their mission-mode state. No
  test-mode SDC ships; the SoC's DFT flow, which inserts the scan chains, constrains scan.
- Timing exceptions carry their reason beside them in the SDC.

Synthesis (syn/)
================

``make synth`` synthesizes each configuration bottom-up on ASAP7 and times it as one design
(``syn/fv_synth.py``, ``SYNTH_CONFIGS`` = ``multicam sensor`` by default):

1. Yosys elaborates the configuration's top level with the units as black boxes
   (``syn/fv_units.tcl``) and lists each unit instance with the parameters it is instantiated
   with. The units are the modules that ``fv_venc`` and ``fv_venc_pipe`` instantiate, except the
   reset synchronizers: ``fv_sch_regs``, ``fv_sch_cmd``, ``fv_mem_port``, ``fv_src``, ``fv_rc``
   and the pipeline's ``fv_rfc``, ``fv_ime``, ``fv_rfn``, ``fv_fme``, ``fv_md``, ``fv_nbr``,
   ``fv_mc``, ``fv_tq_mb``, ``fv_dbf``, ``fv_vlc`` and ``fv_nal``. A module instantiated twice
   with the same parameters is synthesized once; two parameter sets of one module stop the run
   (the netlists would share a module name).
2. Each unit gets its own ORFS synthesis run (``syn/config.mk``, the flow's
   ``VERILOG_TOP_PARAMS``, ``syn/fv_unit.sdc`` for the mapping's 2 ns target), ``SYNTH_JOBS``
   (2) at once at ``nice -n 10``; so does the top level with the units as black boxes
   (``SYNTH_BLACKBOXES``): the reset synchronizers and the wiring. A run is reused while its
   stamp (module, parameters, sources, flow settings) is unchanged.
3. OpenSTA reads the unit netlists and the top-level netlist as one hierarchical design, reads
   ``syn/fv_venc.sdc`` and reports the slow corner for setup and the fast corner for hold
   (``syn/sta_top.tcl``, ``sta/timing_wc.rpt`` and ``sta/timing_bc.rpt``): the paths inside the
   units and between them. Before placement the clocks are ideal and the reset nets unbuffered,
   so data paths only are timed; recovery and removal wait for the layout flow.
4. ``build/synth/<configuration>/summary.txt`` lists per unit the standard cells, flip-flops,
   macros and macro bits (from Yosys's statistics of its netlist) and the total, the worst setup
   slack per clock (slow corner), the worst hold slack per clock (fast corner), the worst path
   leaving and entering each unit, and every path between the
   domains that does not start at a crossing cell's register. The target fails on a failed run,
   a missing or unparsed report and a clock without a figure; a negative slack is reported, not
   failed on.

Run directly, ``syn/fv_synth.py`` also takes ``--plan`` (list the instances and the runs due),
``--exclude <unit>`` (do not start that run), ``--reverse`` (smallest units first, for a second
instance sharing the folder; each run is locked) and ``--stub <unit>`` (time the design with
that unit as a port-only stub when it has no netlist: its inside and the paths through its ports
are not timed, and the script fails at the end).

``make synth SYNTH_TOP=<module> SYNTH_F=<file list> SYNTH_SDC=syn/fv_unit.sdc`` still
synthesizes and times one module on its own with its default parameters (``syn/sta.tcl``:
``timing_wc.rpt`` for setup, ``timing_bc.rpt`` for hold). The synthesis itself takes only the
clock period from the SDC (the flow's ``ABC_CLOCK_PERIOD_IN_PS``, the first ``-period``), so a
netlist can be re-timed with a changed SDC of the same period by ``syn/sta.tcl`` alone.

``make ff-arrays`` (``syn/fv_ff_arrays.py``) elaborates each configuration with the memory
macros as black boxes, keeps the flip-flops after the memory passes the synthesis flow runs
(memories of up to 4,096 bits become flip-flops there), and lists every register above 4,096
bits with its instance in ``build/synth/<configuration>/ff_arrays.txt``: a vector or an unpacked
array, with the copies of a generate loop summed. The results and the figures of the last runs are in ``README.md`` and
``doc/known-issues.rst``.

Design for test
===============

``test_en`` = 1 forces every ``fv_clk_gate`` enable on, so scan shift reaches every flop, and
bypasses every ``fv_rst_sync``, so each domain's reset comes straight from its pin and the
tester controls it. It also masks the register file's soft-reset request (``CTRL.SOFT_RST``,
a flop on a scan chain like any other) from the reset of the core units and of the AXI domain:
in test mode every reset net follows its pin alone (``fv_venc_top_test_en_<config>``).
``test_en`` is static during scan; in mission mode it is tied to 0. The
block contains no scan chains or compression: the SoC's DFT flow inserts them. The RAMs sit
behind ``fv_ram_sp`` and ``fv_ram_1r1w``, where memory test collars would be added.
