// fv_fme_chk: bound checker of fv_fme (doc/fme.rst, fractional checker). Streams rfn_fme_hdr
// and fme_md_hdr (doc/interfaces.rst, conventions): valid and data held until the transfer, no
// unknown control. Consumer side of the rfn-to-fme handoff: at most two halves owned, releases
// only of owned halves, rfn writes only halves fme does not own. Producer side of the fme-to-md
// handoff: writes only to the write half while the free count is at least 1, none while a
// header is offered, releases only of halves md owns, free count in 0 .. 2, and every MB writes
// all 24 FMB words and 9 FMR entries before its header. The frame tag of a started MB is valid,
// and an MB with FME_ON = 1 and searched lists is not served by the bypass. The fractional
// path's own rules are in fv_fme_frac_chk.
module fv_fme_chk #(
  parameter int RFH_W = 8,  // FV_RFH_W
  parameter int FMH_W = 8,  // FV_FMH_W
  parameter int TAG_N = 4,  // FV_TAG_N
  parameter int TAG_W = 2   // FV_TAG_W
) (
  input logic             clk,
  input logic             rst_n,
  // frame-parameter table valid bits
  input logic [TAG_N-1:0] sch_ftab_vld,
  // rfn to fme
  input logic             rfn_fme_wr_en,
  input logic             rfn_fme_wr_half,
  input logic             rfn_fme_bw_en,
  input logic             rfn_fme_bw_half,
  input logic             rfn_fme_rw_en,
  input logic             rfn_fme_rw_half,
  input logic             rfn_fme_hdr_valid,
  input logic             rfn_fme_hdr_ready,
  input logic [RFH_W-1:0] rfn_fme_hdr_data,
  input logic             rfn_fme_rel,
  // fme to md
  input logic             fme_md_wr_en,
  input logic             fme_md_wr_half,
  input logic [      4:0] fme_md_wr_addr,
  input logic             fme_md_rw_en,
  input logic             fme_md_rw_half,
  input logic [      3:0] fme_md_rw_addr,
  input logic             fme_md_hdr_valid,
  input logic             fme_md_hdr_ready,
  input logic [FMH_W-1:0] fme_md_hdr_data,
  input logic             fme_md_rel,
  // internal state
  input logic [      1:0] iq_level,           // rfn halves owned (header queue level)
  input logic             iq_rh,              // oldest owned rfn half
  input logic [      1:0] md_free,            // fme-to-md free count
  input logic             md_wh,              // fme-to-md write half
  input logic             mb_start,           // an MB starts
  input logic [TAG_W-1:0] mb_tag,             // its frame tag
  input logic             mb_fme_on,          // its FME_ON
  input logic             mb_byp              // it takes the bypass
);

  localparam logic [23:0] FMB_ALL = 24'hff_ffff;  // FMB words 0 .. 23
  localparam logic [8:0] FMR_ALL = 9'h1ff;  // FMR entries 0 .. 8

  // ------------------------------------------------------------------------------------------
  // Streams: no unknown control, valid and data held until the transfer
  // ------------------------------------------------------------------------------------------
  a_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      rfn_fme_hdr_valid,
      rfn_fme_hdr_ready,
      rfn_fme_rel,
      rfn_fme_wr_en,
      rfn_fme_bw_en,
      rfn_fme_rw_en,
      fme_md_wr_en,
      fme_md_rw_en,
      fme_md_hdr_valid,
      fme_md_rel
    }
  ));

  a_in_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfn_fme_hdr_valid && !rfn_fme_hdr_ready |=> rfn_fme_hdr_valid &&
      $stable(
    rfn_fme_hdr_data
  ));
  a_md_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fme_md_hdr_valid && !fme_md_hdr_ready |=> fme_md_hdr_valid &&
      $stable(
    fme_md_hdr_data
  ));

  // ------------------------------------------------------------------------------------------
  // rfn to fme: halves owned by fme
  // ------------------------------------------------------------------------------------------
  logic [1:0] in_own;  // halves fme owns
  logic       in_wh;  // half of rfn's next header
  logic       in_rh;  // oldest owned half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_own <= 2'b00;
      in_wh  <= 1'b0;
      in_rh  <= 1'b0;
    end else begin
      if (rfn_fme_rel) begin
        in_own[in_rh] <= 1'b0;
        in_rh         <= ~in_rh;
      end
      if (rfn_fme_hdr_valid && rfn_fme_hdr_ready) begin
        in_own[in_wh] <= 1'b1;
        in_wh         <= ~in_wh;
      end
    end
  end

  // fme's read half moves on at its last read, one cycle before the release pulse
  a_in_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    iq_level <= 2'd2 && iq_rh == (in_rh ^ rfn_fme_rel));
  a_in_rel_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_rel |-> in_own != 2'b00);
  a_in_wr_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rfn_fme_wr_en && in_own[rfn_fme_wr_half]) && !(rfn_fme_bw_en && in_own[rfn_fme_bw_half]) &&
      !(rfn_fme_rw_en && in_own[rfn_fme_rw_half]));

  // ------------------------------------------------------------------------------------------
  // fme to md: producer rules
  // ------------------------------------------------------------------------------------------
  logic [1:0] md_own;  // halves md owns
  logic       md_rh;  // oldest half md owns
  logic       md_fire;
  assign md_fire = fme_md_hdr_valid && fme_md_hdr_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_own <= 2'b00;
      md_rh  <= 1'b0;
    end else begin
      if (fme_md_rel) begin
        md_own[md_rh] <= 1'b0;
        md_rh         <= ~md_rh;
      end
      if (md_fire) md_own[md_wh] <= 1'b1;
    end
  end

  a_md_free :
  assert property (@(posedge clk) disable iff (!rst_n) md_free <= 2'd2);
  a_md_rel_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fme_md_rel |-> md_own != 2'b00);
  a_md_wr_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    fme_md_wr_en |-> fme_md_wr_half == md_wh && !md_own[md_wh] && md_free != 2'd0);
  a_md_rw_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    fme_md_rw_en |-> fme_md_rw_half == md_wh && !md_own[md_wh] && md_free != 2'd0);
  a_md_wr_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
    fme_md_hdr_valid |-> !fme_md_wr_en && !fme_md_rw_en);
  a_md_hdr_free :
  assert property (@(posedge clk) disable iff (!rst_n) fme_md_hdr_valid |-> md_free != 2'd0);
  a_md_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!fme_md_wr_en || fme_md_wr_addr < 5'd24) && (!fme_md_rw_en || fme_md_rw_addr < 4'd9));

  // Every FMB word and FMR entry of the MB written before its header
  logic [23:0] fmb_seen;
  logic [ 8:0] fmr_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmb_seen <= 24'd0;
      fmr_seen <= 9'd0;
    end else if (md_fire) begin
      fmb_seen <= 24'd0;
      fmr_seen <= 9'd0;
    end else begin
      if (fme_md_wr_en) fmb_seen[fme_md_wr_addr] <= 1'b1;
      if (fme_md_rw_en) fmr_seen[fme_md_rw_addr] <= 1'b1;
    end
  end
  a_md_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    fme_md_hdr_valid |-> fmb_seen == FMB_ALL && fmr_seen == FMR_ALL);

  // ------------------------------------------------------------------------------------------
  // MB start: valid frame tag; FME_ON served by the fractional path
  // ------------------------------------------------------------------------------------------
  a_tag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mb_start |-> sch_ftab_vld[mb_tag]);
  a_fme_on_served :
  assert property (@(posedge clk) disable iff (!rst_n) mb_start |-> !(mb_fme_on && mb_byp));

endmodule
