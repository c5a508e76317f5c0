// fv_sch_regs_chk: bound checker of fv_sch_regs (register file, crossings, interrupts).
// APB slave: PSLVERR only in the completing cycle, PRDATA zero on a failed read, no wait state
//   for a local access, for a crossing one at most the bound of doc/registers.rst at the clock
//   ratio in use (WAIT_PCLK_CYCLES + ceil(WAIT_CORE_CYCLES x clk period / apb_clk period), the
//   periods measured here between rising edges), no X on the response.
// Crossings: one request in flight at a time (a new request only after the response of the
//   last was taken), a response only while the slave waits for it, the core answers a request
//   three cycles after taking it, responses and event records held until taken, the command
//   processor's event stream never refused, every record carries a cause or the soft-reset
//   flag.
// Interrupts: a W1C write clears the written bits unless set in the same cycle; a status bit
//   falls only by a W1C write; a set (event record or CH_INT_SET) always sets; irq equals
//   CTRL.IRQ_EN and the OR of enabled status bits of the previous cycle.
// Soft reset: the reset request is high only while SOFT_RST reads 1 in the core, and rises only
//   after the command processor and the memory port were idle.
module fv_sch_regs_chk #(
  parameter int NUM_CH           = 8,
  parameter int NCAUSE           = 6,
  parameter int RSP_W            = 33,
  parameter int EV_W             = 10,
  parameter int WAIT_PCLK_CYCLES = 3,   // wait-state bound: apb_clk cycles
  parameter int WAIT_CORE_CYCLES = 8    // wait-state bound: clk periods
) (
  // APB domain
  input logic                     apb_clk,
  input logic                     apb_rst_n,
  input logic                     PSEL,
  input logic                     PENABLE,
  input logic                     PWRITE,
  input logic [             31:0] PRDATA,
  input logic                     PREADY,
  input logic                     PSLVERR,
  input logic                     apb_setup,         // slave: setup phase taken in IDLE
  input logic                     apb_cross,         // slave: the access crosses to the core
  input logic                     apb_waiting,       // slave: state WAIT
  input logic                     req_src_valid,
  input logic                     req_src_ready,
  input logic                     rsp_dst_valid,
  input logic                     rsp_dst_ready,
  input logic                     ev_dst_valid,
  input logic [NUM_CH*NCAUSE-1:0] int_status,        // CH_INT_STATUS of every channel
  input logic [NUM_CH*NCAUSE-1:0] int_enable,        // CH_INT_ENABLE of every channel
  input logic [NUM_CH*NCAUSE-1:0] int_w1c,           // W1C mask written this cycle, per channel
  input logic [NUM_CH*NCAUSE-1:0] int_set,           // bits set this cycle (event or CH_INT_SET)
  input logic                     irq_en,
  input logic                     irq,
  // Core domain
  input logic                     clk,
  input logic                     rst_n,
  input logic                     req_dst_valid,
  input logic                     req_dst_ready,
  input logic                     rsp_src_valid,
  input logic                     rsp_src_ready,
  input logic [        RSP_W-1:0] rsp_src_data,
  input logic                     sch_irq_ev_valid,
  input logic                     sch_irq_ev_ready,
  input logic                     ev_src_valid,
  input logic                     ev_src_ready,
  input logic [         EV_W-1:0] ev_src_data,
  input logic                     sch_reg_soft_rst,
  input logic                     sch_srst_req,
  input logic                     sch_stat_idle,
  input logic                     mem_idle
);

  // ---------------------------------------------------------------- APB slave
  wire access_wait = PSEL && PENABLE && !PREADY;
  wire access_done = PSEL && PENABLE && PREADY;
  int  wait_cnt;

  always_ff @(posedge apb_clk or negedge apb_rst_n) begin
    if (!apb_rst_n) wait_cnt <= 0;
    else if (access_wait) wait_cnt <= wait_cnt + 1;
    else wait_cnt <= 0;
  end

  a_slverr_done :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) PSLVERR |-> access_done);
  a_err_rdata_zero :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
    access_done && PSLVERR && !PWRITE |-> PRDATA == 32'd0);
  a_local_no_wait :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) apb_setup && !apb_cross |=> PREADY);
  // Wait-state bound at the clock ratio in use; 0 until both periods are measured (an access
  // waiting then fails).
  realtime apb_edge_t = 0;
  realtime core_edge_t = 0;
  realtime apb_period = 0;
  realtime core_period = 0;
  int      wait_bound;

  always @(posedge apb_clk) begin
    if (apb_edge_t > 0) apb_period = $realtime - apb_edge_t;
    apb_edge_t = $realtime;
  end

  always @(posedge clk) begin
    if (core_edge_t > 0) core_period = $realtime - core_edge_t;
    core_edge_t = $realtime;
  end

  assign wait_bound = (apb_period > 0 && core_period > 0) ? WAIT_PCLK_CYCLES + int'($ceil(
    real'(WAIT_CORE_CYCLES) * core_period / apb_period
  )) : 0;

  a_wait_bound :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
    access_wait |-> wait_cnt < wait_bound);
  a_resp_known :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) access_done |-> !$isunknown(
    {PSLVERR, PRDATA}
  ));
  a_ready_known :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) PSEL && PENABLE |-> !$isunknown(
    PREADY
  ));

  // ---------------------------------------------------------------- request/response crossing
  logic outstanding_q;  // a request was accepted and its response not yet taken

  always_ff @(posedge apb_clk or negedge apb_rst_n) begin
    if (!apb_rst_n) outstanding_q <= 1'b0;
    else if (req_src_valid && req_src_ready) outstanding_q <= 1'b1;
    else if (rsp_dst_valid && rsp_dst_ready) outstanding_q <= 1'b0;
  end

  a_one_request :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) req_src_valid |-> !outstanding_q);
  a_rsp_expected :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
    rsp_dst_valid |-> outstanding_q && apb_waiting);
  a_rsp_taken :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) rsp_dst_valid |-> rsp_dst_ready);
  a_core_service :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_dst_valid && req_dst_ready |-> ##3 rsp_src_valid);
  a_core_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_src_valid && !rsp_src_ready |=> rsp_src_valid && $stable(
    rsp_src_data
  ));
  a_core_no_take_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_src_valid |-> !req_dst_ready);

  // ---------------------------------------------------------------- event crossing
  a_ev_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sch_irq_ev_ready);
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_src_valid && !ev_src_ready |=> ev_src_valid && $stable(
    ev_src_data
  ));
  a_ev_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_src_valid |-> ev_src_data[EV_W-1] || (ev_src_data[NCAUSE-1:0] != '0));
  a_ev_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {sch_irq_ev_valid, ev_src_valid}
  ));
  a_ev_dst_taken :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) !$isunknown(ev_dst_valid));

  // ---------------------------------------------------------------- W1C status and irq
  wire  [NUM_CH*NCAUSE-1:0] clr_only = int_w1c & ~int_set;
  logic                     irq_expect;

  always_comb begin
    irq_expect = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      irq_expect |= |(int_status[c*NCAUSE+:NCAUSE] & int_enable[c*NCAUSE+:NCAUSE]);
    end
    irq_expect &= irq_en;
  end

  a_w1c_clears :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
    clr_only != '0 |=> (int_status & $past(
    clr_only
  )) == '0);
  a_no_other_clear :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) 1'b1 |=> ($past(
    int_status
  ) & ~int_status & ~$past(
    int_w1c
  )) == '0);
  a_set_sets :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n)
    int_set != '0 |=> (int_status & $past(
    int_set
  )) == $past(
    int_set
  ));
  a_irq_follows :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) 1'b1 |=> irq == $past(irq_expect));
  a_irq_known :
  assert property (@(posedge apb_clk) disable iff (!apb_rst_n) !$isunknown(irq));

  // ---------------------------------------------------------------- soft reset
  a_srst_in_soft_rst :
  assert property (@(posedge clk) disable iff (!rst_n) sch_srst_req |-> sch_reg_soft_rst);
  a_srst_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    sch_srst_req
  ) |-> $past(
    sch_stat_idle && mem_idle
  ));

endmodule
