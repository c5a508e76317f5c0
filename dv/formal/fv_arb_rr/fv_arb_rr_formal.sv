// fv_arb_rr_formal: proof wrapper of fv_arb_rr (N = 4) with unconstrained requests, take and
// lock. Same properties as fv_arb_rr_chk (a_onehot, a_gnt_req, a_hold, a_work_conserving,
// a_fair), as clocked single-expression assertions over explicit previous-cycle registers.
module fv_arb_rr_formal (
  input logic       clk,
  input logic       rst_n,
  input logic [3:0] arb_req,
  input logic       arb_take,
  input logic       arb_lock
);
  localparam int N = 4;

  logic [N-1:0] arb_gnt;

  fv_arb_rr #(
    .N(N)
  ) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (arb_req),
    .arb_gnt (arb_gnt),
    .arb_take(arb_take),
    .arb_lock(arb_lock)
  );

  logic init_q = 1'b1;
  logic past_rst_n;
  logic [N-1:0] past_gnt;
  logic past_take;
  logic past_lock;
  logic [2:0] wait_served_q[N];  // as in the checker: completed grants of others

  wire gnt_any = (arb_gnt != '0);
  wire gnt_done = gnt_any && arb_take && !arb_lock;

  always_ff @(posedge clk) begin
    init_q     <= 1'b0;
    past_rst_n <= rst_n;
    past_gnt   <= arb_gnt;
    past_take  <= arb_take;
    past_lock  <= arb_lock;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        wait_served_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (arb_req[i] && !arb_gnt[i]) begin
          if (gnt_done && (wait_served_q[i] <= 3'(N))) begin
            wait_served_q[i] <= wait_served_q[i] + 3'd1;
          end
        end else begin
          wait_served_q[i] <= '0;
        end
      end
    end
  end

  wire run = !init_q && rst_n;
  wire run_past = !init_q && rst_n && past_rst_n;
  wire past_gnt_any = (past_gnt != '0);

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  a_onehot :
  assert property (@(posedge clk) !run || ((arb_gnt & (arb_gnt - 1'b1)) == '0));
  a_gnt_req :
  assert property (@(posedge clk) !run || ((arb_gnt & ~arb_req) == '0));
  a_hold :
  assert property (@(posedge clk) !run_past ||
    !(past_gnt_any && !(past_take && !past_lock)) || ((arb_gnt & ~past_gnt) == '0));
  a_work_conserving :
  assert property (@(posedge clk) !run_past ||
    !(past_gnt_any && past_take && !past_lock) || (arb_req == '0) || gnt_any);
  a_fair_0 :
  assert property (@(posedge clk) !run || (int'(wait_served_q[0]) <= N - 1));
  a_fair_1 :
  assert property (@(posedge clk) !run || (int'(wait_served_q[1]) <= N - 1));
  a_fair_2 :
  assert property (@(posedge clk) !run || (int'(wait_served_q[2]) <= N - 1));
  a_fair_3 :
  assert property (@(posedge clk) !run || (int'(wait_served_q[3]) <= N - 1));
endmodule
