// fv_credit_chk: bound checker of fv_credit (no underflow, no overflow, count in range).
module fv_credit_chk #(
  parameter int MAX     = 4,
  parameter int COUNT_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               cr_take,
  input logic               cr_return,
  input logic               cr_avail,
  input logic [COUNT_W-1:0] cr_count
);

  // Credits taken and not yet returned, counted from the events
  int outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + int'(cr_take) - int'(cr_return);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({cr_take, cr_return, cr_avail, cr_count}));

  // User rules: take only an available credit, return only a credit that was taken
  a_no_underflow :
  assert property (cr_take |-> cr_avail);
  a_no_overflow :
  assert property (cr_return && !cr_take |-> int'(cr_count) < MAX);

  // Counter state
  a_count_range :
  assert property (int'(cr_count) <= MAX);
  a_avail_count :
  assert property (cr_avail == (cr_count != 0));
  a_conserved :
  assert property (int'(cr_count) + outstanding_q == MAX);
  a_count_next :
  assert property (##1 cr_count == $past(
    cr_count
  ) - COUNT_W'($past(
    cr_take
  )) + COUNT_W'($past(
    cr_return
  )));

endmodule
