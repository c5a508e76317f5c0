// fv_credit: credit counter (write-credit reservation, outstanding-transaction limit).
// Function: holds MAX credits after reset. cr_take consumes one credit (a transaction issued),
//   cr_return gives one back (a transaction completed); both in one cycle leave the count.
// Rules: take only while cr_avail is high; return only for a credit taken before. A return
//   does not make a credit available in the same cycle (no path from cr_return to cr_avail).
// Latency: cr_avail and cr_count are registered and reflect the edge that updated the count.
// Handshakes: none (cr_take is the issuing handshake's transfer, cr_return the completion's).
// Reset: rst_n (active low, asynchronous) restores MAX credits.
module fv_credit #(
  parameter integer MAX     = 4,  // credits, at least 1
  parameter integer COUNT_W = 3   // width of cr_count; must hold MAX
) (
  // Clock and reset
  input  wire               clk,        // clock
  input  wire               rst_n,      // reset, active low, asynchronous
  // Credit events
  input  wire               cr_take,    // consume one credit
  input  wire               cr_return,  // give one credit back
  // Status
  output wire               cr_avail,   // at least one credit left
  output wire [COUNT_W-1:0] cr_count    // credits left, 0..MAX
);

  localparam [31:0] MAX_U32 = MAX;
  localparam [COUNT_W-1:0] COUNT_MAX = MAX_U32[COUNT_W-1:0];

  // Elaboration-time parameter checks
  generate
    if (MAX < 1) begin : g_bad_max
      $error("fv_credit: MAX must be at least 1");
    end
    if ((COUNT_W < 1) || (COUNT_W > 31) || ((1 << COUNT_W) <= MAX)) begin : g_bad_count_w
      $error("fv_credit: COUNT_W must hold MAX");
    end
  endgenerate

  reg [COUNT_W-1:0] cr_count_q;  // credits left
  reg               cr_avail_q;  // cr_count_q != 0, registered
  reg [COUNT_W-1:0] count_next;  // count after this cycle

  // Next count: take and return in the same cycle cancel.
  always @(*) begin
    count_next = cr_count_q;
    if (cr_take && !cr_return) begin
      count_next = cr_count_q - 1'b1;
    end else if (cr_return && !cr_take) begin
      count_next = cr_count_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_count_q <= COUNT_MAX;
      cr_avail_q <= 1'b1;
    end else begin
      cr_count_q <= count_next;
      cr_avail_q <= (count_next != {COUNT_W{1'b0}});
    end
  end

  assign cr_avail = cr_avail_q;
  assign cr_count = cr_count_q;

endmodule
