// fv_md_brarb: belt block-read port of mode decision's F sub-stage (doc/md.rst, F: candidates,
//   Belt reads): two requesters (the fv_md_breg of list 0 and of list 1) share md_rfc_brd.
// Function: a round-robin choice between the two request streams loads the output register
//   when it is empty or being taken and the owner FIFO has room; the owner of every request
//   goes into the owner FIFO in request order, and each response (in request order, doc/
//   interfaces.rst, Belt read ports) is steered to the owner at its head.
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
  // Requester streams, requester r at bit r
  input  wire [        1:0] md_ba_req_valid,   // request offered
  output wire [        1:0] md_ba_req_ready,   // request taken
  input  wire [2*REQ_W-1:0] md_ba_req_data,    // request of requester r at [REQ_W r +: REQ_W]
  // Responses steered to the requesters
  output wire [        1:0] md_ba_rsp_valid,   // response of requester r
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
  // Choice: requester 1 wins when it requests and either requester 0 does not or it is 1's turn
  // ---------------------------------------------------------------------------------------
  reg        md_ba_pri_q;  // 1: requester 1 has priority
  wire       md_ba_own_ready;
  wire       md_ba_take = md_rfc_brd_valid && md_rfc_brd_ready;
  wire       md_ba_can = (!md_rfc_brd_valid || md_ba_take) && md_ba_own_ready;
  wire       md_ba_pick1 = md_ba_req_valid[1] && (!md_ba_req_valid[0] || md_ba_pri_q);
  wire [1:0] md_ba_gnt = md_ba_pick1 ? 2'b10 : {1'b0, md_ba_req_valid[0]};
  wire       md_ba_load = md_ba_can && (md_ba_gnt != 2'b00);

  assign md_ba_req_ready = md_ba_can ? md_ba_gnt : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rfc_brd_valid <= 1'b0;
      md_ba_pri_q      <= 1'b0;
    end else begin
      if (md_ba_load) begin
        md_rfc_brd_valid <= 1'b1;
        md_ba_pri_q      <= !md_ba_pick1;
      end else if (md_ba_take) begin
        md_rfc_brd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_ba_load) begin
      md_rfc_brd_data <= md_ba_pick1 ? md_ba_req_data[REQ_W+:REQ_W] : md_ba_req_data[0+:REQ_W];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Owner FIFO: pushed when a request loads the output register, popped by each response
  // ---------------------------------------------------------------------------------------
  wire             md_ba_own_head;
  wire             md_ba_own_valid;
  wire [LVL_W-1:0] md_ba_own_level;

  fv_fifo_sync #(
    .WIDTH  (1),
    .DEPTH  (OWN_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(LVL_W)
  ) u_own (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (md_ba_load),
    .in_ready (md_ba_own_ready),
    .in_data  (md_ba_pick1),
    .out_valid(md_ba_own_valid),
    .out_ready(md_rfc_brd_rvalid),
    .out_data (md_ba_own_head),
    .level    (md_ba_own_level)
  );

  wire unused_ba = |{md_ba_own_valid, md_ba_own_level};

  assign md_ba_rsp_valid = md_rfc_brd_rvalid ? {md_ba_own_head, !md_ba_own_head} : 2'b00;

endmodule
