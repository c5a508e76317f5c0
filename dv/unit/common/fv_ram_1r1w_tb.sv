// fv_ram_1r1w_tb: unit test of fv_ram_1r1w on several shapes (tiled in depth and width,
// padded, single macro, flip-flops). Built without `FV_ASAP7 it checks the behavioral model; built
// with `FV_ASAP7 and the macro models it checks the macro tiling against the flip-flop
// reference instance and the model.
module fv_ram_1r1w_tb;
  import fv_ut_pkg::*;

  localparam int NLANE = 6;
  localparam int WATCHDOG = 40000;

  logic clk;
  logic run;
  int   reads[NLANE];

  fv_ram_1r1w_lane #(
    .W   (64),
    .D   (256),
    .NAME("256x64")
  ) u_l0 (
    .clk  (clk),
    .run  (run),
    .reads(reads[0])
  );
  fv_ram_1r1w_lane #(
    .W   (46),
    .D   (100),
    .NAME("100x46")
  ) u_l1 (
    .clk  (clk),
    .run  (run),
    .reads(reads[1])
  );
  fv_ram_1r1w_lane #(
    .W   (16),
    .D   (32),
    .NAME("32x16")
  ) u_l2 (
    .clk  (clk),
    .run  (run),
    .reads(reads[2])
  );
  fv_ram_1r1w_lane #(
    .W   (100),
    .D   (512),
    .NAME("512x100")
  ) u_l3 (
    .clk  (clk),
    .run  (run),
    .reads(reads[3])
  );
  fv_ram_1r1w_lane #(
    .W   (64),
    .D   (128),
    .NAME("128x64")
  ) u_l4 (
    .clk  (clk),
    .run  (run),
    .reads(reads[4])
  );
  fv_ram_1r1w_lane #(
    .W   (130),
    .D   (40),
    .NAME("40x130")
  ) u_l5 (
    .clk  (clk),
    .run  (run),
    .reads(reads[5])
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_ut_report::set_name("fv_ram_1r1w");
    run = 1'b0;
    repeat (3) @(posedge clk);
    run = 1'b1;
    repeat (25000) @(posedge clk);
    for (int i = 0; i < NLANE; i++) begin
      if (reads[i] < 2000) begin
        fv_ut_report::fail($sformatf("lane %0d: only %0d reads of written words", i, reads[i]));
      end
    end
    fv_ut_report::finish(
      $sformatf(
      "reads %0d %0d %0d %0d %0d %0d", reads[0], reads[1], reads[2], reads[3], reads[4], reads[5]));
  end
endmodule
