// fv_sch_regs_apb: APB-domain copy of the shadow registers (doc/registers.rst, domain shadow).
// Function: holds CTRL, TIMER_PRESCALE and the shadow registers of every channel at their reset
//   values from fv_regs.vh, masked by their RW masks; CTRL.SOFT_RST and CH_ABORT.ABORT (W1S) as
//   set/clear bits. A commit (cw_valid) applies a write the core domain has acknowledged
//   without error, with the side effects the core copy applies in the same way: a CH_ABORT
//   write with ABORT = 1 clears CH_CTRL.EN, a CTRL write with SOFT_RST = 1 clears CTRL.EN and
//   every CH_CTRL.EN, a CH_DESC_SIZE write clears CH_DESC_HEAD, a CH_BS_SIZE write clears
//   CH_BS_RD_PTR. While SOFT_RST reads 1, CTRL.EN stays 0. An ABORT_DONE event clears the
//   channel's ABORT; the soft-reset-done event clears SOFT_RST and every ABORT.
// Read port: combinational word of the register at (rd_glb, rd_ch, rd_ofs) and the setup state
//   of channel rd_ch that the write checks need.
// Latency: a commit is visible on the read port in the next cycle.
// Handshakes: none (cw_valid, abort_done and srst_done are one-cycle pulses).
module fv_sch_regs_apb #(
  parameter integer NUM_CH = 8,  // channels, 1 to 8
  parameter integer CH_W   = 3,  // channel index width, max(1, clog2(NUM_CH))
  parameter integer FME_EN = 1   // 1: fractional search is built (CTRL.FME_EN writable)
) (
  // APB clock domain
  input  wire              clk,              // PCLK
  input  wire              rst_n,            // APB reset, active low, asynchronous
  // Read port (address of the access in its setup phase)
  input  wire              rd_glb,           // global block
  input  wire [  CH_W-1:0] rd_ch,            // channel of a channel block
  input  wire [       5:0] rd_ofs,           // word offset in the block
  output wire              rd_hit,           // the address is a shadow register held here
  output wire [      31:0] rd_word,          // its value
  output wire              rd_ch_en,         // CH_CTRL.EN of channel rd_ch
  output wire [      15:0] rd_desc_entries,  // CH_DESC_SIZE.ENTRIES of channel rd_ch
  output wire [      27:0] rd_bs_bytes,      // CH_BS_SIZE in bytes of channel rd_ch
  output wire              rd_setup_ok,      // channel rd_ch setup allows CH_CTRL.EN = 1
  // Commit of an acknowledged shadow write (merged value, disabled lanes and W1S bits as 0)
  input  wire              cw_valid,
  input  wire              cw_glb,
  input  wire [  CH_W-1:0] cw_ch,
  input  wire [       5:0] cw_ofs,
  input  wire [      31:0] cw_data,
  // Completion events from the interrupt block
  input  wire [NUM_CH-1:0] abort_done,       // ABORT_DONE cause of channel n arrived
  input  wire              srst_done,        // soft reset complete
  // Levels for the APB slave and the interrupt block
  output wire              soft_rst,         // CTRL.SOFT_RST reads 1
  output wire              irq_en            // CTRL.IRQ_EN
);

  `include "fv_regs.vh"

  // ---------------------------------------------------------------- shadow register table
  // Channel shadow registers other than CH_ABORT, index r at [r * W +: W].
  localparam integer NSH = 29;
  localparam integer I_CTRL = 0;
  localparam integer I_DSIZE = 7;
  localparam integer I_HEAD = 8;
  localparam integer I_SSIZE = 11;
  localparam integer I_SCNT = 12;
  localparam integer I_BSIZE = 17;
  localparam integer I_RDPTR = 18;
  localparam [NSH*6-1:0] SH_OFS = {
    FV_CH_RC_GAIN_OFS[7:2],
    FV_CH_RC_TGT_MB_B_OFS[7:2],
    FV_CH_RC_TGT_MB_P_OFS[7:2],
    FV_CH_RC_TGT_MB_I_OFS[7:2],
    FV_CH_RC_QP_LIMIT_OFS[7:2],
    FV_CH_RC_QP_OFS[7:2],
    FV_CH_RC_MODE_OFS[7:2],
    FV_CH_REG_DEPTH_OFS[7:2],
    FV_CH_REG_RATE_OFS[7:2],
    FV_CH_STREAM_OFS[7:2],
    FV_CH_BS_RD_PTR_OFS[7:2],
    FV_CH_BS_SIZE_OFS[7:2],
    FV_CH_BS_BASE_HI_OFS[7:2],
    FV_CH_BS_BASE_LO_OFS[7:2],
    FV_CH_SAVE_BASE_HI_OFS[7:2],
    FV_CH_SAVE_BASE_LO_OFS[7:2],
    FV_CH_STG_SLOT_CNT_OFS[7:2],
    FV_CH_STG_SLOT_SIZE_OFS[7:2],
    FV_CH_STG_BASE_HI_OFS[7:2],
    FV_CH_STG_BASE_LO_OFS[7:2],
    FV_CH_DESC_HEAD_OFS[7:2],
    FV_CH_DESC_SIZE_OFS[7:2],
    FV_CH_DESC_BASE_HI_OFS[7:2],
    FV_CH_DESC_BASE_LO_OFS[7:2],
    FV_CH_QOS_OFS[7:2],
    FV_CH_WRR_WEIGHT_OFS[7:2],
    FV_CH_DL_POLICY_OFS[7:2],
    FV_CH_CLASS_OFS[7:2],
    FV_CH_CTRL_OFS[7:2]
  };
  localparam [NSH*32-1:0] SH_RW = {
    FV_CH_RC_GAIN_RWMASK,
    FV_CH_RC_TGT_MB_B_RWMASK,
    FV_CH_RC_TGT_MB_P_RWMASK,
    FV_CH_RC_TGT_MB_I_RWMASK,
    FV_CH_RC_QP_LIMIT_RWMASK,
    FV_CH_RC_QP_RWMASK,
    FV_CH_RC_MODE_RWMASK,
    FV_CH_REG_DEPTH_RWMASK,
    FV_CH_REG_RATE_RWMASK,
    FV_CH_STREAM_RWMASK,
    FV_CH_BS_RD_PTR_RWMASK,
    FV_CH_BS_SIZE_RWMASK,
    FV_CH_BS_BASE_HI_RWMASK,
    FV_CH_BS_BASE_LO_RWMASK,
    FV_CH_SAVE_BASE_HI_RWMASK,
    FV_CH_SAVE_BASE_LO_RWMASK,
    FV_CH_STG_SLOT_CNT_RWMASK,
    FV_CH_STG_SLOT_SIZE_RWMASK,
    FV_CH_STG_BASE_HI_RWMASK,
    FV_CH_STG_BASE_LO_RWMASK,
    FV_CH_DESC_HEAD_RWMASK,
    FV_CH_DESC_SIZE_RWMASK,
    FV_CH_DESC_BASE_HI_RWMASK,
    FV_CH_DESC_BASE_LO_RWMASK,
    FV_CH_QOS_RWMASK,
    FV_CH_WRR_WEIGHT_RWMASK,
    FV_CH_DL_POLICY_RWMASK,
    FV_CH_CLASS_RWMASK,
    FV_CH_CTRL_RWMASK
  };
  localparam [NSH*32-1:0] SH_RST = {
    FV_CH_RC_GAIN_RST,
    FV_CH_RC_TGT_MB_B_RST,
    FV_CH_RC_TGT_MB_P_RST,
    FV_CH_RC_TGT_MB_I_RST,
    FV_CH_RC_QP_LIMIT_RST,
    FV_CH_RC_QP_RST,
    FV_CH_RC_MODE_RST,
    FV_CH_REG_DEPTH_RST,
    FV_CH_REG_RATE_RST,
    FV_CH_STREAM_RST,
    FV_CH_BS_RD_PTR_RST,
    FV_CH_BS_SIZE_RST,
    FV_CH_BS_BASE_HI_RST,
    FV_CH_BS_BASE_LO_RST,
    FV_CH_SAVE_BASE_HI_RST,
    FV_CH_SAVE_BASE_LO_RST,
    FV_CH_STG_SLOT_CNT_RST,
    FV_CH_STG_SLOT_SIZE_RST,
    FV_CH_STG_BASE_HI_RST,
    FV_CH_STG_BASE_LO_RST,
    FV_CH_DESC_HEAD_RST,
    FV_CH_DESC_SIZE_RST,
    FV_CH_DESC_BASE_HI_RST,
    FV_CH_DESC_BASE_LO_RST,
    FV_CH_QOS_RST,
    FV_CH_WRR_WEIGHT_RST,
    FV_CH_DL_POLICY_RST,
    FV_CH_CLASS_RST,
    FV_CH_CTRL_RST
  };

  // CTRL.FME_EN reads 0 and ignores writes when the configuration has no fractional unit.
  localparam [31:0] FME_MASK = (FME_EN != 0) ? 32'h0 : (32'h1 << FV_CTRL_FME_EN_LSB);
  localparam [31:0] CTRL_RW = FV_CTRL_RWMASK & ~FME_MASK;
  localparam [31:0] CTRL_EN_BIT = 32'h1 << FV_CTRL_EN_LSB;
  localparam [5:0] O_CTRL = FV_CTRL_OFS[7:2];
  localparam [5:0] O_TDIV = FV_TIMER_PRESCALE_OFS[7:2];
  localparam [5:0] O_ABORT = FV_CH_ABORT_OFS[7:2];
  localparam [4:0] SLOT_CNT_MIN = 5'd4;  // CH_STG_SLOT_CNT legal for CH_CTRL.EN: 4 to 16
  localparam [4:0] SLOT_CNT_MAX = 5'd16;
  localparam [15:0] DESC_SIZE_MIN = 16'd2;  // CH_DESC_SIZE legal for CH_CTRL.EN: 2 or more

  // ---------------------------------------------------------------- global registers
  reg  [31:0] ctrl_q;  // CTRL RW bits
  reg         srst_q;  // CTRL.SOFT_RST
  reg  [31:0] tdiv_q;  // TIMER_PRESCALE
  wire        cw_ctrl = cw_valid && cw_glb && (cw_ofs == O_CTRL);
  wire        cw_tdiv = cw_valid && cw_glb && (cw_ofs == O_TDIV);
  wire        srst_set = cw_ctrl && cw_data[FV_CTRL_SOFT_RST_LSB];

  // A soft reset clears CTRL.EN; while it runs, a CTRL write keeps EN at 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= FV_CTRL_RST & CTRL_RW;
    end else if (cw_ctrl) begin
      ctrl_q <= cw_data & CTRL_RW & ((srst_set || srst_q) ? ~CTRL_EN_BIT : 32'hFFFFFFFF);
    end
  end

  // A completion and a new request in the same cycle: the request wins (its own completion
  // follows).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q <= 1'b0;
    end else if (srst_set) begin
      srst_q <= 1'b1;
    end else if (srst_done) begin
      srst_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdiv_q <= FV_TIMER_PRESCALE_RST & FV_TIMER_PRESCALE_RWMASK;
    end else if (cw_tdiv) begin
      tdiv_q <= cw_data & FV_TIMER_PRESCALE_RWMASK;
    end
  end

  assign soft_rst = srst_q;
  assign irq_en   = ctrl_q[FV_CTRL_IRQ_EN_LSB];

  // ---------------------------------------------------------------- channel registers
  wire [NUM_CH*NSH*32-1:0] sh_flat;  // word r of channel c at [(c * NSH + r) * 32 +: 32]
  wire [       NUM_CH-1:0] abort_flat;  // CH_ABORT.ABORT per channel
  wire [       NUM_CH-1:0] setup_ok_flat;  // CH_CTRL.EN may be set, per channel

  genvar c;
  genvar r;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      wire cw_sel = cw_valid && !cw_glb && (cw_ch == c);
      wire cw_abort = cw_sel && (cw_ofs == O_ABORT) && cw_data[FV_CH_ABORT_ABORT_LSB];
      wire cw_dsize = cw_sel && (cw_ofs == SH_OFS[I_DSIZE*6+:6]);
      wire cw_bsize = cw_sel && (cw_ofs == SH_OFS[I_BSIZE*6+:6]);
      reg  abort_q;

      for (r = 0; r < NSH; r = r + 1) begin : g_reg
        wire [31:0] rw = SH_RW[r*32+:32];
        wire we = cw_sel && (cw_ofs == SH_OFS[r*6+:6]);
        // Hardware clears: EN on abort and soft reset, HEAD with the ring size, RD_PTR with
        // the bitstream ring size.
        wire        clr = ((r == I_CTRL) && (cw_abort || srst_set)) ||
                          ((r == I_HEAD) && cw_dsize) || ((r == I_RDPTR) && cw_bsize);
        reg [31:0] word_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= SH_RST[r*32+:32] & rw;
          end else if (clr) begin
            word_q <= 32'd0;
          end else if (we) begin
            word_q <= cw_data & rw & ((r == I_CTRL && srst_q) ? ~CTRL_EN_BIT : 32'hFFFFFFFF);
          end
        end

        assign sh_flat[(c*NSH+r)*32+:32] = word_q;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          abort_q <= 1'b0;
        end else if (cw_abort) begin
          abort_q <= 1'b1;
        end else if (abort_done[c] || srst_done) begin
          abort_q <= 1'b0;
        end
      end

      assign abort_flat[c] = abort_q;

      // Setup checks of CH_CTRL.EN = 1 (doc/registers.rst, PSLVERR).
      wire [31:0] w_ssize = g_reg[I_SSIZE].word_q;
      wire [31:0] w_bsize = g_reg[I_BSIZE].word_q;
      wire [FV_CH_DESC_SIZE_ENTRIES_W-1:0] entries =
          g_reg[I_DSIZE].word_q[FV_CH_DESC_SIZE_ENTRIES_LSB+:FV_CH_DESC_SIZE_ENTRIES_W];
      wire [FV_CH_STG_SLOT_CNT_COUNT_W-1:0] slots =
          g_reg[I_SCNT].word_q[FV_CH_STG_SLOT_CNT_COUNT_LSB+:FV_CH_STG_SLOT_CNT_COUNT_W];
      assign setup_ok_flat[c] = (entries >= DESC_SIZE_MIN) && (slots >= SLOT_CNT_MIN) &&
          (slots <= SLOT_CNT_MAX) && (w_ssize != 32'd0) && (w_bsize != 32'd0);
    end
  endgenerate

  // ---------------------------------------------------------------- read port
  // Channel select as AND-OR over the present channels (rd_ch beyond NUM_CH selects nothing).
  reg     [NSH*32-1:0] rd_ch_words;
  reg                  rd_abort;
  reg                  rd_setup;
  integer              k;

  always @(*) begin
    rd_ch_words = {NSH * 32{1'b0}};
    rd_abort    = 1'b0;
    rd_setup    = 1'b0;
    for (k = 0; k < NUM_CH; k = k + 1) begin
      if (rd_ch == k[CH_W-1:0]) begin
        rd_ch_words = rd_ch_words | sh_flat[k*NSH*32+:NSH*32];
        rd_abort    = rd_abort | abort_flat[k];
        rd_setup    = rd_setup | setup_ok_flat[k];
      end
    end
  end

  // Register select inside the block.
  reg     [31:0] rd_ch_word;
  reg            rd_ch_hit;
  integer        m;

  always @(*) begin
    rd_ch_word = 32'd0;
    rd_ch_hit  = 1'b0;
    for (m = 0; m < NSH; m = m + 1) begin
      if (rd_ofs == SH_OFS[m*6+:6]) begin
        rd_ch_word = rd_ch_word | rd_ch_words[m*32+:32];
        rd_ch_hit  = 1'b1;
      end
    end
    if (rd_ofs == O_ABORT) begin
      rd_ch_word = {31'd0, rd_abort} << FV_CH_ABORT_ABORT_LSB;
      rd_ch_hit  = 1'b1;
    end
  end

  wire        rd_glb_ctrl = (rd_ofs == O_CTRL);
  wire        rd_glb_tdiv = (rd_ofs == O_TDIV);
  wire [31:0] ctrl_word = ctrl_q | ({31'd0, srst_q} << FV_CTRL_SOFT_RST_LSB);

  assign rd_hit = rd_glb ? (rd_glb_ctrl || rd_glb_tdiv) : rd_ch_hit;
  assign rd_word = rd_glb ? ((rd_glb_ctrl ? ctrl_word : 32'd0) | (rd_glb_tdiv ? tdiv_q : 32'd0)) :
      rd_ch_word;

  wire [31:0] rd_w_ctrl = rd_ch_words[I_CTRL*32+:32];
  wire [31:0] rd_w_dsize = rd_ch_words[I_DSIZE*32+:32];
  wire [31:0] rd_w_bsize = rd_ch_words[I_BSIZE*32+:32];

  assign rd_ch_en        = rd_w_ctrl[FV_CH_CTRL_EN_LSB];
  assign rd_desc_entries = rd_w_dsize[FV_CH_DESC_SIZE_ENTRIES_LSB+:16];
  assign rd_bs_bytes     = rd_w_bsize[27:0];
  assign rd_setup_ok     = rd_setup;

  // Bits outside the read fields (always zero through the masks).
  wire regs_apb_unused = &{1'b0, rd_w_ctrl, rd_w_dsize, rd_w_bsize, 1'b0};

endmodule
