// fv_src_tb: unit test of fv_src, the source fetch and subsampler (doc/src.rst), in the
// multi-camera parameter set (128-bit memory data) or, with FV_SRC_UT_SENSOR, the sensor-node
// set (64-bit). Phase 1: random frames (crop origin and size even and not multiples of 16,
// strides multiples of 16, NV12 and I420, 256-byte aligned plane bases, rows across 4 KB
// boundaries; one in ten aborted, read with DROP and zero data; a few bus errors), random free
// tags, frames overlapping in src, commands in coding order with random gaps, random request
// acceptance, read latency and data gaps, random ime ready, slot reads in random order and
// random release delays, and a reset in the middle of that traffic. Phase 2: the memory
// answers without gaps (every request taken at once, fixed latency) and ime and rfn never
// wait; the cycles per MB between records leaving src are printed and held to the 200-cycle
// stage budget of doc/architecture.rst (MB pipeline). Expected slot words and subsampled
// pixels come from the reference model over DPI-C; requests are checked against doc/src.rst.
// Cycle watchdog.
module fv_src_tb;
  import fv_ut_pkg::*;
  import fv_src_ut_defs_pkg::*;
  import fv_src_ut_pkg::*;

  localparam int WATCHDOG = 3000000;  // cycles
  localparam int STAGE_BUDGET = 200;  // cycles per MB (doc/architecture.rst, MB pipeline)
`ifdef FV_SRC_UT_SENSOR
  localparam string NAME = "fv_src_64";
  localparam int RAND_FRAMES = 14;
  localparam int FAST_FRAMES = 3;
  localparam int MAX_WMB = 22;
  localparam int MAX_HMB = 5;
  localparam int RESET_AT = 150;  // MBs checked before the reset under traffic
`else
  localparam string NAME = "fv_src_128";
  localparam int RAND_FRAMES = 24;
  localparam int FAST_FRAMES = 4;
  localparam int MAX_WMB = 9;
  localparam int MAX_HMB = 6;
  localparam int RESET_AT = 120;
`endif

  logic clk;
  logic rst_n;

  fv_src_if sif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_src #(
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
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (sif.ftab),
    .sch_ftab_vld     (sif.ftab_vld),
    .sch_src_mbc_valid(sif.mbc_valid),
    .sch_src_mbc_ready(sif.mbc_ready),
    .sch_src_mbc_data (sif.mbc_data),
    .src_sch_room2    (sif.room2),
    .src_mem_ar_valid (sif.ar_valid),
    .src_mem_ar_ready (sif.ar_ready),
    .src_mem_ar_data  (sif.ar_data),
    .mem_src_r_valid  (sif.r_valid),
    .mem_src_r_ready  (sif.r_ready),
    .mem_src_r_data   (sif.r_data),
    .mem_src_r_last   (sif.r_last),
    .mem_src_r_resp   (sif.r_resp),
    .src_ime_mb_valid (sif.ime_valid),
    .src_ime_mb_ready (sif.ime_ready),
    .src_ime_mb_data  (sif.ime_data),
    .src_rfn_rd_en    (sif.rd_en),
    .src_rfn_rd_slot  (sif.rd_slot),
    .src_rfn_rd_addr  (sif.rd_addr),
    .src_rfn_rd_data  (sif.rd_data),
    .src_rfn_rel_valid(sif.rel_valid),
    .src_rfn_rel_slot (sif.rel_slot)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_src_ut_sch sch;
    fv_src_ut_mem mem;
    fv_src_ut_rfn rfn;
    real          cpm;
    int           ph1_mbs;
    fv_ut_report::set_name(NAME);
    sch               = new(sif);
    mem               = new(sif, sch);
    rfn               = new(sif, sch);
    // Phase 1: random timing everywhere
    sch.gap_pct       = 30;
    mem.ar_gap_pct    = 40;
    mem.r_gap_pct     = 30;
    mem.lat_min       = 1;
    mem.lat_max       = 40;
    rfn.ready_pct     = 60;
    rfn.rd_gap_pct    = 30;
    rfn.rel_delay_max = 12;
    sch.add_frames(RAND_FRAMES, MAX_WMB, MAX_HMB);
    // The drivers start at time 0, so that every valid is low before and during the reset; a
    // real falling edge at the start lets the asynchronous reset act on the random state
    fork
      sch.run();
      mem.run();
      rfn.run();
    join_none
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // Reset in the middle of traffic, asserted between clock edges, then more random frames
    while (rfn.checked_mbs < RESET_AT) @(posedge clk);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!(sch.idle() && mem.idle() && rfn.idle()));
    ph1_mbs           = rfn.checked_mbs;
    // Phase 2: the memory answers without gaps, the consumers never wait
    sch.gap_pct       = 0;
    mem.ar_gap_pct    = 0;
    mem.r_gap_pct     = 0;
    mem.lat_min       = 10;
    mem.lat_max       = 10;
    rfn.ready_pct     = 100;
    rfn.rd_gap_pct    = 0;
    rfn.rel_delay_max = 0;
    rfn.measure       = 1'b1;
    sch.add_frames(FAST_FRAMES, MAX_WMB, MAX_HMB);
    do @(posedge clk); while (!(sch.idle() && mem.idle() && rfn.idle()));
    repeat (20) @(posedge clk);
    if (sch.req_q.size() != 0) fv_ut_report::error("expected read requests never issued");
    if (sch.flushed + rfn.flushed == 0) fv_ut_report::error("the reset found no MB in flight");
    if (rfn.released != rfn.checked_mbs - rfn.flushed ||
        rfn.checked_words < FV_SRCW_N * rfn.released) begin
      fv_ut_report::error(
        $sformatf("%0d slot words checked for %0d MBs released", rfn.checked_words, rfn.released));
    end
    if (rfn.checked_mbs != sch.mbs_accepted - sch.flushed) begin
      fv_ut_report::error($sformatf(
                          "%0d MBs accepted, %0d discarded by the reset, %0d checked",
                          sch.mbs_accepted,
                          sch.flushed,
                          rfn.checked_mbs
                          ));
    end
    if (!sch.nv12_seen[0] || !sch.nv12_seen[1]) fv_ut_report::error("NV12 or I420 never ran");
    if (mem.split_reqs < 4) begin
      fv_ut_report::error($sformatf("only %0d rows crossed a 4 KB boundary", mem.split_reqs));
    end
    if (rfn.meas_n < 2) fv_ut_report::fail("no throughput measurement");
    cpm = real'(rfn.meas_last - rfn.meas_first) / real'(rfn.meas_n - 1);
    $display("%s: throughput %0.1f cycles per MB over %0d MBs without memory gaps (budget %0d)",
             NAME, cpm, rfn.meas_n, STAGE_BUDGET);
    if (cpm > STAGE_BUDGET) begin
      fv_ut_report::error(
        $sformatf("%0.1f cycles per MB exceed the %0d-cycle stage budget", cpm, STAGE_BUDGET));
    end
    fv_ut_report::finish($sformatf(
                         {
                           "%s: %0d frames, %0d MBs (%0d random-timing), %0d slot words, ",
                           "%0d requests (%0d split at 4 KB), %0d beats, %0d r_ready bubbles, ",
                           "%0d DROP and %0d error bursts, %0d MBs discarded by the reset"
                         },
                         NAME,
                         sch.frames_started,
                         rfn.checked_mbs,
                         ph1_mbs,
                         rfn.checked_words,
                         mem.requests,
                         mem.split_reqs,
                         mem.beats,
                         mem.bubbles,
                         mem.drop_bursts,
                         mem.err_bursts,
                         sch.flushed + rfn.flushed
                         ));
  end
endmodule
