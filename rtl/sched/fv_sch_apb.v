// fv_sch_apb: APB4 slave of the register file (doc/registers.rst, access rules).
// Function: decodes each access in its setup phase and applies every PSLVERR rule the APB
//   domain can decide (unmapped address, write of an all-RO register, legal ranges with
//   LEVEL_IDC's configuration range and CH_REG_RATE's REG_RATE_MIN, the full rule, the
//   channel-setup check of CH_CTRL.EN, the lock rule against CH_CTRL.EN, access during soft
//   reset); PSTRB merges the write into the current value per byte lane. apb registers and
//   shadow reads complete locally; shadow writes and core-register accesses cross to the core
//   domain (one request, one response), where the lock rule against CH_STATUS.BUSY is
//   applied. A shadow write is committed to the APB copy only when the core has acknowledged
//   it without error.
// States: IDLE (no access, or its setup phase), LOCAL (access phase of a local access: PREADY
//   high), REQ (request waits for the crossing), WAIT (request in the core domain: PREADY low
//   until the response arrives, which completes the access in the same cycle).
// Latency: local accesses have no wait state; a crossing access has 3 to 6 wait states at
//   core 500 MHz and PCLK 100 MHz (doc/sched_regs.rst), below FV_MAX_WAIT_STATES. The
//   register attributes come from fv_sch_apb_dec.
// Handshakes: APB4; req_* and rsp_* are the valid/ready sides of the two crossings.
module fv_sch_apb #(
  parameter integer        NUM_CH     = 8,      // channels, 1 to 8
  parameter integer        CH_W       = 3,      // channel index width
  parameter integer        APB_ADDR_W = 16,     // PADDR width, 12 to 32
  parameter integer        LEVEL_MIN  = 21,     // lowest legal CH_STREAM.LEVEL_IDC
  parameter integer        FME_EN     = 1,      // 1: CTRL.FME_EN is writable
  parameter         [31:0] CFG0_WORD  = 32'd0,  // CFG0 to CFG4 read values
  parameter         [31:0] CFG1_WORD  = 32'd0,
  parameter         [31:0] CFG2_WORD  = 32'd0,
  parameter         [31:0] CFG3_WORD  = 32'd0,
  parameter         [31:0] CFG4_WORD  = 32'd0,
  parameter integer        REQ_W      = 43,     // request payload {wr, glb, ch, ofs, data}
  parameter integer        RSP_W      = 33      // response payload {err, rdata}
) (
  // APB clock domain
  input  wire                  PCLK,
  input  wire                  rst_n,            // APB reset, active low, asynchronous
  // APB4 slave
  input  wire                  PSEL,
  input  wire                  PENABLE,
  input  wire                  PWRITE,
  input  wire [APB_ADDR_W-1:0] PADDR,
  input  wire [          31:0] PWDATA,
  input  wire [           3:0] PSTRB,
  input  wire [           2:0] PPROT,            // accepted and ignored
  output wire [          31:0] PRDATA,
  output wire                  PREADY,
  output wire                  PSLVERR,
  // Read port address (setup phase decode) to the register store and the interrupt block
  output wire                  rd_glb,
  output wire [      CH_W-1:0] rd_ch,
  output wire [           5:0] rd_ofs,
  input  wire                  st_rd_hit,        // store: shadow register word
  input  wire [          31:0] st_rd_word,
  input  wire                  st_ch_en,         // store: CH_CTRL.EN of rd_ch
  input  wire [          15:0] st_desc_entries,  // store: CH_DESC_SIZE of rd_ch
  input  wire [          27:0] st_bs_bytes,      // store: CH_BS_SIZE of rd_ch, bytes
  input  wire                  st_setup_ok,      // store: setup of rd_ch allows EN = 1
  input  wire                  st_soft_rst,      // store: CTRL.SOFT_RST reads 1
  input  wire                  irq_rd_hit,       // interrupt block word
  input  wire [          31:0] irq_rd_word,
  // Local write (interrupt block registers) and commit of shadow writes (store)
  output wire                  lw_valid,
  output wire                  cw_valid,
  output wire                  wr_glb,
  output wire [      CH_W-1:0] wr_ch,
  output wire [           5:0] wr_ofs,
  output wire [          31:0] wr_data,
  // Crossing to the core domain: request and response
  output wire                  req_valid,
  input  wire                  req_ready,
  output wire [     REQ_W-1:0] req_data,
  input  wire                  rsp_valid,
  output wire                  rsp_ready,
  input  wire [     RSP_W-1:0] rsp_data
);

  `include "fv_regs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOCAL = 2'd1;
  localparam [1:0] ST_REQ = 2'd2;
  localparam [1:0] ST_WAIT = 2'd3;

  localparam [1:0] D_APB = FV_DOM_APB[1:0];
  localparam [1:0] D_SHADOW = FV_DOM_SHADOW[1:0];
  localparam [1:0] D_CORE = FV_DOM_CORE[1:0];
  localparam integer LEVEL_MAX = 52;  // highest legal level_idc (doc/registers.rst)
  localparam [3:0] NUM_CH_4 = NUM_CH[3:0];  // channel blocks present

  // Elaboration-time parameter checks
  generate
    if (NUM_CH < 1 || NUM_CH > 8) begin : g_bad_num_ch
      $error("fv_sch_apb: NUM_CH must lie in 1..8");
      fv_sch_apb_illegal_parameter u_stop ();
    end
    if (APB_ADDR_W < 12 || APB_ADDR_W > 32) begin : g_bad_addr_w
      $error("fv_sch_apb: APB_ADDR_W must lie in 12..32");
      fv_sch_apb_illegal_parameter u_stop ();
    end
    if (REQ_W != 1 + 1 + CH_W + 6 + 32 || RSP_W != 33) begin : g_bad_payload
      $error("fv_sch_apb: REQ_W must be 40 + CH_W and RSP_W 33");
      fv_sch_apb_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- setup-phase decode
  reg  [1:0] state_q;
  wire       setup = (state_q == ST_IDLE) && PSEL && !PENABLE;

  wire       addr_4k;  // PADDR below 0x1000
  generate
    if (APB_ADDR_W > 12) begin : g_addr_hi
      assign addr_4k = (PADDR[APB_ADDR_W-1:12] == {(APB_ADDR_W - 12) {1'b0}});
    end else begin : g_addr_4k
      assign addr_4k = 1'b1;
    end
  endgenerate

  wire [ 3:0] blk = PADDR[11:8];  // 0 global, n + 1 channel n
  wire [ 3:0] blk_ch = blk - 4'd1;
  wire        dec_glb = (blk == 4'd0);
  wire        dec_ch_ok = !dec_glb && (blk_ch < NUM_CH_4);
  wire [ 5:0] dec_ofs = PADDR[7:2];
  wire        i_mapped;  // the offset is a register of the block
  wire [ 1:0] i_dom;  // its domain (FV_DOM_*)
  wire        i_full;  // full rule
  wire        i_lock;  // lock rule
  wire [31:0] i_rw;  // RW bits
  wire [31:0] i_wmask;  // writable bits (RW, W1C, W1S, WO)

  fv_sch_apb_dec #(
    .FME_EN(FME_EN)
  ) u_dec (
    .dec_glb  (dec_glb),
    .dec_ofs  (dec_ofs),
    .dec_hit  (i_mapped),
    .dec_dom  (i_dom),
    .dec_full (i_full),
    .dec_lock (i_lock),
    .dec_rw   (i_rw),
    .dec_wmask(i_wmask)
  );

  wire mapped = addr_4k && (PADDR[1:0] == 2'b00) && (dec_glb || dec_ch_ok) && i_mapped;

  assign rd_glb = dec_glb;
  assign rd_ch  = blk_ch[CH_W-1:0];
  assign rd_ofs = dec_ofs;

  // Current value: configuration constants, the shadow store, the interrupt block.
  reg [31:0] const_word;

  always @(*) begin
    const_word = 32'd0;
    if (dec_glb) begin
      case (dec_ofs)
        FV_ID_OFS[7:2]:      const_word = FV_ID_VALUE;
        FV_VERSION_OFS[7:2]: const_word = FV_VERSION_RST;
        FV_CFG0_OFS[7:2]:    const_word = CFG0_WORD;
        FV_CFG1_OFS[7:2]:    const_word = CFG1_WORD;
        FV_CFG2_OFS[7:2]:    const_word = CFG2_WORD;
        FV_CFG3_OFS[7:2]:    const_word = CFG3_WORD;
        FV_CFG4_OFS[7:2]:    const_word = CFG4_WORD;
        default:             const_word = 32'd0;
      endcase
    end
  end

  wire [31:0] cur_word = const_word | (st_rd_hit ? st_rd_word : 32'd0) |
      (irq_rd_hit ? irq_rd_word : 32'd0);

  // Byte-lane merge: RW bits take the enabled lanes, W1C, W1S and WO bits of disabled lanes
  // are 0; reserved and RO bits are 0.
  wire [31:0] lane = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
  wire [31:0] new_word = (((cur_word & ~lane) | (PWDATA & lane)) & i_rw) |
      (PWDATA & lane & i_wmask & ~i_rw);

  // ---------------------------------------------------------------- legal values
  localparam [5:0] O_CH_CTRL = FV_CH_CTRL_OFS[7:2];
  localparam [5:0] O_WRR = FV_CH_WRR_WEIGHT_OFS[7:2];
  localparam [5:0] O_HEAD = FV_CH_DESC_HEAD_OFS[7:2];
  localparam [5:0] O_RDPTR = FV_CH_BS_RD_PTR_OFS[7:2];
  localparam [5:0] O_STREAM = FV_CH_STREAM_OFS[7:2];
  localparam [5:0] O_RCM = FV_CH_RC_MODE_OFS[7:2];
  localparam [5:0] O_QP = FV_CH_RC_QP_OFS[7:2];
  localparam [5:0] O_QPL = FV_CH_RC_QP_LIMIT_OFS[7:2];
  localparam [5:0] O_CTRL = FV_CTRL_OFS[7:2];
  localparam [5:0] O_RATE = FV_CH_REG_RATE_OFS[7:2];
  localparam [7:0] LEVEL_LO = LEVEL_MIN[7:0];
  localparam [7:0] LEVEL_HI = LEVEL_MAX[7:0];
  localparam [4:0] CQPO_LO = FV_CH_STREAM_CHROMA_QP_OFS_MIN[4:0];
  localparam [4:0] CQPO_HI = FV_CH_STREAM_CHROMA_QP_OFS_MAX[4:0];
  localparam [1:0] SLH_HI = FV_CH_STREAM_SLICE_H_MAX[1:0];
  localparam [1:0] RCM_HI = FV_CH_RC_MODE_MODE_MAX[1:0];
  localparam [5:0] QP_HI = FV_CH_RC_QP_QP_I_MAX[5:0];
  localparam [5:0] QPL_HI = FV_CH_RC_QP_LIMIT_QP_MAX_MAX[5:0];
  localparam [3:0] DQP_HI = FV_CH_RC_QP_LIMIT_DQP_ROW_MAX[3:0];
  localparam [7:0] QUANTUM_LO = FV_CH_WRR_WEIGHT_QUANTUM_MIN[7:0];
  localparam [15:0] RATE_LO = FV_REG_RATE_MIN[15:0];  // CH_REG_RATE: 0 or RATE_LO and above

  wire [7:0] f_level = new_word[FV_CH_STREAM_LEVEL_IDC_LSB+:FV_CH_STREAM_LEVEL_IDC_W];
  wire [4:0] f_cqpo = new_word[FV_CH_STREAM_CHROMA_QP_OFS_LSB+:FV_CH_STREAM_CHROMA_QP_OFS_W];
  wire [1:0] f_slh = new_word[FV_CH_STREAM_SLICE_H_LSB+:FV_CH_STREAM_SLICE_H_W];
  wire [1:0] f_rcm = new_word[FV_CH_RC_MODE_MODE_LSB+:FV_CH_RC_MODE_MODE_W];
  wire [5:0] f_qp_i = new_word[FV_CH_RC_QP_QP_I_LSB+:FV_CH_RC_QP_QP_I_W];
  wire [5:0] f_qp_p = new_word[FV_CH_RC_QP_QP_P_LSB+:FV_CH_RC_QP_QP_P_W];
  wire [5:0] f_qp_b = new_word[FV_CH_RC_QP_QP_B_LSB+:FV_CH_RC_QP_QP_B_W];
  wire [5:0] f_qp_min = new_word[FV_CH_RC_QP_LIMIT_QP_MIN_LSB+:FV_CH_RC_QP_LIMIT_QP_MIN_W];
  wire [5:0] f_qp_max = new_word[FV_CH_RC_QP_LIMIT_QP_MAX_LSB+:FV_CH_RC_QP_LIMIT_QP_MAX_W];
  wire [3:0] f_dqp = new_word[FV_CH_RC_QP_LIMIT_DQP_ROW_LSB+:FV_CH_RC_QP_LIMIT_DQP_ROW_W];
  wire [7:0] f_quantum = new_word[FV_CH_WRR_WEIGHT_QUANTUM_LSB+:FV_CH_WRR_WEIGHT_QUANTUM_W];
  wire [15:0] f_head = new_word[FV_CH_DESC_HEAD_HEAD_LSB+:FV_CH_DESC_HEAD_HEAD_W];
  wire [27:0] f_rdptr = new_word[FV_CH_BS_RD_PTR_PTR_LSB+:FV_CH_BS_RD_PTR_PTR_W];
  wire f_en = new_word[FV_CH_CTRL_EN_LSB];
  wire [15:0] f_rate = new_word[FV_CH_REG_RATE_RATE_LSB+:FV_CH_REG_RATE_RATE_W];

  // CHROMA_QP_OFS is two's complement: legal when -12 <= value <= 12.
  wire cqpo_bad = f_cqpo[4] ? (f_cqpo < CQPO_LO) : (f_cqpo > CQPO_HI);
  wire bad_stream = (f_level < LEVEL_LO) || (f_level > LEVEL_HI) || cqpo_bad || (f_slh > SLH_HI);
  wire bad_qp = (f_qp_i > QP_HI) || (f_qp_p > QP_HI) || (f_qp_b > QP_HI);
  wire bad_qpl = (f_qp_min > QPL_HI) || (f_qp_max > QPL_HI) || (f_dqp > DQP_HI) ||
      (f_qp_min > f_qp_max);
  reg bad_range;  // CH_CLASS.CLASS is one bit: both values are legal

  always @(*) begin
    bad_range = 1'b0;
    if (!dec_glb) begin
      case (dec_ofs)
        O_STREAM: bad_range = bad_stream;
        O_WRR:    bad_range = (f_quantum < QUANTUM_LO);
        O_RCM:    bad_range = (f_rcm > RCM_HI);
        O_QP:     bad_range = bad_qp;
        O_QPL:    bad_range = bad_qpl;
        O_RATE:   bad_range = (f_rate != 16'd0) && (f_rate < RATE_LO);
        O_HEAD:   bad_range = (f_head >= st_desc_entries);
        O_RDPTR:  bad_range = (f_rdptr >= st_bs_bytes);
        default:  bad_range = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------- access classification
  wire acc_nop = PWRITE && (PSTRB == 4'h0);  // no lane enabled: changes nothing
  wire err_map = !mapped;
  wire err_srst = st_soft_rst && (i_dom != D_APB) && !(dec_glb && dec_ofs == O_CTRL);
  wire err_full = PWRITE && i_full && (PSTRB != 4'hF);
  wire err_ro = (i_wmask == 32'd0);
  wire err_en = !dec_glb && (dec_ofs == O_CH_CTRL) && f_en && !st_setup_ok;
  wire err_lock = i_lock && st_ch_en;
  wire err_wr = PWRITE && !acc_nop && (err_ro || bad_range || err_en || err_lock);
  wire acc_err = err_map || err_srst || err_full || err_wr;
  wire acc_cross = !acc_err && !acc_nop && ((i_dom == D_CORE) || (PWRITE && i_dom == D_SHADOW));

  // ---------------------------------------------------------------- state and access record
  reg [31:0] prdata_q;  // local read data
  reg pslverr_q;  // local response error
  reg acc_wr_q;  // access is a write
  reg acc_lw_q;  // local write of an apb-domain register
  reg acc_sh_q;  // crossing write of a shadow register (commit on success)
  reg acc_glb_q;
  reg [CH_W-1:0] acc_ch_q;
  reg [5:0] acc_ofs_q;
  reg [31:0] acc_data_q;  // merged write value
  reg [1:0] state_nxt;

  always @(*) begin
    state_nxt = state_q;
    case (state_q)
      ST_IDLE: begin
        if (setup) begin
          state_nxt = !acc_cross ? ST_LOCAL : (req_ready ? ST_WAIT : ST_REQ);
        end
      end
      ST_LOCAL: state_nxt = ST_IDLE;
      ST_REQ:   state_nxt = req_ready ? ST_WAIT : ST_REQ;
      ST_WAIT:  state_nxt = rsp_valid ? ST_IDLE : ST_WAIT;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always @(posedge PCLK or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_nxt;
    end
  end

  // Access record and local response, taken in the setup phase (control bits reset).
  always @(posedge PCLK or negedge rst_n) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
      acc_wr_q  <= 1'b0;
      acc_lw_q  <= 1'b0;
      acc_sh_q  <= 1'b0;
    end else if (setup) begin
      pslverr_q <= acc_err;
      acc_wr_q  <= PWRITE;
      acc_lw_q  <= PWRITE && !acc_err && !acc_nop && (i_dom == D_APB);
      acc_sh_q  <= PWRITE && acc_cross && (i_dom == D_SHADOW);
    end
  end

  always @(posedge PCLK) begin
    if (setup) begin
      prdata_q   <= (acc_err || PWRITE) ? 32'd0 : cur_word;
      acc_glb_q  <= dec_glb;
      acc_ch_q   <= blk_ch[CH_W-1:0];
      acc_ofs_q  <= dec_ofs;
      acc_data_q <= PWRITE ? new_word : 32'd0;
    end
  end

  // ---------------------------------------------------------------- crossing
  // The request is offered in the setup phase straight from the decode (the synchronizer
  // registers it); if the crossing is still busy it is offered from the access record.
  wire [REQ_W-1:0] req_now = {
    PWRITE, dec_glb, blk_ch[CH_W-1:0], dec_ofs, PWRITE ? new_word : 32'd0
  };
  wire [REQ_W-1:0] req_held = {acc_wr_q, acc_glb_q, acc_ch_q, acc_ofs_q, acc_data_q};
  wire rsp_err = rsp_data[32];
  wire [31:0] rsp_rdata = rsp_data[31:0];
  wire rsp_done = (state_q == ST_WAIT) && rsp_valid;

  assign req_valid = (setup && acc_cross) || (state_q == ST_REQ);
  assign req_data  = (state_q == ST_REQ) ? req_held : req_now;
  assign rsp_ready = (state_q == ST_WAIT);

  // ---------------------------------------------------------------- APB response
  assign PREADY    = (state_q == ST_LOCAL) || rsp_done;
  assign PSLVERR   = ((state_q == ST_LOCAL) && pslverr_q) || (rsp_done && rsp_err);
  assign PRDATA    = (state_q == ST_WAIT) ? (rsp_err ? 32'd0 : rsp_rdata) : prdata_q;

  // ---------------------------------------------------------------- writes
  assign lw_valid  = (state_q == ST_LOCAL) && acc_lw_q;
  assign cw_valid  = rsp_done && acc_sh_q && !rsp_err;
  assign wr_glb    = acc_glb_q;
  assign wr_ch     = acc_ch_q;
  assign wr_ofs    = acc_ofs_q;
  assign wr_data   = acc_data_q;

  wire apb_unused = &{1'b0, PPROT, blk_ch, 1'b0};

endmodule
