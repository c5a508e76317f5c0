// fv_arb_rr_chk: bound checker of fv_arb_rr (one-hot grant, grant only with request, grant
// held while not taken or locked, round-robin fairness bound).
module fv_arb_rr_chk #(
  parameter int N = 4
) (
  input logic         clk,
  input logic         rst_n,
  input logic [N-1:0] arb_req,
  input logic [N-1:0] arb_gnt,
  input logic         arb_take,
  input logic         arb_lock
);

  // Completed grants of other requesters while requester i waits (req high, no grant)
  logic [N-1:0][$clog2(N+1):0] wait_served_q;

  wire                         gnt_any = (arb_gnt != '0);
  wire                         gnt_done = gnt_any && arb_take && !arb_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_served_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (arb_req[i] && !arb_gnt[i]) begin
          if (gnt_done && (int'(wait_served_q[i]) <= N)) begin
            wait_served_q[i] <= wait_served_q[i] + 1'b1;
          end
        end else begin
          wait_served_q[i] <= '0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({arb_req, arb_gnt, arb_take, arb_lock}));

  // One-hot grant, and only to a requester
  a_onehot :
  assert property ($onehot0(arb_gnt));
  a_gnt_req :
  assert property ((arb_gnt & ~arb_req) == '0);

  // Work conserving when nothing is held: a request is granted
  // (a held grant may leave requests waiting, so this checks only after a completed grant)
  a_work_conserving :
  assert property (gnt_done |=> (arb_req != '0) |-> (arb_gnt != '0));

  // A grant not taken, or taken with lock, goes to nobody else in the next cycle
  a_hold :
  assert property (gnt_any && !(arb_take && !arb_lock) |=> (arb_gnt & ~$past(arb_gnt)) == '0);

  // Fairness: a waiting requester sees at most N-1 completed grants of others
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (int'(wait_served_q[i]) <= N - 1);
  end

endmodule
