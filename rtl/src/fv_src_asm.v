// fv_src_asm: read-data assembly of the source fetch (doc/src.rst, assembly).
// Function: collects the beats of each row (described by the oldest row record) into a window,
//   aligns the row's first valid byte to byte 0, replicates the last valid byte (luma, I420
//   chroma) or CbCr pair (NV12) beyond the picture edge, pairs chroma rows and writes the slot
//   RAM in the FV_SRCW layout. An odd NV12 chroma row writes Cb at once and Cr one cycle later;
//   r_ready is low for the one cycle after such a row's last beat, which keeps that cycle free.
// Latency: row's last beat accepted at edge t; its slot-RAM write is presented after edge t + 3
//   (the deferred Cr word after t + 4), with luma_valid and mb_done in the same cycle.
// Handshakes: r valid/ready (ready from registered state only); rr_valid/rr_pop (the row-record
//   FIFO; a beat never arrives without a record); wr_* and luma_*, mb_done are events.
module fv_src_asm #(
  parameter integer BEAT_B = 16,  // bytes per beat (8 or 16)
  parameter integer SLOT_W = 3,   // source slot
  parameter integer RR_W   = 22,  // row record width
  parameter integer RAM_AW = 8    // slot RAM address: {slot, word}
) (
  // Clock and reset
  input  wire                clk,         // core clock
  input  wire                rst_n,       // core reset, active low, asynchronous
  // Read data (memory-port client src)
  input  wire                r_valid,     // beat offered
  output wire                r_ready,     // beat taken
  input  wire [BEAT_B*8-1:0] r_data,      // beat
  // Row records
  input  wire                rr_valid,    // oldest row record present
  input  wire [    RR_W-1:0] rr_data,     // oldest row record
  output wire                rr_pop,      // the row's last beat arrived
  // Slot RAM write port
  output wire                wr_en,       // write
  output wire [  RAM_AW-1:0] wr_addr,     // {slot, word}
  output wire [       127:0] wr_data,     // word (FV_SRCW layout)
  // Luma rows for the subsampler, and MB completion
  output wire                luma_valid,  // the write is luma row luma_row
  output wire [         3:0] luma_row,    // row
  output wire                mb_done,     // the write is the MB's last word
  output wire [  SLOT_W-1:0] mb_slot      // slot of that MB
);

  localparam integer WB = (BEAT_B == 16) ? 2 : 3;  // beats in a row window
  localparam integer WIN_B = WB * BEAT_B;  // window bytes

  // Elaboration-time parameter checks
  generate
    if ((BEAT_B != 8) && (BEAT_B != 16)) begin : g_bad_beat
      $error("fv_src_asm: BEAT_B must be 8 or 16");
      fv_src_illegal_parameter u_stop ();
    end
    if ((RR_W != SLOT_W + 19) || (RAM_AW != SLOT_W + 5)) begin : g_bad_w
      $error("fv_src_asm: RR_W and RAM_AW must match the slot width");
      fv_src_illegal_parameter u_stop ();
    end
  endgenerate

  // Row record fields
  wire [1:0] rr_plane = rr_data[SLOT_W+:2];
  wire rr_row0 = rr_data[SLOT_W+2];  // row is odd
  wire [1:0] rr_cnt = rr_data[SLOT_W+15+:2];
  wire rr_i420 = rr_data[SLOT_W+17];

  // ---------------------------------------------------------------- beat collection
  reg [1:0] as_bidx;  // beat index within the row
  reg [BEAT_B*8-1:0] as_beat[0:WB-2];  // earlier beats of the row
  reg as_bubble;  // one idle cycle after an odd NV12 chroma row

  assign r_ready = !as_bubble;
  wire as_take = r_valid && r_ready;
  wire as_row_end = as_take && (as_bidx == rr_cnt - 2'd1);
  assign rr_pop = as_row_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_bidx   <= 2'd0;
      as_bubble <= 1'b0;
    end else begin
      if (as_row_end) as_bidx <= 2'd0;
      else if (as_take) as_bidx <= as_bidx + 2'd1;
      as_bubble <= as_row_end && (rr_plane == 2'd1) && !rr_i420 && rr_row0;
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < WB - 1; k = k + 1) begin
      if (as_take && !as_row_end && (as_bidx == k[1:0])) as_beat[k] <= r_data;
    end
  end

  // ---------------------------------------------------------------- stage 1: row window
  reg                   as_v1;
  reg     [WIN_B*8-1:0] as_win_s1;
  reg     [   RR_W-1:0] as_rec_s1;
  reg     [WIN_B*8-1:0] as_win;

  integer               kw;
  always @(*) begin
    for (kw = 0; kw < WB; kw = kw + 1) begin
      if ((kw[1:0] == as_bidx) || (kw == WB - 1)) as_win[kw*BEAT_B*8+:BEAT_B*8] = r_data;
      else as_win[kw*BEAT_B*8+:BEAT_B*8] = as_beat[(kw<WB-1)?kw : 0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) as_v1 <= 1'b0;
    else as_v1 <= as_row_end;
  end

  always @(posedge clk) begin
    if (as_row_end) begin
      as_win_s1 <= as_win;
      as_rec_s1 <= rr_data;
    end
  end

  // ---------------------------------------------------------------- stage 2: alignment
  wire [     3:0] as_off1 = as_rec_s1[SLOT_W+6+:4];
  reg             as_v2;
  reg  [     7:0] as_sh_s2                         [0:15];
  reg  [RR_W-1:0] as_rec_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) as_v2 <= 1'b0;
    else as_v2 <= as_v1;
  end

  integer i;
  always @(posedge clk) begin
    if (as_v1) begin
      for (i = 0; i < 16; i = i + 1) begin
        as_sh_s2[i] <= as_win_s1[({1'b0, as_off1}+i[4:0])*8+:8];
      end
      as_rec_s2 <= as_rec_s1;
    end
  end

  // ---------------------------------------------------------------- stage 3: edge, pairing
  wire    [SLOT_W-1:0] as_slot2 = as_rec_s2[0+:SLOT_W];
  wire    [       1:0] as_plane2 = as_rec_s2[SLOT_W+:2];
  wire    [       3:0] as_row2 = as_rec_s2[SLOT_W+2+:4];
  wire    [       4:0] as_nb2 = as_rec_s2[SLOT_W+10+:5];
  wire                 as_i4202 = as_rec_s2[SLOT_W+17];
  wire                 as_mlast2 = as_rec_s2[SLOT_W+18];
  wire                 as_nv12c = (as_plane2 == 2'd1) && !as_i4202;  // NV12 CbCr row
  wire    [       3:0] as_li = as_nb2[3:0] - 4'd1;  // index of the last valid byte
  wire    [       3:0] as_lp = as_nb2[3:0] - 4'd2;  // index of the last valid pair's Cb
  wire    [       7:0] as_lastb = as_sh_s2[as_li];
  wire    [       7:0] as_lastcb = as_sh_s2[as_lp];
  reg     [     127:0] as_row;  // the row after edge replication, byte i at [8i +: 8]
  reg     [      63:0] as_cb;  // NV12: Cb of the row
  reg     [      63:0] as_cr;  // NV12: Cr of the row

  integer              ie;
  always @(*) begin
    for (ie = 0; ie < 16; ie = ie + 1) begin
      if (ie[4:0] < as_nb2) as_row[ie*8+:8] = as_sh_s2[ie];
      else if (as_nv12c) as_row[ie*8+:8] = ((ie & 1) == 0) ? as_lastcb : as_lastb;
      else as_row[ie*8+:8] = as_lastb;
    end
    for (ie = 0; ie < 8; ie = ie + 1) begin
      as_cb[ie*8+:8] = as_row[(2*ie)*8+:8];
      as_cr[ie*8+:8] = as_row[(2*ie+1)*8+:8];
    end
  end

  // Even chroma rows wait for their odd partner
  reg [63:0] as_hold_cb;  // Cb (or I420 Cb) of the even row
  reg [63:0] as_hold_cr;  // Cr of the even row (NV12, or I420 Cr plane)

  always @(posedge clk) begin
    if (as_v2 && (as_plane2 != 2'd0) && !as_row2[0]) begin
      if (as_nv12c) begin
        as_hold_cb <= as_cb;
        as_hold_cr <= as_cr;
      end else if (as_plane2 == 2'd1) begin
        as_hold_cb <= as_row[63:0];
      end else begin
        as_hold_cr <= as_row[63:0];
      end
    end
  end

  // Write formation
  localparam [4:0] W_CB0 = 5'd16;  // FV_SRCW Cb words
  localparam [4:0] W_CR0 = 5'd20;  // FV_SRCW Cr words
  wire [  4:0] as_cw = {2'd0, as_row2[3:1]};  // chroma word within the plane
  reg          as_wr_v;  // write from this row
  reg  [  4:0] as_wr_w;  // its word
  reg  [127:0] as_wr_d;  // its data
  reg          as_def_v;  // NV12 Cr word to write next cycle

  always @(*) begin
    as_wr_v  = 1'b0;
    as_wr_w  = {1'b0, as_row2[3:0]};
    as_wr_d  = as_row;
    as_def_v = 1'b0;
    if (as_v2) begin
      if (as_plane2 == 2'd0) begin
        as_wr_v = 1'b1;
      end else if (as_row2[0]) begin
        as_wr_v = 1'b1;
        if (as_nv12c) begin
          as_wr_w  = W_CB0 + as_cw;
          as_wr_d  = {as_cb, as_hold_cb};
          as_def_v = 1'b1;
        end else if (as_plane2 == 2'd1) begin
          as_wr_w = W_CB0 + as_cw;
          as_wr_d = {as_row[63:0], as_hold_cb};
        end else begin
          as_wr_w = W_CR0 + as_cw;
          as_wr_d = {as_row[63:0], as_hold_cr};
        end
      end
    end
  end

  // Deferred NV12 Cr word
  reg              as_def_q;
  reg [     127:0] as_def_d;
  reg [RAM_AW-1:0] as_def_a;
  reg              as_def_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) as_def_q <= 1'b0;
    else as_def_q <= as_def_v;
  end

  always @(posedge clk) begin
    if (as_def_v) begin
      as_def_d    <= {as_cr, as_hold_cr};
      as_def_a    <= {as_slot2, W_CR0 + as_cw};
      as_def_last <= as_mlast2;
    end
  end

  // ---------------------------------------------------------------- write register
  reg              wr_en_q;
  reg [RAM_AW-1:0] wr_addr_q;
  reg [     127:0] wr_data_q;
  reg              wr_luma_q;
  reg              wr_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q   <= 1'b0;
      wr_luma_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else begin
      wr_en_q   <= as_def_q || as_wr_v;
      wr_luma_q <= !as_def_q && as_wr_v && (as_plane2 == 2'd0);
      wr_last_q <= as_def_q ? as_def_last : (as_wr_v && as_mlast2 && !as_def_v);
    end
  end

  always @(posedge clk) begin
    if (as_def_q) begin
      wr_addr_q <= as_def_a;
      wr_data_q <= as_def_d;
    end else if (as_wr_v) begin
      wr_addr_q <= {as_slot2, as_wr_w};
      wr_data_q <= as_wr_d;
    end
  end

  assign wr_en      = wr_en_q;
  assign wr_addr    = wr_addr_q;
  assign wr_data    = wr_data_q;
  assign luma_valid = wr_luma_q;
  assign luma_row   = wr_addr_q[3:0];
  assign mb_done    = wr_last_q;
  assign mb_slot    = wr_addr_q[RAM_AW-1-:SLOT_W];

  wire as_unused = &{
    1'b0,
    rr_valid,
    rr_data[0+:SLOT_W],
    rr_data[SLOT_W+3+:3],
    rr_data[SLOT_W+6+:9],
    rr_data[SLOT_W+18],
    as_rec_s2[SLOT_W+6+:4], as_rec_s2[SLOT_W+15+:2]
  };

endmodule
