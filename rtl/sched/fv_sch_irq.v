// fv_sch_irq: interrupt status, enable and summary of every channel, and the irq output.
// Function: CH_INT_STATUS (W1C), CH_INT_ENABLE (RW) and CH_INT_SET (WO, reads 0) per channel,
//   six causes each in CH_INT_STATUS bit order; IRQ_SUMMARY.PEND bit n = OR of channel n's
//   enabled pending causes, RAW bit n = OR of its pending causes. Event records from the core
//   domain (ev_*, the destination side of the event crossing, always accepted) set status
//   bits; a record with its soft-reset flag reports the end of a soft reset instead. A record
//   carrying ABORT_DONE also completes CH_ABORT of its channel (abort_done pulse).
// Ordering: in one cycle, a set (event or CH_INT_SET) of a bit wins over its W1C clear, so no
//   event is lost; software clears exactly the bits it read.
// Latency: status is set at the edge that takes the record; irq is a register:
//   irq = CTRL.IRQ_EN and (PEND != 0) of the previous cycle, so irq falls in the cycle after
//   the last enabled cause is cleared.
// Handshakes: ev_valid/ev_ready (ready is 1); lw_valid is a one-cycle write pulse.
module fv_sch_irq #(
  parameter integer NUM_CH = 8,  // channels, 1 to 8
  parameter integer CH_W   = 3,  // channel index width
  parameter integer NCAUSE = 6   // causes per channel
) (
  // APB clock domain
  input  wire                 clk,         // PCLK
  input  wire                 rst_n,       // APB reset, active low, asynchronous
  // Read port (address of the access in its setup phase)
  input  wire                 rd_glb,      // global block
  input  wire [     CH_W-1:0] rd_ch,       // channel of a channel block
  input  wire [          5:0] rd_ofs,      // word offset in the block
  output wire                 rd_hit,      // the address is a register of this block
  output wire [         31:0] rd_word,     // its value
  // Write port (APB-domain write in its access phase; disabled lanes already 0)
  input  wire                 lw_valid,
  input  wire [     CH_W-1:0] lw_ch,
  input  wire [          5:0] lw_ofs,
  input  wire [         31:0] lw_data,
  // Event records from the core domain: {soft-reset done, channel, causes}
  input  wire                 ev_valid,
  output wire                 ev_ready,
  input  wire [CH_W+NCAUSE:0] ev_data,
  // Control and completion
  input  wire                 irq_en,      // CTRL.IRQ_EN
  output wire [   NUM_CH-1:0] abort_done,  // pulse: ABORT_DONE event of channel n taken
  output wire                 srst_done,   // pulse: soft reset complete
  // Interrupt output (level, active high)
  output wire                 irq
);

  `include "fv_regs.vh"

  localparam [5:0] O_SUM = FV_IRQ_SUMMARY_OFS[7:2];
  localparam [5:0] O_STATUS = FV_CH_INT_STATUS_OFS[7:2];
  localparam [5:0] O_ENABLE = FV_CH_INT_ENABLE_OFS[7:2];
  localparam [5:0] O_SET = FV_CH_INT_SET_OFS[7:2];
  localparam integer ABORT_BIT = FV_CH_INT_STATUS_ABORT_DONE_LSB;

  // Elaboration-time parameter checks: the cause set is the register's field set.
  generate
    if (NCAUSE != FV_CH_INT_STATUS_DESC_EMPTY_LSB + 1) begin : g_bad_ncause
      $error("fv_sch_irq: NCAUSE must equal the CH_INT_STATUS field count");
      fv_sch_irq_illegal_parameter u_stop ();
    end
    if (NUM_CH < 1 || NUM_CH > FV_IRQ_SUMMARY_PEND_W) begin : g_bad_num_ch
      $error("fv_sch_irq: NUM_CH must lie in 1..8");
      fv_sch_irq_illegal_parameter u_stop ();
    end
  endgenerate

  wire              ev_srst = ev_data[CH_W+NCAUSE];
  wire [  CH_W-1:0] ev_ch = ev_data[NCAUSE+:CH_W];
  wire [NCAUSE-1:0] ev_cause = ev_data[NCAUSE-1:0];
  wire              ev_take = ev_valid;  // always accepted

  assign ev_ready  = 1'b1;
  assign srst_done = ev_take && ev_srst;

  wire [NUM_CH*NCAUSE-1:0] st_flat;  // CH_INT_STATUS of channel n at [n * NCAUSE +: NCAUSE]
  wire [NUM_CH*NCAUSE-1:0] en_flat;  // CH_INT_ENABLE
  wire [NUM_CH*NCAUSE-1:0] w1c_flat;  // bits cleared by a CH_INT_STATUS write this cycle
  wire [NUM_CH*NCAUSE-1:0] set_flat;  // bits set by an event or CH_INT_SET this cycle
  wire [       NUM_CH-1:0] pend;  // IRQ_SUMMARY.PEND
  wire [       NUM_CH-1:0] raw;  // IRQ_SUMMARY.RAW

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      localparam [CH_W-1:0] CI = c;
      wire lw_sel = lw_valid && (lw_ch == CI);
      wire [NCAUSE-1:0] w1c = (lw_sel && lw_ofs == O_STATUS) ? lw_data[NCAUSE-1:0] : {NCAUSE{1'b0}};
      wire [NCAUSE-1:0] sw_set = (lw_sel && lw_ofs == O_SET) ? lw_data[NCAUSE-1:0] : {NCAUSE{1'b0}};
      wire [NCAUSE-1:0] ev_set = (ev_take && !ev_srst && ev_ch == CI) ? ev_cause : {NCAUSE{1'b0}};
      reg [NCAUSE-1:0] st_q;
      reg [NCAUSE-1:0] en_q;

      assign w1c_flat[c*NCAUSE+:NCAUSE] = w1c;
      assign set_flat[c*NCAUSE+:NCAUSE] = sw_set | ev_set;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_q <= FV_CH_INT_STATUS_RST[NCAUSE-1:0];
        end else begin
          st_q <= (st_q & ~w1c_flat[c*NCAUSE+:NCAUSE]) | set_flat[c*NCAUSE+:NCAUSE];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q <= FV_CH_INT_ENABLE_RST[NCAUSE-1:0];
        end else if (lw_sel && lw_ofs == O_ENABLE) begin
          en_q <= lw_data[NCAUSE-1:0];
        end
      end

      assign st_flat[c*NCAUSE+:NCAUSE] = st_q;
      assign en_flat[c*NCAUSE+:NCAUSE] = en_q;
      assign pend[c]                   = |(st_q & en_q);
      assign raw[c]                    = |st_q;
      assign abort_done[c]             = ev_set[ABORT_BIT];
    end
  endgenerate

  // ---------------------------------------------------------------- irq register
  reg irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_en && (|pend);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------- read port
  reg     [NCAUSE-1:0] rd_st;
  reg     [NCAUSE-1:0] rd_en;
  integer              k;

  always @(*) begin
    rd_st = {NCAUSE{1'b0}};
    rd_en = {NCAUSE{1'b0}};
    for (k = 0; k < NUM_CH; k = k + 1) begin
      if (rd_ch == k[CH_W-1:0]) begin
        rd_st = rd_st | st_flat[k*NCAUSE+:NCAUSE];
        rd_en = rd_en | en_flat[k*NCAUSE+:NCAUSE];
      end
    end
  end

  wire [31:0] sum_word = ({{(32 - NUM_CH) {1'b0}}, pend} << FV_IRQ_SUMMARY_PEND_LSB) |
      ({{(32 - NUM_CH) {1'b0}}, raw} << FV_IRQ_SUMMARY_RAW_LSB);
  wire rd_status = !rd_glb && (rd_ofs == O_STATUS);
  wire rd_enable = !rd_glb && (rd_ofs == O_ENABLE);
  wire rd_set = !rd_glb && (rd_ofs == O_SET);
  wire rd_sum = rd_glb && (rd_ofs == O_SUM);

  assign rd_hit = rd_status || rd_enable || rd_set || rd_sum;
  assign rd_word = (rd_sum ? sum_word : 32'd0) |
      (rd_status ? {{(32 - NCAUSE) {1'b0}}, rd_st} : 32'd0) |
      (rd_enable ? {{(32 - NCAUSE) {1'b0}}, rd_en} : 32'd0);

  // Write data above the cause bits is reserved.
  wire irq_unused = &{1'b0, lw_data[31:NCAUSE], 1'b0};

endmodule
