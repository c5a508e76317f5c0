// fv_md_lr: rate term LR(QP, R) = (LAMBDA[QP] * R + 8) >> 4 of doc/algorithms-me.rst (Lambda
//   table and rate function), the cost of R bits that every mode-decision cost adds to its
//   distortion (doc/algorithms-coding.rst, Rate term).
// Function: LAMBDA from fv_ime_lambda (11 bits), one product stage; the result fits the cost
//   width for every R below 2^R_W (checked at elaboration), so no saturation is needed.
// Latency: 1 cycle (the product, the rounding add and the shift are registered together; an
//   11 x R_W product of at most 11 x 12 bits plus one add fits the 2 ns stage).
// Handshakes: md_lr_in_valid qualifies the input, md_lr_out_valid the output; no back-pressure.
// Reset: rst_n clears the valid; the result register loads with a valid input only.
module fv_md_lr #(
  parameter integer R_W    = 9,  // bit-count width
  parameter integer COST_W = 20  // cost width (FV_COST_W)
) (
  // Clock and reset
  input  wire              clk,              // clock
  input  wire              rst_n,            // reset, active low, asynchronous
  // Input
  input  wire              md_lr_in_valid,   // operands present
  input  wire [       5:0] md_lr_in_qp,      // row QP, 0..51
  input  wire [   R_W-1:0] md_lr_in_bits,    // bit count R
  // Output
  output reg               md_lr_out_valid,  // result present, 1 cycle after the input
  output reg  [COST_W-1:0] md_lr_out_cost    // LR(QP, R)
);

  localparam integer LAMBDA_W = 11;
  localparam integer LAMBDA_MAX = 1335;  // LAMBDA[51]
  localparam integer PROD_W = LAMBDA_W + R_W;
  // Working width: one bit above the product and above the cost plus the four shifted-out bits
  localparam integer SUM_W = ((PROD_W > COST_W + 4) ? PROD_W : COST_W + 4) + 1;

  generate
    if ((R_W < 1) || (R_W > 12)) begin : g_bad_r_w
      $error("fv_md_lr: R_W must be 1 .. 12");
    end
    if (((LAMBDA_MAX * ((1 << R_W) - 1) + 8) >> 4) >= (1 << COST_W)) begin : g_bad_cost_w
      $error("fv_md_lr: LR of the largest R does not fit COST_W");
    end
  endgenerate

  wire [LAMBDA_W-1:0] md_lambda_s0;
  wire [   SUM_W-1:0] md_prod_s0;
  wire [   SUM_W-1:0] md_round_s0;
  // The four rounding bits are shifted out; the bits above the cost are zero (checked above)

  fv_ime_lambda u_lambda (
    .qp    (md_lr_in_qp),
    .lambda(md_lambda_s0)
  );

  assign md_prod_s0 = {{(SUM_W - LAMBDA_W) {1'b0}}, md_lambda_s0} *
    {{(SUM_W - R_W) {1'b0}}, md_lr_in_bits};
  assign md_round_s0 = md_prod_s0 + {{(SUM_W - 4) {1'b0}}, 4'd8};
  wire md_round_unused = &{1'b0, md_round_s0[3:0], md_round_s0[SUM_W-1:COST_W+4]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_lr_out_valid <= 1'b0;
    end else begin
      md_lr_out_valid <= md_lr_in_valid;
    end
  end

  always @(posedge clk) begin
    if (md_lr_in_valid) begin
      md_lr_out_cost <= md_round_s0[COST_W+3:4];
    end
  end

endmodule
