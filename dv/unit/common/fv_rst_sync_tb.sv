// fv_rst_sync_tb: unit test of fv_rst_sync (STAGES 2 and 3): the raw reset, asserted and
// released at random instants, must assert the output at once and release it exactly at the
// STAGES-th rising edge after the release; with test_en high the output is the raw reset.
module fv_rst_sync_tb;
  import fv_ut_pkg::*;

  localparam int ROUNDS = 400;

  logic clk;
  logic raw_rst_n;
  logic test_en;
  logic rst2_n;
  logic rst3_n;
  int   edges_since_release;  // reference: rising edges after the last release
  int   releases;

  fv_rst_sync #(
    .STAGES(2)
  ) u_dut2 (
    .clk      (clk),
    .rst_in_n (raw_rst_n),
    .test_en  (test_en),
    .rst_out_n(rst2_n)
  );
  fv_rst_sync #(
    .STAGES(3)
  ) u_dut3 (
    .clk      (clk),
    .rst_in_n (raw_rst_n),
    .test_en  (test_en),
    .rst_out_n(rst3_n)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk or negedge raw_rst_n) begin
    if (!raw_rst_n) begin
      edges_since_release <= 0;
    end else begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  // Checked away from the clock edges: 200 ps after every change of the inputs and edges
  always @(posedge clk or negedge clk or raw_rst_n or test_en) begin
    #200ps;
    if (test_en) begin
      if ((rst2_n !== raw_rst_n) || (rst3_n !== raw_rst_n)) begin
        fv_ut_report::error($sformatf("test_en: outputs %b%b, raw %b", rst2_n, rst3_n, raw_rst_n));
      end
    end else if (!raw_rst_n) begin
      if ((rst2_n !== 1'b0) || (rst3_n !== 1'b0)) begin
        fv_ut_report::error($sformatf("raw reset low, outputs %b%b", rst2_n, rst3_n));
      end
    end else begin
      if (rst2_n !== (edges_since_release >= 2)) begin
        fv_ut_report::error($sformatf(
                            "STAGES 2: output %b after %0d edges", rst2_n, edges_since_release));
      end
      if (rst3_n !== (edges_since_release >= 3)) begin
        fv_ut_report::error($sformatf(
                            "STAGES 3: output %b after %0d edges", rst3_n, edges_since_release));
      end
    end
  end

  initial begin
    repeat (ROUNDS * 30) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_ut_report::set_name("fv_rst_sync");
    releases  = 0;
    test_en   = 1'b0;
    raw_rst_n = 1'b1;
    #100ps;
    raw_rst_n = 1'b0;
    for (int r = 0; r < ROUNDS; r++) begin
      test_en = (r % 4 == 3);
      // Change the raw reset at a random instant, never closer than 300 ps to a clock edge
      repeat ($urandom_range(6, 1)) @(posedge clk);
      repeat (300 + $urandom_range(1400)) #1ps;
      raw_rst_n = 1'b1;
      releases++;
      repeat ($urandom_range(8, 1)) @(posedge clk);
      repeat (300 + $urandom_range(1400)) #1ps;
      raw_rst_n = 1'b0;
    end
    fv_ut_report::finish($sformatf("%0d resets released", releases));
  end
endmodule
