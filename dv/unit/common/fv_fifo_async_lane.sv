// fv_fifo_async_lane: one fv_fifo_async configuration between two clocks, with its source
// (write clock), sink (read clock), shared reference queue, and per-domain reset synchronizers
// fed by one raw reset. phase: 0 random traffic with backpressure, 1 full rate, 2 drain.
module fv_fifo_async_lane #(
  parameter int    W     = 32,
  parameter int    DEPTH = 8,
  parameter string NAME  = "lane"
) (
  input  logic       wr_clk,
  input  logic       rd_clk,
  input  logic       raw_rst_n,
  input  logic [1:0] phase,
  output int         delivered,
  output int         pending,
  output int         wr_rate_cycles,
  output int         wr_rate_fires,
  output int         rd_rate_cycles,
  output int         rd_rate_fires
);
  import fv_ut_pkg::*;

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  logic               wr_rst_n;
  logic               rd_rst_n;
  logic [LEVEL_W-1:0] wr_level;
  logic [LEVEL_W-1:0] rd_level;

  fv_rst_sync u_wr_rst (
    .clk      (wr_clk),
    .rst_in_n (raw_rst_n),
    .test_en  (1'b0),
    .rst_out_n(wr_rst_n)
  );
  fv_rst_sync u_rd_rst (
    .clk      (rd_clk),
    .rst_in_n (raw_rst_n),
    .test_en  (1'b0),
    .rst_out_n(rd_rst_n)
  );

  fv_ut_stream_if #(W) in_if (
    .clk  (wr_clk),
    .rst_n(wr_rst_n)
  );
  fv_ut_stream_if #(W) out_if (
    .clk  (rd_clk),
    .rst_n(rd_rst_n)
  );

  fv_fifo_async #(
    .WIDTH      (W),
    .DEPTH      (DEPTH),
    .SYNC_STAGES(2),
    .LEVEL_W    (LEVEL_W)
  ) u_dut (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(in_if.valid),
    .wr_ready(in_if.ready),
    .wr_data (in_if.data),
    .wr_level(wr_level),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(out_if.valid),
    .rd_ready(out_if.ready),
    .rd_data (out_if.data),
    .rd_level(rd_level)
  );

  fv_ut_scoreboard #(W) sb;
  fv_ut_source #(W)     src;
  fv_ut_sink #(W)       snk;

  initial begin
    sb  = new(NAME);
    src = new(in_if, sb);
    snk = new(out_if, sb);
    fork
      src.run();
      snk.run();
    join_none
  end

  always @(phase) begin
    case (phase)
      2'd0: begin
        src.enabled   = 1;
        src.gap_pct   = 30;
        snk.stall_pct = 40;
      end
      2'd1: begin
        src.enabled   = 1;
        src.gap_pct   = 0;
        snk.stall_pct = 0;
      end
      default: begin
        src.enabled   = 0;
        snk.stall_pct = 0;
      end
    endcase
  end

  // The raw reset clears both sides at once: the expected entries go with it.
  always @(negedge raw_rst_n) begin
    sb.flush();
  end

  // Levels against the reference queue: the write side may over-count, the read side
  // under-count, neither beyond DEPTH.
  always @(posedge wr_clk) begin
    if (wr_rst_n && rd_rst_n && (int'(wr_level) > DEPTH)) begin
      fv_ut_report::error($sformatf("%s: wr_level %0d", NAME, wr_level));
    end
  end

  // (the sink may already have removed the entry it takes at this edge: allow for it)
  always @(posedge rd_clk) begin
    if (wr_rst_n && rd_rst_n &&
        (int'(rd_level) > sb.size() + int'(out_if.valid && out_if.ready))) begin
      fv_ut_report::error($sformatf("%s: rd_level %0d with %0d held", NAME, rd_level, sb.size()));
    end
  end

  // Throughput in the full-rate phase, per domain (after the first 20 cycles of the phase)
  int wr_phase_cycles;
  int rd_phase_cycles;

  always @(posedge wr_clk) begin
    if (phase != 2'd1) begin
      wr_phase_cycles <= 0;
    end else begin
      wr_phase_cycles <= wr_phase_cycles + 1;
      if (wr_phase_cycles >= 20) begin
        wr_rate_cycles <= wr_rate_cycles + 1;
        wr_rate_fires  <= wr_rate_fires + int'(in_if.valid && in_if.ready);
      end
    end
  end

  always @(posedge rd_clk) begin
    if (phase != 2'd1) begin
      rd_phase_cycles <= 0;
    end else begin
      rd_phase_cycles <= rd_phase_cycles + 1;
      if (rd_phase_cycles >= 20) begin
        rd_rate_cycles <= rd_rate_cycles + 1;
        rd_rate_fires  <= rd_rate_fires + int'(out_if.valid && out_if.ready);
      end
    end
  end

  initial begin
    wr_rate_cycles = 0;
    wr_rate_fires  = 0;
    rd_rate_cycles = 0;
    rd_rate_fires  = 0;
  end

  assign delivered = snk.delivered;
  assign pending   = sb.size();
endmodule
