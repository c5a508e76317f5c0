// fv_md_fin: entry of mode decision's F sub-stage (doc/md.rst, F: candidates, Entry and
//   Context): the fme to md buffers (FMB source, FMR results), the header stream, the copy of
//   the source into F's registers and into the F to L buffer half, the fme release, the
//   coding-final scoreboard wait and the context query and response, one MB ahead.
// Function: the header is taken when F is free (md_fin_free); in cycles 1..24 after the header
//   transfer the 24 FMB words are read (data one cycle later into the source registers and the
//   FLB write port), in cycles 1..9 the nine FMR entries; fme_md_rel pulses in cycle 26. The
//   context machine serves the MB held while its context is not in, else the header fme offers
//   next (held by fme until its transfer), when md_fin_cx_ok: it waits for DEPV = 0 or
//   nbr_sb_cf_nxt[TAG] > DEP, offers md_nbr_cq with the MBH and captures the response into that
//   MB's context register. md_fin_mb_valid rises when the copy and the context are both
//   complete and stays high until md_fin_done, which frees F for the next header.
// Latency: md_fin_mb_valid at cycle 27 at the earliest (context in before the copy ends).
// Handshakes: fme_md_hdr, md_nbr_cq, md_nbr_cr streams of doc/interfaces.rst (valids and data
//   from registers; ready from registers only); fme_md_rel one pulse per header.
// Reset: rst_n resets state, counters, halves and valids; data registers load with enables.
module fv_md_fin #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1
) (
  clk,
  rst_n,
  fme_md_wr_en,
  fme_md_wr_half,
  fme_md_wr_addr,
  fme_md_wr_data,
  fme_md_rw_en,
  fme_md_rw_half,
  fme_md_rw_addr,
  fme_md_rw_data,
  fme_md_hdr_valid,
  fme_md_hdr_ready,
  fme_md_hdr_data,
  fme_md_rel,
  nbr_sb_cf_nxt,
  md_nbr_cq_valid,
  md_nbr_cq_ready,
  md_nbr_cq_data,
  md_nbr_cr_valid,
  md_nbr_cr_ready,
  md_nbr_cr_data,
  md_fin_flb_wr_en,
  md_fin_flb_wr_addr,
  md_fin_flb_wr_data,
  md_fin_mb_valid,
  md_fin_src_valid,
  md_fin_cr_take,
  md_fin_nxt_valid,
  md_fin_cx_ok,
  md_fin_cx_take,
  md_fin_cx_mbh,
  md_fin_hdr,
  md_fin_src,
  md_fin_fmr,
  md_fin_ctx,
  md_fin_done
);

  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  localparam integer CFG_FME_EN = FME_EN;

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // fme to md buffers (FMB source words, FMR result entries)
  input wire fme_md_wr_en;  // FMB write strobe
  input wire fme_md_wr_half;  // FMB half
  input wire [FV_FMB_AW-1:0] fme_md_wr_addr;  // FMB word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] fme_md_wr_data;  // FMB word data
  input wire fme_md_rw_en;  // FMR write strobe
  input wire fme_md_rw_half;  // FMR half
  input wire [FV_FMR_AW-1:0] fme_md_rw_addr;  // FMR entry (pidx)
  input wire [FV_FMR_W-1:0] fme_md_rw_data;  // FMR entry data
  // fme to md header and release
  input wire fme_md_hdr_valid;  // header offered
  output wire fme_md_hdr_ready;  // F free
  input wire [FV_FMH_W-1:0] fme_md_hdr_data;  // FV_FMH
  output reg fme_md_rel;  // release of the oldest half (one cycle)
  // Coding-final scoreboard and context query
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // coding-final count per tag
  output reg md_nbr_cq_valid;  // context query offered
  input wire md_nbr_cq_ready;  // nbr takes the query
  output wire [FV_MBH_W-1:0] md_nbr_cq_data;  // MBH
  input wire md_nbr_cr_valid;  // context response offered
  output wire md_nbr_cr_ready;  // response taken
  input wire [FV_NCR_W-1:0] md_nbr_cr_data;  // FV_NCR
  // Source copy into the F to L buffer (FLB words 0..23 of the MB's half, FV_SRCW layout)
  output reg md_fin_flb_wr_en;  // write strobe
  output reg [FV_SRCW_AW-1:0] md_fin_flb_wr_addr;  // word
  output reg [FV_BUF_W-1:0] md_fin_flb_wr_data;  // data
  // The MB in F
  output reg md_fin_mb_valid;  // source, results and context present
  output wire md_fin_src_valid;  // source copy complete (the FLB half holds the source)
  output wire md_fin_cr_take;  // the MB in F's context response is taken (md_nbr_cr_data)
  // Context look-ahead
  input wire md_fin_nxt_valid;  // fme offers the next header (fme_md_hdr_data, held by fme)
  input wire md_fin_cx_ok;  // a response may start the chroma reads of its MB
  output wire md_fin_cx_take;  // a context response is taken (any MB)
  output wire [FV_MBH_W-1:0] md_fin_cx_mbh;  // MBH of the MB of the context machine
  output wire [FV_FMH_W-1:0] md_fin_hdr;  // FV_FMH of the MB
  output wire [FV_SRCW_N*FV_BUF_W-1:0] md_fin_src;  // source, word w at [128 w +: 128]
  output wire [FV_FMR_ENTRIES*FV_FMR_W-1:0] md_fin_fmr;  // FMR entry e at [e FV_FMR_W +: ...]
  output wire [FV_NCR_W-1:0] md_fin_ctx;  // FV_NCR of the MB
  input wire md_fin_done;  // F has finished the MB (one cycle); frees F

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1))) begin : g_bad_cfg
      $error("fv_md_fin: configuration parameters out of range");
    end
  endgenerate

  localparam integer TW = 5;  // copy counter, cycles 1..26
  localparam [TW-1:0] T_SRC_LAST = 5'd24;  // last FMB read
  localparam [TW-1:0] T_FMR_LAST = 5'd9;  // last FMR read
  localparam [TW-1:0] T_REL = 5'd26;  // fme release
  // States
  localparam [1:0] ST_FREE = 2'd0;  // waiting for a header
  localparam [1:0] ST_LOAD = 2'd1;  // copy and context in progress
  localparam [1:0] ST_HOLD = 2'd2;  // MB present until md_fin_done
  // Context machine states
  localparam [1:0] CX_IDLE = 2'd0;  // no query in progress
  localparam [1:0] CX_WAIT = 2'd1;  // scoreboard wait
  localparam [1:0] CX_QRY = 2'd2;  // query offered
  localparam [1:0] CX_RSP = 2'd3;  // waiting for the response

  // ---------------------------------------------------------------------------------------
  // Buffers: FMB 2 x 32 words (half at address bit 5), FMR 2 x 16 entries (half at bit 4)
  // ---------------------------------------------------------------------------------------
  reg                 md_fin_rh_q;  // half of the MB being read
  reg                 md_fin_rd_en;
  reg  [      TW-1:0] md_fin_t_q;
  wire [FV_BUF_W-1:0] md_fin_fmb_rd;
  wire [FV_FMR_W-1:0] md_fin_fmr_rd;
  wire [      TW-1:0] md_fin_ra = md_fin_t_q - 5'd1;  // word or entry read this cycle

  fv_ram_1r1w #(
    .WIDTH (FV_BUF_W),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_fmb (
    .clk    (clk),
    .wr_en  (fme_md_wr_en),
    .wr_addr({fme_md_wr_half, fme_md_wr_addr}),
    .wr_data(fme_md_wr_data),
    .rd_en  (md_fin_rd_en),
    .rd_addr({md_fin_rh_q, md_fin_ra}),
    .rd_data(md_fin_fmb_rd)
  );

  fv_ram_1r1w #(
    .WIDTH (FV_FMR_W),
    .DEPTH (32),
    .ADDR_W(5)
  ) u_fmr (
    .clk    (clk),
    .wr_en  (fme_md_rw_en),
    .wr_addr({fme_md_rw_half, fme_md_rw_addr}),
    .wr_data(fme_md_rw_data),
    .rd_en  (md_fin_rd_en && (md_fin_t_q <= T_FMR_LAST)),
    .rd_addr({md_fin_rh_q, md_fin_ra[3:0]}),
    .rd_data(md_fin_fmr_rd)
  );

  // ---------------------------------------------------------------------------------------
  // Control: header, copy counter, release
  // ---------------------------------------------------------------------------------------
  reg  [         1:0] md_fin_st_q;
  reg  [         1:0] md_fin_cx_q;
  reg                 md_fin_ccv_q;  // context of the MB held is in md_fin_ctx_q
  reg  [FV_FMH_W-1:0] md_fin_hdr_q;
  wire                md_fin_hdr_fire = fme_md_hdr_valid && fme_md_hdr_ready;
  wire                md_fin_copy_end = (md_fin_st_q == ST_LOAD) && (md_fin_t_q == T_REL);

  assign fme_md_hdr_ready = (md_fin_st_q == ST_FREE);
  // The copy's last FLB write is in cycle 25; the counter rests at T_REL + 1 once it is done
  assign md_fin_src_valid = (md_fin_st_q == ST_HOLD) ||
      ((md_fin_st_q == ST_LOAD) && (md_fin_t_q == T_REL + 5'd1));
  assign md_fin_hdr = md_fin_hdr_q;

  always @* begin
    md_fin_rd_en = (md_fin_st_q == ST_LOAD) && (md_fin_t_q >= 5'd1) && (md_fin_t_q <= T_SRC_LAST);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fin_st_q     <= ST_FREE;
      md_fin_t_q      <= {TW{1'b0}};
      md_fin_rh_q     <= 1'b0;
      fme_md_rel      <= 1'b0;
      md_fin_mb_valid <= 1'b0;
    end else begin
      fme_md_rel <= 1'b0;
      case (md_fin_st_q)
        ST_FREE: begin
          if (md_fin_hdr_fire) begin
            md_fin_st_q <= ST_LOAD;
            md_fin_t_q  <= 5'd1;
          end
        end
        ST_LOAD: begin
          // The counter stops at T_REL + 1 (copy complete) until the context is present
          if (md_fin_t_q <= T_REL) begin
            md_fin_t_q <= md_fin_t_q + 5'd1;
          end
          if (md_fin_copy_end) begin
            fme_md_rel  <= 1'b1;
            md_fin_rh_q <= !md_fin_rh_q;
          end
          // Present from the cycle after both are complete: the context with its response
          // transfer (captured at the same edge) or earlier
          if ((md_fin_t_q == T_REL + 5'd1) && (md_fin_ccv_q || md_fin_cr_take)) begin
            md_fin_st_q     <= ST_HOLD;
            md_fin_mb_valid <= 1'b1;
          end
        end
        ST_HOLD: begin
          if (md_fin_done) begin
            md_fin_st_q     <= ST_FREE;
            md_fin_mb_valid <= 1'b0;
          end
        end
        default: md_fin_st_q <= ST_FREE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (md_fin_hdr_fire) begin
      md_fin_hdr_q <= fme_md_hdr_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Copy: source registers, FLB writes, FMR entries
  // ---------------------------------------------------------------------------------------
  reg                md_fin_rv_q;  // read data valid
  reg [      TW-1:0] md_fin_rw_q;  // word read in the previous cycle
  reg [FV_BUF_W-1:0] md_fin_src_q                                    [     0:FV_SRCW_N-1];
  reg [FV_FMR_W-1:0] md_fin_fmr_q                                    [0:FV_FMR_ENTRIES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fin_rv_q      <= 1'b0;
      md_fin_flb_wr_en <= 1'b0;
    end else begin
      md_fin_rv_q      <= md_fin_rd_en;
      md_fin_flb_wr_en <= md_fin_rv_q;
    end
  end

  always @(posedge clk) begin
    if (md_fin_rd_en) begin
      md_fin_rw_q <= md_fin_ra;
    end
    if (md_fin_rv_q) begin
      md_fin_src_q[md_fin_rw_q] <= md_fin_fmb_rd;
      md_fin_flb_wr_addr        <= md_fin_rw_q;
      md_fin_flb_wr_data        <= md_fin_fmb_rd;
      if (md_fin_rw_q <= T_FMR_LAST - 5'd1) begin
        md_fin_fmr_q[md_fin_rw_q[3:0]] <= md_fin_fmr_rd;
      end
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < FV_SRCW_N; gw = gw + 1) begin : g_src
      assign md_fin_src[gw*FV_BUF_W +: FV_BUF_W] = md_fin_src_q[gw];
    end
    for (gw = 0; gw < FV_FMR_ENTRIES; gw = gw + 1) begin : g_fmr
      assign md_fin_fmr[gw*FV_FMR_W +: FV_FMR_W] = md_fin_fmr_q[gw];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Context: the MB held (while its context is not in) or the next header; scoreboard wait,
  // query, response into that MB's context register
  // ---------------------------------------------------------------------------------------
  reg                    md_fin_ncv_q;  // context of the next header is in md_fin_nctx_q
  reg                    md_fin_cxn_q;  // the machine serves the next header
  reg     [FV_MBH_W-1:0] md_fin_cxmbh_q;  // MBH of the MB the machine serves
  reg     [FV_NCR_W-1:0] md_fin_ctx_q;
  reg     [FV_NCR_W-1:0] md_fin_nctx_q;
  wire    [FV_MBH_W-1:0] md_fin_mbh = md_fin_hdr_q[FV_FMH_MBH_LSB+:FV_FMH_MBH_W];
  wire    [FV_MBH_W-1:0] md_fin_nmbh = fme_md_hdr_data[FV_FMH_MBH_LSB+:FV_FMH_MBH_W];
  wire    [FV_TAG_W-1:0] md_fin_tag = md_fin_cxmbh_q[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire                   md_fin_depv = md_fin_cxmbh_q[FV_MBH_DEPV_LSB];
  wire    [FV_POS_W-1:0] md_fin_dep = md_fin_cxmbh_q[FV_MBH_DEP_LSB+:FV_MBH_DEP_W];
  reg     [  FV_POS_W:0] md_fin_sbc;
  integer                kt;
  always @* begin
    md_fin_sbc = nbr_sb_cf_nxt[0+:FV_POS_W+1];
    for (kt = 1; kt < FV_TAG_N; kt = kt + 1) begin
      if (md_fin_tag == kt[FV_TAG_W-1:0]) begin
        md_fin_sbc = nbr_sb_cf_nxt[kt*(FV_POS_W+1)+:FV_POS_W+1];
      end
    end
  end
  wire md_fin_sb_ok = !md_fin_depv || (md_fin_sbc > {1'b0, md_fin_dep});
  // The MB held needs its context from its header transfer until the context is in; the next
  // header is served only once the MB held has its context (one query per MB, coding order)
  wire md_fin_cur_need = (md_fin_st_q != ST_FREE) && !md_fin_ccv_q;
  wire md_fin_nxt_need = (md_fin_st_q != ST_FREE) && md_fin_ccv_q && md_fin_nxt_valid &&
      !md_fin_ncv_q;
  wire md_fin_take = md_nbr_cr_valid && md_nbr_cr_ready;
  // A header taken while its own query is in progress continues as the MB held
  wire md_fin_take_nxt = md_fin_take && md_fin_cxn_q && !md_fin_hdr_fire;

  assign md_nbr_cq_data  = md_fin_cxmbh_q;
  assign md_nbr_cr_ready = (md_fin_cx_q == CX_RSP);
  assign md_fin_cr_take  = md_fin_take && !md_fin_take_nxt;
  assign md_fin_cx_take  = md_fin_take;
  assign md_fin_cx_mbh   = md_fin_cxmbh_q;
  assign md_fin_ctx      = md_fin_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fin_cx_q     <= CX_IDLE;
      md_fin_cxn_q    <= 1'b0;
      md_nbr_cq_valid <= 1'b0;
    end else begin
      if (md_fin_hdr_fire) begin
        md_fin_cxn_q <= 1'b0;
      end
      case (md_fin_cx_q)
        CX_IDLE: begin
          if (md_fin_cx_ok && md_fin_cur_need && !md_fin_hdr_fire) begin
            md_fin_cx_q  <= CX_WAIT;
            md_fin_cxn_q <= 1'b0;
          end else if (md_fin_cx_ok && md_fin_nxt_need && !md_fin_hdr_fire) begin
            md_fin_cx_q  <= CX_WAIT;
            md_fin_cxn_q <= 1'b1;
          end
        end
        CX_WAIT: begin
          if (md_fin_sb_ok) begin
            md_fin_cx_q     <= CX_QRY;
            md_nbr_cq_valid <= 1'b1;
          end
        end
        CX_QRY: begin
          if (md_nbr_cq_ready) begin
            md_fin_cx_q     <= CX_RSP;
            md_nbr_cq_valid <= 1'b0;
          end
        end
        default: begin
          if (md_nbr_cr_valid) begin
            md_fin_cx_q <= CX_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((md_fin_cx_q == CX_IDLE) && md_fin_cx_ok && !md_fin_hdr_fire) begin
      if (md_fin_cur_need) begin
        md_fin_cxmbh_q <= md_fin_mbh;
      end else if (md_fin_nxt_need) begin
        md_fin_cxmbh_q <= md_fin_nmbh;
      end
    end
  end

  // Context presence: the next header's context becomes the held MB's at its transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fin_ccv_q <= 1'b0;
      md_fin_ncv_q <= 1'b0;
    end else if (md_fin_hdr_fire) begin
      md_fin_ccv_q <= md_fin_ncv_q || md_fin_take;
      md_fin_ncv_q <= 1'b0;
    end else begin
      if (md_fin_cr_take) begin
        md_fin_ccv_q <= 1'b1;
      end
      if (md_fin_take_nxt) begin
        md_fin_ncv_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (md_fin_hdr_fire && md_fin_ncv_q) begin
      md_fin_ctx_q <= md_fin_nctx_q;
    end else if (md_fin_cr_take) begin
      md_fin_ctx_q <= md_nbr_cr_data;
    end
    if (md_fin_take_nxt) begin
      md_fin_nctx_q <= md_nbr_cr_data;
    end
  end

endmodule
