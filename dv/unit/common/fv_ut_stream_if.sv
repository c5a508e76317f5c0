// fv_ut_stream_if: valid/ready stream interface of the common-cell unit tests.
interface fv_ut_stream_if #(
  parameter int W = 32
) (
  input logic clk,
  input logic rst_n
);
  logic         valid;
  logic         ready;
  logic [W-1:0] data;
endinterface
