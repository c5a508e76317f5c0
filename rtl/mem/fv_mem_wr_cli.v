// fv_mem_wr_cli: write side of one memory-port client (request queue, response order).
// Function: the client's write requests wait in a skid buffer and are offered to the write
//   arbiter (fv_mem_wr) with a drop flag: a request of an aborted frame (TAGV and
//   sch_abort[TAG]), and every request while drain is 1, has its data consumed without AXI
//   traffic. When the burst's last beat has
//   been taken, fv_mem_wr pushes the burst into this client's order queue (local or AXI, the
//   write-slot pool used, address, channel, tag). Write responses are produced in that order:
//   a local burst at the head answers FV_MRSP_DROP at once; an AXI burst at the head answers
//   with the response of this client's AXI ID, and returns its write slot. The B router takes
//   a response of this ID only while the head is an AXI burst (head_axi).
// Latency: request to arbitration one cycle; response (local, or B from the crossing) to
//   cli_b_valid one cycle (registered event).
// Handshakes: cli_aw valid/ready; take and push are edges from fv_mem_wr; bin_valid, ret_*,
//   err_valid and cli_b_valid are events.
module fv_mem_wr_cli #(
  parameter integer ADDR_W    = 40,  // byte address
  parameter integer LEN_W     = 5,   // burst length minus one
  parameter integer CH_W      = 3,   // channel index
  parameter integer TAG_N     = 4,   // frame tags
  parameter integer TAG_W     = 2,   // frame tag width
  parameter integer RSP_W     = 2,   // response code width (FV_MRSP_*)
  parameter integer ORD_DEPTH = 8    // bursts in flight per client (power of two)
) (
  // Clock and reset
  input  wire              clk,           // core clock
  input  wire              rst_n,         // core reset, active low, asynchronous
  // Client write request
  input  wire              cli_aw_valid,  // request offered
  output wire              cli_aw_ready,  // request accepted into the skid buffer
  input  wire [ADDR_W-1:0] cli_aw_addr,   // byte address, beat aligned
  input  wire [ LEN_W-1:0] cli_aw_len,    // beats minus one
  input  wire [  CH_W-1:0] cli_aw_ch,     // channel
  input  wire [ TAG_W-1:0] cli_aw_tag,    // frame tag
  input  wire              cli_aw_tagv,   // request belongs to the frame of TAG
  // Abort state
  input  wire [ TAG_N-1:0] sch_abort,     // frame of tag t aborted
  input  wire              drain,         // soft-reset drain: every request completes locally
  // Write arbiter
  output wire              hd_valid,      // oldest request present
  output wire              hd_drop,       // it belongs to an aborted frame
  output wire [ADDR_W-1:0] hd_addr,       // its address
  output wire [ LEN_W-1:0] hd_len,        // its length
  output wire [  CH_W-1:0] hd_ch,         // its channel
  output wire [ TAG_W-1:0] hd_tag,        // its frame tag
  output wire              hd_tagv,       // its tag valid flag
  output wire              oq_ready,      // order queue has room for one burst
  input  wire              take,          // oldest request granted at this edge
  input  wire              push,          // a burst of this client has taken its last beat
  input  wire              push_drop,     // it was local
  input  wire              push_own,      // it took a slot of the client's reserved pool
  input  wire [ADDR_W-1:0] push_addr,     // its address
  input  wire [  CH_W-1:0] push_ch,       // its channel
  input  wire [ TAG_W-1:0] push_tag,      // its frame tag
  input  wire              push_tagv,     // its tag valid flag
  // Write response of this client's AXI ID (core side of the B crossing)
  output wire              head_axi,      // the oldest burst waits for an AXI response
  input  wire              bin_valid,     // response taken (only while head_axi)
  input  wire [ RSP_W-1:0] bin_resp,      // FV_MRSP_OKAY, SLVERR or DECERR
  // Write-slot return
  output wire              ret_valid,     // an AXI burst is complete: its slot returns
  output wire              ret_own,       // the slot belongs to the reserved pool
  // Error event
  output wire              err_valid,     // SLVERR or DECERR
  output wire [ RSP_W-1:0] err_resp,      // its code
  output wire [ADDR_W-1:0] err_addr,      // burst start address
  output wire [  CH_W-1:0] err_ch,        // channel
  output wire [ TAG_W-1:0] err_tag,       // frame tag
  output wire              err_tagv,      // tag valid
  // Client write response
  output reg               cli_b_valid,   // event: one response per request, in order
  output reg  [ RSP_W-1:0] cli_b_resp,    // response
  // Status
  output wire              idle           // no request queued, no response outstanding
);

  `include "fv_defs.vh"

  localparam integer REQ_W = ADDR_W + LEN_W + CH_W + TAG_W + 1;
  localparam integer ORD_W = 2 + ADDR_W + CH_W + TAG_W + 1;  // local, pool, info
  localparam integer OQ_LW = $clog2(ORD_DEPTH + 2);

  wire [REQ_W-1:0] hd_data;
  wire             oq_valid;  // oldest burst not yet answered
  wire [ORD_W-1:0] oq_data;
  wire             oq_drop;  // it was local
  wire             oq_own;  // its slot pool
  wire             oq_pop;  // it is answered at this edge
  wire [OQ_LW-1:0] oq_level;
  wire             drop_resp;  // local response of the oldest burst

  fv_skid #(
    .WIDTH(REQ_W)
  ) u_req_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cli_aw_valid),
    .in_ready (cli_aw_ready),
    .in_data  ({cli_aw_tagv, cli_aw_tag, cli_aw_ch, cli_aw_len, cli_aw_addr}),
    .out_valid(hd_valid),
    .out_ready(take),
    .out_data (hd_data)
  );

  assign {hd_tagv, hd_tag, hd_ch, hd_len, hd_addr} = hd_data;
  assign hd_drop                                   = (hd_tagv && sch_abort[hd_tag]) || drain;

  // The order queue is pushed at the burst's last data beat, before any AXI response of the
  // burst can exist (the interconnect answers after the last beat), so responses always find
  // their entry. One burst of the client is in the data phase at a time, so room checked at
  // the grant is still there at the push.
  fv_fifo_sync #(
    .WIDTH  (ORD_W),
    .DEPTH  (ORD_DEPTH),
    .OUT_REG(1),
    .LEVEL_W(OQ_LW)
  ) u_order_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (oq_ready),
    .in_data  ({push_drop, push_own, push_tagv, push_tag, push_ch, push_addr}),
    .out_valid(oq_valid),
    .out_ready(oq_pop),
    .out_data (oq_data),
    .level    (oq_level)
  );

  assign {oq_drop, oq_own, err_tagv, err_tag, err_ch, err_addr} = oq_data;
  assign head_axi = oq_valid && !oq_drop;
  assign drop_resp = oq_valid && oq_drop;
  assign oq_pop = drop_resp || bin_valid;
  assign ret_valid = bin_valid;
  assign ret_own = oq_own;
  assign err_valid = bin_valid && ((bin_resp == FV_MRSP_SLVERR) || (bin_resp == FV_MRSP_DECERR));
  assign err_resp = bin_resp;

  // Registered response event.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cli_b_valid <= 1'b0;
    end else begin
      cli_b_valid <= oq_pop;
    end
  end

  always @(posedge clk) begin
    if (oq_pop) begin
      cli_b_resp <= drop_resp ? FV_MRSP_DROP : bin_resp;
    end
  end

  assign idle = !hd_valid && !oq_valid;

  wire wr_cli_unused = &{1'b0, oq_level};

endmodule
