// fv_sync_handshake: clock-domain crossing of a WIDTH-bit payload, two-phase request/acknowledge.
// Function: the source captures an accepted payload in src_data_q and toggles src_req_q; the
//   request toggle crosses to the destination through fv_sync_2ff. The destination, seeing a
//   toggle it has not acknowledged, captures the payload (stable since before the toggle) into
//   dst_data_q, toggles dst_ack_q and presents it on dst_valid. The acknowledge toggle crosses
//   back and frees the source register. One payload is in flight and one waits at the
//   destination, so the source may accept the next payload while the last is not yet consumed.
// Two-phase (toggle) signalling: one synchronizer round trip per transfer, with no return to
//   zero. Used for register access and doorbells between the APB and core domains; read data
//   in the reverse direction uses a second instance.
// Latency: src accept to dst_valid: 1 src cycle + SYNC_STAGES (+1) dst cycles + 1 dst cycle.
//   src_ready returns SYNC_STAGES (+1) src cycles after the destination capture.
// Handshakes: valid/ready on both sides; dst_valid and dst_data stay stable until dst_ready;
//   the producer holds src_valid and src_data until src_ready.
// Reset: src_rst_n and dst_rst_n (active low, asynchronous) must be asserted together.
//   Timing: the payload path src_data_q to dst_data_q needs a maximum-delay constraint of
//   (SYNC_STAGES - 1) destination periods; it is a quasi-static bus, not synchronized.
module fv_sync_handshake #(
  parameter integer WIDTH       = 32,  // payload bits
  parameter integer SYNC_STAGES = 2    // synchronizer flip-flops per direction
) (
  // Source clock domain
  input  wire             src_clk,    // source clock
  input  wire             src_rst_n,  // source reset, active low, asynchronous
  input  wire             src_valid,  // payload offered
  output wire             src_ready,  // crossing idle, payload accepted
  input  wire [WIDTH-1:0] src_data,   // payload
  // Destination clock domain
  input  wire             dst_clk,    // destination clock
  input  wire             dst_rst_n,  // destination reset, active low, asynchronous
  output wire             dst_valid,  // payload available
  input  wire             dst_ready,  // consumer takes the payload
  output wire [WIDTH-1:0] dst_data    // payload
);

  // Elaboration-time parameter checks
  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("fv_sync_handshake: WIDTH must be at least 1");
    end
    if (SYNC_STAGES < 2) begin : g_bad_stages
      $error("fv_sync_handshake: SYNC_STAGES must be at least 2");
    end
  endgenerate

  // Source-domain state
  reg              src_req_q;  // request toggle
  reg  [WIDTH-1:0] src_data_q;  // payload held for the destination
  wire             src_ack_s2;  // acknowledge toggle synchronized into the source domain
  wire             src_fire;  // source transfer

  // Destination-domain state
  reg              dst_ack_q;  // acknowledge toggle
  reg              dst_valid_q;  // destination register holds a payload
  reg  [WIDTH-1:0] dst_data_q;  // destination payload register
  wire             dst_req_s2;  // request toggle synchronized into the destination domain
  wire             dst_capture;  // take the crossing payload into dst_data_q

  // ---------------------------------------------------------------- source domain
  // Busy from the toggle until its acknowledge has come back.
  assign src_ready = (src_req_q == src_ack_s2);
  assign src_fire  = src_valid && src_ready;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= !src_req_q;
    end
  end

  always @(posedge src_clk) begin
    if (src_fire) begin
      src_data_q <= src_data;
    end
  end

  fv_sync_2ff #(
    .WIDTH (1),
    .STAGES(SYNC_STAGES)
  ) u_sync_ack (
    .clk   (src_clk),
    .rst_n (src_rst_n),
    .sync_d(dst_ack_q),
    .sync_q(src_ack_s2)
  );

  // ---------------------------------------------------------------- destination domain
  fv_sync_2ff #(
    .WIDTH (1),
    .STAGES(SYNC_STAGES)
  ) u_sync_req (
    .clk   (dst_clk),
    .rst_n (dst_rst_n),
    .sync_d(src_req_q),
    .sync_q(dst_req_s2)
  );

  // A pending request is captured when the destination register is empty or drains now.
  assign dst_capture = (dst_req_s2 != dst_ack_q) && (!dst_valid_q || dst_ready);
  assign dst_valid   = dst_valid_q;
  assign dst_data    = dst_data_q;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q <= 1'b0;
    end else if (dst_capture) begin
      dst_ack_q <= !dst_ack_q;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else if (dst_capture) begin
      dst_valid_q <= 1'b1;
    end else if (dst_ready) begin
      dst_valid_q <= 1'b0;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

endmodule
