// fv_vlc_res_if: signals of fv_vlc_res for the residual-coder testbench classes.
interface fv_vlc_res_if #(
  parameter int TAG_W = 4
) (
  input logic clk,
  input logic rst_n
);
  logic             in_valid;
  logic             in_ready;
  logic             in_raw;
  logic [     31:0] in_code;
  logic [      5:0] in_len;
  logic [TAG_W-1:0] in_tag;
  logic [    255:0] in_lvl;
  logic [      4:0] in_nc;
  logic             in_cdc;
  logic             in_ac;
  logic             out_valid;
  logic             out_ready;
  logic [     31:0] out_code;
  logic [      5:0] out_len;
  logic [TAG_W-1:0] out_tag;
endinterface
