// fv_rc_mul: sequential multiply of a signed multiplicand by an unsigned multiplier (rate
//   control's VBUF x RC_GAIN, doc/rc.rst).
// Function: radix-2 shift-add: each cycle adds the multiplicand to the upper part when the
//   multiplier's current bit is one and shifts the partial product right by one (arithmetic).
//   One adder of A_W + 2 bits.
// Latency: start at edge t; done is high in the cycle after edge t + B_W, with the product
//   held in p until the next start.
// Handshakes: start is accepted only when busy is low; done is a one-cycle event.
module fv_rc_mul #(
  parameter integer A_W = 36,  // signed multiplicand width
  parameter integer B_W = 24   // unsigned multiplier width
) (
  // Clock and reset
  input  wire               clk,    // core clock
  input  wire               rst_n,  // core reset, active low, asynchronous
  // Operands
  input  wire               start,  // load the operands and start
  input  wire [    A_W-1:0] a,      // multiplicand, two's complement
  input  wire [    B_W-1:0] b,      // multiplier, unsigned
  // Result
  output wire               busy,   // multiplying
  output wire               done,   // event: p is the product
  output wire [A_W+B_W-1:0] p       // product, two's complement
);

  localparam integer CNT_W = $clog2(B_W + 1);
  localparam [CNT_W-1:0] STEPS = B_W[CNT_W-1:0];

  // Elaboration-time parameter checks
  generate
    if ((A_W < 2) || (B_W < 2)) begin : g_bad_w
      $error("fv_rc_mul: operand widths must be at least 2");
      fv_rc_illegal_parameter u_stop ();
    end
  endgenerate

  reg [CNT_W-1:0] ml_cnt;  // steps left
  reg ml_done;
  reg [A_W:0] ml_hi;  // upper partial product, one guard bit
  reg [B_W-1:0] ml_lo;  // multiplier bits still to use, then the product's lower bits
  reg [A_W-1:0] ml_a;  // multiplicand

  wire [  A_W+1:0] ml_sum = {ml_hi[A_W], ml_hi} +
                            (ml_lo[0] ? {{2{ml_a[A_W-1]}}, ml_a} : {(A_W + 2) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ml_cnt  <= {CNT_W{1'b0}};
      ml_done <= 1'b0;
    end else begin
      ml_done <= (ml_cnt == {{(CNT_W - 1) {1'b0}}, 1'b1});
      if (start && !busy) ml_cnt <= STEPS;
      else if (ml_cnt != {CNT_W{1'b0}}) ml_cnt <= ml_cnt - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start && !busy) begin
      ml_a  <= a;
      ml_hi <= {(A_W + 1) {1'b0}};
      ml_lo <= b;
    end else if (ml_cnt != {CNT_W{1'b0}}) begin
      ml_hi <= ml_sum[A_W+1:1];
      ml_lo <= {ml_sum[0], ml_lo[B_W-1:1]};
    end
  end

  assign busy = (ml_cnt != {CNT_W{1'b0}});
  assign done = ml_done;
  assign p    = {ml_hi[A_W-1:0], ml_lo};

  wire ml_unused = &{1'b0, ml_hi[A_W]};

endmodule
