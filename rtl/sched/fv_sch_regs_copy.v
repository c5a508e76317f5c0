// fv_sch_regs_copy: core-domain copies of the shadow registers, the sch_reg_* outputs.
// Function: each applied shadow write (wr_valid, from fv_sch_regs_core after its checks)
//   updates the copy of its register fields, with the side effects the APB copy applies in the
//   same way: CH_ABORT with ABORT = 1 clears CH_CTRL.EN and pulses sch_reg_abort; CTRL with
//   SOFT_RST = 1 clears CTRL.EN and every CH_CTRL.EN (EN stays 0 while soft_rst is high);
//   CH_DESC_SIZE clears CH_DESC_HEAD; CH_BS_SIZE clears CH_BS_RD_PTR. Write pulses (_wr,
//   sch_reg_abort, sch_reg_err_clr) are registers, high in the first cycle the new value is
//   visible. Reset values are those of fv_regs.vh; the copies use the hard core reset only,
//   so a soft reset keeps them.
// Latency: a write applied at edge t is visible on the outputs from edge t on.
// Handshakes: none.
module fv_sch_regs_copy #(
  parameter integer NUM_CH = 8,   // channels, 1 to 8
  parameter integer CH_W   = 3,   // channel index width
  parameter integer ADDR_W = 40,  // memory address width, at most 40 (register map)
  parameter integer FME_EN = 1    // 1: fractional search is built
) (
  // Core clock domain
  input  wire                     clk,                   // core clock
  input  wire                     rst_n,                 // hard core reset, active low, async
  // Applied write (merged value, disabled lanes and W1x bits of disabled lanes already 0)
  input  wire                     wr_valid,
  input  wire                     wr_glb,
  input  wire [         CH_W-1:0] wr_ch,
  input  wire [              5:0] wr_ofs,
  input  wire [             31:0] wr_data,
  input  wire                     soft_rst,              // CTRL.SOFT_RST reads 1
  // Global registers
  output wire                     sch_reg_en,            // CTRL.EN
  output wire                     sch_reg_fme_en,        // CFG_FME_EN and CTRL.FME_EN
  output wire [             15:0] sch_reg_tdiv,          // TIMER_PRESCALE.DIV
  output wire                     sch_reg_tdiv_wr,       // pulse: TIMER_PRESCALE written
  // Channel registers (channel n at [n * W +: W])
  output wire [       NUM_CH-1:0] sch_reg_ch_en,         // CH_CTRL.EN
  output wire [       NUM_CH-1:0] sch_reg_abort,         // pulse: CH_ABORT.ABORT written 1
  output wire [       NUM_CH-1:0] sch_reg_class,         // CH_CLASS.CLASS
  output wire [       NUM_CH-1:0] sch_reg_late_skip,     // CH_DL_POLICY.LATE_SKIP
  output wire [     NUM_CH*8-1:0] sch_reg_quantum,       // CH_WRR_WEIGHT.QUANTUM
  output wire [     NUM_CH*4-1:0] sch_reg_qos,           // CH_QOS.AXQOS
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_desc_base,     // CH_DESC_BASE, byte address
  output wire [    NUM_CH*16-1:0] sch_reg_desc_size,     // CH_DESC_SIZE.ENTRIES
  output wire [       NUM_CH-1:0] sch_reg_desc_size_wr,  // pulse: CH_DESC_SIZE written
  output wire [    NUM_CH*16-1:0] sch_reg_desc_head,     // CH_DESC_HEAD, the doorbell
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_stg_base,      // CH_STG_BASE, byte address
  output wire [    NUM_CH*20-1:0] sch_reg_stg_size,      // CH_STG_SLOT_SIZE, bytes
  output wire [     NUM_CH*5-1:0] sch_reg_stg_cnt,       // CH_STG_SLOT_CNT.COUNT
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_save_base,     // CH_SAVE_BASE, byte address
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_bs_base,       // CH_BS_BASE, byte address
  output wire [    NUM_CH*28-1:0] sch_reg_bs_size,       // CH_BS_SIZE, bytes
  output wire [       NUM_CH-1:0] sch_reg_bs_size_wr,    // pulse: CH_BS_SIZE written
  output wire [    NUM_CH*28-1:0] sch_reg_bs_rd_ptr,     // CH_BS_RD_PTR.PTR
  output wire [     NUM_CH*8-1:0] sch_reg_level,         // CH_STREAM.LEVEL_IDC
  output wire [     NUM_CH*5-1:0] sch_reg_cqpo,          // CH_STREAM.CHROMA_QP_OFS
  output wire [     NUM_CH*2-1:0] sch_reg_slice_h,       // CH_STREAM.SLICE_H
  output wire [    NUM_CH*16-1:0] sch_reg_rate,          // CH_REG_RATE.RATE
  output wire [    NUM_CH*24-1:0] sch_reg_depth,         // CH_REG_DEPTH.DEPTH
  output wire [       NUM_CH-1:0] sch_reg_depth_wr,      // pulse: CH_REG_DEPTH written
  output wire [     NUM_CH*2-1:0] sch_reg_rcm,           // CH_RC_MODE.MODE
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_i,       // CH_RC_QP.QP_I
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_p,       // CH_RC_QP.QP_P
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_b,       // CH_RC_QP.QP_B
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_min,     // CH_RC_QP_LIMIT.QP_MIN
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_max,     // CH_RC_QP_LIMIT.QP_MAX
  output wire [     NUM_CH*4-1:0] sch_reg_rc_dqp_row,    // CH_RC_QP_LIMIT.DQP_ROW
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_i,      // CH_RC_TGT_MB_I.BITS
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_p,      // CH_RC_TGT_MB_P.BITS
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_b,      // CH_RC_TGT_MB_B.BITS
  output wire [    NUM_CH*24-1:0] sch_reg_rc_gain,       // CH_RC_GAIN.GAIN
  output wire [       NUM_CH-1:0] sch_reg_err_clr        // pulse: CH_ERR_INFO.VALID written 1
);

  `include "fv_regs.vh"

  // Elaboration-time parameter checks
  generate
    if (ADDR_W < 32 || ADDR_W > 40) begin : g_bad_addr_w
      $error("fv_sch_regs_copy: ADDR_W must lie in 32..40 (40-bit register addresses)");
      fv_sch_regs_copy_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- global registers
  wire        we_ctrl = wr_valid && wr_glb && (wr_ofs == FV_CTRL_OFS[7:2]);
  wire        we_tdiv = wr_valid && wr_glb && (wr_ofs == FV_TIMER_PRESCALE_OFS[7:2]);
  wire        srst_wr = we_ctrl && wr_data[FV_CTRL_SOFT_RST_LSB];
  reg         en_q;
  reg         fme_q;
  reg  [15:0] tdiv_q;
  reg         tdiv_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q  <= FV_CTRL_RST[FV_CTRL_EN_LSB];
      fme_q <= FV_CTRL_RST[FV_CTRL_FME_EN_LSB];
    end else if (we_ctrl) begin
      en_q  <= wr_data[FV_CTRL_EN_LSB] && !srst_wr && !soft_rst;
      fme_q <= wr_data[FV_CTRL_FME_EN_LSB];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdiv_q    <= FV_TIMER_PRESCALE_RST[15:0];
      tdiv_wr_q <= 1'b0;
    end else begin
      tdiv_wr_q <= we_tdiv;
      if (we_tdiv) begin
        tdiv_q <= wr_data[FV_TIMER_PRESCALE_DIV_LSB+:16];
      end
    end
  end

  assign sch_reg_en      = en_q;
  assign sch_reg_fme_en  = fme_q && (FME_EN != 0);
  assign sch_reg_tdiv    = tdiv_q;
  assign sch_reg_tdiv_wr = tdiv_wr_q;

  // ---------------------------------------------------------------- channel registers
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      localparam [CH_W-1:0] CI = c;
      wire sel = wr_valid && !wr_glb && (wr_ch == CI);
      wire we_ctrl_c = sel && (wr_ofs == FV_CH_CTRL_OFS[7:2]);
      wire we_abort = sel && (wr_ofs == FV_CH_ABORT_OFS[7:2]) && wr_data[FV_CH_ABORT_ABORT_LSB];
      wire we_class = sel && (wr_ofs == FV_CH_CLASS_OFS[7:2]);
      wire we_dl = sel && (wr_ofs == FV_CH_DL_POLICY_OFS[7:2]);
      wire we_wrr = sel && (wr_ofs == FV_CH_WRR_WEIGHT_OFS[7:2]);
      wire we_qos = sel && (wr_ofs == FV_CH_QOS_OFS[7:2]);
      wire we_dblo = sel && (wr_ofs == FV_CH_DESC_BASE_LO_OFS[7:2]);
      wire we_dbhi = sel && (wr_ofs == FV_CH_DESC_BASE_HI_OFS[7:2]);
      wire we_dsize = sel && (wr_ofs == FV_CH_DESC_SIZE_OFS[7:2]);
      wire we_head = sel && (wr_ofs == FV_CH_DESC_HEAD_OFS[7:2]);
      wire we_sblo = sel && (wr_ofs == FV_CH_STG_BASE_LO_OFS[7:2]);
      wire we_sbhi = sel && (wr_ofs == FV_CH_STG_BASE_HI_OFS[7:2]);
      wire we_ssize = sel && (wr_ofs == FV_CH_STG_SLOT_SIZE_OFS[7:2]);
      wire we_scnt = sel && (wr_ofs == FV_CH_STG_SLOT_CNT_OFS[7:2]);
      wire we_vblo = sel && (wr_ofs == FV_CH_SAVE_BASE_LO_OFS[7:2]);
      wire we_vbhi = sel && (wr_ofs == FV_CH_SAVE_BASE_HI_OFS[7:2]);
      wire we_bblo = sel && (wr_ofs == FV_CH_BS_BASE_LO_OFS[7:2]);
      wire we_bbhi = sel && (wr_ofs == FV_CH_BS_BASE_HI_OFS[7:2]);
      wire we_bsize = sel && (wr_ofs == FV_CH_BS_SIZE_OFS[7:2]);
      wire we_rdptr = sel && (wr_ofs == FV_CH_BS_RD_PTR_OFS[7:2]);
      wire we_stream = sel && (wr_ofs == FV_CH_STREAM_OFS[7:2]);
      wire we_rate = sel && (wr_ofs == FV_CH_REG_RATE_OFS[7:2]);
      wire we_depth = sel && (wr_ofs == FV_CH_REG_DEPTH_OFS[7:2]);
      wire we_rcm = sel && (wr_ofs == FV_CH_RC_MODE_OFS[7:2]);
      wire we_qp = sel && (wr_ofs == FV_CH_RC_QP_OFS[7:2]);
      wire we_qpl = sel && (wr_ofs == FV_CH_RC_QP_LIMIT_OFS[7:2]);
      wire we_tgti = sel && (wr_ofs == FV_CH_RC_TGT_MB_I_OFS[7:2]);
      wire we_tgtp = sel && (wr_ofs == FV_CH_RC_TGT_MB_P_OFS[7:2]);
      wire we_tgtb = sel && (wr_ofs == FV_CH_RC_TGT_MB_B_OFS[7:2]);
      wire we_gain = sel && (wr_ofs == FV_CH_RC_GAIN_OFS[7:2]);
      wire we_errclr = sel && (wr_ofs == FV_CH_ERR_INFO_OFS[7:2]) &&
          wr_data[FV_CH_ERR_INFO_VALID_LSB];

      reg ch_en_q;
      reg abort_q;
      reg dsize_wr_q;
      reg bsize_wr_q;
      reg depth_wr_q;
      reg errclr_q;
      reg class_q;
      reg late_q;
      reg [FV_CH_WRR_WEIGHT_QUANTUM_W-1:0] quantum_q;
      reg [FV_CH_QOS_AXQOS_W-1:0] qos_q;
      reg [FV_CH_DESC_BASE_LO_ADDR_W-1:0] dblo_q;
      reg [FV_CH_DESC_BASE_HI_ADDR_W-1:0] dbhi_q;
      reg [FV_CH_DESC_SIZE_ENTRIES_W-1:0] dsize_q;
      reg [FV_CH_DESC_HEAD_HEAD_W-1:0] head_q;
      reg [FV_CH_STG_BASE_LO_ADDR_W-1:0] sblo_q;
      reg [FV_CH_STG_BASE_HI_ADDR_W-1:0] sbhi_q;
      reg [FV_CH_STG_SLOT_SIZE_BYTES_W-1:0] ssize_q;
      reg [FV_CH_STG_SLOT_CNT_COUNT_W-1:0] scnt_q;
      reg [FV_CH_SAVE_BASE_LO_ADDR_W-1:0] vblo_q;
      reg [FV_CH_SAVE_BASE_HI_ADDR_W-1:0] vbhi_q;
      reg [FV_CH_BS_BASE_LO_ADDR_W-1:0] bblo_q;
      reg [FV_CH_BS_BASE_HI_ADDR_W-1:0] bbhi_q;
      reg [FV_CH_BS_SIZE_BYTES_W-1:0] bsize_q;
      reg [FV_CH_BS_RD_PTR_PTR_W-1:0] rdptr_q;
      reg [FV_CH_STREAM_LEVEL_IDC_W-1:0] level_q;
      reg [FV_CH_STREAM_CHROMA_QP_OFS_W-1:0] cqpo_q;
      reg [FV_CH_STREAM_SLICE_H_W-1:0] slh_q;
      reg [FV_CH_REG_RATE_RATE_W-1:0] rate_q;
      reg [FV_CH_REG_DEPTH_DEPTH_W-1:0] depth_q;
      reg [FV_CH_RC_MODE_MODE_W-1:0] rcm_q;
      reg [FV_CH_RC_QP_QP_I_W-1:0] qp_i_q;
      reg [FV_CH_RC_QP_QP_P_W-1:0] qp_p_q;
      reg [FV_CH_RC_QP_QP_B_W-1:0] qp_b_q;
      reg [FV_CH_RC_QP_LIMIT_QP_MIN_W-1:0] qp_min_q;
      reg [FV_CH_RC_QP_LIMIT_QP_MAX_W-1:0] qp_max_q;
      reg [FV_CH_RC_QP_LIMIT_DQP_ROW_W-1:0] dqp_q;
      reg [FV_CH_RC_TGT_MB_I_BITS_W-1:0] tgt_i_q;
      reg [FV_CH_RC_TGT_MB_P_BITS_W-1:0] tgt_p_q;
      reg [FV_CH_RC_TGT_MB_B_BITS_W-1:0] tgt_b_q;
      reg [FV_CH_RC_GAIN_GAIN_W-1:0] gain_q;

      // Channel enable: cleared by an abort and by a soft reset, held 0 during the soft reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ch_en_q <= FV_CH_CTRL_RST[FV_CH_CTRL_EN_LSB+:FV_CH_CTRL_EN_W];
        end else if (we_abort || srst_wr) begin
          ch_en_q <= 1'b0;
        end else if (we_ctrl_c) begin
          ch_en_q <= wr_data[FV_CH_CTRL_EN_LSB] && !soft_rst;
        end
      end

      // Write pulses
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          abort_q    <= 1'b0;
          dsize_wr_q <= 1'b0;
          bsize_wr_q <= 1'b0;
          depth_wr_q <= 1'b0;
          errclr_q   <= 1'b0;
        end else begin
          abort_q    <= we_abort;
          dsize_wr_q <= we_dsize;
          bsize_wr_q <= we_bsize;
          depth_wr_q <= we_depth;
          errclr_q   <= we_errclr;
        end
      end

      // Scheduling class, policy, weight, QoS
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          class_q <= FV_CH_CLASS_RST[FV_CH_CLASS_CLASS_LSB+:FV_CH_CLASS_CLASS_W];
          late_q <= FV_CH_DL_POLICY_RST[FV_CH_DL_POLICY_LATE_SKIP_LSB+:FV_CH_DL_POLICY_LATE_SKIP_W];
          quantum_q <=
              FV_CH_WRR_WEIGHT_RST[FV_CH_WRR_WEIGHT_QUANTUM_LSB+:FV_CH_WRR_WEIGHT_QUANTUM_W];
          qos_q <= FV_CH_QOS_RST[FV_CH_QOS_AXQOS_LSB+:FV_CH_QOS_AXQOS_W];
        end else begin
          if (we_class) class_q <= wr_data[FV_CH_CLASS_CLASS_LSB+:FV_CH_CLASS_CLASS_W];
          if (we_dl) late_q <= wr_data[FV_CH_DL_POLICY_LATE_SKIP_LSB+:FV_CH_DL_POLICY_LATE_SKIP_W];
          if (we_wrr)
            quantum_q <= wr_data[FV_CH_WRR_WEIGHT_QUANTUM_LSB+:FV_CH_WRR_WEIGHT_QUANTUM_W];
          if (we_qos) qos_q <= wr_data[FV_CH_QOS_AXQOS_LSB+:FV_CH_QOS_AXQOS_W];
        end
      end

      // Descriptor ring: a size write clears the head
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dblo_q  <= FV_CH_DESC_BASE_LO_RST[FV_CH_DESC_BASE_LO_ADDR_LSB+:FV_CH_DESC_BASE_LO_ADDR_W];
          dbhi_q  <= FV_CH_DESC_BASE_HI_RST[FV_CH_DESC_BASE_HI_ADDR_LSB+:FV_CH_DESC_BASE_HI_ADDR_W];
          dsize_q <= FV_CH_DESC_SIZE_RST[FV_CH_DESC_SIZE_ENTRIES_LSB+:FV_CH_DESC_SIZE_ENTRIES_W];
          head_q  <= FV_CH_DESC_HEAD_RST[FV_CH_DESC_HEAD_HEAD_LSB+:FV_CH_DESC_HEAD_HEAD_W];
        end else begin
          if (we_dblo) dblo_q <= wr_data[FV_CH_DESC_BASE_LO_ADDR_LSB+:FV_CH_DESC_BASE_LO_ADDR_W];
          if (we_dbhi) dbhi_q <= wr_data[FV_CH_DESC_BASE_HI_ADDR_LSB+:FV_CH_DESC_BASE_HI_ADDR_W];
          if (we_dsize) dsize_q <= wr_data[FV_CH_DESC_SIZE_ENTRIES_LSB+:FV_CH_DESC_SIZE_ENTRIES_W];
          if (we_dsize) begin
            head_q <= {FV_CH_DESC_HEAD_HEAD_W{1'b0}};
          end else if (we_head) begin
            head_q <= wr_data[FV_CH_DESC_HEAD_HEAD_LSB+:FV_CH_DESC_HEAD_HEAD_W];
          end
        end
      end

      // Row staging and context save area
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sblo_q <= FV_CH_STG_BASE_LO_RST[FV_CH_STG_BASE_LO_ADDR_LSB+:FV_CH_STG_BASE_LO_ADDR_W];
          sbhi_q <= FV_CH_STG_BASE_HI_RST[FV_CH_STG_BASE_HI_ADDR_LSB+:FV_CH_STG_BASE_HI_ADDR_W];
          ssize_q <=
              FV_CH_STG_SLOT_SIZE_RST[FV_CH_STG_SLOT_SIZE_BYTES_LSB+:FV_CH_STG_SLOT_SIZE_BYTES_W];
          scnt_q <=
              FV_CH_STG_SLOT_CNT_RST[FV_CH_STG_SLOT_CNT_COUNT_LSB+:FV_CH_STG_SLOT_CNT_COUNT_W];
          vblo_q <= FV_CH_SAVE_BASE_LO_RST[FV_CH_SAVE_BASE_LO_ADDR_LSB+:FV_CH_SAVE_BASE_LO_ADDR_W];
          vbhi_q <= FV_CH_SAVE_BASE_HI_RST[FV_CH_SAVE_BASE_HI_ADDR_LSB+:FV_CH_SAVE_BASE_HI_ADDR_W];
        end else begin
          if (we_sblo) sblo_q <= wr_data[FV_CH_STG_BASE_LO_ADDR_LSB+:FV_CH_STG_BASE_LO_ADDR_W];
          if (we_sbhi) sbhi_q <= wr_data[FV_CH_STG_BASE_HI_ADDR_LSB+:FV_CH_STG_BASE_HI_ADDR_W];
          if (we_ssize)
            ssize_q <= wr_data[FV_CH_STG_SLOT_SIZE_BYTES_LSB+:FV_CH_STG_SLOT_SIZE_BYTES_W];
          if (we_scnt) scnt_q <= wr_data[FV_CH_STG_SLOT_CNT_COUNT_LSB+:FV_CH_STG_SLOT_CNT_COUNT_W];
          if (we_vblo) vblo_q <= wr_data[FV_CH_SAVE_BASE_LO_ADDR_LSB+:FV_CH_SAVE_BASE_LO_ADDR_W];
          if (we_vbhi) vbhi_q <= wr_data[FV_CH_SAVE_BASE_HI_ADDR_LSB+:FV_CH_SAVE_BASE_HI_ADDR_W];
        end
      end

      // Bitstream ring: a size write clears the read pointer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bblo_q  <= FV_CH_BS_BASE_LO_RST[FV_CH_BS_BASE_LO_ADDR_LSB+:FV_CH_BS_BASE_LO_ADDR_W];
          bbhi_q  <= FV_CH_BS_BASE_HI_RST[FV_CH_BS_BASE_HI_ADDR_LSB+:FV_CH_BS_BASE_HI_ADDR_W];
          bsize_q <= FV_CH_BS_SIZE_RST[FV_CH_BS_SIZE_BYTES_LSB+:FV_CH_BS_SIZE_BYTES_W];
          rdptr_q <= FV_CH_BS_RD_PTR_RST[FV_CH_BS_RD_PTR_PTR_LSB+:FV_CH_BS_RD_PTR_PTR_W];
        end else begin
          if (we_bblo) bblo_q <= wr_data[FV_CH_BS_BASE_LO_ADDR_LSB+:FV_CH_BS_BASE_LO_ADDR_W];
          if (we_bbhi) bbhi_q <= wr_data[FV_CH_BS_BASE_HI_ADDR_LSB+:FV_CH_BS_BASE_HI_ADDR_W];
          if (we_bsize) bsize_q <= wr_data[FV_CH_BS_SIZE_BYTES_LSB+:FV_CH_BS_SIZE_BYTES_W];
          if (we_bsize) begin
            rdptr_q <= {FV_CH_BS_RD_PTR_PTR_W{1'b0}};
          end else if (we_rdptr) begin
            rdptr_q <= wr_data[FV_CH_BS_RD_PTR_PTR_LSB+:FV_CH_BS_RD_PTR_PTR_W];
          end
        end
      end

      // Stream parameters and regulator
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q <= FV_CH_STREAM_RST[FV_CH_STREAM_LEVEL_IDC_LSB+:FV_CH_STREAM_LEVEL_IDC_W];
          cqpo_q  <= FV_CH_STREAM_RST[FV_CH_STREAM_CHROMA_QP_OFS_LSB+:FV_CH_STREAM_CHROMA_QP_OFS_W];
          slh_q   <= FV_CH_STREAM_RST[FV_CH_STREAM_SLICE_H_LSB+:FV_CH_STREAM_SLICE_H_W];
          rate_q  <= FV_CH_REG_RATE_RST[FV_CH_REG_RATE_RATE_LSB+:FV_CH_REG_RATE_RATE_W];
          depth_q <= FV_CH_REG_DEPTH_RST[FV_CH_REG_DEPTH_DEPTH_LSB+:FV_CH_REG_DEPTH_DEPTH_W];
        end else begin
          if (we_stream) begin
            level_q <= wr_data[FV_CH_STREAM_LEVEL_IDC_LSB+:FV_CH_STREAM_LEVEL_IDC_W];
            cqpo_q  <= wr_data[FV_CH_STREAM_CHROMA_QP_OFS_LSB+:FV_CH_STREAM_CHROMA_QP_OFS_W];
            slh_q   <= wr_data[FV_CH_STREAM_SLICE_H_LSB+:FV_CH_STREAM_SLICE_H_W];
          end
          if (we_rate) rate_q <= wr_data[FV_CH_REG_RATE_RATE_LSB+:FV_CH_REG_RATE_RATE_W];
          if (we_depth) depth_q <= wr_data[FV_CH_REG_DEPTH_DEPTH_LSB+:FV_CH_REG_DEPTH_DEPTH_W];
        end
      end

      // Rate control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rcm_q <= FV_CH_RC_MODE_RST[FV_CH_RC_MODE_MODE_LSB+:FV_CH_RC_MODE_MODE_W];
          qp_i_q <= FV_CH_RC_QP_RST[FV_CH_RC_QP_QP_I_LSB+:FV_CH_RC_QP_QP_I_W];
          qp_p_q <= FV_CH_RC_QP_RST[FV_CH_RC_QP_QP_P_LSB+:FV_CH_RC_QP_QP_P_W];
          qp_b_q <= FV_CH_RC_QP_RST[FV_CH_RC_QP_QP_B_LSB+:FV_CH_RC_QP_QP_B_W];
          qp_min_q <=
              FV_CH_RC_QP_LIMIT_RST[FV_CH_RC_QP_LIMIT_QP_MIN_LSB+:FV_CH_RC_QP_LIMIT_QP_MIN_W];
          qp_max_q <=
              FV_CH_RC_QP_LIMIT_RST[FV_CH_RC_QP_LIMIT_QP_MAX_LSB+:FV_CH_RC_QP_LIMIT_QP_MAX_W];
          dqp_q <=
              FV_CH_RC_QP_LIMIT_RST[FV_CH_RC_QP_LIMIT_DQP_ROW_LSB+:FV_CH_RC_QP_LIMIT_DQP_ROW_W];
          tgt_i_q <= FV_CH_RC_TGT_MB_I_RST[FV_CH_RC_TGT_MB_I_BITS_LSB+:FV_CH_RC_TGT_MB_I_BITS_W];
          tgt_p_q <= FV_CH_RC_TGT_MB_P_RST[FV_CH_RC_TGT_MB_P_BITS_LSB+:FV_CH_RC_TGT_MB_P_BITS_W];
          tgt_b_q <= FV_CH_RC_TGT_MB_B_RST[FV_CH_RC_TGT_MB_B_BITS_LSB+:FV_CH_RC_TGT_MB_B_BITS_W];
          gain_q <= FV_CH_RC_GAIN_RST[FV_CH_RC_GAIN_GAIN_LSB+:FV_CH_RC_GAIN_GAIN_W];
        end else begin
          if (we_rcm) rcm_q <= wr_data[FV_CH_RC_MODE_MODE_LSB+:FV_CH_RC_MODE_MODE_W];
          if (we_qp) begin
            qp_i_q <= wr_data[FV_CH_RC_QP_QP_I_LSB+:FV_CH_RC_QP_QP_I_W];
            qp_p_q <= wr_data[FV_CH_RC_QP_QP_P_LSB+:FV_CH_RC_QP_QP_P_W];
            qp_b_q <= wr_data[FV_CH_RC_QP_QP_B_LSB+:FV_CH_RC_QP_QP_B_W];
          end
          if (we_qpl) begin
            qp_min_q <= wr_data[FV_CH_RC_QP_LIMIT_QP_MIN_LSB+:FV_CH_RC_QP_LIMIT_QP_MIN_W];
            qp_max_q <= wr_data[FV_CH_RC_QP_LIMIT_QP_MAX_LSB+:FV_CH_RC_QP_LIMIT_QP_MAX_W];
            dqp_q    <= wr_data[FV_CH_RC_QP_LIMIT_DQP_ROW_LSB+:FV_CH_RC_QP_LIMIT_DQP_ROW_W];
          end
          if (we_tgti) tgt_i_q <= wr_data[FV_CH_RC_TGT_MB_I_BITS_LSB+:FV_CH_RC_TGT_MB_I_BITS_W];
          if (we_tgtp) tgt_p_q <= wr_data[FV_CH_RC_TGT_MB_P_BITS_LSB+:FV_CH_RC_TGT_MB_P_BITS_W];
          if (we_tgtb) tgt_b_q <= wr_data[FV_CH_RC_TGT_MB_B_BITS_LSB+:FV_CH_RC_TGT_MB_B_BITS_W];
          if (we_gain) gain_q <= wr_data[FV_CH_RC_GAIN_GAIN_LSB+:FV_CH_RC_GAIN_GAIN_W];
        end
      end

      // Byte addresses: HI holds bits 39:32, LO the bits above its alignment.
      wire [39:0] desc_base = {dbhi_q, dblo_q, {FV_CH_DESC_BASE_LO_ADDR_LSB{1'b0}}};
      wire [39:0] stg_base = {sbhi_q, sblo_q, {FV_CH_STG_BASE_LO_ADDR_LSB{1'b0}}};
      wire [39:0] save_base = {vbhi_q, vblo_q, {FV_CH_SAVE_BASE_LO_ADDR_LSB{1'b0}}};
      wire [39:0] bs_base = {bbhi_q, bblo_q, {FV_CH_BS_BASE_LO_ADDR_LSB{1'b0}}};

      assign sch_reg_ch_en[c]                    = ch_en_q;
      assign sch_reg_abort[c]                    = abort_q;
      assign sch_reg_class[c]                    = class_q;
      assign sch_reg_late_skip[c]                = late_q;
      assign sch_reg_quantum[c*8+:8]             = quantum_q;
      assign sch_reg_qos[c*4+:4]                 = qos_q;
      assign sch_reg_desc_base[c*ADDR_W+:ADDR_W] = desc_base[ADDR_W-1:0];
      assign sch_reg_desc_size[c*16+:16]         = dsize_q;
      assign sch_reg_desc_size_wr[c]             = dsize_wr_q;
      assign sch_reg_desc_head[c*16+:16]         = head_q;
      assign sch_reg_stg_base[c*ADDR_W+:ADDR_W]  = stg_base[ADDR_W-1:0];
      assign sch_reg_stg_size[c*20+:20]          = {ssize_q, {FV_CH_STG_SLOT_SIZE_BYTES_LSB{1'b0}}};
      assign sch_reg_stg_cnt[c*5+:5]             = scnt_q;
      assign sch_reg_save_base[c*ADDR_W+:ADDR_W] = save_base[ADDR_W-1:0];
      assign sch_reg_bs_base[c*ADDR_W+:ADDR_W]   = bs_base[ADDR_W-1:0];
      assign sch_reg_bs_size[c*28+:28]           = {bsize_q, {FV_CH_BS_SIZE_BYTES_LSB{1'b0}}};
      assign sch_reg_bs_size_wr[c]               = bsize_wr_q;
      assign sch_reg_bs_rd_ptr[c*28+:28]         = rdptr_q;
      assign sch_reg_level[c*8+:8]               = level_q;
      assign sch_reg_cqpo[c*5+:5]                = cqpo_q;
      assign sch_reg_slice_h[c*2+:2]             = slh_q;
      assign sch_reg_rate[c*16+:16]              = rate_q;
      assign sch_reg_depth[c*24+:24]             = depth_q;
      assign sch_reg_depth_wr[c]                 = depth_wr_q;
      assign sch_reg_rcm[c*2+:2]                 = rcm_q;
      assign sch_reg_rc_qp_i[c*6+:6]             = qp_i_q;
      assign sch_reg_rc_qp_p[c*6+:6]             = qp_p_q;
      assign sch_reg_rc_qp_b[c*6+:6]             = qp_b_q;
      assign sch_reg_rc_qp_min[c*6+:6]           = qp_min_q;
      assign sch_reg_rc_qp_max[c*6+:6]           = qp_max_q;
      assign sch_reg_rc_dqp_row[c*4+:4]          = dqp_q;
      assign sch_reg_rc_tgt_i[c*24+:24]          = tgt_i_q;
      assign sch_reg_rc_tgt_p[c*24+:24]          = tgt_p_q;
      assign sch_reg_rc_tgt_b[c*24+:24]          = tgt_b_q;
      assign sch_reg_rc_gain[c*24+:24]           = gain_q;
      assign sch_reg_err_clr[c]                  = errclr_q;
    end
  endgenerate

endmodule
