// fv_ec_chk: bound checker of the CAVLC coder fv_vlc (handshakes of its external and internal
// streams, the reconstruction handoff, the memory-port write order, event counts).
// Rules on inputs check the neighbor unit; rules on outputs and internal streams check fv_vlc.
module fv_ec_chk #(
  parameter int HDR_W  = 8,    // FV_TVH_W
  parameter int AW_W   = 8,    // FV_MRQ_W
  parameter int DATA_W = 128,  // memory-port data width
  parameter int ROW_W  = 8,    // FV_ROWR_W
  parameter int ADDR_W = 40,   // byte address width
  parameter int RUNL_B = 0,    // bit of FV_MBF_RUN_LAST in the header
  parameter int ROWL_B = 0     // bit of FV_MBF_ROW_LAST in the header
) (
  input logic                clk,
  input logic                rst_n,
  // Reconstruction handoff
  input logic                tq_vlc_hdr_valid,
  input logic                tq_vlc_hdr_ready,
  input logic [   HDR_W-1:0] tq_vlc_hdr_data,
  input logic                tq_vlc_rel,
  // Element stream (fv_vlc_mb to fv_vlc_res)
  input logic                el_valid,
  input logic                el_ready,
  input logic                el_raw,
  input logic [        31:0] el_code,
  input logic [         5:0] el_len,
  input logic [         3:0] el_tag,
  input logic [       255:0] el_lvl,
  // Pair stream (fv_vlc_res to fv_vlc_pack)
  input logic                pr_valid,
  input logic                pr_ready,
  input logic [        31:0] pr_code,
  input logic [         5:0] pr_len,
  input logic [         3:0] pr_tag,
  // Row records (fv_vlc_mb to fv_vlc_pack)
  input logic                rb_valid,
  input logic                rb_ready,
  input logic [  ADDR_W-1:0] rb_base,
  input logic                re_valid,
  input logic                re_ready,
  input logic [        15:0] re_lead,
  input logic [        15:0] re_trail,
  input logic [        15:0] re_mbcnt,
  // Memory-port client STGW
  input logic                stgw_mem_aw_valid,
  input logic                stgw_mem_aw_ready,
  input logic [    AW_W-1:0] stgw_mem_aw_data,
  input logic                stgw_mem_w_valid,
  input logic                stgw_mem_w_ready,
  input logic [  DATA_W-1:0] stgw_mem_w_data,
  input logic [DATA_W/8-1:0] stgw_mem_w_strb,
  input logic                stgw_mem_w_last,
  input logic                mem_stgw_b_valid,
  // Row done, sizes, overflow
  input logic                vlc_nal_row_valid,
  input logic                vlc_nal_row_ready,
  input logic [   ROW_W-1:0] vlc_nal_row_data,
  input logic                vlc_rc_sz_valid,
  input logic                vlc_sch_ovf_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Counters of transfers (wide enough for any test)
  logic [31:0] n_hdr;  // headers taken
  logic [31:0] n_rel;  // halves released
  logic [31:0] n_aw;  // write requests taken
  logic [31:0] n_w;  // write beats taken
  logic [31:0] n_b;  // write responses
  logic [31:0] n_sz;  // size events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_hdr <= '0;
      n_rel <= '0;
      n_aw  <= '0;
      n_w   <= '0;
      n_b   <= '0;
      n_sz  <= '0;
    end else begin
      n_hdr <= n_hdr + 32'(tq_vlc_hdr_valid && tq_vlc_hdr_ready);
      n_rel <= n_rel + 32'(tq_vlc_rel);
      n_aw  <= n_aw + 32'(stgw_mem_aw_valid && stgw_mem_aw_ready);
      n_w   <= n_w + 32'(stgw_mem_w_valid && stgw_mem_w_ready);
      n_b   <= n_b + 32'(mem_stgw_b_valid);
      n_sz  <= n_sz + 32'(vlc_rc_sz_valid);
    end
  end

  // No X on control signals once out of reset
  a_known :
  assert property (!$isunknown(
    {
      tq_vlc_hdr_valid,
      tq_vlc_hdr_ready,
      tq_vlc_rel,
      el_valid,
      el_ready,
      pr_valid,
      pr_ready,
      rb_valid,
      rb_ready,
      re_valid,
      re_ready,
      stgw_mem_aw_valid,
      stgw_mem_aw_ready,
      stgw_mem_w_valid,
      stgw_mem_w_ready,
      mem_stgw_b_valid,
      vlc_nal_row_valid,
      vlc_nal_row_ready,
      vlc_rc_sz_valid,
      vlc_sch_ovf_valid
    }
  ));

  // A run ends at a row end: vlc writes a row record only at the row's last MB, and the packer
  // waits for a record in every assigned staging slot and for the run's RUN_LAST record
  // (doc/ec.rst, row queue and slice order; doc/sched.rst, run end, aborted runs included)
  a_run_row_end :
  assert property (tq_vlc_hdr_valid && tq_vlc_hdr_data[RUNL_B] |-> tq_vlc_hdr_data[ROWL_B]);

  // Streams: once valid, valid and payload hold until the transfer
  a_hdr_hold :
  assert property (tq_vlc_hdr_valid && !tq_vlc_hdr_ready |=> tq_vlc_hdr_valid && $stable(
    tq_vlc_hdr_data
  ));
  a_el_hold :
  assert property (el_valid && !el_ready |=> el_valid && $stable(
    {el_raw, el_code, el_len, el_tag, el_lvl}
  ));
  a_pr_hold :
  assert property (pr_valid && !pr_ready |=> pr_valid && $stable({pr_code, pr_len, pr_tag}));
  a_rb_hold :
  assert property (rb_valid && !rb_ready |=> rb_valid && $stable(rb_base));
  a_re_hold :
  assert property (re_valid && !re_ready |=> re_valid && $stable({re_lead, re_trail, re_mbcnt}));
  a_aw_hold :
  assert property (stgw_mem_aw_valid && !stgw_mem_aw_ready |=> stgw_mem_aw_valid && $stable(
    stgw_mem_aw_data
  ));
  a_w_hold :
  assert property (stgw_mem_w_valid && !stgw_mem_w_ready |=> stgw_mem_w_valid && $stable(
    {stgw_mem_w_data, stgw_mem_w_strb, stgw_mem_w_last}
  ));
  a_row_hold :
  assert property (vlc_nal_row_valid && !vlc_nal_row_ready |=> vlc_nal_row_valid && $stable(
    vlc_nal_row_data
  ));

  // Pairs: length at most 32; raw elements too
  a_pr_len :
  assert property (pr_valid |-> pr_len <= 6'd32);
  a_el_len :
  assert property (el_valid && el_raw |-> el_len <= 6'd32);

  // Row records: LEAD + TRAIL never exceed the row's MB count
  a_re_skip :
  assert property (re_valid |-> (17'(re_lead) + 17'(re_trail)) <= 17'(re_mbcnt));

  // Handoff: at most two halves owned, a release only for an owned half
  a_hdr_own :
  assert property ((n_hdr - n_rel) <= 32'd2);
  a_rel_owned :
  assert property (tq_vlc_rel |-> n_hdr != n_rel);
  a_hdr_room :
  assert property (tq_vlc_hdr_valid && (n_hdr - n_rel < 32'd2) |-> tq_vlc_hdr_ready);

  // Memory port: each beat follows its request (single-beat bursts), responses follow beats
  a_w_after_aw :
  assert property (stgw_mem_w_valid |-> n_aw > n_w);
  a_w_last :
  assert property (stgw_mem_w_valid |-> stgw_mem_w_last);
  a_b_count :
  assert property (mem_stgw_b_valid |-> n_b < n_w);
  a_w_strb :
  assert property (stgw_mem_w_valid |-> stgw_mem_w_strb != '0);

  // One size event per MB, never ahead of the MB's header
  a_sz_count :
  assert property (vlc_rc_sz_valid |-> n_sz < n_hdr);

  // Cover: back-pressure on every stream
  c_el_stall :
  cover property (el_valid && !el_ready);
  c_pr_stall :
  cover property (pr_valid && !pr_ready);
  c_aw_stall :
  cover property (stgw_mem_aw_valid && !stgw_mem_aw_ready);
  c_row_stall :
  cover property (vlc_nal_row_valid && !vlc_nal_row_ready);

endmodule
