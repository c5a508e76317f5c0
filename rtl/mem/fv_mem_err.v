// fv_mem_err: bus-error reports of the memory port to the command processor (core domain).
// Function: one pending report per client. A read error event (first error beat of a burst)
//   or a write error event (error response) is captured when the client has no report
//   pending; the read event wins when both come in one cycle. An event that finds the report
//   slot taken is counted in err_lost (saturating) and not reported. Pending reports go out
//   round-robin (fv_arb_rr) through a registered stream in the FV_MERR field order.
// Latency: event to err_valid two cycles (capture, output register) when the output is free.
// Handshakes: r_err_valid, w_err_valid are events; err_valid/err_ready is a stream (valid and
//   data from registers, stable until ready).
module fv_mem_err #(
  parameter integer NCLI   = 11,  // clients
  parameter integer CLI_W  = 4,   // client number
  parameter integer ADDR_W = 40,  // byte address
  parameter integer CH_W   = 3,   // channel index
  parameter integer TAG_W  = 2,   // frame tag
  parameter integer RSP_W  = 2,   // response code
  parameter integer LOST_W = 8    // lost-report counter
) (
  // Clock and reset
  input  wire                   clk,          // core clock
  input  wire                   rst_n,        // core reset, active low, asynchronous
  // Read error events per client, element i at [i * W +: W]
  input  wire [       NCLI-1:0] r_err_valid,
  input  wire [ NCLI*RSP_W-1:0] r_err_resp,
  input  wire [NCLI*ADDR_W-1:0] r_err_addr,
  input  wire [  NCLI*CH_W-1:0] r_err_ch,
  input  wire [ NCLI*TAG_W-1:0] r_err_tag,
  input  wire [       NCLI-1:0] r_err_tagv,
  // Write error events per client
  input  wire [       NCLI-1:0] w_err_valid,
  input  wire [ NCLI*RSP_W-1:0] w_err_resp,
  input  wire [NCLI*ADDR_W-1:0] w_err_addr,
  input  wire [  NCLI*CH_W-1:0] w_err_ch,
  input  wire [ NCLI*TAG_W-1:0] w_err_tag,
  input  wire [       NCLI-1:0] w_err_tagv,
  // Report stream to sch
  output reg                    err_valid,    // report offered
  input  wire                   err_ready,    // sch takes it
  output reg  [      CLI_W-1:0] err_cli,      // client (AXI ID)
  output reg  [       CH_W-1:0] err_ch,       // channel
  output reg  [      TAG_W-1:0] err_tag,      // frame tag
  output reg                    err_tagv,     // tag valid
  output reg                    err_wr,       // 1: write response, 0: read data
  output reg  [      RSP_W-1:0] err_resp,     // SLVERR or DECERR
  output reg  [     ADDR_W-1:0] err_addr,     // burst start address
  // Reports not made because the client's slot was taken
  output reg  [     LOST_W-1:0] err_lost      // saturating count
);

  localparam integer REC_W = 1 + RSP_W + ADDR_W + CH_W + TAG_W + 1;  // wr, resp, info

  reg [NCLI-1:0] pend_q;  // report pending per client
  reg [REC_W-1:0] pend_rec_q[0:NCLI-1];  // pending report (datapath)
  wire [NCLI-1:0] gnt;  // client whose report goes out
  wire load;  // the output register takes a report
  reg [REC_W-1:0] sel_rec;  // granted report
  reg [CLI_W-1:0] sel_cli;
  wire lost_r;  // a read event was lost this cycle
  wire lost_w;  // a write event was lost this cycle
  wire [LOST_W:0] lost_sum;  // counter plus this cycle's losses
  integer i;  // client loop, capture
  integer m;  // client loop, output multiplexer

  assign lost_r = |(r_err_valid & pend_q);
  assign lost_w = |(w_err_valid & (pend_q | r_err_valid));
  assign load   = (gnt != {NCLI{1'b0}});

  // Capture: control bit reset, record on an enable.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {NCLI{1'b0}};
    end else begin
      pend_q <= (pend_q & ~gnt) | (~pend_q & (r_err_valid | w_err_valid));
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NCLI; i = i + 1) begin
      if (!pend_q[i] && r_err_valid[i]) begin
        pend_rec_q[i] <= {
          1'b0,
          r_err_resp[i*RSP_W+:RSP_W],
          r_err_addr[i*ADDR_W+:ADDR_W],
          r_err_ch[i*CH_W+:CH_W],
          r_err_tag[i*TAG_W+:TAG_W],
          r_err_tagv[i]
        };
      end else if (!pend_q[i] && w_err_valid[i]) begin
        pend_rec_q[i] <= {
          1'b1,
          w_err_resp[i*RSP_W+:RSP_W],
          w_err_addr[i*ADDR_W+:ADDR_W],
          w_err_ch[i*CH_W+:CH_W],
          w_err_tag[i*TAG_W+:TAG_W],
          w_err_tagv[i]
        };
      end
    end
  end

  // Round-robin over pending reports, while the output register is free or drains.
  fv_arb_rr #(
    .N(NCLI)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (pend_q & {NCLI{!err_valid || err_ready}}),
    .arb_gnt (gnt),
    .arb_take(load),
    .arb_lock(1'b0)
  );

  always @(*) begin
    sel_rec = {REC_W{1'b0}};
    sel_cli = {CLI_W{1'b0}};
    for (m = 0; m < NCLI; m = m + 1) begin
      if (gnt[m]) begin
        sel_rec = sel_rec | pend_rec_q[m];
        sel_cli = sel_cli | m[CLI_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else if (load) begin
      err_valid <= 1'b1;
    end else if (err_ready) begin
      err_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      {err_wr, err_resp, err_addr, err_ch, err_tag, err_tagv} <= sel_rec;
      err_cli                                                 <= sel_cli;
    end
  end

  assign lost_sum = {1'b0, err_lost} + {{LOST_W{1'b0}}, lost_r} + {{LOST_W{1'b0}}, lost_w};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lost <= {LOST_W{1'b0}};
    end else if (lost_r || lost_w) begin
      err_lost <= lost_sum[LOST_W] ? {LOST_W{1'b1}} : lost_sum[LOST_W-1:0];
    end
  end

endmodule
