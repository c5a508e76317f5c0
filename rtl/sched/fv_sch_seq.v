// fv_sch_seq: MB sequencer of the command processor (doc/architecture.rst, MB coding order).
// Function: codes one run at a time. Per group: waits for free staging slots (as many as the
//   group's rows), for the belt offset d16 of the previous group (P and B frames) and sends
//   the group-start event with the belt tops; then walks the coding order (wavefront or rows in
//   turn), sends the row QP request at each row's first MB and waits for its answer, and issues
//   MB commands (FV_MBH) into three FIFOs (src, rfc, nbr). A best-effort run ends at a group's
//   last MB when a real-time frame waits, its quantum is used and another ready frame waits,
//   or the next group needs every slot of the channel and they are not free (preemption: next
//   group row, position, H_mb - 1 and I-frame flag kept per channel); a run that continues
//   holds that MB until the next group's slots are free, its d16 is final (P, B) and, while a
//   real-time channel is enabled, src takes two MBs at once. An aborted run ends at its
//   group's last MB, flagged FRM_LAST, RUN_LAST, GRP_LAST and SLC_LAST. seq_disp_ok: every MB
//   issued has been taken by src and src takes one now. seq_grp_rdy (registered): the
//   channel's next group could start at once (doc/sched.rst, group readiness).
// Latency: run start to group event 4 cycles; group event to first MB command 3 cycles plus
//   the row QP answer; a continuing run's last MB to the next group event 4 cycles; then one
//   MB per cycle at most (row starts wait for rate control).
// Handshakes: valid/ready streams with registered valid and data (FIFO outputs for the MB
//   commands); events st_run_valid, nal_sch_free, seq_arm and seq_end are pulses.
module fv_sch_seq #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  sch_reg_soft_rst,
  sch_reg_quantum,
  sch_reg_stg_cnt,
  sch_reg_ch_en,
  sch_reg_class,
  st_wait_rt,
  st_wait_be,
  st_run_valid,
  st_run_tag,
  st_run_ch,
  st_run_resume,
  st_run_ent,
  seq_need_run,
  seq_disp_ok,
  sch_abort,
  ret_drop,
  nal_sch_free_valid,
  nal_sch_free_ch,
  nal_sch_free_slot,
  d16_l0,
  d16_l1,
  d16_ok,
  seq_arm_valid,
  seq_arm_tag,
  seq_arm_ch,
  seq_arm_pos0,
  seq_arm_lim,
  seq_arm_zero,
  sch_src_mbc_valid,
  sch_src_mbc_ready,
  sch_src_mbc_data,
  src_sch_room2,
  sch_rfc_mbc_valid,
  sch_rfc_mbc_ready,
  sch_rfc_mbc_data,
  sch_nbr_mbc_valid,
  sch_nbr_mbc_ready,
  sch_nbr_mbc_data,
  sch_rfc_grp_valid,
  sch_rfc_grp_ready,
  sch_rfc_grp_data,
  sch_rc_rq_valid,
  sch_rc_rq_ready,
  sch_rc_rq_data,
  rc_sch_qp_valid,
  rc_sch_qp_ready,
  rc_sch_qp_data,
  seq_end_valid,
  seq_end_tag,
  seq_end_frm,
  seq_pre,
  seq_res_gy,
  seq_grp_rdy
);

  // Configuration constants under their CFG_* names for the include files
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  localparam integer SKW = (CFG_ROWS_IN_TURN != 0) ? 0 : CFG_GROUP_SKEW;  // wavefront skew
  localparam integer XW = FV_MBX_W + 2;  // signed column of the walk
  localparam integer TW = FV_MBX_W + 1;  // column step
  localparam integer BW = FV_BTOP_W;  // signed belt top, MB rows
  localparam integer PW1 = FV_POS_W + 1;  // position with a sign for the d16 limit
  localparam integer P_TO = FV_BELT_P_TOP_OFS / 16;  // belt top offsets and heights, MB rows
  localparam integer P_RW = CFG_P_BELT_ROWS / 16;
  localparam integer B_TO = FV_BELT_B_TOP_OFS / 16;
  localparam integer B_RW = CFG_B_BELT_ROWS / 16;
  localparam [3:0] Q_IDLE = 4'd0;  // FSM states
  localparam [3:0] Q_GWAIT = 4'd1;
  localparam [3:0] Q_GCALC = 4'd2;
  localparam [3:0] Q_GBT = 4'd3;
  localparam [3:0] Q_GSEND = 4'd4;
  localparam [3:0] Q_EMIT = 4'd5;
  localparam [3:0] Q_RQ = 4'd6;
  localparam [3:0] Q_QW = 4'd7;
  localparam [3:0] Q_REND = 4'd8;

  generate
    if ((FV_BELT_P_TOP_OFS % 16 != 0) || (FV_BELT_B_TOP_OFS % 16 != 0) ||
        (CFG_GROUP_ROWS != 4) || (FV_GROW_W != 2)) begin : g_bad_cfg
      $error("fv_sch_seq: belt top offsets must be whole MB rows and groups four rows");
      fv_sch_seq_illegal_parameter u_stop ();
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Register copies
  input wire sch_reg_soft_rst;  // CTRL.SOFT_RST pending
  input wire [NUM_CH*8-1:0] sch_reg_quantum;  // CH_WRR_WEIGHT.QUANTUM
  input wire [NUM_CH*5-1:0] sch_reg_stg_cnt;  // CH_STG_SLOT_CNT.COUNT
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN (rising edge: slot counters to 0)
  input wire [NUM_CH-1:0] sch_reg_class;  // CH_CLASS.CLASS (1 real-time)
  // Waiting frames for the preemption decision (fv_sch_start)
  input wire st_wait_rt;  // a real-time frame waits (from its doorbell)
  input wire st_wait_be;  // another best-effort frame waits (checked or preempted)
  // Run start (fv_sch_start)
  input wire st_run_valid;
  input wire [FV_TAG_W-1:0] st_run_tag;
  input wire [FV_CH_W-1:0] st_run_ch;
  input wire st_run_resume;
  input wire [FV_FTB_W-1:0] st_run_ent;  // the run's table entry
  output wire seq_need_run;  // no run in progress
  output wire seq_disp_ok;  // a new run's first MB would be dispatched at once (registered)
  // Aborts and dropped frames
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  input wire [NUM_CH-1:0] ret_drop;  // pulse: drop the preempted frame
  // Staging slots freed by the packer
  input wire nal_sch_free_valid;
  input wire [FV_CH_W-1:0] nal_sch_free_ch;
  input wire [FV_STG_SLOT_W-1:0] nal_sch_free_slot;
  // Belt offsets (fv_sch_d16)
  input wire [NUM_CH*4-1:0] d16_l0;  // d16 of the next group, L0
  input wire [NUM_CH*4-1:0] d16_l1;  // d16 of the next group, L1
  input wire [NUM_CH-1:0] d16_ok;  // d16 of the channel is final
  output wire seq_arm_valid;  // pulse: a group starts
  output wire [FV_TAG_W-1:0] seq_arm_tag;
  output wire [FV_CH_W-1:0] seq_arm_ch;
  output wire [FV_POS_W-1:0] seq_arm_pos0;  // its first position
  output wire [PW1-1:0] seq_arm_lim;  // first position not counted
  output wire seq_arm_zero;  // nothing counts (d16 = 0)
  // MB commands
  output wire sch_src_mbc_valid;
  input wire sch_src_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_src_mbc_data;
  input wire src_sch_room2;  // src has at least two free source slots
  output wire sch_rfc_mbc_valid;
  input wire sch_rfc_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_rfc_mbc_data;
  output wire sch_nbr_mbc_valid;
  input wire sch_nbr_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_nbr_mbc_data;
  // Group-start event
  output wire sch_rfc_grp_valid;
  input wire sch_rfc_grp_ready;
  output wire [FV_GRP_W-1:0] sch_rfc_grp_data;
  // Rate control
  output wire sch_rc_rq_valid;
  input wire sch_rc_rq_ready;
  output wire [FV_RCQ_W-1:0] sch_rc_rq_data;
  input wire rc_sch_qp_valid;
  output wire rc_sch_qp_ready;
  input wire [FV_QP_W-1:0] rc_sch_qp_data;
  // Run end (fv_sch_ret) and preempted frames
  output wire seq_end_valid;  // pulse: the run's last MB issued
  output wire [FV_TAG_W-1:0] seq_end_tag;
  output wire seq_end_frm;  // the frame's last MB (or abort)
  output wire [NUM_CH-1:0] seq_pre;  // CH_STATUS.PREEMPTED
  output wire [NUM_CH*FV_MBY_W-1:0] seq_res_gy;  // next group row of that frame
  output wire [NUM_CH-1:0] seq_grp_rdy;  // the channel's next group could start at once

  integer i2;  // loop index of one always block
  integer i4;  // loop index of one always block
  integer i8;  // loop index of one always block
  integer i9;  // loop index of one always block

  // ---- Run and group state -----------------------------------------------------------------
  reg [3:0] sq_q;  // Q_*
  reg [FV_TAG_W-1:0] tag_q;  // run tag
  reg [FV_CH_W-1:0] ch_q;  // run channel
  reg [FV_FTYPE_W-1:0] ft_q;  // frame type
  reg cls_q;  // class (1 real-time)
  reg [FV_MBX_W-1:0] wm1_q;  // W_mb - 1
  reg [FV_MBY_W-1:0] hm1_q;  // H_mb - 1
  reg [FV_SLH_W-1:0] slh_q;  // slice height code
  reg [7:0] gcnt_q;  // groups coded in this run
  reg runf_q;  // next MB is the run's first
  reg grpf_q;  // next group event is the run's first
  reg [FV_MBY_W-1:0] gy0_q;  // first row of the group
  reg [2:0] rows_q;  // rows of the group, 1..4
  reg lastg_q;  // the group is the frame's last
  reg [TW-1:0] tlast_q;  // last column step of the group
  reg [FV_POS_W-1:0] nmb_q;  // MBs in the group
  reg [TW-1:0] t_q;  // column step
  reg [1:0] r_q;  // row in the group
  reg [XW-1:0] x_q;  // MB column (signed; outside 0..W-1 codes nothing)
  reg [FV_POS_W-1:0] pos_q;  // position of the next MB
  reg rowev_q;  // the group event being built is a row event
  reg [3:0] d16a_q;  // d16 of the group, L0
  reg [3:0] d16b_q;  // d16 of the group, L1
  reg [BW-1:0] bhi_p_q;  // upper clamp of the belt top, P geometry
  reg [BW-1:0] bhi_b_q;  // upper clamp of the belt top, B geometry
  reg [BW-1:0] bpre_a_q;  // unclamped belt top, L0
  reg [BW-1:0] bpre_b_q;  // unclamped belt top, L1
  reg [BW-1:0] btop_a_q;  // belt top of the MBs, L0
  reg [BW-1:0] btop_b_q;  // belt top of the MBs, L1
  reg [FV_POS_W-1:0] lpos_q[0:3];  // per group row: position of its last MB
  reg [FV_POS_W-1:0] px0_q[0:3];  // position of its MB x = 0
  reg [FV_POS_W-1:0] px1_q[0:3];  // position of its MB x = 1
  reg [FV_QP_W-1:0] qp_q[0:3];  // row QP
  reg [3:0] qpv_q;  // row QP answered
  reg [FV_STG_SLOT_W-1:0] stg_q[0:3];  // staging slot of the row
  // ---- Per-channel state -------------------------------------------------------------------
  reg [NUM_CH-1:0] pre_q;  // preempted frame
  reg [NUM_CH*FV_MBY_W-1:0] rgy_q;  // its next group row
  reg [NUM_CH*FV_POS_W-1:0] rpos_q;  // its next position
  reg [NUM_CH*FV_MBY_W-1:0] rhm1_q;  // its H_mb - 1
  reg [NUM_CH-1:0] rfi_q;  // it is an I frame
  reg [NUM_CH*4-1:0] swr_q;  // next staging slot to assign
  reg [NUM_CH*5-1:0] sused_q;  // slots assigned and not freed
  reg [NUM_CH-1:0] en_d_q;  // CH_CTRL.EN of the previous cycle
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire [5-1:0] sch_reg_stg_cnt_v[0:NUM_CH-1];
  wire [5-1:0] sused_q_v[0:NUM_CH-1];
  wire [8-1:0] sch_reg_quantum_v[0:NUM_CH-1];
  wire [4-1:0] swr_q_v[0:NUM_CH-1];
  wire [FV_MBY_W-1:0] rgy_q_v[0:NUM_CH-1];
  wire [FV_POS_W-1:0] rpos_q_v[0:NUM_CH-1];
  wire [FV_MBY_W-1:0] rhm1_q_v[0:NUM_CH-1];
  wire [4-1:0] d16_l0_v[0:NUM_CH-1];
  wire [4-1:0] d16_l1_v[0:NUM_CH-1];
  genvar gv;
  generate
    for (gv = 0; gv < NUM_CH; gv = gv + 1) begin : g_view0
      assign sch_reg_stg_cnt_v[gv] = sch_reg_stg_cnt[gv*5 +: 5];
      assign sused_q_v[gv]         = sused_q[gv*5 +: 5];
      assign sch_reg_quantum_v[gv] = sch_reg_quantum[gv*8 +: 8];
      assign swr_q_v[gv]           = swr_q[gv*4 +: 4];
      assign rgy_q_v[gv]           = rgy_q[gv*FV_MBY_W +: FV_MBY_W];
      assign rpos_q_v[gv]          = rpos_q[gv*FV_POS_W +: FV_POS_W];
      assign rhm1_q_v[gv]          = rhm1_q[gv*FV_MBY_W +: FV_MBY_W];
      assign d16_l0_v[gv]          = d16_l0[gv*4 +: 4];
      assign d16_l1_v[gv]          = d16_l1[gv*4 +: 4];
    end
  endgenerate

  // ---- Output registers --------------------------------------------------------------------
  reg                 hv_q;  // MB header register holds a command
  reg  [FV_MBH_W-1:0] hd_q;
  reg                 gv_q;  // group event register
  reg  [FV_GRP_W-1:0] gd_q;
  reg                 rqv_q;  // row QP request register
  reg  [FV_RCQ_W-1:0] rqd_q;
  reg                 endv_q;  // run end event
  reg                 endf_q;
  reg                 armv_q;  // d16 arm event
  reg                 armz_q;
  reg  [     PW1-1:0] arml_q;
  wire                src_in_rdy;  // MB command FIFOs have room
  wire                rfc_in_rdy;
  wire                nbr_in_rdy;
  wire                hpush;  // header enters the three FIFOs
  reg                 disp_ok_q;  // the next MB issued would be dispatched at once
  reg                 disp2_ok_q;  // and the MB after it too (two free src slots)
  reg                 rt_on_q;  // some real-time channel has CH_CTRL.EN
  reg                 n_slot_q;  // the next group's slots are free (below)
  reg                 n_fit_q;  // the next group's rows fit in CH_STG_SLOT_CNT - 1 slots
  reg                 n_d16_q;  // d16 of this group is final

  assign hpush = hv_q && src_in_rdy && rfc_in_rdy && nbr_in_rdy;

  // ---- Group start conditions --------------------------------------------------------------
  wire [FV_MBY_W-1:0] g_rem = hm1_q - gy0_q;  // rows left after the first - 1
  wire [2:0] g_rows = (g_rem >= 3) ? 3'd4 : {1'b0, g_rem[1:0]} + 3'd1;
  wire [4:0] g_cnt = sch_reg_stg_cnt_v[ch_q];
  wire [4:0] g_used = sused_q_v[ch_q];
  wire g_slots = ((g_cnt - g_used) >= {2'b00, g_rows});
  wire g_d16 = (ft_q == FV_FTYPE_I) || (gy0_q == {FV_MBY_W{1'b0}}) || d16_ok[ch_q];
  wire [FV_POS_W-1:0] g_w = {{(FV_POS_W - FV_MBX_W - 1) {1'b0}}, {1'b0, wm1_q} + 1'b1};
  wire g_go = g_slots && g_d16 && !gv_q && !armv_q;

  // ---- Next group of the run, one cycle ahead ----------------------------------------------
  // When this group is not the frame's last (g_rem >= 4), the next group has min(4, g_rem - 3)
  // rows. n_slot_q: the channel has that many free slots; n_fit_q: COUNT - 1 covers them (they
  // can come free while this group's last row still holds its slot); n_d16_q: d16 of this
  // group is final (I frames need none). At the group's last MB the flags are one cycle old.
  // A flag that is true stays true until that MB is issued: in a group the run's slots in use
  // only fall (slots are assigned only at a group start), and d16_ok only rises between two
  // arms of the channel (the next arm follows the last MB). The group's own assignment and arm
  // are in the flags before its last MB: the slots in use rise one cycle after the group start,
  // the arm clears d16_ok two cycles after it, and the last MB (of row 3, after four row QP
  // answers) is issued at least 10 cycles after it. So a one-cycle-old "free" or "final" holds
  // now, a run never continues into a wait, and a stale "not yet" only holds the MB one cycle.
  wire [2:0] n_rows = (g_rem >= 7) ? 3'd4 : {1'b0, g_rem[1:0]} + 3'd1;

  // ---- Walk: the MB at (x_q, r_q) ----------------------------------------------------------
  wire w_in = !x_q[XW-1] && (x_q[XW-2:0] <= {1'b0, wm1_q});
  wire [FV_MBX_W-1:0] w_x = x_q[FV_MBX_W-1:0];
  wire [FV_MBY_W-1:0] w_y = gy0_q + {{(FV_MBY_W - 2) {1'b0}}, r_q};
  wire w_rlast = (r_q == rows_q[1:0] - 2'd1);  // last row of the group
  wire w_xlast = (w_x == wm1_q);
  wire w_x0 = (w_x == {FV_MBX_W{1'b0}});
  wire w_last = (SKW == 0) ? (w_rlast && w_xlast) : (w_rlast && (t_q == tlast_q));
  wire w_needqp = w_in && w_x0 && !qpv_q[r_q];
  wire w_abt = sch_abort[tag_q];
  // The first MB of a segment (group, or row in rows-in-turn order) waits until its group-start
  // event has been taken by rfc, so the event precedes the segment's MB commands on every path.
  wire w_segf = w_x0 && ((SKW == 0) || (r_q == 2'd0));
  // Slice position of the row
  wire                s_row0 = (slh_q == FV_SLH_ROW) ? 1'b1 :
                               (slh_q == FV_SLH_GROUP) ? (r_q == 2'd0) :
                               (w_y == {FV_MBY_W{1'b0}});
  wire a_a = !w_x0;
  wire a_b = !s_row0;
  wire a_c = a_b && !w_xlast;
  wire a_d = a_b && !w_x0;
  wire [1:0] r_up = r_q - 2'd1;
  wire f_glast = w_rlast && w_xlast;
  wire f_flast = lastg_q && f_glast;
  // A best-effort run also ends here when the next group's slots are not free and cannot come
  // free while this MB waits (n_fit_q: the next group needs every slot of the channel).
  wire                e_run = f_flast || w_abt ||
                              (!cls_q && (st_wait_rt || (!n_slot_q && !n_fit_q) ||
                                          (st_wait_be && ((gcnt_q + 8'd1) >=
                                                          sch_reg_quantum_v[ch_q]))));
  // A best-effort run that would continue past this group holds the group's last MB, deciding
  // again in every cycle, until the next group can start at once: its slots are free, d16 of
  // this group is final, and while a real-time channel is enabled src has taken every MB
  // before it, takes MBs and has two free slots (disp2_ok_q). So a real-time doorbell until
  // that MB's issue still ends the run here, the run never waits before the next group's first
  // MB, and that MB finds a free src slot when it is issued.
  wire f_hold = f_glast && !e_run && !cls_q && (!n_slot_q || !n_d16_q || (rt_on_q && !disp2_ok_q));
  wire w_emit = (sq_q == Q_EMIT) && w_in && !w_needqp && (!hv_q || hpush) && !(w_segf && gv_q) &&
                !f_hold;
  wire w_adv = (sq_q == Q_EMIT) && (w_emit || !w_in);
  // An aborted run ends at its group's last MB: every row holding a slot gets its ROW_LAST MB
  wire f_fin = f_glast && e_run;  // this MB ends the run
  wire f_aend = w_abt && f_glast;  // the aborted run's last MB
  wire f_slast = (slh_q == FV_SLH_ROW) ? w_xlast : (slh_q == FV_SLH_GROUP) ? f_glast : f_flast;
  reg [FV_MBF_N-1:0] w_flg;
  reg [FV_MBH_W-1:0] w_hdr;

  always @(*) begin
    w_flg = {FV_MBF_N{1'b0}};
    w_flg[FV_MBF_FRM_FIRST] = (pos_q == {FV_POS_W{1'b0}});
    w_flg[FV_MBF_FRM_LAST] = f_flast || f_aend;
    w_flg[FV_MBF_RUN_FIRST] = runf_q;
    w_flg[FV_MBF_RUN_LAST] = f_fin;
    w_flg[FV_MBF_GRP_FIRST] = w_x0 && (r_q == 2'd0);
    w_flg[FV_MBF_GRP_LAST] = f_glast;
    w_flg[FV_MBF_ROW_FIRST] = w_x0;
    w_flg[FV_MBF_ROW_LAST] = w_xlast;
    w_flg[FV_MBF_SLC_FIRST] = w_x0 && s_row0;
    w_flg[FV_MBF_SLC_LAST] = f_slast || f_aend;
    w_flg[FV_MBF_SLC_ROW0] = s_row0;
    w_flg[FV_MBF_QPD] = w_x0 && !s_row0;
    w_hdr = {FV_MBH_W{1'b0}};
    w_hdr[FV_MBH_TAG_LSB +: FV_MBH_TAG_W] = tag_q;
    w_hdr[FV_MBH_CH_LSB +: FV_MBH_CH_W] = ch_q;
    w_hdr[FV_MBH_FT_LSB +: FV_MBH_FT_W] = ft_q;
    w_hdr[FV_MBH_MBX_LSB +: FV_MBH_MBX_W] = w_x;
    w_hdr[FV_MBH_MBY_LSB +: FV_MBH_MBY_W] = w_y;
    w_hdr[FV_MBH_POS_LSB +: FV_MBH_POS_W] = pos_q;
    w_hdr[FV_MBH_DEPV_LSB] = a_a || a_b;
    w_hdr[FV_MBH_DEP_LSB +: FV_MBH_DEP_W] = a_a ? lpos_q[r_q] :
                                            a_c ? px1_q[r_up] :
                                            a_b ? px0_q[r_up] : {FV_POS_W{1'b0}};
    w_hdr[FV_MBH_GROW_LSB +: FV_MBH_GROW_W] = r_q;
    w_hdr[FV_MBH_AVL_LSB + FV_AVL_A] = a_a;
    w_hdr[FV_MBH_AVL_LSB + FV_AVL_B] = a_b;
    w_hdr[FV_MBH_AVL_LSB + FV_AVL_C] = a_c;
    w_hdr[FV_MBH_AVL_LSB + FV_AVL_D] = a_d;
    w_hdr[FV_MBH_FLG_LSB +: FV_MBH_FLG_W] = w_flg;
    w_hdr[FV_MBH_QP_LSB +: FV_MBH_QP_W] = qp_q[r_q];
    w_hdr[FV_MBH_STG_LSB +: FV_MBH_STG_W] = stg_q[r_q];
    w_hdr[FV_MBH_BTOP_LSB +: FV_MBH_BTOP_W] = btop_a_q;
    w_hdr[FV_MBH_BTOP_LSB + FV_MBH_BTOP_W +: FV_MBH_BTOP_W] = btop_b_q;
  end

  // ---- Belt tops (doc/belt.rst, belt position), in MB rows ---------------------------------
  // pre = Y_s + d16 - TOP_OFS; BTOP = min(max(pre, -TOP_OFS), max(-TOP_OFS, H + TOP_OFS - ROWS))
  wire [BW-1:0] b_ys = {2'b00, (SKW == 0) ? w_y : gy0_q};
  wire [BW-1:0] b_h = {2'b00, hm1_q} + {{(BW - 1) {1'b0}}, 1'b1};
  wire [BW-1:0] b_lo_p = -P_TO[BW-1:0];
  wire [BW-1:0] b_lo_b = -B_TO[BW-1:0];
  wire b_isb = (ft_q == FV_FTYPE_B);
  wire [BW-1:0] b_lo = b_isb ? b_lo_b : b_lo_p;
  wire [BW-1:0] b_hi = b_isb ? bhi_b_q : bhi_p_q;
  wire [BW-1:0] b_to = b_isb ? B_TO[BW-1:0] : P_TO[BW-1:0];
  wire [BW-1:0] b_ca1 = ($signed(bpre_a_q) < $signed(b_lo)) ? b_lo : bpre_a_q;
  wire [BW-1:0] b_ca = ($signed(b_ca1) > $signed(b_hi)) ? b_hi : b_ca1;
  wire [BW-1:0] b_cb1 = ($signed(bpre_b_q) < $signed(b_lo)) ? b_lo : bpre_b_q;
  wire [BW-1:0] b_cb = ($signed(b_cb1) > $signed(b_hi)) ? b_hi : b_cb1;
  wire [BW-1:0] b_hp = b_h + P_TO[BW-1:0] - P_RW[BW-1:0];
  wire [BW-1:0] b_hb = b_h + B_TO[BW-1:0] - B_RW[BW-1:0];
  wire b_use_a = (ft_q != FV_FTYPE_I);
  wire [BW-1:0] b_top_a = b_use_a ? b_ca : {BW{1'b0}};
  wire [BW-1:0] b_top_b = b_isb ? b_cb : {BW{1'b0}};

  // ---- Staging slot arithmetic -------------------------------------------------------------
  wire [3:0] s_wr = swr_q_v[ch_q];
  reg [4:0] s_slot[0:3];  // (s_wr + r) modulo COUNT
  reg [4:0] s_next;  // (s_wr + rows) modulo COUNT
  always @(*) begin
    for (i2 = 0; i2 < 4; i2 = i2 + 1) begin
      s_slot[i2] = {1'b0, s_wr} + i2[4:0];
      if (s_slot[i2] >= g_cnt) begin
        s_slot[i2] = s_slot[i2] - g_cnt;
      end
    end
    s_next = {1'b0, s_wr} + {2'b00, rows_q};
    if (s_next >= g_cnt) begin
      s_next = s_next - g_cnt;
    end
  end

  // ---- Sequencer FSM -----------------------------------------------------------------------
  wire g_send = (sq_q == Q_GSEND) && !gv_q;  // group or row event leaves
  wire g_new = g_send && !rowev_q;  // a new group starts
  wire rq_take = rqv_q && sch_rc_rq_ready;
  wire qp_take = (sq_q == Q_QW) && rc_sch_qp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_q    <= Q_IDLE;
      tag_q   <= {FV_TAG_W{1'b0}};
      ch_q    <= {FV_CH_W{1'b0}};
      ft_q    <= FV_FTYPE_I;
      cls_q   <= 1'b0;
      wm1_q   <= {FV_MBX_W{1'b0}};
      hm1_q   <= {FV_MBY_W{1'b0}};
      slh_q   <= FV_SLH_ROW;
      gcnt_q  <= 8'd0;
      runf_q  <= 1'b0;
      grpf_q  <= 1'b0;
      gy0_q   <= {FV_MBY_W{1'b0}};
      rows_q  <= 3'd4;
      lastg_q <= 1'b0;
      tlast_q <= {TW{1'b0}};
      t_q     <= {TW{1'b0}};
      r_q     <= 2'd0;
      x_q     <= {XW{1'b0}};
      pos_q   <= {FV_POS_W{1'b0}};
      rowev_q <= 1'b0;
      qpv_q   <= 4'd0;
      endv_q  <= 1'b0;
      endf_q  <= 1'b0;
    end else begin
      endv_q <= 1'b0;
      case (sq_q)
        Q_IDLE: begin
          if (st_run_valid) begin
            sq_q   <= Q_GWAIT;
            tag_q  <= st_run_tag;
            ch_q   <= st_run_ch;
            ft_q   <= st_run_ent[FV_FTB_FT_LSB +: FV_FTB_FT_W];
            cls_q  <= st_run_ent[FV_FTB_CLS_LSB];
            wm1_q  <= st_run_ent[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W];
            hm1_q  <= st_run_ent[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W];
            slh_q  <= st_run_ent[FV_FTB_SLH_LSB +: FV_FTB_SLH_W];
            gcnt_q <= 8'd0;
            runf_q <= 1'b1;
            grpf_q <= 1'b1;
            gy0_q  <= st_run_resume ? rgy_q_v[st_run_ch] : {FV_MBY_W{1'b0}};
            pos_q  <= st_run_resume ? rpos_q_v[st_run_ch] : {FV_POS_W{1'b0}};
          end
        end
        Q_GWAIT: begin
          if (g_go) begin
            sq_q    <= Q_GCALC;
            rows_q  <= g_rows;
            lastg_q <= (g_rem <= 3);
            rowev_q <= 1'b0;
            r_q     <= 2'd0;
          end
        end
        Q_GCALC: begin
          sq_q    <= Q_GBT;
          tlast_q <= {1'b0, wm1_q} + SKW[TW-1:0] * {{(TW - 3) {1'b0}}, rows_q - 3'd1};
        end
        Q_GBT: sq_q <= Q_GSEND;
        Q_GSEND: begin
          if (!gv_q) begin
            sq_q <= Q_EMIT;
            t_q  <= {TW{1'b0}};
            x_q  <= {XW{1'b0}};
            if (!rowev_q) begin
              qpv_q  <= 4'd0;
              grpf_q <= 1'b0;
            end
          end
        end
        Q_EMIT: begin
          if (w_needqp && !rqv_q) begin
            sq_q <= Q_RQ;
          end else if (w_adv) begin
            if (w_emit) begin
              pos_q  <= pos_q + 1'b1;
              runf_q <= 1'b0;
            end
            if (w_emit && f_fin) begin
              sq_q   <= Q_REND;
              endf_q <= f_flast || w_abt;
            end else if (w_last) begin
              sq_q   <= Q_GWAIT;
              gy0_q  <= gy0_q + 4;
              gcnt_q <= gcnt_q + 8'd1;
            end else if (SKW == 0) begin
              if (w_xlast) begin
                r_q     <= r_q + 2'd1;
                x_q     <= {XW{1'b0}};
                rowev_q <= 1'b1;
                sq_q    <= Q_GBT;
              end else begin
                x_q <= x_q + 1'b1;
              end
            end else if (w_rlast) begin
              r_q <= 2'd0;
              t_q <= t_q + 1'b1;
              x_q <= {{(XW - TW) {1'b0}}, t_q} + 1'b1;
            end else begin
              r_q <= r_q + 2'd1;
              x_q <= x_q - SKW[XW-1:0];
            end
          end
        end
        Q_RQ: begin
          if (rq_take) begin
            sq_q <= Q_QW;
          end
        end
        Q_QW: begin
          if (qp_take) begin
            sq_q       <= Q_EMIT;
            qpv_q[r_q] <= 1'b1;
          end
        end
        default: begin
          sq_q   <= Q_IDLE;
          endv_q <= 1'b1;
        end
      endcase
    end
  end

  // Per-row datapath registers
  always @(posedge clk) begin
    if (w_emit) begin
      lpos_q[r_q] <= pos_q;
      if (w_x0) begin
        px0_q[r_q] <= pos_q;
      end
      if (w_x == {{(FV_MBX_W - 1) {1'b0}}, 1'b1}) begin
        px1_q[r_q] <= pos_q;
      end
    end
    if (qp_take) begin
      qp_q[r_q] <= rc_sch_qp_data;
    end
    if (g_new) begin
      for (i4 = 0; i4 < 4; i4 = i4 + 1) begin
        stg_q[i4] <= s_slot[i4][FV_STG_SLOT_W-1:0];
      end
    end
  end

  // Belt top pipeline: d16 (GCALC), unclamped top (GBT), clamp into the MB registers (GSEND)
  always @(posedge clk) begin
    if (sq_q == Q_GCALC) begin
      d16a_q  <= (gy0_q == {FV_MBY_W{1'b0}}) ? 4'd0 : d16_l0_v[ch_q];
      d16b_q  <= (gy0_q == {FV_MBY_W{1'b0}}) ? 4'd0 : d16_l1_v[ch_q];
      bhi_p_q <= ($signed(b_hp) < $signed(b_lo_p)) ? b_lo_p : b_hp;
      bhi_b_q <= ($signed(b_hb) < $signed(b_lo_b)) ? b_lo_b : b_hb;
    end
    if (sq_q == Q_GBT) begin
      bpre_a_q <= b_ys + {{(BW - 4) {d16a_q[3]}}, d16a_q} - b_to;
      bpre_b_q <= b_ys + {{(BW - 4) {d16b_q[3]}}, d16b_q} - b_to;
    end
    if (g_send) begin
      btop_a_q <= b_top_a;
      btop_b_q <= b_top_b;
    end
  end

  // ---- Output registers --------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hv_q   <= 1'b0;
      gv_q   <= 1'b0;
      rqv_q  <= 1'b0;
      armv_q <= 1'b0;
      armz_q <= 1'b0;
    end else begin
      if (w_emit) begin
        hv_q <= 1'b1;
      end else if (hpush) begin
        hv_q <= 1'b0;
      end
      if (g_send) begin
        gv_q <= 1'b1;
      end else if (sch_rfc_grp_ready) begin
        gv_q <= 1'b0;
      end
      if ((sq_q == Q_EMIT) && w_needqp && !rqv_q) begin
        rqv_q <= 1'b1;
      end else if (sch_rc_rq_ready) begin
        rqv_q <= 1'b0;
      end
      armv_q <= g_new && (ft_q != FV_FTYPE_I);
      if (g_new) begin
        armz_q <= (nmb_q <= FV_BELT_AVG_EXCL[FV_POS_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (w_emit) begin
      hd_q <= w_hdr;
    end
    if (sq_q == Q_GCALC) begin
      nmb_q <= (rows_q == 3'd4) ? {g_w[FV_POS_W-3:0], 2'b00} :
               (rows_q == 3'd3) ? {g_w[FV_POS_W-2:0], 1'b0} + g_w :
               (rows_q == 3'd2) ? {g_w[FV_POS_W-2:0], 1'b0} : g_w;
    end
    if (g_new) begin
      arml_q <= {1'b0, pos_q} + {1'b0, nmb_q} - FV_BELT_AVG_EXCL[PW1-1:0];
    end
    if (g_send) begin
      gd_q <= {FV_GRP_W{1'b0}};
      gd_q[FV_GRP_TAG_LSB +: FV_GRP_TAG_W] <= tag_q;
      gd_q[FV_GRP_CH_LSB +: FV_GRP_CH_W] <= ch_q;
      gd_q[FV_GRP_FT_LSB +: FV_GRP_FT_W] <= ft_q;
      gd_q[FV_GRP_GY0_LSB +: FV_GRP_GY0_W] <= gy0_q;
      gd_q[FV_GRP_ROWS_LSB +: FV_GRP_ROWS_W] <= rows_q;
      gd_q[FV_GRP_BTOP_LSB +: FV_GRP_BTOP_W] <= b_top_a;
      gd_q[FV_GRP_BTOP_LSB + FV_GRP_BTOP_W +: FV_GRP_BTOP_W] <= b_top_b;
      gd_q[FV_GRP_RIT_LSB] <= (SKW == 0);
      gd_q[FV_GRP_RROW_LSB +: FV_GRP_RROW_W] <= (SKW == 0) ? r_q : 2'd0;
      gd_q[FV_GRP_RUNF_LSB] <= grpf_q && !rowev_q;
      gd_q[FV_GRP_FRMF_LSB] <= (gy0_q == {FV_MBY_W{1'b0}}) && !rowev_q;
    end
    if ((sq_q == Q_EMIT) && w_needqp && !rqv_q) begin
      rqd_q                                 <= {FV_RCQ_W{1'b0}};
      rqd_q[FV_RCQ_TAG_LSB +: FV_RCQ_TAG_W] <= tag_q;
      rqd_q[FV_RCQ_CH_LSB +: FV_RCQ_CH_W]   <= ch_q;
      rqd_q[FV_RCQ_FT_LSB +: FV_RCQ_FT_W]   <= ft_q;
      rqd_q[FV_RCQ_POS_LSB +: FV_RCQ_POS_W] <= pos_q;
      rqd_q[FV_RCQ_MBY_LSB +: FV_RCQ_MBY_W] <= w_y;
      rqd_q[FV_RCQ_FRM0_LSB]                <= (w_y == {FV_MBY_W{1'b0}});
      rqd_q[FV_RCQ_SLC0_LSB]                <= s_row0;
    end
  end

  // ---- Per-channel registers: preemption and staging slots ---------------------------------
  // Next state of pre_q, rgy_q, rpos_q, rhm1_q, rfi_q, swr_q, sused_q
  reg [         NUM_CH-1:0] pre_q_nx;
  reg [NUM_CH*FV_MBY_W-1:0] rgy_q_nx;
  reg [NUM_CH*FV_POS_W-1:0] rpos_q_nx;
  reg [NUM_CH*FV_MBY_W-1:0] rhm1_q_nx;
  reg [         NUM_CH-1:0] rfi_q_nx;
  reg [       NUM_CH*4-1:0] swr_q_nx;
  reg [       NUM_CH*5-1:0] sused_q_nx;
  always @(*) begin
    pre_q_nx   = pre_q;
    rgy_q_nx   = rgy_q;
    rpos_q_nx  = rpos_q;
    rhm1_q_nx  = rhm1_q;
    rfi_q_nx   = rfi_q;
    swr_q_nx   = swr_q;
    sused_q_nx = sused_q;
    for (i8 = 0; i8 < NUM_CH; i8 = i8 + 1) begin
      if (st_run_valid && (st_run_ch == i8[FV_CH_W-1:0])) begin
        pre_q_nx[i8] = 1'b0;
      end
      if (w_emit && f_fin && !(f_flast || w_abt) && (ch_q == i8[FV_CH_W-1:0])) begin
        pre_q_nx[i8]                       = 1'b1;
        rgy_q_nx[i8*FV_MBY_W +: FV_MBY_W]  = gy0_q + 4;
        rpos_q_nx[i8*FV_POS_W +: FV_POS_W] = pos_q + 1'b1;
        rhm1_q_nx[i8*FV_MBY_W +: FV_MBY_W] = hm1_q;
        rfi_q_nx[i8]                       = (ft_q == FV_FTYPE_I);
      end
      if (ret_drop[i8]) begin
        pre_q_nx[i8] = 1'b0;
      end
      if (g_new && (ch_q == i8[FV_CH_W-1:0])) begin
        swr_q_nx[i8*4 +: 4] = s_next[3:0];
      end
      sused_q_nx[i8*5 +: 5] = sused_q[i8*5 +: 5] +
                           ((g_new && (ch_q == i8[FV_CH_W-1:0])) ? {2'b00, rows_q} : 5'd0) -
                           ((nal_sch_free_valid && (nal_sch_free_ch == i8[FV_CH_W-1:0])) ?
                            5'd1 : 5'd0);
      // CH_CTRL.EN rising: the slot counters restart at 0 (doc/formats.rst, row staging
      // slots); the channel is idle then, so no slot is in use.
      if (sch_reg_ch_en[i8] && !en_d_q[i8]) begin
        swr_q_nx[i8*4 +: 4]   = 4'd0;
        sused_q_nx[i8*5 +: 5] = 5'd0;
      end
    end
  end

  // CH_CTRL.EN of the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_d_q <= {NUM_CH{1'b0}};
    end else begin
      en_d_q <= sch_reg_ch_en;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_q   <= {NUM_CH{1'b0}};
      rgy_q   <= {(NUM_CH * FV_MBY_W) {1'b0}};
      rpos_q  <= {(NUM_CH * FV_POS_W) {1'b0}};
      rhm1_q  <= {(NUM_CH * FV_MBY_W) {1'b0}};
      rfi_q   <= {NUM_CH{1'b0}};
      swr_q   <= {(NUM_CH * 4) {1'b0}};
      sused_q <= {(NUM_CH * 5) {1'b0}};
    end else begin
      pre_q   <= pre_q_nx;
      rgy_q   <= rgy_q_nx;
      rpos_q  <= rpos_q_nx;
      rhm1_q  <= rhm1_q_nx;
      rfi_q   <= rfi_q_nx;
      swr_q   <= swr_q_nx;
      sused_q <= sused_q_nx;
    end
  end

  // ---- Group readiness for the channel choice (doc/sched.rst, group readiness) -------------
  // A channel with a preempted frame: CH_STG_SLOT_CNT minus its slots in use covers the rows of
  // the frame's next group, min(4, H_mb - rgy), and for a P or B frame d16_ok is 1; a channel
  // without one: no slot in use. Registered; while the channel has no run both only improve.
  reg [  NUM_CH-1:0] grp_rdy_q;
  reg [  NUM_CH-1:0] grp_rdy_nx;
  reg [FV_MBY_W-1:0] r_rem;  // rows of the next group - 1, unclamped
  reg [         2:0] r_rows;  // rows of the next group
  always @(*) begin
    for (i9 = 0; i9 < NUM_CH; i9 = i9 + 1) begin
      r_rem = rhm1_q_v[i9] - rgy_q_v[i9];
      r_rows = (r_rem >= 3) ? 3'd4 : {1'b0, r_rem[1:0]} + 3'd1;
      grp_rdy_nx[i9] = pre_q[i9] ?
                       (((sch_reg_stg_cnt_v[i9] - sused_q_v[i9]) >= {2'b00, r_rows}) &&
                        (rfi_q[i9] || d16_ok[i9])) :
                       (sused_q_v[i9] == 5'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_rdy_q <= {NUM_CH{1'b0}};
    end else begin
      grp_rdy_q <= grp_rdy_nx;
    end
  end

  // ---- MB command FIFOs (one per consumer, each in coding order) ---------------------------
  wire [2:0] src_lvl;
  wire [2:0] rfc_lvl;
  wire [2:0] nbr_lvl;

  fv_fifo_sync #(
    .WIDTH  (FV_MBH_W),
    .DEPTH  (4),
    .OUT_REG(1),
    .LEVEL_W(3)
  ) u_src_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (hpush),
    .in_ready (src_in_rdy),
    .in_data  (hd_q),
    .out_valid(sch_src_mbc_valid),
    .out_ready(sch_src_mbc_ready),
    .out_data (sch_src_mbc_data),
    .level    (src_lvl)
  );

  fv_fifo_sync #(
    .WIDTH  (FV_MBH_W),
    .DEPTH  (4),
    .OUT_REG(1),
    .LEVEL_W(3)
  ) u_rfc_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (hpush),
    .in_ready (rfc_in_rdy),
    .in_data  (hd_q),
    .out_valid(sch_rfc_mbc_valid),
    .out_ready(sch_rfc_mbc_ready),
    .out_data (sch_rfc_mbc_data),
    .level    (rfc_lvl)
  );

  fv_fifo_sync #(
    .WIDTH  (FV_MBH_W),
    .DEPTH  (4),
    .OUT_REG(1),
    .LEVEL_W(3)
  ) u_nbr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (hpush),
    .in_ready (nbr_in_rdy),
    .in_data  (hd_q),
    .out_valid(sch_nbr_mbc_valid),
    .out_ready(sch_nbr_mbc_ready),
    .out_data (sch_nbr_mbc_data),
    .level    (nbr_lvl)
  );

  // ---- Dispatch ready ----------------------------------------------------------------------
  // Every MB command issued so far has been taken by src (header register and src FIFO empty),
  // the rfc and nbr FIFOs have room and src takes a command now: the next MB would go to src as
  // soon as the sequencer issues it. The frame start engine commits a best-effort start only
  // then, and while a real-time channel is enabled a continuing best-effort run issues its
  // group's last MB only then (f_hold), so that each best-effort decision is taken where its MB
  // is dispatched. disp2_ok_q adds two free src slots for the held MB and the next group's first
  // MB. rt_on_q: a real-time channel is enabled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_ok_q  <= 1'b0;
      disp2_ok_q <= 1'b0;
      rt_on_q    <= 1'b0;
    end else begin
      disp_ok_q <= !hv_q && (src_lvl == 3'd0) && rfc_in_rdy && nbr_in_rdy && sch_src_mbc_ready;
      disp2_ok_q <= !hv_q && (src_lvl == 3'd0) && rfc_in_rdy && nbr_in_rdy && sch_src_mbc_ready &&
                    src_sch_room2;
      rt_on_q <= ((sch_reg_ch_en & sch_reg_class) != {NUM_CH{1'b0}});
    end
  end

  // Next group of the run, one cycle ahead (n_rows above)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_slot_q <= 1'b0;
      n_fit_q  <= 1'b0;
      n_d16_q  <= 1'b0;
    end else begin
      n_slot_q <= ((g_cnt - g_used) >= {2'b00, n_rows});
      n_fit_q  <= ((g_cnt - 5'd1) >= {2'b00, n_rows});
      n_d16_q  <= (ft_q == FV_FTYPE_I) || d16_ok[ch_q];
    end
  end

  // ---- Outputs -----------------------------------------------------------------------------
  assign seq_disp_ok       = disp_ok_q;
  assign seq_need_run      = (sq_q == Q_IDLE) && !sch_reg_soft_rst;
  assign sch_rfc_grp_valid = gv_q;
  assign sch_rfc_grp_data  = gd_q;
  assign sch_rc_rq_valid   = rqv_q;
  assign sch_rc_rq_data    = rqd_q;
  assign rc_sch_qp_ready   = (sq_q == Q_QW);
  assign seq_arm_valid     = armv_q;
  assign seq_arm_tag       = tag_q;
  assign seq_arm_ch        = ch_q;
  assign seq_arm_pos0      = pos_q;
  assign seq_arm_lim       = arml_q;
  assign seq_arm_zero      = armz_q;
  assign seq_end_valid     = endv_q;
  assign seq_end_tag       = tag_q;
  assign seq_end_frm       = endf_q;
  assign seq_pre           = pre_q;
  assign seq_res_gy        = rgy_q;
  assign seq_grp_rdy       = grp_rdy_q;

  wire seq_unused = ^{nal_sch_free_slot, rfc_lvl, nbr_lvl, st_run_ent};

endmodule
