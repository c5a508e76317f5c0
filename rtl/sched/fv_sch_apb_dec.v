// fv_sch_apb_dec: register attribute table of the APB slave (doc/registers.rst, summary).
// Function: for a word offset of the global block (dec_glb = 1) or of a channel block, whether
//   a register is there, its domain (FV_DOM_*), its full and lock rules, its RW bits and all its
//   writable bits (RW, W1C, W1S, WO), every value taken from fv_regs.vh. CTRL.FME_EN is not
//   writable when the configuration has no fractional unit (FME_EN = 0). A constant table:
//   synthesis reduces it to the decoder of the 6-bit offset.
// Latency: combinational.
// Handshakes: none.
module fv_sch_apb_dec #(
  parameter integer FME_EN = 1  // 1: fractional search is built (CTRL.FME_EN writable)
) (
  // Register address
  input  wire        dec_glb,   // global block; 0: a channel block
  input  wire [ 5:0] dec_ofs,   // word offset in the block
  // Attributes
  output wire        dec_hit,   // a register is mapped at the offset
  output wire [ 1:0] dec_dom,   // its domain
  output wire        dec_full,  // written only with PSTRB all ones
  output wire        dec_lock,  // written only while the channel is disabled and idle
  output wire [31:0] dec_rw,    // RW bits
  output wire [31:0] dec_wmask  // writable bits
);

  `include "fv_regs.vh"

  localparam integer INFO_W = 69;  // {mapped, dom[1:0], full, lock, rwmask, wmask}
  localparam [31:0] FME_MASK = (FME_EN != 0) ? 32'h0 : (32'h1 << FV_CTRL_FME_EN_LSB);

  function [INFO_W-1:0] ent;
    input [1:0] dom;
    input full;
    input lock;
    input [31:0] rw;
    input [31:0] w1c;
    input [31:0] w1s;
    input [31:0] wo;
    begin
      ent = {1'b1, dom, full, lock, rw, rw | w1c | w1s | wo};
    end
  endfunction

  function [INFO_W-1:0] glb_info;
    input [5:0] ofs;
    begin
      case (ofs)
        FV_ID_OFS[7:2]:
        glb_info = ent(
          FV_ID_DOM[1:0],
          FV_ID_FULL[0],
          FV_ID_LOCK[0],
          FV_ID_RWMASK,
          FV_ID_W1CMASK,
          FV_ID_W1SMASK,
          FV_ID_WOMASK
        );
        FV_VERSION_OFS[7:2]:
        glb_info = ent(
          FV_VERSION_DOM[1:0],
          FV_VERSION_FULL[0],
          FV_VERSION_LOCK[0],
          FV_VERSION_RWMASK,
          FV_VERSION_W1CMASK,
          FV_VERSION_W1SMASK,
          FV_VERSION_WOMASK
        );
        FV_CFG0_OFS[7:2]:
        glb_info = ent(
          FV_CFG0_DOM[1:0],
          FV_CFG0_FULL[0],
          FV_CFG0_LOCK[0],
          FV_CFG0_RWMASK,
          FV_CFG0_W1CMASK,
          FV_CFG0_W1SMASK,
          FV_CFG0_WOMASK
        );
        FV_CFG1_OFS[7:2]:
        glb_info = ent(
          FV_CFG1_DOM[1:0],
          FV_CFG1_FULL[0],
          FV_CFG1_LOCK[0],
          FV_CFG1_RWMASK,
          FV_CFG1_W1CMASK,
          FV_CFG1_W1SMASK,
          FV_CFG1_WOMASK
        );
        FV_CFG2_OFS[7:2]:
        glb_info = ent(
          FV_CFG2_DOM[1:0],
          FV_CFG2_FULL[0],
          FV_CFG2_LOCK[0],
          FV_CFG2_RWMASK,
          FV_CFG2_W1CMASK,
          FV_CFG2_W1SMASK,
          FV_CFG2_WOMASK
        );
        FV_CFG3_OFS[7:2]:
        glb_info = ent(
          FV_CFG3_DOM[1:0],
          FV_CFG3_FULL[0],
          FV_CFG3_LOCK[0],
          FV_CFG3_RWMASK,
          FV_CFG3_W1CMASK,
          FV_CFG3_W1SMASK,
          FV_CFG3_WOMASK
        );
        FV_CFG4_OFS[7:2]:
        glb_info = ent(
          FV_CFG4_DOM[1:0],
          FV_CFG4_FULL[0],
          FV_CFG4_LOCK[0],
          FV_CFG4_RWMASK,
          FV_CFG4_W1CMASK,
          FV_CFG4_W1SMASK,
          FV_CFG4_WOMASK
        );
        FV_CTRL_OFS[7:2]:
        glb_info = ent(
          FV_CTRL_DOM[1:0],
          FV_CTRL_FULL[0],
          FV_CTRL_LOCK[0],
          FV_CTRL_RWMASK & ~FME_MASK,
          FV_CTRL_W1CMASK,
          FV_CTRL_W1SMASK,
          FV_CTRL_WOMASK
        );
        FV_GSTATUS_OFS[7:2]:
        glb_info = ent(
          FV_GSTATUS_DOM[1:0],
          FV_GSTATUS_FULL[0],
          FV_GSTATUS_LOCK[0],
          FV_GSTATUS_RWMASK,
          FV_GSTATUS_W1CMASK,
          FV_GSTATUS_W1SMASK,
          FV_GSTATUS_WOMASK
        );
        FV_TIMER_OFS[7:2]:
        glb_info = ent(
          FV_TIMER_DOM[1:0],
          FV_TIMER_FULL[0],
          FV_TIMER_LOCK[0],
          FV_TIMER_RWMASK,
          FV_TIMER_W1CMASK,
          FV_TIMER_W1SMASK,
          FV_TIMER_WOMASK
        );
        FV_TIMER_PRESCALE_OFS[7:2]:
        glb_info = ent(
          FV_TIMER_PRESCALE_DOM[1:0],
          FV_TIMER_PRESCALE_FULL[0],
          FV_TIMER_PRESCALE_LOCK[0],
          FV_TIMER_PRESCALE_RWMASK,
          FV_TIMER_PRESCALE_W1CMASK,
          FV_TIMER_PRESCALE_W1SMASK,
          FV_TIMER_PRESCALE_WOMASK
        );
        FV_IRQ_SUMMARY_OFS[7:2]:
        glb_info = ent(
          FV_IRQ_SUMMARY_DOM[1:0],
          FV_IRQ_SUMMARY_FULL[0],
          FV_IRQ_SUMMARY_LOCK[0],
          FV_IRQ_SUMMARY_RWMASK,
          FV_IRQ_SUMMARY_W1CMASK,
          FV_IRQ_SUMMARY_W1SMASK,
          FV_IRQ_SUMMARY_WOMASK
        );
        default: glb_info = {INFO_W{1'b0}};
      endcase
    end
  endfunction

  // The channel table is split at word offset 32 into two 32-entry tables: synthesis turns
  // each constant table into a ROM, and one 64-entry table would exceed the flow's limit for
  // arrays held in flip-flops.
  function [INFO_W-1:0] ch_info_lo;
    input [4:0] ofs;
    begin
      case (ofs)

        FV_CH_CTRL_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_CTRL_DOM[1:0],
          FV_CH_CTRL_FULL[0],
          FV_CH_CTRL_LOCK[0],
          FV_CH_CTRL_RWMASK,
          FV_CH_CTRL_W1CMASK,
          FV_CH_CTRL_W1SMASK,
          FV_CH_CTRL_WOMASK
        );
        FV_CH_STATUS_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STATUS_DOM[1:0],
          FV_CH_STATUS_FULL[0],
          FV_CH_STATUS_LOCK[0],
          FV_CH_STATUS_RWMASK,
          FV_CH_STATUS_W1CMASK,
          FV_CH_STATUS_W1SMASK,
          FV_CH_STATUS_WOMASK
        );
        FV_CH_ABORT_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_ABORT_DOM[1:0],
          FV_CH_ABORT_FULL[0],
          FV_CH_ABORT_LOCK[0],
          FV_CH_ABORT_RWMASK,
          FV_CH_ABORT_W1CMASK,
          FV_CH_ABORT_W1SMASK,
          FV_CH_ABORT_WOMASK
        );
        FV_CH_CLASS_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_CLASS_DOM[1:0],
          FV_CH_CLASS_FULL[0],
          FV_CH_CLASS_LOCK[0],
          FV_CH_CLASS_RWMASK,
          FV_CH_CLASS_W1CMASK,
          FV_CH_CLASS_W1SMASK,
          FV_CH_CLASS_WOMASK
        );
        FV_CH_DL_POLICY_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DL_POLICY_DOM[1:0],
          FV_CH_DL_POLICY_FULL[0],
          FV_CH_DL_POLICY_LOCK[0],
          FV_CH_DL_POLICY_RWMASK,
          FV_CH_DL_POLICY_W1CMASK,
          FV_CH_DL_POLICY_W1SMASK,
          FV_CH_DL_POLICY_WOMASK
        );
        FV_CH_WRR_WEIGHT_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_WRR_WEIGHT_DOM[1:0],
          FV_CH_WRR_WEIGHT_FULL[0],
          FV_CH_WRR_WEIGHT_LOCK[0],
          FV_CH_WRR_WEIGHT_RWMASK,
          FV_CH_WRR_WEIGHT_W1CMASK,
          FV_CH_WRR_WEIGHT_W1SMASK,
          FV_CH_WRR_WEIGHT_WOMASK
        );
        FV_CH_QOS_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_QOS_DOM[1:0],
          FV_CH_QOS_FULL[0],
          FV_CH_QOS_LOCK[0],
          FV_CH_QOS_RWMASK,
          FV_CH_QOS_W1CMASK,
          FV_CH_QOS_W1SMASK,
          FV_CH_QOS_WOMASK
        );
        FV_CH_DESC_BASE_LO_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DESC_BASE_LO_DOM[1:0],
          FV_CH_DESC_BASE_LO_FULL[0],
          FV_CH_DESC_BASE_LO_LOCK[0],
          FV_CH_DESC_BASE_LO_RWMASK,
          FV_CH_DESC_BASE_LO_W1CMASK,
          FV_CH_DESC_BASE_LO_W1SMASK,
          FV_CH_DESC_BASE_LO_WOMASK
        );
        FV_CH_DESC_BASE_HI_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DESC_BASE_HI_DOM[1:0],
          FV_CH_DESC_BASE_HI_FULL[0],
          FV_CH_DESC_BASE_HI_LOCK[0],
          FV_CH_DESC_BASE_HI_RWMASK,
          FV_CH_DESC_BASE_HI_W1CMASK,
          FV_CH_DESC_BASE_HI_W1SMASK,
          FV_CH_DESC_BASE_HI_WOMASK
        );
        FV_CH_DESC_SIZE_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DESC_SIZE_DOM[1:0],
          FV_CH_DESC_SIZE_FULL[0],
          FV_CH_DESC_SIZE_LOCK[0],
          FV_CH_DESC_SIZE_RWMASK,
          FV_CH_DESC_SIZE_W1CMASK,
          FV_CH_DESC_SIZE_W1SMASK,
          FV_CH_DESC_SIZE_WOMASK
        );
        FV_CH_DESC_HEAD_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DESC_HEAD_DOM[1:0],
          FV_CH_DESC_HEAD_FULL[0],
          FV_CH_DESC_HEAD_LOCK[0],
          FV_CH_DESC_HEAD_RWMASK,
          FV_CH_DESC_HEAD_W1CMASK,
          FV_CH_DESC_HEAD_W1SMASK,
          FV_CH_DESC_HEAD_WOMASK
        );
        FV_CH_DESC_TAIL_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_DESC_TAIL_DOM[1:0],
          FV_CH_DESC_TAIL_FULL[0],
          FV_CH_DESC_TAIL_LOCK[0],
          FV_CH_DESC_TAIL_RWMASK,
          FV_CH_DESC_TAIL_W1CMASK,
          FV_CH_DESC_TAIL_W1SMASK,
          FV_CH_DESC_TAIL_WOMASK
        );
        FV_CH_STG_BASE_LO_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STG_BASE_LO_DOM[1:0],
          FV_CH_STG_BASE_LO_FULL[0],
          FV_CH_STG_BASE_LO_LOCK[0],
          FV_CH_STG_BASE_LO_RWMASK,
          FV_CH_STG_BASE_LO_W1CMASK,
          FV_CH_STG_BASE_LO_W1SMASK,
          FV_CH_STG_BASE_LO_WOMASK
        );
        FV_CH_STG_BASE_HI_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STG_BASE_HI_DOM[1:0],
          FV_CH_STG_BASE_HI_FULL[0],
          FV_CH_STG_BASE_HI_LOCK[0],
          FV_CH_STG_BASE_HI_RWMASK,
          FV_CH_STG_BASE_HI_W1CMASK,
          FV_CH_STG_BASE_HI_W1SMASK,
          FV_CH_STG_BASE_HI_WOMASK
        );
        FV_CH_STG_SLOT_SIZE_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STG_SLOT_SIZE_DOM[1:0],
          FV_CH_STG_SLOT_SIZE_FULL[0],
          FV_CH_STG_SLOT_SIZE_LOCK[0],
          FV_CH_STG_SLOT_SIZE_RWMASK,
          FV_CH_STG_SLOT_SIZE_W1CMASK,
          FV_CH_STG_SLOT_SIZE_W1SMASK,
          FV_CH_STG_SLOT_SIZE_WOMASK
        );
        FV_CH_STG_SLOT_CNT_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STG_SLOT_CNT_DOM[1:0],
          FV_CH_STG_SLOT_CNT_FULL[0],
          FV_CH_STG_SLOT_CNT_LOCK[0],
          FV_CH_STG_SLOT_CNT_RWMASK,
          FV_CH_STG_SLOT_CNT_W1CMASK,
          FV_CH_STG_SLOT_CNT_W1SMASK,
          FV_CH_STG_SLOT_CNT_WOMASK
        );
        FV_CH_SAVE_BASE_LO_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_SAVE_BASE_LO_DOM[1:0],
          FV_CH_SAVE_BASE_LO_FULL[0],
          FV_CH_SAVE_BASE_LO_LOCK[0],
          FV_CH_SAVE_BASE_LO_RWMASK,
          FV_CH_SAVE_BASE_LO_W1CMASK,
          FV_CH_SAVE_BASE_LO_W1SMASK,
          FV_CH_SAVE_BASE_LO_WOMASK
        );
        FV_CH_SAVE_BASE_HI_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_SAVE_BASE_HI_DOM[1:0],
          FV_CH_SAVE_BASE_HI_FULL[0],
          FV_CH_SAVE_BASE_HI_LOCK[0],
          FV_CH_SAVE_BASE_HI_RWMASK,
          FV_CH_SAVE_BASE_HI_W1CMASK,
          FV_CH_SAVE_BASE_HI_W1SMASK,
          FV_CH_SAVE_BASE_HI_WOMASK
        );
        FV_CH_BS_BASE_LO_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_BS_BASE_LO_DOM[1:0],
          FV_CH_BS_BASE_LO_FULL[0],
          FV_CH_BS_BASE_LO_LOCK[0],
          FV_CH_BS_BASE_LO_RWMASK,
          FV_CH_BS_BASE_LO_W1CMASK,
          FV_CH_BS_BASE_LO_W1SMASK,
          FV_CH_BS_BASE_LO_WOMASK
        );
        FV_CH_BS_BASE_HI_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_BS_BASE_HI_DOM[1:0],
          FV_CH_BS_BASE_HI_FULL[0],
          FV_CH_BS_BASE_HI_LOCK[0],
          FV_CH_BS_BASE_HI_RWMASK,
          FV_CH_BS_BASE_HI_W1CMASK,
          FV_CH_BS_BASE_HI_W1SMASK,
          FV_CH_BS_BASE_HI_WOMASK
        );
        FV_CH_BS_SIZE_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_BS_SIZE_DOM[1:0],
          FV_CH_BS_SIZE_FULL[0],
          FV_CH_BS_SIZE_LOCK[0],
          FV_CH_BS_SIZE_RWMASK,
          FV_CH_BS_SIZE_W1CMASK,
          FV_CH_BS_SIZE_W1SMASK,
          FV_CH_BS_SIZE_WOMASK
        );
        FV_CH_BS_WR_PTR_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_BS_WR_PTR_DOM[1:0],
          FV_CH_BS_WR_PTR_FULL[0],
          FV_CH_BS_WR_PTR_LOCK[0],
          FV_CH_BS_WR_PTR_RWMASK,
          FV_CH_BS_WR_PTR_W1CMASK,
          FV_CH_BS_WR_PTR_W1SMASK,
          FV_CH_BS_WR_PTR_WOMASK
        );
        FV_CH_BS_RD_PTR_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_BS_RD_PTR_DOM[1:0],
          FV_CH_BS_RD_PTR_FULL[0],
          FV_CH_BS_RD_PTR_LOCK[0],
          FV_CH_BS_RD_PTR_RWMASK,
          FV_CH_BS_RD_PTR_W1CMASK,
          FV_CH_BS_RD_PTR_W1SMASK,
          FV_CH_BS_RD_PTR_WOMASK
        );
        FV_CH_STREAM_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_STREAM_DOM[1:0],
          FV_CH_STREAM_FULL[0],
          FV_CH_STREAM_LOCK[0],
          FV_CH_STREAM_RWMASK,
          FV_CH_STREAM_W1CMASK,
          FV_CH_STREAM_W1SMASK,
          FV_CH_STREAM_WOMASK
        );
        FV_CH_REG_RATE_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_REG_RATE_DOM[1:0],
          FV_CH_REG_RATE_FULL[0],
          FV_CH_REG_RATE_LOCK[0],
          FV_CH_REG_RATE_RWMASK,
          FV_CH_REG_RATE_W1CMASK,
          FV_CH_REG_RATE_W1SMASK,
          FV_CH_REG_RATE_WOMASK
        );
        FV_CH_REG_DEPTH_OFS[6:2]:
        ch_info_lo = ent(
          FV_CH_REG_DEPTH_DOM[1:0],
          FV_CH_REG_DEPTH_FULL[0],
          FV_CH_REG_DEPTH_LOCK[0],
          FV_CH_REG_DEPTH_RWMASK,
          FV_CH_REG_DEPTH_W1CMASK,
          FV_CH_REG_DEPTH_W1SMASK,
          FV_CH_REG_DEPTH_WOMASK
        );
        default: ch_info_lo = {INFO_W{1'b0}};
      endcase
    end
  endfunction

  function [INFO_W-1:0] ch_info_hi;
    input [4:0] ofs;
    begin
      case (ofs)

        FV_CH_RC_MODE_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_MODE_DOM[1:0],
          FV_CH_RC_MODE_FULL[0],
          FV_CH_RC_MODE_LOCK[0],
          FV_CH_RC_MODE_RWMASK,
          FV_CH_RC_MODE_W1CMASK,
          FV_CH_RC_MODE_W1SMASK,
          FV_CH_RC_MODE_WOMASK
        );
        FV_CH_RC_QP_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_QP_DOM[1:0],
          FV_CH_RC_QP_FULL[0],
          FV_CH_RC_QP_LOCK[0],
          FV_CH_RC_QP_RWMASK,
          FV_CH_RC_QP_W1CMASK,
          FV_CH_RC_QP_W1SMASK,
          FV_CH_RC_QP_WOMASK
        );
        FV_CH_RC_QP_LIMIT_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_QP_LIMIT_DOM[1:0],
          FV_CH_RC_QP_LIMIT_FULL[0],
          FV_CH_RC_QP_LIMIT_LOCK[0],
          FV_CH_RC_QP_LIMIT_RWMASK,
          FV_CH_RC_QP_LIMIT_W1CMASK,
          FV_CH_RC_QP_LIMIT_W1SMASK,
          FV_CH_RC_QP_LIMIT_WOMASK
        );
        FV_CH_RC_TGT_MB_I_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_TGT_MB_I_DOM[1:0],
          FV_CH_RC_TGT_MB_I_FULL[0],
          FV_CH_RC_TGT_MB_I_LOCK[0],
          FV_CH_RC_TGT_MB_I_RWMASK,
          FV_CH_RC_TGT_MB_I_W1CMASK,
          FV_CH_RC_TGT_MB_I_W1SMASK,
          FV_CH_RC_TGT_MB_I_WOMASK
        );
        FV_CH_RC_TGT_MB_P_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_TGT_MB_P_DOM[1:0],
          FV_CH_RC_TGT_MB_P_FULL[0],
          FV_CH_RC_TGT_MB_P_LOCK[0],
          FV_CH_RC_TGT_MB_P_RWMASK,
          FV_CH_RC_TGT_MB_P_W1CMASK,
          FV_CH_RC_TGT_MB_P_W1SMASK,
          FV_CH_RC_TGT_MB_P_WOMASK
        );
        FV_CH_RC_TGT_MB_B_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_TGT_MB_B_DOM[1:0],
          FV_CH_RC_TGT_MB_B_FULL[0],
          FV_CH_RC_TGT_MB_B_LOCK[0],
          FV_CH_RC_TGT_MB_B_RWMASK,
          FV_CH_RC_TGT_MB_B_W1CMASK,
          FV_CH_RC_TGT_MB_B_W1SMASK,
          FV_CH_RC_TGT_MB_B_WOMASK
        );
        FV_CH_RC_GAIN_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_RC_GAIN_DOM[1:0],
          FV_CH_RC_GAIN_FULL[0],
          FV_CH_RC_GAIN_LOCK[0],
          FV_CH_RC_GAIN_RWMASK,
          FV_CH_RC_GAIN_W1CMASK,
          FV_CH_RC_GAIN_W1SMASK,
          FV_CH_RC_GAIN_WOMASK
        );
        FV_CH_ERR_ADDR_LO_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_ERR_ADDR_LO_DOM[1:0],
          FV_CH_ERR_ADDR_LO_FULL[0],
          FV_CH_ERR_ADDR_LO_LOCK[0],
          FV_CH_ERR_ADDR_LO_RWMASK,
          FV_CH_ERR_ADDR_LO_W1CMASK,
          FV_CH_ERR_ADDR_LO_W1SMASK,
          FV_CH_ERR_ADDR_LO_WOMASK
        );
        FV_CH_ERR_ADDR_HI_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_ERR_ADDR_HI_DOM[1:0],
          FV_CH_ERR_ADDR_HI_FULL[0],
          FV_CH_ERR_ADDR_HI_LOCK[0],
          FV_CH_ERR_ADDR_HI_RWMASK,
          FV_CH_ERR_ADDR_HI_W1CMASK,
          FV_CH_ERR_ADDR_HI_W1SMASK,
          FV_CH_ERR_ADDR_HI_WOMASK
        );
        FV_CH_ERR_INFO_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_ERR_INFO_DOM[1:0],
          FV_CH_ERR_INFO_FULL[0],
          FV_CH_ERR_INFO_LOCK[0],
          FV_CH_ERR_INFO_RWMASK,
          FV_CH_ERR_INFO_W1CMASK,
          FV_CH_ERR_INFO_W1SMASK,
          FV_CH_ERR_INFO_WOMASK
        );
        FV_CH_REF_BYTES_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_REF_BYTES_DOM[1:0],
          FV_CH_REF_BYTES_FULL[0],
          FV_CH_REF_BYTES_LOCK[0],
          FV_CH_REF_BYTES_RWMASK,
          FV_CH_REF_BYTES_W1CMASK,
          FV_CH_REF_BYTES_W1SMASK,
          FV_CH_REF_BYTES_WOMASK
        );
        FV_CH_DL_MISS_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_DL_MISS_DOM[1:0],
          FV_CH_DL_MISS_FULL[0],
          FV_CH_DL_MISS_LOCK[0],
          FV_CH_DL_MISS_RWMASK,
          FV_CH_DL_MISS_W1CMASK,
          FV_CH_DL_MISS_W1SMASK,
          FV_CH_DL_MISS_WOMASK
        );
        FV_CH_INT_STATUS_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_INT_STATUS_DOM[1:0],
          FV_CH_INT_STATUS_FULL[0],
          FV_CH_INT_STATUS_LOCK[0],
          FV_CH_INT_STATUS_RWMASK,
          FV_CH_INT_STATUS_W1CMASK,
          FV_CH_INT_STATUS_W1SMASK,
          FV_CH_INT_STATUS_WOMASK
        );
        FV_CH_INT_ENABLE_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_INT_ENABLE_DOM[1:0],
          FV_CH_INT_ENABLE_FULL[0],
          FV_CH_INT_ENABLE_LOCK[0],
          FV_CH_INT_ENABLE_RWMASK,
          FV_CH_INT_ENABLE_W1CMASK,
          FV_CH_INT_ENABLE_W1SMASK,
          FV_CH_INT_ENABLE_WOMASK
        );
        FV_CH_INT_SET_OFS[6:2]:
        ch_info_hi = ent(
          FV_CH_INT_SET_DOM[1:0],
          FV_CH_INT_SET_FULL[0],
          FV_CH_INT_SET_LOCK[0],
          FV_CH_INT_SET_RWMASK,
          FV_CH_INT_SET_W1CMASK,
          FV_CH_INT_SET_W1SMASK,
          FV_CH_INT_SET_WOMASK
        );
        default: ch_info_hi = {INFO_W{1'b0}};
      endcase
    end
  endfunction

  wire [INFO_W-1:0] info = dec_glb ? glb_info(
    dec_ofs
  ) : (dec_ofs[5] ? ch_info_hi(
    dec_ofs[4:0]
  ) : ch_info_lo(
    dec_ofs[4:0]
  ));

  assign dec_hit   = info[68];
  assign dec_dom   = info[67:66];
  assign dec_full  = info[65];
  assign dec_lock  = info[64];
  assign dec_rw    = info[63:32];
  assign dec_wmask = info[31:0];

endmodule
