// fv_md_fjob: prediction-job sequencer of mode decision's F sub-stage (doc/md.rst, F:
//   candidates, Prediction jobs): turns the three inter candidate slots into belt-read jobs for
//   the two fv_md_breg of each list and reports when each slot's luma prediction is complete.
// Function: slots in order 0, 1, 2 (invalid slots are passed over), partitions in mbPartIdx
//   order; a step issues the job of every list the partition's direction uses to that list's
//   fv_md_breg of instance n, all in one cycle once every needed one is ready; n alternates
//   from step to step (0 after the start). Slot 0 with a merged
//   list (direct motion with one MV for the four quadrants) issues that list's job once as a
//   16x16 block at partition 0. Each job's rows are counted per slot (expected rows at the
//   issue, written rows from the prediction store's events); a slot is complete when all its
//   jobs are issued and every expected row has been written.
// Latency: first jobs the cycle after md_fj_start; one step a cycle while the bregs take jobs.
// Handshakes: md_fj_start pulse; job streams to the bregs (valid depends on the bregs' ready,
//   which comes from their registers); md_fj_slot_done levels, valid until the next start.
// Reset: rst_n resets the state, the step counters and the row counts.
module fv_md_fjob #(
  parameter integer MV2_W = 28  // packed MV width (FV_MV2_W)
) (
  // Clock and reset
  input  wire                 clk,                // clock
  input  wire                 rst_n,              // reset, active low, asynchronous
  // Slots of the MB: valid, PT, PD of partition k, MV of partition k and list l (2k + l)
  input  wire                 md_fj_start,        // slots present (one cycle)
  input  wire [          2:0] md_fj_svalid,       // slot s is a candidate
  input  wire [      3*2-1:0] md_fj_spt,          // PT of slot s at [2 s +: 2] (FV_PT_*)
  input  wire [    3*4*2-1:0] md_fj_spd,          // PD of slot s, partition k at [8 s + 2 k +: 2]
  input  wire [3*8*MV2_W-1:0] md_fj_smv,          // MV of slot s, element 2k + l
  input  wire [          1:0] md_fj_merge,        // slot 0: list l has one 16x16 job
  // Jobs to the bregs (list l at bit l)
  output reg  [          3:0] md_fj_job_valid,    // job offered to breg 2 n + l (list l)
  input  wire [          3:0] md_fj_job_ready,    // breg 2 n + l takes a job
  output reg  [          1:0] md_fj_job_px4,      // block origin in 4-pixel units (both lists)
  output reg  [          1:0] md_fj_job_py4,
  output reg  [          1:0] md_fj_job_h16,      // list l's job has 16 rows (else 8)
  output reg  [          1:0] md_fj_job_w16,      // list l's job has 16 columns (else 8)
  output reg  [  2*MV2_W-1:0] md_fj_job_mv,       // MV of list l's job at [MV2_W l +: MV2_W]
  output reg  [      2*7-1:0] md_fj_job_sb,       // {slot, px2, py2, h16, w16, bi} of list l
  // Rows written (prediction store events)
  input  wire [          3:0] md_fj_ydone_valid,  // a row of interpolator 2 n + l was written
  input  wire [      4*2-1:0] md_fj_ydone_slot,   // its slot at [2 (2 n + l) +: 2]
  // Completion
  output wire [          2:0] md_fj_slot_done     // slot s's luma prediction is complete
);

  localparam [1:0] PT_16X16 = 2'd0;  // FV_PT_* encodings
  localparam [1:0] PT_16X8 = 2'd1;
  localparam [1:0] PT_8X16 = 2'd2;
  localparam [1:0] PD_L0 = 2'd0;  // FV_PD_* encodings
  localparam [1:0] PD_L1 = 2'd1;
  localparam [1:0] PD_BI = 2'd2;
  localparam integer RW = 7;  // row counts per slot, at most 2 lists x 64 rows

  generate
    if (MV2_W < 4) begin : g_chk
      fv_md_fjob_bad_parameter u_bad ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Step state: slot gs, partition gk
  // ---------------------------------------------------------------------------------------
  reg              md_fj_run_q;
  reg  [      1:0] md_fj_gs_q;
  reg  [      1:0] md_fj_gk_q;
  reg  [      2:0] md_fj_pass_q;  // every job of slot s issued
  reg              md_fj_lane_q;  // instance n of the next step's bregs

  // Views of the slot buses: PD by {slot, partition}, MV by {slot, partition, list}
  wire [      1:0] md_fj_pt_a                                           [ 0:3];
  wire [      1:0] md_fj_pd_a                                           [0:15];
  wire [MV2_W-1:0] md_fj_mv_a                                           [0:31];
  genvar ge;
  generate
    for (ge = 0; ge < 4; ge = ge + 1) begin : g_pt
      assign md_fj_pt_a[ge] = (ge < 3) ? md_fj_spt[2*(ge%3)+:2] : 2'd0;
    end
    for (ge = 0; ge < 16; ge = ge + 1) begin : g_pd
      assign md_fj_pd_a[ge] = (ge < 12) ? md_fj_spd[2*(ge%12)+:2] : 2'd0;
    end
    for (ge = 0; ge < 32; ge = ge + 1) begin : g_mv
      assign md_fj_mv_a[ge] = (ge < 24) ? md_fj_smv[MV2_W*(ge%24)+:MV2_W] : {MV2_W{1'b0}};
    end
  endgenerate

  wire [1:0] md_fj_pt = md_fj_pt_a[md_fj_gs_q];
  wire [1:0] md_fj_pd = md_fj_pd_a[{md_fj_gs_q, md_fj_gk_q}];
  wire md_fj_sv = (md_fj_gs_q != 2'd3) && md_fj_svalid[md_fj_gs_q];
  wire [1:0] md_fj_klast = (md_fj_pt == PT_16X16) ? 2'd0 :
      ((md_fj_pt == PT_16X8) || (md_fj_pt == PT_8X16)) ? 2'd1 : 2'd3;
  wire md_fj_bi = (md_fj_pd == PD_BI);
  wire [1:0] md_fj_use = {(md_fj_pd == PD_L1) || md_fj_bi, (md_fj_pd == PD_L0) || md_fj_bi};
  wire md_fj_s0 = (md_fj_gs_q == 2'd0);
  // A merged list of slot 0 has its only job at partition 0, as a 16x16 block
  wire [1:0] md_fj_need = md_fj_use & ~(md_fj_s0 && (md_fj_gk_q != 2'd0) ? md_fj_merge : 2'b00);
  wire [1:0] md_fj_mrg = md_fj_s0 ? md_fj_merge : 2'b00;
  wire [1:0] md_fj_lrdy = md_fj_lane_q ? md_fj_job_ready[3:2] : md_fj_job_ready[1:0];
  wire md_fj_go = md_fj_run_q && (!md_fj_sv || ((md_fj_need & ~md_fj_lrdy) == 2'b00));
  wire md_fj_iss = md_fj_go && md_fj_sv && (md_fj_need != 2'b00);
  wire md_fj_slot_end = !md_fj_sv || (md_fj_gk_q == md_fj_klast);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fj_run_q  <= 1'b0;
      md_fj_gs_q   <= 2'd0;
      md_fj_gk_q   <= 2'd0;
      md_fj_pass_q <= 3'b000;
      md_fj_lane_q <= 1'b0;
    end else begin
      if (md_fj_start) begin
        md_fj_run_q  <= 1'b1;
        md_fj_gs_q   <= 2'd0;
        md_fj_gk_q   <= 2'd0;
        md_fj_pass_q <= 3'b000;
        md_fj_lane_q <= 1'b0;
      end else if (md_fj_go) begin
        if (md_fj_iss) begin
          md_fj_lane_q <= !md_fj_lane_q;
        end
        if (md_fj_slot_end) begin
          md_fj_pass_q[md_fj_gs_q] <= 1'b1;
          md_fj_gk_q               <= 2'd0;
          md_fj_gs_q               <= md_fj_gs_q + 2'd1;
          if (md_fj_gs_q == 2'd2) begin
            md_fj_run_q <= 1'b0;
          end
        end else begin
          md_fj_gk_q <= md_fj_gk_q + 2'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job fields of the step: geometry by PT and partition
  // ---------------------------------------------------------------------------------------
  reg     [1:0] md_fj_px4;
  reg     [1:0] md_fj_py4;
  reg           md_fj_h16;
  reg           md_fj_w16;
  integer       kl;

  always @* begin
    case (md_fj_pt)
      PT_16X16: begin
        md_fj_px4 = 2'd0;
        md_fj_py4 = 2'd0;
        md_fj_h16 = 1'b1;
        md_fj_w16 = 1'b1;
      end
      PT_16X8: begin
        md_fj_px4 = 2'd0;
        md_fj_py4 = {md_fj_gk_q[0], 1'b0};
        md_fj_h16 = 1'b0;
        md_fj_w16 = 1'b1;
      end
      PT_8X16: begin
        md_fj_px4 = {md_fj_gk_q[0], 1'b0};
        md_fj_py4 = 2'd0;
        md_fj_h16 = 1'b1;
        md_fj_w16 = 1'b0;
      end
      default: begin
        md_fj_px4 = {md_fj_gk_q[0], 1'b0};
        md_fj_py4 = {md_fj_gk_q[1], 1'b0};
        md_fj_h16 = 1'b0;
        md_fj_w16 = 1'b0;
      end
    endcase
  end

  // The two lists share the geometry unless one of them is merged (slot 0 only)
  reg [1:0] md_fj_lh16;  // per list: 16 rows
  reg [1:0] md_fj_lw16;
  reg [1:0] md_fj_lval;  // per list: a job is issued
  always @* begin
    md_fj_lval      = md_fj_go && md_fj_sv ? md_fj_need : 2'b00;
    md_fj_job_valid = md_fj_lane_q ? {md_fj_lval, 2'b00} : {2'b00, md_fj_lval};
    md_fj_job_px4   = md_fj_px4;
    md_fj_job_py4   = md_fj_py4;
    for (kl = 0; kl < 2; kl = kl + 1) begin
      md_fj_lh16[kl] = md_fj_mrg[kl] ? 1'b1 : md_fj_h16;
      md_fj_lw16[kl] = md_fj_mrg[kl] ? 1'b1 : md_fj_w16;
      md_fj_job_h16[kl] = md_fj_lh16[kl];
      md_fj_job_w16[kl] = md_fj_lw16[kl];
      md_fj_job_mv[MV2_W*kl+:MV2_W] = md_fj_mv_a[{md_fj_gs_q, md_fj_gk_q, kl == 1}];
      md_fj_job_sb[7*kl+:7] = {
        md_fj_gs_q,
        md_fj_mrg[kl] ? 1'b0 : md_fj_px4[1],
        md_fj_mrg[kl] ? 1'b0 : md_fj_py4[1],
        md_fj_lh16[kl],
        md_fj_lw16[kl],
        md_fj_bi
      };
    end
  end

  // ---------------------------------------------------------------------------------------
  // Row counts per slot
  // ---------------------------------------------------------------------------------------
  genvar gs;
  genvar gi;
  generate
    for (gs = 0; gs < 3; gs = gs + 1) begin : g_slot
      reg  [RW-1:0] exp_q;
      reg  [RW-1:0] done_q;
      wire [RW-1:0] add_exp;
      wire [RW-1:0] add_done;
      wire          iss0 = md_fj_lval[0] && (md_fj_gs_q == gs[1:0]);
      wire          iss1 = md_fj_lval[1] && (md_fj_gs_q == gs[1:0]);
      wire [   3:0] dn;
      for (gi = 0; gi < 4; gi = gi + 1) begin : g_dn
        assign dn[gi] = md_fj_ydone_valid[gi] && (md_fj_ydone_slot[2*gi+:2] == gs[1:0]);
      end
      assign add_exp = (iss0 ? (md_fj_lh16[0] ? 7'd16 : 7'd8) : 7'd0) +
          (iss1 ? (md_fj_lh16[1] ? 7'd16 : 7'd8) : 7'd0);
      assign add_done = {6'd0, dn[0]} + {6'd0, dn[1]} + {6'd0, dn[2]} + {6'd0, dn[3]};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exp_q  <= {RW{1'b0}};
          done_q <= {RW{1'b0}};
        end else if (md_fj_start) begin
          exp_q  <= {RW{1'b0}};
          done_q <= {RW{1'b0}};
        end else begin
          exp_q  <= exp_q + add_exp;
          done_q <= done_q + add_done;
        end
      end
      assign md_fj_slot_done[gs] = md_fj_pass_q[gs] && (exp_q == done_q);
    end
  endgenerate

endmodule
