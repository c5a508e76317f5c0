// fv_sch_regs_copy_tb: unit test of fv_sch_regs_copy, the core-domain register copies, at the
// sensor-node parameters (doc/sched_regs.rst: applying a write in the core). Random applied
// writes (global and channel blocks, every copied register, unmapped offsets, ABORT and
// ERR_INFO.VALID set or clear, SOFT_RST written and held) and idle cycles; every output of
// every channel is compared each cycle with fv_sch_regs_copy_model, whose values come from the
// register map: byte addresses from their LO and HI registers, sizes in bytes, fields, side
// effects and write pulses. A reset under traffic repeats the reset-value check. The test
// fails unless every copied register was written and every pulse seen; a cycle watchdog ends
// it.
module fv_sch_regs_copy_tb;
  import fv_ut_pkg::*;
  import fv_regs_pkg::*;

  `include "fv_cfg_sensor.vh"
  `include "fv_sch_regs_copy_model.svh"

  localparam int NumCh = CFG_NUM_CH;
  localparam int ChW = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int AddrW = CFG_AXI_ADDR_W;
  localparam int Cycles = 40000;
  localparam int Watchdog = Cycles + 1000;

  logic                   clk;
  logic                   rst_n;
  logic                   wr_valid;
  logic                   wr_glb;
  logic [        ChW-1:0] wr_ch;
  logic [            5:0] wr_ofs;
  logic [           31:0] wr_data;
  logic                   soft_rst;
  logic                   en;
  logic                   fme_en;
  logic [           15:0] tdiv;
  logic                   tdiv_wr;
  logic [      NumCh-1:0] ch_en;
  logic [      NumCh-1:0] abort;
  logic [      NumCh-1:0] class_rt;
  logic [      NumCh-1:0] late_skip;
  logic [    NumCh*8-1:0] quantum;
  logic [    NumCh*4-1:0] qos;
  logic [NumCh*AddrW-1:0] desc_base;
  logic [   NumCh*16-1:0] desc_size;
  logic [      NumCh-1:0] desc_size_wr;
  logic [   NumCh*16-1:0] desc_head;
  logic [NumCh*AddrW-1:0] stg_base;
  logic [   NumCh*20-1:0] stg_size;
  logic [    NumCh*5-1:0] stg_cnt;
  logic [NumCh*AddrW-1:0] save_base;
  logic [NumCh*AddrW-1:0] bs_base;
  logic [   NumCh*28-1:0] bs_size;
  logic [      NumCh-1:0] bs_size_wr;
  logic [   NumCh*28-1:0] bs_rd_ptr;
  logic [    NumCh*8-1:0] level;
  logic [    NumCh*5-1:0] cqpo;
  logic [    NumCh*2-1:0] slice_h;
  logic [   NumCh*16-1:0] rate;
  logic [   NumCh*24-1:0] depth;
  logic [      NumCh-1:0] depth_wr;
  logic [    NumCh*2-1:0] rcm;
  logic [    NumCh*6-1:0] qp_i;
  logic [    NumCh*6-1:0] qp_p;
  logic [    NumCh*6-1:0] qp_b;
  logic [    NumCh*6-1:0] qp_min;
  logic [    NumCh*6-1:0] qp_max;
  logic [    NumCh*4-1:0] dqp_row;
  logic [   NumCh*24-1:0] tgt_i;
  logic [   NumCh*24-1:0] tgt_p;
  logic [   NumCh*24-1:0] tgt_b;
  logic [   NumCh*24-1:0] gain;
  logic [      NumCh-1:0] err_clr;

  fv_sch_regs_copy #(
    .NUM_CH(NumCh),
    .CH_W  (ChW),
    .ADDR_W(AddrW),
    .FME_EN(CFG_FME_EN)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_valid            (wr_valid),
    .wr_glb              (wr_glb),
    .wr_ch               (wr_ch),
    .wr_ofs              (wr_ofs),
    .wr_data             (wr_data),
    .soft_rst            (soft_rst),
    .sch_reg_en          (en),
    .sch_reg_fme_en      (fme_en),
    .sch_reg_tdiv        (tdiv),
    .sch_reg_tdiv_wr     (tdiv_wr),
    .sch_reg_ch_en       (ch_en),
    .sch_reg_abort       (abort),
    .sch_reg_class       (class_rt),
    .sch_reg_late_skip   (late_skip),
    .sch_reg_quantum     (quantum),
    .sch_reg_qos         (qos),
    .sch_reg_desc_base   (desc_base),
    .sch_reg_desc_size   (desc_size),
    .sch_reg_desc_size_wr(desc_size_wr),
    .sch_reg_desc_head   (desc_head),
    .sch_reg_stg_base    (stg_base),
    .sch_reg_stg_size    (stg_size),
    .sch_reg_stg_cnt     (stg_cnt),
    .sch_reg_save_base   (save_base),
    .sch_reg_bs_base     (bs_base),
    .sch_reg_bs_size     (bs_size),
    .sch_reg_bs_size_wr  (bs_size_wr),
    .sch_reg_bs_rd_ptr   (bs_rd_ptr),
    .sch_reg_level       (level),
    .sch_reg_cqpo        (cqpo),
    .sch_reg_slice_h     (slice_h),
    .sch_reg_rate        (rate),
    .sch_reg_depth       (depth),
    .sch_reg_depth_wr    (depth_wr),
    .sch_reg_rcm         (rcm),
    .sch_reg_rc_qp_i     (qp_i),
    .sch_reg_rc_qp_p     (qp_p),
    .sch_reg_rc_qp_b     (qp_b),
    .sch_reg_rc_qp_min   (qp_min),
    .sch_reg_rc_qp_max   (qp_max),
    .sch_reg_rc_dqp_row  (dqp_row),
    .sch_reg_rc_tgt_i    (tgt_i),
    .sch_reg_rc_tgt_p    (tgt_p),
    .sch_reg_rc_tgt_b    (tgt_b),
    .sch_reg_rc_gain     (gain),
    .sch_reg_err_clr     (err_clr)
  );

  fv_sch_regs_copy_model #(NumCh) model = new();

  // Offsets written: every register the core copies, the two write-only actions, and offsets
  // that the copies ignore (status and pointer registers, an unmapped word)
  bit [15:0] ch_ofs[$] = '{
    FV_CH_CTRL_OFS,
    FV_CH_ABORT_OFS,
    FV_CH_CLASS_OFS,
    FV_CH_DL_POLICY_OFS,
    FV_CH_WRR_WEIGHT_OFS,
    FV_CH_QOS_OFS,
    FV_CH_DESC_BASE_LO_OFS,
    FV_CH_DESC_BASE_HI_OFS,
    FV_CH_DESC_SIZE_OFS,
    FV_CH_DESC_HEAD_OFS,
    FV_CH_STG_BASE_LO_OFS,
    FV_CH_STG_BASE_HI_OFS,
    FV_CH_STG_SLOT_SIZE_OFS,
    FV_CH_STG_SLOT_CNT_OFS,
    FV_CH_SAVE_BASE_LO_OFS,
    FV_CH_SAVE_BASE_HI_OFS,
    FV_CH_BS_BASE_LO_OFS,
    FV_CH_BS_BASE_HI_OFS,
    FV_CH_BS_SIZE_OFS,
    FV_CH_BS_RD_PTR_OFS,
    FV_CH_STREAM_OFS,
    FV_CH_REG_RATE_OFS,
    FV_CH_REG_DEPTH_OFS,
    FV_CH_RC_MODE_OFS,
    FV_CH_RC_QP_OFS,
    FV_CH_RC_QP_LIMIT_OFS,
    FV_CH_RC_TGT_MB_I_OFS,
    FV_CH_RC_TGT_MB_P_OFS,
    FV_CH_RC_TGT_MB_B_OFS,
    FV_CH_RC_GAIN_OFS,
    FV_CH_ERR_INFO_OFS,
    FV_CH_STATUS_OFS,
    FV_CH_DESC_TAIL_OFS,
    FV_CH_BS_WR_PTR_OFS,
    'hFC
  };
  int n_ignored = 4;  // the last entries of ch_ofs: not copied
  int writes[int];  // applied writes per channel offset
  int pulses[string];  // pulses seen

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  function automatic void expect_eq(string what, int ch, logic [63:0] got, logic [63:0] exp);
    if (got !== exp) begin
      fv_ut_report::error($sformatf("%s of channel %0d is 0x%0h, expected 0x%0h", what, ch, got, exp
                          ));
    end
  endfunction

  function automatic void count_pulse(string what, logic value);
    if (value === 1'b1) pulses[what] = pulses.exists(what) ? pulses[what] + 1 : 1;
  endfunction

  // Every output against the model (checked at the falling edge, between input changes)
  function automatic void check_all();
    expect_eq("CTRL.EN", 0, en, model.glb[model.wi(FV_CTRL_OFS)][FV_CTRL_EN_LSB]);
    expect_eq("FME_EN", 0, fme_en, model.glb[model.wi(FV_CTRL_OFS
              )][FV_CTRL_FME_EN_LSB] && CFG_FME_EN != 0);
    expect_eq("TIMER_PRESCALE.DIV", 0, tdiv, model.glb[model.wi(FV_TIMER_PRESCALE_OFS)][15:0]);
    expect_eq("TIMER_PRESCALE write pulse", 0, tdiv_wr, model.tdiv_wr);
    count_pulse("tdiv_wr", tdiv_wr);
    for (int c = 0; c < NumCh; c++) begin
      expect_eq("CH_CTRL.EN", c, ch_en[c], model.field(c, FV_CH_CTRL_OFS, FV_CH_CTRL_EN_LSB, 1));
      expect_eq("abort pulse", c, abort[c], model.abort[c]);
      expect_eq("CH_CLASS", c, class_rt[c], model.field(c, FV_CH_CLASS_OFS, 0, 1));
      expect_eq("CH_DL_POLICY.LATE_SKIP", c, late_skip[c], model.field(
                c, FV_CH_DL_POLICY_OFS, FV_CH_DL_POLICY_LATE_SKIP_LSB, 1));
      expect_eq("CH_WRR_WEIGHT.QUANTUM", c, quantum[c*8+:8], model.field(
                c, FV_CH_WRR_WEIGHT_OFS, FV_CH_WRR_WEIGHT_QUANTUM_LSB, 8));
      expect_eq("CH_QOS.AXQOS", c, qos[c*4+:4], model.field(c, FV_CH_QOS_OFS, 0, 4));
      expect_eq("CH_DESC_BASE", c, desc_base[c*AddrW+:AddrW], model.address(
                c,
                FV_CH_DESC_BASE_LO_OFS,
                FV_CH_DESC_BASE_LO_ADDR_LSB,
                FV_CH_DESC_BASE_LO_ADDR_W,
                FV_CH_DESC_BASE_HI_OFS
                ));
      expect_eq("CH_DESC_SIZE", c, desc_size[c*16+:16], model.field(c, FV_CH_DESC_SIZE_OFS, 0, 16));
      expect_eq("CH_DESC_SIZE write pulse", c, desc_size_wr[c], model.dsize_wr[c]);
      expect_eq("CH_DESC_HEAD", c, desc_head[c*16+:16], model.field(c, FV_CH_DESC_HEAD_OFS, 0, 16));
      expect_eq("CH_STG_BASE", c, stg_base[c*AddrW+:AddrW], model.address(
                c,
                FV_CH_STG_BASE_LO_OFS,
                FV_CH_STG_BASE_LO_ADDR_LSB,
                FV_CH_STG_BASE_LO_ADDR_W,
                FV_CH_STG_BASE_HI_OFS
                ));
      expect_eq(
        "CH_STG_SLOT_SIZE bytes", c, stg_size[c*20+:20], model.in_place(
        c, FV_CH_STG_SLOT_SIZE_OFS, FV_CH_STG_SLOT_SIZE_BYTES_LSB, FV_CH_STG_SLOT_SIZE_BYTES_W));
      expect_eq("CH_STG_SLOT_CNT", c, stg_cnt[c*5+:5], model.field(c, FV_CH_STG_SLOT_CNT_OFS, 0, 5
                ));
      expect_eq("CH_SAVE_BASE", c, save_base[c*AddrW+:AddrW], model.address(
                c,
                FV_CH_SAVE_BASE_LO_OFS,
                FV_CH_SAVE_BASE_LO_ADDR_LSB,
                FV_CH_SAVE_BASE_LO_ADDR_W,
                FV_CH_SAVE_BASE_HI_OFS
                ));
      expect_eq("CH_BS_BASE", c, bs_base[c*AddrW+:AddrW], model.address(
                c,
                FV_CH_BS_BASE_LO_OFS,
                FV_CH_BS_BASE_LO_ADDR_LSB,
                FV_CH_BS_BASE_LO_ADDR_W,
                FV_CH_BS_BASE_HI_OFS
                ));
      expect_eq("CH_BS_SIZE bytes", c, bs_size[c*28+:28], model.in_place(
                c, FV_CH_BS_SIZE_OFS, FV_CH_BS_SIZE_BYTES_LSB, FV_CH_BS_SIZE_BYTES_W));
      expect_eq("CH_BS_SIZE write pulse", c, bs_size_wr[c], model.bsize_wr[c]);
      expect_eq("CH_BS_RD_PTR", c, bs_rd_ptr[c*28+:28], model.field(c, FV_CH_BS_RD_PTR_OFS, 0, 28));
      expect_eq("CH_STREAM.LEVEL_IDC", c, level[c*8+:8], model.field(
                c, FV_CH_STREAM_OFS, FV_CH_STREAM_LEVEL_IDC_LSB, 8));
      expect_eq("CH_STREAM.CHROMA_QP_OFS", c, cqpo[c*5+:5], model.field(
                c, FV_CH_STREAM_OFS, FV_CH_STREAM_CHROMA_QP_OFS_LSB, 5));
      expect_eq("CH_STREAM.SLICE_H", c, slice_h[c*2+:2], model.field(
                c, FV_CH_STREAM_OFS, FV_CH_STREAM_SLICE_H_LSB, 2));
      expect_eq("CH_REG_RATE", c, rate[c*16+:16], model.field(c, FV_CH_REG_RATE_OFS, 0, 16));
      expect_eq("CH_REG_DEPTH", c, depth[c*24+:24], model.field(c, FV_CH_REG_DEPTH_OFS, 0, 24));
      expect_eq("CH_REG_DEPTH write pulse", c, depth_wr[c], model.depth_wr[c]);
      expect_eq("CH_RC_MODE", c, rcm[c*2+:2], model.field(c, FV_CH_RC_MODE_OFS, 0, 2));
      expect_eq("CH_RC_QP.QP_I", c, qp_i[c*6+:6], model.field(
                c, FV_CH_RC_QP_OFS, FV_CH_RC_QP_QP_I_LSB, 6));
      expect_eq("CH_RC_QP.QP_P", c, qp_p[c*6+:6], model.field(
                c, FV_CH_RC_QP_OFS, FV_CH_RC_QP_QP_P_LSB, 6));
      expect_eq("CH_RC_QP.QP_B", c, qp_b[c*6+:6], model.field(
                c, FV_CH_RC_QP_OFS, FV_CH_RC_QP_QP_B_LSB, 6));
      expect_eq("CH_RC_QP_LIMIT.QP_MIN", c, qp_min[c*6+:6], model.field(
                c, FV_CH_RC_QP_LIMIT_OFS, FV_CH_RC_QP_LIMIT_QP_MIN_LSB, 6));
      expect_eq("CH_RC_QP_LIMIT.QP_MAX", c, qp_max[c*6+:6], model.field(
                c, FV_CH_RC_QP_LIMIT_OFS, FV_CH_RC_QP_LIMIT_QP_MAX_LSB, 6));
      expect_eq("CH_RC_QP_LIMIT.DQP_ROW", c, dqp_row[c*4+:4], model.field(
                c, FV_CH_RC_QP_LIMIT_OFS, FV_CH_RC_QP_LIMIT_DQP_ROW_LSB, 4));
      expect_eq("CH_RC_TGT_MB_I", c, tgt_i[c*24+:24], model.field(c, FV_CH_RC_TGT_MB_I_OFS, 0, 24));
      expect_eq("CH_RC_TGT_MB_P", c, tgt_p[c*24+:24], model.field(c, FV_CH_RC_TGT_MB_P_OFS, 0, 24));
      expect_eq("CH_RC_TGT_MB_B", c, tgt_b[c*24+:24], model.field(c, FV_CH_RC_TGT_MB_B_OFS, 0, 24));
      expect_eq("CH_RC_GAIN", c, gain[c*24+:24], model.field(c, FV_CH_RC_GAIN_OFS, 0, 24));
      expect_eq("error-clear pulse", c, err_clr[c], model.err_clr[c]);
      count_pulse("abort", abort[c]);
      count_pulse("desc_size_wr", desc_size_wr[c]);
      count_pulse("bs_size_wr", bs_size_wr[c]);
      count_pulse("depth_wr", depth_wr[c]);
      count_pulse("err_clr", err_clr[c]);
    end
  endfunction

  // Next applied write: channel writes to random registers, a few global ones; CTRL writes
  // set SOFT_RST rarely so that the enables are seen at 1
  task automatic drive_next(input int pct_write);
    int          k;
    logic        is_glb;
    int          ofs;
    logic [31:0] data;
    data   = $urandom;
    is_glb = ($urandom_range(0, 99) < 8);
    if (is_glb) begin
      ofs = int'(($urandom_range(0, 2) == 0) ? FV_TIMER_PRESCALE_OFS : FV_CTRL_OFS);
      if (ofs == int'(FV_CTRL_OFS)) data[FV_CTRL_SOFT_RST_LSB] = ($urandom_range(0, 9) == 0);
    end else begin
      k   = $urandom_range(0, ch_ofs.size() - 1);
      ofs = int'(ch_ofs[k]);
      if (ofs == int'(FV_CH_CTRL_OFS) || ofs == int'(FV_CH_CLASS_OFS))
        data[0] = ($urandom_range(0, 3) != 0);
    end
    wr_valid = ($urandom_range(0, 99) < pct_write);
    wr_glb   = is_glb;
    wr_ch    = ChW'($urandom_range(0, NumCh - 1));
    wr_ofs   = 6'(ofs / 4);
    wr_data  = data;
    if (wr_valid && !is_glb) writes[ofs] = writes.exists(ofs) ? writes[ofs] + 1 : 1;
  endtask

  initial begin
    int soft_left;
    fv_ut_report::set_name("fv_sch_regs_copy_sensor");
    rst_n     = 1'b0;
    wr_valid  = 1'b0;
    wr_glb    = 1'b0;
    wr_ch     = '0;
    wr_ofs    = '0;
    wr_data   = '0;
    soft_rst  = 1'b0;
    soft_left = 0;
    model.reset();
    repeat (3) @(negedge clk);
    check_all();
    rst_n = 1'b1;
    for (int t = 0; t < Cycles; t++) begin
      @(negedge clk);
      check_all();
      // reset under traffic, once
      if (t == Cycles / 2) begin
        rst_n = 1'b0;
        model.reset();
        #0.1ns;
        check_all();
        @(negedge clk);
        rst_n = 1'b1;
      end
      // CTRL.SOFT_RST as the core reads it: held high for stretches now and then
      if (soft_left > 0) soft_left--;
      else if ($urandom_range(0, 499) == 0) soft_left = $urandom_range(5, 40);
      soft_rst = (soft_left > 0);
      drive_next((t % 4000 < 3000) ? 70 : 10);
      model.cycle(wr_valid, wr_glb, int'(wr_ch), int'(wr_ofs), wr_data, soft_rst);
    end
    @(negedge clk);
    check_all();
    for (int k = 0; k < ch_ofs.size() - n_ignored; k++) begin
      if (!writes.exists(int'(ch_ofs[k])) || writes[int'(ch_ofs[k])] < 20) begin
        fv_ut_report::error($sformatf(
                            "channel offset 0x%0h written %0d times",
                            ch_ofs[k],
                            writes.exists(
                              ch_ofs[k]
                            ) ? writes[ch_ofs[k]] : 0
                            ));
      end
    end
    foreach (pulses[p]) $display("pulse %s seen %0d times", p, pulses[p]);
    if (pulses.size() != 6) fv_ut_report::error($sformatf("%0d of 6 pulses seen", pulses.size()));
    fv_ut_report::finish($sformatf("%0d cycles, %0d channel offsets written", Cycles, writes.size()
                         ));
  end

endmodule
