// fv_arb_rr_lane: one fv_arb_rr of N requesters with random requesters issuing bursts
// (lock high until the last beat), a randomly stalling resource, and the reference model.
module fv_arb_rr_lane #(
  parameter int    N    = 4,
  parameter string NAME = "lane"
) (
  input  logic clk,
  input  logic rst_n,
  output int   beats,
  output int   bursts
);
  import fv_ut_pkg::*;

  logic          [N-1:0] arb_req;
  logic          [N-1:0] arb_gnt;
  logic                  arb_take;
  logic                  arb_lock;
  int                    beats_left[N];  // beats of the current burst still to serve per requester
  int                    exp_gnt;
  int                    got_gnt;
  fv_ut_rr_model         model;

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

  // The owner locks the resource until the last beat of its burst; the resource stalls.
  always_comb begin
    arb_lock = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (arb_gnt[i] && (beats_left[i] > 1)) begin
        arb_lock = 1'b1;
      end
    end
  end

  initial begin
    model  = new(N);
    beats  = 0;
    bursts = 0;
  end

  always @(negedge rst_n) begin
    model.reset();
  end

  // Requesters: a burst request stays up until its last beat is taken (gaps between beats
  // keep the request up as well, since the data is ready).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_req  <= '0;
      arb_take <= 1'b0;
      for (int i = 0; i < N; i++) begin
        beats_left[i] <= 0;
      end
    end else begin
      // Check the grant of this cycle against the model
      got_gnt = -1;
      for (int i = 0; i < N; i++) begin
        if (arb_gnt[i]) begin
          got_gnt = i;
        end
      end
      exp_gnt = model.grant(32'(arb_req));
      if (got_gnt != exp_gnt) begin
        fv_ut_report::error($sformatf(
                            "%s: grant %0d, model %0d (req %b)", NAME, got_gnt, exp_gnt, arb_req));
      end
      model.update(got_gnt, arb_take, arb_lock);
      if ((got_gnt >= 0) && arb_take) begin
        beats++;
        if (beats_left[got_gnt] == 1) begin
          bursts++;
        end
      end
      for (int i = 0; i < N; i++) begin
        if (arb_req[i]) begin
          if (arb_gnt[i] && arb_take) begin
            beats_left[i] <= beats_left[i] - 1;
            if (beats_left[i] == 1) begin
              arb_req[i] <= 1'b0;
            end
          end
        end else if ($urandom_range(99) < 30) begin
          arb_req[i]    <= 1'b1;
          beats_left[i] <= ($urandom_range(99) < 60) ? 1 : $urandom_range(6, 2);
        end
      end
      arb_take <= ($urandom_range(99) < 70);
    end
  end
endmodule
