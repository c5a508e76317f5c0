// fv_fifo_sync_lane: one fv_fifo_sync configuration under test, with its source, sink,
// scoreboard and a transfer-counting level model. phase: 0 random traffic with backpressure,
// 1 full rate (no gaps, no stalls), 2 drain.
module fv_fifo_sync_lane #(
  parameter int    W       = 32,
  parameter int    DEPTH   = 4,
  parameter int    OUT_REG = 0,
  parameter string NAME    = "lane"
) (
  input  logic       clk,
  input  logic       rst_n,
  input  logic [1:0] phase,
  output int         delivered,
  output int         pending,
  output int         rate_cycles,
  output int         rate_fires
);
  import fv_ut_pkg::*;

  localparam int CAPACITY = DEPTH + OUT_REG;
  localparam int LEVEL_W = $clog2(CAPACITY + 1);

  fv_ut_stream_if #(W) in_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  fv_ut_stream_if #(W) out_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  logic [LEVEL_W-1:0] level;

  fv_fifo_sync #(
    .WIDTH  (W),
    .DEPTH  (DEPTH),
    .OUT_REG(OUT_REG),
    .LEVEL_W(LEVEL_W)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_if.valid),
    .in_ready (in_if.ready),
    .in_data  (in_if.data),
    .out_valid(out_if.valid),
    .out_ready(out_if.ready),
    .out_data (out_if.data),
    .level    (level)
  );

  fv_ut_scoreboard #(W) sb;
  fv_ut_source #(W)     src;
  fv_ut_sink #(W)       snk;
  int                   ref_level;

  initial begin
    sb  = new(NAME);
    src = new(in_if, sb);
    snk = new(out_if, sb);
    fork
      src.run();
      snk.run();
    join_none
  end

  // Traffic profile per phase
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

  // A reset empties the FIFO: the expected entries are dropped with it.
  always @(negedge rst_n) begin
    sb.flush();
  end

  // Level model from the transfers, and the full-rate claims derived from it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_level <= 0;
    end else begin
      if (int'(level) != ref_level) begin
        fv_ut_report::error($sformatf("%s: level %0d, model %0d", NAME, level, ref_level));
      end
      if (in_if.ready != (ref_level < CAPACITY)) begin
        fv_ut_report::error($sformatf("%s: in_ready %0b at level %0d", NAME, in_if.ready, ref_level
                            ));
      end
      if (out_if.valid != (ref_level != 0)) begin
        fv_ut_report::error($sformatf(
                            "%s: out_valid %0b at level %0d", NAME, out_if.valid, ref_level));
      end
      ref_level <= ref_level + int'(in_if.valid && in_if.ready)
                   - int'(out_if.valid && out_if.ready);
    end
  end

  // Throughput in the full-rate phase, after 10 cycles for the idle runs of the random phase
  int phase_cycles;

  always @(posedge clk) begin
    if (phase != 2'd1) begin
      phase_cycles <= 0;
    end else begin
      phase_cycles <= phase_cycles + 1;
      if (rst_n && (phase_cycles >= 10)) begin
        rate_cycles <= rate_cycles + 1;
        rate_fires  <= rate_fires + int'(out_if.valid && out_if.ready);
      end
    end
  end

  initial begin
    rate_cycles = 0;
    rate_fires  = 0;
  end

  assign delivered = snk.delivered;
  assign pending   = sb.size();
endmodule
