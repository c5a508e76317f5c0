// fv_fme_win: 14 x 14 integer window of one 8x8 block from the region banks (doc/fme.rst,
//   block windows).
// Function: for a window at (u0, v0) of region REG of a half (0 <= u0, v0 <= 18), reads the
//   region's block rows v0 / B .. (v0 + 13) / B (B = RD_BLK) from the NBS = 32 / B banks at
//   once (only the banks holding columns u0 .. u0 + 13: one read enable per bank), one row per
//   cycle at address {half, REG, by}, keeps the returned rows (32 columns by B pixel rows
//   each), then selects window rows (v0 mod B) + 0 .. 13 and columns u0 + 0 .. 13.
// Latency: NR reads (1 or 2 for B = 16, 2 or 3 for B = 8) in the cycles after the request
//   transfer, the capture of each row one cycle after its read, then the row select and the
//   column select: out_valid pulses NR + 4 cycles after the transfer cycle. in_ready is high
//   while no read is issued and in the cycle of the last read: a new window every NR cycles
//   (at most 2 / 3); the capture slots of a window are written only after the previous
//   window's rows have been selected.
// Handshakes: in_valid/in_ready request; the bank read port has a latency of one cycle and no
//   back-pressure. Reset: rst_n clears the state and out_valid; datapath registers have
//   enables.
module fv_fme_win #(
  parameter integer RD_BLK = 16,  // block read side FV_RD_BLK (16 or 8)
  parameter integer TAG_W  = 8    // caller's information carried with the window
) (
  // Clock and reset
  input  wire                                    clk,         // clock
  input  wire                                    rst_n,       // reset, active low, asynchronous
  // Request
  input  wire                                    in_valid,    // window requested
  output wire                                    in_ready,    // idle
  input  wire                                    in_half,     // buffer half
  input  wire [                             1:0] in_reg,      // region
  input  wire [                             4:0] in_u0,       // window left column in the region
  input  wire [                             4:0] in_v0,       // window top row in the region
  input  wire [                       TAG_W-1:0] in_tag,      // carried to the output
  // Region bank reads (all banks, one address)
  output wire                                    rd_en,       // read strobe (the reader's)
  output wire [                 (32/RD_BLK)-1:0] rd_bank_en,  // bank b read: b holds columns
  output wire [1+2+((RD_BLK == 16) ? 1 : 2)-1:0] rd_addr,     // {half, region, block row}
  input  wire [ (32/RD_BLK)*RD_BLK*RD_BLK*8-1:0] rd_data,     // bank b at [b BRD_W +: BRD_W]
  // Window out
  output reg                                     out_valid,   // window valid (one cycle)
  output reg  [                     14*14*8-1:0] out_win,     // pixel (c, r) at [8 (14 r + c) +: 8]
  output reg  [                       TAG_W-1:0] out_tag
);

  localparam integer B = RD_BLK;
  localparam integer NBS = 32 / B;  // banks, block columns of a region
  localparam integer BYW = (B == 16) ? 1 : 2;  // block row index width
  localparam integer LB = (B == 16) ? 4 : 3;  // log2 B
  localparam integer BW = B * B * 8;  // bits of a block
  localparam integer NS = (B == 16) ? 2 : 3;  // row slots (the most block rows a window spans)
  localparam integer RB = NS * B;  // pixel rows held
  localparam integer ROWW = 32 * 8;  // bits of a 32-pixel row
  localparam [1:0] WS_IDLE = 2'd0;
  localparam [1:0] WS_READ = 2'd1;  // issuing reads

  generate
    if ((RD_BLK != 16 && RD_BLK != 8) || TAG_W < 1) begin : g_bad_cfg
      initial $fatal(1, "fv_fme_win: RD_BLK must be 16 or 8, TAG_W at least 1");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Request and read sequencer
  // ---------------------------------------------------------------------------------------------
  reg  [      1:0] ws_st;
  reg  [      1:0] ws_k;  // reads issued
  reg  [      1:0] ws_last;  // index of the last read
  reg  [  BYW-1:0] ws_by0;  // first block row
  reg              ws_half;
  reg  [      1:0] ws_reg;
  reg  [      4:0] ws_u0;
  reg  [   LB-1:0] ws_vr;  // first window row within the first block row
  reg  [TAG_W-1:0] ws_tag;
  reg  [  NBS-1:0] ws_need;  // banks holding window columns u0 .. u0 + 13
  wire             ws_take = in_valid && in_ready;
  wire [      4:0] in_v1 = in_v0 + 5'd13;  // last window row
  wire [  BYW-1:0] in_by0 = in_v0[4:LB];
  wire [  BYW-1:0] in_by1 = in_v1[4:LB];
  wire [  BYW-1:0] in_nrm1 = in_by1 - in_by0;  // reads minus one
  // bank b (columns B b .. B b + B - 1) is needed when u0 <= B b + B - 1 and u0 + 13 >= B b
  wire [      5:0] in_u1 = {1'b0, in_u0} + 6'd13;  // last window column
  wire [  NBS-1:0] in_need;
  genvar gn;
  generate
    for (gn = 0; gn < NBS; gn = gn + 1) begin : g_need
      localparam integer C0I = B * gn;
      localparam integer C1I = B * gn + B - 1;
      localparam [5:0] C0 = C0I[5:0];
      localparam [5:0] C1 = C1I[5:0];
      wire right_of_left;  // the window's last column is at or right of the bank's first
      wire left_of_right;  // the window's first column is at or left of the bank's last
      if (gn == 0) begin : g_first
        assign right_of_left = 1'b1;
      end else begin : g_inner_l
        assign right_of_left = (in_u1 >= C0);
      end
      if (gn == NBS - 1) begin : g_last
        assign left_of_right = 1'b1;
      end else begin : g_inner_r
        assign left_of_right = ({1'b0, in_u0} <= C1);
      end
      assign in_need[gn] = right_of_left && left_of_right;
    end
  endgenerate
  wire ws_rd_last = (ws_st == WS_READ) && (ws_k == ws_last);

  assign in_ready   = (ws_st == WS_IDLE) || ws_rd_last;
  assign rd_en      = (ws_st == WS_READ);
  // A bank is read only when the window covers some of its B columns: the enables differ per
  // bank, and each drives only its own bank's RAM macros
  assign rd_bank_en = {NBS{rd_en}} & ws_need;
  assign rd_addr    = {ws_half, ws_reg, ws_by0 + ws_k[BYW-1:0]};

  // capture, row-select and column-select valid bits
  reg             cp_valid;  // rd_data holds the read of slot cp_k
  reg [      1:0] cp_k;
  reg             cp_last;
  reg             cb_done;  // cp_buf holds every row of the window
  reg             rs_valid;  // rows selected
  // window parameters carried with the stages
  reg [   LB-1:0] p1_vr;  // capture stage
  reg [      4:0] p1_u0;
  reg [TAG_W-1:0] p1_tag;
  reg [   LB-1:0] p2_vr;  // rows complete
  reg [      4:0] p2_u0;
  reg [TAG_W-1:0] p2_tag;
  reg [      4:0] p3_u0;  // rows selected
  reg [TAG_W-1:0] p3_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_st <= WS_IDLE;
      ws_k  <= 2'd0;
    end else begin
      case (ws_st)
        WS_IDLE: begin
          if (ws_take) begin
            ws_st <= WS_READ;
            ws_k  <= 2'd0;
          end
        end
        default: begin
          if (ws_rd_last) begin
            ws_st <= ws_take ? WS_READ : WS_IDLE;
            ws_k  <= 2'd0;
          end else begin
            ws_k <= ws_k + 2'd1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ws_take) begin
      ws_half <= in_half;
      ws_reg  <= in_reg;
      ws_u0   <= in_u0;
      ws_vr   <= in_v0[LB-1:0];
      ws_by0  <= in_by0;
      ws_last <= {{(2 - BYW) {1'b0}}, in_nrm1};
      ws_tag  <= in_tag;
      ws_need <= in_need;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid  <= 1'b0;
      cp_last   <= 1'b0;
      cb_done   <= 1'b0;
      rs_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      cp_valid  <= rd_en;
      cp_last   <= ws_rd_last;
      cb_done   <= cp_valid && cp_last;
      rs_valid  <= cb_done;
      out_valid <= rs_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      cp_k <= ws_k;
    end
    if (ws_rd_last) begin
      p1_vr  <= ws_vr;
      p1_u0  <= ws_u0;
      p1_tag <= ws_tag;
    end
    if (cp_valid && cp_last) begin
      p2_vr  <= p1_vr;
      p2_u0  <= p1_u0;
      p2_tag <= p1_tag;
    end
    if (cb_done) begin
      p3_u0  <= p2_u0;
      p3_tag <= p2_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Capture: the returned block row as 32-pixel rows in slot cp_k
  // ---------------------------------------------------------------------------------------------
  wire [B*ROWW-1:0] cp_rows;  // row j (0 .. B - 1) at [ROWW j +: ROWW], pixel c at [8 c +: 8]
  genvar gj;
  genvar gb;
  generate
    for (gj = 0; gj < B; gj = gj + 1) begin : g_cprow
      for (gb = 0; gb < NBS; gb = gb + 1) begin : g_cpbank
        assign cp_rows[ROWW*gj+8*B*gb+:8*B] = rd_data[BW*gb+8*B*gj+:8*B];
      end
    end
  endgenerate

  reg     [RB*ROWW-1:0] cp_buf;  // slot s rows at [ROWW B s +: ROWW B]
  integer               ks;
  always @(posedge clk) begin
    for (ks = 0; ks < NS; ks = ks + 1) begin
      if (cp_valid && (cp_k == ks[1:0])) begin
        cp_buf[B*ROWW*ks+:B*ROWW] <= cp_rows;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Row select: window row r = buffer row vr + r (a barrel shift by vr rows)
  // ---------------------------------------------------------------------------------------------
  wire [RB*ROWW-1:0] rs_shift = cp_buf >> {p2_vr, 8'd0};  // ROWW = 256 bits per row
  reg  [14*ROWW-1:0] rs_rows;

  // rows below the window and the row offset of the last window row
  wire               win_unused = ^{rs_shift[RB*ROWW-1:14*ROWW], in_v1[LB-1:0]};

  always @(posedge clk) begin
    if (cb_done) begin
      rs_rows <= rs_shift[14*ROWW-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Column select: window column c = row pixel u0 + c
  // ---------------------------------------------------------------------------------------------
  wire [14*14*8-1:0] cs_win;
  genvar gr;
  generate
    for (gr = 0; gr < 14; gr = gr + 1) begin : g_csrow
      wire [ROWW-1:0] sh = rs_rows[ROWW*gr+:ROWW] >> {p3_u0, 3'd0};
      assign cs_win[14*8*gr+:14*8] = sh[14*8-1:0];
      wire sh_unused = ^sh[ROWW-1:14*8];  // columns right of the window
    end
  endgenerate

  always @(posedge clk) begin
    if (rs_valid) begin
      out_win <= cs_win;
      out_tag <= p3_tag;
    end
  end

endmodule
