// fv_sch_irq_ev: core-domain merge of interrupt events before the core-to-APB crossing.
// Function: every event record of the command processor (sch_irq_ev: channel, causes) is taken
//   at once and ORed into the pending cause set of its channel; the soft-reset sequencer's
//   completion sets a pending flag. A round-robin arbiter (fv_arb_rr) over the channels and
//   that flag loads one record into the output register whenever it is empty or being taken;
//   loading clears the granted pending set, and causes that arrive in the same cycle stay
//   pending. A cause raised again while its channel's set is pending merges into it: as the
//   CH_INT_STATUS bits are sticky, merging loses no interrupt, and no event is ever refused.
// Ordering: a record reaches the crossing only after the event that raised it, so the state
//   the command processor published before the event is visible before the status bit.
// Latency: event to record register 1 cycle when the register is free; one record per
//   crossing round trip (about 3 PCLK cycles plus 3 core cycles).
// Handshakes: sch_irq_ev valid/ready (ready is 1); rec valid/ready to fv_sync_handshake.
module fv_sch_irq_ev #(
  parameter integer NUM_CH = 8,  // channels, 1 to 8
  parameter integer CH_W   = 3,  // channel index width
  parameter integer NCAUSE = 6   // causes per channel
) (
  // Core clock domain
  input  wire                 clk,               // core clock
  input  wire                 rst_n,             // core reset, active low, asynchronous
  // Interrupt events from the command processor
  input  wire                 sch_irq_ev_valid,
  output wire                 sch_irq_ev_ready,
  input  wire [     CH_W-1:0] sch_irq_ev_ch,
  input  wire [   NCAUSE-1:0] sch_irq_ev_cause,
  // Soft reset complete (pulse from the soft-reset sequencer)
  input  wire                 srst_done,
  // Records to the crossing: {soft-reset done, channel, causes}
  output wire                 rec_valid,
  input  wire                 rec_ready,
  output wire [CH_W+NCAUSE:0] rec_data
);

  localparam integer NREQ = NUM_CH + 1;  // requester NUM_CH is the soft-reset record

  wire [NUM_CH*NCAUSE-1:0] pend_flat;  // pending causes of channel n at [n * NCAUSE +: NCAUSE]
  wire [         NREQ-1:0] arb_req;
  wire [         NREQ-1:0] arb_gnt;
  reg                      rec_valid_q;
  reg  [    CH_W+NCAUSE:0] rec_data_q;
  reg                      srst_pend_q;

  // The output register is free when empty or taken in this cycle.
  wire                     rec_free = !rec_valid_q || rec_ready;
  wire                     rec_load = rec_free && (|arb_req);

  assign sch_irq_ev_ready = 1'b1;

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      localparam [CH_W-1:0] CI = c;
      wire              ev_hit = sch_irq_ev_valid && (sch_irq_ev_ch == CI);
      wire [NCAUSE-1:0] ev_add = ev_hit ? sch_irq_ev_cause : {NCAUSE{1'b0}};
      wire              taken = rec_load && arb_gnt[c];
      reg  [NCAUSE-1:0] pend_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= {NCAUSE{1'b0}};
        end else begin
          pend_q <= (taken ? {NCAUSE{1'b0}} : pend_q) | ev_add;
        end
      end

      assign pend_flat[c*NCAUSE+:NCAUSE] = pend_q;
      assign arb_req[c]                  = |pend_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_pend_q <= 1'b0;
    end else if (srst_done) begin
      srst_pend_q <= 1'b1;
    end else if (rec_load && arb_gnt[NUM_CH]) begin
      srst_pend_q <= 1'b0;
    end
  end

  assign arb_req[NUM_CH] = srst_pend_q;

  fv_arb_rr #(
    .N(NREQ)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (arb_req),
    .arb_gnt (arb_gnt),
    .arb_take(rec_load),
    .arb_lock(1'b0)
  );

  // Record of the granted requester (one-hot grant: AND-OR select).
  reg     [  CH_W-1:0] gnt_ch;
  reg     [NCAUSE-1:0] gnt_cause;
  integer              k;

  always @(*) begin
    gnt_ch    = {CH_W{1'b0}};
    gnt_cause = {NCAUSE{1'b0}};
    for (k = 0; k < NUM_CH; k = k + 1) begin
      if (arb_gnt[k]) begin
        gnt_ch    = gnt_ch | k[CH_W-1:0];
        gnt_cause = gnt_cause | pend_flat[k*NCAUSE+:NCAUSE];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else if (rec_free) begin
      rec_valid_q <= |arb_req;
    end
  end

  always @(posedge clk) begin
    if (rec_load) begin
      rec_data_q <= {arb_gnt[NUM_CH], gnt_ch, gnt_cause};
    end
  end

  assign rec_valid = rec_valid_q;
  assign rec_data  = rec_data_q;

endmodule
