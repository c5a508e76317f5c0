// fv_tq_chk: bound checker of fv_tq_mb: stage handoffs (md to tq, mc to tq, tq to vlc, tq to
// dbf) with buffer ownership per half, the nbr streams, the scoreboard wait and the control
// state range (doc/interfaces.rst, Stage handoff; doc/tq.rst, Interfaces).
module fv_tq_chk #(
  parameter int MDR_W = 8,
  parameter int MBH_W = 8,
  parameter int NNR_W = 8,
  parameter int NWC_W = 8,
  parameter int TVH_W = 8,
  parameter int TDH_W = 8
) (
  input logic             clk,
  input logic             rst_n,
  // md to tq
  input logic             md_tq_wr_en,
  input logic             md_tq_wr_half,
  input logic             md_tq_hdr_valid,
  input logic             md_tq_hdr_ready,
  input logic [MDR_W-1:0] md_tq_hdr_data,
  input logic             md_tq_rel,
  // mc to tq
  input logic             mc_tq_wr_en,
  input logic             mc_tq_wr_half,
  input logic             mc_tq_hdr_valid,
  input logic             mc_tq_hdr_ready,
  input logic [MBH_W-1:0] mc_tq_hdr_data,
  input logic             mc_tq_rel,
  // reads inside tq (internal signals of fv_tq_mb)
  input logic             tq_md_rd_en,
  input logic             tq_md_rd_half,
  input logic             tq_mc_rd_en,
  input logic             tq_mc_rd_half,
  input logic             tq_sb_ok,
  input logic [      2:0] tq_state,
  // nbr streams
  input logic             tq_nbr_nq_valid,
  input logic             tq_nbr_nq_ready,
  input logic [MBH_W-1:0] tq_nbr_nq_data,
  input logic             tq_nbr_nr_valid,
  input logic             tq_nbr_nr_ready,
  input logic [NNR_W-1:0] tq_nbr_nr_data,
  input logic             tq_nbr_wc_valid,
  input logic             tq_nbr_wc_ready,
  input logic [NWC_W-1:0] tq_nbr_wc_data,
  // tq to vlc
  input logic             tq_vlc_wr_en,
  input logic             tq_vlc_wr_half,
  input logic             tq_vlc_hdr_valid,
  input logic             tq_vlc_hdr_ready,
  input logic [TVH_W-1:0] tq_vlc_hdr_data,
  input logic             tq_vlc_rel,
  // tq to dbf
  input logic             tq_dbf_wr_en,
  input logic             tq_dbf_wr_half,
  input logic             tq_dbf_hdr_valid,
  input logic             tq_dbf_hdr_ready,
  input logic [TDH_W-1:0] tq_dbf_hdr_data,
  input logic             tq_dbf_rel
);

  // Ownership models. For each handoff: the producer's write half wh (toggles at each header
  // transfer), the consumer's oldest owned half rh (toggles at each release) and own[h] (half h
  // handed over and not yet released).
  logic md_wh_q, md_rh_q, mc_wh_q, mc_rh_q, v_wh_q, v_rh_q, d_wh_q, d_rh_q;
  logic [1:0] md_own_q, mc_own_q, v_own_q, d_own_q;
  logic [2:0] nq_cnt_q;  // queries sent minus responses taken

  wire        md_fire = md_tq_hdr_valid && md_tq_hdr_ready;
  wire        mc_fire = mc_tq_hdr_valid && mc_tq_hdr_ready;
  wire        v_fire = tq_vlc_hdr_valid && tq_vlc_hdr_ready;
  wire        d_fire = tq_dbf_hdr_valid && tq_dbf_hdr_ready;
  wire        nq_fire = tq_nbr_nq_valid && tq_nbr_nq_ready;
  wire        nr_fire = tq_nbr_nr_valid && tq_nbr_nr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_wh_q  <= 1'b0;
      md_rh_q  <= 1'b0;
      mc_wh_q  <= 1'b0;
      mc_rh_q  <= 1'b0;
      v_wh_q   <= 1'b0;
      v_rh_q   <= 1'b0;
      d_wh_q   <= 1'b0;
      d_rh_q   <= 1'b0;
      md_own_q <= '0;
      mc_own_q <= '0;
      v_own_q  <= '0;
      d_own_q  <= '0;
      nq_cnt_q <= '0;
    end else begin
      if (md_fire) md_wh_q <= !md_wh_q;
      if (md_tq_rel) md_rh_q <= !md_rh_q;
      if (mc_fire) mc_wh_q <= !mc_wh_q;
      if (mc_tq_rel) mc_rh_q <= !mc_rh_q;
      if (v_fire) v_wh_q <= !v_wh_q;
      if (tq_vlc_rel) v_rh_q <= !v_rh_q;
      if (d_fire) d_wh_q <= !d_wh_q;
      if (tq_dbf_rel) d_rh_q <= !d_rh_q;
      for (int h = 0; h < 2; h++) begin
        if (md_fire && (md_wh_q == h[0])) md_own_q[h] <= 1'b1;
        else if (md_tq_rel && (md_rh_q == h[0])) md_own_q[h] <= 1'b0;
        if (mc_fire && (mc_wh_q == h[0])) mc_own_q[h] <= 1'b1;
        else if (mc_tq_rel && (mc_rh_q == h[0])) mc_own_q[h] <= 1'b0;
        if (v_fire && (v_wh_q == h[0])) v_own_q[h] <= 1'b1;
        else if (tq_vlc_rel && (v_rh_q == h[0])) v_own_q[h] <= 1'b0;
        if (d_fire && (d_wh_q == h[0])) d_own_q[h] <= 1'b1;
        else if (tq_dbf_rel && (d_rh_q == h[0])) d_own_q[h] <= 1'b0;
      end
      nq_cnt_q <= nq_cnt_q + {2'b00, nq_fire} - {2'b00, nr_fire};
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      md_tq_hdr_valid,
      md_tq_hdr_ready,
      md_tq_rel,
      md_tq_wr_en,
      mc_tq_hdr_valid,
      mc_tq_hdr_ready,
      mc_tq_rel,
      mc_tq_wr_en,
      tq_nbr_nq_valid,
      tq_nbr_nq_ready,
      tq_nbr_nr_valid,
      tq_nbr_nr_ready,
      tq_nbr_wc_valid,
      tq_nbr_wc_ready,
      tq_vlc_wr_en,
      tq_vlc_hdr_valid,
      tq_vlc_hdr_ready,
      tq_vlc_rel,
      tq_dbf_wr_en,
      tq_dbf_hdr_valid,
      tq_dbf_hdr_ready,
      tq_dbf_rel,
      tq_state
    }
  ));
  a_state_range :
  assert property (tq_state <= 3'd4);

  // Streams: valid and data held until the transfer
  a_md_hdr_hold :
  assert property (md_tq_hdr_valid && !md_tq_hdr_ready |=> md_tq_hdr_valid && $stable(
    md_tq_hdr_data
  ));
  a_mc_hdr_hold :
  assert property (mc_tq_hdr_valid && !mc_tq_hdr_ready |=> mc_tq_hdr_valid && $stable(
    mc_tq_hdr_data
  ));
  a_vlc_hdr_hold :
  assert property (tq_vlc_hdr_valid && !tq_vlc_hdr_ready |=> tq_vlc_hdr_valid && $stable(
    tq_vlc_hdr_data
  ));
  a_dbf_hdr_hold :
  assert property (tq_dbf_hdr_valid && !tq_dbf_hdr_ready |=> tq_dbf_hdr_valid && $stable(
    tq_dbf_hdr_data
  ));
  a_nq_hold :
  assert property (tq_nbr_nq_valid && !tq_nbr_nq_ready |=> tq_nbr_nq_valid && $stable(
    tq_nbr_nq_data
  ));
  a_nr_hold :
  assert property (tq_nbr_nr_valid && !tq_nbr_nr_ready |=> tq_nbr_nr_valid && $stable(
    tq_nbr_nr_data
  ));
  a_wc_hold :
  assert property (tq_nbr_wc_valid && !tq_nbr_wc_ready |=> tq_nbr_wc_valid && $stable(
    tq_nbr_wc_data
  ));

  // md and mc handoffs into tq: producers write only their write half and never a half tq
  // owns; tq reads only halves it owns and releases only owned halves
  a_md_wr_half :
  assert property (md_tq_wr_en |-> (md_tq_wr_half == md_wh_q) && !md_own_q[md_tq_wr_half]);
  a_md_no_wr_hdr :
  assert property (md_tq_hdr_valid |-> !(md_tq_wr_en && (md_tq_wr_half == md_wh_q)));
  a_md_rd_owned :
  assert property (tq_md_rd_en |-> md_own_q[tq_md_rd_half] && (tq_md_rd_half == md_rh_q));
  a_md_rel_owned :
  assert property (md_tq_rel |-> md_own_q[md_rh_q]);
  a_mc_wr_half :
  assert property (mc_tq_wr_en |-> (mc_tq_wr_half == mc_wh_q) && !mc_own_q[mc_tq_wr_half]);
  a_mc_no_wr_hdr :
  assert property (mc_tq_hdr_valid |-> !(mc_tq_wr_en && (mc_tq_wr_half == mc_wh_q)));
  a_mc_rd_owned :
  assert property (tq_mc_rd_en |-> mc_own_q[tq_mc_rd_half] && (tq_mc_rd_half == mc_rh_q));
  a_mc_rel_owned :
  assert property (mc_tq_rel |-> mc_own_q[mc_rh_q]);

  // tq's handoffs to vlc and dbf: tq writes only its write half while vlc or dbf does not own
  // it, never while that half's header is offered; releases only of owned halves
  a_vlc_wr_half :
  assert property (tq_vlc_wr_en |-> (tq_vlc_wr_half == v_wh_q) && !v_own_q[tq_vlc_wr_half]);
  a_vlc_no_wr_hdr :
  assert property (tq_vlc_hdr_valid |-> !tq_vlc_wr_en);
  a_vlc_hdr_free :
  assert property (tq_vlc_hdr_valid |-> !v_own_q[v_wh_q]);
  a_vlc_rel_owned :
  assert property (tq_vlc_rel |-> v_own_q[v_rh_q]);
  a_dbf_wr_half :
  assert property (tq_dbf_wr_en |-> (tq_dbf_wr_half == d_wh_q) && !d_own_q[tq_dbf_wr_half]);
  a_dbf_no_wr_hdr :
  assert property (tq_dbf_hdr_valid |-> !tq_dbf_wr_en);
  a_dbf_hdr_free :
  assert property (tq_dbf_hdr_valid |-> !d_own_q[d_wh_q]);
  a_dbf_rel_owned :
  assert property (tq_dbf_rel |-> d_own_q[d_rh_q]);

  // nbr: one response per query, and the query only after the coding-final wait
  a_nr_after_nq :
  assert property (nr_fire |-> (nq_cnt_q != 3'd0) || nq_fire);
  a_nq_one :
  assert property (nq_cnt_q <= 3'd1);
  a_nq_after_wait :
  assert property ($rose(tq_nbr_nq_valid) |-> $past(tq_sb_ok));

endmodule
