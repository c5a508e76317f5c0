// fv_rfn_chk: bound checker of fv_rfn (doc/fme.rst, refinement, checker). Streams
// ime_rfn_rec, rfn_rfc_brd and rfn_fme_hdr (doc/interfaces.rst, conventions): valid and data
// held until the transfer, no unknown control. Block responses only for outstanding requests;
// source slots released in the order of the records. Stage handoff (doc/interfaces.rst, stage
// handoff, with the producer rule of doc/fme.rst): no write to a half the consumer owns, no
// write to the half of an offered header, releases only of owned halves, free count in range.
// Internal orders the datapath relies on: the positions of a window issue on consecutive
// cycles (the neighbor-cost line), no compare of a list while the result writer reads that
// list's best registers, block requests only while the loader loads, and every searched list
// has at least one window.
module fv_rfn_chk #(
  parameter int IRC_W    = 8,  // FV_IRC_W
  parameter int BRQ_W    = 8,  // FV_BRQ_W
  parameter int RFH_W    = 8,  // FV_RFH_W
  parameter int SLOT_LSB = 0   // FV_IRC_SLOT_LSB
) (
  input logic             clk,
  input logic             rst_n,
  // ime to rfn
  input logic             ime_rfn_rec_valid,
  input logic             ime_rfn_rec_ready,
  input logic [IRC_W-1:0] ime_rfn_rec_data,
  // source release
  input logic             src_rfn_rd_en,
  input logic             src_rfn_rel_valid,
  input logic [      2:0] src_rfn_rel_slot,
  // belt block reads
  input logic             rfn_rfc_brd_valid,
  input logic             rfn_rfc_brd_ready,
  input logic [BRQ_W-1:0] rfn_rfc_brd_data,
  input logic             rfn_rfc_brd_rvalid,
  // handoff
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
  // internal state
  input logic [      1:0] hf_free,             // producer free count
  input logic             hf_wh,               // producer write half
  input logic [      1:0] cx_cnt,              // contexts held
  input logic             adm,                 // MB admitted
  input logic [      2:0] su_nwin,             // its windows
  input logic [      3:0] su_list,             // their lists
  input logic [      1:0] rq_luse,             // its lists searched
  input logic             arr_run,             // sequencer issuing
  input logic             arr_at_last,         // last position of a window
  input logic             best_cvld,           // a position compared
  input logic             best_clist,          // its list
  input logic [      2:0] res_st,              // result writer state
  input logic [      4:0] res_e,               // entry being written
  input logic [      1:0] ld_st                // loader state
);

  localparam logic [2:0] RS_WR = 3'd4;  // fv_rfn_res write state
  localparam logic [1:0] LD_LOAD = 2'd2;  // fv_rfn_load load state

  // ------------------------------------------------------------------------------------------
  // Streams: no unknown control, valid and data held until the transfer
  // ------------------------------------------------------------------------------------------
  a_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      ime_rfn_rec_valid,
      rfn_rfc_brd_valid,
      rfn_rfc_brd_rvalid,
      rfn_fme_hdr_valid,
      rfn_fme_wr_en,
      rfn_fme_bw_en,
      rfn_fme_rw_en,
      rfn_fme_rel,
      src_rfn_rd_en,
      src_rfn_rel_valid
    }
  ));

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ime_rfn_rec_valid && !ime_rfn_rec_ready |=> ime_rfn_rec_valid &&
      $stable(
    ime_rfn_rec_data
  ));
  a_brd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfn_rfc_brd_valid && !rfn_rfc_brd_ready |=> rfn_rfc_brd_valid &&
      $stable(
    rfn_rfc_brd_data
  ));
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfn_fme_hdr_valid && !rfn_fme_hdr_ready |=> rfn_fme_hdr_valid &&
      $stable(
    rfn_fme_hdr_data
  ));

  // ------------------------------------------------------------------------------------------
  // Block responses only for outstanding requests
  // ------------------------------------------------------------------------------------------
  int brd_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) brd_out <= 0;
    else
      brd_out <= brd_out + int'(rfn_rfc_brd_valid && rfn_rfc_brd_ready) - int'(rfn_rfc_brd_rvalid);
  end
  a_brd_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_rfc_brd_rvalid |-> brd_out > 0);
  a_brd_load :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_rfc_brd_valid |-> ld_st == LD_LOAD);

  // ------------------------------------------------------------------------------------------
  // Source slots released in record order
  // ------------------------------------------------------------------------------------------
  logic [2:0] slot_q[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q.delete();
    else begin
      if (ime_rfn_rec_valid && ime_rfn_rec_ready) slot_q.push_back(ime_rfn_rec_data[SLOT_LSB+:3]);
      if (src_rfn_rel_valid && slot_q.size() > 0) void'(slot_q.pop_front());
    end
  end
  a_rel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_rfn_rel_valid |-> slot_q.size() > 0 && src_rfn_rel_slot == slot_q[0]);

  // ------------------------------------------------------------------------------------------
  // Stage handoff: consumer-owned halves, offered header, free count
  // ------------------------------------------------------------------------------------------
  logic [1:0] own;  // halves the consumer owns
  logic       own_rh;  // oldest owned half
  logic       hdr_fire;
  assign hdr_fire = rfn_fme_hdr_valid && rfn_fme_hdr_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own    <= 2'b00;
      own_rh <= 1'b0;
    end else begin
      if (rfn_fme_rel) begin
        own[own_rh] <= 1'b0;
        own_rh      <= ~own_rh;
      end
      if (hdr_fire) own[hf_wh] <= 1'b1;
    end
  end

  a_wr_own :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_wr_en |-> !own[rfn_fme_wr_half]);
  a_bw_own :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_bw_en |-> !own[rfn_fme_bw_half]);
  a_rw_own :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_rw_en |-> !own[rfn_fme_rw_half]);
  a_wr_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
    rfn_fme_hdr_valid |-> !(rfn_fme_wr_en && rfn_fme_wr_half == hf_wh) &&
      !(rfn_fme_bw_en && rfn_fme_bw_half == hf_wh) && !(rfn_fme_rw_en && rfn_fme_rw_half == hf_wh));
  a_rel_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_rel |-> own != 2'b00);
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) hf_free <= 2'd2 && cx_cnt <= hf_free);
  a_hdr_free :
  assert property (@(posedge clk) disable iff (!rst_n) rfn_fme_hdr_valid |-> hf_free != 2'd0);

  // ------------------------------------------------------------------------------------------
  // Internal orders
  // ------------------------------------------------------------------------------------------
  a_pos_contig :
  assert property (@(posedge clk) disable iff (!rst_n) arr_run && !arr_at_last |=> arr_run);
  a_cmp_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_st == RS_WR && best_cvld |-> best_clist != (res_e >= 5'd9));
  a_lists_windowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm && rq_luse != 2'b00 |-> su_nwin != 3'd0 && (su_list[0] == 1'b0) &&
      (!rq_luse[1] || su_list[su_nwin[1:0]-2'd1]));

endmodule
