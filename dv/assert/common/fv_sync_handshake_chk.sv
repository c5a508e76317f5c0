// fv_sync_handshake_chk: bound checker of fv_sync_handshake.
// Source side: producer rule, payload register stable while the request is outstanding.
// Destination side: output held until ready, capture only of an unacknowledged request.
// Across: the payloads accepted by the source lead those delivered by the destination by 0..2
// (one crossing, one waiting in the destination register); counted in each domain.
module fv_sync_handshake_chk #(
  parameter int WIDTH = 32
) (
  input logic             src_clk,
  input logic             src_rst_n,
  input logic             src_valid,
  input logic             src_ready,
  input logic [WIDTH-1:0] src_data,
  input logic [WIDTH-1:0] src_data_q,
  input logic             dst_clk,
  input logic             dst_rst_n,
  input logic             dst_valid,
  input logic             dst_ready,
  input logic [WIDTH-1:0] dst_data,
  input logic             dst_capture
);

  logic [31:0] src_count_q;  // payloads accepted by the source
  logic [31:0] dst_count_q;  // payloads delivered by the destination

  wire         both_out_of_reset = src_rst_n && dst_rst_n;
  wire  [31:0] in_flight = src_count_q - dst_count_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_count_q <= '0;
    end else if (src_valid && src_ready) begin
      src_count_q <= src_count_q + 1;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_count_q <= '0;
    end else if (dst_valid && dst_ready) begin
      dst_count_q <= dst_count_q + 1;
    end
  end

  // Source side
  a_src_known :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !$isunknown({src_valid, src_ready}));
  a_src_hold :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_valid && !src_ready |=> src_valid && $stable(
    src_data
  ));
  a_src_payload_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_ready |=> $stable(src_data_q));
  a_src_in_flight :
  assert property (@(posedge src_clk) disable iff (!both_out_of_reset) in_flight <= 2);

  // Destination side
  a_dst_known :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !$isunknown({dst_valid, dst_ready}));
  a_dst_hold :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_valid && !dst_ready |=> dst_valid && $stable(
    dst_data
  ));
  a_dst_capture_once :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_capture |=> !dst_capture);
  a_dst_in_flight :
  assert property (@(posedge dst_clk) disable iff (!both_out_of_reset) in_flight <= 2);

endmodule
