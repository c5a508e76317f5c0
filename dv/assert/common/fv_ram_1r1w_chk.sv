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

  a_known_en :
  assert property (!$isunknown({wr_en, rd_en}));
  a_known_waddr :
  assert property (wr_en |-> !$isunknown(wr_addr));
  a_known_raddr :
  assert property (rd_en |-> !$isunknown(rd_addr));
  a_waddr_range :
  assert property (wr_en |-> int'(wr_addr) < DEPTH);
  a_raddr_range :
  assert property (rd_en |-> int'(rd_addr) < DEPTH);
  a_no_collision :
  assert property (!(wr_en && rd_en && (wr_addr == rd_addr)));

endmodule
