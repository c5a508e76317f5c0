// fv_mem_xing: clock-domain crossings and AXI4 master of the memory port.
// Function: five fv_fifo_async (Gray pointers, two synchronizer stages) carry AR, AW and W
//   records from the core domain to the AXI domain and R beats and B responses back;
//   fv_mem_axi drives the AXI4 channels from them in the AXI domain. R and W FIFOs have
//   XFIFO_DEPTH entries (8 covers the pointer round trip at 500 / 400 MHz, so R and W sustain
//   one beat per AXI cycle); AR, AW and B have XREQ_DEPTH entries.
// Latency: a record written at a core edge reaches its AXI channel after 2..3 AXI edges
//   (synchronizer, empty flag) plus 1 (AXI register); R and B reach the core side after
//   2..3 core edges.
// Handshakes: valid/ready on every FIFO side; AXI4 on the master side.
module fv_mem_xing #(
  parameter integer       ADDR_W      = 40,       // AXI address
  parameter integer       DATA_W      = 128,      // AXI data
  parameter integer       ID_W        = 4,        // AXI ID
  parameter integer       LEN_W       = 5,        // record length field (beats minus one)
  parameter integer       QOS_W       = 4,        // AxQOS
  parameter integer       RSP_W       = 2,        // FV_MRSP_* code
  parameter integer       XFIFO_DEPTH = 8,        // R and W FIFOs, entries
  parameter integer       XREQ_DEPTH  = 4,        // AR, AW and B FIFOs, entries
  parameter         [3:0] AXI_CACHE   = 4'b0011,  // AxCACHE of every request
  parameter         [2:0] AXI_PROT    = 3'b010    // AxPROT of every request
) (
  // Core clock domain
  input  wire                               clk,            // core clock
  input  wire                               rst_n,          // core reset, active low, asynchronous
  // AXI clock domain
  input  wire                               axi_clk,        // axi_aclk
  input  wire                               axi_rst_n,      // AXI reset, active low, asynchronous
  // Core side: AR and AW records {qos, id, len, addr}, W beats {last, strb, data}
  input  wire                               arq_valid,
  output wire                               arq_ready,
  input  wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] arq_data,
  input  wire                               awq_valid,
  output wire                               awq_ready,
  input  wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] awq_data,
  input  wire                               wq_valid,
  output wire                               wq_ready,
  input  wire [      1+DATA_W/8+DATA_W-1:0] wq_data,
  // Core side: R beats {id, resp, last, data}, B responses {id, resp}
  output wire                               rq_valid,
  input  wire                               rq_ready,
  output wire [    ID_W+RSP_W+1+DATA_W-1:0] rq_data,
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
  localparam integer W_REC_W = 1 + DATA_W / 8 + DATA_W;
  localparam integer R_REC_W = ID_W + RSP_W + 1 + DATA_W;
  localparam integer B_REC_W = ID_W + RSP_W;
  localparam integer XF_LW = $clog2(XFIFO_DEPTH) + 1;
  localparam integer XR_LW = $clog2(XREQ_DEPTH) + 1;

  // ---------------------------------------------------------------------------------------------
  // Clock-domain crossings (Gray-pointer asynchronous FIFOs)
  // ---------------------------------------------------------------------------------------------
  wire               ax_arq_valid;  // AXI-domain sides
  wire               ax_arq_ready;
  wire [  REQ_W-1:0] ax_arq_data;
  wire               ax_awq_valid;
  wire               ax_awq_ready;
  wire [  REQ_W-1:0] ax_awq_data;
  wire               ax_wq_valid;
  wire               ax_wq_ready;
  wire [W_REC_W-1:0] ax_wq_data;
  wire               ax_rq_valid;
  wire               ax_rq_ready;
  wire [R_REC_W-1:0] ax_rq_data;
  wire               ax_bq_valid;
  wire               ax_bq_ready;
  wire [B_REC_W-1:0] ax_bq_data;
  wire [  XR_LW-1:0] ar_wr_level;  // levels, read by the checker only
  wire [  XR_LW-1:0] ar_rd_level;
  wire [  XR_LW-1:0] aw_wr_level;
  wire [  XR_LW-1:0] aw_rd_level;
  wire [  XF_LW-1:0] w_wr_level;
  wire [  XF_LW-1:0] w_rd_level;
  wire [  XF_LW-1:0] r_wr_level;
  wire [  XF_LW-1:0] r_rd_level;
  wire [  XR_LW-1:0] b_wr_level;
  wire [  XR_LW-1:0] b_rd_level;

  fv_fifo_async #(
    .WIDTH  (REQ_W),
    .DEPTH  (XREQ_DEPTH),
    .LEVEL_W(XR_LW)
  ) u_ar_fifo (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_valid(arq_valid),
    .wr_ready(arq_ready),
    .wr_data (arq_data),
    .wr_level(ar_wr_level),
    .rd_clk  (axi_clk),
    .rd_rst_n(axi_rst_n),
    .rd_valid(ax_arq_valid),
    .rd_ready(ax_arq_ready),
    .rd_data (ax_arq_data),
    .rd_level(ar_rd_level)
  );

  fv_fifo_async #(
    .WIDTH  (REQ_W),
    .DEPTH  (XREQ_DEPTH),
    .LEVEL_W(XR_LW)
  ) u_aw_fifo (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_valid(awq_valid),
    .wr_ready(awq_ready),
    .wr_data (awq_data),
    .wr_level(aw_wr_level),
    .rd_clk  (axi_clk),
    .rd_rst_n(axi_rst_n),
    .rd_valid(ax_awq_valid),
    .rd_ready(ax_awq_ready),
    .rd_data (ax_awq_data),
    .rd_level(aw_rd_level)
  );

  fv_fifo_async #(
    .WIDTH  (W_REC_W),
    .DEPTH  (XFIFO_DEPTH),
    .LEVEL_W(XF_LW)
  ) u_w_fifo (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_valid(wq_valid),
    .wr_ready(wq_ready),
    .wr_data (wq_data),
    .wr_level(w_wr_level),
    .rd_clk  (axi_clk),
    .rd_rst_n(axi_rst_n),
    .rd_valid(ax_wq_valid),
    .rd_ready(ax_wq_ready),
    .rd_data (ax_wq_data),
    .rd_level(w_rd_level)
  );

  fv_fifo_async #(
    .WIDTH  (R_REC_W),
    .DEPTH  (XFIFO_DEPTH),
    .LEVEL_W(XF_LW)
  ) u_r_fifo (
    .wr_clk  (axi_clk),
    .wr_rst_n(axi_rst_n),
    .wr_valid(ax_rq_valid),
    .wr_ready(ax_rq_ready),
    .wr_data (ax_rq_data),
    .wr_level(r_wr_level),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_valid(rq_valid),
    .rd_ready(rq_ready),
    .rd_data (rq_data),
    .rd_level(r_rd_level)
  );

  fv_fifo_async #(
    .WIDTH  (B_REC_W),
    .DEPTH  (XREQ_DEPTH),
    .LEVEL_W(XR_LW)
  ) u_b_fifo (
    .wr_clk  (axi_clk),
    .wr_rst_n(axi_rst_n),
    .wr_valid(ax_bq_valid),
    .wr_ready(ax_bq_ready),
    .wr_data (ax_bq_data),
    .wr_level(b_wr_level),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_valid(bq_valid),
    .rd_ready(bq_ready),
    .rd_data (bq_data),
    .rd_level(b_rd_level)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI domain: AXI4 master
  // ---------------------------------------------------------------------------------------------
  fv_mem_axi #(
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .ID_W     (ID_W),
    .LEN_W    (LEN_W),
    .QOS_W    (QOS_W),
    .RSP_W    (RSP_W),
    .AXI_CACHE(AXI_CACHE),
    .AXI_PROT (AXI_PROT)
  ) u_axi (
    .clk          (axi_clk),
    .rst_n        (axi_rst_n),
    .arq_valid    (ax_arq_valid),
    .arq_ready    (ax_arq_ready),
    .arq_data     (ax_arq_data),
    .awq_valid    (ax_awq_valid),
    .awq_ready    (ax_awq_ready),
    .awq_data     (ax_awq_data),
    .wq_valid     (ax_wq_valid),
    .wq_ready     (ax_wq_ready),
    .wq_data      (ax_wq_data),
    .rq_valid     (ax_rq_valid),
    .rq_ready     (ax_rq_ready),
    .rq_data      (ax_rq_data),
    .bq_valid     (ax_bq_valid),
    .bq_ready     (ax_bq_ready),
    .bq_data      (ax_bq_data),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
  );

  // FIFO levels are read by the checkers only.
  wire xing_unused = &{1'b0, ar_wr_level, ar_rd_level, aw_wr_level, aw_rd_level, w_wr_level,
                       w_rd_level, r_wr_level, r_rd_level, b_wr_level, b_rd_level, 1'b0};

endmodule
