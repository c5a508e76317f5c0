// fv_md_out_chk: bound checker of the mode-decision output stage (fv_md_out): known control
// values, the stream rules of md_out_src, md_out_dec, md_tq_hdr and md_nbr_wm, the md to tq
// ownership rules of doc/interfaces.rst (Stage handoff: writes only to the owned write half,
// none while the header is offered, releases only of halves tq owns), FLB reads never in a
// cycle the loop reads, and the prediction-kind encoding (doc/md.rst, Output stage).
module fv_md_out_chk #(
  parameter int MDR_W = 8,  // FV_MDR_W
  parameter int NWM_W = 8   // FV_NWM_W
) (
  input logic             clk,
  input logic             rst_n,
  // requests from L
  input logic             md_out_src_valid,
  input logic             md_out_src_ready,
  input logic             md_out_src_half,
  input logic             md_out_dec_valid,
  input logic             md_out_dec_ready,
  input logic [      1:0] md_out_dec_pred,
  input logic [MDR_W-1:0] md_out_dec_mdr,
  input logic [NWM_W-1:0] md_out_dec_nwm,
  // FLB port sharing and buffer releases
  input logic             md_out_flb_rd_en,
  input logic             md_out_flb_busy,
  input logic             md_out_flb_rel,
  input logic             md_out_i4b_rel,
  // md to tq and nbr
  input logic             md_tq_wr_en,
  input logic             md_tq_wr_half,
  input logic [      5:0] md_tq_wr_addr,
  input logic             md_tq_hdr_valid,
  input logic             md_tq_hdr_ready,
  input logic [MDR_W-1:0] md_tq_hdr_data,
  input logic             md_tq_rel,
  input logic             md_nbr_wm_valid,
  input logic             md_nbr_wm_ready,
  input logic [NWM_W-1:0] md_nbr_wm_data,
  // internal state of fv_md_out
  input logic [      2:0] md_out_st,
  input logic [      1:0] md_out_free,
  input logic             md_out_wh,
  input logic             md_out_rel_d
);

  // Independent count of the halves md owns (2 at reset, minus headers, plus releases a
  // cycle after their pulse)
  logic [1:0] own_q;
  logic       rel_d_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q   <= 2'd2;
      rel_d_q <= 1'b0;
    end else begin
      rel_d_q <= md_tq_rel;
      own_q   <= own_q - 2'(md_tq_hdr_valid && md_tq_hdr_ready) + 2'(rel_d_q);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      md_out_src_ready,
      md_out_dec_ready,
      md_out_flb_rd_en,
      md_out_flb_rel,
      md_out_i4b_rel,
      md_tq_wr_en,
      md_tq_hdr_valid,
      md_nbr_wm_valid,
      md_out_st,
      md_out_free,
      md_out_wh
    }
  ));
  a_state_range :
  assert property (md_out_st <= 3'd5);

  // Streams: valid and payload held until the transfer
  a_src_hold :
  assert property (md_out_src_valid && !md_out_src_ready |=> md_out_src_valid && $stable(
    md_out_src_half
  ));
  a_dec_hold :
  assert property (md_out_dec_valid && !md_out_dec_ready |=> md_out_dec_valid && $stable(
    {md_out_dec_pred, md_out_dec_mdr, md_out_dec_nwm}
  ));
  a_hdr_hold :
  assert property (md_tq_hdr_valid && !md_tq_hdr_ready |=> md_tq_hdr_valid && $stable(
    md_tq_hdr_data
  ));
  a_wm_hold :
  assert property (md_nbr_wm_valid && !md_nbr_wm_ready |=> md_nbr_wm_valid && $stable(
    md_nbr_wm_data
  ));
  a_pred_code :
  assert property (md_out_dec_valid |-> (md_out_dec_pred != 2'd3));

  // Ownership of the md to tq halves
  a_free_model :
  assert property (md_out_free == own_q);
  a_free_range :
  assert property (own_q <= 2'd2);
  a_rel_owned :
  assert property (md_tq_rel |-> (32'(own_q) + 32'(rel_d_q) < 2));
  a_wr_owned :
  assert property (md_tq_wr_en |-> (own_q != 2'd0) && (md_tq_wr_half == md_out_wh) &&
                   !md_tq_hdr_valid && (md_tq_wr_addr < 6'd48));
  a_hdr_toggles :
  assert property (md_tq_hdr_valid && md_tq_hdr_ready |=> md_out_wh != $past(md_out_wh));
  a_rel_delay :
  assert property (md_out_rel_d == rel_d_q);

  // The loop owns the FLB read port in the cycles it reads
  a_flb_shared :
  assert property (md_out_flb_rd_en |-> !md_out_flb_busy);
  // FLB releases are at least a source copy apart, never in consecutive cycles
  a_rel_once :
  assert property (md_out_flb_rel |=> !md_out_flb_rel);

endmodule
