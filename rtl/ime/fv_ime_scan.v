// fv_ime_scan: scan controller of the coarse search: steps, stair-shaped read requests, shift
//   array control and the candidates of each processing element (doc/algorithms-me.rst, parallel
//   diagonal scan, shift array, stair-shaped loads; doc/ime.rst, scan controller).
// Function: per list, step s runs from S0 = -(7 + SRD_LAT) to s_last = 8 + lines; one step
//   per cycle, except that a line of NPE + 1 candidates holds the array for a second cycle.
//   Steps below 0 only read, steps >= 0 shift the array, steps 9 .. s_last evaluate line
//   b = b_first + s - 9. The step with w = s - K0 + 2 + SRD_LAT = 4 d (phase 0) requests the
//   upper pairs of stair d, phase 1 its lower pairs, so that each word is in its stair slot two
//   steps (upper) or one step (lower) before stair d is first needed at step t(d) = 4 d + K0.
//   Phase 1 forms the pairs of the next stair (fv_ime_stair), phase 2 their read descriptors
//   (fv_ime_rdesc), phases 3 and 0 the two requests. A B frame scans L0, then L1 from the
//   cycle after L0's last evaluation cycle.
// Timing: every output is a register or a few gates after registers; a request that is not
//   accepted (req_valid and not req_ready) stalls the whole scan (adv low) for that cycle.
// Latency: start to the first request cycle 1; last evaluation cycle of the final list = done.
// Handshakes: start is taken when busy is low; req valid/ready (valid and data from registers,
//   held while stalled); rvalid comes SRD_LAT cycles after each accepted request.
// Reset: rst_n clears the control state; datapath registers load with enables.
module fv_ime_scan #(
  parameter integer NPE = 16,  // candidates per cycle, a power of two
  parameter integer LNPE = 4,  // log2(NPE)
  parameter integer SY = 16,  // P ranges, grid units
  parameter integer SX = 32,
  parameter integer SXB = 16,  // B ranges, grid units
  parameter integer SYB = 8,
  parameter integer GW = 10,  // signed grid component width
  parameter integer AW = 14,  // signed absolute grid coordinate width
  parameter integer EW = 9,  // signed stair index width
  parameter integer PW = 5,  // pair index width
  parameter integer SPX_W = 10,  // request column width
  parameter integer SPY_W = 11,  // request row width
  parameter integer SRQ_W = 1 + SPX_W + NPE * SPY_W,  // request record width (FV_SRQ)
  parameter integer SRD_LAT = 1  // read latency: rvalid SRD_LAT cycles after the transfer
) (
  // Clock and reset
  input  wire                clk,         // clock
  input  wire                rst_n,       // reset, active low, asynchronous
  // MB start (per-list constants from fv_ime_setup, list l at element l)
  input  wire                start,       // take the MB (only while busy is low)
  input  wire                st_bfr,      // B frame: two lists, rectangle windows
  input  wire [    2*GW-1:0] lc_gx,       // search center, grid units
  input  wire [    2*GW-1:0] lc_gy,
  input  wire [         1:0] lc_par,      // parity of array row 0
  input  wire [    2*AW-1:0] lc_m0,       // pair row of array row 0
  input  wire [    2*AW-1:0] lc_klo,      // first partition column of the box
  input  wire [2*(PW+1)-1:0] lc_kb,       // partition columns of the box
  input  wire [    2*PW-1:0] lc_jblo,     // pairs of the box rows
  input  wire [    2*PW-1:0] lc_jbhi,
  input  wire [    2*EW-1:0] lc_e0,       // stair at the first step
  input  wire [         7:0] lc_w4,       // w mod 16 at the first step
  input  wire [    2*PW-1:0] lc_upj,      // pairs of the first stair read (upper, lower)
  input  wire [    2*PW-1:0] lc_upn,
  input  wire [    2*PW-1:0] lc_loj,
  input  wire [    2*PW-1:0] lc_lon,
  input  wire [    2*AW-1:0] lc_llo,      // lease element-0 columns relative to klo
  input  wire [    2*AW-1:0] lc_lhi,
  input  wire [    2*AW-1:0] lc_ylo,      // box pair rows, absolute
  input  wire [    2*AW-1:0] lc_yhi,
  input  wire [    2*AW-1:0] lc_uspx,     // descriptors of the first stair's reads
  input  wire [  2*LNPE-1:0] lc_urot,
  input  wire [    2*AW-1:0] lc_uyb,
  input  wire [2*(SY+3)-1:0] lc_umsk,
  input  wire [    2*AW-1:0] lc_lspx,
  input  wire [  2*LNPE-1:0] lc_lrot,
  input  wire [    2*AW-1:0] lc_lyb,
  input  wire [2*(SY+3)-1:0] lc_lmsk,
  // Status
  output wire                busy,        // an MB is being scanned
  output wire                done,        // last evaluation cycle of the MB (pulse)
  output wire                list,        // list being scanned
  // Subsampled read port (rfc)
  output wire                req_valid,   // request offered
  input  wire                req_ready,   // request accepted
  output wire [   SRQ_W-1:0] req_data,    // FV_SRQ record
  input  wire                rvalid,      // response strobe
  // Shift array
  output wire                wr_en,       // write the response into a stair slot
  output wire [         1:0] wr_slot,
  output wire [    LNPE-1:0] wr_rot,
  output wire [      SY+2:0] wr_pair_en,
  output wire                step,        // shift the array
  output wire [         3:0] qb,          // slot and pixel of the bottom rows
  output wire                par,         // parity of array row 0
  // Processing elements (evaluation cycle)
  output wire [     NPE-1:0] ev_act,      // PE p evaluates a candidate
  output wire [   2*NPE-1:0] ev_idx,      // row choice of PE p at [2 p +: 2]
  output wire [  NPE*GW-1:0] ev_gu,       // candidate grid MV of PE p at [GW p +: GW]
  output wire [  NPE*GW-1:0] ev_gv,
  // Comparator tree side-band
  output wire                tr_ev,       // evaluation cycle
  output wire                tr_first,    // first evaluation cycle of the list
  output wire                tr_last      // last evaluation cycle of the list
);

  localparam integer NP = SY + 3;  // row pairs
  localparam integer SW = 8;  // signed step width
  localparam integer VW = 8;  // signed candidate row width
  localparam integer BF_P = -SX;  // first line of each window
  localparam integer BF_B = -(SXB + 2 * SYB);
  localparam integer SL_P = 2 * SX + 9;  // last step: 8 + number of lines
  localparam integer SL_B = 2 * (SXB + 2 * SYB) + 9;
  // Typed constants of the step and row arithmetic
  localparam integer S_FIRST_INT = -(7 + SRD_LAT);  // first step of a list
  localparam signed [SW-1:0] S_FIRST = $signed(S_FIRST_INT[SW-1:0]);
  localparam signed [SW-1:0] S_ONE = 1;
  localparam signed [EW-1:0] E_ONE = 1;
  localparam signed [SW-1:0] S_NINE = 9;  // first evaluation step
  localparam signed [SW-1:0] S_ZERO = 0;
  localparam integer S_BFP_INT = BF_P - 9;  // line b = s + BF - 9
  localparam integer S_BFB_INT = BF_B - 9;
  localparam integer S_SLP_INT = SL_P;
  localparam signed [SW-1:0] S_SLP = $signed(S_SLP_INT[SW-1:0]);
  localparam integer S_SLB_INT = SL_B;
  localparam signed [SW-1:0] S_SLB = $signed(S_SLB_INT[SW-1:0]);
  // Last step with a request: a stair first needed after s_last is never read.
  localparam integer S_RQP_INT = SL_P - 1 - SRD_LAT;
  localparam signed [SW-1:0] S_RQP = $signed(S_RQP_INT[SW-1:0]);
  localparam integer S_RQB_INT = SL_B - 1 - SRD_LAT;
  localparam signed [SW-1:0] S_RQB = $signed(S_RQB_INT[SW-1:0]);
  localparam integer V_SY_INT = SY;
  localparam signed [VW-1:0] V_SY = $signed(V_SY_INT[VW-1:0]);
  localparam integer V_NSY_INT = -SY;
  localparam signed [VW-1:0] V_NSY = $signed(V_NSY_INT[VW-1:0]);
  localparam integer V_SYB_INT = SYB;
  localparam signed [VW-1:0] V_SYB = $signed(V_SYB_INT[VW-1:0]);
  localparam integer V_NSYB_INT = -SYB;
  localparam signed [VW-1:0] V_NSYB = $signed(V_NSYB_INT[VW-1:0]);
  // Lines at the first step and the folded constants of the candidate rows (next line b + 1)
  localparam integer B0P_INT = S_FIRST_INT + S_BFP_INT;
  localparam integer B0B_INT = S_FIRST_INT + S_BFB_INT;
  localparam signed [SW-1:0] S_B0P = $signed(B0P_INT[SW-1:0]);
  localparam signed [SW-1:0] S_B0B = $signed(B0B_INT[SW-1:0]);
  localparam integer ALOP0_INT = 3 - SX - B0P_INT;
  localparam integer AHIP0_INT = SX - B0P_INT;
  localparam integer ALOB0_INT = 1 - SXB - B0B_INT;
  localparam integer AHIB0_INT = SXB - B0B_INT;
  localparam integer ALOP_INT = 2 - SX;
  localparam integer AHIP_INT = SX - 1;
  localparam integer ALOB_INT = -SXB;
  localparam integer AHIB_INT = SXB - 1;
  localparam signed [VW-1:0] V_ALOP0 = $signed(ALOP0_INT[VW-1:0]);
  localparam signed [VW-1:0] V_AHIP0 = $signed(AHIP0_INT[VW-1:0]);
  localparam signed [VW-1:0] V_ALOB0 = $signed(ALOB0_INT[VW-1:0]);
  localparam signed [VW-1:0] V_AHIB0 = $signed(AHIB0_INT[VW-1:0]);
  localparam signed [VW-1:0] V_ALOP = $signed(ALOP_INT[VW-1:0]);
  localparam signed [VW-1:0] V_AHIP = $signed(AHIP_INT[VW-1:0]);
  localparam signed [VW-1:0] V_ALOB = $signed(ALOB_INT[VW-1:0]);
  localparam signed [VW-1:0] V_AHIB = $signed(AHIB_INT[VW-1:0]);
  localparam integer V_NPE_INT = NPE;
  localparam signed [VW-1:0] V_NPE = $signed(V_NPE_INT[VW-1:0]);
  // Stair slot and pixel of the bottom rows: w - (2 + SRD_LAT), since stair d is first needed
  // at the step with w = 4 d + 2 + SRD_LAT.
  localparam integer QB_OFS_INT = (2 + SRD_LAT) % 16;
  localparam [3:0] QB_OFS = QB_OFS_INT[3:0];

  // SRD_LAT at most 8: a response that arrives while the scan stalls is written early, and
  // stair d + 4 must not overwrite slot d before step t(d) + 5 (doc/ime.rst, read latency).
  generate
    if ((1 << LNPE) != NPE || SX != 2 * SY || SXB > SX || SYB > SY || SL_P > 127 ||
        SL_B > 127 || SX / 2 + 1 > NPE + 1 || 2 * SYB + 1 > NPE + 1 || PW < LNPE ||
        (1 << PW) < NP + 1 || SRQ_W != 1 + SPX_W + NPE * SPY_W || SRD_LAT < 1 ||
        SRD_LAT > 8 || AW < SPY_W || AW < SPX_W) begin : g_bad_par
      $error("fv_ime_scan: inconsistent parameters");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // State (control: reset) and constants (datapath: loaded at the start of a list)
  // ---------------------------------------------------------------------------------------------
  reg sc_busy_q;  // scanning
  reg sc_bfr_q;  // B frame
  reg sc_list_q;  // list being scanned
  reg sc_hold_q;  // second cycle of a line of NPE + 1 candidates
  reg signed [SW-1:0] sc_s_q;  // step
  reg signed [SW-1:0] sc_b_q;  // line b = b_first + s - 9 of the step
  reg [3:0] sc_w4_q;  // w mod 16 of the step: phase [1:0], slot [3:2]
  reg signed [EW-1:0] sc_e_q;  // stair of the step (relative to klo)
  // Line of the step
  reg ln_ev_q;  // evaluation step
  reg ln_first_q;  // first line
  reg ln_last_q;  // last line (step s_last)
  reg ln_two_q;  // NPE + 1 candidates: two cycles
  reg signed [VW-1:0] ln_vmin_q;  // candidate rows vmin .. vmax
  reg signed [VW-1:0] ln_vmax_q;
  reg signed [GW-1:0] ln_gub_q;  // g.x + b
  // Pairs of the stair being prepared and the descriptors of its two reads
  reg [PW-1:0] st_upj_q;
  reg [PW-1:0] st_upn_q;
  reg [PW-1:0] st_loj_q;
  reg [PW-1:0] st_lon_q;
  reg [AW-1:0] ds_uspx_q;
  reg [LNPE-1:0] ds_urot_q;
  reg [AW-1:0] ds_uyb_q;
  reg [NP-1:0] ds_umsk_q;
  reg ds_uv_q;  // the upper read has pairs
  reg [AW-1:0] ds_lspx_q;
  reg [LNPE-1:0] ds_lrot_q;
  reg [AW-1:0] ds_lyb_q;
  reg [NP-1:0] ds_lmsk_q;
  reg ds_lv_q;
  // Request of the cycle and its response meta data (SRD_LAT cycles)
  reg rq_valid_q;
  reg [SRQ_W-1:0] rq_data_q;
  reg [1:0] rq_slot_q;
  reg [LNPE-1:0] rq_rot_q;
  reg [NP-1:0] rq_mask_q;
  reg [SRD_LAT-1:0] rs_due_q;  // bit d: the request of d + 1 cycles ago was transferred
  reg [1:0] rs_slot_q[0:SRD_LAT-1];
  reg [LNPE-1:0] rs_rot_q[0:SRD_LAT-1];
  reg [NP-1:0] rs_mask_q[0:SRD_LAT-1];
  // Constants of the current list and the stored constants of L1
  reg [GW-1:0] cl_gx_q;
  reg [GW-1:0] cl_gy_q;
  reg cl_par_q;
  reg [AW-1:0] cl_m0_q;
  reg [AW-1:0] cl_klo_q;
  reg [PW:0] cl_kb_q;
  reg [PW-1:0] cl_jblo_q;
  reg [PW-1:0] cl_jbhi_q;
  reg [AW-1:0] cl_llo_q;
  reg [AW-1:0] cl_lhi_q;
  reg signed [AW-1:0] cl_ylo_q;
  reg signed [AW-1:0] cl_yhi_q;
  reg [GW-1:0] l1_gx_q;
  reg [GW-1:0] l1_gy_q;
  reg l1_par_q;
  reg [AW-1:0] l1_m0_q;
  reg [AW-1:0] l1_klo_q;
  reg [PW:0] l1_kb_q;
  reg [PW-1:0] l1_jblo_q;
  reg [PW-1:0] l1_jbhi_q;
  reg [AW-1:0] l1_llo_q;
  reg [AW-1:0] l1_lhi_q;
  reg [AW-1:0] l1_ylo_q;
  reg [AW-1:0] l1_yhi_q;
  reg [EW-1:0] l1_e0_q;
  reg [3:0] l1_w4_q;
  reg [PW-1:0] l1_upj_q;
  reg [PW-1:0] l1_upn_q;
  reg [PW-1:0] l1_loj_q;
  reg [PW-1:0] l1_lon_q;
  reg [AW-1:0] l1_uspx_q;
  reg [LNPE-1:0] l1_urot_q;
  reg [AW-1:0] l1_uyb_q;
  reg [NP-1:0] l1_umsk_q;
  reg [AW-1:0] l1_lspx_q;
  reg [LNPE-1:0] l1_lrot_q;
  reg [AW-1:0] l1_lyb_q;
  reg [NP-1:0] l1_lmsk_q;

  wire sc_adv = !(rq_valid_q && !req_ready);  // the cycle completes
  wire sc_evc = sc_busy_q && ln_ev_q;  // evaluation cycle
  wire sc_lastc = sc_evc && ln_last_q && (sc_hold_q || !ln_two_q);  // last of the list
  wire sc_nhold = sc_evc && !sc_hold_q && ln_two_q;  // next cycle holds the array
  wire sc_more = sc_bfr_q && !sc_list_q;  // L1 follows

  // ---------------------------------------------------------------------------------------------
  // List begin: the constants of the list that begins (L0 from the start operands, L1 stored)
  // ---------------------------------------------------------------------------------------------
  wire bg_go = sc_busy_q ? sc_lastc && sc_more : start;  // a list begins
  wire bg_l1 = sc_busy_q;  // the list that begins is L1
  wire bg_bfr = sc_busy_q ? sc_bfr_q : st_bfr;
  wire [GW-1:0] bg_gx = bg_l1 ? l1_gx_q : lc_gx[0+:GW];
  wire [GW-1:0] bg_gy = bg_l1 ? l1_gy_q : lc_gy[0+:GW];
  wire bg_par = bg_l1 ? l1_par_q : lc_par[0];
  wire [AW-1:0] bg_m0 = bg_l1 ? l1_m0_q : lc_m0[0+:AW];
  wire [AW-1:0] bg_klo = bg_l1 ? l1_klo_q : lc_klo[0+:AW];
  wire [PW:0] bg_kb = bg_l1 ? l1_kb_q : lc_kb[0+:PW+1];
  wire [PW-1:0] bg_jblo = bg_l1 ? l1_jblo_q : lc_jblo[0+:PW];
  wire [PW-1:0] bg_jbhi = bg_l1 ? l1_jbhi_q : lc_jbhi[0+:PW];
  wire [AW-1:0] bg_llo = bg_l1 ? l1_llo_q : lc_llo[0+:AW];
  wire [AW-1:0] bg_lhi = bg_l1 ? l1_lhi_q : lc_lhi[0+:AW];
  wire [AW-1:0] bg_ylo = bg_l1 ? l1_ylo_q : lc_ylo[0+:AW];
  wire [AW-1:0] bg_yhi = bg_l1 ? l1_yhi_q : lc_yhi[0+:AW];
  wire [EW-1:0] bg_e0 = bg_l1 ? l1_e0_q : lc_e0[0+:EW];
  wire [3:0] bg_w4 = bg_l1 ? l1_w4_q : lc_w4[0+:4];
  wire [PW-1:0] bg_upj = bg_l1 ? l1_upj_q : lc_upj[0+:PW];
  wire [PW-1:0] bg_upn = bg_l1 ? l1_upn_q : lc_upn[0+:PW];
  wire [PW-1:0] bg_loj = bg_l1 ? l1_loj_q : lc_loj[0+:PW];
  wire [PW-1:0] bg_lon = bg_l1 ? l1_lon_q : lc_lon[0+:PW];
  wire [AW-1:0] bg_uspx = bg_l1 ? l1_uspx_q : lc_uspx[0+:AW];
  wire [LNPE-1:0] bg_urot = bg_l1 ? l1_urot_q : lc_urot[0+:LNPE];
  wire [AW-1:0] bg_uyb = bg_l1 ? l1_uyb_q : lc_uyb[0+:AW];
  wire [NP-1:0] bg_umsk = bg_l1 ? l1_umsk_q : lc_umsk[0+:NP];
  wire [AW-1:0] bg_lspx = bg_l1 ? l1_lspx_q : lc_lspx[0+:AW];
  wire [LNPE-1:0] bg_lrot = bg_l1 ? l1_lrot_q : lc_lrot[0+:LNPE];
  wire [AW-1:0] bg_lyb = bg_l1 ? l1_lyb_q : lc_lyb[0+:AW];
  wire [NP-1:0] bg_lmsk = bg_l1 ? l1_lmsk_q : lc_lmsk[0+:NP];

  // ---------------------------------------------------------------------------------------------
  // Next step: s, phase and stair (begin or s + 1)
  // ---------------------------------------------------------------------------------------------
  wire nx_step = sc_adv && (bg_go || (sc_busy_q && !sc_lastc && !sc_nhold));
  wire signed [SW-1:0] nx_s = bg_go ? S_FIRST : sc_s_q + S_ONE;
  wire [3:0] nx_w4 = bg_go ? bg_w4 : sc_w4_q + 4'd1;
  wire signed [EW-1:0] nx_e = bg_go ? $signed(
    bg_e0
  ) : (sc_e_q + $signed(
    {{(EW - 1) {1'b0}}, (sc_w4_q[1:0] == 2'd3)}
  ));
  wire nx_b = bg_go ? bg_bfr : sc_bfr_q;
  wire nx_list = bg_go ? bg_l1 : sc_list_q;
  wire [GW-1:0] nx_gx = bg_go ? bg_gx : cl_gx_q;

  // Line of the next step
  // Line b of the next step: b_first - 9 + S0 at a begin, else b + 1. The candidate rows are
  // formed from the current line register with one subtraction each (constants folded):
  // P vmin = ceil((-SX - b) / 4) = (3 - SX - b) >> 2, vmax = (SX - b) >> 2;
  // B vmin = ceil((-SXB - b) / 2) = (1 - SXB - b) >> 1, vmax = (SXB - b) >> 1.
  wire signed [SW-1:0] nx_bl = bg_go ? (bg_bfr ? S_B0B : S_B0P) : sc_b_q + S_ONE;
  wire signed [SW-1:0] nx_sl = nx_b ? S_SLB : S_SLP;
  wire signed [SW-1:0] nx_rql = nx_b ? S_RQB : S_RQP;
  wire signed [VW-1:0] sc_bv = sc_b_q;
  wire signed [VW-1:0] nx_alo_p = bg_go ? V_ALOP0 : (V_ALOP - sc_bv);
  wire signed [VW-1:0] nx_ahi_p = bg_go ? V_AHIP0 : (V_AHIP - sc_bv);
  wire signed [VW-1:0] nx_alo_b = bg_go ? V_ALOB0 : (V_ALOB - sc_bv);
  wire signed [VW-1:0] nx_ahi_b = bg_go ? V_AHIB0 : (V_AHIB - sc_bv);
  wire signed [VW-1:0] nx_vlo_p = nx_alo_p >>> 2;  // ceil((-SX - b) / 4)
  wire signed [VW-1:0] nx_vhi_p = nx_ahi_p >>> 2;  // floor((SX - b) / 4)
  wire signed [VW-1:0] nx_vlo_b = nx_alo_b >>> 1;  // ceil((-SXB - b) / 2)
  wire signed [VW-1:0] nx_vhi_b = nx_ahi_b >>> 1;  // floor((SXB - b) / 2)
  wire signed [   VW-1:0] nx_vmin = nx_b ? ((nx_vlo_b > V_NSYB) ? nx_vlo_b : V_NSYB) :
                                             ((nx_vlo_p > V_NSY) ? nx_vlo_p : V_NSY);
  wire signed [   VW-1:0] nx_vmax = nx_b ? ((nx_vhi_b < V_SYB) ? nx_vhi_b : V_SYB) :
                                             ((nx_vhi_p < V_SY) ? nx_vhi_p : V_SY);
  wire signed [VW-1:0] nx_vspan = nx_vmax - nx_vmin;
  wire signed [GW-1:0] nx_gxs = $signed(nx_gx);
  wire signed [GW-1:0] nx_bg = $signed({{(GW - SW) {nx_bl[SW-1]}}, nx_bl});

  // ---------------------------------------------------------------------------------------------
  // Stair preparation: pairs of stair e + 1 in phase 1, their read descriptors in phase 2
  // ---------------------------------------------------------------------------------------------
  wire [PW-1:0] sx_upj;
  wire [PW-1:0] sx_upn;
  wire [PW-1:0] sx_loj;
  wire [PW-1:0] sx_lon;
  wire [EW-1:0] sx_e = $unsigned(sc_e_q + E_ONE);
  wire [AW-1:0] dx_uspx;
  wire [LNPE-1:0] dx_urot;
  wire [AW-1:0] dx_uyb;
  wire [NP-1:0] dx_umsk;
  wire [AW-1:0] dx_lspx;
  wire [LNPE-1:0] dx_lrot;
  wire [AW-1:0] dx_lyb;
  wire [NP-1:0] dx_lmsk;

  fv_ime_stair #(
    .EW(EW),
    .PW(PW)
  ) u_stair (
    .e    (sx_e),
    .kb   (cl_kb_q),
    .jb_lo(cl_jblo_q),
    .jb_hi(cl_jbhi_q),
    .up_j (sx_upj),
    .up_n (sx_upn),
    .lo_j (sx_loj),
    .lo_n (sx_lon)
  );

  fv_ime_rdesc #(
    .AW  (AW),
    .EW  (EW),
    .PW  (PW),
    .LNPE(LNPE),
    .NP  (NP)
  ) u_rd_up (
    .e    (sx_e),
    .j    (st_upj_q),
    .n    (st_upn_q),
    .klo  (cl_klo_q),
    .m0   (cl_m0_q),
    .llo  (cl_llo_q),
    .lhi  (cl_lhi_q),
    .spx  (dx_uspx),
    .rot  (dx_urot),
    .ybase(dx_uyb),
    .mask (dx_umsk)
  );

  fv_ime_rdesc #(
    .AW  (AW),
    .EW  (EW),
    .PW  (PW),
    .LNPE(LNPE),
    .NP  (NP)
  ) u_rd_lo (
    .e    (sx_e),
    .j    (st_loj_q),
    .n    (st_lon_q),
    .klo  (cl_klo_q),
    .m0   (cl_m0_q),
    .llo  (cl_llo_q),
    .lhi  (cl_lhi_q),
    .spx  (dx_lspx),
    .rot  (dx_lrot),
    .ybase(dx_lyb),
    .mask (dx_lmsk)
  );

  // ---------------------------------------------------------------------------------------------
  // Request of the next step: phase 0 the upper read, phase 1 the lower read of the stair; at a
  // list begin the first stair's descriptors come straight from the list constants.
  // ---------------------------------------------------------------------------------------------
  wire nr_lo = nx_w4[0];
  wire [AW-1:0] nr_spx = bg_go ? (nr_lo ? bg_lspx : bg_uspx) : (nr_lo ? ds_lspx_q : ds_uspx_q);
  wire [LNPE-1:0] nr_rot = bg_go ? (nr_lo ? bg_lrot : bg_urot) : (nr_lo ? ds_lrot_q : ds_urot_q);
  wire signed [AW-1:0] nr_yb = $signed(
    bg_go ? (nr_lo ? bg_lyb : bg_uyb) : (nr_lo ? ds_lyb_q : ds_uyb_q)
  );
  wire [NP-1:0] nr_msk = bg_go ? (nr_lo ? bg_lmsk : bg_umsk) : (nr_lo ? ds_lmsk_q : ds_umsk_q);
  wire                    nr_any = bg_go ? (nr_lo ? (bg_lon != {PW{1'b0}}) :
                                                    (bg_upn != {PW{1'b0}})) :
                                           (nr_lo ? ds_lv_q : ds_uv_q);
  wire signed [AW-1:0] nr_ylo = bg_go ? $signed(bg_ylo) : cl_ylo_q;
  wire signed [AW-1:0] nr_yhi = bg_go ? $signed(bg_yhi) : cl_yhi_q;
  wire nr_valid = !nx_w4[1] && nr_any && (nx_s <= nx_rql);
  wire [SRQ_W-1:0] nr_data;

  assign nr_data[0]        = nx_list;
  assign nr_data[1+:SPX_W] = nr_spx[SPX_W-1:0];
  genvar k;
  generate
    for (k = 0; k < NPE; k = k + 1) begin : g_spy
      // Element k lies on the stair's diagonal; elements outside the read's pairs (filler,
      // discarded) take the nearest pair row of the box, which lies inside the belt rows.
      localparam integer K_INT = k;
      localparam signed [AW-1:0] K_AW = $signed(K_INT[AW-1:0]);
      wire signed [AW-1:0] yk = nr_yb + K_AW;
      wire signed [AW-1:0] spy = (yk < nr_ylo) ? nr_ylo : ((yk > nr_yhi) ? nr_yhi : yk);
      assign nr_data[1+SPX_W+k*SPY_W+:SPY_W] = spy[SPY_W-1:0];
      wire spy_unused = &{1'b0, spy};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Sequencing (control)
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_busy_q  <= 1'b0;
      sc_bfr_q   <= 1'b0;
      sc_list_q  <= 1'b0;
      sc_hold_q  <= 1'b0;
      sc_s_q     <= {SW{1'b0}};
      sc_b_q     <= {SW{1'b0}};
      sc_w4_q    <= 4'd0;
      sc_e_q     <= {EW{1'b0}};
      ln_ev_q    <= 1'b0;
      ln_first_q <= 1'b0;
      ln_last_q  <= 1'b0;
      ln_two_q   <= 1'b0;
      rq_valid_q <= 1'b0;
    end else if (sc_adv) begin
      if (nx_step) begin
        // A new step: the first of a list or s + 1
        sc_busy_q  <= 1'b1;
        sc_bfr_q   <= nx_b;
        sc_list_q  <= nx_list;
        sc_hold_q  <= 1'b0;
        sc_s_q     <= nx_s;
        sc_b_q     <= nx_bl;
        sc_w4_q    <= nx_w4;
        sc_e_q     <= nx_e;
        ln_ev_q    <= (nx_s >= S_NINE) && (nx_s <= nx_sl);
        ln_first_q <= (nx_s == S_NINE);
        ln_last_q  <= (nx_s == nx_sl);
        ln_two_q   <= (nx_vspan >= V_NPE);
        rq_valid_q <= nr_valid;
      end else if (sc_busy_q && sc_nhold) begin
        sc_hold_q  <= 1'b1;
        rq_valid_q <= 1'b0;
      end else if (sc_busy_q && sc_lastc) begin
        sc_busy_q  <= 1'b0;
        sc_hold_q  <= 1'b0;
        ln_ev_q    <= 1'b0;
        rq_valid_q <= 1'b0;
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Datapath registers: line, request, stair preparation, list constants, response meta data
  // ---------------------------------------------------------------------------------------------
  wire st_pairs = sc_busy_q && (sc_w4_q[1:0] == 2'd1) && nx_step;  // phase 1 completes
  wire st_desc = sc_busy_q && (sc_w4_q[1:0] == 2'd2) && nx_step;  // phase 2 completes

  always @(posedge clk) begin
    if (nx_step) begin
      ln_vmin_q <= nx_vmin;
      ln_vmax_q <= nx_vmax;
      ln_gub_q  <= nx_gxs + nx_bg;
      rq_data_q <= nr_data;
      rq_slot_q <= nx_w4[3:2];
      rq_rot_q  <= nr_rot;
      rq_mask_q <= nr_msk;
    end
    // Stair pairs and descriptors: from the list constants at a begin, else prepared
    if (nx_step && bg_go) begin
      st_upj_q  <= bg_upj;
      st_upn_q  <= bg_upn;
      st_loj_q  <= bg_loj;
      st_lon_q  <= bg_lon;
      ds_uspx_q <= bg_uspx;
      ds_urot_q <= bg_urot;
      ds_uyb_q  <= bg_uyb;
      ds_umsk_q <= bg_umsk;
      ds_uv_q   <= (bg_upn != {PW{1'b0}});
      ds_lspx_q <= bg_lspx;
      ds_lrot_q <= bg_lrot;
      ds_lyb_q  <= bg_lyb;
      ds_lmsk_q <= bg_lmsk;
      ds_lv_q   <= (bg_lon != {PW{1'b0}});
    end else begin
      if (st_pairs) begin
        st_upj_q <= sx_upj;
        st_upn_q <= sx_upn;
        st_loj_q <= sx_loj;
        st_lon_q <= sx_lon;
      end
      if (st_desc) begin
        ds_uspx_q <= dx_uspx;
        ds_urot_q <= dx_urot;
        ds_uyb_q  <= dx_uyb;
        ds_umsk_q <= dx_umsk;
        ds_uv_q   <= (st_upn_q != {PW{1'b0}});
        ds_lspx_q <= dx_lspx;
        ds_lrot_q <= dx_lrot;
        ds_lyb_q  <= dx_lyb;
        ds_lmsk_q <= dx_lmsk;
        ds_lv_q   <= (st_lon_q != {PW{1'b0}});
      end
    end
    if (nx_step && bg_go) begin
      cl_gx_q   <= bg_gx;
      cl_gy_q   <= bg_gy;
      cl_par_q  <= bg_par;
      cl_m0_q   <= bg_m0;
      cl_klo_q  <= bg_klo;
      cl_kb_q   <= bg_kb;
      cl_jblo_q <= bg_jblo;
      cl_jbhi_q <= bg_jbhi;
      cl_llo_q  <= bg_llo;
      cl_lhi_q  <= bg_lhi;
      cl_ylo_q  <= $signed(bg_ylo);
      cl_yhi_q  <= $signed(bg_yhi);
    end
    if (!sc_busy_q && start && sc_adv) begin
      l1_gx_q   <= lc_gx[GW+:GW];
      l1_gy_q   <= lc_gy[GW+:GW];
      l1_par_q  <= lc_par[1];
      l1_m0_q   <= lc_m0[AW+:AW];
      l1_klo_q  <= lc_klo[AW+:AW];
      l1_kb_q   <= lc_kb[PW+1+:PW+1];
      l1_jblo_q <= lc_jblo[PW+:PW];
      l1_jbhi_q <= lc_jbhi[PW+:PW];
      l1_llo_q  <= lc_llo[AW+:AW];
      l1_lhi_q  <= lc_lhi[AW+:AW];
      l1_ylo_q  <= lc_ylo[AW+:AW];
      l1_yhi_q  <= lc_yhi[AW+:AW];
      l1_e0_q   <= lc_e0[EW+:EW];
      l1_w4_q   <= lc_w4[4+:4];
      l1_upj_q  <= lc_upj[PW+:PW];
      l1_upn_q  <= lc_upn[PW+:PW];
      l1_loj_q  <= lc_loj[PW+:PW];
      l1_lon_q  <= lc_lon[PW+:PW];
      l1_uspx_q <= lc_uspx[AW+:AW];
      l1_urot_q <= lc_urot[LNPE+:LNPE];
      l1_uyb_q  <= lc_uyb[AW+:AW];
      l1_umsk_q <= lc_umsk[NP+:NP];
      l1_lspx_q <= lc_lspx[AW+:AW];
      l1_lrot_q <= lc_lrot[LNPE+:LNPE];
      l1_lyb_q  <= lc_lyb[AW+:AW];
      l1_lmsk_q <= lc_lmsk[NP+:NP];
    end
  end

  // Response meta data: an SRD_LAT-stage pipeline that advances every cycle (responses come a
  // fixed number of cycles after the transfer, whether or not the scan stalls); stage d holds
  // the request transferred d + 1 cycles ago, marked by its due flag.
  wire rq_fire = rq_valid_q && req_ready;

  generate
    if (SRD_LAT == 1) begin : g_due1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rs_due_q <= 1'b0;
        else rs_due_q <= rq_fire;
      end
    end else begin : g_duen
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rs_due_q <= {SRD_LAT{1'b0}};
        else rs_due_q <= {rs_due_q[SRD_LAT-2:0], rq_fire};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rq_fire) begin
      rs_slot_q[0] <= rq_slot_q;
      rs_rot_q[0]  <= rq_rot_q;
      rs_mask_q[0] <= rq_mask_q;
    end
  end

  genvar d;
  generate
    for (d = 1; d < SRD_LAT; d = d + 1) begin : g_meta
      always @(posedge clk) begin
        if (rs_due_q[d-1]) begin
          rs_slot_q[d] <= rs_slot_q[d-1];
          rs_rot_q[d]  <= rs_rot_q[d-1];
          rs_mask_q[d] <= rs_mask_q[d-1];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Processing elements: PE p takes the candidate row v = p mod NPE of the line (first cycle),
  // or v = vmin + NPE on PE vmin mod NPE (second cycle of a line of NPE + 1 candidates).
  // ---------------------------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < NPE; p = p + 1) begin : g_pe
      localparam integer BASE = (p + SY) % NPE;  // array row of the lowest v of PE p
      localparam integer VOFS_INT = SY - BASE;
      localparam signed [VW-1:0] VOFS = $signed(VOFS_INT[VW-1:0]);
      wire [LNPE-1:0] ofs = p[LNPE-1:0] - ln_vmin_q[LNPE-1:0];
      wire signed [VW-1:0] v1 = ln_vmin_q + $signed({{(VW - LNPE) {1'b0}}, ofs});
      wire signed [VW-1:0] v2 = ln_vmin_q + V_NPE;
      wire signed [VW-1:0] v = sc_hold_q ? v2 : v1;
      wire hit = sc_hold_q ? (ln_vmin_q[LNPE-1:0] == p[LNPE-1:0]) : (v1 <= ln_vmax_q);
      wire signed [VW-1:0] vr = v + VOFS;  // NPE times the row choice
      wire signed [GW-1:0] vg = $signed({{(GW - VW) {v[VW-1]}}, v});
      wire signed [GW-1:0] gy = $signed(cl_gy_q);
      assign ev_act[p]       = sc_evc && sc_adv && hit;
      assign ev_idx[2*p+:2]  = vr[LNPE+1:LNPE];
      assign ev_gu[GW*p+:GW] = $unsigned(ln_gub_q + (vg <<< 1));
      assign ev_gv[GW*p+:GW] = $unsigned(gy + vg);
      wire vr_unused = &{1'b0, vr};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign busy       = sc_busy_q;
  assign done       = sc_lastc && sc_adv && !sc_more;
  assign list       = sc_list_q;
  assign req_valid  = rq_valid_q;
  assign req_data   = rq_data_q;
  assign wr_en      = rvalid && rs_due_q[SRD_LAT-1];
  assign wr_slot    = rs_slot_q[SRD_LAT-1];
  assign wr_rot     = rs_rot_q[SRD_LAT-1];
  assign wr_pair_en = rs_mask_q[SRD_LAT-1];
  assign step       = sc_busy_q && !sc_hold_q && (sc_s_q >= S_ZERO) && sc_adv;
  assign qb         = sc_w4_q - QB_OFS;
  assign par        = cl_par_q;
  assign tr_ev      = sc_evc && sc_adv;
  assign tr_first   = ln_first_q && !sc_hold_q;
  assign tr_last    = sc_lastc;

  wire sc_unused = &{1'b0, nr_spx[AW-1:SPX_W]};

endmodule
