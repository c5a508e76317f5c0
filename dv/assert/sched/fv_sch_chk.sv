// fv_sch_chk: bound checker of fv_sch_cmd, the command processor of the channel scheduler.
// Checks: the stream rules (valid and payload held until ready, no X on valids) of every stream
// it drives and of the rate-control answer it takes; the frame-parameter table rules (an entry
// is written only while free, its valid bit rises only after the write, it does not change
// while valid, abort bits only on valid tags, retirement of valid tags, one at a time); the tag
// reserve (at most FV_TAG_BE valid entries of best-effort runs, a best-effort run written only
// while fewer were valid); the MB command order on each of the three streams (consecutive
// positions, runs not interleaved, RUN_FIRST after RUN_LAST, tag valid, coordinates inside the
// frame, DEP before POS, row and frame flags); the group-start event before its segment's first
// MB command; one row QP request open at most; staging slots in use never above the slot count;
// the descriptor client's burst shapes and write-data order; non-empty interrupt records; a run
// starts only on an idle sequencer, a best-effort run commits only with seq_disp_ok, a pre-check
// never starts one, a completion record only for a full descriptor slot, CH_STATUS.BUSY falls
// only as CH_DESC_TAIL advances and CH_CTRL.EN rises only while BUSY is 0; a best-effort run
// starts, and waits in the group wait, only while its group can start at once (free slots for
// its rows, d16 final), its group-start events come at most 5 cycles after its start and 4
// after the previous group's last MB enters the header register; a best-effort candidate has
// seq_grp_rdy, which without a preempted frame means no slot in use.
// Bound by dv/assert/sched/fv_sch_bind.sv; violations go through fv_chk_log_pkg.
module fv_sch_chk #(
  parameter int NUM_CH           = 8,       // channels (descriptor rings)
  parameter int MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter int MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter int P_SR_X           = 128,     // P search range, +/- full-pel
  parameter int P_SR_Y           = 64,
  parameter int B_SR_X           = 64,      // B search range per reference
  parameter int B_SR_Y           = 32,
  parameter int IME_CAND         = 16,      // coarse candidates per cycle
  parameter int RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter int BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter int P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter int P_BELT_COLS      = 512,
  parameter int B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter int B_BELT_COLS      = 400,
  parameter int GROUP_ROWS       = 4,       // MB rows per group
  parameter int GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter int ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter int AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter int AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter int AXI_ID_W         = 4,       // AXI ID width, bits
  parameter int MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter int MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter int FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  ft_wr_en,
  ft_wr_tag,
  ft_busy,
  ft_clr,
  src_valid,
  src_ready,
  src_data,
  rfc_valid,
  rfc_ready,
  rfc_data,
  nbr_valid,
  nbr_ready,
  nbr_data,
  grp_valid,
  grp_ready,
  grp_data,
  rq_valid,
  rq_ready,
  rq_data,
  qp_valid,
  qp_ready,
  qp_data,
  ar_valid,
  ar_ready,
  ar_data,
  aw_valid,
  aw_ready,
  aw_data,
  w_valid,
  w_ready,
  w_data,
  w_last,
  ev_valid,
  ev_ready,
  ev_ch,
  ev_cause,
  seq_hpush,
  seq_hdata,
  seq_segmode,
  stg_cnt,
  stg_used,
  st_run_valid,
  seq_need_run,
  seq_disp_ok,
  ft_wr_be,
  st_pc,
  cpl_push,
  cpl_ch,
  stat_busy,
  stat_tail,
  reg_ch_en,
  slot_full,
  st_run_tag,
  st_run_ch,
  st_run_ent,
  seq_state,
  seq_hv,
  d16_ok,
  seq_pre,
  seq_res_gy,
  ch_class,
  arb_cand,
  seq_grp_rdy
);

  // Configuration constants under their CFG_* names for the include files
  localparam int CFG_NUM_CH = NUM_CH;
  localparam int CFG_MAX_WIDTH = MAX_WIDTH;
  localparam int CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam int CFG_P_SR_X = P_SR_X;
  localparam int CFG_P_SR_Y = P_SR_Y;
  localparam int CFG_B_SR_X = B_SR_X;
  localparam int CFG_B_SR_Y = B_SR_Y;
  localparam int CFG_IME_CAND = IME_CAND;
  localparam int CFG_RFC_BANKS = RFC_BANKS;
  localparam int CFG_BELT_BYTES = BELT_BYTES;
  localparam int CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam int CFG_P_BELT_COLS = P_BELT_COLS;
  localparam int CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam int CFG_B_BELT_COLS = B_BELT_COLS;
  localparam int CFG_GROUP_ROWS = GROUP_ROWS;
  localparam int CFG_GROUP_SKEW = GROUP_SKEW;
  localparam int CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam int CFG_AXI_DATA_W = AXI_DATA_W;
  localparam int CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam int CFG_AXI_ID_W = AXI_ID_W;
  localparam int CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam int CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam int CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam int DSC_BEATS = 128 / FV_MEM_BEAT_B;  // descriptor read burst
  localparam int ST_BEATS = 32 / FV_MEM_BEAT_B;  // status write burst

  input logic clk;
  input logic rst_n;
  // Frame-parameter table
  input logic [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;
  input logic [FV_TAG_N-1:0] sch_ftab_vld;
  input logic [FV_TAG_N-1:0] sch_abort;
  input logic ft_wr_en;
  input logic [FV_TAG_W-1:0] ft_wr_tag;
  input logic [FV_TAG_N-1:0] ft_busy;
  input logic [FV_TAG_N-1:0] ft_clr;
  // MB command streams
  input logic src_valid;
  input logic src_ready;
  input logic [FV_MBH_W-1:0] src_data;
  input logic rfc_valid;
  input logic rfc_ready;
  input logic [FV_MBH_W-1:0] rfc_data;
  input logic nbr_valid;
  input logic nbr_ready;
  input logic [FV_MBH_W-1:0] nbr_data;
  // Group-start event and rate control
  input logic grp_valid;
  input logic grp_ready;
  input logic [FV_GRP_W-1:0] grp_data;
  input logic rq_valid;
  input logic rq_ready;
  input logic [FV_RCQ_W-1:0] rq_data;
  input logic qp_valid;
  input logic qp_ready;
  input logic [FV_QP_W-1:0] qp_data;
  // Descriptor client
  input logic ar_valid;
  input logic ar_ready;
  input logic [FV_MRQ_W-1:0] ar_data;
  input logic aw_valid;
  input logic aw_ready;
  input logic [FV_MRQ_W-1:0] aw_data;
  input logic w_valid;
  input logic w_ready;
  input logic [FV_MEM_DATA_W-1:0] w_data;
  input logic w_last;
  // Interrupt records
  input logic ev_valid;
  input logic ev_ready;
  input logic [FV_CH_W-1:0] ev_ch;
  input logic [5:0] ev_cause;
  // Sequencer internals
  input logic seq_hpush;  // MB header enters the three FIFOs
  input logic [FV_MBH_W-1:0] seq_hdata;
  input logic seq_segmode;  // 1: rows in turn (a segment is a row)
  input logic [NUM_CH*5-1:0] stg_cnt;  // CH_STG_SLOT_CNT per channel
  input logic [NUM_CH*5-1:0] stg_used;  // slots in use per channel
  // Frame start engine and completion records
  input logic st_run_valid;  // a run starts
  input logic seq_need_run;  // the sequencer has no run
  input logic seq_disp_ok;  // a new run's first MB would be dispatched at once
  input logic ft_wr_be;  // the table write is of a best-effort run
  input logic st_pc;  // the start engine works on a pre-check
  input logic cpl_push;  // a completion record enters the status write-back
  input logic [FV_CH_W-1:0] cpl_ch;  // its channel
  input logic [NUM_CH-1:0] stat_busy;  // CH_STATUS.BUSY
  input logic [NUM_CH*16-1:0] stat_tail;  // CH_DESC_TAIL
  input logic [NUM_CH-1:0] reg_ch_en;  // CH_CTRL.EN copy (register file)
  input logic [NUM_CH-1:0] slot_full;  // descriptor slot holds descriptor TAIL
  // Best-effort group readiness
  input logic [FV_TAG_W-1:0] st_run_tag;  // tag of the run that starts
  input logic [FV_CH_W-1:0] st_run_ch;  // its channel
  input logic [FV_FTB_W-1:0] st_run_ent;  // its table entry
  input logic [3:0] seq_state;  // sequencer state (1: group wait)
  input logic seq_hv;  // the sequencer's MB header register holds an MB
  input logic [NUM_CH-1:0] d16_ok;  // belt offset d16 of the channel is final
  input logic [NUM_CH-1:0] seq_pre;  // CH_STATUS.PREEMPTED
  input logic [NUM_CH*FV_MBY_W-1:0] seq_res_gy;  // next group row of the preempted frame
  input logic [NUM_CH-1:0] ch_class;  // CH_CLASS.CLASS (FV_CLS_*)
  input logic [NUM_CH-1:0] arb_cand;  // candidates of the channel choice
  input logic [NUM_CH-1:0] seq_grp_rdy;  // the channel's next group could start at once

  import fv_chk_log_pkg::*;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---- Stream rules ------------------------------------------------------------------------
  a_known :
  assert property (!$isunknown(
    {
      src_valid,
      rfc_valid,
      nbr_valid,
      grp_valid,
      rq_valid,
      qp_ready,
      ar_valid,
      aw_valid,
      w_valid,
      ev_valid,
      ft_wr_en,
      ft_clr,
      sch_ftab_vld,
      sch_abort
    }
  ))
  else fv_chk_log::report("sch_known", "X on a control output");
  a_src_hold :
  assert property (src_valid && !src_ready |=> src_valid && $stable(src_data))
  else fv_chk_log::report("sch_src_hold", "src MB command dropped or changed");
  a_rfc_hold :
  assert property (rfc_valid && !rfc_ready |=> rfc_valid && $stable(rfc_data))
  else fv_chk_log::report("sch_rfc_hold", "rfc MB command dropped or changed");
  a_nbr_hold :
  assert property (nbr_valid && !nbr_ready |=> nbr_valid && $stable(nbr_data))
  else fv_chk_log::report("sch_nbr_hold", "nbr MB command dropped or changed");
  a_grp_hold :
  assert property (grp_valid && !grp_ready |=> grp_valid && $stable(grp_data))
  else fv_chk_log::report("sch_grp_hold", "group-start event dropped or changed");
  a_rq_hold :
  assert property (rq_valid && !rq_ready |=> rq_valid && $stable(rq_data))
  else fv_chk_log::report("sch_rq_hold", "row QP request dropped or changed");
  a_qp_hold :
  assert property (qp_valid && !qp_ready |=> qp_valid && $stable(qp_data))
  else fv_chk_log::report("rc_qp_hold", "row QP answer dropped or changed by rc");
  a_ar_hold :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_data))
  else fv_chk_log::report("sch_ar_hold", "descriptor read request dropped or changed");
  a_aw_hold :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_data))
  else fv_chk_log::report("sch_aw_hold", "status write request dropped or changed");
  a_w_hold :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_last}))
  else fv_chk_log::report("sch_w_hold", "status write data dropped or changed");
  a_ev_hold :
  assert property (ev_valid && !ev_ready |=> ev_valid && $stable({ev_ch, ev_cause}))
  else fv_chk_log::report("sch_ev_hold", "interrupt record dropped or changed");
  a_ev_cause :
  assert property (ev_valid |-> ev_cause != 6'd0)
  else fv_chk_log::report("sch_ev_cause", "interrupt record without a cause");

  // ---- Frame-parameter table ---------------------------------------------------------------
  a_ft_wr_free :
  assert property (ft_wr_en |-> !ft_busy[ft_wr_tag])
  else fv_chk_log::report("sch_ft_wr_free", "table entry written while in use");
  a_ft_clr_one :
  assert property ($onehot0(ft_clr))
  else fv_chk_log::report("sch_ft_clr_one", "more than one tag retired at once");
  a_ft_clr_vld :
  assert property ((ft_clr & ~sch_ftab_vld) == '0)
  else fv_chk_log::report("sch_ft_clr_vld", "retirement of a tag that is not valid");

  // Registered copies instead of $past, $stable and $rose, which Verilator evaluates wrongly
  // inside generate loops of more than one iteration.
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab_d;  // table of the previous cycle
  logic [         FV_TAG_N-1:0] vld_d;  // valid bits of the previous cycle
  logic [         FV_TAG_N-1:0] wr_d1;  // entry written one cycle ago
  logic [         FV_TAG_N-1:0] wr_d2;  // entry written two cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_d <= '0;
      wr_d1 <= '0;
      wr_d2 <= '0;
    end else begin
      vld_d <= sch_ftab_vld;
      wr_d1 <= ft_wr_en ? (FV_TAG_N'(1) << ft_wr_tag) : '0;
      wr_d2 <= wr_d1;
    end
  end
  always_ff @(posedge clk) ftab_d <= sch_ftab;

  for (genvar t = 0; t < FV_TAG_N; t++) begin : g_tag
    a_ft_stable :
    assert property (sch_ftab_vld[t] && vld_d[t] |->
                     sch_ftab[t*FV_FTB_W +: FV_FTB_W] == ftab_d[t*FV_FTB_W +: FV_FTB_W])
    else fv_chk_log::report("sch_ft_stable", "table entry changed while valid");
    a_ft_rise :
    assert property (sch_ftab_vld[t] && !vld_d[t] |-> wr_d2[t])
    else fv_chk_log::report("sch_ft_rise", "entry valid without a preceding write");
    a_abort_vld :
    assert property (sch_abort[t] |-> sch_ftab_vld[t])
    else fv_chk_log::report("sch_abort_vld", "abort bit of a tag that is not valid");
  end

  // ---- Frame start and completion ----------------------------------------------------------
  a_run_idle :
  assert property (st_run_valid |-> seq_need_run)
  else fv_chk_log::report("sch_run_idle", "run started while the sequencer has one");
  // A best-effort run commits only when its first MB can be dispatched at once: the start
  // engine samples seq_disp_ok in the cycle before the table write (doc/sched.rst, frame start).
  a_be_commit :
  assert property (ft_wr_en && ft_wr_be |-> $past(seq_disp_ok))
  else fv_chk_log::report("sch_be_commit", "best-effort run committed without dispatch room");
  a_pc_no_start :
  assert property (st_pc |-> !ft_wr_en && !st_run_valid)
  else fv_chk_log::report("sch_pc_no_start", "a pre-check wrote the table or started a run");
  a_cpl_slot :
  assert property (cpl_push |-> slot_full[cpl_ch])
  else fv_chk_log::report("sch_cpl_slot", "completion record for a channel without a descriptor");

  // ---- Tag reserve (doc/sched.rst, frame start) --------------------------------------------
  // Valid entries of best-effort runs, counted from the table's valid bits and the entries' CLS
  // fields. Best-effort runs hold at most FV_TAG_BE tags, so that a real-time frame never waits
  // for a tag held by best-effort runs; a best-effort entry is written only while fewer than
  // FV_TAG_BE valid entries are best-effort (the entry written is not valid in that cycle).
  int be_vld_n;  // valid table entries with CLS best-effort
  always_comb begin
    be_vld_n = 0;
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (sch_ftab_vld[t] &&
          (sch_ftab[t*FV_FTB_W+FV_FTB_CLS_LSB +: FV_FTB_CLS_W] == FV_CLS_BE)) begin
        be_vld_n++;
      end
    end
  end
  a_be_tags :
  assert property (be_vld_n <= FV_TAG_BE)
  else
    fv_chk_log::report(
      "sch_be_tags", $sformatf(
      "%0d valid table entries of best-effort runs (bound %0d)", be_vld_n, FV_TAG_BE));
  a_be_tag_start :
  assert property (ft_wr_en && ft_wr_be |-> be_vld_n < FV_TAG_BE)
  else
    fv_chk_log::report("sch_be_tag_start", $sformatf(
                       "best-effort entry written with %0d best-effort entries valid (bound %0d)",
                       be_vld_n,
                       FV_TAG_BE
                       ));
  c_be_tags_full :
  cover property (be_vld_n == FV_TAG_BE);
  c_rt_start_be_full :
  cover property (st_run_valid && (st_run_ent[FV_FTB_CLS_LSB +: FV_FTB_CLS_W] == FV_CLS_RT) &&
                  (be_vld_n == FV_TAG_BE));

  // ---- MB command order, per stream --------------------------------------------------------
  logic [         2:0] ms_valid;
  logic [         2:0] ms_ready;
  logic [FV_MBH_W-1:0] ms_data  [3];
  assign ms_valid   = {nbr_valid, rfc_valid, src_valid};
  assign ms_ready   = {nbr_ready, rfc_ready, src_ready};
  assign ms_data[0] = src_data;
  assign ms_data[1] = rfc_data;
  assign ms_data[2] = nbr_data;

  for (genvar s = 0; s < 3; s++) begin : g_str
    logic [FV_TAG_W-1:0] tag;
    logic [FV_POS_W-1:0] pos;
    logic [FV_MBX_W-1:0] mbx;
    logic [FV_MBY_W-1:0] mby;
    logic [FV_MBF_N-1:0] flg;
    logic [FV_FTB_W-1:0] ent;
    logic                prev_v;  // an earlier MB was taken
    logic                prev_last;  // it ended its run
    logic [FV_TAG_W-1:0] prev_tag;
    logic [FV_POS_W-1:0] prev_pos;
    assign tag = ms_data[s][FV_MBH_TAG_LSB +: FV_MBH_TAG_W];
    assign pos = ms_data[s][FV_MBH_POS_LSB +: FV_MBH_POS_W];
    assign mbx = ms_data[s][FV_MBH_MBX_LSB +: FV_MBH_MBX_W];
    assign mby = ms_data[s][FV_MBH_MBY_LSB +: FV_MBH_MBY_W];
    assign flg = ms_data[s][FV_MBH_FLG_LSB +: FV_MBH_FLG_W];
    assign ent = sch_ftab[tag*FV_FTB_W +: FV_FTB_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_v    <= 1'b0;
        prev_last <= 1'b0;
        prev_tag  <= '0;
        prev_pos  <= '0;
      end else if (ms_valid[s] && ms_ready[s]) begin
        prev_v    <= 1'b1;
        prev_last <= flg[FV_MBF_RUN_LAST];
        prev_tag  <= tag;
        prev_pos  <= pos;
      end
    end

    a_mb_tag :
    assert property (ms_valid[s] |-> sch_ftab_vld[tag])
    else fv_chk_log::report("sch_mb_tag", "MB command of a tag that is not valid");
    a_mb_geom :
    assert property (ms_valid[s] |-> (mbx <= ent[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W]) &&
                                      (mby <= ent[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W]))
    else fv_chk_log::report("sch_mb_geom", "MB command outside the frame");
    a_mb_dep :
    assert property (ms_valid[s] && ms_data[s][FV_MBH_DEPV_LSB] |->
                     ms_data[s][FV_MBH_DEP_LSB +: FV_MBH_DEP_W] < pos)
    else fv_chk_log::report("sch_mb_dep", "DEP not before POS");
    a_mb_rowf :
    assert property (ms_valid[s] |-> flg[FV_MBF_ROW_FIRST] == (mbx == '0))
    else fv_chk_log::report("sch_mb_rowf", "ROW_FIRST flag wrong");
    a_mb_rowl :
    assert property (ms_valid[s] |->
                     flg[FV_MBF_ROW_LAST] == (mbx == ent[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W]))
    else fv_chk_log::report("sch_mb_rowl", "ROW_LAST flag wrong");
    a_mb_frmf :
    assert property (ms_valid[s] |-> flg[FV_MBF_FRM_FIRST] == (pos == '0))
    else fv_chk_log::report("sch_mb_frmf", "FRM_FIRST flag wrong");
    a_mb_qpd :
    assert property (ms_valid[s] && flg[FV_MBF_QPD] |->
                     flg[FV_MBF_ROW_FIRST] && !flg[FV_MBF_SLC_ROW0])
    else fv_chk_log::report("sch_mb_qpd", "QPD flag outside a later row's first MB");
    a_mb_next :
    assert property (ms_valid[s] && prev_v && !prev_last |->
                     (tag == prev_tag) && (pos == prev_pos + 1'b1) && !flg[FV_MBF_RUN_FIRST])
    else fv_chk_log::report("sch_mb_next", "MB commands of a run not in consecutive positions");
    a_mb_runf :
    assert property (ms_valid[s] && (!prev_v || prev_last) |-> flg[FV_MBF_RUN_FIRST])
    else fv_chk_log::report("sch_mb_runf", "run starts without RUN_FIRST");
  end

  // ---- Group-start event before the segment's first MB command -----------------------------
  // Events and segments correspond one to one in order (every segment has a first MB, and a run
  // ends only at a group's last MB), and the events may run ahead of the MB commands: the n-th
  // segment's first MB may be pushed only once n events have been taken by rfc in earlier
  // cycles. The counters differ by less than 128, so their 8-bit difference is exact.
  logic [7:0] grp_ev_n;  // group-start events taken by rfc
  logic [7:0] grp_seg_n;  // segments whose first MB has been pushed
  logic       grp_seg_first;
  assign grp_seg_first = seq_hpush && seq_hdata[FV_MBH_FLG_LSB + FV_MBF_ROW_FIRST] &&
      (seq_segmode || seq_hdata[FV_MBH_FLG_LSB + FV_MBF_GRP_FIRST]);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_ev_n  <= '0;
      grp_seg_n <= '0;
    end else begin
      grp_ev_n  <= grp_ev_n + 8'(grp_valid && grp_ready);
      grp_seg_n <= grp_seg_n + 8'(grp_seg_first);
    end
  end
  a_grp_first :
  assert property (grp_seg_first |-> $signed(grp_ev_n - grp_seg_n) > 8'sd0)
  else fv_chk_log::report("sch_grp_first", "MB command before its segment's group-start event");

  // ---- Row QP: one request open at a time, one answer per request --------------------------
  logic [1:0] rq_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_open <= '0;
    else rq_open <= rq_open + 2'(rq_valid && rq_ready) - 2'(qp_valid && qp_ready);
  end
  a_rq_one :
  assert property (rq_open <= 2'd1 && !(rq_valid && (rq_open != 2'd0)))
  else fv_chk_log::report("sch_rq_one", "a second row QP request while one is open");
  a_qp_req :
  assert property (qp_valid && qp_ready |-> rq_open == 2'd1)
  else fv_chk_log::report("sch_qp_req", "row QP answer taken without a request");

  // ---- Staging slots -----------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_stg
    a_stg_used :
    assert property (stg_used[c*5 +: 5] <= stg_cnt[c*5 +: 5] || stg_cnt[c*5 +: 5] == '0)
    else fv_chk_log::report("sch_stg_used", "more staging slots in use than the slot count");
  end

  // ---- CH_STATUS.BUSY falls only with the CH_DESC_TAIL advance -------------------------------
  // Registered copies instead of $past: Verilator evaluates $past wrongly in generate loops.
  logic [   NUM_CH-1:0] busy_q;
  logic [NUM_CH*16-1:0] tail_q;
  logic [   NUM_CH-1:0] en_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      tail_q <= '0;
      en_q   <= '0;
    end else begin
      busy_q <= stat_busy;
      tail_q <= stat_tail;
      en_q   <= reg_ch_en;
    end
  end
  for (genvar c = 0; c < NUM_CH; c++) begin : g_busy
    a_busy_tail :
    assert property (busy_q[c] && !stat_busy[c] |-> stat_tail[c*16 +: 16] != tail_q[c*16 +: 16])
    else fv_chk_log::report("sch_busy_tail", "CH_STATUS.BUSY fell before CH_DESC_TAIL advanced");
    // The register file refuses a CH_CTRL write that sets EN while BUSY is 1 (doc/registers.rst,
    // PSLVERR rule 8): the rise that resets the channel context never meets a frame in flight.
    a_en_rise_idle :
    assert property (!en_q[c] && reg_ch_en[c] |-> !busy_q[c])
    else fv_chk_log::report("sch_en_busy", "CH_CTRL.EN rose while CH_STATUS.BUSY was 1");
  end

  // ---- Descriptor client bursts ------------------------------------------------------------
  logic [4:0] w_cnt;  // beats of the open status burst
  logic [1:0] aw_open;  // status write requests whose data is not complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_cnt   <= '0;
      aw_open <= '0;
    end else begin
      if (w_valid && w_ready) w_cnt <= w_last ? '0 : w_cnt + 1'b1;
      aw_open <= aw_open + 2'(aw_valid && aw_ready) - 2'(w_valid && w_ready && w_last);
    end
  end
  a_ar_shape :
  assert property (ar_valid |-> (ar_data[FV_MRQ_ADDR_LSB +: 7] == '0) &&
                   (ar_data[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W] == FV_MRQ_LEN_W'(DSC_BEATS - 1)) &&
                   (ar_data[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W] == FV_CLI_DESC) &&
                   !ar_data[FV_MRQ_TAGV_LSB])
  else fv_chk_log::report("sch_ar_shape", "descriptor read not one aligned 128-byte burst");
  a_aw_shape :
  assert property (aw_valid |-> (aw_data[FV_MRQ_ADDR_LSB +: 7] == 7'h60) &&
                   (aw_data[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W] == FV_MRQ_LEN_W'(ST_BEATS - 1)) &&
                   (aw_data[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W] == FV_CLI_DESC))
  else fv_chk_log::report("sch_aw_shape", "status write not one 32-byte burst at offset 0x60");
  a_w_after_aw :
  assert property (w_valid |-> aw_open != '0 || (aw_valid && aw_ready))
  else fv_chk_log::report("sch_w_after_aw", "status write data before its request");
  a_w_last :
  assert property (w_valid |-> w_last == (w_cnt == 5'(ST_BEATS - 1)))
  else fv_chk_log::report("sch_w_last", "status write burst length wrong");

  // ---- Best-effort runs never wait before a group (doc/sched.rst, MB sequencer, run end) -----
  // The checker's own view of the sequencer's run, from the run start and the MB headers: its
  // class, channel, frame type, H_mb - 1 and the first row of its current or next group (0 for
  // a new frame, the preempted frame's next group row for a resumption, 4 more after each
  // group's last MB). A group can start at once when CH_STG_SLOT_CNT minus the channel's slots
  // in use is at least the group's rows, min(4, H_mb - group row), and, for a P or B frame after
  // the frame's first group, d16 of the channel is final.
  localparam logic [3:0] SQ_GWAIT = 4'd1;  // the sequencer's group wait
  localparam int GRP_LAST_B = FV_MBH_FLG_LSB + FV_MBF_GRP_LAST;
  localparam int RUN_LAST_B = FV_MBH_FLG_LSB + FV_MBF_RUN_LAST;

  logic                  run_be_q;  // the run is best-effort
  logic [  FV_TAG_W-1:0] run_tag_q;
  logic [   FV_CH_W-1:0] run_ch_q;
  logic [FV_FTYPE_W-1:0] run_ft_q;
  logic [  FV_MBY_W-1:0] run_hm1_q;  // H_mb - 1
  logic [  FV_MBY_W-1:0] run_gy_q;  // first row of the group in progress or next
  logic                  hv_d;  // header register valid, previous cycle
  logic                  hpush_d;  // header pushed, previous cycle
  logic                  hdr_new;  // the header register holds a newly issued MB
  logic                  hdr_glast;  // ... the last MB of a group
  logic [  FV_MBY_W-1:0] gw_gy;  // first row of the group the sequencer waits for
  logic                  st_be;  // the run that starts is best-effort
  logic [  FV_MBY_W-1:0] st_gy;  // first row of its first group
  int                    gw_free;  // free slots of the run's channel
  int                    gw_rows;  // rows of the group waited for
  logic                  gw_d16;  // its belt offset condition
  int                    st_free;  // the same for the run that starts
  int                    st_rows;
  logic                  st_d16;

  // Rows of the group at row gy of a frame of hm1 + 1 MB rows: min(4, H_mb - gy)
  function automatic int grp_rows(input logic [FV_MBY_W-1:0] hm1, input logic [FV_MBY_W-1:0] gy);
    int r;
    r = int'(hm1) + 1 - int'(gy);
    return (r > 4) ? 4 : r;
  endfunction

  assign hdr_new = seq_hv && (!hv_d || hpush_d);
  assign hdr_glast = hdr_new && seq_hdata[GRP_LAST_B];
  assign gw_gy = run_gy_q + (hdr_glast ? FV_MBY_W'(4) : FV_MBY_W'(0));
  assign gw_free = int'(stg_cnt[run_ch_q*5 +: 5]) - int'(stg_used[run_ch_q*5 +: 5]);
  assign gw_rows = grp_rows(run_hm1_q, gw_gy);
  assign gw_d16 = (run_ft_q == FV_FTYPE_I) || (gw_gy == '0) || d16_ok[run_ch_q];
  assign st_be = st_run_ent[FV_FTB_CLS_LSB +: FV_FTB_CLS_W] == FV_CLS_BE;
  assign st_gy = st_run_ent[FV_FTB_RUNR_LSB] ? seq_res_gy[st_run_ch*FV_MBY_W +: FV_MBY_W] : '0;
  assign st_free = int'(stg_cnt[st_run_ch*5 +: 5]) - int'(stg_used[st_run_ch*5 +: 5]);
  assign st_rows = grp_rows(st_run_ent[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W], st_gy);
  assign st_d16 = (st_run_ent[FV_FTB_FT_LSB +: FV_FTB_FT_W] == FV_FTYPE_I) || (st_gy == '0) ||
      d16_ok[st_run_ch];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_be_q  <= 1'b0;
      run_tag_q <= '0;
      run_ch_q  <= '0;
      run_ft_q  <= FV_FTYPE_I;
      run_hm1_q <= '0;
      run_gy_q  <= '0;
      hv_d      <= 1'b0;
      hpush_d   <= 1'b0;
    end else begin
      hv_d    <= seq_hv;
      hpush_d <= seq_hpush;
      if (st_run_valid) begin
        run_be_q  <= st_be;
        run_tag_q <= st_run_tag;
        run_ch_q  <= st_run_ch;
        run_ft_q  <= st_run_ent[FV_FTB_FT_LSB +: FV_FTB_FT_W];
        run_hm1_q <= st_run_ent[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W];
        run_gy_q  <= st_gy;
      end else if (hdr_glast) begin
        run_gy_q <= gw_gy;
      end
    end
  end

  function automatic string rdy_msg(input int ch, input int gy, input int free, input int rows,
                                    input logic d16);
    return
      $sformatf("ch %0d group row %0d free slots %0d rows %0d d16 ok %0b", ch, gy, free, rows, d16);
  endfunction
  // A best-effort run in the group wait can start its group at once, so it leaves the wait in
  // the next cycle.
  a_be_gwait :
  assert property (seq_state == SQ_GWAIT && run_be_q |-> gw_free >= gw_rows && gw_d16)
  else
    fv_chk_log::report("sch_be_gwait", $sformatf(
                       "best-effort run in the group wait: %s",
                       rdy_msg(
                         int'(run_ch_q), int'(gw_gy), gw_free, gw_rows, gw_d16
                       )
                       ));
  // A best-effort run starts only when its first group can start at once.
  a_be_start_rdy :
  assert property (st_run_valid && st_be |-> st_free >= st_rows && st_d16)
  else
    fv_chk_log::report("sch_be_start_rdy", $sformatf(
                       "best-effort run starts unready: %s",
                       rdy_msg(
                         int'(st_run_ch), int'(st_gy), st_free, st_rows, st_d16
                       )
                       ));

  // The cases these assertions judge (coverage data: --coverage-user)
  c_be_start :
  cover property (st_run_valid && st_be);
  c_be_resume :
  cover property (st_run_valid && st_be && st_run_ent[FV_FTB_RUNR_LSB]);
  c_be_resume_d16 :
  cover property (st_run_valid && st_be && st_run_ent[FV_FTB_RUNR_LSB] &&
                  st_run_ent[FV_FTB_FT_LSB +: FV_FTB_FT_W] != FV_FTYPE_I);
  c_be_gwait :
  cover property (seq_state == SQ_GWAIT && run_be_q);
  c_be_gwait_d16 :
  cover property (seq_state == SQ_GWAIT && run_be_q && run_ft_q != FV_FTYPE_I && gw_gy != '0);

  // ---- Group-start event timing of a best-effort run (doc/sched.rst, MB sequencer) ---------
  // Black-box bound from the sequencer's state sequence: after a best-effort run's start
  // (cycle S), one cycle of group wait, then GCALC, GBT and GSEND: the first group-start event
  // is valid at the latest in cycle S + 5. After a group's last MB of a run that continues,
  // first held in the header register in cycle H (the group wait), the next group's event is
  // valid at the latest in cycle H + 4. An event that came earlier counts (events may run
  // ahead). A group-start event is a new event (not one held from the previous cycle) of the
  // run's tag with RROW = 0 (rows in turn: the event of the group's first row).
  logic       grp_vd;  // previous cycle: an event was offered and not taken
  logic       ev_grp;  // a new group-start event of the run
  logic       gp_pend_q;  // the run's next group-start event is awaited
  logic [2:0] gp_age_q;  // cycles since the reference cycle (saturating)
  logic [2:0] gp_lim_q;  // bound on gp_age_q
  logic       gp_ahead_q;  // the next group's event came before the previous group's last MB
  logic       gp_trig_b;  // a continuing best-effort run's group ends
  assign ev_grp = grp_valid && !grp_vd &&
      (grp_data[FV_GRP_TAG_LSB +: FV_GRP_TAG_W] == run_tag_q) &&
      (grp_data[FV_GRP_RROW_LSB +: FV_GRP_RROW_W] == '0);
  assign gp_trig_b = hdr_glast && !seq_hdata[RUN_LAST_B] && run_be_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_vd     <= 1'b0;
      gp_pend_q  <= 1'b0;
      gp_age_q   <= '0;
      gp_lim_q   <= '0;
      gp_ahead_q <= 1'b0;
    end else begin
      grp_vd <= grp_valid && !grp_ready;
      if (st_run_valid) begin
        gp_pend_q  <= st_be;
        gp_age_q   <= 3'd1;
        gp_lim_q   <= 3'd5;
        gp_ahead_q <= 1'b0;
      end else if (gp_trig_b && !gp_pend_q) begin
        gp_pend_q  <= !gp_ahead_q && !ev_grp;
        gp_age_q   <= 3'd1;
        gp_lim_q   <= 3'd4;
        gp_ahead_q <= 1'b0;
      end else if (gp_pend_q) begin
        gp_pend_q <= !ev_grp;
        if (gp_age_q != 3'd7) gp_age_q <= gp_age_q + 3'd1;
      end else if (ev_grp && run_be_q) begin
        gp_ahead_q <= 1'b1;
      end
    end
  end
  c_be_next :
  cover property (gp_trig_b);
  a_be_grp_gap :
  assert property (gp_pend_q && !ev_grp |-> gp_age_q < gp_lim_q)
  else
    fv_chk_log::report("sch_be_grp_gap", $sformatf(
                       "no group-start event %0d cycles after the %s (bound %0d)",
                       gp_age_q,
                       (gp_lim_q == 3'd5) ? "run start" : "previous group's last MB",
                       gp_lim_q
                       ));

  // ---- Group readiness and best-effort candidates (doc/sched.rst, channel choice) ---------
  // A best-effort channel is a candidate only while seq_grp_rdy is 1. seq_grp_rdy of a channel
  // without a preempted frame (in this and the previous cycle) is 1 only while none of its
  // slots is in use; as it is registered, the slots of this or of the previous cycle.
  // Registered copies instead of $past: Verilator evaluates $past wrongly in generate loops.
  logic [  NUM_CH-1:0] pre_d;
  logic [NUM_CH*5-1:0] used_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_d  <= '0;
      used_d <= '0;
    end else begin
      pre_d  <= seq_pre;
      used_d <= stg_used;
    end
  end
  c_be_cand :
  cover property ((arb_cand & ~ch_class) != '0);
  c_be_res_held :
  cover property ((~ch_class & seq_pre & ~seq_grp_rdy) != '0);
  for (genvar c = 0; c < NUM_CH; c++) begin : g_grdy
    a_be_cand_rdy :
    assert property (arb_cand[c] && ch_class[c] == FV_CLS_BE |-> seq_grp_rdy[c])
    else fv_chk_log::report("sch_be_cand_rdy", "best-effort candidate whose group is not ready");
    a_be_rdy_new :
    assert property (seq_grp_rdy[c] && !seq_pre[c] && !pre_d[c] |->
                     stg_used[c*5 +: 5] == '0 || used_d[c*5 +: 5] == '0)
    else fv_chk_log::report("sch_be_rdy_new", "group ready while staging slots are in use");
  end

endmodule
