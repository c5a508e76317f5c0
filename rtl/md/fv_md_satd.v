// fv_md_satd: SATD of one inter candidate's luma prediction against the source
//   (doc/algorithms-coding.rst, Costs, SATD; doc/md.rst, F: candidates): SATD8 of each 8x8
//   quadrant (the sum of its four SATD4), and the partition sums of every partition type
//   (16x16: all four; 16x8: q0 + q1, q2 + q3; 8x16: q0 + q2, q1 + q3).
// Function: after the start, one quadrant a cycle (quadrant q in cycle 1 + q) goes into four
//   fv_md_satd4; the sum of the four is registered per quadrant; the partition sums are
//   registered in the cycle after the last quadrant. Source and prediction are held on the
//   inputs from the start through cycle 4.
// Latency: start transfer in cycle 0, md_sa_done_valid in cycle 10; the next start is accepted
//   in cycle 10.
// Handshakes: md_sa_start_valid/ready stream (ready from the state register); md_sa_done_* is
//   an event. Reset: rst_n resets state, counter and valids; data registers load with enables.
module fv_md_satd #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire              clk,                // clock
  input  wire              rst_n,              // reset, active low, asynchronous
  // Start
  input  wire              md_sa_start_valid,  // candidate offered
  output wire              md_sa_start_ready,  // unit free
  input  wire [  SB_W-1:0] md_sa_start_sb,     // sideband
  // Source and prediction luma, 16 rows of 16 samples (row j at [128 j +: 128])
  input  wire [16*128-1:0] md_sa_src,          // source
  input  wire [16*128-1:0] md_sa_pred,         // prediction
  // Result
  output reg               md_sa_done_valid,   // result event
  output reg  [  4*20-1:0] md_sa_done_q,       // SATD8 of quadrant q at [20 q +: 20]
  output reg  [      19:0] md_sa_done_mb,      // SATD16
  output reg  [  2*20-1:0] md_sa_done_h,       // 16x8 partitions: top, bottom
  output reg  [  2*20-1:0] md_sa_done_v,       // 8x16 partitions: left, right
  output reg  [  SB_W-1:0] md_sa_done_sb       // sideband
);

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_satd: SB_W must be at least 1");
    end
  endgenerate

  localparam integer TW = 4;
  localparam [TW-1:0] T_LAST_Q = 4'd4;  // last quadrant fed
  localparam [TW-1:0] T_DONE = 4'd9;  // partition sums registered; done event next cycle
  localparam ST_IDLE = 1'b0;
  localparam ST_RUN = 1'b1;

  reg             md_sa_st_q;
  reg  [  TW-1:0] md_sa_t_q;
  reg  [SB_W-1:0] md_sa_sb_q;
  wire            md_sa_start = md_sa_start_valid && md_sa_start_ready;
  wire            md_sa_run = (md_sa_st_q == ST_RUN);

  assign md_sa_start_ready = (md_sa_st_q == ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sa_st_q <= ST_IDLE;
      md_sa_t_q  <= {TW{1'b0}};
    end else begin
      if (md_sa_start) begin
        md_sa_st_q <= ST_RUN;
        md_sa_t_q  <= 4'd1;
      end else if (md_sa_run && (md_sa_t_q == T_DONE)) begin
        md_sa_st_q <= ST_IDLE;
      end else if (md_sa_run) begin
        md_sa_t_q <= md_sa_t_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (md_sa_start) begin
      md_sa_sb_q <= md_sa_start_sb;
    end
  end

  // Quadrant q = t - 1 in cycles 1..4: its four 4x4 blocks in raster order
  wire                md_sa_feed = md_sa_run && (md_sa_t_q <= T_LAST_Q);
  wire    [   TW-1:0] md_sa_q = md_sa_t_q - 4'd1;
  // Quadrant indices stop at 3
  wire                md_sa_q_unused = &{1'b0, md_sa_q[TW-1:2]};

  reg     [4*128-1:0] md_sa_bs;
  reg     [4*128-1:0] md_sa_bp;
  integer             kb;
  integer             kr;
  always @* begin
    for (kb = 0; kb < 4; kb = kb + 1) begin
      for (kr = 0; kr < 4; kr = kr + 1) begin
        // row 8 (q / 2) + 4 (kb / 2) + kr, columns 8 (q % 2) + 4 (kb % 2) .. + 3
        md_sa_bs[kb*128+kr*32 +: 32] = md_sa_src[{
          md_sa_q[1], kb[1], kr[1:0], md_sa_q[0], kb[0], 5'd0
        } +: 32];
        md_sa_bp[kb*128+kr*32 +: 32] = md_sa_pred[{
          md_sa_q[1], kb[1], kr[1:0], md_sa_q[0], kb[0], 5'd0
        } +: 32];
      end
    end
  end

  wire [4*15-1:0] md_sa_satd;
  wire [     3:0] md_sa_ov;
  wire [ 4*2-1:0] md_sa_osb;

  genvar gs;
  generate
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_satd
      fv_md_satd4 #(
        .SB_W(2)
      ) u_satd4 (
        .clk            (clk),
        .rst_n          (rst_n),
        .md_sd_in_valid (md_sa_feed),
        .md_sd_in_src   (md_sa_bs[gs*128 +: 128]),
        .md_sd_in_pred  (md_sa_bp[gs*128 +: 128]),
        .md_sd_in_sb    (md_sa_q[1:0]),
        .md_sd_out_valid(md_sa_ov[gs]),
        .md_sd_out_satd (md_sa_satd[gs*15 +: 15]),
        .md_sd_out_sb   (md_sa_osb[gs*2 +: 2])
      );
    end
  endgenerate

  // Units 1..3 run in lockstep with unit 0
  wire        md_sa_sd_unused = &{1'b0, md_sa_ov[3:1], md_sa_osb[7:2]};

  // SATD8 per quadrant (at most 4 x 32,640)
  reg  [19:0] md_sa_q8_q                                               [0:3];

  always @(posedge clk) begin
    if (md_sa_ov[0]) begin
      md_sa_q8_q[md_sa_osb[1:0]] <= {5'd0, md_sa_satd[0 +: 15]} + {5'd0, md_sa_satd[15 +: 15]} +
        {5'd0, md_sa_satd[30 +: 15]} + {5'd0, md_sa_satd[45 +: 15]};
    end
  end

  // Partition sums (at most 522,240: no saturation needed in 20 bits)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sa_done_valid <= 1'b0;
    end else begin
      md_sa_done_valid <= md_sa_run && (md_sa_t_q == T_DONE);
    end
  end

  always @(posedge clk) begin
    if (md_sa_run && (md_sa_t_q == T_DONE)) begin
      md_sa_done_q  <= {md_sa_q8_q[3], md_sa_q8_q[2], md_sa_q8_q[1], md_sa_q8_q[0]};
      md_sa_done_mb <= md_sa_q8_q[0] + md_sa_q8_q[1] + md_sa_q8_q[2] + md_sa_q8_q[3];
      md_sa_done_h  <= {md_sa_q8_q[2] + md_sa_q8_q[3], md_sa_q8_q[0] + md_sa_q8_q[1]};
      md_sa_done_v  <= {md_sa_q8_q[1] + md_sa_q8_q[3], md_sa_q8_q[0] + md_sa_q8_q[2]};
      md_sa_done_sb <= md_sa_sb_q;
    end
  end

endmodule
