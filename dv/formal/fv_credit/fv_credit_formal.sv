// fv_credit_formal: proof wrapper of fv_credit (MAX 5), takes and returns constrained by the
// usage rules. Same properties as fv_credit_chk (a_count_range, a_avail_count, a_count_next),
// as clocked single-expression assertions over explicit previous-cycle registers.
module fv_credit_formal (
  input logic clk,
  input logic rst_n,
  input logic cr_take,
  input logic cr_return
);
  localparam int MAX = 5;

  logic       cr_avail;
  logic [2:0] cr_count;

  fv_credit #(
    .MAX    (MAX),
    .COUNT_W(3)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (cr_take),
    .cr_return(cr_return),
    .cr_avail (cr_avail),
    .cr_count (cr_count)
  );

  logic       init_q = 1'b1;
  logic       past_rst_n;
  logic       past_take;
  logic       past_return;
  logic [2:0] past_count;
  logic [2:0] outstanding_q;  // credits taken and not returned, counted here

  always_ff @(posedge clk) begin
    init_q      <= 1'b0;
    past_rst_n  <= rst_n;
    past_take   <= cr_take;
    past_return <= cr_return;
    past_count  <= cr_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 3'(cr_take) - 3'(cr_return);
    end
  end

  wire run = !init_q && rst_n;
  wire run_past = !init_q && rst_n && past_rst_n;

  // Environment: start in reset; take only an available credit (a_no_underflow); return only
  // a credit taken before (a_no_overflow)
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (run && cr_take) begin
      assume (cr_avail);
    end
    if (run && cr_return) begin
      assume (outstanding_q != 3'd0);
    end
  end

  a_count_range :
  assert property (@(posedge clk) !run || (int'(cr_count) <= MAX));
  a_avail_count :
  assert property (@(posedge clk) !run || (cr_avail == (cr_count != 3'd0)));
  a_count_next :
  assert property (@(posedge clk) !run_past ||
    (cr_count == past_count - 3'(past_take) + 3'(past_return)));
  a_no_overflow :
  assert property (@(posedge clk) !run || !(cr_return && !cr_take) || (int'(cr_count) < MAX));
  a_conserved :
  assert property (@(posedge clk) !run || (int'(cr_count) + int'(outstanding_q) == MAX));
endmodule
