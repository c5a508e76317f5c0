// fv_md_crq_chk: bound checker of the chroma reads and chroma store (fv_md_crq; doc/md.rst,
// Context look-ahead and chroma reads): known control values; a start only while the unit is
// idle; the request stream held until the transfer; an independent count of the request FIFO
// (requests transferred whose ninth beat has not arrived) within its eight entries and above
// zero at every beat; the entry count (starts minus releases) within two and a release only of
// a taken entry; rows written only into a taken entry and never more than eight per request of
// it; the oldest entry complete (md_cq_done) only when it holds eight rows per request.
module fv_md_crq_chk #(
  parameter int CRQ_W = 8  // md_mc_crd request width
) (
  input logic             clk,
  input logic             rst_n,
  input logic             md_cq_start,
  input logic             md_cq_idle,
  input logic             md_cq_done,
  input logic             md_cq_rel,
  input logic             md_mc_crd_valid,
  input logic             md_mc_crd_ready,
  input logic [CRQ_W-1:0] md_mc_crd_data,
  input logic             md_mc_crd_rvalid,
  input logic             md_cq_wr_valid,
  input logic             md_cq_wr_e,
  input logic [      1:0] md_cq_busy,
  input logic             md_cq_rp,
  input logic [      2:0] md_cq_nreq0,
  input logic [      2:0] md_cq_nreq1,
  input logic [      5:0] md_cq_rows0,
  input logic [      5:0] md_cq_rows1
);

  // Independent counts: requests in the FIFO, beats of the head request, entries taken
  logic [3:0] fifo_q;
  logic [3:0] beat_q;
  logic [1:0] ent_q;
  wire        ninth = md_mc_crd_rvalid && (beat_q == 4'd8);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_q <= 4'd0;
      beat_q <= 4'd0;
      ent_q  <= 2'd0;
    end else begin
      fifo_q <= fifo_q + 4'(md_mc_crd_valid && md_mc_crd_ready) - 4'(ninth);
      if (md_mc_crd_rvalid) beat_q <= (beat_q == 4'd8) ? 4'd0 : beat_q + 4'd1;
      ent_q <= ent_q + 2'(md_cq_start) - 2'(md_cq_rel);
    end
  end

  wire [5:0] want_rp = {md_cq_rp ? md_cq_nreq1 : md_cq_nreq0, 3'd0};
  wire [5:0] rows_rp = md_cq_rp ? md_cq_rows1 : md_cq_rows0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {md_cq_idle, md_cq_done, md_mc_crd_valid, md_cq_wr_valid, md_cq_busy, md_cq_rp}
  ));
  a_start_idle :
  assert property (md_cq_start |-> md_cq_idle);
  a_crd_hold :
  assert property (md_mc_crd_valid && !md_mc_crd_ready |=> md_mc_crd_valid && $stable(
    md_mc_crd_data
  ));
  a_fifo_range :
  assert property (fifo_q <= 4'd8);
  a_beat_req :
  assert property (md_mc_crd_rvalid |-> fifo_q != 4'd0);
  a_ent_range :
  assert property (ent_q <= 2'd2);
  a_rel_taken :
  assert property (md_cq_rel |-> md_cq_busy[md_cq_rp]);
  a_row_taken :
  assert property (md_cq_wr_valid |-> md_cq_busy[md_cq_wr_e]);
  a_rows_bound :
  assert property ((md_cq_rows0 <= {md_cq_nreq0, 3'd0}) && (md_cq_rows1 <= {md_cq_nreq1, 3'd0}));
  a_done :
  assert property (md_cq_done |-> md_cq_busy[md_cq_rp] && (rows_rp == want_rp));

endmodule
