// fv_md_top_chk: bound checker of the mode-decision unit top (fv_md): known control outputs after
// reset; every output stream (context query, MVP query, ME-final write-back, belt reads, chroma
// reads, md to tq header) holds valid and payload until the transfer; the fme to md handoff (at
// most two halves held, one release per header taken); exactly one context query per MB, sent
// only after the coding-final scoreboard wait of doc/interfaces.rst (Neighbor scoreboard), and
// FIN = 1 on every context response taken; a belt response only for a read outstanding and a
// chroma beat only for a request outstanding (nine beats each); F's FLB free count at most 2.
module fv_md_top_chk #(
  parameter int MBH_W    = 8,   // FV_MBH_W
  parameter int NMQ_W    = 8,   // FV_NMQ_W
  parameter int NWM_W    = 8,   // FV_NWM_W
  parameter int BRQ_W    = 8,   // FV_BRQ_W
  parameter int CRQ_W    = 8,   // md_mc_crd request width
  parameter int MDR_W    = 8,   // FV_MDR_W
  parameter int TAG_N    = 4,   // FV_TAG_N
  parameter int TAG_W    = 2,   // FV_TAG_W
  parameter int POS_W    = 16,  // FV_POS_W
  parameter int TAG_LSB  = 0,   // FV_MBH_TAG_LSB
  parameter int DEPV_LSB = 0,   // FV_MBH_DEPV_LSB
  parameter int DEP_LSB  = 0    // FV_MBH_DEP_LSB
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       fme_md_hdr_valid,
  input logic                       fme_md_hdr_ready,
  input logic                       fme_md_rel,
  input logic [TAG_N*(POS_W+1)-1:0] nbr_sb_cf_nxt,
  input logic                       md_nbr_cq_valid,
  input logic                       md_nbr_cq_ready,
  input logic [          MBH_W-1:0] md_nbr_cq_data,
  input logic                       md_nbr_cr_valid,
  input logic                       md_nbr_cr_ready,
  input logic                       md_nbr_cr_fin,
  input logic                       md_nbr_mq_valid,
  input logic                       md_nbr_mq_ready,
  input logic [          NMQ_W-1:0] md_nbr_mq_data,
  input logic                       md_nbr_mr_ready,
  input logic                       md_nbr_wm_valid,
  input logic                       md_nbr_wm_ready,
  input logic [          NWM_W-1:0] md_nbr_wm_data,
  input logic                       md_rfc_brd_valid,
  input logic                       md_rfc_brd_ready,
  input logic [          BRQ_W-1:0] md_rfc_brd_data,
  input logic                       md_rfc_brd_rvalid,
  input logic                       md_mc_crd_valid,
  input logic                       md_mc_crd_ready,
  input logic [          CRQ_W-1:0] md_mc_crd_data,
  input logic                       md_mc_crd_rvalid,
  input logic                       md_tq_wr_en,
  input logic                       md_tq_hdr_valid,
  input logic                       md_tq_hdr_ready,
  input logic [          MDR_W-1:0] md_tq_hdr_data,
  input logic [                1:0] md_flb_free
);

  // Independent counts: fme halves held, context queries owed, outstanding reads and beats
  logic        [1:0] held_q;  // fme halves taken by a header and not yet released
  // Headers taken minus context queries sent: 1 while the MB held has no query, 0 once it has,
  // -1 once the header fme offers next has its query (before that header's transfer)
  logic signed [2:0] owe_q;
  logic        [7:0] brd_q;  // belt reads outstanding
  logic        [7:0] beats_q;  // chroma beats outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 2'd0;
      owe_q   <= 3'sd0;
      brd_q   <= 8'd0;
      beats_q <= 8'd0;
    end else begin
      held_q <= held_q + 2'(fme_md_hdr_valid && fme_md_hdr_ready) - 2'(fme_md_rel);
      owe_q <= owe_q + $signed(
        {2'b00, fme_md_hdr_valid && fme_md_hdr_ready}
      ) - $signed(
        {2'b00, md_nbr_cq_valid && md_nbr_cq_ready}
      );
      brd_q <= brd_q + 8'(md_rfc_brd_valid && md_rfc_brd_ready) - 8'(md_rfc_brd_rvalid);
      beats_q <= beats_q + ((md_mc_crd_valid && md_mc_crd_ready) ? 8'd9 : 8'd0) -
          8'(md_mc_crd_rvalid);
    end
  end

  // Scoreboard wait of the MB in the query: DEPV = 0 or nbr_sb_cf_nxt[TAG] > DEP
  logic [TAG_W-1:0] tag;
  logic [  POS_W:0] sbc;
  logic             sb_ok;
  always_comb begin
    tag = md_nbr_cq_data[TAG_LSB+:TAG_W];
    sbc = nbr_sb_cf_nxt[0+:POS_W+1];
    for (int t = 1; t < TAG_N; t++) begin
      if (tag == TAG_W'(t)) sbc = nbr_sb_cf_nxt[t*(POS_W+1)+:POS_W+1];
    end
    sb_ok = !md_nbr_cq_data[DEPV_LSB] || (sbc > {1'b0, md_nbr_cq_data[DEP_LSB+:POS_W]});
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      fme_md_hdr_ready,
      fme_md_rel,
      md_nbr_cq_valid,
      md_nbr_cr_ready,
      md_nbr_mq_valid,
      md_nbr_mr_ready,
      md_nbr_wm_valid,
      md_rfc_brd_valid,
      md_mc_crd_valid,
      md_tq_wr_en,
      md_tq_hdr_valid,
      md_flb_free
    }
  ));
  a_cq_hold :
  assert property (md_nbr_cq_valid && !md_nbr_cq_ready |=> md_nbr_cq_valid && $stable(
    md_nbr_cq_data
  ));
  a_mq_hold :
  assert property (md_nbr_mq_valid && !md_nbr_mq_ready |=> md_nbr_mq_valid && $stable(
    md_nbr_mq_data
  ));
  a_wm_hold :
  assert property (md_nbr_wm_valid && !md_nbr_wm_ready |=> md_nbr_wm_valid && $stable(
    md_nbr_wm_data
  ));
  a_brd_hold :
  assert property (md_rfc_brd_valid && !md_rfc_brd_ready |=> md_rfc_brd_valid && $stable(
    md_rfc_brd_data
  ));
  a_crd_hold :
  assert property (md_mc_crd_valid && !md_mc_crd_ready |=> md_mc_crd_valid && $stable(
    md_mc_crd_data
  ));
  a_hdr_hold :
  assert property (md_tq_hdr_valid && !md_tq_hdr_ready |=> md_tq_hdr_valid && $stable(
    md_tq_hdr_data
  ));
  a_fme_held :
  assert property (held_q <= 2'd2);
  a_fme_rel :
  assert property (fme_md_rel |-> held_q != 2'd0);
  // One query per MB in coding order: for the header held, or for the header offered next once
  // the one held has its query
  a_cq_one :
  assert property (md_nbr_cq_valid |-> owe_q == 3'sd1 || (owe_q == 3'sd0 && fme_md_hdr_valid));
  a_cq_owe :
  assert property (owe_q >= -3'sd1 && owe_q <= 3'sd1);
  a_cq_wait :
  assert property ($rose(md_nbr_cq_valid) |-> $past(sb_ok));
  a_cr_fin :
  assert property (md_nbr_cr_valid && md_nbr_cr_ready |-> md_nbr_cr_fin);
  a_brd_rsp :
  assert property (md_rfc_brd_rvalid |-> brd_q != 8'd0);
  a_crd_beat :
  assert property (md_mc_crd_rvalid |-> beats_q != 8'd0);
  a_flb_free :
  assert property (md_flb_free <= 2'd2);

endmodule
