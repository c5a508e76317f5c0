// fv_ram_1r1w_chk: bound checker of fv_ram_1r1w (known controls, address in range, and no
// read of the address written at the same edge, which the wrapper leaves undefined).
module fv_ram_1r1w_chk #(
  parameter int DEPTH  = 256,
  parameter int ADDR_W = 8
) (
  input logic              clk,
  input logic              wr_en,
  input logic [ADDR_W-1:0] wr_addr,
  input logic              rd_en,
  input logic [ADDR_W-1:0] rd_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // The first START_EDGES edges after time zero are not checked: the callers' control flops
  // still hold their random initial state there (a reset acts at a clock edge, and a unit's
  // reset may itself come from a flop that clears at the first edge).
  localparam int START_EDGES = 4;
  int unsigned chk_edges = 0;
  always @(posedge clk) if (chk_edges < START_EDGES) chk_edges <= chk_edges + 1;
  wire chk_on = (chk_edges >= START_EDGES);

  a_known_en :
  assert property (disable iff (!chk_on) !$isunknown({wr_en, rd_en}));
  a_known_waddr :
  assert property (disable iff (!chk_on) wr_en |-> !$isunknown(wr_addr));
  a_known_raddr :
  assert property (disable iff (!chk_on) rd_en |-> !$isunknown(rd_addr));
  a_waddr_range :
  assert property (disable iff (!chk_on) wr_en |-> int'(wr_addr) < DEPTH);
  a_raddr_range :
  assert property (disable iff (!chk_on) rd_en |-> int'(rd_addr) < DEPTH);
  a_no_collision :
  assert property (disable iff (!chk_on) !(wr_en && rd_en && (wr_addr == rd_addr)));

endmodule
