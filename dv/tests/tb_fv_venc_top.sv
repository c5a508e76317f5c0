// tb_fv_venc_top: harness of the top-level register and descriptor tests around one shipped
// configuration, selected by the runner's define: FV_CFG_MULTICAM (fv_venc_multicam) or
// FV_CFG_SENSOR (fv_venc_sensor). The DUT's AXI4 master port is connected to an fv_axi_if
// (served by the AXI4 memory agent of the test), its APB4 slave port to an fv_apb_if (driven by
// the APB4 agent); the protocol checkers are bound to fv_venc by dv/assert/top/fv_venc_bind.sv.
// Clocks: core_clk 500 MHz (2.0 ns), axi_aclk 400 MHz (2.5 ns), PCLK 100 MHz (10.0 ns), each
// with a random phase; +fv_core_ps=, +fv_axi_ps= and +fv_pclk_ps= set other periods in ps (so
// that the clocks can run at unrelated frequencies). The resets and test_en come from the test.
// The test is chosen by +fv_test=<regs|desc|rst|test_en>; the test name is +test_name=<name>, by
// default fv_venc_regs_<config> or fv_venc_top_<test>_<config>. Built with
// FV_TB_ENC (file lists dv/tests/fv_venc_enc_<config>.f, which add the reference model and the
// environment package) it also runs the encoding tests: +fv_test=<ipp|src_nv12|src_i420|crop|
// slice_row|slice_group|slice_frame|pan|axi_random|ring_wrap_ep|ring_full|dbf_idc|qp|ipb|
// ipb_mix|dbf_pic|i16|perf|lat100|bus_error|abort|abort_recw|big_slice|stab_abort|
// stab_bus_error|ref_i|rc|regul|regwin|regul_low|axi_limits|soft_rst|rt_start|rt_start_p|
// grp_first|held_abort|rt_held_ring|rt_tag|rt_tag_s16|abort_late_b>.
// For perf, three probes report to the test (fv_venc_enc_perf_test): each MB's coarse-search
// entry (the src_ime_mb handshake inside fv_venc_pipe), nal's slice-done records (nal_sch_sdn,
// ABT = 0) and the APB-domain event records that set CH_INT_STATUS.SLICE_DONE (at the next PCLK
// edge, where irq follows them); a fourth hands sch's group-start events (sch_rfc_grp) to every
// encoding test (belt tops checked by the B-frame tests), a fifth the request handshakes and write
// responses of dbf's RECW client port (counted by fv_venc_enc_abort_recw_test), a sixth every
// change of sch_abort (doc/interfaces.rst, abort, status and frame done) with the core cycle
// (fv_venc_enc_stab_race_test times the abort's effect with it); a seventh hands every MB
// command taken by src (sch_src_mbc) to the real-time start tests (rt_start, rt_start_p,
// rt_held_ring), an eighth every row record of vlc to nal (vlc_nal_row: channel, MB row,
// RUN_LAST) to every encoding test (fv_venc_enc_held_abort_test times an abort's drain with it);
// a ninth hands the real-time start test with P and B frames the command processor's
// best-effort table writes, the sequencer's run starts, the issue of each group's last MB
// (RUN_LAST), st_wait_rt, the CH_DESC_HEAD copies and, every cycle, whether a group's last MB is
// held with d16_ok of its channel 0 and whether a best-effort P or B run is in the group wait of
// a later group with d16_ok 0 (fv_sch_seq states Q_EMIT and Q_GWAIT); a tenth samples the
// channel switch points (cg_switch) from the MB commands src takes; an eleventh hands the
// low-rate regulator test (regul_low), every core cycle, the channels with a request at the head
// of a memory-port client's request queue (the skid head of each read client, the write request
// head of each write client, requests that complete locally left out) and the channels whose
// regulator gate (reg_ok_rd or reg_ok_wr of fv_mem_core) is open; a twelfth hands the
// tag-reserve test (rt_tag) every MB command taken by src and every change of the
// frame-parameter table's valid entries of best-effort runs (sch_ftab_vld and CLS) with their
// channels; a thirteenth hands the test of late reconstruction-write responses after an abort
// (fv_venc_enc_abort_late_b_test), every core cycle, the request handshake, write response and
// mem's ready of dbf's RECW client port; a fourteenth hands the real-time start test with 16
// staging slots (rt_tag_s16) every MB command taken by src and the number of valid
// frame-parameter table entries of best-effort runs (CLS 0) at each change. They observe the
// design and drive nothing.
`timescale 1ns / 1ps

`ifdef FV_CFG_SENSOR
`define TB_FV_VENC_TOP_DUT fv_venc_sensor
`define TB_FV_VENC_TOP_CFG "sensor"
`else
`define TB_FV_VENC_TOP_DUT fv_venc_multicam
`define TB_FV_VENC_TOP_CFG "multicam"
`endif

module tb_fv_venc_top;

`ifdef FV_CFG_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_regs.vh"

  localparam int DataW = CFG_AXI_DATA_W;
  localparam int AddrW = CFG_AXI_ADDR_W;
  localparam int IdW = CFG_AXI_ID_W;
  localparam int ApbAddrW = FV_APB_ADDR_W;

  tb_fv_venc_top_if vif ();

  fv_axi_if #(
    .DATA_W(DataW),
    .ADDR_W(AddrW),
    .ID_W  (IdW)
  ) axi (
    .aclk   (vif.axi_aclk),
    .aresetn(vif.axi_aresetn)
  );

  fv_apb_if apb (
    .PCLK   (vif.PCLK),
    .PRESETn(vif.PRESETn)
  );

  // Clock half periods in ps, from the plusargs or the stated clocks
  int unsigned core_half_ps;
  int unsigned axi_half_ps;
  int unsigned pclk_half_ps;

  function automatic int unsigned half_period_ps(string plusarg, int unsigned stated_ps);
    int unsigned period_ps;
    if (!$value$plusargs(plusarg, period_ps)) period_ps = stated_ps;
    if (period_ps < 2) period_ps = 2;
    return period_ps / 2;
  endfunction

  // Clocks with random phase
  initial begin
    core_half_ps   = half_period_ps("fv_core_ps=%d", 2000);
    vif.core_clk   = 1'b0;
    vif.core_cycle = 0;
    #($urandom_range(0, 19) * 0.1ns);
    forever begin
      #(core_half_ps * 1ps) vif.core_clk = ~vif.core_clk;
      if (vif.core_clk) vif.core_cycle = vif.core_cycle + 1;
    end
  end

  initial begin
    axi_half_ps  = half_period_ps("fv_axi_ps=%d", 2500);
    vif.axi_aclk = 1'b0;
    #($urandom_range(0, 24) * 0.1ns);
    forever #(axi_half_ps * 1ps) vif.axi_aclk = ~vif.axi_aclk;
  end

  initial begin
    pclk_half_ps = half_period_ps("fv_pclk_ps=%d", 10000);
    vif.PCLK     = 1'b0;
    #($urandom_range(0, 99) * 0.1ns);
    forever #(pclk_half_ps * 1ps) vif.PCLK = ~vif.PCLK;
  end

  `TB_FV_VENC_TOP_DUT u_dut (
    .core_clk     (vif.core_clk),
    .core_rst_n   (vif.core_rst_n),
    .axi_aclk     (vif.axi_aclk),
    .axi_aresetn  (vif.axi_aresetn),
    .PCLK         (vif.PCLK),
    .PRESETn      (vif.PRESETn),
    .test_en      (vif.test_en),
    .irq          (vif.irq),
    .m_axi_awid   (axi.awid),
    .m_axi_awaddr (axi.awaddr),
    .m_axi_awlen  (axi.awlen),
    .m_axi_awsize (axi.awsize),
    .m_axi_awburst(axi.awburst),
    .m_axi_awlock (axi.awlock),
    .m_axi_awcache(axi.awcache),
    .m_axi_awprot (axi.awprot),
    .m_axi_awqos  (axi.awqos),
    .m_axi_awvalid(axi.awvalid),
    .m_axi_awready(axi.awready),
    .m_axi_wdata  (axi.wdata),
    .m_axi_wstrb  (axi.wstrb),
    .m_axi_wlast  (axi.wlast),
    .m_axi_wvalid (axi.wvalid),
    .m_axi_wready (axi.wready),
    .m_axi_bid    (axi.bid),
    .m_axi_bresp  (axi.bresp),
    .m_axi_bvalid (axi.bvalid),
    .m_axi_bready (axi.bready),
    .m_axi_arid   (axi.arid),
    .m_axi_araddr (axi.araddr),
    .m_axi_arlen  (axi.arlen),
    .m_axi_arsize (axi.arsize),
    .m_axi_arburst(axi.arburst),
    .m_axi_arlock (axi.arlock),
    .m_axi_arcache(axi.arcache),
    .m_axi_arprot (axi.arprot),
    .m_axi_arqos  (axi.arqos),
    .m_axi_arvalid(axi.arvalid),
    .m_axi_arready(axi.arready),
    .m_axi_rid    (axi.rid),
    .m_axi_rdata  (axi.rdata),
    .m_axi_rresp  (axi.rresp),
    .m_axi_rlast  (axi.rlast),
    .m_axi_rvalid (axi.rvalid),
    .m_axi_rready (axi.rready),
    .PSEL         (apb.PSEL),
    .PENABLE      (apb.PENABLE),
    .PWRITE       (apb.PWRITE),
    .PADDR        (apb.PADDR[ApbAddrW-1:0]),
    .PWDATA       (apb.PWDATA),
    .PSTRB        (apb.PSTRB),
    .PPROT        (apb.PPROT),
    .PRDATA       (apb.PRDATA),
    .PREADY       (apb.PREADY),
    .PSLVERR      (apb.PSLVERR)
  );

  // Every output of the DUT reduced to one known flag. Verilator simulates two states, so the
  // flag is always 1 there (the random initial state stands in for X); it can fail only in a
  // four-state simulator.
  assign vif.out_known = !$isunknown(
    {
      vif.irq,
      axi.awid,
      axi.awaddr,
      axi.awlen,
      axi.awsize,
      axi.awburst,
      axi.awlock,
      axi.awcache,
      axi.awprot,
      axi.awqos,
      axi.awvalid,
      axi.wdata,
      axi.wstrb,
      axi.wlast,
      axi.wvalid,
      axi.bready,
      axi.arid,
      axi.araddr,
      axi.arlen,
      axi.arsize,
      axi.arburst,
      axi.arlock,
      axi.arcache,
      axi.arprot,
      axi.arqos,
      axi.arvalid,
      axi.rready,
      apb.PRDATA,
      apb.PREADY,
      apb.PSLVERR
    }
  );

  // Reset-net probes of the test-mode test (fv_venc_top_test_en_test)
  assign vif.rst_nets = {
    u_dut.u_venc.top_apb_rst_n,
    u_dut.u_venc.top_axi_rst_n,
    u_dut.u_venc.top_unit_rst_n,
    u_dut.u_venc.top_core_rst_n
  };
  assign vif.srst_req = u_dut.u_venc.sch_srst_req;

`ifdef FV_TB_ENC
  // Performance test probes (fv_venc_enc_perf_test); perf_test is null in the other tests.
  fv_venc_enc_perf_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) perf_test;
  wire probe_ime_take;
  wire [FV_SUBMB_W-1:0] probe_ime_data;
  wire probe_sdn_take;
  wire [FV_SDN_W-1:0] probe_sdn_data;
  wire probe_ev_take;
  wire [FV_CH_W+6:0] probe_ev_data;
  bit probe_irq_pend;
  int probe_irq_ch;
  // Encoding test in progress (null before it starts): sch's group-start events go to it
  fv_venc_enc_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) enc_cur;
  wire probe_grp_take;
  wire [FV_GRP_W-1:0] probe_grp_data;
  wire [FV_TAG_N-1:0] probe_abort;
  bit [FV_TAG_N-1:0] probe_abort_seen;
  fv_venc_enc_rt_start_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) rt_start_test;
  wire probe_mbc_take;
  wire [FV_MBH_W-1:0] probe_mbc_data;
  fv_venc_enc_rt_held_ring_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) rt_held_test;

  assign probe_ime_take = u_dut.u_venc.u_pipe.src_ime_mb_valid &&
      u_dut.u_venc.u_pipe.src_ime_mb_ready;
  assign probe_ime_data = u_dut.u_venc.u_pipe.src_ime_mb_data;
  assign probe_sdn_take = u_dut.u_venc.nal_sch_sdn_valid && u_dut.u_venc.nal_sch_sdn_ready;
  assign probe_sdn_data = u_dut.u_venc.nal_sch_sdn_data;
  assign probe_ev_take = u_dut.u_venc.u_sch_regs.ev_dst_valid &&
      u_dut.u_venc.u_sch_regs.ev_dst_ready;
  assign probe_ev_data = u_dut.u_venc.u_sch_regs.ev_dst_data;
  assign probe_grp_take = u_dut.u_venc.sch_rfc_grp_valid && u_dut.u_venc.sch_rfc_grp_ready;
  assign probe_grp_data = u_dut.u_venc.sch_rfc_grp_data;
  wire probe_recw_req;
  wire probe_recw_rsp;
  assign probe_recw_req = u_dut.u_venc.u_pipe.recw_mem_aw_valid &&
      u_dut.u_venc.u_pipe.recw_mem_aw_ready;
  assign probe_recw_rsp = u_dut.u_venc.u_pipe.mem_recw_b_valid;

  always @(posedge vif.core_clk) begin
    if (enc_cur != null && (probe_recw_req || probe_recw_rsp))
      enc_cur.recw_event(probe_recw_req, probe_recw_rsp);
  end

  // dbf's RECW client port every core cycle for the late write-response abort test
  fv_venc_enc_abort_late_b_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) late_b_test;
  wire probe_recw_ready;
  assign probe_recw_ready = u_dut.u_venc.u_pipe.recw_mem_aw_ready;

  always @(posedge vif.core_clk) begin
    if (late_b_test != null)
      late_b_test.recw_cycle(probe_recw_req, probe_recw_rsp, probe_recw_ready);
  end

  assign probe_abort = u_dut.u_venc.sch_abort;

  always @(posedge vif.core_clk) begin
    if (enc_cur != null && probe_abort != probe_abort_seen)
      enc_cur.abort_event(int'(probe_abort), vif.core_cycle);
    probe_abort_seen <= probe_abort;
  end

  assign probe_mbc_take = u_dut.u_venc.sch_src_mbc_valid && u_dut.u_venc.sch_src_mbc_ready;
  assign probe_mbc_data = u_dut.u_venc.sch_src_mbc_data;

  wire                 probe_row_take;
  wire [FV_ROWR_W-1:0] probe_row_data;
  assign probe_row_take = u_dut.u_venc.u_pipe.vlc_nal_row_valid &&
      u_dut.u_venc.u_pipe.vlc_nal_row_ready;
  assign probe_row_data = u_dut.u_venc.u_pipe.vlc_nal_row_data;

  always @(posedge vif.core_clk) begin
    if (enc_cur != null && probe_row_take)
      enc_cur.row_event(int'(probe_row_data[FV_ROWR_CH_LSB+:FV_ROWR_CH_W]),
                        int'(probe_row_data[FV_ROWR_MBY_LSB+:FV_ROWR_MBY_W]),
                        probe_row_data[FV_ROWR_FLG_LSB+FV_RWF_RUN_LAST], vif.core_cycle);
  end

  // MB commands taken by src (the dispatch of an MB) for the real-time start test
  always @(posedge vif.core_clk) begin
    if (rt_start_test != null && probe_mbc_take)
      rt_start_test.mb_dispatch(int'(probe_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W]),
                                probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_FIRST],
                                probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_GRP_FIRST],
                                probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_GRP_LAST], vif.core_cycle);
  end

  // Channel switch points for the coverage of every encoding test (cg_switch): a run that ends
  // before its frame does (RUN_LAST without FRM_LAST: a group boundary, and a full ring when the
  // channel's CH_STATUS.RING_STALL is 1 then), and a run that resumes a frame (RUN_FIRST without
  // FRM_FIRST), both seen as src takes the MB.
  wire [CFG_NUM_CH-1:0] probe_ring_stall;
  assign probe_ring_stall = u_dut.u_venc.sch_stat_ring_stall;
  always @(posedge vif.core_clk) begin
    if (enc_cur != null && probe_mbc_take) begin
      if (probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_RUN_LAST] &&
          !probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_LAST]) begin
        enc_cur.cov.sample_switch(fv_env_pkg::FV_ENV_SW_GROUP);
        if (probe_ring_stall[probe_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W]])
          enc_cur.cov.sample_switch(fv_env_pkg::FV_ENV_SW_RING_FULL);
      end
      if (probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_RUN_FIRST] &&
          !probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_FIRST])
        enc_cur.cov.sample_switch(fv_env_pkg::FV_ENV_SW_RESUME);
    end
  end

  // Command processor and sequencer probes of the real-time start test with P and B frames
  fv_venc_enc_rt_start_p_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) rt_p_test;
  localparam logic [3:0] ProbeSeqGwait = 4'd1;  // fv_sch_seq state Q_GWAIT
  localparam logic [3:0] ProbeSeqEmit = 4'd5;  // fv_sch_seq state Q_EMIT
  wire                      probe_seq_hold;
  wire                      probe_seq_gwait;
  wire                      probe_seq_glast;
  wire                      probe_seq_run_last;
  wire                      probe_seq_wait_rt;
  wire                      probe_seq_run;
  wire  [     FV_FTB_W-1:0] probe_seq_run_ent;
  wire                      probe_commit;
  wire  [     FV_FTB_W-1:0] probe_commit_ent;
  wire  [CFG_NUM_CH*16-1:0] probe_head;
  logic [CFG_NUM_CH*16-1:0] probe_head_seen;

  assign probe_seq_hold = (u_dut.u_venc.u_sch_cmd.u_seq.sq_q == ProbeSeqEmit) &&
      u_dut.u_venc.u_sch_cmd.u_seq.w_in && u_dut.u_venc.u_sch_cmd.u_seq.f_glast &&
      !u_dut.u_venc.u_sch_cmd.u_seq.w_emit &&
      (u_dut.u_venc.u_sch_cmd.u_seq.cls_q == FV_CLS_BE) &&
      (u_dut.u_venc.u_sch_cmd.u_seq.ft_q != FV_FTYPE_I) &&
      !u_dut.u_venc.u_sch_cmd.u_seq.lastg_q &&
      !u_dut.u_venc.u_sch_cmd.u_seq.d16_ok[u_dut.u_venc.u_sch_cmd.u_seq.ch_q];
  assign probe_seq_gwait = (u_dut.u_venc.u_sch_cmd.u_seq.sq_q == ProbeSeqGwait) &&
      (u_dut.u_venc.u_sch_cmd.u_seq.cls_q == FV_CLS_BE) &&
      (u_dut.u_venc.u_sch_cmd.u_seq.ft_q != FV_FTYPE_I) &&
      (u_dut.u_venc.u_sch_cmd.u_seq.gy0_q != 0) &&
      !u_dut.u_venc.u_sch_cmd.u_seq.d16_ok[u_dut.u_venc.u_sch_cmd.u_seq.ch_q];
  assign probe_seq_glast = u_dut.u_venc.u_sch_cmd.u_seq.w_emit &&
      u_dut.u_venc.u_sch_cmd.u_seq.f_glast;
  assign probe_seq_run_last = u_dut.u_venc.u_sch_cmd.u_seq.w_flg[FV_MBF_RUN_LAST];
  assign probe_seq_wait_rt = u_dut.u_venc.u_sch_cmd.u_seq.st_wait_rt;
  assign probe_seq_run = u_dut.u_venc.u_sch_cmd.u_seq.st_run_valid;
  assign probe_seq_run_ent = u_dut.u_venc.u_sch_cmd.u_seq.st_run_ent;
  assign probe_commit = u_dut.u_venc.u_sch_cmd.ft_wr_en;
  assign probe_commit_ent = u_dut.u_venc.u_sch_cmd.ft_wr_data;
  assign probe_head = u_dut.u_venc.u_sch_cmd.sch_reg_desc_head;

  always @(posedge vif.core_clk) begin
    if (rt_p_test != null) begin
      if (probe_commit)
        rt_p_test.seq_commit(int'(probe_commit_ent[FV_FTB_CH_LSB+:FV_FTB_CH_W]),
                             probe_commit_ent[FV_FTB_CLS_LSB+:FV_FTB_CLS_W] == FV_CLS_BE,
                             vif.core_cycle);
      if (probe_seq_run)
        rt_p_test.seq_run(int'(u_dut.u_venc.u_sch_cmd.u_seq.st_run_ch),
                          int'(probe_seq_run_ent[FV_FTB_FT_LSB+:FV_FTB_FT_W]),
                          probe_seq_run_ent[FV_FTB_CLS_LSB+:FV_FTB_CLS_W] == FV_CLS_BE,
                          u_dut.u_venc.u_sch_cmd.u_seq.st_run_resume);
      if (probe_head != probe_head_seen)
        rt_p_test.head_change(256'(probe_head ^ probe_head_seen), 256'(probe_head), vif.core_cycle);
      rt_p_test.seq_cycle(probe_seq_hold, probe_seq_gwait, probe_seq_wait_rt, probe_seq_glast,
                          probe_seq_run_last, vif.core_cycle);
    end
    probe_head_seen <= probe_head;
  end

  always @(posedge vif.core_clk) begin
    if (rt_held_test != null && probe_mbc_take)
      rt_held_test.mb_dispatch(int'(probe_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W]),
                               int'(probe_mbc_data[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]),
                               probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_FIRST],
                               int'(probe_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]), vif.core_cycle);
  end

  // Request heads and regulator gates of the memory port per channel (regul_low)
  fv_venc_enc_regul_low_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) regul_low_test;
  logic [CFG_NUM_CH-1:0] probe_req_wait;
  wire [CFG_NUM_CH-1:0] probe_reg_ok;
  assign probe_reg_ok = u_dut.u_venc.u_mem_port.u_core.reg_ok_rd |
      u_dut.u_venc.u_mem_port.u_core.reg_ok_wr;

  // A read client's skid head: the request it offers the read arbiter when allowed
  `define TB_FV_VENC_TOP_RD_HEAD(CLI) \
    if (u_dut.u_venc.u_mem_port.u_core.g_cli[CLI].g_rd.u_rd_cli.hd_valid && \
        !u_dut.u_venc.u_mem_port.u_core.g_cli[CLI].g_rd.u_rd_cli.hd_drop) \
      probe_req_wait[u_dut.u_venc.u_mem_port.u_core.g_cli[CLI].g_rd.u_rd_cli.hd_ch] = 1'b1;

  always_comb begin
    probe_req_wait = '0;
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_DESC)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_SRC)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_FILL)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_CFETCH)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_COLR)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_DBSV)
    `TB_FV_VENC_TOP_RD_HEAD(FV_CLI_STGR)
    for (int k = 0; k < FV_NUM_CLI; k++) begin
      if (u_dut.u_venc.u_mem_port.u_core.wh_valid[k] && !u_dut.u_venc.u_mem_port.u_core.wh_drop[k])
        probe_req_wait[u_dut.u_venc.u_mem_port.u_core.wh_ch[k*FV_CH_W+:FV_CH_W]] = 1'b1;
    end
  end
  `undef TB_FV_VENC_TOP_RD_HEAD

  always @(posedge vif.core_clk) begin
    if (regul_low_test != null)
      regul_low_test.port_cycle(64'(probe_req_wait), 64'(probe_reg_ok), vif.core_cycle);
  end

  // MB commands and the frame-parameter table's best-effort entries for the tag-reserve test
  fv_venc_enc_rt_tag_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) rt_tag_test;
  logic [FV_TAG_N-1:0] probe_tag_be;
  logic [FV_TAG_N-1:0] probe_tag_be_seen;
  logic [(FV_TAG_N*8)-1:0] probe_tag_ch;

  always_comb begin
    for (int t = 0; t < FV_TAG_N; t++) begin
      probe_tag_be[t] = u_dut.u_venc.sch_ftab_vld[t] &&
          (u_dut.u_venc.sch_ftab[t*FV_FTB_W+FV_FTB_CLS_LSB+:FV_FTB_CLS_W] == FV_CLS_BE);
      probe_tag_ch[t*8+:8] = 8'(u_dut.u_venc.sch_ftab[t*FV_FTB_W+FV_FTB_CH_LSB+:FV_FTB_CH_W]);
    end
  end

  always @(posedge vif.core_clk) begin
    if (rt_tag_test != null) begin
      if (probe_mbc_take)
        rt_tag_test.mb_dispatch(int'(probe_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W]),
                                int'(probe_mbc_data[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]),
                                probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_FIRST],
                                int'(probe_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]), vif.core_cycle);
      if (probe_tag_be != probe_tag_be_seen)
        rt_tag_test.tag_change(int'(probe_tag_be), longint'(probe_tag_ch), vif.core_cycle);
    end
    probe_tag_be_seen <= probe_tag_be;
  end

  // MB commands taken by src and best-effort table entries valid, for the real-time start test
  // with 16 staging slots
  fv_venc_enc_rt_tag_s16_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) rt_tag_s16_test;
  int probe_be_tags;
  int probe_be_tags_seen;

  always @(posedge vif.core_clk) begin
    if (rt_tag_s16_test != null) begin
      if (probe_mbc_take)
        rt_tag_s16_test.mb_dispatch(int'(probe_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W]),
                                    int'(probe_mbc_data[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]),
                                    probe_mbc_data[FV_MBH_FLG_LSB+FV_MBF_FRM_FIRST],
                                    int'(probe_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]),
                                    vif.core_cycle);
      probe_be_tags = 0;
      for (int t = 0; t < FV_TAG_N; t++)
      if (u_dut.u_venc.sch_ftab_vld[t] &&
          u_dut.u_venc.sch_ftab[t*FV_FTB_W+FV_FTB_CLS_LSB+:FV_FTB_CLS_W] == FV_CLS_BE)
        probe_be_tags++;
      if (probe_be_tags != probe_be_tags_seen)
        rt_tag_s16_test.be_tags(probe_be_tags, vif.core_cycle);
      probe_be_tags_seen = probe_be_tags;
    end
  end

  always @(posedge vif.core_clk) begin
    if (enc_cur != null && probe_grp_take)
      enc_cur.grp_event(
        int'(probe_grp_data[FV_GRP_CH_LSB+:FV_GRP_CH_W]), probe_grp_data[FV_GRP_FRMF_LSB],
        int'(probe_grp_data[FV_GRP_FT_LSB+:FV_GRP_FT_W]),
        int'(probe_grp_data[FV_GRP_GY0_LSB+:FV_GRP_GY0_W]),
        int'(probe_grp_data[FV_GRP_ROWS_LSB+:FV_GRP_ROWS_W]), probe_grp_data[FV_GRP_RIT_LSB],
        int'(probe_grp_data[FV_GRP_RROW_LSB+:FV_GRP_RROW_W]), int'($signed(
        probe_grp_data[FV_GRP_BTOP_LSB+:FV_GRP_BTOP_W])), int'($signed(
        probe_grp_data[FV_GRP_BTOP_LSB+FV_GRP_BTOP_W+:FV_GRP_BTOP_W])));
  end

  always @(posedge vif.core_clk) begin
    if (perf_test != null && probe_ime_take)
      perf_test.ime_entry(int'(probe_ime_data[FV_SUBMB_MBH_LSB+FV_MBH_CH_LSB+:FV_MBH_CH_W]),
                          int'(probe_ime_data[FV_SUBMB_MBH_LSB+FV_MBH_POS_LSB+:FV_MBH_POS_W]),
                          int'(probe_ime_data[FV_SUBMB_MBH_LSB+FV_MBH_MBY_LSB+:FV_MBH_MBY_W]),
                          vif.core_cycle);
    if (perf_test != null && probe_sdn_take && !probe_sdn_data[FV_SDN_ABT_LSB])
      perf_test.slice_done(int'(probe_sdn_data[FV_SDN_CH_LSB+:FV_SDN_CH_W]), vif.core_cycle);
  end

  // Event record {soft-reset done, channel, causes}: the status bit is set at the edge that
  // takes it, irq at the next edge.
  always @(posedge vif.PCLK) begin
    if (perf_test != null && probe_irq_pend) perf_test.slice_irq(probe_irq_ch, vif.core_cycle);
    probe_irq_pend = probe_ev_take && !probe_ev_data[FV_CH_W+6] && probe_ev_data[0];
    probe_irq_ch   = int'(probe_ev_data[6+:FV_CH_W]);
  end

  // Encoding tests (fv_venc_enc_*): found = 0 when which names none of them.
  task automatic run_enc_test(string which, string name, fv_venc_top_cfg cfg, output bit found);
    fv_venc_enc_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)           enc_test;
    fv_venc_enc_ipp_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       ipp_test;
    fv_venc_enc_src_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       src_test;
    fv_venc_enc_crop_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)      crop_test;
    fv_venc_enc_slice_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     slice_test;
    fv_venc_enc_pan_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       pan_test;
    fv_venc_enc_lat_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       lat_test;
    fv_venc_enc_axi_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       axi_test;
    fv_venc_enc_wrap_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)      wrap_test;
    fv_venc_enc_ring_full_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) full_test;
    fv_venc_enc_dbf_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       dbf_test;
    fv_venc_enc_qp_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)        qp_test;
    fv_venc_enc_ipb_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       ipb_test;
    fv_venc_enc_dbf_pic_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)   dbf_pic_test;
    fv_venc_enc_i16_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)       i16_test;
    fv_venc_enc_bus_error_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) bus_error_test;
    fv_venc_enc_abort_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     abort_test;
    fv_venc_enc_big_slice_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) big_test;
    fv_venc_enc_stab_race_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) stab_test;
    fv_venc_enc_ref_i_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     ref_i_test;
    fv_venc_enc_rc_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)        rc_test;
    fv_venc_enc_regul_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     regul_test;
    fv_venc_enc_regwin_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)    regwin_test;
    fv_venc_enc_soft_rst_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)  soft_rst_test;
    fv_venc_enc_grp_first_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) grp_first_test;
    found = 1'b1;
    case (which)
      "ipp": begin
        ipp_test = new(vif, axi, apb, cfg, name);
        enc_test = ipp_test;
      end
      "src_nv12", "src_i420": begin
        src_test = new(vif, axi, apb, cfg, name, which == "src_nv12");
        enc_test = src_test;
      end
      "crop": begin
        crop_test = new(vif, axi, apb, cfg, name);
        enc_test  = crop_test;
      end
      "slice_row": begin
        slice_test = new(vif, axi, apb, cfg, name, 0);
        enc_test   = slice_test;
      end
      "slice_group": begin
        slice_test = new(vif, axi, apb, cfg, name, 1);
        enc_test   = slice_test;
      end
      "slice_frame": begin
        slice_test = new(vif, axi, apb, cfg, name, 2);
        enc_test   = slice_test;
      end
      "pan": begin
        pan_test = new(vif, axi, apb, cfg, name);
        enc_test = pan_test;
      end
      "lat100": begin
        lat_test = new(vif, axi, apb, cfg, name);
        enc_test = lat_test;
      end
      "axi_random": begin
        axi_test = new(vif, axi, apb, cfg, name);
        enc_test = axi_test;
      end
      "ring_wrap_ep": begin
        wrap_test = new(vif, axi, apb, cfg, name);
        enc_test  = wrap_test;
      end
      "ring_full": begin
        full_test = new(vif, axi, apb, cfg, name);
        enc_test  = full_test;
      end
      "dbf_idc": begin
        dbf_test = new(vif, axi, apb, cfg, name);
        enc_test = dbf_test;
      end
      "qp": begin
        qp_test  = new(vif, axi, apb, cfg, name);
        enc_test = qp_test;
      end
      "ipb", "ipb_mix": begin
        ipb_test = new(vif, axi, apb, cfg, name, which == "ipb_mix");
        enc_test = ipb_test;
      end
      "dbf_pic": begin
        dbf_pic_test = new(vif, axi, apb, cfg, name);
        enc_test     = dbf_pic_test;
      end
      "i16": begin
        i16_test = new(vif, axi, apb, cfg, name);
        enc_test = i16_test;
      end
      "perf": begin
        perf_test = new(vif, axi, apb, cfg, name);
        enc_test  = perf_test;
      end
      "bus_error": begin
        bus_error_test = new(vif, axi, apb, cfg, name);
        enc_test       = bus_error_test;
      end
      "abort": begin
        abort_test = new(vif, axi, apb, cfg, name);
        enc_test   = abort_test;
      end
      "abort_recw": begin
        fv_venc_enc_abort_recw_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) recw_test;
        recw_test = new(vif, axi, apb, cfg, name);
        enc_test  = recw_test;
      end
      "abort_late_b": begin
        late_b_test = new(vif, axi, apb, cfg, name);
        enc_test    = late_b_test;
      end
      "big_slice": begin
        big_test = new(vif, axi, apb, cfg, name);
        enc_test = big_test;
      end
      "stab_abort", "stab_bus_error": begin
        stab_test = new(vif, axi, apb, cfg, name, which == "stab_bus_error");
        enc_test  = stab_test;
      end
      "ref_i": begin
        ref_i_test = new(vif, axi, apb, cfg, name);
        enc_test   = ref_i_test;
      end
      "rc": begin
        rc_test  = new(vif, axi, apb, cfg, name);
        enc_test = rc_test;
      end
      "regul", "axi_limits": begin
        regul_test = new(vif, axi, apb, cfg, name, which == "axi_limits");
        enc_test   = regul_test;
      end
      "regwin": begin
        regwin_test = new(vif, axi, apb, cfg, name);
        enc_test    = regwin_test;
      end
      "regul_low": begin
        regul_low_test = new(vif, axi, apb, cfg, name);
        enc_test       = regul_low_test;
      end
      "soft_rst": begin
        soft_rst_test = new(vif, axi, apb, cfg, name);
        enc_test      = soft_rst_test;
      end
      "rt_start": begin
        rt_start_test = new(vif, axi, apb, cfg, name);
        enc_test      = rt_start_test;
      end
      "rt_start_p": begin
        rt_p_test     = new(vif, axi, apb, cfg, name);
        rt_start_test = rt_p_test;
        enc_test      = rt_p_test;
      end
      "grp_first": begin
        grp_first_test = new(vif, axi, apb, cfg, name);
        enc_test       = grp_first_test;
      end
      "held_abort": begin
        fv_venc_enc_held_abort_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) held_test;
        held_test = new(vif, axi, apb, cfg, name);
        enc_test  = held_test;
      end
      "rt_held_ring": begin
        rt_held_test = new(vif, axi, apb, cfg, name);
        enc_test     = rt_held_test;
      end
      "rt_tag": begin
        rt_tag_test = new(vif, axi, apb, cfg, name);
        enc_test    = rt_tag_test;
      end
      "rt_tag_s16": begin
        rt_tag_s16_test = new(vif, axi, apb, cfg, name);
        enc_test        = rt_tag_s16_test;
      end
      default: found = 1'b0;
    endcase
    if (found) begin
      enc_cur = enc_test;
      enc_test.run();
    end
  endtask
`endif

  initial begin
    fv_venc_top_cfg                                                               cfg;
    fv_venc_regs_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)        regs_test;
    fv_venc_top_desc_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)    desc_test;
    fv_venc_top_rst_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     rst_test;
    fv_venc_top_test_en_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) test_en_test;
    string                                                                        which;
    string                                                                        name;
    cfg = new();
    if (!$value$plusargs("fv_test=%s", which)) which = "regs";
    if (!$value$plusargs("test_name=%s", name))
      name = {(which == "regs") ? "fv_venc_" : "fv_venc_top_", which, "_", `TB_FV_VENC_TOP_CFG};
    $display("%s: clock periods core %0d ps, AXI %0d ps, PCLK %0d ps", name, 2 * half_period_ps(
             "fv_core_ps=%d", 2000), 2 * half_period_ps("fv_axi_ps=%d", 2500), 2 * half_period_ps(
             "fv_pclk_ps=%d", 10000));
    if (which == "regs") begin
      regs_test = new(vif, axi, apb, cfg, name);
      regs_test.run();
    end else if (which == "desc") begin
      desc_test = new(vif, axi, apb, cfg, name);
      desc_test.run();
    end else if (which == "rst") begin
      rst_test = new(vif, axi, apb, cfg, name);
      rst_test.run();
    end else if (which == "test_en") begin
      test_en_test = new(vif, axi, apb, cfg, name);
      test_en_test.run();
    end else begin
      bit found;
      found = 1'b0;
`ifdef FV_TB_ENC
      run_enc_test(which, name, cfg, found);
`endif
      if (!found) begin
        $display("TEST FAILED %s: unknown +fv_test=%s", name, which);
        $finish;
      end
    end
  end

endmodule
