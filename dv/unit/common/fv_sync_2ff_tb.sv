// fv_sync_2ff_tb: unit test of fv_sync_2ff. (1) Exact latency: an input launched on the
// destination clock appears STAGES cycles later (STAGES 2 and 3). (2) Crossing: a Gray
// counter on an unrelated 400 MHz clock synchronized into 500 MHz must give counter values
// that never go backwards and lag the source by at most the synchronizer latency.
module fv_sync_2ff_tb;
  import fv_ut_pkg::*;

  localparam int CW = 6;  // Gray counter width
  localparam int CYCLES = 20000;  // destination cycles

  logic          clk_dst;
  logic          clk_src;
  logic          rst_n;
  logic [   7:0] lvl_d;
  logic [   7:0] lvl_q2;
  logic [   7:0] lvl_q3;
  logic [   7:0] lvl_hist     [4];  // lvl_d of the last cycles, [k] = k cycles ago (reference)
  logic [CW-1:0] src_bin;
  logic [CW-1:0] src_gray;
  logic [CW-1:0] dst_gray;
  logic [CW-1:0] dst_bin_prev;
  int            increments;

  fv_sync_2ff #(
    .WIDTH (8),
    .STAGES(2)
  ) u_dut_lvl2 (
    .clk   (clk_dst),
    .rst_n (rst_n),
    .sync_d(lvl_d),
    .sync_q(lvl_q2)
  );
  fv_sync_2ff #(
    .WIDTH (8),
    .STAGES(3)
  ) u_dut_lvl3 (
    .clk   (clk_dst),
    .rst_n (rst_n),
    .sync_d(lvl_d),
    .sync_q(lvl_q3)
  );
  fv_sync_2ff #(
    .WIDTH (CW),
    .STAGES(2)
  ) u_dut_gray (
    .clk   (clk_dst),
    .rst_n (rst_n),
    .sync_d(src_gray),
    .sync_q(dst_gray)
  );

  function automatic logic [CW-1:0] gray2bin(logic [CW-1:0] g);
    logic [CW-1:0] b;
    b[CW-1] = g[CW-1];
    for (int i = CW - 2; i >= 0; i--) begin
      b[i] = b[i + 1] ^ g[i];
    end
    return b;
  endfunction

  initial begin
    clk_dst = 1'b0;
    forever #1ns clk_dst = ~clk_dst;
  end
  initial begin
    clk_src = 1'b0;
    #411ps;
    forever #1251ps clk_src = ~clk_src;
  end

  // Source: Gray counter, incremented at random
  always @(posedge clk_src or negedge rst_n) begin
    if (!rst_n) begin
      src_bin  <= '0;
      src_gray <= '0;
    end else if ($urandom_range(99) < 60) begin
      src_bin  <= src_bin + 1'b1;
      src_gray <= (src_bin + 1'b1) ^ ((src_bin + 1'b1) >> 1);
      increments++;
    end
  end

  // Destination checks
  always @(posedge clk_dst or negedge rst_n) begin
    if (!rst_n) begin
      lvl_d        <= '0;
      lvl_hist     <= '{default: '0};
      dst_bin_prev <= '0;
    end else begin
      if (lvl_q2 != lvl_hist[1]) begin
        fv_ut_report::error($sformatf(
                            "STAGES 2: %h, launched two cycles ago %h", lvl_q2, lvl_hist[1]));
      end
      if (lvl_q3 != lvl_hist[2]) begin
        fv_ut_report::error($sformatf(
                            "STAGES 3: %h, launched three cycles ago %h", lvl_q3, lvl_hist[2]));
      end
      lvl_hist[0] <= lvl_d;
      for (int k = 1; k < 4; k++) begin
        lvl_hist[k] <= lvl_hist[k - 1];
      end
      lvl_d <= 8'($urandom());
      // Never backwards; at most 3 source increments behind (2 to 3 destination cycles
      // of 2 ns against a 2.5 ns source clock, plus the sampling cycle)
      if (CW'(gray2bin(dst_gray) - dst_bin_prev) > CW'(3)) begin
        fv_ut_report::error(
          $sformatf("synchronized counter went from %0d to %0d", dst_bin_prev, gray2bin(dst_gray)));
      end
      if (CW'(src_bin - gray2bin(dst_gray)) > CW'(3)) begin
        fv_ut_report::error(
          $sformatf("synchronized counter %0d lags source %0d", gray2bin(dst_gray), src_bin));
      end
      dst_bin_prev <= gray2bin(dst_gray);
    end
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk_dst);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_ut_report::set_name("fv_sync_2ff");
    increments = 0;
    rst_n      = 1'b1;
    #100ps;
    rst_n = 1'b0;
    #10ns;
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk_dst);
    if (increments < CYCLES / 3) begin
      fv_ut_report::fail($sformatf("only %0d source increments", increments));
    end
    fv_ut_report::finish($sformatf("%0d Gray increments crossed", increments));
  end
endmodule
