// fv_arb_rr: round-robin arbiter, N requesters, one-hot grant, grant lock for bursts.
// Function: arb_gnt selects the first requester at or after the priority pointer, which moves
//   past a requester each time its grant is taken (arb_take), so that a requester that has
//   just been served has the lowest priority. A requester that keeps arb_req high is granted
//   after at most N-1 other grants have completed.
// Hold: a grant not yet taken is held, so a requester that keeps its request up keeps its
//   grant and the multiplexed stream stays stable while the shared resource stalls. A grant
//   taken with arb_lock high is held as well (the owner keeps the resource for a burst); while
//   held, nobody else is granted, also in cycles without a request from the owner. The grant
//   is released by a take with arb_lock low, or by arb_lock low in a cycle without a grant.
// Timing: arb_gnt is combinational from arb_req and registered state (one N-bit subtract and
//   a multiplexer); the requesters must not derive arb_req from arb_gnt combinationally.
//   arb_take and arb_lock act at the next rising edge.
// Reset: rst_n (active low, asynchronous): no grant held, requester 0 has the highest priority.
module fv_arb_rr #(
  parameter integer N = 4  // requesters, 2 to 32
) (
  // Clock and reset
  input  wire         clk,       // clock
  input  wire         rst_n,     // reset, active low, asynchronous
  // Requests and grant
  input  wire [N-1:0] arb_req,   // request per requester
  output wire [N-1:0] arb_gnt,   // grant, one-hot or zero
  // Resource side
  input  wire         arb_take,  // the granted request is served at this edge
  input  wire         arb_lock   // keep the grant after this take (burst continues)
);

  // Elaboration-time parameter check
  generate
    if ((N < 2) || (N > 32)) begin : g_bad_n
      $error("fv_arb_rr: N must be from 2 to 32");
    end
  endgenerate

  reg  [N-1:0] arb_prio_mask_q;  // requesters at or after the priority pointer
  reg  [N-1:0] arb_hold_gnt_q;  // grant held across cycles
  reg          arb_hold_q;  // a grant is held
  wire [N-1:0] req_masked;  // requests at or after the pointer
  wire [N-1:0] pick_masked;  // first of them
  wire [N-1:0] pick_any;  // first request from requester 0 (wrap-around)
  wire [N-1:0] pick;  // round-robin choice
  wire         gnt_any;  // some requester is granted
  wire         release_gnt;  // the grant ends at this edge

  // Lowest set bit by two's complement: x & -x.
  assign req_masked  = arb_req & arb_prio_mask_q;
  assign pick_masked = req_masked & (~req_masked + 1'b1);
  assign pick_any    = arb_req & (~arb_req + 1'b1);
  assign pick        = (req_masked != {N{1'b0}}) ? pick_masked : pick_any;
  assign arb_gnt     = arb_hold_q ? (arb_hold_gnt_q & arb_req) : pick;
  assign gnt_any     = (arb_gnt != {N{1'b0}});
  assign release_gnt = gnt_any ? (arb_take && !arb_lock) : !arb_lock;

  // Held grant: set by a grant that is not released, cleared on release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hold_q <= 1'b0;
    end else if (gnt_any || arb_hold_q) begin
      arb_hold_q <= !release_gnt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hold_gnt_q <= {N{1'b0}};
    end else if (gnt_any) begin
      arb_hold_gnt_q <= arb_gnt;
    end
  end

  // Priority pointer: after a take by requester j, requesters above j come first.
  // For one-hot g, ~(g | (g - 1)) has ones strictly above the set bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_prio_mask_q <= {N{1'b1}};
    end else if (gnt_any && arb_take) begin
      arb_prio_mask_q <= ~(arb_gnt | (arb_gnt - 1'b1));
    end
  end

endmodule
