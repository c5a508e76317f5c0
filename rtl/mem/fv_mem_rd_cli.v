// fv_mem_rd_cli: read side of one memory-port client (request queue, return buffer, order).
// Function: the client's read requests wait in a skid buffer. A request of an aborted frame
//   (TAGV and sch_abort[TAG]), and every request while drain is 1, completes locally; any other request asks the read arbiter once
//   the return buffer has room for the whole burst, the order queue has room and the channel's
//   regulator allows it. The order queue keeps the client's bursts in request order (local or
//   AXI, and the length of local ones); the info queue keeps address, channel and tag of each
//   AXI burst until its last beat has arrived, for the error report. Data of AXI bursts goes
//   through the return buffer; a local burst gives LEN + 1 zero beats with FV_MRSP_DROP.
//   After the first SLVERR or DECERR beat of a burst every later beat of it carries that code.
// Latency: request to arbitration one cycle (skid); a beat written at edge t (rin_valid) is
//   offered after edge t + 2 (return buffer); a local burst after its order-queue push edge.
// Handshakes: cli_ar valid/ready; cli_r valid/ready (stable until ready); arb_gnt is the
//   issue of the offered request; rin_* and err_valid are events.
module fv_mem_rd_cli #(
  parameter integer ADDR_W     = 40,   // byte address
  parameter integer LEN_W      = 5,    // burst length minus one
  parameter integer CH_W       = 3,    // channel index
  parameter integer NUM_CH     = 8,    // channels
  parameter integer TAG_N      = 4,    // frame tags
  parameter integer TAG_W      = 2,    // frame tag width
  parameter integer DATA_W     = 128,  // data bus width
  parameter integer RSP_W      = 2,    // response code width (FV_MRSP_*)
  parameter integer RBUF_BEATS = 32,   // return buffer depth, beats (power of two)
  parameter integer ORD_DEPTH  = 8     // bursts in flight per client (power of two)
) (
  // Clock and reset
  input  wire              clk,           // core clock
  input  wire              rst_n,         // core reset, active low, asynchronous
  // Client read request
  input  wire              cli_ar_valid,  // request offered
  output wire              cli_ar_ready,  // request accepted into the skid buffer
  input  wire [ADDR_W-1:0] cli_ar_addr,   // byte address, beat aligned
  input  wire [ LEN_W-1:0] cli_ar_len,    // beats minus one
  input  wire [  CH_W-1:0] cli_ar_ch,     // channel
  input  wire [ TAG_W-1:0] cli_ar_tag,    // frame tag
  input  wire              cli_ar_tagv,   // request belongs to the frame of TAG
  // Abort and regulator state
  input  wire [ TAG_N-1:0] sch_abort,     // frame of tag t aborted
  input  wire              drain,         // soft-reset drain: every request completes locally
  input  wire [NUM_CH-1:0] reg_ok,        // channel may issue (token bucket)
  // Read arbiter
  output wire              arb_req,       // request eligible for issue
  output wire [ADDR_W-1:0] arb_addr,      // its address
  output wire [ LEN_W-1:0] arb_len,       // its length
  output wire [  CH_W-1:0] arb_ch,        // its channel
  input  wire              arb_gnt,       // issued at this edge
  // Read data of this client's AXI ID (core side of the R crossing)
  input  wire              rin_valid,     // beat arrives
  input  wire [DATA_W-1:0] rin_data,      // data
  input  wire [ RSP_W-1:0] rin_resp,      // response, FV_MRSP_* (OKAY, SLVERR, DECERR)
  input  wire              rin_last,      // last beat of the burst
  // Error event (first error beat of a burst)
  output wire              err_valid,     // event
  output wire [ RSP_W-1:0] err_resp,      // SLVERR or DECERR
  output wire [ADDR_W-1:0] err_addr,      // burst start address
  output wire [  CH_W-1:0] err_ch,        // channel
  output wire [ TAG_W-1:0] err_tag,       // frame tag
  output wire              err_tagv,      // tag valid
  // Client read data
  output wire              cli_r_valid,   // beat offered
  input  wire              cli_r_ready,   // client takes it
  output wire [DATA_W-1:0] cli_r_data,    // data (zero for a local burst)
  output wire              cli_r_last,    // last beat of the burst
  output wire [ RSP_W-1:0] cli_r_resp,    // response
  // Status
  output wire              idle           // no request queued, no burst in flight
);

  `include "fv_defs.vh"

  localparam integer REQ_W = ADDR_W + LEN_W + CH_W + TAG_W + 1;  // skid entry
  localparam integer ORD_W = 1 + LEN_W;  // order entry: local, LEN
  localparam integer INF_W = ADDR_W + CH_W + TAG_W + 1;  // info entry
  localparam integer BEAT_W = LEN_W + 1;  // beats of a burst
  localparam integer FREE_W = $clog2(RBUF_BEATS + 1);
  localparam integer RB_W = DATA_W + RSP_W + 1;  // buffered beat
  localparam integer OQ_LW = $clog2(ORD_DEPTH + 2);

  // Elaboration-time parameter checks
  generate
    if ((1 << LEN_W) > RBUF_BEATS) begin : g_bad_rbuf
      $error("fv_mem_rd_cli: RBUF_BEATS must hold one burst of the maximum length");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- request skid buffer
  wire              hd_valid;  // oldest request present
  wire [ REQ_W-1:0] hd_data;  // oldest request
  wire [ADDR_W-1:0] hd_addr;
  wire [ LEN_W-1:0] hd_len;
  wire [  CH_W-1:0] hd_ch;
  wire [ TAG_W-1:0] hd_tag;
  wire              hd_tagv;
  wire              hd_drop;  // request belongs to an aborted frame: complete locally
  wire [BEAT_W-1:0] hd_beats;  // LEN + 1
  wire [FREE_W-1:0] rb_free;  // return buffer beats free and not reserved
  wire              hd_room;  // return buffer holds the whole burst
  wire              oq_in_ready;
  wire              drop_take;  // local completion of the oldest request
  wire              hd_pop;  // oldest request leaves the skid buffer

  fv_skid #(
    .WIDTH(REQ_W)
  ) u_req_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cli_ar_valid),
    .in_ready (cli_ar_ready),
    .in_data  ({cli_ar_tagv, cli_ar_tag, cli_ar_ch, cli_ar_len, cli_ar_addr}),
    .out_valid(hd_valid),
    .out_ready(hd_pop),
    .out_data (hd_data)
  );

  assign {hd_tagv, hd_tag, hd_ch, hd_len, hd_addr} = hd_data;
  assign hd_drop = (hd_tagv && sch_abort[hd_tag]) || drain;
  assign hd_beats = {1'b0, hd_len} + 1'b1;
  assign hd_room = ({{(FREE_W - BEAT_W) {1'b0}}, hd_beats} <= rb_free);
  assign arb_req = hd_valid && !hd_drop && oq_in_ready && hd_room && reg_ok[hd_ch];
  assign drop_take = hd_valid && hd_drop && oq_in_ready;
  assign hd_pop = arb_gnt || drop_take;
  assign arb_addr = hd_addr;
  assign arb_len = hd_len;
  assign arb_ch = hd_ch;

  // ---------------------------------------------------------------- order and info queues
  wire             oq_valid;  // oldest burst not yet delivered
  wire [ORD_W-1:0] oq_data;
  wire             oq_drop;  // it completes locally
  wire [LEN_W-1:0] oq_len;  // its length (used for local bursts)
  wire             oq_pop;  // its last beat is delivered
  wire [OQ_LW-1:0] oq_level;
  wire             iq_valid;  // oldest AXI burst whose last beat has not arrived
  wire [INF_W-1:0] iq_data;
  wire             iq_in_ready;
  wire [OQ_LW-1:0] iq_level;

  fv_fifo_sync #(
    .WIDTH  (ORD_W),
    .DEPTH  (ORD_DEPTH),
    .OUT_REG(1),
    .LEVEL_W(OQ_LW)
  ) u_order_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (hd_pop),
    .in_ready (oq_in_ready),
    .in_data  ({hd_drop, hd_len}),
    .out_valid(oq_valid),
    .out_ready(oq_pop),
    .out_data (oq_data),
    .level    (oq_level)
  );

  // Every info entry has an order entry that is still queued, so the info queue is never
  // fuller than the order queue and needs no check of its own (asserted by the checker).
  fv_fifo_sync #(
    .WIDTH  (INF_W),
    .DEPTH  (ORD_DEPTH),
    .OUT_REG(1),
    .LEVEL_W(OQ_LW)
  ) u_info_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (arb_gnt),
    .in_ready (iq_in_ready),
    .in_data  ({hd_tagv, hd_tag, hd_ch, hd_addr}),
    .out_valid(iq_valid),
    .out_ready(rin_valid && rin_last),
    .out_data (iq_data),
    .level    (iq_level)
  );

  assign {oq_drop, oq_len} = oq_data;

  // ---------------------------------------------------------------- read data arrival
  reg  [RSP_W-1:0] rd_burst_err_q;  // error code seen earlier in the burst, OKAY if none
  wire [RSP_W-1:0] rin_resp_eff;  // response stored with the beat
  wire             rin_is_err;  // beat carries SLVERR or DECERR

  assign rin_is_err   = (rin_resp == FV_MRSP_SLVERR) || (rin_resp == FV_MRSP_DECERR);
  assign rin_resp_eff = (rd_burst_err_q != FV_MRSP_OKAY) ? rd_burst_err_q : rin_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_burst_err_q <= FV_MRSP_OKAY;
    end else if (rin_valid) begin
      rd_burst_err_q <= rin_last ? FV_MRSP_OKAY : rin_resp_eff;
    end
  end

  // One report per burst: the first error beat.
  assign err_valid = rin_valid && rin_is_err && (rd_burst_err_q == FV_MRSP_OKAY);
  assign err_resp = rin_resp;
  assign {err_tagv, err_tag, err_ch, err_addr} = iq_data;

  // ---------------------------------------------------------------- return buffer
  wire              rb_out_valid;
  wire              rb_out_ready;
  wire [  RB_W-1:0] rb_out_data;
  wire [DATA_W-1:0] rb_data;
  wire [ RSP_W-1:0] rb_resp;
  wire              rb_last;

  fv_mem_rbuf #(
    .WIDTH (RB_W),
    .DEPTH (RBUF_BEATS),
    .BEAT_W(BEAT_W),
    .FREE_W(FREE_W)
  ) u_rbuf (
    .clk      (clk),
    .rst_n    (rst_n),
    .rsv_valid(arb_gnt),
    .rsv_beats(hd_beats),
    .rsv_free (rb_free),
    .wr_valid (rin_valid),
    .wr_data  ({rin_last, rin_resp_eff, rin_data}),
    .out_valid(rb_out_valid),
    .out_ready(rb_out_ready),
    .out_data (rb_out_data)
  );

  assign {rb_last, rb_resp, rb_data} = rb_out_data;

  // ---------------------------------------------------------------- delivery in request order
  reg  [LEN_W-1:0] rd_drop_cnt_q;  // beats of the local burst delivered so far
  wire             drop_last;  // the local burst's final beat is offered
  wire             r_fire;  // the client takes a beat

  assign drop_last    = (rd_drop_cnt_q == oq_len);
  assign cli_r_valid  = oq_valid && (oq_drop || rb_out_valid);
  assign cli_r_data   = oq_drop ? {DATA_W{1'b0}} : rb_data;
  assign cli_r_last   = oq_drop ? drop_last : rb_last;
  assign cli_r_resp   = oq_drop ? FV_MRSP_DROP : rb_resp;
  assign r_fire       = cli_r_valid && cli_r_ready;
  assign rb_out_ready = oq_valid && !oq_drop && cli_r_ready;
  assign oq_pop       = r_fire && cli_r_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_drop_cnt_q <= {LEN_W{1'b0}};
    end else if (r_fire && oq_drop) begin
      rd_drop_cnt_q <= drop_last ? {LEN_W{1'b0}} : rd_drop_cnt_q + 1'b1;
    end
  end

  // Every request has left the skid buffer and every burst has been delivered (the order queue
  // holds each burst until its last beat is taken, and its output register empties last).
  assign idle = !hd_valid && !oq_valid;

  // Status outputs read by the checker only.
  wire rd_cli_unused = &{1'b0, iq_valid, iq_in_ready, iq_level, oq_level};

endmodule
