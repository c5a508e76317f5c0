// fv_mem_axi: AXI4 master of the memory port (AXI clock domain).
// Function: AR, AW and W records leave their crossing FIFOs through fv_skid registers onto
//   the AXI channels, so every AXI output comes from a flip-flop. Bursts are INCR with AxSIZE
//   the bus width; AxLEN is the record's length; AxCACHE and AxPROT are the parameters
//   AXI_CACHE (default 0011: normal non-cacheable bufferable) and AXI_PROT (default 010:
//   unprivileged, non-secure, data); AxLOCK is 0. R and B go straight into their crossing
//   FIFOs: RREADY and BREADY are those FIFOs' registered not-full flags, and the response is
//   recoded to FV_MRSP_* (EXOKAY, never requested, as OKAY).
// Latency: FIFO output to AxVALID / WVALID one cycle. Throughput: one beat per cycle on R and
//   W, one request per cycle on AR and AW.
// Handshakes: AXI4 valid/ready (valid never waits for ready); FIFO sides valid/ready.
module fv_mem_axi #(
  parameter integer       ADDR_W    = 40,       // AXI address
  parameter integer       DATA_W    = 128,      // AXI data
  parameter integer       ID_W      = 4,        // AXI ID
  parameter integer       LEN_W     = 5,        // record length field (beats minus one)
  parameter integer       QOS_W     = 4,        // AxQOS
  parameter integer       RSP_W     = 2,        // FV_MRSP_* code
  parameter         [3:0] AXI_CACHE = 4'b0011,  // AxCACHE of every request
  parameter         [2:0] AXI_PROT  = 3'b010    // AxPROT of every request
) (
  // AXI clock domain
  input  wire                               clk,            // axi_aclk
  input  wire                               rst_n,          // AXI-domain reset, active low, async
  // AR crossing FIFO, read side: {qos, id, len, addr}
  input  wire                               arq_valid,
  output wire                               arq_ready,
  input  wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] arq_data,
  // AW crossing FIFO, read side
  input  wire                               awq_valid,
  output wire                               awq_ready,
  input  wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] awq_data,
  // W crossing FIFO, read side: {last, strb, data}
  input  wire                               wq_valid,
  output wire                               wq_ready,
  input  wire [      1+DATA_W/8+DATA_W-1:0] wq_data,
  // R crossing FIFO, write side: {id, resp, last, data}
  output wire                               rq_valid,
  input  wire                               rq_ready,
  output wire [    ID_W+RSP_W+1+DATA_W-1:0] rq_data,
  // B crossing FIFO, write side: {id, resp}
  output wire                               bq_valid,
  input  wire                               bq_ready,
  output wire [             ID_W+RSP_W-1:0] bq_data,
  // AXI4 master: write address channel
  output wire [                   ID_W-1:0] m_axi_awid,
  output wire [                 ADDR_W-1:0] m_axi_awaddr,
  output wire [                        7:0] m_axi_awlen,
  output wire [                        2:0] m_axi_awsize,
  output wire [                        1:0] m_axi_awburst,
  output wire                               m_axi_awlock,
  output wire [                        3:0] m_axi_awcache,
  output wire [                        2:0] m_axi_awprot,
  output wire [                        3:0] m_axi_awqos,
  output wire                               m_axi_awvalid,
  input  wire                               m_axi_awready,
  // AXI4 master: write data channel
  output wire [                 DATA_W-1:0] m_axi_wdata,
  output wire [               DATA_W/8-1:0] m_axi_wstrb,
  output wire                               m_axi_wlast,
  output wire                               m_axi_wvalid,
  input  wire                               m_axi_wready,
  // AXI4 master: write response channel
  input  wire [                   ID_W-1:0] m_axi_bid,
  input  wire [                        1:0] m_axi_bresp,
  input  wire                               m_axi_bvalid,
  output wire                               m_axi_bready,
  // AXI4 master: read address channel
  output wire [                   ID_W-1:0] m_axi_arid,
  output wire [                 ADDR_W-1:0] m_axi_araddr,
  output wire [                        7:0] m_axi_arlen,
  output wire [                        2:0] m_axi_arsize,
  output wire [                        1:0] m_axi_arburst,
  output wire                               m_axi_arlock,
  output wire [                        3:0] m_axi_arcache,
  output wire [                        2:0] m_axi_arprot,
  output wire [                        3:0] m_axi_arqos,
  output wire                               m_axi_arvalid,
  input  wire                               m_axi_arready,
  // AXI4 master: read data channel
  input  wire [                   ID_W-1:0] m_axi_rid,
  input  wire [                 DATA_W-1:0] m_axi_rdata,
  input  wire [                        1:0] m_axi_rresp,
  input  wire                               m_axi_rlast,
  input  wire                               m_axi_rvalid,
  output wire                               m_axi_rready
);

  localparam integer REQ_W = QOS_W + ID_W + LEN_W + ADDR_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer W_W = 1 + STRB_W + DATA_W;
  localparam integer SIZE_LG = $clog2(DATA_W / 8);  // bytes per beat, log2
  localparam [31:0] SIZE_U32 = SIZE_LG;
  localparam [2:0] AXI_SIZE = SIZE_U32[2:0];
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  // AXI response to FV_MRSP_*: OKAY and EXOKAY are OKAY (0), SLVERR 2, DECERR 3.
  function [1:0] axi_to_mrsp;
    input [1:0] resp;
    begin
      axi_to_mrsp = {resp[1], resp[1] & resp[0]};
    end
  endfunction

  wire [REQ_W-1:0] ar_rec;  // AR register contents
  wire [REQ_W-1:0] aw_rec;  // AW register contents
  wire [  W_W-1:0] w_rec;  // W register contents

  fv_skid #(
    .WIDTH(REQ_W)
  ) u_ar_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (arq_valid),
    .in_ready (arq_ready),
    .in_data  (arq_data),
    .out_valid(m_axi_arvalid),
    .out_ready(m_axi_arready),
    .out_data (ar_rec)
  );

  fv_skid #(
    .WIDTH(REQ_W)
  ) u_aw_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (awq_valid),
    .in_ready (awq_ready),
    .in_data  (awq_data),
    .out_valid(m_axi_awvalid),
    .out_ready(m_axi_awready),
    .out_data (aw_rec)
  );

  fv_skid #(
    .WIDTH(W_W)
  ) u_w_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wq_valid),
    .in_ready (wq_ready),
    .in_data  (wq_data),
    .out_valid(m_axi_wvalid),
    .out_ready(m_axi_wready),
    .out_data (w_rec)
  );

  // Read address channel
  assign m_axi_araddr  = ar_rec[0+:ADDR_W];
  assign m_axi_arlen   = {{(8 - LEN_W) {1'b0}}, ar_rec[ADDR_W+:LEN_W]};
  assign m_axi_arid    = ar_rec[ADDR_W+LEN_W+:ID_W];
  assign m_axi_arqos   = ar_rec[ADDR_W+LEN_W+ID_W+:QOS_W];
  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // Write address channel
  assign m_axi_awaddr  = aw_rec[0+:ADDR_W];
  assign m_axi_awlen   = {{(8 - LEN_W) {1'b0}}, aw_rec[ADDR_W+:LEN_W]};
  assign m_axi_awid    = aw_rec[ADDR_W+LEN_W+:ID_W];
  assign m_axi_awqos   = aw_rec[ADDR_W+LEN_W+ID_W+:QOS_W];
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // Write data channel
  assign m_axi_wdata   = w_rec[0+:DATA_W];
  assign m_axi_wstrb   = w_rec[DATA_W+:STRB_W];
  assign m_axi_wlast   = w_rec[DATA_W+STRB_W];

  // Read data and write response channels: accepted whenever their FIFO has room.
  assign rq_valid      = m_axi_rvalid;
  assign rq_data       = {m_axi_rid, axi_to_mrsp(m_axi_rresp), m_axi_rlast, m_axi_rdata};
  assign m_axi_rready  = rq_ready;
  assign bq_valid      = m_axi_bvalid;
  assign bq_data       = {m_axi_bid, axi_to_mrsp(m_axi_bresp)};
  assign m_axi_bready  = bq_ready;

endmodule
