// fv_dbf_par: filter thresholds of the six edge classes of one MB (clause 8.7.2.2).
// Function: class c: 0 luma left MB edge, 1 luma top MB edge, 2 luma internal edges, 3..5 the
//   same for chroma. qPav = (qPp + qPq + 1) >> 1 with qP = QPY (0 for I_PCM) for luma and QPc
//   (fv_dbf_qpc, chroma_qp_index_offset) for chroma; indexA = Clip3(0, 51, qPav +
//   filterOffsetA), indexB = Clip3(0, 51, qPav + filterOffsetB), offsets = 2 x the slice's
//   *_offset_div2; alpha', beta', tC0' from fv_dbf_tab. Record of class c at
//   dbp_par[28c +: 28]: [7:0] alpha, [12:8] beta, [17:13] tC0 bS 1, [22:18] bS 2, [27:23] bS 3.
// Latency: three register stages: inputs sampled at the edge with dbp_en, and dbp_en held
//   high for three edges in all; the record holds after that until the next dbp_en.
// Handshakes: none (the caller holds the inputs stable while dbp_en is high).
// Reset: none (datapath registers with an enable).
module fv_dbf_par (
  // Clock and enable
  input  wire         clk,          // clock
  input  wire         dbp_en,       // advance the three register stages
  // MB parameters
  input  wire [  5:0] dbp_qp_cur,   // qP of the current MB (0 for I_PCM)
  input  wire [  5:0] dbp_qp_left,  // qP of the left MB
  input  wire [  5:0] dbp_qp_top,   // qP of the top MB
  input  wire [  4:0] dbp_cqpo,     // chroma_qp_index_offset, two's complement
  input  wire [  3:0] dbp_aoff,     // slice_alpha_c0_offset_div2, two's complement
  input  wire [  3:0] dbp_boff,     // slice_beta_offset_div2, two's complement
  // Thresholds per class
  output wire [167:0] dbp_par       // six records of 28 bits
);

  // ---------------------------------------------------------------- stage 1: chroma QPs
  wire [5:0] dbp_qpc_cur;
  wire [5:0] dbp_qpc_left;
  wire [5:0] dbp_qpc_top;

  fv_dbf_qpc u_qpc_cur (
    .dbq_qp  (dbp_qp_cur),
    .dbq_cqpo(dbp_cqpo),
    .dbq_qpc (dbp_qpc_cur)
  );

  fv_dbf_qpc u_qpc_left (
    .dbq_qp  (dbp_qp_left),
    .dbq_cqpo(dbp_cqpo),
    .dbq_qpc (dbp_qpc_left)
  );

  fv_dbf_qpc u_qpc_top (
    .dbq_qp  (dbp_qp_top),
    .dbq_cqpo(dbp_cqpo),
    .dbq_qpc (dbp_qpc_top)
  );

  reg [35:0] dbp_qp_s1;  // per side (cur, left, top) luma then chroma qP, 6 bits each
  reg [ 3:0] dbp_aoff_s1;
  reg [ 3:0] dbp_boff_s1;

  always @(posedge clk) begin
    if (dbp_en) begin
      dbp_qp_s1   <= {dbp_qpc_top, dbp_qpc_left, dbp_qpc_cur, dbp_qp_top, dbp_qp_left, dbp_qp_cur};
      dbp_aoff_s1 <= dbp_aoff;
      dbp_boff_s1 <= dbp_boff;
    end
  end

  // ---------------------------------------------------------------- stage 2: indices
  // Clip3(0, 51, qPav + 2 off) for qPav 0..51 and off -8..7: a 7-bit signed sum
  function automatic [5:0] clip_index;
    input [5:0] qp_p;
    input [5:0] qp_q;
    input [3:0] off;
    reg [6:0] av;
    reg [6:0] s;
    begin
      av = ({1'b0, qp_p} + {1'b0, qp_q} + 7'd1) >> 1;
      s  = av + {{2{off[3]}}, off, 1'b0};
      if (s[6]) clip_index = 6'd0;
      else if (s[5:0] > 6'd51) clip_index = 6'd51;
      else clip_index = s[5:0];
    end
  endfunction

  // side qP of class c: p side, q side (q is always the current MB)
  wire [ 5:0] dbp_qc_l = dbp_qp_s1[5:0];
  wire [ 5:0] dbp_ql_l = dbp_qp_s1[11:6];
  wire [ 5:0] dbp_qt_l = dbp_qp_s1[17:12];
  wire [ 5:0] dbp_qc_c = dbp_qp_s1[23:18];
  wire [ 5:0] dbp_ql_c = dbp_qp_s1[29:24];
  wire [ 5:0] dbp_qt_c = dbp_qp_s1[35:30];

  reg  [71:0] dbp_idx_s2;  // class c: indexA at [12c +: 6], indexB at [12c + 6 +: 6]

  always @(posedge clk) begin
    if (dbp_en) begin
      dbp_idx_s2[11:0] <= {
        clip_index(dbp_ql_l, dbp_qc_l, dbp_boff_s1), clip_index(dbp_ql_l, dbp_qc_l, dbp_aoff_s1)
      };
      dbp_idx_s2[23:12] <= {
        clip_index(dbp_qt_l, dbp_qc_l, dbp_boff_s1), clip_index(dbp_qt_l, dbp_qc_l, dbp_aoff_s1)
      };
      dbp_idx_s2[35:24] <= {
        clip_index(dbp_qc_l, dbp_qc_l, dbp_boff_s1), clip_index(dbp_qc_l, dbp_qc_l, dbp_aoff_s1)
      };
      dbp_idx_s2[47:36] <= {
        clip_index(dbp_ql_c, dbp_qc_c, dbp_boff_s1), clip_index(dbp_ql_c, dbp_qc_c, dbp_aoff_s1)
      };
      dbp_idx_s2[59:48] <= {
        clip_index(dbp_qt_c, dbp_qc_c, dbp_boff_s1), clip_index(dbp_qt_c, dbp_qc_c, dbp_aoff_s1)
      };
      dbp_idx_s2[71:60] <= {
        clip_index(dbp_qc_c, dbp_qc_c, dbp_boff_s1), clip_index(dbp_qc_c, dbp_qc_c, dbp_aoff_s1)
      };
    end
  end

  // ---------------------------------------------------------------- stage 3: tables
  reg [167:0] dbp_par_s3;

  genvar c;
  generate
    for (c = 0; c < 6; c = c + 1) begin : g_cls
      wire [7:0] dbp_alpha;
      wire [4:0] dbp_beta;
      wire [4:0] dbp_tc1;
      wire [4:0] dbp_tc2;
      wire [4:0] dbp_tc3;

      fv_dbf_tab u_tab (
        .dbt_index_a(dbp_idx_s2[12*c+:6]),
        .dbt_index_b(dbp_idx_s2[12*c+6+:6]),
        .dbt_alpha  (dbp_alpha),
        .dbt_beta   (dbp_beta),
        .dbt_tc0_bs1(dbp_tc1),
        .dbt_tc0_bs2(dbp_tc2),
        .dbt_tc0_bs3(dbp_tc3)
      );

      always @(posedge clk) begin
        if (dbp_en) dbp_par_s3[28*c+:28] <= {dbp_tc3, dbp_tc2, dbp_tc1, dbp_beta, dbp_alpha};
      end
    end
  endgenerate

  assign dbp_par = dbp_par_s3;

endmodule
