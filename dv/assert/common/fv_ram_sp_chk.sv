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

  // The RAM has no reset: its controls must be known at every edge (callers reset them)
  a_known_en :
  assert property (!$isunknown(ram_en));
  a_known_ctl :
  assert property (ram_en |-> !$isunknown({ram_we, ram_addr}));
  a_addr_range :
  assert property (ram_en |-> int'(ram_addr) < DEPTH);

endmodule
