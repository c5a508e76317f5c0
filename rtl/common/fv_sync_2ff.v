// fv_sync_2ff: multi-stage flip-flop synchronizer into the clock domain of clk.
// Function: sync_q follows sync_d after STAGES rising edges of clk. The first stage samples an
//   asynchronous input and may go metastable; the following stages give it a full clock period
//   each to resolve.
// Use: WIDTH > 1 only for quasi-static levels (held for several destination periods around a
//   change) or for Gray-coded values that change by at most one bit per source update; a binary
//   bus must never go through here.
// Latency: STAGES destination cycles (plus up to one cycle of sampling uncertainty).
// Reset: rst_n (active low, asynchronous) clears every stage to zero.
// Handshakes: none.
module fv_sync_2ff #(
  parameter integer WIDTH  = 1,  // bits synchronized in parallel
  parameter integer STAGES = 2   // flip-flops in series, at least 2
) (
  // Destination clock domain
  input  wire             clk,     // destination clock
  input  wire             rst_n,   // destination reset, active low, asynchronous
  // Data
  input  wire [WIDTH-1:0] sync_d,  // asynchronous input
  output wire [WIDTH-1:0] sync_q   // synchronized output
);

  localparam integer CHAIN_W = WIDTH * STAGES;

  // Elaboration-time parameter checks
  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("fv_sync_2ff: WIDTH must be at least 1");
    end
    if (STAGES < 2) begin : g_bad_stages
      $error("fv_sync_2ff: STAGES must be at least 2");
    end
  endgenerate

  // Stage k occupies bits [k*WIDTH +: WIDTH]; stage 0 is the metastable sampling stage.
  reg [CHAIN_W-1:0] sync_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {CHAIN_W{1'b0}};
    end else begin
      sync_chain_q <= {sync_chain_q[CHAIN_W-WIDTH-1:0], sync_d};
    end
  end

  assign sync_q = sync_chain_q[CHAIN_W-1 -: WIDTH];

endmodule
