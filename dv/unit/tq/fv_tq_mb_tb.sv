// fv_tq_mb_tb: unit test of fv_tq_mb, the reconstruction stage (multi-camera configuration).
// Random frames of I, P and B MBs of every kind (Intra4x4, Intra16x16 with its DC path, P_Skip,
// P and B inter of every partition type, B_Skip, B_Direct_16x16), every QP 0..51 and
// chroma_qp_index_offset -12..12, through the md and mc handoffs; levels, total_coeff, cbp,
// final kind (carrier conversion, I_PCM fallback), reconstruction, neighbor write-back and
// headers against the reference model over DPI-C; random back-pressure on the vlc, dbf and
// nbr interfaces and random release times; one reset in the middle of traffic; cycle watchdog.
// Then a throughput phase without input gaps or output back-pressure: cycles per MB between
// successive tq_vlc header transfers, against the 200-cycle stage budget of
// doc/architecture.rst (doc/tq.rst states 109 cycles per MB for this case).
module fv_tq_mb_tb;
  import fv_ut_pkg::*;
  import fv_tq_ut_pkg::*;
  import fv_tq_mb_defs_pkg::*;

  localparam int WATCHDOG = 600000;  // cycles
  localparam int MBS = 700;
  localparam int PERF_MBS = 300;  // MBs of the throughput phase
  localparam int PERF_SKIP = 40;  // of which the first are not measured (pipeline fill)
  localparam int STAGE_BUDGET = 200;  // cycles per MB, doc/architecture.rst

  logic           clk;
  logic           rst_n;
  fv_tq_mb_gen    gen;
  fv_tq_mb_sb     sb;
  fv_tq_mb_md_drv md;
  fv_tq_mb_mc_drv mc;
  fv_tq_mb_nbr    nbr;
  fv_tq_mb_sink   vlc;
  fv_tq_mb_sink   dbf;
  longint         cyc = 0;
  longint         vlc_cyc [$];  // cycle of every tq_vlc header transfer

  fv_tq_mb_if tif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_tq_mb u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_tq_wr_en     (tif.md_wr_en),
    .md_tq_wr_half   (tif.md_wr_half),
    .md_tq_wr_addr   (tif.md_wr_addr),
    .md_tq_wr_data   (tif.md_wr_data),
    .md_tq_hdr_valid (tif.md_hdr_valid),
    .md_tq_hdr_ready (tif.md_hdr_ready),
    .md_tq_hdr_data  (tif.md_hdr_data),
    .md_tq_rel       (tif.md_rel),
    .mc_tq_wr_en     (tif.mc_wr_en),
    .mc_tq_wr_half   (tif.mc_wr_half),
    .mc_tq_wr_addr   (tif.mc_wr_addr),
    .mc_tq_wr_data   (tif.mc_wr_data),
    .mc_tq_hdr_valid (tif.mc_hdr_valid),
    .mc_tq_hdr_ready (tif.mc_hdr_ready),
    .mc_tq_hdr_data  (tif.mc_hdr_data),
    .mc_tq_rel       (tif.mc_rel),
    .sch_ftab        (tif.ftab),
    .sch_ftab_vld    (tif.ftab_vld),
    .nbr_sb_cf_nxt   (tif.cf_nxt),
    .tq_nbr_nq_valid (tif.nq_valid),
    .tq_nbr_nq_ready (tif.nq_ready),
    .tq_nbr_nq_data  (tif.nq_data),
    .tq_nbr_nr_valid (tif.nr_valid),
    .tq_nbr_nr_ready (tif.nr_ready),
    .tq_nbr_nr_data  (tif.nr_data),
    .tq_nbr_wc_valid (tif.wc_valid),
    .tq_nbr_wc_ready (tif.wc_ready),
    .tq_nbr_wc_data  (tif.wc_data),
    .tq_vlc_wr_en    (tif.vlc_wr_en),
    .tq_vlc_wr_half  (tif.vlc_wr_half),
    .tq_vlc_wr_addr  (tif.vlc_wr_addr),
    .tq_vlc_wr_data  (tif.vlc_wr_data),
    .tq_vlc_hdr_valid(tif.vlc_hdr_valid),
    .tq_vlc_hdr_ready(tif.vlc_hdr_ready),
    .tq_vlc_hdr_data (tif.vlc_hdr_data),
    .tq_vlc_rel      (tif.vlc_rel),
    .tq_dbf_wr_en    (tif.dbf_wr_en),
    .tq_dbf_wr_half  (tif.dbf_wr_half),
    .tq_dbf_wr_addr  (tif.dbf_wr_addr),
    .tq_dbf_wr_data  (tif.dbf_wr_data),
    .tq_dbf_hdr_valid(tif.dbf_hdr_valid),
    .tq_dbf_hdr_ready(tif.dbf_hdr_ready),
    .tq_dbf_hdr_data (tif.dbf_hdr_data),
    .tq_dbf_rel      (tif.dbf_rel)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf("watchdog expired: %0d MBs handed over, %0d out", md.sent, sb.n_vlc
                       ));
  end

  // Cycle counter; cycles of the tq_vlc header transfers for the throughput figure
  always @(posedge clk) begin
    cyc++;
    if (rst_n === 1'b1 && tif.vlc_hdr_valid === 1'b1 && tif.vlc_hdr_ready === 1'b1) begin
      vlc_cyc.push_back(cyc);
    end
  end

  // Scoreboard and generator state are dropped with the reset (tq loses the MBs in flight)
  always @(negedge rst_n) begin
    if (sb != null) sb.flush();
    if (gen != null) gen.reset();
  end

  initial begin
    int    qps;
    string fmt;
    int    k0;
    int    k1;
    real   cpm;
    fv_ut_report::set_name("fv_tq_mb");
    gen          = new();
    sb           = new();
    md           = new(tif, gen, sb, MBS);
    mc           = new(tif, md);
    nbr          = new(tif, sb);
    vlc          = new(tif, sb, 1'b1);
    dbf          = new(tif, sb, 1'b0);
    tif.ftab     = '0;
    tif.ftab_vld = '0;
    // A real falling edge at the start, so the asynchronous reset acts on the random state
    rst_n        = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      md.run();
      mc.run();
      nbr.run();
      vlc.run();
      dbf.run();
    join_none
    // Reset in the middle of traffic, asserted between clock edges
    while (md.sent < MBS / 3) @(posedge clk);
    repeat ($urandom_range(0, 150)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (md.sent < MBS) @(posedge clk);
    for (int i = 0; i < 20000 && !sb.empty(); i++) @(posedge clk);
    if (!sb.empty()) fv_ut_report::fail("MBs still in flight after the drain");
    qps = 0;
    foreach (sb.qp_seen[q]) qps += sb.qp_seen[q];
    if (sb.n_vlc < MBS / 2 || sb.n_pcm == 0 || sb.n_carrier == 0 || qps != 52) begin
      fv_ut_report::fail($sformatf(
                         "too little checked: %0d MBs, %0d I_PCM, %0d carriers, %0d QPs",
                         sb.n_vlc,
                         sb.n_pcm,
                         sb.n_carrier,
                         qps
                         ));
    end
    // Throughput phase: no input gaps, no output back-pressure, wide frames
    gen.perf   = 1;
    md.gap_pct = 0;
    mc.gap_pct = 0;
    vlc.fast   = 1;
    dbf.fast   = 1;
    nbr.fast   = 1;
    k0         = vlc_cyc.size() + PERF_SKIP;
    md.to_send += PERF_MBS;
    while (md.sent < md.to_send) @(posedge clk);
    for (int i = 0; i < 20000 && !sb.empty(); i++) @(posedge clk);
    if (!sb.empty()) fv_ut_report::fail("MBs of the throughput phase still in flight");
    k1 = vlc_cyc.size() - 1;
    if (k1 - k0 < PERF_MBS / 2) fv_ut_report::fail($sformatf("only %0d MBs timed", k1 - k0));
    cpm = real'(vlc_cyc[k1] - vlc_cyc[k0]) / real'(k1 - k0);
    $display("fv_tq_mb: throughput %0d MBs in %0d cycles: %.1f cycles per MB (stage budget %0d)",
             k1 - k0, vlc_cyc[k1] - vlc_cyc[k0], cpm, STAGE_BUDGET);
    if (cpm > real'(STAGE_BUDGET)) begin
      fv_ut_report::error(
        $sformatf("%.1f cycles per MB, over the %0d-cycle stage budget", cpm, STAGE_BUDGET));
    end
    fmt = {
      "fv_tq_mb: %0d MBs checked (%0d I_PCM, %0d carriers, %0d QPs; kinds I4 %0d ",
      "I16 %0d P_Skip %0d P %0d B_Skip %0d B_Direct %0d B %0d), %0d dropped by the reset; ",
      "I_PCM bound within 200 bits of the threshold: %0d kept, %0d I_PCM"
    };
    fv_ut_report::finish($sformatf(
                         fmt,
                         sb.n_vlc,
                         sb.n_pcm,
                         sb.n_carrier,
                         qps,
                         sb.n_kind[0],
                         sb.n_kind[1],
                         sb.n_kind[3],
                         sb.n_kind[4],
                         sb.n_kind[5],
                         sb.n_kind[6],
                         sb.n_kind[7],
                         sb.flushed,
                         sb.n_near_under,
                         sb.n_near_over
                         ));
  end
endmodule
