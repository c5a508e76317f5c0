// fv_sync_handshake_tb: unit test of fv_sync_handshake in both directions between a 100 MHz
// and a 500 MHz clock (as for register access and read data between APB and core): random
// payloads, gaps and backpressure, reset under traffic, reference queue per direction.
module fv_sync_handshake_tb;
  import fv_ut_pkg::*;

  localparam int W = 48;
  localparam int WATCHDOG = 120000;  // cycles of the 500 MHz clock

  logic clk_core;
  logic clk_apb;
  logic raw_rst_n;
  logic core_rst_n;
  logic apb_rst_n;

  fv_rst_sync u_core_rst (
    .clk      (clk_core),
    .rst_in_n (raw_rst_n),
    .test_en  (1'b0),
    .rst_out_n(core_rst_n)
  );
  fv_rst_sync u_apb_rst (
    .clk      (clk_apb),
    .rst_in_n (raw_rst_n),
    .test_en  (1'b0),
    .rst_out_n(apb_rst_n)
  );

  fv_ut_stream_if #(W) req_src_if (
    .clk  (clk_apb),
    .rst_n(apb_rst_n)
  );
  fv_ut_stream_if #(W) req_dst_if (
    .clk  (clk_core),
    .rst_n(core_rst_n)
  );
  fv_ut_stream_if #(W) rsp_src_if (
    .clk  (clk_core),
    .rst_n(core_rst_n)
  );
  fv_ut_stream_if #(W) rsp_dst_if (
    .clk  (clk_apb),
    .rst_n(apb_rst_n)
  );

  // APB to core
  fv_sync_handshake #(
    .WIDTH      (W),
    .SYNC_STAGES(2)
  ) u_dut_req (
    .src_clk  (clk_apb),
    .src_rst_n(apb_rst_n),
    .src_valid(req_src_if.valid),
    .src_ready(req_src_if.ready),
    .src_data (req_src_if.data),
    .dst_clk  (clk_core),
    .dst_rst_n(core_rst_n),
    .dst_valid(req_dst_if.valid),
    .dst_ready(req_dst_if.ready),
    .dst_data (req_dst_if.data)
  );

  // Core to APB, three synchronizer stages
  fv_sync_handshake #(
    .WIDTH      (W),
    .SYNC_STAGES(3)
  ) u_dut_rsp (
    .src_clk  (clk_core),
    .src_rst_n(core_rst_n),
    .src_valid(rsp_src_if.valid),
    .src_ready(rsp_src_if.ready),
    .src_data (rsp_src_if.data),
    .dst_clk  (clk_apb),
    .dst_rst_n(apb_rst_n),
    .dst_valid(rsp_dst_if.valid),
    .dst_ready(rsp_dst_if.ready),
    .dst_data (rsp_dst_if.data)
  );

  fv_ut_scoreboard #(W) req_sb;
  fv_ut_scoreboard #(W) rsp_sb;
  fv_ut_source #(W)     req_src;
  fv_ut_sink #(W)       req_snk;
  fv_ut_source #(W)     rsp_src;
  fv_ut_sink #(W)       rsp_snk;

  initial begin
    clk_core = 1'b0;
    forever #1ns clk_core = ~clk_core;
  end
  initial begin
    clk_apb = 1'b0;
    #777ps;
    forever #4999ps clk_apb = ~clk_apb;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_core);
    fv_ut_report::fail("watchdog expired");
  end

  always @(negedge raw_rst_n) begin
    req_sb.flush();
    rsp_sb.flush();
  end

  initial begin
    fv_ut_report::set_name("fv_sync_handshake");
    req_sb    = new("apb_to_core");
    rsp_sb    = new("core_to_apb");
    req_src   = new(req_src_if, req_sb);
    req_snk   = new(req_dst_if, req_sb);
    rsp_src   = new(rsp_src_if, rsp_sb);
    rsp_snk   = new(rsp_dst_if, rsp_sb);
    raw_rst_n = 1'b1;
    #100ps;
    raw_rst_n = 1'b0;
    fork
      req_src.run();
      req_snk.run();
      rsp_src.run();
      rsp_snk.run();
    join_none
    #50ns;
    raw_rst_n = 1'b1;
    for (int r = 0; r < 4; r++) begin
      req_src.gap_pct   = 20 * r;
      rsp_src.gap_pct   = 60 - 20 * r;
      req_snk.stall_pct = 10 + 25 * r;
      rsp_snk.stall_pct = 85 - 25 * r;
      repeat (20000 + $urandom_range(2000)) @(posedge clk_core);
      repeat ($urandom_range(1999)) #1ps;
      raw_rst_n = 1'b0;
      repeat ($urandom_range(40, 25)) #1ns;
      raw_rst_n = 1'b1;
    end
    req_src.gap_pct   = 0;
    rsp_src.gap_pct   = 0;
    req_snk.stall_pct = 0;
    rsp_snk.stall_pct = 0;
    repeat (5000) @(posedge clk_core);
    req_src.enabled = 0;
    rsp_src.enabled = 0;
    repeat (200) @(posedge clk_core);
    if ((req_sb.size() != 0) || (rsp_sb.size() != 0)) begin
      fv_ut_report::fail($sformatf("%0d/%0d payloads not delivered", req_sb.size(), rsp_sb.size()));
    end
    if ((req_sb.checked < 1000) || (rsp_sb.checked < 1000)) begin
      fv_ut_report::fail($sformatf("only %0d/%0d payloads checked", req_sb.checked, rsp_sb.checked
                         ));
    end
    fv_ut_report::finish(
      $sformatf("checked %0d apb-to-core, %0d core-to-apb", req_sb.checked, rsp_sb.checked));
  end
endmodule
