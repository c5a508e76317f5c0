// fv_md_chk: bound checker of the mode-decision Intra4x4 loop (fv_md_i4loop): known control
// values, state and counter range, the start stream, the fixed issue table and its order, the
// pipeline distances (issue to choice 7 cycles, fv_tq_blk4 input to reconstruction 12 cycles),
// the wait for the context in loop cycle 5 (and only there), allowed chosen modes, the
// block-event order and one result event per MB (doc/md.rst, Intra4x4 loop and Checkers).
module fv_md_chk #(
  parameter int START_W = 8  // width of the start payload
) (
  input logic               clk,
  input logic               rst_n,
  // start stream and its payload
  input logic               md_i4_start_valid,
  input logic               md_i4_start_ready,
  input logic [START_W-1:0] md_i4_start_data,
  input logic               md_i4_ctx_valid,
  // loop control (internal signals of fv_md_i4loop)
  input logic [        1:0] md_i4_st,
  input logic [        7:0] md_i4_lc,
  input logic               md_i4_iss,
  input logic [        3:0] md_i4_ipos,
  input logic               md_i4_src_rd_en,
  // compare output and fv_tq_blk4
  input logic               md_i4_blk_valid,
  input logic [        3:0] md_i4_blk_idx,
  input logic [        3:0] md_i4_blk_mode,
  input logic [        8:0] md_i4_blk_mask,      // allowed modes of the block at the output
  input logic               md_i4_tq_in_valid,
  input logic               md_i4_tq_rec_valid,
  input logic               md_i4_done_valid
);

  // Issue table of doc/md.rst: loop cycle and luma4x4BlkIdx of block ordinal k
  localparam logic [7:0] ISS_LC[16] = '{
    8'd6,
    8'd25,
    8'd44,
    8'd45,
    8'd63,
    8'd64,
    8'd83,
    8'd84,
    8'd102,
    8'd103,
    8'd122,
    8'd123,
    8'd141,
    8'd142,
    8'd161,
    8'd180
  };
  localparam logic [3:0] ISS_IDX[16] = '{
    4'd0,
    4'd1,
    4'd4,
    4'd2,
    4'd5,
    4'd3,
    4'd6,
    4'd8,
    4'd7,
    4'd9,
    4'd12,
    4'd10,
    4'd13,
    4'd11,
    4'd14,
    4'd15
  };

  function automatic logic [3:0] idx_of_pos(logic [3:0] p);  // p = {y, x}
    return {p[3], p[1], p[2], p[0]};
  endfunction

  logic [3:0] iss_cnt_q;  // ordinal of the next issue of the current MB
  logic [3:0] blk_cnt_q;  // ordinal of the next block event
  wire        start = md_i4_start_valid && md_i4_start_ready;

  // fv_tq_blk4 input valid of the last 12 cycles: bit k holds the value sampled k + 1 clock
  // edges earlier, so bit 11 equals $past(md_i4_tq_in_valid, 12) (a delay line rather than a
  // 12-tick $past, which costs simulation speed and needs a simulator waiver)
  localparam int Blk4Lat = 12;
  logic [Blk4Lat-1:0] tq_in_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_cnt_q    <= '0;
      blk_cnt_q    <= '0;
      tq_in_hist_q <= '0;
    end else begin
      if (start) iss_cnt_q <= '0;
      else if (md_i4_iss) iss_cnt_q <= iss_cnt_q + 4'd1;
      if (md_i4_blk_valid) blk_cnt_q <= blk_cnt_q + 4'd1;
      tq_in_hist_q <= {tq_in_hist_q[Blk4Lat-2:0], md_i4_tq_in_valid};
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      md_i4_start_valid,
      md_i4_start_ready,
      md_i4_st,
      md_i4_lc,
      md_i4_iss,
      md_i4_src_rd_en,
      md_i4_blk_valid,
      md_i4_tq_in_valid,
      md_i4_tq_rec_valid,
      md_i4_done_valid
    }
  ));
  a_state_range :
  assert property (md_i4_st <= 2'd1);
  a_lc_range :
  assert property ((md_i4_st == 2'd1) |-> (md_i4_lc >= 8'd1) && (md_i4_lc <= 8'd180));

  // Start stream: valid and payload held until the transfer; ready only when idle
  a_start_hold :
  assert property (md_i4_start_valid && !md_i4_start_ready |=> md_i4_start_valid && $stable(
    md_i4_start_data
  ));
  a_start_idle :
  assert property (md_i4_start_ready |-> (md_i4_st == 2'd0));

  // Context: loop cycle 5 lasts until the context is valid; every other cycle advances
  a_ctx_wait :
  assert property ((md_i4_st == 2'd1) && (md_i4_lc == 8'd5) && !md_i4_ctx_valid |=>
                   (md_i4_st == 2'd1) && (md_i4_lc == 8'd5));
  a_lc_advance :
  assert property ((md_i4_st == 2'd1) && (md_i4_lc != 8'd180) &&
                   ((md_i4_lc != 8'd5) || md_i4_ctx_valid) |=> (md_i4_lc == $past(
    md_i4_lc
  ) + 8'd1));

  // Issue table: each issue is the next ordinal of the MB, at its cycle and position
  a_iss_table :
  assert property (md_i4_iss |-> (md_i4_lc == ISS_LC[iss_cnt_q]) && (idx_of_pos(
    md_i4_ipos
  ) == ISS_IDX[iss_cnt_q]));
  a_iss_run :
  assert property ((md_i4_iss || md_i4_src_rd_en) |-> (md_i4_st == 2'd1));

  // Pipeline distances
  a_iss_to_blk :
  assert property (md_i4_iss |-> ##7 md_i4_blk_valid);
  a_blk_from_iss :
  assert property (md_i4_blk_valid |-> $past(md_i4_iss, 7));
  a_blk4_latency :
  assert property (md_i4_tq_in_valid |-> ##Blk4Lat md_i4_tq_rec_valid);
  a_blk4_rec_from_in :
  assert property (md_i4_tq_rec_valid |-> tq_in_hist_q[Blk4Lat-1]);
  a_blk_is_tq_in :
  assert property (md_i4_blk_valid == md_i4_tq_in_valid);

  // Chosen modes: allowed; block events in the issue order; one result per MB
  a_mode_allowed :
  assert property (md_i4_blk_valid |-> (md_i4_blk_mode <= 4'd8) && md_i4_blk_mask[md_i4_blk_mode]);
  a_blk_order :
  assert property (md_i4_blk_valid |-> (md_i4_blk_idx == ISS_IDX[blk_cnt_q]));
  a_done_after_last :
  assert property (md_i4_blk_valid && (md_i4_blk_idx == 4'd15) |=> md_i4_done_valid);
  a_done_only_after_last :
  assert property (md_i4_done_valid |-> $past(md_i4_blk_valid && (md_i4_blk_idx == 4'd15)));

endmodule
