..
   Generated file: do not edit.
   Generated from sw/regs/fv_venc_regs.csv by the command: python3 sw/regs/gen_regs.py
   Edit the register description and run the command again.

Register summary
----------------

Global registers are at the offsets given. Channel n's registers are at 0x100 + n * 0x100 plus
the offset given.

Domain: apb (held in the APB domain, no wait state), shadow (held in the APB domain, copied to
the core on write: reads without wait states, writes with), core (held in the core domain: reads
and writes with wait states). Rule: lock (written only while the channel is disabled and idle),
full (written only with PSTRB all ones).

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 8 6 52

   * - Offset
     - Register
     - Block
     - Domain
     - Rule
     - Description
   * - 0x000
     - ID
     - global
     - apb
     -  
     - Block identification
   * - 0x004
     - VERSION
     - global
     - apb
     -  
     - Register map version: the driver checks MAJOR
   * - 0x008
     - CFG0
     - global
     - apb
     -  
     - Configuration: channels and geometry (from the configuration parameters)
   * - 0x00C
     - CFG1
     - global
     - apb
     -  
     - Configuration: height and P search range
   * - 0x010
     - CFG2
     - global
     - apb
     -  
     - Configuration: B search range and search parallelism
   * - 0x014
     - CFG3
     - global
     - apb
     -  
     - Configuration: AXI master
   * - 0x018
     - CFG4
     - global
     - apb
     -  
     - Configuration: reference store
   * - 0x020
     - CTRL
     - global
     - shadow
     - full
     - Global control
   * - 0x024
     - GSTATUS
     - global
     - core
     -  
     - Global status
   * - 0x028
     - TIMER
     - global
     - core
     -  
     - Deadline timer: free-running tick counter in the core domain
   * - 0x02C
     - TIMER_PRESCALE
     - global
     - shadow
     -  
     - Deadline timer prescaler
   * - 0x030
     - IRQ_SUMMARY
     - global
     - apb
     -  
     - Interrupt summary; bits of channels not present read zero
   * - 0x000
     - CH_CTRL
     - channel
     - shadow
     - full
     - Channel control
   * - 0x004
     - CH_STATUS
     - channel
     - core
     -  
     - Channel status
   * - 0x008
     - CH_ABORT
     - channel
     - shadow
     - full
     - Channel abort
   * - 0x00C
     - CH_CLASS
     - channel
     - shadow
     - lock
     - Scheduling class
   * - 0x010
     - CH_DL_POLICY
     - channel
     - shadow
     -  
     - Deadline policy of a real-time channel
   * - 0x014
     - CH_WRR_WEIGHT
     - channel
     - shadow
     -  
     - Weighted round-robin weight of a best-effort channel
   * - 0x018
     - CH_QOS
     - channel
     - shadow
     -  
     - AXI QoS
   * - 0x020
     - CH_DESC_BASE_LO
     - channel
     - shadow
     - lock
     - Descriptor ring base, address bits 31:0 (128-byte aligned, the descriptor size)
   * - 0x024
     - CH_DESC_BASE_HI
     - channel
     - shadow
     - lock
     - Descriptor ring base, address bits 39:32
   * - 0x028
     - CH_DESC_SIZE
     - channel
     - shadow
     - lock
     - Descriptor ring size; a write clears CH_DESC_HEAD and CH_DESC_TAIL
   * - 0x02C
     - CH_DESC_HEAD
     - channel
     - shadow
     - full
     - Descriptor ring head: the doorbell
   * - 0x030
     - CH_DESC_TAIL
     - channel
     - core
     -  
     - Descriptor ring tail
   * - 0x034
     - CH_STG_BASE_LO
     - channel
     - shadow
     - lock
     - Row staging area base, address bits 31:0 (256-byte aligned)
   * - 0x038
     - CH_STG_BASE_HI
     - channel
     - shadow
     - lock
     - Row staging area base, address bits 39:32
   * - 0x03C
     - CH_STG_SLOT_SIZE
     - channel
     - shadow
     - lock
     - Row staging slot size
   * - 0x040
     - CH_STG_SLOT_CNT
     - channel
     - shadow
     - lock
     - Row staging slot count
   * - 0x044
     - CH_SAVE_BASE_LO
     - channel
     - shadow
     - lock
     - Context save area base, address bits 31:0 (256-byte aligned)
   * - 0x048
     - CH_SAVE_BASE_HI
     - channel
     - shadow
     - lock
     - Context save area base, address bits 39:32
   * - 0x050
     - CH_BS_BASE_LO
     - channel
     - shadow
     - lock
     - Bitstream ring base, address bits 31:0 (256-byte aligned)
   * - 0x054
     - CH_BS_BASE_HI
     - channel
     - shadow
     - lock
     - Bitstream ring base, address bits 39:32
   * - 0x058
     - CH_BS_SIZE
     - channel
     - shadow
     - lock
     - Bitstream ring size; a write clears CH_BS_WR_PTR and CH_BS_RD_PTR
   * - 0x05C
     - CH_BS_WR_PTR
     - channel
     - core
     -  
     - Bitstream ring write pointer (hardware)
   * - 0x060
     - CH_BS_RD_PTR
     - channel
     - shadow
     - full
     - Bitstream ring read pointer (software)
   * - 0x064
     - CH_STREAM
     - channel
     - shadow
     -  
     - Stream parameters (SPS and PPS fields sampled at each frame that writes SPS and PPS; SLICE_H
       sampled at each frame)
   * - 0x070
     - CH_REG_RATE
     - channel
     - shadow
     -  
     - Token-bucket regulator rate
   * - 0x074
     - CH_REG_DEPTH
     - channel
     - shadow
     -  
     - Token-bucket regulator depth
   * - 0x080
     - CH_RC_MODE
     - channel
     - shadow
     -  
     - Rate-control mode (doc/algorithms-coding.rst, rate control; sampled at each frame's first MB
       dispatch)
   * - 0x084
     - CH_RC_QP
     - channel
     - shadow
     -  
     - Nominal QP per frame type: the fixed QP, and the QP at zero buffer deviation
   * - 0x088
     - CH_RC_QP_LIMIT
     - channel
     - shadow
     -  
     - QP clamp and row step (CBR and VBR)
   * - 0x08C
     - CH_RC_TGT_MB_I
     - channel
     - shadow
     -  
     - Target bits per MB of I frames
   * - 0x090
     - CH_RC_TGT_MB_P
     - channel
     - shadow
     -  
     - Target bits per MB of P frames
   * - 0x094
     - CH_RC_TGT_MB_B
     - channel
     - shadow
     -  
     - Target bits per MB of B frames
   * - 0x098
     - CH_RC_GAIN
     - channel
     - shadow
     -  
     - Rate-control gain
   * - 0x0A0
     - CH_ERR_ADDR_LO
     - channel
     - core
     -  
     - First bus error: address bits 31:0
   * - 0x0A4
     - CH_ERR_ADDR_HI
     - channel
     - core
     -  
     - First bus error: address bits 39:32
   * - 0x0A8
     - CH_ERR_INFO
     - channel
     - core
     -  
     - First bus error: client and response
   * - 0x0AC
     - CH_REF_BYTES
     - channel
     - core
     -  
     - Reference traffic of the last completed frame
   * - 0x0B0
     - CH_DL_MISS
     - channel
     - core
     -  
     - Deadline misses
   * - 0x0C0
     - CH_INT_STATUS
     - channel
     - apb
     -  
     - Interrupt status per cause
   * - 0x0C4
     - CH_INT_ENABLE
     - channel
     - apb
     -  
     - Interrupt enable per cause
   * - 0x0C8
     - CH_INT_SET
     - channel
     - apb
     -  
     - Interrupt test: write 1 sets the cause in CH_INT_STATUS; reads zero

Encodings
---------

.. list-table::
   :header-rows: 1
   :widths: 10 18 6 66

   * - Code
     - Name
     - Value
     - Meaning
   * - CLASS
     - BE
     - 0
     - Best-effort channel: weighted round-robin; preemptible at group boundaries
   * - CLASS
     - RT
     - 1
     - Real-time channel: earliest deadline first; never preempted
   * - SLICE
     - ROW
     - 0
     - One MB row per slice
   * - SLICE
     - GROUP
     - 1
     - One group (four MB rows) per slice
   * - SLICE
     - FRAME
     - 2
     - One slice per frame (real-time channels only)
   * - RC
     - FIXED_QP
     - 0
     - Fixed QP: every MB uses the CH_RC_QP value of its frame type
   * - RC
     - CBR
     - 1
     - Constant bit rate: the virtual-buffer deviation moves the row QP
   * - RC
     - VBR
     - 2
     - Variable bit rate: as CBR but savings are not banked (the deviation stops at zero)
   * - FSTAT
     - OK
     - 0
     - Frame coded and its last slice published
   * - FSTAT
     - BUS_ERROR
     - 1
     - SLVERR or DECERR on a read or write of the frame; see CH_ERR_*
   * - FSTAT
     - ABORTED
     - 2
     - Frame stopped by CH_ABORT
   * - FSTAT
     - STAGING_OVERFLOW
     - 3
     - A row's CAVLC output exceeded CH_STG_SLOT_SIZE
   * - FSTAT
     - BAD_DESCRIPTOR
     - 4
     - Descriptor field out of range or not allowed for the channel's class
   * - FSTAT
     - NEED_IDR
     - 5
     - Non-IDR frame dispatched while CH_STATUS.NEED_IDR was set; nothing coded
   * - FSTAT
     - SKIPPED_LATE
     - 6
     - Non-reference real-time frame skipped: deadline passed before dispatch
       (CH_DL_POLICY.LATE_SKIP)
   * - RESP
     - SLVERR
     - 2
     - AXI response SLVERR captured in CH_ERR_INFO.RESP
   * - RESP
     - DECERR
     - 3
     - AXI response DECERR captured in CH_ERR_INFO.RESP

Register fields
---------------

.. rubric:: ID (0x000, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - ID
     - RO
     - 0x4656454E
     - Constant ASCII FVEN

.. rubric:: VERSION (0x004, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:24
     - MAJOR
     - RO
     - 1
     - Incompatible register map changes
   * - 23:16
     - MINOR
     - RO
     - 0
     - Compatible additions
   * - 15:0
     - PATCH
     - RO
     - 0
     - Revision of the implementation

.. rubric:: CFG0 (0x008, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - NUM_CH
     - RO
     - multicam 8, sensor 2
     - Number of channels
   * - 7:4
     - FRAMES_IN_FLIGHT
     - RO
     - multicam 4, sensor 4
     - Frames that may be in the MB pipeline at once
   * - 8
     - ROWS_IN_TURN
     - RO
     - multicam 0, sensor 1
     - 1: the rows of a group are coded in turn; 0: wavefront
   * - 15:12
     - GROUP_ROWS
     - RO
     - multicam 4, sensor 4
     - MB rows per group
   * - 28:16
     - MAX_WIDTH
     - RO
     - multicam 4096, sensor 352
     - Largest coded width in luma pixels

.. rubric:: CFG1 (0x00C, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 11:0
     - MAX_HEIGHT
     - RO
     - multicam 2304, sensor 288
     - Largest coded height in luma pixels
   * - 15:12
     - GROUP_SKEW
     - RO
     - multicam 2, sensor 0
     - Wavefront skew in MB columns between rows of a group
   * - 23:16
     - P_SR_X
     - RO
     - multicam 128, sensor 16
     - P search range: +/- full-pel horizontally
   * - 30:24
     - P_SR_Y
     - RO
     - multicam 64, sensor 8
     - P search range: +/- full-pel vertically

.. rubric:: CFG2 (0x010, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - B_SR_X
     - RO
     - multicam 64, sensor 8
     - B search range per reference: +/- full-pel horizontally
   * - 14:8
     - B_SR_Y
     - RO
     - multicam 32, sensor 4
     - B search range per reference: +/- full-pel vertically
   * - 20:16
     - IME_CAND
     - RO
     - multicam 16, sensor 4
     - Coarse-search candidates evaluated per cycle
   * - 28:24
     - RFC_BANKS
     - RO
     - multicam 16, sensor 4
     - Reference cache banks

.. rubric:: CFG3 (0x014, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - AXI_DATA_W
     - RO
     - multicam 128, sensor 64
     - AXI data width in bits
   * - 13:8
     - AXI_ADDR_W
     - RO
     - multicam 40, sensor 40
     - AXI address width in bits
   * - 21:16
     - MAX_RD_OUT
     - RO
     - multicam 32, sensor 4
     - AXI reads outstanding
   * - 28:24
     - MAX_WR_OUT
     - RO
     - multicam 16, sensor 4
     - AXI writes outstanding

.. rubric:: CFG4 (0x018, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 8:0
     - BELT_KB
     - RO
     - multicam 128, sensor 8
     - Luma belt store in KB (1024 bytes)

.. rubric:: CTRL (0x020, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - EN
     - RW
     - 0
     - 1: the scheduler fetches descriptors of enabled channels; 0: no new frame starts (frames in
       flight finish)
   * - 1
     - IRQ_EN
     - RW
     - 0
     - 1: irq follows IRQ_SUMMARY.PEND; 0: irq low
   * - 2
     - FME_EN
     - RW
     - 1
     - 1: fractional search runs (FME_ON = CFG_FME_EN and FME_EN); 0: refinement results go straight
       to mode decision. Reads 0 when the configuration has no fractional unit. Sampled at each
       frame's first MB dispatch
   * - 8
     - SOFT_RST
     - W1S
     - 0
     - Write 1: stop dispatch and abort the frames in flight; issue no new AXI request and complete
       the issued ones (write bursts in their data phase finish with WSTRB all zero); then reset the
       core and AXI domains. Reads 1 until done. Clears EN and every CH_CTRL.EN

.. rubric:: GSTATUS (0x024, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - IDLE
     - RO
     - 1
     - 1: no frame in flight and no AXI transaction outstanding

.. rubric:: TIMER (0x028, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - TICK
     - RO
     - 0
     - Ticks since reset; wraps; deadlines compare by signed 32-bit difference

.. rubric:: TIMER_PRESCALE (0x02C, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - DIV
     - RW
     - 0x1F3
     - TIMER.TICK advances every DIV+1 core cycles (reset: 1 us at 500 MHz); a write restarts the
       prescaler count

.. rubric:: IRQ_SUMMARY (0x030, global)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - PEND
     - RO
     - 0
     - Bit n: CH_INT_STATUS AND CH_INT_ENABLE of channel n is not zero
   * - 23:16
     - RAW
     - RO
     - 0
     - Bit n: CH_INT_STATUS of channel n is not zero

.. rubric:: CH_CTRL (0x000, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - EN
     - RW
     - 0
     - 1: fetch and run descriptors from TAIL up to HEAD. Setting it (0 to 1) resets the channel
       context; setting it with an invalid setup or while CH_STATUS.BUSY is 1 gives PSLVERR. Cleared
       by hardware on abort and soft reset; clearing it lets the frame in flight finish

.. rubric:: CH_STATUS (0x004, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - BUSY
     - RO
     - 0
     - A frame of the channel is started and CH_DESC_TAIL has not yet advanced past it (preempted
       frames included), or a descriptor's status is being written back; falls with the TAIL
       advance, never before
   * - 1
     - NEED_IDR
     - RO
     - 1
     - The next frame must be an IDR frame (after reset and after any frame that did not end OK)
   * - 2
     - RING_STALL
     - RO
     - 0
     - Packing of the channel waits for bitstream ring space
   * - 3
     - DESC_EMPTY
     - RO
     - 1
     - CH_DESC_TAIL equals CH_DESC_HEAD
   * - 4
     - PREEMPTED
     - RO
     - 0
     - The channel's frame is suspended at a group boundary (context saved)
   * - 15:8
     - LAST_STATUS
     - RO
     - 0
     - FSTAT code of the last completed frame
   * - 31:16
     - LAST_DESC
     - RO
     - 0
     - Ring index of the descriptor of the last completed frame

.. rubric:: CH_ABORT (0x008, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ABORT
     - W1S
     - 0
     - Write 1: abort the channel's frames in flight and clear CH_CTRL.EN. Reads 1 until the frames
       have drained; then ABORT_DONE is raised

.. rubric:: CH_CLASS (0x00C, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - CLASS
     - RW
     - 0
     - CLASS code: 0 best-effort, 1 real-time (legal 0 to 1; other values give PSLVERR)

.. rubric:: CH_DL_POLICY (0x010, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - LATE_SKIP
     - RW
     - 0
     - 0: a frame whose deadline has passed is coded and counted in CH_DL_MISS; 1: a non-reference
       frame whose deadline passed before dispatch is skipped (FSTAT SKIPPED_LATE); reference frames
       are always coded

.. rubric:: CH_WRR_WEIGHT (0x014, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - QUANTUM
     - RW
     - 1
     - Groups the channel may code per round-robin turn (legal 1 to 255; other values give PSLVERR)

.. rubric:: CH_QOS (0x018, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - AXQOS
     - RW
     - 0
     - ARQOS and AWQOS of every request of the channel

.. rubric:: CH_DESC_BASE_LO (0x020, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:7
     - ADDR
     - RW
     - 0
     - Address bits 31:7; bits 6:0 read zero

.. rubric:: CH_DESC_BASE_HI (0x024, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - ADDR
     - RW
     - 0
     - Address bits 39:32

.. rubric:: CH_DESC_SIZE (0x028, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - ENTRIES
     - RW
     - 0
     - Descriptors in the ring (2 or more for CH_CTRL.EN)

.. rubric:: CH_DESC_HEAD (0x02C, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - HEAD
     - RW
     - 0
     - Index after the last descriptor written by software; below ENTRIES. A write that changes it
       starts fetching. The ring is full when HEAD+1 modulo ENTRIES equals TAIL

.. rubric:: CH_DESC_TAIL (0x030, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - TAIL
     - RO
     - 0
     - Index of the oldest descriptor not yet completed; entries from TAIL to HEAD-1 belong to
       hardware

.. rubric:: CH_STG_BASE_LO (0x034, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:8
     - ADDR
     - RW
     - 0
     - Address bits 31:8; bits 7:0 read zero

.. rubric:: CH_STG_BASE_HI (0x038, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - ADDR
     - RW
     - 0
     - Address bits 39:32

.. rubric:: CH_STG_SLOT_SIZE (0x03C, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 19:8
     - BYTES
     - RW
     - 0
     - Slot size in bytes, a multiple of 256 below 1 MB (not zero for CH_CTRL.EN); bits 7:0 read
       zero

.. rubric:: CH_STG_SLOT_CNT (0x040, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - COUNT
     - RW
     - 0
     - Slots (4 to 16 for CH_CTRL.EN); slot i starts at base + i * slot size

.. rubric:: CH_SAVE_BASE_LO (0x044, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:8
     - ADDR
     - RW
     - 0
     - Address bits 31:8; bits 7:0 read zero

.. rubric:: CH_SAVE_BASE_HI (0x048, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - ADDR
     - RW
     - 0
     - Address bits 39:32

.. rubric:: CH_BS_BASE_LO (0x050, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:8
     - ADDR
     - RW
     - 0
     - Address bits 31:8; bits 7:0 read zero

.. rubric:: CH_BS_BASE_HI (0x054, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - ADDR
     - RW
     - 0
     - Address bits 39:32

.. rubric:: CH_BS_SIZE (0x058, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 27:8
     - BYTES
     - RW
     - 0
     - Ring size in bytes, a multiple of 256 (not zero for CH_CTRL.EN); bits 7:0 read zero

.. rubric:: CH_BS_WR_PTR (0x05C, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 27:0
     - PTR
     - RO
     - 0
     - Byte offset after the last byte of the last published slice; updated when the slice's last
       write response has returned, before SLICE_DONE

.. rubric:: CH_BS_RD_PTR (0x060, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 27:0
     - PTR
     - RW
     - 0
     - Byte offset of the next byte software will consume; below the ring size. Free space is RD_PTR
       - WR_PTR - 1 modulo the size

.. rubric:: CH_STREAM (0x064, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - LEVEL_IDC
     - RW
     - 0x33
     - SPS level_idc; legal 21 to 52 in multi-camera, 11 to 52 in sensor-node (the belt's vertical
       MV range, FV_BELT_LEVEL_MIN); other values give PSLVERR
   * - 12:8
     - CHROMA_QP_OFS
     - RW
     - 0
     - PPS chroma_qp_index_offset, two's complement (legal -12 to 12; other values give PSLVERR)
   * - 17:16
     - SLICE_H
     - RW
     - 0
     - SLICE code used by a frame whose descriptor CTRL.SLICE_H is 3 (the channel default) (legal 0
       to 2; other values give PSLVERR)

.. rubric:: CH_REG_RATE (0x070, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - RATE
     - RW
     - 0
     - Bytes per core cycle in units of 1/256 byte; 0 disables the regulator; 1 to REG_RATE_MIN - 1
       give PSLVERR

.. rubric:: CH_REG_DEPTH (0x074, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - DEPTH
     - RW
     - 0x1000
     - Bucket capacity in bytes, held at most at 7/4 x RATE bytes minus the largest burst but not
       below two beats unless DEPTH is smaller; a write refills the bucket

.. rubric:: CH_RC_MODE (0x080, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 1:0
     - MODE
     - RW
     - 0
     - RC code (RC_MODE): 0 fixed QP, 1 CBR, 2 VBR; 3 is refused (legal 0 to 2; other values give
       PSLVERR)

.. rubric:: CH_RC_QP (0x084, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 5:0
     - QP_I
     - RW
     - 0x1A
     - RC_QP_I: I frames (legal 0 to 51; other values give PSLVERR)
   * - 13:8
     - QP_P
     - RW
     - 0x1A
     - RC_QP_P: P frames (legal 0 to 51; other values give PSLVERR)
   * - 21:16
     - QP_B
     - RW
     - 0x1C
     - RC_QP_B: B frames (legal 0 to 51; other values give PSLVERR)

.. rubric:: CH_RC_QP_LIMIT (0x088, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 5:0
     - QP_MIN
     - RW
     - 0
     - RC_QP_MIN: lowest QP (QP_MIN <= QP_MAX, else PSLVERR) (legal 0 to 51; other values give
       PSLVERR)
   * - 13:8
     - QP_MAX
     - RW
     - 0x33
     - RC_QP_MAX: highest QP (legal 0 to 51; other values give PSLVERR)
   * - 19:16
     - DQP_ROW
     - RW
     - 2
     - RC_DQP_ROW: largest QP change from one row to the next in a frame (legal 0 to 12; other
       values give PSLVERR)

.. rubric:: CH_RC_TGT_MB_I (0x08C, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - BITS
     - RW
     - 0
     - RC_TGT_MB_I: unsigned, in 1/16 bit

.. rubric:: CH_RC_TGT_MB_P (0x090, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - BITS
     - RW
     - 0
     - RC_TGT_MB_P: unsigned, in 1/16 bit

.. rubric:: CH_RC_TGT_MB_B (0x094, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - BITS
     - RW
     - 0
     - RC_TGT_MB_B: unsigned, in 1/16 bit

.. rubric:: CH_RC_GAIN (0x098, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - GAIN
     - RW
     - 0
     - RC_GAIN: QP change per buffer deviation, unsigned, in 2^-32 QP per 1/16 bit

.. rubric:: CH_ERR_ADDR_LO (0x0A0, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - ADDR
     - RO
     - 0
     - Start address of the failing burst

.. rubric:: CH_ERR_ADDR_HI (0x0A4, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - ADDR
     - RO
     - 0
     - Start address bits 39:32

.. rubric:: CH_ERR_INFO (0x0A8, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - CLIENT
     - RO
     - 0
     - Internal client of the failing burst: its AXI ID, FV_CLI_* of rtl/include/fv_defs.vh
       (doc/interfaces.rst client list)
   * - 9:8
     - RESP
     - RO
     - 0
     - RESP code: 2 SLVERR, 3 DECERR
   * - 12
     - WRITE
     - RO
     - 0
     - 1: write burst; 0: read burst
   * - 31
     - VALID
     - W1C
     - 0
     - 1: CH_ERR_* hold a captured error; further errors are not captured until it is cleared

.. rubric:: CH_REF_BYTES (0x0AC, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - BYTES
     - RO
     - 0
     - Luma reference bytes read by the belt fill engine for the frame (saturating)

.. rubric:: CH_DL_MISS (0x0B0, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RO
     - 0
     - Real-time frames completed after their deadline or skipped late (saturating; cleared by
       CH_CTRL.EN rising)

.. rubric:: CH_INT_STATUS (0x0C0, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - SLICE_DONE
     - W1C
     - 0
     - A slice's NAL unit is in the ring and CH_BS_WR_PTR is updated
   * - 1
     - FRAME_DONE
     - W1C
     - 0
     - A frame completed with FSTAT OK or SKIPPED_LATE
   * - 2
     - FRAME_ERR
     - W1C
     - 0
     - A frame ended with an error status other than ABORTED and has drained
   * - 3
     - ABORT_DONE
     - W1C
     - 0
     - A CH_ABORT request has completed: nothing of the channel is in flight
   * - 4
     - RING_STALL
     - W1C
     - 0
     - Packing of the channel started waiting for bitstream ring space
   * - 5
     - DESC_EMPTY
     - W1C
     - 0
     - The channel completed its last pending descriptor (TAIL reached HEAD)

.. rubric:: CH_INT_ENABLE (0x0C4, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - SLICE_DONE
     - RW
     - 0
     - Enable SLICE_DONE
   * - 1
     - FRAME_DONE
     - RW
     - 0
     - Enable FRAME_DONE
   * - 2
     - FRAME_ERR
     - RW
     - 0
     - Enable FRAME_ERR
   * - 3
     - ABORT_DONE
     - RW
     - 0
     - Enable ABORT_DONE
   * - 4
     - RING_STALL
     - RW
     - 0
     - Enable RING_STALL
   * - 5
     - DESC_EMPTY
     - RW
     - 0
     - Enable DESC_EMPTY

.. rubric:: CH_INT_SET (0x0C8, channel)

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - SLICE_DONE
     - WO
     - 0
     - Set SLICE_DONE
   * - 1
     - FRAME_DONE
     - WO
     - 0
     - Set FRAME_DONE
   * - 2
     - FRAME_ERR
     - WO
     - 0
     - Set FRAME_ERR
   * - 3
     - ABORT_DONE
     - WO
     - 0
     - Set ABORT_DONE
   * - 4
     - RING_STALL
     - WO
     - 0
     - Set RING_STALL
   * - 5
     - DESC_EMPTY
     - WO
     - 0
     - Set DESC_EMPTY
