// fv_src_chk: bound checker of fv_src: the MB-command, read-request and subsampled-MB streams,
// the slot accounting and in-order release, row records present for every read beat, the
// read burst rules of the client interface and slot-RAM access rules (doc/src.rst, checkers;
// doc/interfaces.rst, conventions, memory-port client interface, source queue outputs).
module fv_src_chk #(
  parameter int MBH_W  = 8,
  parameter int MRQ_W  = 8,
  parameter int SUB_W  = 8,
  parameter int ADDR_W = 40,
  parameter int LEN_W  = 5,
  parameter int BEAT_B = 16,
  parameter int SLOTS  = 8
) (
  input logic             clk,
  input logic             rst_n,
  // MB commands
  input logic             mbc_valid,
  input logic             mbc_ready,
  input logic [MBH_W-1:0] mbc_data,
  // read requests and data
  input logic             ar_valid,
  input logic             ar_ready,
  input logic [MRQ_W-1:0] ar_data,
  input logic             r_valid,
  input logic             r_ready,
  input logic             r_last,
  // subsampled MB to ime
  input logic             out_valid,
  input logic             out_ready,
  input logic [SUB_W-1:0] out_data,
  // slot reads and release
  input logic             rd_en,
  input logic [      2:0] rd_slot,
  input logic             rel_valid,
  input logic [      2:0] rel_slot,
  // internal state of fv_src
  input logic [      3:0] used,
  input logic             rr_out_valid,
  input logic             rr_pop,
  input logic             wr_en,
  input logic [      7:0] wr_addr,
  input logic             def_pending,
  input logic             wr_from_row
);

  localparam int LB = (BEAT_B == 16) ? 4 : 3;

  logic [2:0] rel_ptr_q;  // oldest slot in use
  logic [5:0] beat_q;  // beats of the current burst so far
  logic [5:0] burst_q[$];  // lengths of issued bursts, in order (for r_last)

  wire ar_fire = ar_valid && ar_ready;
  wire r_fire = r_valid && r_ready;
  wire [ADDR_W-1:0] ar_addr = ar_data[0+:ADDR_W];
  wire [LEN_W-1:0] ar_len = ar_data[ADDR_W+:LEN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_ptr_q <= 3'd0;
    end else if (rel_valid) begin
      rel_ptr_q <= rel_ptr_q + 3'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      mbc_valid,
      mbc_ready,
      ar_valid,
      ar_ready,
      r_valid,
      r_ready,
      out_valid,
      out_ready,
      rd_en,
      rel_valid,
      wr_en
    }
  ));
  a_mbc_stable :
  assert property (mbc_valid && !mbc_ready |=> mbc_valid && $stable(mbc_data));
  a_ar_stable :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_data));
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  // Read bursts: beat aligned, never across 4 KB
  a_ar_align :
  assert property (ar_valid |-> (ar_addr[LB-1:0] == '0));
  a_ar_4k :
  assert property (ar_valid |-> (13'(ar_addr[11:0]) + (13'(ar_len) + 13'd1 << LB) <= 13'd4096));
  // Slots
  a_used_range :
  assert property (int'(used) <= SLOTS);
  a_rel_in_use :
  assert property (rel_valid |-> (used != 0));
  a_rel_oldest :
  assert property (rel_valid |-> (rel_slot == rel_ptr_q));
  // Every beat is described by a row record
  a_beat_record :
  assert property (r_fire |-> rr_out_valid);
  a_pop_record :
  assert property (rr_pop |-> rr_out_valid);
  // The deferred NV12 Cr word never meets a row's write
  a_defer_free :
  assert property (def_pending |-> !wr_from_row);
  // Slot RAM: rfn never reads the slot being written in the same cycle at the same word
  a_rd_wr :
  assert property (rd_en && wr_en |-> (rd_slot != wr_addr[7:5]));

  // r_last on the final beat of each burst, in request order (client interface rule)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      burst_q.delete();
    end else begin
      if (ar_fire) burst_q.push_back(6'(ar_len) + 6'd1);
      if (r_fire) begin
        a_r_expected : assert (burst_q.size() != 0);
        if (burst_q.size() != 0) begin
          a_r_last : assert (r_last == (beat_q + 6'd1 == burst_q[0]));
          if (beat_q + 6'd1 == burst_q[0]) begin
            beat_q <= '0;
            void'(burst_q.pop_front());
          end else begin
            beat_q <= beat_q + 6'd1;
          end
        end
      end
    end
  end

endmodule
