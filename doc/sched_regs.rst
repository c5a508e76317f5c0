Register file, APB crossing and interrupts (sched)
===================================================

This page is the microarchitecture of the register-file half of rtl/sched: the APB4 slave,
the register file in the APB domain, the crossing to the core domain, the core-domain copies
of the shadow registers and the interrupt logic (modules ``fv_sch_regs``, ``fv_sch_apb*``,
``fv_sch_regs_*``, ``fv_sch_irq*``). The register map, the access rules and the interrupt
scheme are doc/registers.rst's; the signals to the command processor are those of
doc/sched.rst, register file boundary. File list: ``rtl/sched/sched_regs.f``.

.. contents::
   :local:
   :depth: 1

Block diagram
-------------

::

        APB domain (PCLK)                         |  core domain (core_clk)
                                                  |
   PSEL..PSTRB --> fv_sch_apb ----- req --------> u_req_sync ---> fv_sch_regs_core
   PRDATA <------   | (FSM, checks,  <-- rsp ---- u_rsp_sync <---    | (service FSM,
   PREADY           |  byte merge)                |                  |  lock check, read
   PSLVERR          |-- fv_sch_apb_dec            |                  |  mux, soft reset)
                    |   (attribute table)         |                  |--> fv_sch_regs_copy
                    |-- fv_sch_regs_apb           |                  |     (sch_reg_* copies)
                    |   (shadow store, commit)    |                  |<-- sch_stat_*, mem_idle
                    |-- fv_sch_irq  <--- ev ----- u_ev_sync <--- fv_sch_irq_ev <-- sch_irq_ev
   irq <------------'   (status, enable,          |               (pending sets per channel,
                         summary, irq register)   |                round-robin, fv_arb_rr)

All three crossings are ``fv_sync_handshake`` instances with two synchronizer stages; no
other signal crosses. ``sch_srst_req`` (core domain) is the soft-reset request to the top
level.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Module
     - Domain
     - Role
   * - ``fv_sch_regs``
     - both
     - Top of the half: the modules below and the three crossings; configuration words
       CFG0 to CFG4 from the parameters; elaboration checks (channel count, every
       configuration value fits its CFG field, address and field widths).
   * - ``fv_sch_apb``
     - APB
     - APB4 slave: state machine, setup-phase decode, every PSLVERR rule the APB domain can
       decide, PSTRB merge, launch of crossing requests, completion.
   * - ``fv_sch_apb_dec``
     - APB
     - Constant attribute table (mapped, domain, full, lock, RW and writable masks) of every
       register, from ``fv_regs.vh``.
   * - ``fv_sch_regs_apb``
     - APB
     - APB copy of CTRL, TIMER_PRESCALE and the channel shadow registers (reset values and RW
       masks of ``fv_regs.vh``), CTRL.SOFT_RST and CH_ABORT.ABORT; read port; commit port.
   * - ``fv_sch_irq``
     - APB
     - CH_INT_STATUS, CH_INT_ENABLE, CH_INT_SET, IRQ_SUMMARY and the irq register; takes the
       event records.
   * - ``fv_sch_regs_core``
     - core
     - Request service (lock rule against CH_STATUS.BUSY, read of the core registers from
       ``sch_stat_*``), soft-reset sequencer.
   * - ``fv_sch_regs_copy``
     - core
     - Core copies of the shadow registers as fields, with the write pulses; the
       ``sch_reg_*`` outputs.
   * - ``fv_sch_irq_ev``
     - core
     - Pending cause set per channel, round-robin choice of the next record for the event
       crossing.

APB slave state machine
-----------------------

``fv_sch_apb`` has four states:

IDLE
    No access, or the setup phase of one (PSEL high, PENABLE low). The access is decoded
    from PADDR, PWRITE, PSTRB and PWDATA in this cycle: block (PADDR[11:8]: 0 global, n + 1
    channel n), word offset PADDR[7:2], attributes from ``fv_sch_apb_dec``, the current value
    of the register from the shadow store or the interrupt block, the merged write value and
    the checks below. A local access goes to LOCAL. A crossing access offers its request to
    the request synchronizer in the same cycle, built directly from the decode; it goes to
    WAIT if the synchronizer takes it, else to REQ.
LOCAL
    Access phase of a local access: PREADY is high, PRDATA and PSLVERR come from registers
    loaded in the setup phase. A local write (CH_INT_STATUS, CH_INT_ENABLE, CH_INT_SET) is
    applied at the edge that ends this cycle. Next: IDLE.
REQ
    The request waits for the request synchronizer, offered from the access record (the
    same payload). Not entered in normal operation: the synchronizer is idle whenever the
    previous access has completed. Next: WAIT when taken.
WAIT
    PREADY low until the response synchronizer presents the response; in that cycle PREADY is
    high, PSLVERR is the response's error bit and PRDATA its data (zero on error), and the
    response is taken. A shadow write answered without error is committed to the APB copy at
    the same edge, so the APB copy and the core copy change together. Next: IDLE.

Local accesses are reads and writes of apb-domain registers, reads of shadow registers,
writes with PSTRB 0000 to a mapped register that is not full (they change nothing and
complete without error), and every access the APB domain refuses. Crossing accesses are writes
of shadow registers and any access of a core register that passes the APB checks.

Checks in the APB domain, in order (the first that applies gives PSLVERR, no change, PRDATA
zero):

1. unmapped: PADDR at or above 0x1000, PADDR[1:0] not zero, a channel block at or above
   NUM_CH, or an offset with no register;
2. a shadow or core register other than CTRL while CTRL.SOFT_RST reads 1;
3. full rule: a write of CTRL, CH_CTRL, CH_ABORT, CH_DESC_HEAD or CH_BS_RD_PTR with PSTRB not
   1111;
4. (writes with some strobe set) a register whose fields are all RO; a legal range on the
   merged value (CH_WRR_WEIGHT.QUANTUM 1..255, CH_STREAM: LEVEL_IDC from FV_BELT_LEVEL_MIN to
   52, CHROMA_QP_OFS -12..12, SLICE_H 0..2; CH_RC_MODE 0..2; CH_RC_QP fields 0..51;
   CH_RC_QP_LIMIT: QP_MIN and QP_MAX 0..51, DQP_ROW 0..12, QP_MIN not above QP_MAX;
   CH_DESC_HEAD below CH_DESC_SIZE; CH_BS_RD_PTR below CH_BS_SIZE); CH_CTRL with EN = 1 while
   the setup is invalid (CH_DESC_SIZE below 2, CH_STG_SLOT_CNT outside 4..16,
   CH_STG_SLOT_SIZE or CH_BS_SIZE zero); a lock register while CH_CTRL.EN is 1.

CH_CLASS.CLASS is one bit, so both its values are legal. The two rules that read
CH_STATUS.BUSY are checked in the core domain, where BUSY lives, in the service cycle of the
write: the lock rule (a lock register while BUSY is 1) and the enable rule (CH_CTRL with EN = 1
while the core copy of CH_CTRL.EN is 0 and BUSY is 1, doc/registers.rst, PSLVERR rule 8). They
are the only PSLVERR decided by the core. BUSY cannot rise between the check and the write's
application, since a frame starts only while CH_CTRL.EN is 1.

Byte strobes: the merged value keeps the current value in disabled lanes for RW bits; W1C,
W1S and WO bits of disabled lanes are 0; RO and reserved bits are 0. The merged value is the
one checked and the one sent across.

Crossing protocol
-----------------

Request payload (APB to core, 40 + CH_W bits): ``{wr, glb, ch, ofs[5:0], data[31:0]}``, the
data being the merged write value (zero for reads). Response payload (core to APB, 33 bits):
``{err, rdata[31:0]}``. One request is in flight at a time: the slave launches a request only
from IDLE or REQ, and leaves WAIT only with the response.

``fv_sch_regs_core`` serves a request in four states: IDLE (``req_ready`` high; the request is
taken into its record), CHK (lock rule of the addressed channel: lock register and
CH_STATUS.BUSY or CH_CTRL.EN; enable rule: CH_CTRL with EN = 1, CH_CTRL.EN 0 and
CH_STATUS.BUSY 1; a write refused by either is not applied; one-hot select of the channel and of the core register for a
read), EXEC (the write is applied to ``fv_sch_regs_copy``; the read data is an AND-OR of the
selected ``sch_stat_*`` fields, registered with the error flag), RSP (the response is offered
until the response synchronizer takes it). Each stage holds one 8-input AND-OR or a 6-bit
compare, within the 2 ns cycle.

Applying a write in the core: the copy of each field updates at the EXEC edge; the pulses
(``sch_reg_*_wr``, ``sch_reg_abort``, ``sch_reg_err_clr``) are registers that are high in the
first cycle the new value is visible. Side effects, applied identically to the APB copy at the
commit: CH_ABORT with ABORT = 1 clears CH_CTRL.EN and sets CH_ABORT.ABORT (APB); CTRL with
SOFT_RST = 1 clears CTRL.EN and every CH_CTRL.EN, and EN stays 0 while SOFT_RST reads 1;
CH_DESC_SIZE clears CH_DESC_HEAD; CH_BS_SIZE clears CH_BS_RD_PTR. A CH_ERR_INFO write with
VALID = 1 pulses ``sch_reg_err_clr``; the command processor clears its capture. The doorbell
is the CH_DESC_HEAD write: its core copy ``sch_reg_desc_head`` changes in the cycle the write
is applied, and the write completes on APB only after that, so software's next access sees it
applied.

Wait states
-----------

Counted in PCLK cycles with PREADY low in the access phase, core clock 500 MHz (2 ns) and
PCLK 100 MHz (10 ns):

- request toggle at the end of the setup phase; two synchronizer flops and the capture in the
  core: 3 core cycles (up to 4 with the sampling uncertainty);
- service: IDLE, CHK, EXEC, RSP: 3 core cycles to the response offer, 1 to its toggle;
- response: two synchronizer flops and the capture in the APB domain: 3 PCLK cycles (up to 4).

That is about 14 to 18 ns in the core domain, then 3 to 4 PCLK cycles: 4 wait states in the
usual case and at most 5, below ``FV_MAX_WAIT_STATES`` = 8. The smoke simulation run during
design measured 4 wait states on every crossing access. At other clock ratios the bound is
``FV_WAIT_PCLK_CYCLES`` + ceil(``FV_WAIT_CORE_CYCLES`` x core period / PCLK period)
(doc/registers.rst, clock domains and wait states): 8 from a core clock 1.6 times as fast as
PCLK, 11 with equal clocks. Local accesses have no wait state.

Interrupts and event merging
----------------------------

The command processor offers event records (channel, causes) on ``sch_irq_ev``.
``fv_sch_irq_ev`` takes every record at once (``sch_irq_ev_ready`` is 1) and ORs its causes
into the pending set of its channel. A round-robin arbiter (``fv_arb_rr``, one requester per
channel with a non-empty set and one for the soft-reset completion) chooses the next record
whenever the output register is empty or being taken; loading clears the chosen set, and a
cause that arrives in the same cycle stays pending. The output register feeds the event
synchronizer, which takes one record per round trip (about 3 PCLK and 3 core cycles). Events
that arrive close together for one channel merge into one record; for different channels they
wait in their own sets. As CH_INT_STATUS bits are sticky, merging loses nothing, and no event
is ever refused. The pending sets use the hard core reset, so a soft reset does not drop
them.

Record payload (1 + CH_W + 6 bits): ``{srst_done, ch, cause[5:0]}``, causes in
CH_INT_STATUS bit order. ``fv_sch_irq`` takes every record at once: it sets the causes of the
channel in CH_INT_STATUS; a record with ABORT_DONE also clears CH_ABORT.ABORT of the channel;
a record with ``srst_done`` clears CTRL.SOFT_RST and every CH_ABORT.ABORT.

Per channel, in one PCLK cycle: ``status <= (status & ~w1c) | set``, where ``w1c`` is the
data of a CH_INT_STATUS write and ``set`` the causes of a record or the data of a CH_INT_SET
write: a set wins over a clear of the same bit, so software that writes back exactly what it
read never clears a cause raised meanwhile. IRQ_SUMMARY.PEND bit n is the OR of channel n's
enabled causes, RAW bit n the OR of its causes; bits of absent channels read 0. ``irq`` is a
register: ``irq <= CTRL.IRQ_EN and (PEND != 0)``, so it follows the status one PCLK cycle
later and falls in the cycle after the last enabled cause is cleared.

Soft reset
----------

A CTRL write with SOFT_RST = 1 starts the sequencer of ``fv_sch_regs_core`` (states IDLE,
DRAIN, HOLD, WAKE): ``sch_reg_soft_rst`` rises (the command processor stops starting frames
and dispatching MBs and marks its frames in flight ABORTED; the memory port, whose
``sch_drain`` it drives, issues no new AXI request and finishes write bursts in their data
phase with WSTRB all zero, doc/mem.rst, soft-reset drain); DRAIN waits until ``sch_stat_idle`` and ``mem_idle`` have been high for
SRST_IDLE = 4 cycles in a row; HOLD drives ``sch_srst_req`` (a flop of its own) high for
SRST_HOLD = 8 core cycles; WAKE waits SRST_WAKE = 16 core cycles for the reset synchronizers
to release their domains; then a soft-reset-done record goes through the event crossing, and
CTRL.SOFT_RST reads 0 again once it arrives. The whole register-file half, both crossings
included, runs on the hard resets only, so the register values survive as
doc/registers.rst states (CTRL.EN and CH_CTRL.EN cleared). CH_DESC_HEAD and CH_BS_RD_PTR keep
their values, as the register page states; software rewrites CH_DESC_SIZE and CH_BS_SIZE (which
clear them) before it enables a channel again.

Top-level connection: ``sch_srst_req`` asserts the reset of the core units other than this
half and the reset of the AXI domain, through the reset synchronizers of the top level
(``rst_in_n`` of the core-unit and AXI ``fv_rst_sync`` instances is the external reset ANDed
with ``!sch_srst_req``).

Outputs to other units
----------------------

Besides the signals of doc/sched.rst, the copies read by the other units are: for mem
``sch_reg_qos``, ``sch_reg_rate``, ``sch_reg_depth``, ``sch_reg_depth_wr``; for nal
``sch_reg_bs_base`` (byte address), ``sch_reg_bs_size`` (bytes, 28 bits),
``sch_reg_bs_rd_ptr`` and ``sch_reg_bs_size_wr``; for rc ``sch_reg_rcm``,
``sch_reg_rc_qp_i``, ``_qp_p``, ``_qp_b``, ``_qp_min``, ``_qp_max``, ``_dqp_row``,
``_tgt_i``, ``_tgt_p``, ``_tgt_b`` and ``_gain``, each NUM_CH times the field width, channel n
at ``[n * W +: W]``.

Assertions
----------

``dv/assert/sched/fv_sch_regs_chk.sv``, bound to every ``fv_sch_regs`` by
``dv/assert/sched/fv_sch_regs_bind.sv``: PSLVERR only in the completing cycle and PRDATA zero
on a failed read; no wait state for a local access, at most ``FV_MAX_WAIT_STATES`` for a
crossing one; one request in flight, a response only while the slave waits; the core answers
three cycles after taking a request; responses and event records stable until taken; the
event stream never refused and every record non-empty; a W1C write clears its bits unless set
in the same cycle, a status bit falls only by a W1C write, a set always sets; ``irq`` equals
CTRL.IRQ_EN and the OR of the enabled status bits of the previous cycle; the soft-reset request
only while SOFT_RST reads 1 and only after both units were idle. The common checker of
``fv_sync_handshake`` (dv/assert/common) covers each crossing's own protocol.

What was run
------------

Verilator ``--lint-only -Wall`` and slang with ``lint/slang.flags`` on ``fv_sch_regs`` with
the multi-camera parameters (NUM_CH 8) and the sensor-node parameters (NUM_CH 2); the Yosys
elaboration check (``read_slang``, ``hierarchy -check``, ``proc``, no latch, ``check
-assert``) in both; a private smoke simulation with the bound checker (register reads and
writes, the PSLVERR rules, byte strobes, a doorbell, abort, lock against BUSY, events, W1C,
CH_INT_SET, irq, soft reset) under random initial state. The unit's committed tests are
written from this page and doc/registers.rst by the verification team; none exist yet.
