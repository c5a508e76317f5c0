// fv_mem_rbuf_chk: bound checker of fv_mem_rbuf (return buffer and its beat reservation).
// The free count never goes below zero or above DEPTH, a reservation never exceeds the free
// count, the beats held plus the beats reserved for bursts in flight never exceed DEPTH (so an
// arriving beat always finds a word), the prefetch FIFO has room for every RAM read, and the
// client side holds its beat until taken.
module fv_mem_rbuf_chk #(
  parameter int WIDTH  = 131,
  parameter int DEPTH  = 32,
  parameter int BEAT_W = 6,
  parameter int FREE_W = 6,
  parameter int AW     = 5
) (
  input logic              clk,
  input logic              rst_n,
  input logic              rsv_valid,
  input logic [BEAT_W-1:0] rsv_beats,
  input logic [FREE_W-1:0] rsv_free,
  input logic              wr_valid,
  input logic              out_valid,
  input logic              out_ready,
  input logic [ WIDTH-1:0] out_data,
  input logic [      AW:0] rb_ram_cnt_q,
  input logic              rb_rd_pend_q,
  input logic              pf_in_ready,
  input logic [       1:0] pf_level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Beats written and not yet taken by the client: RAM, read in flight, prefetch FIFO.
  wire [31:0] held = 32'(rb_ram_cnt_q) + 32'(rb_rd_pend_q) + 32'(pf_level);

  a_known :
  assert property (!$isunknown({rsv_valid, wr_valid, out_valid, out_ready, rsv_free}));
  a_free_range :
  assert property (int'(rsv_free) <= DEPTH);
  a_rsv_fits :
  assert property (rsv_valid |-> int'(rsv_beats) <= int'(rsv_free));
  a_rsv_nonzero :
  assert property (rsv_valid |-> rsv_beats != '0);
  a_held_reserved :
  assert property (int'(held) + int'(rsv_free) <= DEPTH);
  a_no_overflow :
  assert property (wr_valid |-> int'(held) < DEPTH);
  a_pf_room :
  assert property (rb_rd_pend_q |-> pf_in_ready);
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule
