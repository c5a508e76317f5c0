// fv_dbf_tb: unit test of fv_dbf, the deblocking filter, in the multi-camera configuration
// (wavefront group order, 128-bit memory port) or, with FV_CFG_SENSOR defined, the sensor-node
// configuration (rows of a group in turn, 64-bit memory port). Frames of 1 to 6 MBs by 1 to 8
// rows, I, P and B, in the configuration's group order, with every MB kind
// (I_PCM included), motion of one or both lists per quadrant with equal, near and far MVs,
// random non-zero flags, QPs over the whole range, all three disable_deblocking_filter_idc
// modes, alpha and beta offsets, chroma_qp_index_offset, slices of one row, one group or the
// frame, and runs split at group boundaries whose frames interleave with another frame (the
// resumed run restores the saved state when idc is 0). Tiles against the reference model's
// deblocked frame over DPI-C, save records against the model's frame cut after the run's last
// row; every boundary strength 0..4 at least 100 times in the stimulus (the model's count);
// B frames whose two lists are one picture (frame-parameter field SAMEREF; the model is given
// one picture for both lists), with at least 40 motion-decided segments each of an L0-only
// block beside an L1-only block at bS 0 and at bS 1, and of two bi-predicted blocks whose MVs
// are near only when paired across the lists (bS 0 by the rule for two MVs of one picture),
// and of other bi-predicted pairs at bS 1;
// random back-pressure and response latency on RECW and DBSV; one reset in the middle of
// traffic; cycle watchdog. Then a throughput phase (no gaps, no back-pressure, one-cycle
// responses, 8 x 8 frames): cycles per MB between header transfers, against the 200-cycle
// stage budget of doc/architecture.rst.
// +fv_phases=late_b replaces both phases with withheld write responses (fv_dbf_mem, late mode):
// requests and beats taken at once, RECW and DBSV responses withheld over stretches of
// thousands of cycles, then released in order; frames up to 16 MBs wide, mostly idc 0 with
// their runs split and interleaved, so that preempted runs save and resumed runs restore while
// responses are withheld. Besides the checks above (tiles, save records, restore reads, every
// done event after the responses of all its tag's writes, counted per tag from the requests
// seen) it checks that no client has more than 16 writes without a response, that every run
// registered has exactly one done event, and that the withheld stretches reached 16 writes
// without a response on RECW and on DBSV, with writes of two tags among them (the peaks are
// printed).
module fv_dbf_tb;
  import fv_ut_pkg::*;
  import fv_dbf_defs_pkg::*;
  import fv_dbf_ut_pkg::*;

  localparam int WATCHDOG = 2000000;  // cycles
  localparam int MBS = 3000;
  localparam int PERF_MBS = 256;  // MBs of the throughput phase (four 8 x 8 frames)
  localparam int PERF_SKIP = 8;  // of which the first are not timed (pipeline fill)
  localparam int STAGE_BUDGET = 200;  // cycles per MB, doc/architecture.rst
  localparam int LATE_MBS = 1500;  // MBs of the withheld-response mode
  localparam int LATE_WATCHDOG = 6000000;  // cycles

  logic      clk;
  logic      rst_n;
  fv_dbf_gen gen;
  fv_dbf_sb  sb;
  fv_dbf_src src;
  fv_dbf_mem mem;

  fv_dbf_if vif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_dbf #(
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
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT),
    .FME_EN          (CFG_FME_EN)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .tq_dbf_wr_en      (vif.wr_en),
    .tq_dbf_wr_half    (vif.wr_half),
    .tq_dbf_wr_addr    (vif.wr_addr),
    .tq_dbf_wr_data    (vif.wr_data),
    .tq_dbf_hdr_valid  (vif.hdr_valid),
    .tq_dbf_hdr_ready  (vif.hdr_ready),
    .tq_dbf_hdr_data   (vif.hdr_data),
    .tq_dbf_rel        (vif.rel),
    .sch_ftab          (vif.ftab),
    .sch_ftab_vld      (vif.ftab_vld),
    .recw_mem_aw_valid (vif.recw_aw_valid),
    .recw_mem_aw_ready (vif.recw_aw_ready),
    .recw_mem_aw_data  (vif.recw_aw_data),
    .recw_mem_w_valid  (vif.recw_w_valid),
    .recw_mem_w_ready  (vif.recw_w_ready),
    .recw_mem_w_data   (vif.recw_w_data),
    .recw_mem_w_strb   (vif.recw_w_strb),
    .recw_mem_w_last   (vif.recw_w_last),
    .mem_recw_b_valid  (vif.recw_b_valid),
    .mem_recw_b_resp   (vif.recw_b_resp),
    .dbsv_mem_ar_valid (vif.dbsv_ar_valid),
    .dbsv_mem_ar_ready (vif.dbsv_ar_ready),
    .dbsv_mem_ar_data  (vif.dbsv_ar_data),
    .mem_dbsv_r_valid  (vif.dbsv_r_valid),
    .mem_dbsv_r_ready  (vif.dbsv_r_ready),
    .mem_dbsv_r_data   (vif.dbsv_r_data),
    .mem_dbsv_r_last   (vif.dbsv_r_last),
    .mem_dbsv_r_resp   (vif.dbsv_r_resp),
    .dbsv_mem_aw_valid (vif.dbsv_aw_valid),
    .dbsv_mem_aw_ready (vif.dbsv_aw_ready),
    .dbsv_mem_aw_data  (vif.dbsv_aw_data),
    .dbsv_mem_w_valid  (vif.dbsv_w_valid),
    .dbsv_mem_w_ready  (vif.dbsv_w_ready),
    .dbsv_mem_w_data   (vif.dbsv_w_data),
    .dbsv_mem_w_strb   (vif.dbsv_w_strb),
    .dbsv_mem_w_last   (vif.dbsv_w_last),
    .mem_dbsv_b_valid  (vif.dbsv_b_valid),
    .mem_dbsv_b_resp   (vif.dbsv_b_resp),
    .dbf_sch_done_valid(vif.done_valid),
    .dbf_sch_done_tag  (vif.done_tag)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Test mode (set at time 0 by the test below): the random and throughput phases, or
  // withheld write responses
  string phases = "";
  bit    late;

  // Cycle watchdog
  initial begin
    #1ps;
    repeat (late ? LATE_WATCHDOG : WATCHDOG) @(posedge clk);
    fv_ut_report::fail(
      $sformatf("watchdog expired: %0d MBs handed over, %0d runs done", src.sent, sb.n_runs));
  end

  // The runs in flight are dropped with the reset
  always @(negedge rst_n) begin
    if (sb != null) sb.flush();
    if (gen != null) gen.flush();
  end

  initial begin
    int     k0;
    int     k1;
    real    cpm;
    longint dmax;
    int     bs_n  [5];
    int     same_n[3] [2];
    void'($value$plusargs("fv_phases=%s", phases));
    late = phases == "late_b";
    fv_ut_report::set_name("fv_dbf");
    $display("fv_dbf: configuration with a %0d-bit memory port, group skew %0d, rows in turn %0d",
             CFG_AXI_DATA_W, CFG_GROUP_SKEW, CFG_ROWS_IN_TURN);
    if (phases != "" && !late) fv_ut_report::fail($sformatf("unknown +fv_phases=%s", phases));
    gen      = new();
    sb       = new();
    src      = new(vif, gen, sb, late ? LATE_MBS : MBS);
    mem      = new(vif, sb);
    gen.late = late;
    mem.late = late;
    vif.ftab = '0;
    // A real falling edge at the start, so the asynchronous reset acts on the random state
    rst_n    = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      src.run_src();
      mem.run();
    join_none
    if (late) late_b();  // ends the test
    // Reset in the middle of traffic, asserted between clock edges
    while (src.sent < MBS / 3) @(posedge clk);
    repeat ($urandom_range(0, 150)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (src.sent < MBS || gen.sched.size() != 0) @(posedge clk);
    for (int i = 0; i < 100000 && !sb.idle(); i++) @(posedge clk);
    if (!sb.idle()) fv_ut_report::fail("runs still in flight after the drain");
    // Every boundary strength in the stimulus (luma edge segments of the frames generated)
    for (int v = 0; v <= 4; v++) bs_n[v] = dbfut_bs_count(v);
    $display("fv_dbf: luma edge segments by bS 0..4: %0d %0d %0d %0d %0d", bs_n[0], bs_n[1],
             bs_n[2], bs_n[3], bs_n[4]);
    for (int v = 0; v <= 4; v++) begin
      if (bs_n[v] < 100)
        fv_ut_report::fail($sformatf("only %0d edge segments with bS %0d", bs_n[v], v));
    end
    // Segments with one picture in both lists, decided by motion
    for (int k = 0; k < 3; k++) for (int v = 0; v < 2; v++) same_n[k][v] = dbfut_same_count(k, v);
    $display($sformatf({"fv_dbf: one picture in both lists, segments by bS 0 / 1: L0-only ",
                        "beside L1-only %0d / %0d, bi-predicted near only across the lists ",
                        "%0d / %0d, other bi-predicted %0d / %0d"}, same_n[0][0], same_n[0][1],
                         same_n[1][0], same_n[1][1], same_n[2][0], same_n[2][1]));
    if (same_n[0][0] < 40 || same_n[0][1] < 40 || same_n[1][0] < 40 || same_n[2][1] < 40)
      fv_ut_report::fail("too few segments with one picture in both lists");
    // Enough frames of every idc, filtering that changes at least 5 % of the bytes, saves and
    // restores
    if (sb.n_frames < 20 || sb.n_changed < sb.n_bytes / 20 || sb.n_saves == 0 ||
        src.early_restores == 0 ||
        sb.n_restores == 0 || sb.n_didc[0] == 0 || sb.n_didc[1] == 0 || sb.n_didc[2] == 0) begin
      fv_ut_report::fail($sformatf(
                         {
                           "too little checked: %0d frames (idc 0/1/2: %0d %0d %0d), ",
                           "%0d of %0d bytes filtered, %0d saves, %0d restore reads"
                         },
                         sb.n_frames,
                         sb.n_didc[0],
                         sb.n_didc[1],
                         sb.n_didc[2],
                         sb.n_changed,
                         sb.n_bytes,
                         sb.n_saves,
                         sb.n_restores
                         ));
    end
    $display($sformatf({"fv_dbf: %0d frames (idc 0/1/2: %0d %0d %0d), %0d runs, %0d MBs, ",
                        "%0d tile bytes checked (%0d changed by the filter); %0d saves checked, ",
                        "%0d restore reads (%0d resumed runs begun before the save was done); ",
                        "kinds I4 %0d I16 %0d I_PCM %0d P_Skip %0d P %0d B_Skip %0d ",
                        "B_Direct %0d B %0d; %0d runs dropped by the reset"}, sb.n_frames,
                         sb.n_didc[0], sb.n_didc[1], sb.n_didc[2], sb.n_runs, sb.n_mbs, sb.n_bytes,
                         sb.n_changed, sb.n_saves, sb.n_restores, src.early_restores, sb.n_kind[0],
                         sb.n_kind[1], sb.n_kind[2], sb.n_kind[3], sb.n_kind[4], sb.n_kind[5],
                         sb.n_kind[6], sb.n_kind[7], sb.flushed));
    // Throughput phase
    gen.perf = 1;
    src.fast = 1;
    mem.fast = 1;
    k0       = src.hdr_cyc.size() + PERF_SKIP;
    src.to_send += PERF_MBS;
    while (src.sent < src.to_send || gen.sched.size() != 0) @(posedge clk);
    for (int i = 0; i < 100000 && !sb.idle(); i++) @(posedge clk);
    if (!sb.idle()) fv_ut_report::fail("runs of the throughput phase still in flight");
    k1 = src.hdr_cyc.size() - 1;
    if (k1 - k0 < PERF_MBS / 2) fv_ut_report::fail($sformatf("only %0d MBs timed", k1 - k0));
    cpm  = real'(src.hdr_cyc[k1] - src.hdr_cyc[k0]) / real'(k1 - k0);
    dmax = 0;
    for (int k = k0 + 1; k <= k1; k++) begin
      if (src.hdr_cyc[k] - src.hdr_cyc[k-1] > dmax) dmax = src.hdr_cyc[k] - src.hdr_cyc[k-1];
    end
    $display($sformatf({"fv_dbf: throughput %0d MBs in %0d cycles: %.1f cycles per MB ",
                        "(stage budget %0d), longest interval %0d"}, k1 - k0,
                         src.hdr_cyc[k1] - src.hdr_cyc[k0], cpm, STAGE_BUDGET, dmax));
    if (cpm > real'(STAGE_BUDGET)) begin
      fv_ut_report::error(
        $sformatf("%.1f cycles per MB, over the %0d-cycle stage budget", cpm, STAGE_BUDGET));
    end
    fv_ut_report::finish($sformatf(
                         "fv_dbf: %0d frames and %0d runs checked in all", sb.n_frames, sb.n_runs));
  end

  // Withheld write responses: LATE_MBS MBs, then the responses at the usual latency for the
  // drain; checks and figures of the mode
  task automatic late_b();
    longint cyc = 0;
    while (src.sent < LATE_MBS || gen.sched.size() != 0) begin
      @(posedge clk);
      cyc++;
    end
    mem.late = 0;
    for (int i = 0; i < 100000 && !sb.idle(); i++) @(posedge clk);
    if (!sb.idle()) fv_ut_report::fail("runs still in flight after the drain");
    $display("fv_dbf: %0d MBs handed over in %0d cycles with withheld responses", src.sent, cyc);
    $display($sformatf({"fv_dbf: withheld responses: %0d / %0d stretches (RECW / DBSV), ",
                        "%0d / %0d responses released at their ends; writes without a response ",
                        "at most %0d / %0d (tag FIFO %0d), of at most %0d / %0d tags at once"},
                         mem.holds[0], mem.holds[1], mem.released[0], mem.released[1],
                         mem.peak_out[0], mem.peak_out[1], fv_dbf_mem::TAG_FIFO_DEPTH,
                         mem.peak_tags[0], mem.peak_tags[1]));
    $display($sformatf({"fv_dbf: %0d frames (idc 0/1/2: %0d %0d %0d), %0d runs registered, ",
                        "%0d done events, %0d MBs, %0d tile bytes checked; %0d saves checked, ",
                        "%0d restore reads (%0d resumed runs begun before the save was done, ",
                        "%0d restores behind a withheld DBSV stretch)"}, sb.n_frames, sb.n_didc[0],
                         sb.n_didc[1], sb.n_didc[2], sb.n_started, sb.n_runs, sb.n_mbs, sb.n_bytes,
                         sb.n_saves, sb.n_restores, src.early_restores, mem.late_restores));
    if (sb.n_runs != sb.n_started) begin
      fv_ut_report::fail($sformatf("%0d done events for %0d runs", sb.n_runs, sb.n_started));
    end
    for (int p = 0; p < 2; p++) begin
      if (mem.peak_out[p] < fv_dbf_mem::TAG_FIFO_DEPTH || mem.peak_tags[p] < 2) begin
        fv_ut_report::fail($sformatf(
                           "the withheld %s responses reached %0d writes of %0d tags, not %0d of 2",
                           p == 0 ? "RECW" : "DBSV",
                           mem.peak_out[p],
                           mem.peak_tags[p],
                           fv_dbf_mem::TAG_FIFO_DEPTH
                           ));
      end
    end
    if (sb.n_frames < 10 || sb.n_saves == 0 || sb.n_restores == 0 || sb.n_didc[0] == 0 ||
        mem.late_restores == 0) begin
      fv_ut_report::fail($sformatf(
                         {
                           "too little checked: %0d frames (%0d of idc 0), %0d saves, ",
                           "%0d restore reads (%0d restores behind a withheld DBSV stretch)"
                         },
                         sb.n_frames,
                         sb.n_didc[0],
                         sb.n_saves,
                         sb.n_restores,
                         mem.late_restores
                         ));
    end
    fv_ut_report::finish(
      $sformatf(
      "fv_dbf: %0d frames and %0d runs checked with withheld responses", sb.n_frames, sb.n_runs));
  endtask
endmodule
