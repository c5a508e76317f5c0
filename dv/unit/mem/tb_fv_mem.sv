// tb_fv_mem: harness of the memory-port unit test (fv_mem_ut_test). It generates core_clk and
// axi_clk with random phases and the periods of +core_period_ps and +axi_period_ps (500 MHz
// and 400 MHz by default; other values give unrelated ratios), instantiates fv_mem_port with
// the configuration of fv_mem_ut_params_pkg (multi-camera, or sensor-node with the define
// FV_MEM_UT_SENSOR) and the buffer sizes of doc/mem.rst, one interface per client read port
// and write port, the scheduler-side interface, the reset interface and the AXI4 interface of
// the memory model, and binds the AXI4 protocol checker to the port's m_axi_* signals. The
// test drives both resets. The test name comes from +test_name=<name> (default fv_mem).
`timescale 1ns / 1ps

module tb_fv_mem;

  import fv_mem_ut_params_pkg::*;

  logic core_clk;
  logic axi_clk;

  // Half periods of each clock (an odd period in ps gives its extra ps to the high phase)
  initial begin
    int unsigned per_ps;
    int unsigned hi_ps;
    per_ps   = ut_period_ps(1'b0);
    hi_ps    = per_ps / 2;
    core_clk = 1'b0;
    #($urandom_range(0, per_ps - 1) * 1ps);
    forever begin
      #(hi_ps * 1ps) core_clk = 1'b1;
      #((per_ps - hi_ps) * 1ps) core_clk = 1'b0;
    end
  end

  initial begin
    int unsigned per_ps;
    int unsigned hi_ps;
    per_ps  = ut_period_ps(1'b1);
    hi_ps   = per_ps / 2;
    axi_clk = 1'b0;
    #($urandom_range(0, per_ps - 1) * 1ps);
    forever begin
      #(hi_ps * 1ps) axi_clk = 1'b1;
      #((per_ps - hi_ps) * 1ps) axi_clk = 1'b0;
    end
  end

  fv_mem_ut_rst_if rst (
    .core_clk(core_clk),
    .axi_clk (axi_clk)
  );

  fv_mem_ut_sch_if sch (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  fv_axi_if #(
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .ID_W  (CFG_AXI_ID_W)
  ) axi (
    .aclk   (axi_clk),
    .aresetn(rst.axi_rst_n)
  );

  // Read port 0: desc
  fv_mem_ut_rd_if rd_if0 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 1: src
  fv_mem_ut_rd_if rd_if1 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 2: fill
  fv_mem_ut_rd_if rd_if2 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 3: cfetch
  fv_mem_ut_rd_if rd_if3 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 4: colr
  fv_mem_ut_rd_if rd_if4 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 5: dbsv
  fv_mem_ut_rd_if rd_if5 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Read port 6: stgr
  fv_mem_ut_rd_if rd_if6 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 0: desc
  fv_mem_ut_wr_if wr_if0 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 1: colw
  fv_mem_ut_wr_if wr_if1 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 2: recw
  fv_mem_ut_wr_if wr_if2 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 3: dbsv
  fv_mem_ut_wr_if wr_if3 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 4: stgw
  fv_mem_ut_wr_if wr_if4 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  // Write port 5: bsw
  fv_mem_ut_wr_if wr_if5 (
    .clk  (core_clk),
    .rst_n(rst.core_rst_n)
  );

  fv_mem_port #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT),
    .RBUF_BEATS      (UtRbufBeats),
    .RBUF_SRC_BEATS  (UtRbufSrcBeats),
    .RBUF_FILL_BEATS (UtRbufSrcBeats),
    .RBUF_CF_BEATS   (UtRbufCfBeats),
    .ORD_DEPTH       (UtOrdDepth)
  ) u_dut (
    .clk                (core_clk),
    .rst_n              (rst.core_rst_n),
    .axi_clk            (axi_clk),
    .axi_rst_n          (rst.axi_rst_n),
    .sch_abort          (sch.sch_abort),
    .sch_tag_vld        (sch.sch_tag_vld),
    .sch_drain          (sch.sch_drain),
    .sch_reg_qos        (sch.sch_reg_qos),
    .sch_reg_rate       (sch.sch_reg_rate),
    .sch_reg_depth      (sch.sch_reg_depth),
    .sch_reg_depth_wr   (sch.sch_reg_depth_wr),
    .mem_sch_err_valid  (sch.err_valid),
    .mem_sch_err_ready  (sch.err_ready),
    .mem_sch_err_data   (sch.err_data),
    .mem_sch_err_merged (sch.err_merged),
    .mem_idle           (sch.mem_idle),
    .desc_mem_ar_valid  (rd_if0.ar_valid),
    .desc_mem_ar_ready  (rd_if0.ar_ready),
    .desc_mem_ar_data   (rd_if0.ar_data),
    .mem_desc_r_valid   (rd_if0.r_valid),
    .mem_desc_r_ready   (rd_if0.r_ready),
    .mem_desc_r_data    (rd_if0.r_data),
    .mem_desc_r_last    (rd_if0.r_last),
    .mem_desc_r_resp    (rd_if0.r_resp),
    .desc_mem_aw_valid  (wr_if0.aw_valid),
    .desc_mem_aw_ready  (wr_if0.aw_ready),
    .desc_mem_aw_data   (wr_if0.aw_data),
    .desc_mem_w_valid   (wr_if0.w_valid),
    .desc_mem_w_ready   (wr_if0.w_ready),
    .desc_mem_w_data    (wr_if0.w_data),
    .desc_mem_w_strb    (wr_if0.w_strb),
    .desc_mem_w_last    (wr_if0.w_last),
    .mem_desc_b_valid   (wr_if0.b_valid),
    .mem_desc_b_resp    (wr_if0.b_resp),
    .src_mem_ar_valid   (rd_if1.ar_valid),
    .src_mem_ar_ready   (rd_if1.ar_ready),
    .src_mem_ar_data    (rd_if1.ar_data),
    .mem_src_r_valid    (rd_if1.r_valid),
    .mem_src_r_ready    (rd_if1.r_ready),
    .mem_src_r_data     (rd_if1.r_data),
    .mem_src_r_last     (rd_if1.r_last),
    .mem_src_r_resp     (rd_if1.r_resp),
    .fill_mem_ar_valid  (rd_if2.ar_valid),
    .fill_mem_ar_ready  (rd_if2.ar_ready),
    .fill_mem_ar_data   (rd_if2.ar_data),
    .mem_fill_r_valid   (rd_if2.r_valid),
    .mem_fill_r_ready   (rd_if2.r_ready),
    .mem_fill_r_data    (rd_if2.r_data),
    .mem_fill_r_last    (rd_if2.r_last),
    .mem_fill_r_resp    (rd_if2.r_resp),
    .cfetch_mem_ar_valid(rd_if3.ar_valid),
    .cfetch_mem_ar_ready(rd_if3.ar_ready),
    .cfetch_mem_ar_data (rd_if3.ar_data),
    .mem_cfetch_r_valid (rd_if3.r_valid),
    .mem_cfetch_r_ready (rd_if3.r_ready),
    .mem_cfetch_r_data  (rd_if3.r_data),
    .mem_cfetch_r_last  (rd_if3.r_last),
    .mem_cfetch_r_resp  (rd_if3.r_resp),
    .colr_mem_ar_valid  (rd_if4.ar_valid),
    .colr_mem_ar_ready  (rd_if4.ar_ready),
    .colr_mem_ar_data   (rd_if4.ar_data),
    .mem_colr_r_valid   (rd_if4.r_valid),
    .mem_colr_r_ready   (rd_if4.r_ready),
    .mem_colr_r_data    (rd_if4.r_data),
    .mem_colr_r_last    (rd_if4.r_last),
    .mem_colr_r_resp    (rd_if4.r_resp),
    .colw_mem_aw_valid  (wr_if1.aw_valid),
    .colw_mem_aw_ready  (wr_if1.aw_ready),
    .colw_mem_aw_data   (wr_if1.aw_data),
    .colw_mem_w_valid   (wr_if1.w_valid),
    .colw_mem_w_ready   (wr_if1.w_ready),
    .colw_mem_w_data    (wr_if1.w_data),
    .colw_mem_w_strb    (wr_if1.w_strb),
    .colw_mem_w_last    (wr_if1.w_last),
    .mem_colw_b_valid   (wr_if1.b_valid),
    .mem_colw_b_resp    (wr_if1.b_resp),
    .recw_mem_aw_valid  (wr_if2.aw_valid),
    .recw_mem_aw_ready  (wr_if2.aw_ready),
    .recw_mem_aw_data   (wr_if2.aw_data),
    .recw_mem_w_valid   (wr_if2.w_valid),
    .recw_mem_w_ready   (wr_if2.w_ready),
    .recw_mem_w_data    (wr_if2.w_data),
    .recw_mem_w_strb    (wr_if2.w_strb),
    .recw_mem_w_last    (wr_if2.w_last),
    .mem_recw_b_valid   (wr_if2.b_valid),
    .mem_recw_b_resp    (wr_if2.b_resp),
    .dbsv_mem_ar_valid  (rd_if5.ar_valid),
    .dbsv_mem_ar_ready  (rd_if5.ar_ready),
    .dbsv_mem_ar_data   (rd_if5.ar_data),
    .mem_dbsv_r_valid   (rd_if5.r_valid),
    .mem_dbsv_r_ready   (rd_if5.r_ready),
    .mem_dbsv_r_data    (rd_if5.r_data),
    .mem_dbsv_r_last    (rd_if5.r_last),
    .mem_dbsv_r_resp    (rd_if5.r_resp),
    .dbsv_mem_aw_valid  (wr_if3.aw_valid),
    .dbsv_mem_aw_ready  (wr_if3.aw_ready),
    .dbsv_mem_aw_data   (wr_if3.aw_data),
    .dbsv_mem_w_valid   (wr_if3.w_valid),
    .dbsv_mem_w_ready   (wr_if3.w_ready),
    .dbsv_mem_w_data    (wr_if3.w_data),
    .dbsv_mem_w_strb    (wr_if3.w_strb),
    .dbsv_mem_w_last    (wr_if3.w_last),
    .mem_dbsv_b_valid   (wr_if3.b_valid),
    .mem_dbsv_b_resp    (wr_if3.b_resp),
    .stgw_mem_aw_valid  (wr_if4.aw_valid),
    .stgw_mem_aw_ready  (wr_if4.aw_ready),
    .stgw_mem_aw_data   (wr_if4.aw_data),
    .stgw_mem_w_valid   (wr_if4.w_valid),
    .stgw_mem_w_ready   (wr_if4.w_ready),
    .stgw_mem_w_data    (wr_if4.w_data),
    .stgw_mem_w_strb    (wr_if4.w_strb),
    .stgw_mem_w_last    (wr_if4.w_last),
    .mem_stgw_b_valid   (wr_if4.b_valid),
    .mem_stgw_b_resp    (wr_if4.b_resp),
    .stgr_mem_ar_valid  (rd_if6.ar_valid),
    .stgr_mem_ar_ready  (rd_if6.ar_ready),
    .stgr_mem_ar_data   (rd_if6.ar_data),
    .mem_stgr_r_valid   (rd_if6.r_valid),
    .mem_stgr_r_ready   (rd_if6.r_ready),
    .mem_stgr_r_data    (rd_if6.r_data),
    .mem_stgr_r_last    (rd_if6.r_last),
    .mem_stgr_r_resp    (rd_if6.r_resp),
    .bsw_mem_aw_valid   (wr_if5.aw_valid),
    .bsw_mem_aw_ready   (wr_if5.aw_ready),
    .bsw_mem_aw_data    (wr_if5.aw_data),
    .bsw_mem_w_valid    (wr_if5.w_valid),
    .bsw_mem_w_ready    (wr_if5.w_ready),
    .bsw_mem_w_data     (wr_if5.w_data),
    .bsw_mem_w_strb     (wr_if5.w_strb),
    .bsw_mem_w_last     (wr_if5.w_last),
    .mem_bsw_b_valid    (wr_if5.b_valid),
    .mem_bsw_b_resp     (wr_if5.b_resp),
    .m_axi_awid         (axi.awid),
    .m_axi_awaddr       (axi.awaddr),
    .m_axi_awlen        (axi.awlen),
    .m_axi_awsize       (axi.awsize),
    .m_axi_awburst      (axi.awburst),
    .m_axi_awlock       (axi.awlock),
    .m_axi_awcache      (axi.awcache),
    .m_axi_awprot       (axi.awprot),
    .m_axi_awqos        (axi.awqos),
    .m_axi_awvalid      (axi.awvalid),
    .m_axi_awready      (axi.awready),
    .m_axi_wdata        (axi.wdata),
    .m_axi_wstrb        (axi.wstrb),
    .m_axi_wlast        (axi.wlast),
    .m_axi_wvalid       (axi.wvalid),
    .m_axi_wready       (axi.wready),
    .m_axi_bid          (axi.bid),
    .m_axi_bresp        (axi.bresp),
    .m_axi_bvalid       (axi.bvalid),
    .m_axi_bready       (axi.bready),
    .m_axi_arid         (axi.arid),
    .m_axi_araddr       (axi.araddr),
    .m_axi_arlen        (axi.arlen),
    .m_axi_arsize       (axi.arsize),
    .m_axi_arburst      (axi.arburst),
    .m_axi_arlock       (axi.arlock),
    .m_axi_arcache      (axi.arcache),
    .m_axi_arprot       (axi.arprot),
    .m_axi_arqos        (axi.arqos),
    .m_axi_arvalid      (axi.arvalid),
    .m_axi_arready      (axi.arready),
    .m_axi_rid          (axi.rid),
    .m_axi_rdata        (axi.rdata),
    .m_axi_rresp        (axi.rresp),
    .m_axi_rlast        (axi.rlast),
    .m_axi_rvalid       (axi.rvalid),
    .m_axi_rready       (axi.rready)
  );

  initial begin
    virtual fv_mem_ut_rd_if       rd_vif[UtNumRd];
    virtual fv_mem_ut_wr_if       wr_vif[UtNumWr];
    fv_mem_ut_pkg::fv_mem_ut_env  env;
    fv_mem_ut_pkg::fv_mem_ut_test test;
    string                        name;

    rd_vif[0] = rd_if0;
    rd_vif[1] = rd_if1;
    rd_vif[2] = rd_if2;
    rd_vif[3] = rd_if3;
    rd_vif[4] = rd_if4;
    rd_vif[5] = rd_if5;
    rd_vif[6] = rd_if6;
    wr_vif[0] = wr_if0;
    wr_vif[1] = wr_if1;
    wr_vif[2] = wr_if2;
    wr_vif[3] = wr_if3;
    wr_vif[4] = wr_if4;
    wr_vif[5] = wr_if5;
    if (!$value$plusargs("test_name=%s", name)) name = "fv_mem";
    env  = new(name, axi, sch, rst, rd_vif, wr_vif);
    test = new(env, name);
    test.run();
  end

endmodule

// AXI4 protocol checker on the memory port's master side
bind fv_mem_port fv_axi_protocol_chk #(
  .DATA_W    (AXI_DATA_W),
  .ADDR_W    (AXI_ADDR_W),
  .ID_W      (AXI_ID_W),
  .MAX_RD_OUT(MAX_RD_OUT),
  .MAX_WR_OUT(MAX_WR_OUT),
  .ALIGNED   (1'b1)
) u_axi_chk (
  .aclk   (axi_clk),
  .aresetn(axi_rst_n),
  .awid   (m_axi_awid),
  .awaddr (m_axi_awaddr),
  .awlen  (m_axi_awlen),
  .awsize (m_axi_awsize),
  .awburst(m_axi_awburst),
  .awlock (m_axi_awlock),
  .awcache(m_axi_awcache),
  .awprot (m_axi_awprot),
  .awqos  (m_axi_awqos),
  .awvalid(m_axi_awvalid),
  .awready(m_axi_awready),
  .wdata  (m_axi_wdata),
  .wstrb  (m_axi_wstrb),
  .wlast  (m_axi_wlast),
  .wvalid (m_axi_wvalid),
  .wready (m_axi_wready),
  .bid    (m_axi_bid),
  .bresp  (m_axi_bresp),
  .bvalid (m_axi_bvalid),
  .bready (m_axi_bready),
  .arid   (m_axi_arid),
  .araddr (m_axi_araddr),
  .arlen  (m_axi_arlen),
  .arsize (m_axi_arsize),
  .arburst(m_axi_arburst),
  .arlock (m_axi_arlock),
  .arcache(m_axi_arcache),
  .arprot (m_axi_arprot),
  .arqos  (m_axi_arqos),
  .arvalid(m_axi_arvalid),
  .arready(m_axi_arready),
  .rid    (m_axi_rid),
  .rdata  (m_axi_rdata),
  .rresp  (m_axi_rresp),
  .rlast  (m_axi_rlast),
  .rvalid (m_axi_rvalid),
  .rready (m_axi_rready)
);
