// fv_vlc_tb: unit test of fv_vlc, the CAVLC coder (multi-camera configuration). MBs of the
// reconstruction-stage generator (I, P and B frames of 1 to 6 MBs by 1 to 8 rows in wavefront
// order, every MB kind and partition, carriers, I_PCM, all QPs) with the model's levels and
// random neighbor counts, through the tq-to-vlc handoff; coded sizes, row records, slot
// headers, I_PCM point tables and row bodies against the reference model's macroblock_layer
// bits over DPI-C; random back-pressure on the staging writes and the row records, random
// write-response latency; one reset in the middle of traffic; cycle watchdog. Then a
// throughput phase (no input gaps, no back-pressure, one-cycle write responses, frames of
// 8 x 8 MBs): cycles per MB between releases of the handoff, against the 200-cycle stage
// budget of doc/architecture.rst (the average; a single MB may take longer).
module fv_vlc_tb;
  import fv_ut_pkg::*;
  import fv_tq_mb_defs_pkg::*;
  import fv_tq_ut_pkg::*;
  import fv_vlc_ut_pkg::*;

  localparam int WATCHDOG = 1000000;  // cycles
  localparam int MBS = 1200;
  localparam int PERF_MBS = 600;  // MBs of the throughput phase
  localparam int PERF_SKIP = 40;  // of which the first are not measured (pipeline fill)
  localparam int STAGE_BUDGET = 200;  // cycles per MB, doc/architecture.rst

  logic        clk;
  logic        rst_n;
  fv_tq_mb_gen gen;
  fv_vlc_sb    sb;
  fv_vlc_src   src;
  fv_vlc_mem   mem;
  fv_vlc_mon   mon;
  longint      cyc = 0;
  longint      rel_cyc [$];  // cycle of every release of the handoff

  fv_vlc_if vif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_vlc u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .tq_vlc_wr_en     (vif.wr_en),
    .tq_vlc_wr_half   (vif.wr_half),
    .tq_vlc_wr_addr   (vif.wr_addr),
    .tq_vlc_wr_data   (vif.wr_data),
    .tq_vlc_hdr_valid (vif.hdr_valid),
    .tq_vlc_hdr_ready (vif.hdr_ready),
    .tq_vlc_hdr_data  (vif.hdr_data),
    .tq_vlc_rel       (vif.rel),
    .sch_ftab         (vif.ftab),
    .sch_ftab_vld     (vif.ftab_vld),
    .sch_reg_ch_en    ('1),             // held high: SEQ counts from reset
    .stgw_mem_aw_valid(vif.aw_valid),
    .stgw_mem_aw_ready(vif.aw_ready),
    .stgw_mem_aw_data (vif.aw_data),
    .stgw_mem_w_valid (vif.w_valid),
    .stgw_mem_w_ready (vif.w_ready),
    .stgw_mem_w_data  (vif.w_data),
    .stgw_mem_w_strb  (vif.w_strb),
    .stgw_mem_w_last  (vif.w_last),
    .mem_stgw_b_valid (vif.b_valid),
    .mem_stgw_b_resp  (vif.b_resp),
    .vlc_nal_row_valid(vif.row_valid),
    .vlc_nal_row_ready(vif.row_ready),
    .vlc_nal_row_data (vif.row_data),
    .vlc_rc_sz_valid  (vif.sz_valid),
    .vlc_rc_sz_data   (vif.sz_data),
    .vlc_sch_ovf_valid(vif.ovf_valid),
    .vlc_sch_ovf_tag  (vif.ovf_tag)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf(
                       "watchdog expired: %0d MBs handed over, %0d sizes", src.sent, sb.n_mb));
  end

  // Cycle counter; cycles of the releases for the throughput figure
  always @(posedge clk) begin
    cyc++;
    if (rst_n === 1'b1 && vif.rel === 1'b1) rel_cyc.push_back(cyc);
  end

  // Scoreboard and generator state are dropped with the reset (vlc loses the MBs in flight)
  always @(negedge rst_n) begin
    if (sb != null) sb.flush();
    if (gen != null) gen.reset();
  end

  initial begin
    int     k0;
    int     k1;
    int     mb0;
    longint bits0;
    real    cpm;
    longint dmax;
    string  fmt;
    fv_ut_report::set_name("fv_vlc");
    gen          = new();
    sb           = new();
    mem          = new(vif);
    src          = new(vif, gen, sb, MBS);
    mon          = new(vif, sb);
    mem.sb       = sb;
    sb.mem       = mem;
    vif.ftab     = '0;
    vif.ftab_vld = '0;
    // A real falling edge at the start, so the asynchronous reset acts on the random state
    rst_n        = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      src.run();
      mem.run();
      mon.run();
    join_none
    // Reset in the middle of traffic, asserted between clock edges
    while (src.sent < MBS / 3) @(posedge clk);
    repeat ($urandom_range(0, 150)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (src.sent < MBS) @(posedge clk);
    for (int i = 0; i < 40000 && !sb.empty(); i++) @(posedge clk);
    if (!sb.empty()) fv_ut_report::fail("MBs or rows still in flight after the drain");
    if (sb.n_mb < MBS / 2 || sb.n_pcm == 0 || sb.n_carr == 0 || sb.n_rows < MBS / 10) begin
      fv_ut_report::fail($sformatf(
                         "too little checked: %0d MBs, %0d I_PCM, %0d carriers, %0d rows",
                         sb.n_mb,
                         sb.n_pcm,
                         sb.n_carr,
                         sb.n_rows
                         ));
    end
    fmt = {
      "fv_vlc: %0d MBs and %0d rows checked (%0d I_PCM, %0d carriers; kinds I4 %0d I16 %0d ",
      "P_Skip %0d P %0d B_Skip %0d B_Direct %0d B %0d), %0d dropped by the reset"
    };
    $display($sformatf(fmt, sb.n_mb, sb.n_rows, sb.n_pcm, sb.n_carr, sb.n_kind[0], sb.n_kind[1],
                       sb.n_kind[3], sb.n_kind[4], sb.n_kind[5], sb.n_kind[6], sb.n_kind[7],
                       sb.flushed));
    // Throughput phase: no input gaps, no back-pressure, wide frames
    gen.perf = 1;
    src.fast = 1;
    mem.fast = 1;
    mon.fast = 1;
    k0       = rel_cyc.size() + PERF_SKIP;
    mb0      = sb.n_mb;
    bits0    = sb.n_bits;
    src.to_send += PERF_MBS;
    while (src.sent < src.to_send) @(posedge clk);
    for (int i = 0; i < 40000 && !sb.empty(); i++) @(posedge clk);
    if (!sb.empty()) fv_ut_report::fail("MBs of the throughput phase still in flight");
    k1 = rel_cyc.size() - 1;
    if (k1 - k0 < PERF_MBS / 2) fv_ut_report::fail($sformatf("only %0d MBs timed", k1 - k0));
    cpm  = real'(rel_cyc[k1] - rel_cyc[k0]) / real'(k1 - k0);
    dmax = 0;
    for (int k = k0 + 1; k <= k1; k++) begin
      if (rel_cyc[k] - rel_cyc[k-1] > dmax) dmax = rel_cyc[k] - rel_cyc[k-1];
    end
    $display("fv_vlc: longest interval between two releases %0d cycles", dmax);
    $display($sformatf({"fv_vlc: throughput %0d MBs in %0d cycles: %.1f cycles per MB ",
                        "(stage budget %0d), %.0f macroblock_layer bits per MB"}, k1 - k0,
                         rel_cyc[k1] - rel_cyc[k0], cpm, STAGE_BUDGET,
                         real'(sb.n_bits - bits0) / real'(sb.n_mb - mb0)));
    if (cpm > real'(STAGE_BUDGET)) begin
      fv_ut_report::error(
        $sformatf("%.1f cycles per MB, over the %0d-cycle stage budget", cpm, STAGE_BUDGET));
    end
    fv_ut_report::finish($sformatf("fv_vlc: %0d MBs and %0d rows checked in all", sb.n_mb, sb.n_rows
                         ));
  end
endmodule
