// fv_sch_regs_copy_model: reference model of the core-domain register copies, written from
// doc/sched_regs.rst (applying a write in the core) and the register map (doc/registers.rst;
// offsets, fields and reset values as the fv_regs_pkg constants). It holds the last word
// applied to every register of the global block and of each channel block, with the side
// effects of the specification: CH_ABORT with ABORT = 1 clears CH_CTRL.EN; CTRL with
// SOFT_RST = 1 clears CTRL.EN and every CH_CTRL.EN, and an enable written while SOFT_RST reads
// 1 stays 0; CH_DESC_SIZE clears CH_DESC_HEAD; CH_BS_SIZE clears CH_BS_RD_PTR. The write pulses
// are high in the cycle after the write is applied. Included in the testbench module, which
// imports fv_regs_pkg.
class fv_sch_regs_copy_model #(
  int NUM_CH = 2
);
  bit [31:0] glb[64];  // global block words, by offset / 4
  bit [31:0] chw[NUM_CH][64];  // channel block words
  bit tdiv_wr;  // pulses visible in the current cycle
  bit [NUM_CH-1:0] abort;
  bit [NUM_CH-1:0] dsize_wr;
  bit [NUM_CH-1:0] bsize_wr;
  bit [NUM_CH-1:0] depth_wr;
  bit [NUM_CH-1:0] err_clr;

  // Word index of a register offset
  function int wi(bit [15:0] ofs);
    return int'(ofs[15:2]);
  endfunction

  // Reset values of the registers that the core copies
  function void reset();
    foreach (glb[i]) glb[i] = '0;
    glb[wi(FV_CTRL_OFS)]           = FV_CTRL_RST;
    glb[wi(FV_TIMER_PRESCALE_OFS)] = FV_TIMER_PRESCALE_RST;
    for (int c = 0; c < NUM_CH; c++) begin
      foreach (chw[c][i]) chw[c][i] = '0;
      chw[c][wi(FV_CH_CTRL_OFS)]          = FV_CH_CTRL_RST;
      chw[c][wi(FV_CH_CLASS_OFS)]         = FV_CH_CLASS_RST;
      chw[c][wi(FV_CH_DL_POLICY_OFS)]     = FV_CH_DL_POLICY_RST;
      chw[c][wi(FV_CH_WRR_WEIGHT_OFS)]    = FV_CH_WRR_WEIGHT_RST;
      chw[c][wi(FV_CH_QOS_OFS)]           = FV_CH_QOS_RST;
      chw[c][wi(FV_CH_DESC_BASE_LO_OFS)]  = FV_CH_DESC_BASE_LO_RST;
      chw[c][wi(FV_CH_DESC_BASE_HI_OFS)]  = FV_CH_DESC_BASE_HI_RST;
      chw[c][wi(FV_CH_DESC_SIZE_OFS)]     = FV_CH_DESC_SIZE_RST;
      chw[c][wi(FV_CH_DESC_HEAD_OFS)]     = FV_CH_DESC_HEAD_RST;
      chw[c][wi(FV_CH_STG_BASE_LO_OFS)]   = FV_CH_STG_BASE_LO_RST;
      chw[c][wi(FV_CH_STG_BASE_HI_OFS)]   = FV_CH_STG_BASE_HI_RST;
      chw[c][wi(FV_CH_STG_SLOT_SIZE_OFS)] = FV_CH_STG_SLOT_SIZE_RST;
      chw[c][wi(FV_CH_STG_SLOT_CNT_OFS)]  = FV_CH_STG_SLOT_CNT_RST;
      chw[c][wi(FV_CH_SAVE_BASE_LO_OFS)]  = FV_CH_SAVE_BASE_LO_RST;
      chw[c][wi(FV_CH_SAVE_BASE_HI_OFS)]  = FV_CH_SAVE_BASE_HI_RST;
      chw[c][wi(FV_CH_BS_BASE_LO_OFS)]    = FV_CH_BS_BASE_LO_RST;
      chw[c][wi(FV_CH_BS_BASE_HI_OFS)]    = FV_CH_BS_BASE_HI_RST;
      chw[c][wi(FV_CH_BS_SIZE_OFS)]       = FV_CH_BS_SIZE_RST;
      chw[c][wi(FV_CH_BS_RD_PTR_OFS)]     = FV_CH_BS_RD_PTR_RST;
      chw[c][wi(FV_CH_STREAM_OFS)]        = FV_CH_STREAM_RST;
      chw[c][wi(FV_CH_REG_RATE_OFS)]      = FV_CH_REG_RATE_RST;
      chw[c][wi(FV_CH_REG_DEPTH_OFS)]     = FV_CH_REG_DEPTH_RST;
      chw[c][wi(FV_CH_RC_MODE_OFS)]       = FV_CH_RC_MODE_RST;
      chw[c][wi(FV_CH_RC_QP_OFS)]         = FV_CH_RC_QP_RST;
      chw[c][wi(FV_CH_RC_QP_LIMIT_OFS)]   = FV_CH_RC_QP_LIMIT_RST;
      chw[c][wi(FV_CH_RC_TGT_MB_I_OFS)]   = FV_CH_RC_TGT_MB_I_RST;
      chw[c][wi(FV_CH_RC_TGT_MB_P_OFS)]   = FV_CH_RC_TGT_MB_P_RST;
      chw[c][wi(FV_CH_RC_TGT_MB_B_OFS)]   = FV_CH_RC_TGT_MB_B_RST;
      chw[c][wi(FV_CH_RC_GAIN_OFS)]       = FV_CH_RC_GAIN_RST;
    end
    clear_pulses();
  endfunction

  function void clear_pulses();
    tdiv_wr  = 1'b0;
    abort    = '0;
    dsize_wr = '0;
    bsize_wr = '0;
    depth_wr = '0;
    err_clr  = '0;
  endfunction

  // One applied write (at most one per cycle); soft_rst is CTRL.SOFT_RST as the core reads it.
  // Called once per cycle, write or not: the pulses of the last cycle end.
  function void cycle(bit valid, bit is_glb, int ch, int word, bit [31:0] data, bit soft_rst);
    clear_pulses();
    if (!valid) return;
    if (is_glb) begin
      glb[word] = data;
      if (word == wi(FV_CTRL_OFS)) begin
        if (data[FV_CTRL_SOFT_RST_LSB]) begin
          glb[word][FV_CTRL_EN_LSB] = 1'b0;
          for (int c = 0; c < NUM_CH; c++) chw[c][wi(FV_CH_CTRL_OFS)][FV_CH_CTRL_EN_LSB] = 1'b0;
        end
        if (soft_rst) glb[word][FV_CTRL_EN_LSB] = 1'b0;
      end
      if (word == wi(FV_TIMER_PRESCALE_OFS)) tdiv_wr = 1'b1;
      return;
    end
    if (word == wi(FV_CH_ABORT_OFS)) begin
      if (data[FV_CH_ABORT_ABORT_LSB]) begin
        chw[ch][wi(FV_CH_CTRL_OFS)][FV_CH_CTRL_EN_LSB] = 1'b0;
        abort[ch]                                      = 1'b1;
      end
      return;
    end
    if (word == wi(FV_CH_ERR_INFO_OFS)) begin
      if (data[FV_CH_ERR_INFO_VALID_LSB]) err_clr[ch] = 1'b1;
      return;
    end
    chw[ch][word] = data;
    if (word == wi(FV_CH_CTRL_OFS) && soft_rst) chw[ch][word][FV_CH_CTRL_EN_LSB] = 1'b0;
    if (word == wi(FV_CH_DESC_SIZE_OFS)) begin
      chw[ch][wi(FV_CH_DESC_HEAD_OFS)] = '0;
      dsize_wr[ch]                     = 1'b1;
    end
    if (word == wi(FV_CH_BS_SIZE_OFS)) begin
      chw[ch][wi(FV_CH_BS_RD_PTR_OFS)] = '0;
      bsize_wr[ch]                     = 1'b1;
    end
    if (word == wi(FV_CH_REG_DEPTH_OFS)) depth_wr[ch] = 1'b1;
  endfunction

  // Bits lsb .. lsb + width - 1 of a word
  function bit [31:0] mask(int lsb, int width);
    bit [63:0] m;
    m = ((64'd1 << width) - 64'd1) << lsb;
    return m[31:0];
  endfunction

  // Field value (LSB at bit 0) of a channel register
  function bit [31:0] field(int ch, bit [15:0] ofs, int lsb, int width);
    return (chw[ch][wi(ofs)] & mask(lsb, width)) >> lsb;
  endfunction

  // Field bits in place (a byte size or address whose low bits the register cannot hold)
  function bit [31:0] in_place(int ch, bit [15:0] ofs, int lsb, int width);
    return chw[ch][wi(ofs)] & mask(lsb, width);
  endfunction

  // A 40-bit byte address from its LO (bits 31:0, aligned) and HI (bits 39:32) registers
  function bit [39:0] address(int ch, bit [15:0] lo_ofs, int lo_lsb, int lo_w, bit [15:0] hi_ofs);
    bit [31:0] hi;
    hi = field(ch, hi_ofs, 0, 8);
    return {hi[7:0], in_place(ch, lo_ofs, lo_lsb, lo_w)};
  endfunction

  function bit [31:0] gfield(bit [15:0] ofs, int lsb, int width);
    return (glb[wi(ofs)] & mask(lsb, width)) >> lsb;
  endfunction
endclass
