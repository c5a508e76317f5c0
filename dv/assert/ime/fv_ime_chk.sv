// fv_ime_chk: bound checker of fv_ime (doc/ime.rst, checker). Streams src_ime_mb, ime_nbr_pq,
// ime_nbr_pr, ime_rfc_lease, ime_rfc_srd and ime_rfn_rec (doc/interfaces.rst, conventions):
// valid and data held until the transfer, no unknown control. One predictor query at a time;
// a subsampled response exactly SRD_LAT cycles after each request transfer; requests only while
// the scan runs under a granted lease, with every element inside the belt rows and, as far as
// the lease is wide enough, inside the lease columns; the record's list use, candidate flags,
// grid alignment, the belt clamp of each center, each candidate inside its window and the order
// of the best two (doc/algorithms-me.rst, search center, coarse search, best two).
module fv_ime_chk #(
  parameter int         SUBMB_W   = 8,
  parameter int         MBH_W     = 8,
  parameter int         NPR_W     = 8,
  parameter int         LSQ_W     = 8,
  parameter int         SRQ_W     = 8,
  parameter int         IRC_W     = 8,
  parameter int         SRD_LAT   = 1,     // subsampled read latency
  parameter int         NPE       = 16,    // elements per subsampled read
  // MB header fields (FV_MBH_*)
  parameter int         FT_LSB    = 0,
  parameter int         MBX_LSB   = 0,
  parameter int         MBX_W     = 8,
  parameter int         MBY_LSB   = 0,
  parameter int         MBY_W     = 8,
  parameter int         BTOP_LSB  = 0,
  parameter int         BTOP_W    = 10,
  // Record fields (FV_IRC_*; the MB header fields above are offset by MBH_LSB in the record)
  parameter int         MBH_LSB   = 0,
  parameter int         LUSE_LSB  = 0,
  parameter int         PMV_LSB   = 0,
  parameter int         CTR_LSB   = 0,
  parameter int         CVLD_LSB  = 2,
  parameter int         CMV_LSB   = 0,
  parameter int         CCOST_LSB = 0,
  // Request fields (FV_SRQ_*)
  parameter int         SPX_LSB   = 1,
  parameter int         SPX_W     = 10,
  parameter int         SPY_LSB   = 11,
  parameter int         SPY_W     = 11,
  // Encodings and geometry
  parameter logic [1:0] FTYPE_I   = 2'd0,
  parameter logic [1:0] FTYPE_P   = 2'd1,
  parameter logic [1:0] FTYPE_B   = 2'd2,
  parameter int         SX        = 32,    // P rhombus, grid units
  parameter int         SXB       = 16,    // B rectangle, grid units
  parameter int         SYB       = 8,
  parameter int         P_K       = 11,    // lease reach, tile columns
  parameter int         B_K       = 8,
  parameter int         P_ROWS    = 256,   // belt rows
  parameter int         B_ROWS    = 160,
  parameter int         P_CLAMP_X = 40,    // belt clamp limits, full-pel
  parameter int         P_CY_MIN  = 72,
  parameter int         P_CY_MAX  = 168,
  parameter int         B_CLAMP_X = 56,
  parameter int         B_CY_MIN  = 40,
  parameter int         B_CY_MAX  = 104
) (
  input logic               clk,
  input logic               rst_n,
  // src to ime
  input logic               src_ime_mb_valid,
  input logic               src_ime_mb_ready,
  input logic [SUBMB_W-1:0] src_ime_mb_data,
  // nbr
  input logic               ime_nbr_pq_valid,
  input logic               ime_nbr_pq_ready,
  input logic [  MBH_W-1:0] ime_nbr_pq_data,
  input logic               ime_nbr_pr_valid,
  input logic               ime_nbr_pr_ready,
  input logic [  NPR_W-1:0] ime_nbr_pr_data,
  // rfc
  input logic               ime_rfc_lease_valid,
  input logic               ime_rfc_lease_ready,
  input logic [  LSQ_W-1:0] ime_rfc_lease_data,
  input logic               ime_rfc_srd_valid,
  input logic               ime_rfc_srd_ready,
  input logic [  SRQ_W-1:0] ime_rfc_srd_data,
  input logic               ime_rfc_srd_rvalid,
  // rfn
  input logic               ime_rfn_rec_valid,
  input logic               ime_rfn_rec_ready,
  input logic [  IRC_W-1:0] ime_rfn_rec_data,
  // internal state of fv_ime
  input logic [        2:0] fe_state,             // front-end state (0 idle, 7 prepared)
  input logic [        1:0] en_state,             // engine state (1 scan)
  input logic               scan_busy,            // scan controller busy
  input logic [  MBH_W-1:0] scan_mbh              // header of the MB in the scan engine
);

  localparam int MVW = 14;  // MV component (FV_MV_W)
  localparam int CW = 20;  // cost (FV_COST_W)

  wire                pq_fire = ime_nbr_pq_valid && ime_nbr_pq_ready;
  wire                pr_fire = ime_nbr_pr_valid && ime_nbr_pr_ready;
  wire                ls_fire = ime_rfc_lease_valid && ime_rfc_lease_ready;
  wire                srd_fire = ime_rfc_srd_valid && ime_rfc_srd_ready;
  wire                rec_fire = ime_rfn_rec_valid && ime_rfn_rec_ready;
  wire  [        1:0] rec_luse = ime_rfn_rec_data[LUSE_LSB+:2];
  wire  [        3:0] rec_cvld = ime_rfn_rec_data[CVLD_LSB+:4];
  wire  [        1:0] rec_ft = ime_rfn_rec_data[MBH_LSB+FT_LSB+:2];
  wire                rec_bfr = (rec_ft == FTYPE_B[1:0]);

  // Predictor queries outstanding; leases granted whose record has not been handed on
  logic [        1:0] pq_cnt_q;
  logic [        2:0] ls_cnt_q;
  logic [SRD_LAT-1:0] srd_due_q;  // bit i: a request transfer i + 1 cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_cnt_q  <= '0;
      ls_cnt_q  <= '0;
      srd_due_q <= '0;
    end else begin
      pq_cnt_q  <= pq_cnt_q + {1'b0, pq_fire} - {1'b0, pr_fire};
      ls_cnt_q  <= ls_cnt_q + {2'b00, ls_fire} - {2'b00, rec_fire && (rec_luse != 2'b00)};
      srd_due_q <= SRD_LAT'({srd_due_q, srd_fire});
    end
  end

  // Signed fields of the record and the request
  function automatic int sfield(input logic [IRC_W-1:0] r, input int lsb);
    return int'(signed'(r[lsb+:MVW]));
  endfunction

  function automatic int imin(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Geometry of the scanned MB (requests) and of the MB of the record
  wire       scan_bfr = (scan_mbh[FT_LSB+:2] == FTYPE_B[1:0]);
  wire [0:0] srq_list = ime_rfc_srd_data[0];
  int        srq_mbx;
  int        srq_bt16;  // belt top of the request's list, MB rows
  int        srq_k;
  int        srq_rows;
  int        srq_spx;
  int        rec_mby;
  int        rec_bt16                                             [2];

  always_comb begin
    srq_mbx  = int'(scan_mbh[MBX_LSB+:MBX_W]);
    srq_bt16 = int'(signed'(scan_mbh[BTOP_LSB+int'(srq_list)*BTOP_W+:BTOP_W]));
    srq_k    = scan_bfr ? B_K : P_K;
    srq_rows = scan_bfr ? B_ROWS : P_ROWS;
    srq_spx  = int'(signed'(ime_rfc_srd_data[SPX_LSB+:SPX_W]));
    rec_mby  = int'(ime_rfn_rec_data[MBH_LSB+MBY_LSB+:MBY_W]);
    for (int l = 0; l < 2; l++) begin
      rec_bt16[l] = int'(signed'(ime_rfn_rec_data[MBH_LSB+BTOP_LSB+l*BTOP_W+:BTOP_W]));
    end
  end

  // Every element's pair row inside the list's belt rows (units of 8 luma rows)
  logic srq_rows_ok;
  always_comb begin
    int spy;
    srq_rows_ok = 1'b1;
    spy         = 0;
    for (int k = 0; k < NPE; k++) begin
      spy = int'(signed'(ime_rfc_srd_data[SPY_LSB+k*SPY_W+:SPY_W]));
      if (spy < 2 * srq_bt16 || spy > 2 * srq_bt16 + srq_rows / 8 - 1) srq_rows_ok = 1'b0;
    end
  end

  // Record: centers clamped into the belt, candidates inside their windows, best two ordered
  logic rec_ok_ctr;
  logic rec_ok_win;
  logic rec_ok_order;
  logic rec_ok_grid;
  always_comb begin
    int cx;
    int cy;
    int clx;
    int cymin;
    int cymax;
    int mx;
    int my;
    int du;
    int dv;
    rec_ok_ctr   = 1'b1;
    rec_ok_win   = 1'b1;
    rec_ok_order = 1'b1;
    rec_ok_grid  = 1'b1;
    mx           = 0;
    my           = 0;
    du           = 0;
    dv           = 0;
    for (int l = 0; l < 2; l++) begin
      cx    = sfield(ime_rfn_rec_data, CTR_LSB + 2 * MVW * l);
      cy    = sfield(ime_rfn_rec_data, CTR_LSB + 2 * MVW * l + MVW);
      clx   = rec_bfr ? B_CLAMP_X : P_CLAMP_X;
      cymin = rec_bfr ? B_CY_MIN : P_CY_MIN;
      cymax = rec_bfr ? B_CY_MAX : P_CY_MAX;
      if (rec_luse[l]) begin
        if ((cx & 15) != 0 || (cy & 15) != 0) rec_ok_grid = 1'b0;
        if (cx < -4 * clx || cx > 4 * clx) rec_ok_ctr = 1'b0;
        if (64 * rec_mby + cy < 64 * rec_bt16[l] + 4 * cymin ||
            64 * rec_mby + cy > 64 * rec_bt16[l] + 4 * cymax) begin
          rec_ok_ctr = 1'b0;
        end
        for (int k = 0; k < 2; k++) begin
          mx = sfield(ime_rfn_rec_data, CMV_LSB + 2 * MVW * (2 * l + k));
          my = sfield(ime_rfn_rec_data, CMV_LSB + 2 * MVW * (2 * l + k) + MVW);
          if ((mx & 15) != 0 || (my & 15) != 0) rec_ok_grid = 1'b0;
          du = (mx - cx) / 16;
          dv = (my - cy) / 16;
          if (du < 0) du = -du;
          if (dv < 0) dv = -dv;
          if (rec_bfr ? (du > SXB || dv > SYB) : (du + 2 * dv > SX)) rec_ok_win = 1'b0;
        end
        if (ime_rfn_rec_data[CCOST_LSB+(2*l)*CW+:CW] > ime_rfn_rec_data[CCOST_LSB+(2*l+1)*CW+:CW] ||
            ime_rfn_rec_data[CMV_LSB+(2*l)*2*MVW+:2*MVW] ==
            ime_rfn_rec_data[CMV_LSB+(2*l+1)*2*MVW+:2*MVW]) begin
          rec_ok_order = 1'b0;
        end
      end else begin
        if (ime_rfn_rec_data[PMV_LSB+l*2*MVW+:2*MVW] != '0 ||
            ime_rfn_rec_data[CTR_LSB+l*2*MVW+:2*MVW] != '0) begin
          rec_ok_grid = 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      src_ime_mb_valid,
      src_ime_mb_ready,
      ime_nbr_pq_valid,
      ime_nbr_pq_ready,
      ime_nbr_pr_valid,
      ime_nbr_pr_ready,
      ime_rfc_lease_valid,
      ime_rfc_lease_ready,
      ime_rfc_srd_valid,
      ime_rfc_srd_ready,
      ime_rfc_srd_rvalid,
      ime_rfn_rec_valid,
      ime_rfn_rec_ready,
      fe_state,
      en_state,
      scan_busy
    }
  ));
  a_data_known :
  assert property ((!ime_nbr_pq_valid || !$isunknown(
    ime_nbr_pq_data
  )) && (!ime_rfc_lease_valid || !$isunknown(
    ime_rfc_lease_data
  )) && (!ime_rfc_srd_valid || !$isunknown(
    ime_rfc_srd_data
  )) && (!ime_rfn_rec_valid || !$isunknown(
    ime_rfn_rec_data
  )));

  // Streams: valid and data held until the transfer (both directions are checked; a
  // violation by a neighbor unit is reported here as well)
  a_src_hold :
  assert property (src_ime_mb_valid && !src_ime_mb_ready |=> src_ime_mb_valid && $stable(
    src_ime_mb_data
  ));
  a_pq_hold :
  assert property (ime_nbr_pq_valid && !ime_nbr_pq_ready |=> ime_nbr_pq_valid && $stable(
    ime_nbr_pq_data
  ));
  a_pr_hold :
  assert property (ime_nbr_pr_valid && !ime_nbr_pr_ready |=> ime_nbr_pr_valid && $stable(
    ime_nbr_pr_data
  ));
  a_lease_hold :
  assert property (ime_rfc_lease_valid && !ime_rfc_lease_ready |=> ime_rfc_lease_valid && $stable(
    ime_rfc_lease_data
  ));
  a_srd_hold :
  assert property (ime_rfc_srd_valid && !ime_rfc_srd_ready |=> ime_rfc_srd_valid && $stable(
    ime_rfc_srd_data
  ));
  a_rec_hold :
  assert property (ime_rfn_rec_valid && !ime_rfn_rec_ready |=> ime_rfn_rec_valid && $stable(
    ime_rfn_rec_data
  ));

  // Predictor: one query at a time, a response only to a query
  a_pq_one :
  assert property (pq_cnt_q <= 2'd1);
  a_pr_after_pq :
  assert property (pr_fire |-> (pq_cnt_q == 2'd1));
  a_pq_not_while_open :
  assert property (ime_nbr_pq_valid |-> (pq_cnt_q == 2'd0));

  // Subsampled reads: a response exactly SRD_LAT cycles after each request transfer (the rule
  // binds rfc as well); requests only during a scan under a lease not yet handed on
  a_srd_rsp_timing :
  assert property (ime_rfc_srd_rvalid == srd_due_q[SRD_LAT-1]);
  a_srd_in_scan :
  assert property (ime_rfc_srd_valid |-> scan_busy && (ls_cnt_q != 3'd0));
  a_srd_list :
  assert property (ime_rfc_srd_valid && !scan_bfr |-> (srq_list == 1'b0));
  a_srd_rows :
  assert property (ime_rfc_srd_valid |-> srq_rows_ok);
  // Element 0 inside the lease, and the last element that the lease width allows
  a_srd_cols :
  assert property (ime_rfc_srd_valid |-> (srq_spx >= srq_mbx - srq_k) && (srq_spx + imin(
    NPE, 2 * srq_k + 1
  ) - 1 <= srq_mbx + srq_k));

  // Leases: the front end, the scan engine and the output register hold at most one MB each
  a_lease_count :
  assert property (ls_cnt_q <= 3'd3);
  a_lease_one_acquire :
  assert property (ime_rfc_lease_valid |-> (fe_state != 3'd0) && (fe_state != 3'd7));

  // Record: list use follows the frame type, candidates valid exactly for the used lists
  a_rec_luse :
  assert property (ime_rfn_rec_valid |->
                   ((rec_ft == FTYPE_I[1:0]) && (rec_luse == 2'b00)) ||
                   ((rec_ft == FTYPE_P[1:0]) && (rec_luse == 2'b01)) ||
                   ((rec_ft == FTYPE_B[1:0]) && (rec_luse == 2'b11)));
  a_rec_cvld :
  assert property (ime_rfn_rec_valid |-> rec_cvld == {{2{rec_luse[1]}}, {2{rec_luse[0]}}});
  a_rec_grid :
  assert property (ime_rfn_rec_valid |-> rec_ok_grid);
  a_rec_center :
  assert property (ime_rfn_rec_valid |-> rec_ok_ctr);
  a_rec_window :
  assert property (ime_rfn_rec_valid |-> rec_ok_win);
  a_rec_order :
  assert property (ime_rfn_rec_valid |-> rec_ok_order);

  // Engine: no scan outside the scan state
  a_scan_state :
  assert property (scan_busy |-> (en_state == 2'd1));

  wire chk_unused = &{1'b0, src_ime_mb_data, ime_nbr_pr_data, ime_rfc_lease_data};

endmodule
