// fv_mem_regul: per-channel token-bucket regulators of the memory port (core domain).
// Function: one fv_mem_bucket per channel (doc/mem.rst, regulators). The read and write
//   arbiters register the channel and length of each issued AXI request (chg_*); this module
//   turns them into the bytes charged to each channel ((LEN + 1) x beat bytes) and collects
//   the buckets' gates into reg_ok_rd and reg_ok_wr. A phase register alternates the two
//   directions of every regulated channel (reads while it is 1, writes while it is 0), so the
//   two arbiters never issue for the same regulated channel in one cycle. CH_REG_RATE = 0
//   disables a channel's regulator.
// Latency: the gates reflect a charge two cycles after the issue edge (fv_mem_bucket); a
//   regulated channel issues at most once per three cycles. Handshakes: none.
module fv_mem_regul #(
  parameter integer NUM_CH  = 8,   // channels
  parameter integer CH_W    = 3,   // channel index
  parameter integer LEN_W   = 5,   // burst length minus one
  parameter integer BEAT_LG = 4,   // log2 of the bytes per beat
  parameter integer RATE_W  = 16,  // rate register, 1/256 byte per cycle
  parameter integer DEPTH_W = 24   // depth register, bytes
) (
  // Clock and reset
  input  wire                      clk,               // core clock
  input  wire                      rst_n,             // core reset, active low, asynchronous
  // Registers (sch outputs)
  input  wire [ NUM_CH*RATE_W-1:0] sch_reg_rate,      // CH_REG_RATE per channel
  input  wire [NUM_CH*DEPTH_W-1:0] sch_reg_depth,     // CH_REG_DEPTH per channel
  input  wire [        NUM_CH-1:0] sch_reg_depth_wr,  // event: CH_REG_DEPTH written
  // Charges from the read and write arbiters (registered there)
  input  wire                      rd_chg_valid,      // a read was issued
  input  wire [          CH_W-1:0] rd_chg_ch,
  input  wire [         LEN_W-1:0] rd_chg_len,
  input  wire                      wr_chg_valid,      // a write was issued
  input  wire [          CH_W-1:0] wr_chg_ch,
  input  wire [         LEN_W-1:0] wr_chg_len,
  // Gates
  output wire [        NUM_CH-1:0] reg_ok_rd,         // channel may issue a read
  output wire [        NUM_CH-1:0] reg_ok_wr          // channel may issue a write
);

  localparam integer BYTES_W = LEN_W + 1 + BEAT_LG + 1;  // one or two bursts, bytes
  localparam integer BEAT_B = 1 << BEAT_LG;  // bytes per beat
  localparam integer BURST_B = (1 << LEN_W) * BEAT_B;  // bytes of the largest burst

  // Direction turn: reads in cycles with phase 1, writes in the others.
  reg reg_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_phase_q <= 1'b0;
    end else begin
      reg_phase_q <= !reg_phase_q;
    end
  end

  // Charge in bytes of one registered request: (LEN + 1) << BEAT_LG.
  wire [BYTES_W-1:0] rd_bytes;
  wire [BYTES_W-1:0] wr_bytes;

  assign rd_bytes = {
    {(BYTES_W - LEN_W - 1 - BEAT_LG) {1'b0}}, ({1'b0, rd_chg_len} + 1'b1), {BEAT_LG{1'b0}}
  };
  assign wr_bytes = {
    {(BYTES_W - LEN_W - 1 - BEAT_LG) {1'b0}}, ({1'b0, wr_chg_len} + 1'b1), {BEAT_LG{1'b0}}
  };

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      wire               rd_hit;  // the registered read charge is this channel's
      wire               wr_hit;  // the registered write charge is this channel's
      wire [BYTES_W-1:0] chg_bytes;  // bytes charged to the channel this cycle

      assign rd_hit = rd_chg_valid && (rd_chg_ch == c[CH_W-1:0]);
      assign wr_hit = wr_chg_valid && (wr_chg_ch == c[CH_W-1:0]);
      assign chg_bytes = (rd_hit ? rd_bytes : {BYTES_W{1'b0}}) +
                         (wr_hit ? wr_bytes : {BYTES_W{1'b0}});

      fv_mem_bucket #(
        .BYTES_W(BYTES_W),
        .RATE_W (RATE_W),
        .DEPTH_W(DEPTH_W),
        .BURST_B(BURST_B),
        .BEAT_B (BEAT_B)
      ) u_bucket (
        .clk      (clk),
        .rst_n    (rst_n),
        .rate     (sch_reg_rate[c*RATE_W+:RATE_W]),
        .depth    (sch_reg_depth[c*DEPTH_W+:DEPTH_W]),
        .refill   (sch_reg_depth_wr[c]),
        .phase    (reg_phase_q),
        .chg_hit  (rd_hit || wr_hit),
        .chg_bytes(chg_bytes),
        .ok_rd    (reg_ok_rd[c]),
        .ok_wr    (reg_ok_wr[c])
      );
    end
  endgenerate

endmodule
