// fv_rc_tb: unit test of fv_rc, the rate control (doc/rc.rst; doc/algorithms-coding.rst, rate
// control), multi-camera parameter set. Eight channels' frames interleaved in bursts, one tag
// per frame from the four, CBR, VBR, fixed-QP and QP_OVR frames of types I (IDR), P and B,
// slices of one row, one group and the whole frame, random register values per frame, coded
// sizes reported in order through a pipeline of at most K = 32 MBs whose delay alternates
// between short and long (so that requests wait for the size of MB G - 32), random response
// ready. Every row QP is checked against the reference model over DPI-C, the K rule on every
// response; IDR frames that follow their channel's previous frame make the sizes of that frame
// stale. One channel drives VBUF into its lower saturation. A first part of two frames per
// channel is cut by a reset under traffic; the full run follows it. Cycle watchdog. +narrow (the
// fv_rc_narrow test): every frame is one MB column wide (1 to 40 rows, the saturation
// channel 144), so a row request comes with every MB and no channel ever has more than K
// sizes uncounted; the same checks then run on traffic that stays clear of the size-queue
// limit that wider frames reach (doc/known-issues.rst).
module fv_rc_tb;
  import fv_ut_pkg::*;
  import fv_rc_ut_defs_pkg::*;
  import fv_rc_ut_pkg::*;

  localparam int WATCHDOG = 2000000;  // cycles
  localparam int FRAMES = 7;  // per channel
  localparam int SAT_CH = CFG_NUM_CH - 1;

  logic         clk;
  logic         rst_n;
  fv_rc_ut_pipe pipe;
  fv_rc_ut_sch  sch;

  fv_rc_if rif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_rc #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_ftab          (rif.ftab),
    .sch_reg_rcm       (rif.rcm),
    .sch_reg_rc_qp_i   (rif.qp_i),
    .sch_reg_rc_qp_p   (rif.qp_p),
    .sch_reg_rc_qp_b   (rif.qp_b),
    .sch_reg_rc_qp_min (rif.qp_min),
    .sch_reg_rc_qp_max (rif.qp_max),
    .sch_reg_rc_dqp_row(rif.dqp_row),
    .sch_reg_rc_tgt_i  (rif.tgt_i),
    .sch_reg_rc_tgt_p  (rif.tgt_p),
    .sch_reg_rc_tgt_b  (rif.tgt_b),
    .sch_reg_rc_gain   (rif.gain),
    .sch_rc_rq_valid   (rif.rq_valid),
    .sch_rc_rq_ready   (rif.rq_ready),
    .sch_rc_rq_data    (rif.rq_data),
    .rc_sch_qp_valid   (rif.qp_valid),
    .rc_sch_qp_ready   (rif.qp_ready),
    .rc_sch_qp_data    (rif.qp_data),
    .vlc_rc_sz_valid   (rif.sz_valid),
    .vlc_rc_sz_data    (rif.sz_data)
  );

  // A sequencer and a pipeline for the frames of g, started at once
  task automatic start(fv_rc_ut_gen g);
    pipe             = new(rif);
    pipe.depth       = FV_RC_K;
    pipe.delay_min   = 1;
    pipe.delay_max   = 20;
    sch              = new(rif, g, pipe);
    sch.gap_pct      = 20;
    sch.qp_ready_pct = 70;
    fork
      pipe.run();
      sch.run();
    join_none
  endtask

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf(
                       {
                         "watchdog expired: %0d requests, %0d responses, %0d frames, ",
                         "%0d MBs in flight"
                       },
                       sch.requests,
                       sch.responses,
                       sch.frames_done,
                       pipe.in_flight()
                       ));
  end

  initial begin
    fv_rc_ut_gen gen_a;
    fv_rc_ut_gen gen;
    bit          narrow;
    int          resp_a;
    int          kw_a;
    int          stale_a;
    int          idr_a;
    fv_ut_report::set_name("fv_rc");
    narrow = $test$plusargs("narrow");
    // Part A: two frames per channel, cut by a reset under traffic; part B: the full run,
    // every channel starting with an IDR frame. +narrow: frames of one MB column, so that
    // every MB starts a row.
    gen_a  = new();
    gen    = new();
    gen_a.build(CFG_NUM_CH, 2, narrow ? 1 : 20, -1, 0, 1, 1);
    if (narrow) gen.build(CFG_NUM_CH, FRAMES, 1, SAT_CH, 15, 1, 144);
    else gen.build(CFG_NUM_CH, FRAMES, 20, SAT_CH, 13, 20, 9);
    // registers and table start random; every frame writes its own before its first request
    for (int i = 0; i < $bits(rif.ftab); i += 32) rif.ftab[i+:32] = $urandom;
    rif.rcm      = '0;
    rif.qp_i     = '0;
    rif.qp_p     = '0;
    rif.qp_b     = '0;
    rif.qp_min   = '0;
    rif.qp_max   = '0;
    rif.dqp_row  = '0;
    rif.tgt_i    = '0;
    rif.tgt_p    = '0;
    rif.tgt_b    = '0;
    rif.gain     = '0;
    // Requests, response ready and size events are low from time 0, before and during the
    // reset; a real falling edge at the start lets the asynchronous reset act on the random
    // state
    rif.rq_valid = 1'b0;
    rif.qp_ready = 1'b0;
    rif.sz_valid = 1'b0;
    rst_n        = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Part A, then a reset asserted between clock edges while requests and sizes flow
    start(gen_a);
    while (sch.responses < gen_a.rows_total / 2) @(posedge clk);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (!sch.aborted) fv_ut_report::error("the reset found part A finished");
    rst_n <= 1'b1;
    resp_a  = sch.responses;
    kw_a    = sch.k_waits;
    stale_a = pipe.stale_reports;
    idr_a   = sch.idr_resets;
    @(posedge clk);
    // Part B; the pipeline delay alternates between short and long stretches
    start(gen);
    while (sch.frames_done < gen.sched.size()) begin
      repeat ($urandom_range(500, 3000)) @(posedge clk);
      if ((pipe.delay_max > 20) || ($urandom_range(0, 2) == 0)) begin
        pipe.delay_min = 1;
        pipe.delay_max = 20;
      end else begin
        pipe.delay_min = 200;
        pipe.delay_max = 3000;
      end
    end
    while (pipe.in_flight() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (sch.responses != gen.rows_total) begin
      fv_ut_report::error($sformatf("%0d responses for %0d rows", sch.responses, gen.rows_total));
    end
    if (sch.k_waits == 0) fv_ut_report::error("no request had to wait for the size of G - 32");
    if (pipe.stale_reports == 0) fv_ut_report::error("no stale size report was sent");
    if (rcut_vbuf(SAT_CH) != -(longint'(1) << 35)) begin
      fv_ut_report::error(
        $sformatf("the saturation channel's model VBUF is %0d, not -2^35", rcut_vbuf(SAT_CH)));
    end
    fv_ut_report::finish($sformatf(
                         {
                           "%s: %0d frames, %0d MBs, %0d row QPs checked (%0d before the ",
                           "reset under traffic), %0d IDR resets, %0d requests waited for ",
                           "G - 32, %0d stale sizes"
                         },
                         fv_ut_report::test_name,
                         gen_a.sched.size() + gen.sched.size(),
                         gen_a.mbs_total + gen.mbs_total,
                         resp_a + sch.responses,
                         resp_a,
                         idr_a + sch.idr_resets,
                         kw_a + sch.k_waits,
                         stale_a + pipe.stale_reports
                         ));
  end
endmodule
