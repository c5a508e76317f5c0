// fv_ram_sp_chk: bound checker of fv_ram_sp (known controls, address in range).
module fv_ram_sp_chk #(
  parameter int DEPTH  = 256,
  parameter int ADDR_W = 8
) (
  input logic              clk,
  input logic              ram_en,
  input logic              ram_we,
  input logic [ADDR_W-1:0] ram_addr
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

  // The RAM has no reset: its controls must be known at every edge (callers reset them)
  a_known_en :
  assert property (disable iff (!chk_on) !$isunknown(ram_en));
  a_known_ctl :
  assert property (disable iff (!chk_on) ram_en |-> !$isunknown({ram_we, ram_addr}));
  a_addr_range :
  assert property (disable iff (!chk_on) ram_en |-> int'(ram_addr) < DEPTH);

endmodule
