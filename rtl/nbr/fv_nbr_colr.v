// fv_nbr_colr: colocated reads of B frames (doc/nbr.rst, colocated reads).
// Function: takes the MB commands of sch; for a B-frame MB allocates a slot of the colocated
//   buffer (16 records, fv_ram_1r1w) and issues the read of its 16-byte record at
//   COLR + 16 x (MBY x W + MBX) on client colr (product, index, address: three registered
//   stages); the read
//   data fills the slots in request order; fv_nbr_qry pops the head for the MB's context query.
// Latency: MB command at edge t, read request valid from edge t + 3; a record is readable
//   (col_head_ok) from the edge of its last beat; col_rdata the cycle after col_pop.
// Handshakes: sch_nbr_mbc and colr_mem_ar valid/ready (ready and valid from registers);
//   mem_colr_r_ready is constant 1 (the slot is reserved before the request).
// Reset: rst_n clears the stage valids and the pointers.
module fv_nbr_colr #(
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
  parameter integer FRAMES_IN_FLIGHT = 4
) (
  clk,
  rst_n,
  sch_ftab,
  sch_nbr_mbc_valid,
  sch_nbr_mbc_ready,
  sch_nbr_mbc_data,
  colr_mem_ar_valid,
  colr_mem_ar_ready,
  colr_mem_ar_data,
  mem_colr_r_valid,
  mem_colr_r_ready,
  mem_colr_r_data,
  mem_colr_r_last,
  col_head_ok,
  col_pop,
  col_rdata,
  col_head_tag,
  col_head_pos
);

  // Configuration constants under their CFG_* names for the derived-value include
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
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
  /* verilator lint_on UNUSEDPARAM */

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer REC_B = 16;  // colocated record bytes
  localparam integer REC_BEATS = REC_B / FV_MEM_BEAT_B;  // 1 / 2
  localparam [31:0] REC_LEN_U = REC_BEATS - 1;
  localparam [FV_MEM_LEN_W-1:0] REC_LEN = REC_LEN_U[FV_MEM_LEN_W-1:0];  // burst length - 1
  localparam integer SLOTS = 16;  // colocated buffer records
  localparam integer SLOT_AW = 4;
  localparam integer PTR_W = SLOT_AW + 1;  // slot pointer with wrap bit
  localparam integer IDX_W = FV_MBX_W + FV_MBY_W + 1;  // MB index MBY x W + MBX
  localparam [31:0] SLOTS_U = SLOTS;
  localparam [PTR_W-1:0] SLOTS_P = SLOTS_U[PTR_W-1:0];

  // Elaboration-time parameter checks
  generate
    if ((REC_BEATS != 1) && (REC_BEATS != 2)) begin : g_bad_beats
      $error("fv_nbr_colr: a record must be one or two beats");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Frame-parameter table (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  // MB commands (sch)
  input wire sch_nbr_mbc_valid;  // command offered
  output wire sch_nbr_mbc_ready;  // nbr takes it
  input wire [FV_MBH_W-1:0] sch_nbr_mbc_data;  // MB header
  // Client colr (mem)
  output wire colr_mem_ar_valid;  // read request offered
  input wire colr_mem_ar_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colr_mem_ar_data;  // request record FV_MRQ
  input wire mem_colr_r_valid;  // read beat
  output wire mem_colr_r_ready;  // always 1
  input wire [FV_MEM_DATA_W-1:0] mem_colr_r_data;  // beat data
  input wire mem_colr_r_last;  // last beat of the burst
  // Colocated buffer read (fv_nbr_qry)
  output wire col_head_ok;  // the head record is filled
  input wire col_pop;  // read and pop the head at this edge
  output wire [127:0] col_rdata;  // the popped record, the cycle after col_pop
  // Head slot identity (bound checker)
  output wire [FV_TAG_W-1:0] col_head_tag;  // TAG of the head slot's MB
  output wire [FV_POS_W-1:0] col_head_pos;  // POS of the head slot's MB

  // ---------------------------------------------------------------- slot pointers
  reg  [PTR_W-1:0] alloc_ptr_q;  // next slot to allocate (MB command order)
  reg  [PTR_W-1:0] fill_ptr_q;  // next slot to fill (read data order)
  reg  [PTR_W-1:0] head_ptr_q;  // head slot (context query order)
  reg              cmd_s0_q;  // address stage 0 holds a B-frame command
  reg              cmd_s1_q;  // address stage 1 valid
  reg              cmd_s2_q;  // address stage 2 valid
  reg              ar_valid_q;  // read request register valid

  wire [PTR_W-1:0] used = alloc_ptr_q - head_ptr_q;
  wire             slot_free = (used != SLOTS_P);

  // Ready from registers only: a free slot and a free first address stage (stage 0 always
  // moves on when stage 1 is empty).
  assign sch_nbr_mbc_ready = slot_free && (!cmd_s0_q || !cmd_s1_q);

  wire mbc_fire = sch_nbr_mbc_valid && sch_nbr_mbc_ready;
  wire mbc_is_b = (sch_nbr_mbc_data[FV_MBH_FT_LSB+:FV_MBH_FT_W] == FV_FTYPE_B);
  wire alloc = mbc_fire && mbc_is_b;
  wire rec_done = mem_colr_r_valid && mem_colr_r_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= {PTR_W{1'b0}};
      fill_ptr_q  <= {PTR_W{1'b0}};
      head_ptr_q  <= {PTR_W{1'b0}};
    end else begin
      if (alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (rec_done) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (col_pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
    end
  end

  assign col_head_ok = (fill_ptr_q != head_ptr_q);

  // Identity of every slot (for the bound checker)
  reg [FV_TAG_W-1:0] slot_tag_q[0:SLOTS-1];
  reg [FV_POS_W-1:0] slot_pos_q[0:SLOTS-1];

  always @(posedge clk) begin
    if (alloc) begin
      slot_tag_q[alloc_ptr_q[SLOT_AW-1:0]] <= sch_nbr_mbc_data[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
      slot_pos_q[alloc_ptr_q[SLOT_AW-1:0]] <= sch_nbr_mbc_data[FV_MBH_POS_LSB+:FV_MBH_POS_W];
    end
  end

  assign col_head_tag = slot_tag_q[head_ptr_q[SLOT_AW-1:0]];
  assign col_head_pos = slot_pos_q[head_ptr_q[SLOT_AW-1:0]];

  // Table entry of a tag (4:1 multiplexer)
  function [FV_FTB_W-1:0] ftb_of;
    input [FV_TAG_N*FV_FTB_W-1:0] tab;
    input [FV_TAG_W-1:0] tag;
    integer t;
    begin
      ftb_of = tab[0+:FV_FTB_W];
      for (t = 1; t < FV_TAG_N; t = t + 1) begin
        if (tag == t[FV_TAG_W-1:0]) begin
          ftb_of = tab[t*FV_FTB_W+:FV_FTB_W];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- address pipeline
  reg [FV_TAG_W-1:0] s0_tag_q;  // stage 0: command fields
  reg [FV_CH_W-1:0] s0_ch_q;
  reg [FV_MBX_W-1:0] s0_mbx_q;
  reg [FV_MBY_W-1:0] s0_mby_q;
  reg [FV_TAG_W-1:0] s1_tag_q;  // stage 1: row product
  reg [FV_CH_W-1:0] s1_ch_q;
  reg [FV_MBX_W-1:0] s1_mbx_q;
  reg [IDX_W-1:0] s1_prod_q;
  reg [FV_TAG_W-1:0] s2_tag_q;  // stage 2: MB index
  reg [FV_CH_W-1:0] s2_ch_q;
  reg [IDX_W-1:0] s2_idx_q;
  reg [FV_MRQ_W-1:0] ar_data_q;  // request register

  wire [FV_FTB_W-1:0] s0_ent = ftb_of(sch_ftab, s0_tag_q);
  wire [FV_FTB_W-1:0] s2_ent = ftb_of(sch_ftab, s2_tag_q);
  wire [FV_MBX_W:0] s0_w = {1'b0, s0_ent[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W]} + 1'b1;
  wire [IDX_W-1:0] s0_prod = {{(IDX_W - FV_MBY_W) {1'b0}}, s0_mby_q} *
    {{(IDX_W - FV_MBX_W - 1) {1'b0}}, s0_w};
  wire [IDX_W-1:0] s1_idx = s1_prod_q + {{(IDX_W - FV_MBX_W) {1'b0}}, s1_mbx_q};
  wire [FV_MEM_ADDR_W-1:0] s2_addr = s2_ent[FV_FTB_COLR_LSB+:FV_FTB_COLR_W] +
    {{(FV_MEM_ADDR_W - IDX_W - 4) {1'b0}}, s2_idx_q, 4'h0};

  wire ar_fire = ar_valid_q && colr_mem_ar_ready;
  wire s2_move = cmd_s2_q && (!ar_valid_q || ar_fire);
  wire s1_move = cmd_s1_q && (!cmd_s2_q || s2_move);
  wire s0_move = cmd_s0_q && (!cmd_s1_q || s1_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s0_q   <= 1'b0;
      cmd_s1_q   <= 1'b0;
      cmd_s2_q   <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      cmd_s0_q   <= alloc || (cmd_s0_q && !s0_move);
      cmd_s1_q   <= s0_move || (cmd_s1_q && !s1_move);
      cmd_s2_q   <= s1_move || (cmd_s2_q && !s2_move);
      ar_valid_q <= s2_move || (ar_valid_q && !ar_fire);
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      s0_tag_q <= sch_nbr_mbc_data[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
      s0_ch_q  <= sch_nbr_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W];
      s0_mbx_q <= sch_nbr_mbc_data[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
      s0_mby_q <= sch_nbr_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
    end
  end

  always @(posedge clk) begin
    if (s0_move) begin
      s1_tag_q  <= s0_tag_q;
      s1_ch_q   <= s0_ch_q;
      s1_mbx_q  <= s0_mbx_q;
      s1_prod_q <= s0_prod;
    end
  end

  always @(posedge clk) begin
    if (s1_move) begin
      s2_tag_q <= s1_tag_q;
      s2_ch_q  <= s1_ch_q;
      s2_idx_q <= s1_idx;
    end
  end

  always @(posedge clk) begin
    if (s2_move) begin
      ar_data_q <= {FV_CLI_COLR, 1'b1, s2_tag_q, s2_ch_q, REC_LEN, s2_addr};
    end
  end

  assign colr_mem_ar_valid = ar_valid_q;
  assign colr_mem_ar_data  = ar_data_q;

  // ---------------------------------------------------------------- read data, buffer
  wire [127:0] rec_wdata;

  generate
    if (REC_BEATS == 1) begin : g_one_beat
      assign rec_wdata = mem_colr_r_data[127:0];
    end else begin : g_two_beats
      reg [FV_MEM_DATA_W-1:0] beat0_q;  // first (low) beat of the record

      always @(posedge clk) begin
        if (mem_colr_r_valid && !mem_colr_r_last) begin
          beat0_q <= mem_colr_r_data;
        end
      end

      assign rec_wdata = {mem_colr_r_data, beat0_q};
    end
  endgenerate

  assign mem_colr_r_ready = 1'b1;

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (SLOTS),
    .ADDR_W(SLOT_AW)
  ) u_col_ram (
    .clk    (clk),
    .wr_en  (rec_done),
    .wr_addr(fill_ptr_q[SLOT_AW-1:0]),
    .wr_data(rec_wdata),
    .rd_en  (col_pop),
    .rd_addr(head_ptr_q[SLOT_AW-1:0]),
    .rd_data(col_rdata)
  );

  // Deliberately unread: the table entry's other fields and the header fields not needed
  wire unused_ent = ^{s0_ent, s2_ent, sch_nbr_mbc_data};

endmodule
