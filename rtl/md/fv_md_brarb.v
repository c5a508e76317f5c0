// fv_md_brarb: belt block-read port of mode decision's F sub-stage (doc/md.rst, F: candidates,
//   Belt reads): the four requesters (the two fv_md_breg of list 0 and the two of list 1)
//   share md_rfc_brd.
// Function: a round-robin choice among the request streams loads the output register when it
//   is empty or being taken and the owner FIFO has room; the owner of every request goes into
//   the owner FIFO in request order, and each response (in request order, doc/interfaces.rst,
//   Belt read ports) is steered to the owner at its head.
// Latency: a request leaves the cycle after its transfer from the requester; responses are
//   steered in the cycle they arrive (combinational from the owner FIFO head).
// Handshakes: requester streams valid/ready (ready depends on md_rfc_brd_ready in the same
//   cycle); md_rfc_brd_valid and data come from registers; responses have no back-pressure.
// Reset: rst_n clears the output valid, the priority and the owner FIFO.
module fv_md_brarb #(
  parameter integer REQ_W     = 27,  // request width (FV_BRQ_W)
  parameter integer OWN_DEPTH = 16   // owner FIFO entries: outstanding requests, power of two
) (
  // Clock and reset
  input  wire               clk,               // clock
  input  wire               rst_n,             // reset, active low, asynchronous
  // Requester streams, requester r at bit r (r = 2 n + l: instance n of list l)
  input  wire [        3:0] md_ba_req_valid,   // request offered
  output wire [        3:0] md_ba_req_ready,   // request taken
  input  wire [4*REQ_W-1:0] md_ba_req_data,    // request of requester r at [REQ_W r +: REQ_W]
  // Responses steered to the requesters
  output wire [        3:0] md_ba_rsp_valid,   // response of requester r
  // Belt block-read port (rfc)
  output reg                md_rfc_brd_valid,  // request offered
  input  wire               md_rfc_brd_ready,  // request taken
  output reg  [  REQ_W-1:0] md_rfc_brd_data,   // FV_BRQ
  input  wire               md_rfc_brd_rvalid  // response
);

  localparam integer LVL_W = $clog2(OWN_DEPTH) + 1;

  generate
    if ((OWN_DEPTH < 2) || ((OWN_DEPTH & (OWN_DEPTH - 1)) != 0) || (REQ_W < 1)) begin : g_chk
      fv_md_brarb_bad_parameter u_bad ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Choice: the first requesting stream at or after the priority pointer (rotating by one
  // past the winner), so that a waiting requester is served after at most three others
  // ---------------------------------------------------------------------------------------
  reg  [1:0] md_ba_pri_q;  // requester with the highest priority
  wire       md_ba_own_ready;
  wire       md_ba_take = md_rfc_brd_valid && md_rfc_brd_ready;
  wire       md_ba_can = (!md_rfc_brd_valid || md_ba_take) && md_ba_own_ready;
  // Requests rotated so that bit 0 is the priority requester
  wire [6:0] md_ba_dbl = {md_ba_req_valid[2:0], md_ba_req_valid};
  wire [2:0] md_ba_rot = md_ba_dbl[{1'b0, md_ba_pri_q}+:3];
  wire [1:0] md_ba_ofs = md_ba_rot[0] ? 2'd0 : md_ba_rot[1] ? 2'd1 : md_ba_rot[2] ? 2'd2 : 2'd3;
  wire [1:0] md_ba_pick = md_ba_pri_q + md_ba_ofs;  // winner (when any requests)
  wire       md_ba_any = (md_ba_req_valid != 4'b0000);
  wire       md_ba_load = md_ba_can && md_ba_any;
  wire [3:0] md_ba_gnt = md_ba_any ? (4'b0001 << md_ba_pick) : 4'b0000;

  assign md_ba_req_ready = md_ba_can ? md_ba_gnt : 4'b0000;

  // Request of the winner
  wire [REQ_W-1:0] md_ba_sel = md_ba_pick[1] ?
      (md_ba_pick[0] ? md_ba_req_data[3*REQ_W+:REQ_W] : md_ba_req_data[2*REQ_W+:REQ_W]) :
      (md_ba_pick[0] ? md_ba_req_data[REQ_W+:REQ_W] : md_ba_req_data[0+:REQ_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rfc_brd_valid <= 1'b0;
      md_ba_pri_q      <= 2'd0;
    end else begin
      if (md_ba_load) begin
        md_rfc_brd_valid <= 1'b1;
        md_ba_pri_q      <= md_ba_pick + 2'd1;
      end else if (md_ba_take) begin
        md_rfc_brd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_ba_load) begin
      md_rfc_brd_data <= md_ba_sel;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Owner FIFO: pushed when a request loads the output register, popped by each response
  // ---------------------------------------------------------------------------------------
  wire [      1:0] md_ba_own_head;
  wire             md_ba_own_valid;
  wire [LVL_W-1:0] md_ba_own_level;

  fv_fifo_sync #(
    .WIDTH  (2),
    .DEPTH  (OWN_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(LVL_W)
  ) u_own (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (md_ba_load),
    .in_ready (md_ba_own_ready),
    .in_data  (md_ba_pick),
    .out_valid(md_ba_own_valid),
    .out_ready(md_rfc_brd_rvalid),
    .out_data (md_ba_own_head),
    .level    (md_ba_own_level)
  );

  wire unused_ba = |{md_ba_own_valid, md_ba_own_level};

  assign md_ba_rsp_valid = md_rfc_brd_rvalid ? (4'b0001 << md_ba_own_head) : 4'b0000;

endmodule
