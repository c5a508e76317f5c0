// fv_rfn_res: mode filter and result writer of the refinement (doc/algorithms-me.rst, mode
//   filtering; doc/fme.rst, mode filter and result writes).
// Function: for an MB with windows, F1 forms CI per partition (B: Min(CI(L0), CI(L1))), F2 the
//   four type costs TC (exact 22-bit sums), F3 keeps the two types of lowest TC (ties to the
//   lower type), handed on in type order. It then writes the FV_RFR entries 9 l + PIDX of every
//   searched list, one per cycle, list 0 first: VLD for the partitions of the kept types, REG
//   (the owning window, which is the region index), MV, COST and the eight neighbor costs. An
//   MB without windows (I frame) writes the nine list-0 entries with VLD = 0.
// Latency: 3 filter cycles, then 9 (P, I) or 18 (B) write cycles; done pulses after the last
//   write. filt_done pulses when the types are registered; from then on the best registers of
//   list 0 may be overwritten 9 cycles later at the earliest (fv_rfn, compare hazard).
// Handshakes: start only while busy is low. Reset: rst_n clears the state and the write
//   strobe; datapath registers have enables.
module fv_rfn_res #(
  parameter integer RFR_W    = 211,  // FV_RFR_W
  parameter integer VLD_LSB  = 0,    // FV_RFR_VLD_LSB
  parameter integer REG_LSB  = 1,    // FV_RFR_REG_LSB (2 bits)
  parameter integer MV_LSB   = 3,    // FV_RFR_MV_LSB (28 bits)
  parameter integer COST_LSB = 31,   // FV_RFR_COST_LSB (20 bits)
  parameter integer NC_LSB   = 51    // FV_RFR_NC_LSB (8 x 20 bits)
) (
  // Clock and reset
  input  wire              clk,        // clock
  input  wire              rst_n,      // reset, active low, asynchronous
  // MB start
  input  wire              start,      // results of the oldest MB may be written
  input  wire              st_b,       // B MB: two lists
  input  wire              st_nowin,   // MB without windows
  input  wire              st_half,    // fme buffer half of the MB
  output wire              busy,       // between start and done
  // Best positions (fv_rfn_best), element e = 9 list + PIDX
  input  wire [ 18*20-1:0] best_cost,
  input  wire [ 18*28-1:0] best_mv,
  input  wire [  18*2-1:0] best_n,
  input  wire [18*160-1:0] best_nc,
  // Result RAM writes
  output reg               rw_en,      // write strobe
  output reg               rw_half,    // half
  output reg  [       4:0] rw_addr,    // entry 9 l + PIDX
  output reg  [ RFR_W-1:0] rw_data,    // FV_RFR record
  // Filter results
  output reg               filt_done,  // types registered (one-cycle pulse)
  output reg               done,       // last entry written (one-cycle pulse)
  output reg  [       1:0] typ0,       // kept types in type order
  output reg  [       1:0] typ1
);

  localparam integer CW = 20;  // cost
  localparam integer TW = 22;  // type cost

  // Elaboration check
  generate
    if (NC_LSB + 160 > RFR_W || REG_LSB + 2 > RFR_W || MV_LSB + 28 > RFR_W ||
        COST_LSB + CW > RFR_W || VLD_LSB >= RFR_W) begin : g_bad_layout
      initial $fatal(1, "fv_rfn_res: record layout does not fit RFR_W");
    end
  endgenerate

  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_F1 = 3'd1;  // partition costs
  localparam [2:0] RS_F2 = 3'd2;  // type costs
  localparam [2:0] RS_F3 = 3'd3;  // type selection
  localparam [2:0] RS_WR = 3'd4;  // entry writes

  reg [     2:0] rs_st;
  reg [     4:0] rs_e;  // entry
  reg            rs_b;
  reg            rs_nowin;
  reg            rs_half;
  reg [9*CW-1:0] ci_f1;  // partition costs for the filter
  reg [4*TW-1:0] tc_f2;  // type costs

  assign busy = (rs_st != RS_IDLE);
  wire [     4:0] e_last = rs_b ? 5'd17 : 5'd8;

  // F1: partition costs
  wire [9*CW-1:0] ci_d;
  genvar gp;
  generate
    for (gp = 0; gp < 9; gp = gp + 1) begin : g_ci
      wire [CW-1:0] c0 = best_cost[gp*CW+:CW];
      wire [CW-1:0] c1 = best_cost[(gp+9)*CW+:CW];
      assign ci_d[gp*CW+:CW] = (rs_b && c1 < c0) ? c1 : c0;
    end
  endgenerate

  // F2: type costs (exact sums)
  function automatic [TW-1:0] ext;
    input [CW-1:0] c;
    begin
      ext = {2'b00, c};
    end
  endfunction
  wire [4*TW-1:0] tc_d;
  assign tc_d[0*TW+:TW] = ext(ci_f1[0*CW+:CW]);
  assign tc_d[1*TW+:TW] = ext(ci_f1[1*CW+:CW]) + ext(ci_f1[2*CW+:CW]);
  assign tc_d[2*TW+:TW] = ext(ci_f1[3*CW+:CW]) + ext(ci_f1[4*CW+:CW]);
  assign tc_d[3*TW+:TW] = ext(
    ci_f1[5*CW+:CW]
  ) + ext(
    ci_f1[6*CW+:CW]
  ) + ext(
    ci_f1[7*CW+:CW]
  ) + ext(
    ci_f1[8*CW+:CW]
  );

  // F3: a type is kept when fewer than two types beat it (lower TC, or equal TC and lower type)
  reg     [3:0] keep;
  integer       t;
  integer       u;
  integer       beats;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      beats = 0;
      for (u = 0; u < 4; u = u + 1) begin
        if (u != t) begin
          if (tc_f2[u*TW+:TW] < tc_f2[t*TW+:TW] || (tc_f2[u*TW+:TW] == tc_f2[t*TW+:TW] && u < t))
            beats = beats + 1;
        end
      end
      keep[t] = (beats < 2);
    end
  end
  wire [1:0] keep_lo = keep[0] ? 2'd0 : keep[1] ? 2'd1 : 2'd2;
  wire [1:0] keep_hi = keep[3] ? 2'd3 : keep[2] ? 2'd2 : 2'd1;

  // State
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_st     <= RS_IDLE;
      rs_e      <= 5'd0;
      filt_done <= 1'b0;
      done      <= 1'b0;
    end else begin
      filt_done <= 1'b0;
      done      <= 1'b0;
      case (rs_st)
        RS_IDLE: begin
          rs_e <= 5'd0;
          if (start) rs_st <= st_nowin ? RS_WR : RS_F1;
        end
        RS_F1: rs_st <= RS_F2;
        RS_F2: rs_st <= RS_F3;
        RS_F3: begin
          rs_st     <= RS_WR;
          filt_done <= 1'b1;
        end
        default: begin
          rs_e <= rs_e + 5'd1;
          if (rs_e == e_last) begin
            rs_st <= RS_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rs_st == RS_IDLE && start) begin
      rs_b     <= st_b & ~st_nowin;
      rs_nowin <= st_nowin;
      rs_half  <= st_half;
    end
    if (rs_st == RS_F1) ci_f1 <= ci_d;
    if (rs_st == RS_F2) tc_f2 <= tc_d;
  end

  always @(posedge clk) begin
    if (rs_st == RS_IDLE && start) begin
      typ0 <= 2'd0;
      typ1 <= 2'd1;
    end else if (rs_st == RS_F3) begin
      typ0 <= keep_lo;
      typ1 <= keep_hi;
    end
  end

  // Entry writes
  wire [3:0] e_pidx = (rs_e >= 5'd9) ? rs_e[3:0] - 4'd9 : rs_e[3:0];
  wire [1:0] e_type = (e_pidx == 4'd0) ? 2'd0 : (e_pidx <= 4'd2) ? 2'd1 :
    (e_pidx <= 4'd4) ? 2'd2 : 2'd3;
  wire e_vld = ~rs_nowin & ((e_type == typ0) | (e_type == typ1));
  wire [1:0] bn_a[0:17];  // best registers as arrays by entry
  wire [27:0] bm_a[0:17];
  wire [CW-1:0] bc_a[0:17];
  wire [159:0] bq_a[0:17];
  genvar ge;
  generate
    for (ge = 0; ge < 18; ge = ge + 1) begin : g_ent
      assign bn_a[ge] = best_n[2*ge+:2];
      assign bm_a[ge] = best_mv[28*ge+:28];
      assign bc_a[ge] = best_cost[CW*ge+:CW];
      assign bq_a[ge] = best_nc[160*ge+:160];
    end
  endgenerate
  reg [RFR_W-1:0] rec;
  always @(*) begin
    rec = {RFR_W{1'b0}};
    if (!rs_nowin) begin
      rec[REG_LSB+:2]   = bn_a[rs_e];
      rec[MV_LSB+:28]   = bm_a[rs_e];
      rec[COST_LSB+:CW] = bc_a[rs_e];
      rec[NC_LSB+:160]  = bq_a[rs_e];
    end
    rec[VLD_LSB] = e_vld;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rw_en <= 1'b0;
    else rw_en <= (rs_st == RS_WR);
  end

  always @(posedge clk) begin
    if (rs_st == RS_WR) begin
      rw_half <= rs_half;
      rw_addr <= rs_e;
      rw_data <= rec;
    end
  end

endmodule
