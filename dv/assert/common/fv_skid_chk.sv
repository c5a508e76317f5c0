// fv_skid_chk: bound checker of fv_skid (handshakes, occupancy of the two registers).
module fv_skid_chk #(
  parameter int WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic             skd_out_valid_q,
  input logic             skd_skid_valid_q
);

  wire [1:0] occupancy = 2'(skd_out_valid_q) + 2'(skd_skid_valid_q);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready}));

  // The skid register fills only behind a full output register (no reordering)
  a_order :
  assert property (skd_skid_valid_q |-> skd_out_valid_q);

  // No overflow: an entry is accepted only with room; the level follows the transfers
  a_occupancy_range :
  assert property (occupancy <= 2);
  a_occupancy_next :
  assert property (##1 occupancy == $past(
    occupancy
  ) + 2'($past(
    in_valid && in_ready
  )) - 2'($past(
    out_valid && out_ready
  )));

  // Full throughput: with the output draining, the input is never stalled
  a_no_bubble :
  assert property (out_valid && out_ready |=> in_ready);

  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule
