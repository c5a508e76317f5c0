// fv_credit_tb: unit test of fv_credit (MAX 1 and MAX 12): random takes of available
// credits and returns of outstanding ones, resets under traffic, count and available flag
// compared with the reference model every cycle.
module fv_credit_tb;
  import fv_ut_pkg::*;

  localparam int WATCHDOG = 30000;
  localparam int MAX0 = 1;
  localparam int MAX1 = 12;

  logic                    clk;
  logic                    rst_n;
  logic              [1:0] take;
  logic              [1:0] ret;
  logic              [1:0] avail;
  logic              [0:0] count0;
  logic              [3:0] count1;
  int                      outstanding[2];
  int                      takes      [2];
  int                      empties    [2];
  fv_ut_credit_model       model      [2];

  fv_credit #(
    .MAX    (MAX0),
    .COUNT_W(1)
  ) u_dut0 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (take[0]),
    .cr_return(ret[0]),
    .cr_avail (avail[0]),
    .cr_count (count0)
  );
  fv_credit #(
    .MAX    (MAX1),
    .COUNT_W(4)
  ) u_dut1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (take[1]),
    .cr_return(ret[1]),
    .cr_avail (avail[1]),
    .cr_count (count1)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  always @(negedge rst_n) begin
    model[0].reset();
    model[1].reset();
  end

  // Users: take an available credit, return an outstanding one, at random rates that change
  // with the phase so the counters visit empty and full.
  int take_pct;
  int ret_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take <= '0;
      ret  <= '0;
      outstanding[0] = 0;
      outstanding[1] = 0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        int cnt;
        cnt = (i == 0) ? int'(count0) : int'(count1);
        if (cnt != model[i].left) begin
          fv_ut_report::error($sformatf("counter %0d: count %0d, model %0d", i, cnt, model[i].left
                              ));
        end
        if (avail[i] != (model[i].left > 0)) begin
          fv_ut_report::error($sformatf(
                              "counter %0d: avail %0b with %0d left", i, avail[i], model[i].left));
        end
        model[i].update(take[i], ret[i]);
        outstanding[i] = outstanding[i] + int'(take[i]) - int'(ret[i]);
        if (model[i].left == 0) begin
          empties[i]++;
        end
        takes[i] += int'(take[i]);
        // Next cycle's events: take only with a credit left after this edge (the flag is
        // registered, so decide from the model), return only an outstanding credit.
        take[i] <= (model[i].left > 0) && ($urandom_range(99) < take_pct);
        ret[i]  <= (outstanding[i] > 0) && ($urandom_range(99) < ret_pct);
      end
    end
  end

  initial begin
    fv_ut_report::set_name("fv_credit");
    model[0] = new(MAX0);
    model[1] = new(MAX1);
    takes    = '{0, 0};
    empties  = '{0, 0};
    rst_n    = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (int r = 0; r < 6; r++) begin
      take_pct = (r % 2 == 0) ? 70 : 30;
      ret_pct  = (r % 2 == 0) ? 30 : 70;
      repeat (1500 + $urandom_range(100)) @(posedge clk);
      if (r == 3) begin
        @(negedge clk) rst_n = 1'b0;
        @(negedge clk) rst_n = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if ((takes[i] < 1000) || (empties[i] < 100)) begin
        fv_ut_report::fail($sformatf(
                           "counter %0d: %0d takes, %0d cycles empty", i, takes[i], empties[i]));
      end
    end
    fv_ut_report::finish($sformatf("takes %0d/%0d", takes[0], takes[1]));
  end
endmodule
