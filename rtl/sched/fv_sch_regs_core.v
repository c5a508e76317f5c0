// fv_sch_regs_core: core-domain service of register requests, and the soft-reset sequencer.
// Function: takes one request at a time from the APB-to-core crossing ({wr, glb, ch, ofs,
//   data}); checks the lock rule against CH_STATUS.BUSY and CH_CTRL.EN of the channel, and
//   refuses a CH_CTRL write that sets EN while BUSY is 1; applies a write to the shadow copies
//   (fv_sch_regs_copy) or, for CH_ERR_INFO, its W1C bit; reads a core-domain register from the
//   command processor's sch_stat_* values; and returns
//   {err, rdata} through the core-to-APB crossing. A write of CTRL with SOFT_RST = 1 starts
//   the soft reset: sch_reg_soft_rst rises; once the command processor and the memory port
//   have been idle for SRST_IDLE cycles in a row, sch_srst_req (a register, the reset request
//   of the core units and the AXI domain) is high for SRST_HOLD cycles; SRST_WAKE cycles after
//   its release the sequencer reports completion (srst_done) and sch_reg_soft_rst falls.
// States: IDLE (take a request), CHK (lock check, read decode), EXEC (write applied, read data
//   selected and registered), RSP (response offered until the crossing takes it).
// Latency: request taken to response offered 3 cycles.
// Handshakes: req and rsp valid/ready (crossing sides); the rest are levels and pulses.
module fv_sch_regs_core #(
  parameter integer NUM_CH    = 8,   // channels, 1 to 8
  parameter integer CH_W      = 3,   // channel index width
  parameter integer ADDR_W    = 40,  // memory address width, 32 to 40
  parameter integer REQ_W     = 43,  // request payload {wr, glb, ch, ofs, data}
  parameter integer RSP_W     = 33,  // response payload {err, rdata}
  parameter integer SRST_IDLE = 4,   // idle cycles in a row before the soft reset is applied
  parameter integer SRST_HOLD = 8,   // cycles the soft reset request is held
  parameter integer SRST_WAKE = 16   // cycles after its release before completion
) (
  // Core clock domain
  input  wire                     clk,                   // core clock
  input  wire                     rst_n,                 // hard core reset, active low, async
  // Requests from the APB domain, responses to it
  input  wire                     req_valid,
  output wire                     req_ready,
  input  wire [        REQ_W-1:0] req_data,
  output wire                     rsp_valid,
  input  wire                     rsp_ready,
  output wire [        RSP_W-1:0] rsp_data,
  // Applied write to the shadow copies
  output wire                     wr_valid,
  output wire                     wr_glb,
  output wire [         CH_W-1:0] wr_ch,
  output wire [              5:0] wr_ofs,
  output wire [             31:0] wr_data,
  input  wire [       NUM_CH-1:0] ch_en,                 // CH_CTRL.EN copies
  // Core-domain register values (command processor, memory port)
  input  wire [             31:0] sch_stat_tick,
  input  wire                     sch_stat_idle,
  input  wire                     mem_idle,
  input  wire [    NUM_CH*16-1:0] sch_stat_tail,
  input  wire [       NUM_CH-1:0] sch_stat_busy,
  input  wire [       NUM_CH-1:0] sch_stat_need_idr,
  input  wire [       NUM_CH-1:0] sch_stat_ring_stall,
  input  wire [       NUM_CH-1:0] sch_stat_desc_empty,
  input  wire [       NUM_CH-1:0] sch_stat_preempted,
  input  wire [     NUM_CH*8-1:0] sch_stat_last_status,
  input  wire [    NUM_CH*16-1:0] sch_stat_last_desc,
  input  wire [    NUM_CH*28-1:0] sch_stat_bs_wr_ptr,
  input  wire [NUM_CH*ADDR_W-1:0] sch_stat_err_addr,
  input  wire [     NUM_CH*4-1:0] sch_stat_err_cli,
  input  wire [     NUM_CH*2-1:0] sch_stat_err_resp,
  input  wire [       NUM_CH-1:0] sch_stat_err_wr,
  input  wire [       NUM_CH-1:0] sch_stat_err_vld,
  input  wire [    NUM_CH*32-1:0] sch_stat_ref_bytes,
  input  wire [    NUM_CH*16-1:0] sch_stat_dl_miss,
  // Soft reset
  output wire                     sch_reg_soft_rst,      // CTRL.SOFT_RST reads 1
  output wire                     sch_srst_req,          // reset request (register)
  output wire                     srst_done              // pulse: soft reset complete
);

  `include "fv_regs.vh"

  localparam [1:0] CS_IDLE = 2'd0;
  localparam [1:0] CS_CHK = 2'd1;
  localparam [1:0] CS_EXEC = 2'd2;
  localparam [1:0] CS_RSP = 2'd3;
  localparam [1:0] SR_IDLE = 2'd0;
  localparam [1:0] SR_DRAIN = 2'd1;
  localparam [1:0] SR_HOLD = 2'd2;
  localparam [1:0] SR_WAKE = 2'd3;
  localparam integer SRST_CNT_W = 5;
  localparam integer NRD = 10;  // core-domain registers
  localparam integer R_GSTATUS = 0;
  localparam integer R_TIMER = 1;
  localparam integer R_STATUS = 2;
  localparam integer R_TAIL = 3;
  localparam integer R_WRPTR = 4;
  localparam integer R_EALO = 5;
  localparam integer R_EAHI = 6;
  localparam integer R_EINFO = 7;
  localparam integer R_REFB = 8;
  localparam integer R_DLMISS = 9;

  // Elaboration-time parameter checks
  generate
    if (ADDR_W < 32 || ADDR_W > 40) begin : g_bad_addr_w
      $error("fv_sch_regs_core: ADDR_W must lie in 32..40");
      fv_sch_regs_core_illegal_parameter u_stop ();
    end
    if (REQ_W != 40 + CH_W || RSP_W != 33) begin : g_bad_payload
      $error("fv_sch_regs_core: REQ_W must be 40 + CH_W and RSP_W 33");
      fv_sch_regs_core_illegal_parameter u_stop ();
    end
    if (SRST_IDLE < 1 || SRST_HOLD < 1 || SRST_WAKE < 1 || SRST_IDLE > 31 || SRST_HOLD > 31 ||
        SRST_WAKE > 31) begin : g_bad_srst
      $error("fv_sch_regs_core: SRST_IDLE, SRST_HOLD and SRST_WAKE must lie in 1..31");
      fv_sch_regs_core_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- request record
  reg  [     1:0] state_q;
  reg             r_wr_q;
  reg             r_glb_q;
  reg  [CH_W-1:0] r_ch_q;
  reg  [     5:0] r_ofs_q;
  reg  [    31:0] r_data_q;
  wire            take = (state_q == CS_IDLE) && req_valid;

  assign req_ready = (state_q == CS_IDLE);

  always @(posedge clk) begin
    if (take) begin
      r_wr_q   <= req_data[REQ_W-1];
      r_glb_q  <= req_data[REQ_W-2];
      r_ch_q   <= req_data[38+:CH_W];
      r_ofs_q  <= req_data[37:32];
      r_data_q <= req_data[31:0];
    end
  end

  // ---------------------------------------------------------------- CHK: lock rule, decode
  reg     [NUM_CH-1:0] ch_sel;
  integer              k;

  always @(*) begin
    ch_sel = {NUM_CH{1'b0}};
    for (k = 0; k < NUM_CH; k = k + 1) begin
      ch_sel[k] = !r_glb_q && (r_ch_q == k[CH_W-1:0]);
    end
  end

  reg r_lock;  // the register is marked lock

  always @(*) begin
    case (r_ofs_q)
      FV_CH_CLASS_OFS[7:2], FV_CH_DESC_BASE_LO_OFS[7:2], FV_CH_DESC_BASE_HI_OFS[7:2],
      FV_CH_DESC_SIZE_OFS[7:2], FV_CH_STG_BASE_LO_OFS[7:2], FV_CH_STG_BASE_HI_OFS[7:2],
      FV_CH_STG_SLOT_SIZE_OFS[7:2], FV_CH_STG_SLOT_CNT_OFS[7:2], FV_CH_SAVE_BASE_LO_OFS[7:2],
      FV_CH_SAVE_BASE_HI_OFS[7:2], FV_CH_BS_BASE_LO_OFS[7:2], FV_CH_BS_BASE_HI_OFS[7:2],
      FV_CH_BS_SIZE_OFS[7:2]:
      r_lock = !r_glb_q;
      default: r_lock = 1'b0;
    endcase
  end

  wire lock_err = r_wr_q && r_lock && (|(ch_sel & (sch_stat_busy | ch_en)));
  // Setting CH_CTRL.EN resets the channel context, which a frame in flight still uses: refused
  // while BUSY is 1 (BUSY cannot rise before the write applies, as a frame starts only with EN).
  wire           en_err = r_wr_q && !r_glb_q && (r_ofs_q == FV_CH_CTRL_OFS[7:2]) &&
      r_data_q[FV_CH_CTRL_EN_LSB] && (|(ch_sel & sch_stat_busy & ~ch_en));
  wire core_err = lock_err || en_err;

  reg [NRD-1:0] rd_sel;  // one-hot core register of a read

  always @(*) begin
    rd_sel = {NRD{1'b0}};
    if (!r_wr_q) begin
      if (r_glb_q) begin
        rd_sel[R_GSTATUS] = (r_ofs_q == FV_GSTATUS_OFS[7:2]);
        rd_sel[R_TIMER]   = (r_ofs_q == FV_TIMER_OFS[7:2]);
      end else begin
        rd_sel[R_STATUS] = (r_ofs_q == FV_CH_STATUS_OFS[7:2]);
        rd_sel[R_TAIL]   = (r_ofs_q == FV_CH_DESC_TAIL_OFS[7:2]);
        rd_sel[R_WRPTR]  = (r_ofs_q == FV_CH_BS_WR_PTR_OFS[7:2]);
        rd_sel[R_EALO]   = (r_ofs_q == FV_CH_ERR_ADDR_LO_OFS[7:2]);
        rd_sel[R_EAHI]   = (r_ofs_q == FV_CH_ERR_ADDR_HI_OFS[7:2]);
        rd_sel[R_EINFO]  = (r_ofs_q == FV_CH_ERR_INFO_OFS[7:2]);
        rd_sel[R_REFB]   = (r_ofs_q == FV_CH_REF_BYTES_OFS[7:2]);
        rd_sel[R_DLMISS] = (r_ofs_q == FV_CH_DL_MISS_OFS[7:2]);
      end
    end
  end

  reg              err_q;
  reg              apply_q;
  reg [   NRD-1:0] rd_sel_q;
  reg [NUM_CH-1:0] ch_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q    <= 1'b0;
      apply_q  <= 1'b0;
      rd_sel_q <= {NRD{1'b0}};
      ch_sel_q <= {NUM_CH{1'b0}};
    end else if (state_q == CS_CHK) begin
      err_q    <= core_err;
      apply_q  <= r_wr_q && !core_err;
      rd_sel_q <= rd_sel;
      ch_sel_q <= ch_sel;
    end
  end

  // ---------------------------------------------------------------- EXEC: write and read
  assign wr_valid = (state_q == CS_EXEC) && apply_q;
  assign wr_glb   = r_glb_q;
  assign wr_ch    = r_ch_q;
  assign wr_ofs   = r_ofs_q;
  assign wr_data  = r_data_q;

  // Channel registers of the selected channel (AND-OR over the one-hot channel select).
  reg     [31:0] v_status;
  reg     [31:0] v_tail;
  reg     [31:0] v_wrptr;
  reg     [39:0] v_eaddr;
  reg     [31:0] v_einfo;
  reg     [31:0] v_refb;
  reg     [31:0] v_dlmiss;
  integer        n;

  always @(*) begin
    v_status = 32'd0;
    v_tail   = 32'd0;
    v_wrptr  = 32'd0;
    v_eaddr  = 40'd0;
    v_einfo  = 32'd0;
    v_refb   = 32'd0;
    v_dlmiss = 32'd0;
    for (n = 0; n < NUM_CH; n = n + 1) begin
      if (ch_sel_q[n]) begin
        v_status[FV_CH_STATUS_BUSY_LSB] = v_status[FV_CH_STATUS_BUSY_LSB] | sch_stat_busy[n];
        v_status[FV_CH_STATUS_NEED_IDR_LSB]   = v_status[FV_CH_STATUS_NEED_IDR_LSB] |
            sch_stat_need_idr[n];
        v_status[FV_CH_STATUS_RING_STALL_LSB] = v_status[FV_CH_STATUS_RING_STALL_LSB] |
            sch_stat_ring_stall[n];
        v_status[FV_CH_STATUS_DESC_EMPTY_LSB] = v_status[FV_CH_STATUS_DESC_EMPTY_LSB] |
            sch_stat_desc_empty[n];
        v_status[FV_CH_STATUS_PREEMPTED_LSB]  = v_status[FV_CH_STATUS_PREEMPTED_LSB] |
            sch_stat_preempted[n];
        v_status[FV_CH_STATUS_LAST_STATUS_LSB+:8] = v_status[FV_CH_STATUS_LAST_STATUS_LSB+:8] |
            sch_stat_last_status[n*8+:8];
        v_status[FV_CH_STATUS_LAST_DESC_LSB+:16] = v_status[FV_CH_STATUS_LAST_DESC_LSB+:16] |
            sch_stat_last_desc[n*16+:16];
        v_tail[FV_CH_DESC_TAIL_TAIL_LSB+:16] = v_tail[FV_CH_DESC_TAIL_TAIL_LSB+:16] |
            sch_stat_tail[n*16+:16];
        v_wrptr[FV_CH_BS_WR_PTR_PTR_LSB+:28] = v_wrptr[FV_CH_BS_WR_PTR_PTR_LSB+:28] |
            sch_stat_bs_wr_ptr[n*28+:28];
        v_eaddr[ADDR_W-1:0] = v_eaddr[ADDR_W-1:0] | sch_stat_err_addr[n*ADDR_W+:ADDR_W];
        v_einfo[FV_CH_ERR_INFO_CLIENT_LSB+:4] = v_einfo[FV_CH_ERR_INFO_CLIENT_LSB+:4] |
            sch_stat_err_cli[n*4+:4];
        v_einfo[FV_CH_ERR_INFO_RESP_LSB+:2] = v_einfo[FV_CH_ERR_INFO_RESP_LSB+:2] |
            sch_stat_err_resp[n*2+:2];
        v_einfo[FV_CH_ERR_INFO_WRITE_LSB] = v_einfo[FV_CH_ERR_INFO_WRITE_LSB] | sch_stat_err_wr[n];
        v_einfo[FV_CH_ERR_INFO_VALID_LSB] = v_einfo[FV_CH_ERR_INFO_VALID_LSB] | sch_stat_err_vld[n];
        v_refb = v_refb | sch_stat_ref_bytes[n*32+:32];
        v_dlmiss[FV_CH_DL_MISS_COUNT_LSB+:16] = v_dlmiss[FV_CH_DL_MISS_COUNT_LSB+:16] |
            sch_stat_dl_miss[n*16+:16];
      end
    end
  end

  wire [31:0] v_gstatus = {31'd0, sch_stat_idle && mem_idle} << FV_GSTATUS_IDLE_LSB;
  wire [31:0] rdata = ({32{rd_sel_q[R_GSTATUS]}} & v_gstatus) |
      ({32{rd_sel_q[R_TIMER]}} & sch_stat_tick) | ({32{rd_sel_q[R_STATUS]}} & v_status) |
      ({32{rd_sel_q[R_TAIL]}} & v_tail) | ({32{rd_sel_q[R_WRPTR]}} & v_wrptr) |
      ({32{rd_sel_q[R_EALO]}} & v_eaddr[31:0]) |
      ({32{rd_sel_q[R_EAHI]}} & {24'd0, v_eaddr[39:32]}) |
      ({32{rd_sel_q[R_EINFO]}} & v_einfo) | ({32{rd_sel_q[R_REFB]}} & v_refb) |
      ({32{rd_sel_q[R_DLMISS]}} & v_dlmiss);

  reg [RSP_W-1:0] rsp_q;

  always @(posedge clk) begin
    if (state_q == CS_EXEC) begin
      rsp_q <= {err_q, err_q ? 32'd0 : rdata};
    end
  end

  assign rsp_valid = (state_q == CS_RSP);
  assign rsp_data  = rsp_q;

  // ---------------------------------------------------------------- service state
  reg [1:0] state_nxt;

  always @(*) begin
    state_nxt = state_q;
    case (state_q)
      CS_IDLE: state_nxt = req_valid ? CS_CHK : CS_IDLE;
      CS_CHK:  state_nxt = CS_EXEC;
      CS_EXEC: state_nxt = CS_RSP;
      CS_RSP:  state_nxt = rsp_ready ? CS_IDLE : CS_RSP;
      default: state_nxt = CS_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CS_IDLE;
    end else begin
      state_q <= state_nxt;
    end
  end

  // ---------------------------------------------------------------- soft-reset sequencer
  wire                  srst_wr = wr_valid && r_glb_q && (r_ofs_q == FV_CTRL_OFS[7:2]) &&
      r_data_q[FV_CTRL_SOFT_RST_LSB];
  wire both_idle = sch_stat_idle && mem_idle;
  reg [1:0] sr_q;
  reg [SRST_CNT_W-1:0] sr_cnt_q;
  reg srst_req_q;
  reg srst_done_q;
  reg [1:0] sr_nxt;
  reg [SRST_CNT_W-1:0] sr_cnt_nxt;
  wire sr_cnt_end = (sr_cnt_q == {SRST_CNT_W{1'b0}});

  // DRAIN counts idle cycles in a row (restarting when either unit is busy), HOLD and WAKE
  // count down their fixed lengths.
  always @(*) begin
    sr_nxt     = sr_q;
    sr_cnt_nxt = sr_cnt_q;
    case (sr_q)
      SR_IDLE: begin
        if (srst_wr) begin
          sr_nxt     = SR_DRAIN;
          sr_cnt_nxt = SRST_IDLE[SRST_CNT_W-1:0] - 1'b1;
        end
      end
      SR_DRAIN: begin
        if (!both_idle) begin
          sr_cnt_nxt = SRST_IDLE[SRST_CNT_W-1:0] - 1'b1;
        end else if (sr_cnt_end) begin
          sr_nxt     = SR_HOLD;
          sr_cnt_nxt = SRST_HOLD[SRST_CNT_W-1:0] - 1'b1;
        end else begin
          sr_cnt_nxt = sr_cnt_q - 1'b1;
        end
      end
      SR_HOLD: begin
        if (sr_cnt_end) begin
          sr_nxt     = SR_WAKE;
          sr_cnt_nxt = SRST_WAKE[SRST_CNT_W-1:0] - 1'b1;
        end else begin
          sr_cnt_nxt = sr_cnt_q - 1'b1;
        end
      end
      SR_WAKE: begin
        if (sr_cnt_end) begin
          sr_nxt = SR_IDLE;
        end else begin
          sr_cnt_nxt = sr_cnt_q - 1'b1;
        end
      end
      default: sr_nxt = SR_IDLE;
    endcase
  end

  // The reset request is a flop of its own, so that it never glitches.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_q        <= SR_IDLE;
      sr_cnt_q    <= {SRST_CNT_W{1'b0}};
      srst_req_q  <= 1'b0;
      srst_done_q <= 1'b0;
    end else begin
      sr_q        <= sr_nxt;
      sr_cnt_q    <= sr_cnt_nxt;
      srst_req_q  <= (sr_nxt == SR_HOLD);
      srst_done_q <= (sr_q == SR_WAKE) && (sr_nxt == SR_IDLE);
    end
  end

  assign sch_reg_soft_rst = (sr_q != SR_IDLE);
  assign sch_srst_req     = srst_req_q;
  assign srst_done        = srst_done_q;

endmodule
