// fv_tq_blk4_if: signals of fv_tq_blk4 for the block-pipeline testbench classes.
interface fv_tq_blk4_if #(
  parameter int SB_W = 16
) (
  input logic clk,
  input logic rst_n
);
  logic            in_valid;
  logic [16*9-1:0] in_res;
  logic [16*8-1:0] in_pred;
  logic [     5:0] in_qp;
  logic            in_intra;
  logic [SB_W-1:0] in_sb;
  logic            lvl_valid;
  logic [   255:0] lvl_data;
  logic [SB_W-1:0] lvl_sb;
  logic            rec_valid;
  logic [   127:0] rec_data;
  logic [SB_W-1:0] rec_sb;
endinterface
