// fv_md_pst: prediction store of mode decision's F sub-stage (doc/md.rst, Buffers, prediction
//   store): the luma prediction of the three inter candidate slots (skip or direct, delivered
//   type 0, delivered type 1), in flip-flops (slot 0's chroma is in fv_md_crq).
// Function: each of the four interpolators (two per list) writes the rows of its jobs in
//   order (a row counter per interpolator gives the row inside the job); a row covers one or
//   both 8-sample halves of an MB row. The two interpolators of a list never write the same
//   half in one cycle (their jobs are different partitions or slots). A bi-predicted job's row
//   is stored as is when the other list has not written that half yet (a flag per slot, row
//   and half remembers it) and as the average (p0 + p1 + 1) >> 1 with the stored half
//   otherwise, or with the other list's row when both arrive in the same cycle. md_ps_clear
//   empties every flag.
// Latency: a write is visible on the outputs in the next cycle.
// Handshakes: valid pulses without back-pressure; md_ps_ydone_* reports each luma row written.
// Reset: rst_n clears the flags and row counters; the sample registers load with enables.
module fv_md_pst (
  // Clock and reset
  input  wire                clk,                // clock
  input  wire                rst_n,              // reset, active low, asynchronous
  // New MB
  input  wire                md_ps_clear,        // clear the average flags (one cycle)
  // Luma rows of interpolator i = 2 n + l (instance n of list l) at bit i; sideband {slot[1:0],
  // px2, py2, h16, w16, bi} per interpolator
  input  wire [         3:0] md_ps_y_valid,      // a row of interpolator i
  input  wire [   4*128-1:0] md_ps_y_data,       // samples x = 0..15 of the row, at [128 i]
  input  wire [     4*7-1:0] md_ps_y_sb,         // sideband of interpolator i at [7 i +: 7]
  // Row events
  output reg  [         3:0] md_ps_ydone_valid,  // a luma row of interpolator i was written
  output reg  [     4*2-1:0] md_ps_ydone_slot,   // its slot at [2 i +: 2]
  // Store contents
  output wire [3*16*128-1:0] md_ps_luma          // slot s, row j at [128 (16 s + j) +: 128]
);

  localparam integer NS = 3;  // slots
  localparam integer NU = NS * 16 * 2;  // luma write units: slot, row, half
  localparam integer SB_BI = 0;  // sideband fields
  localparam integer SB_W16 = 1;
  localparam integer SB_H16 = 2;
  localparam integer SB_PY2 = 3;
  localparam integer SB_PX2 = 4;
  localparam integer SB_SLOT = 5;

  // Per-sample rounded average of two 8-sample halves
  function automatic [63:0] avg8(input [63:0] a, input [63:0] b);
    integer k;
    begin
      avg8 = 64'd0;
      // (a + b + 1) >> 1 = (a >> 1) + (b >> 1) + (a[0] | b[0]), without a carry out of 8 bits
      for (k = 0; k < 8; k = k + 1) begin
        avg8[8*k+:8] = {1'b0, a[8*k+1+:7]} + {1'b0, b[8*k+1+:7]} + {7'd0, a[8*k] | b[8*k]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Row of each interpolator inside its job: a counter per interpolator
  // ---------------------------------------------------------------------------------------
  reg  [  3:0] md_ps_cnt_q [0:3];
  wire [  3:0] md_ps_row   [0:3];  // MB row written by interpolator i
  wire [  1:0] md_ps_slot  [0:3];
  wire [  1:0] md_ps_half_m[0:3];  // halves covered
  wire [127:0] md_ps_hd    [0:3];  // halves aligned: half h at [64 h +: 64]
  wire [  3:0] md_ps_bi;

  genvar gl;
  genvar gi;
  generate
    for (gl = 0; gl < 4; gl = gl + 1) begin : g_ip
      wire [6:0] sb = md_ps_y_sb[7*gl+:7];
      wire [3:0] last = sb[SB_H16] ? 4'd15 : 4'd7;
      assign md_ps_row[gl] = {sb[SB_PY2], 3'd0} + md_ps_cnt_q[gl];
      assign md_ps_slot[gl] = sb[SB_SLOT+:2];
      assign md_ps_half_m[gl] = sb[SB_W16] ? 2'b11 : (sb[SB_PX2] ? 2'b10 : 2'b01);
      assign md_ps_hd[gl] = sb[SB_W16] ? md_ps_y_data[128*gl+:128] : {2{md_ps_y_data[128*gl+:64]}};
      assign md_ps_bi[gl] = sb[SB_BI];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          md_ps_cnt_q[gl] <= 4'd0;
        end else if (md_ps_y_valid[gl]) begin
          md_ps_cnt_q[gl] <= (md_ps_cnt_q[gl] == last) ? 4'd0 : md_ps_cnt_q[gl] + 4'd1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ps_ydone_valid <= 4'b0000;
    end else begin
      md_ps_ydone_valid <= md_ps_y_valid;
    end
  end

  always @(posedge clk) begin
    md_ps_ydone_slot <= {md_ps_slot[3], md_ps_slot[2], md_ps_slot[1], md_ps_slot[0]};
  end

  // ---------------------------------------------------------------------------------------
  // Luma write units (slot s, row j, half h)
  // ---------------------------------------------------------------------------------------
  genvar gu;
  generate
    for (gu = 0; gu < NU; gu = gu + 1) begin : g_yu
      localparam integer US = gu / 32;
      localparam integer UJ = (gu / 2) % 16;
      localparam integer UH = gu % 2;
      reg  [63:0] q;
      reg         flag_q;
      wire [ 3:0] wi;  // interpolator i writes this unit
      for (gi = 0; gi < 4; gi = gi + 1) begin : g_wi
        assign wi[gi] = md_ps_y_valid[gi] && (md_ps_slot[gi] == US[1:0]) &&
            (md_ps_row[gi] == UJ[3:0]) && md_ps_half_m[gi][UH];
      end
      // Writer of list 0 (interpolator 0 or 2) and of list 1 (1 or 3): at most one each
      wire        w0 = wi[0] || wi[2];
      wire        w1 = wi[1] || wi[3];
      wire [63:0] d0 = wi[2] ? md_ps_hd[2][64*UH+:64] : md_ps_hd[0][64*UH+:64];
      wire [63:0] d1 = wi[3] ? md_ps_hd[3][64*UH+:64] : md_ps_hd[1][64*UH+:64];
      wire        b0 = wi[2] ? md_ps_bi[2] : md_ps_bi[0];
      wire        b1 = wi[3] ? md_ps_bi[3] : md_ps_bi[1];
      wire [63:0] dn = w0 ? d0 : d1;  // the single writer's half
      wire        bn = w0 ? b0 : b1;
      reg  [63:0] wd;
      always @* begin
        if (w0 && w1) begin
          wd = avg8(d0, d1);
        end else if (bn && flag_q) begin
          wd = avg8(q, dn);
        end else begin
          wd = dn;
        end
      end
      always @(posedge clk) begin
        if (w0 || w1) begin
          q <= wd;
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flag_q <= 1'b0;
        end else if (md_ps_clear) begin
          flag_q <= 1'b0;
        end else if ((w0 != w1) && bn) begin
          flag_q <= !flag_q;
        end
      end
      assign md_ps_luma[64*gu+:64] = q;
    end
  endgenerate

endmodule
