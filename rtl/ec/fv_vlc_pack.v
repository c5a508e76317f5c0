// fv_vlc_pack: bit packer and row staging writer of the CAVLC coder.
// Function: appends (code, length) pairs MSB first to the bit stream of one of four row
//   contexts (the rows of a group are coded interleaved), turns each row's stream into bus
//   beats of its staging slot body (slot offset 32 on), and executes the tagged commands of
//   the pair stream: DATA_NC (data not counted in the MB size: mb_skip_run), MBEND (report
//   the MB's counted bits with the argument in code), MBSEL (select the row context,
//   code[1:0]), ROWBEG (start a row; takes a record from vlc_rb_*), QPD (record the carrier's
//   insertion point), ALIGN (record an I_PCM alignment point: its body bit offset is written
//   as entry i of the slot's I_PCM point table at slot offset 32 + 4i), ROWEND (flush the body,
//   write the 32-byte header with a record from vlc_re_*, report the row to nal after the
//   header's write response).
// Pipeline: P1 bit position per row (one add) -> P2 left alignment (32-bit shift) -> P3
//   placement in a 64-bit window (shift by the fill) -> P4 OR into the row's partial word,
//   word out -> P5 beat assembly and write FIFO. One pair per cycle; a ROWEND takes
//   2 + header beats cycles in P5; an ALIGN one extra cycle.
// Memory: single-beat writes (FV_CLI_STGW) from a write FIFO; the beat is offered in the cycle
//   after its request's transfer. Write responses return in order (one AXI ID), so a FIFO of
//   markers per write gives the row-done order.
// Overflow: a body word beyond the slot end (body from vlc_rb_bofs) is not written; the row is
//   reported with vlc_rd_ovf = 1. Handshakes: valid/ready, valids from registers or FIFOs.
module fv_vlc_pack #(
  parameter integer DATA_W = 128,  // memory-port data width, 64 or 128
  parameter integer ADDR_W = 40,   // byte address width
  parameter integer CH_W   = 3,    // channel index width
  parameter integer FTAG_W = 2,    // frame tag width
  parameter integer TAG_W  = 4     // pair command tag width (fv_vlc_res TAG_W)
) (
  // Clock and reset
  input  wire                clk,               // core clock
  input  wire                rst_n,             // reset, active low, asynchronous
  // Pairs (from fv_vlc_res)
  input  wire                vlc_pr_valid,      // pair offered
  output wire                vlc_pr_ready,      // pair taken
  input  wire [        31:0] vlc_pr_code,       // code, right aligned; command argument
  input  wire [         5:0] vlc_pr_len,        // length 0..32
  input  wire [   TAG_W-1:0] vlc_pr_tag,        // command (PK_* below), 0 for data
  // Row-begin records (from fv_vlc_mb), one per ROWBEG command
  input  wire                vlc_rb_valid,      // record offered
  output wire                vlc_rb_ready,      // record taken
  input  wire [  ADDR_W-1:0] vlc_rb_base,       // slot base address (256-byte aligned)
  input  wire [        19:0] vlc_rb_size,       // slot size, bytes
  input  wire [        19:0] vlc_rb_bofs,       // body offset in the slot, bytes
  input  wire [    CH_W-1:0] vlc_rb_ch,         // channel of the row
  input  wire [  FTAG_W-1:0] vlc_rb_ftag,       // frame tag of the row
  // Row-end records (from fv_vlc_mb), one per ROWEND command
  input  wire                vlc_re_valid,      // record offered
  output wire                vlc_re_ready,      // record taken
  input  wire [    CH_W-1:0] vlc_re_ch,         // channel
  input  wire [  FTAG_W-1:0] vlc_re_ftag,       // frame tag
  input  wire [         7:0] vlc_re_mby,        // MB row
  input  wire [         3:0] vlc_re_slot,       // staging slot
  input  wire [        15:0] vlc_re_lead,       // LEAD_SKIP
  input  wire [        15:0] vlc_re_trail,      // TRAIL_SKIP
  input  wire [        15:0] vlc_re_mbcnt,      // MB_COUNT
  input  wire [         5:0] vlc_re_qp,         // ROW_QP
  input  wire [         5:0] vlc_re_endqp,      // END_QP
  input  wire                vlc_re_carrier,    // CARRIER
  input  wire [         4:0] vlc_re_flg,        // FV_RWF_* flags (OVF ignored)
  input  wire [        15:0] vlc_re_seq,        // SEQ
  // MB size and overflow events
  output reg                 vlc_sz_valid,      // event: an MB's counted bits
  output reg  [        11:0] vlc_sz_bits,       // macroblock_layer bits (0: skipped MB)
  output reg  [        31:0] vlc_sz_arg,        // the MBEND argument (position, channel, tag)
  output reg                 vlc_ovf_valid,     // event: a row overflowed its slot
  output reg  [  FTAG_W-1:0] vlc_ovf_ftag,      // its frame tag
  // Memory-port write client (FV_CLI_STGW): request (aw), beat (w), response event (b)
  output wire                vlc_mw_req_valid,  // write request offered
  input  wire                vlc_mw_req_ready,  // request taken
  output wire [  ADDR_W-1:0] vlc_mw_req_addr,   // beat-aligned byte address
  output wire [    CH_W-1:0] vlc_mw_req_ch,     // channel (regulator)
  output wire [  FTAG_W-1:0] vlc_mw_req_ftag,   // frame tag
  output wire                vlc_mw_dat_valid,  // write beat offered (single-beat burst)
  input  wire                vlc_mw_dat_ready,  // beat taken
  output wire [  DATA_W-1:0] vlc_mw_dat_data,   // little-endian beat
  output wire [DATA_W/8-1:0] vlc_mw_dat_strb,   // byte strobes
  input  wire                vlc_mw_rsp_valid,  // event: write response, in order
  // Row done (to nal), after the header's write response
  output wire                vlc_rd_valid,      // row record offered
  input  wire                vlc_rd_ready,      // record taken
  output wire [    CH_W-1:0] vlc_rd_ch,         // channel
  output wire [  FTAG_W-1:0] vlc_rd_ftag,       // frame tag
  output wire [         7:0] vlc_rd_mby,        // MB row
  output wire [         3:0] vlc_rd_slot,       // staging slot
  output wire [        22:0] vlc_rd_nbits,      // body bits
  output wire [        15:0] vlc_rd_lead,       // LEAD_SKIP
  output wire [        15:0] vlc_rd_trail,      // TRAIL_SKIP
  output wire                vlc_rd_qpdv,       // the packer inserts mb_qp_delta
  output wire [        22:0] vlc_rd_qpdp,       // insertion bit offset
  output wire [        15:0] vlc_rd_pcmn,       // entries of the I_PCM point table
  output wire [         5:0] vlc_rd_qp,         // ROW_QP
  output wire [         5:0] vlc_rd_endqp,      // END_QP
  output wire [         4:0] vlc_rd_flg,        // FV_RWF_* flags, OVF set on overflow
  output wire                vlc_rd_ovf         // the row overflowed its slot
);

  // Commands on the pair tag
  localparam [3:0] PK_DATA = 4'd0;
  localparam [3:0] PK_MBSEL = 4'd1;
  localparam [3:0] PK_ROWBEG = 4'd2;
  localparam [3:0] PK_QPD = 4'd3;
  localparam [3:0] PK_ALIGN = 4'd4;
  localparam [3:0] PK_ROWEND = 4'd5;
  localparam [3:0] PK_DATA_NC = 4'd6;
  localparam [3:0] PK_MBEND = 4'd7;

  localparam integer BEAT_B = DATA_W / 8;  // bytes per beat
  localparam integer WPB = DATA_W / 32;  // 32-bit words per beat
  localparam integer WPB_W = (WPB > 2) ? 2 : 1;  // word index within a beat
  localparam [31:0] WPB_M1 = WPB - 1;
  localparam [WPB_W-1:0] WLAST = WPB_M1[WPB_W-1:0];  // index of a beat's last word
  localparam integer BEAT_SH = $clog2(BEAT_B);  // log2 of the beat bytes
  localparam [31:0] HDR_M1 = 32 / BEAT_B - 1;
  localparam [2:0] HDR_LAST = HDR_M1[2:0];  // index of the last header beat
  localparam integer WQ_W = ADDR_W + DATA_W + BEAT_B + CH_W + FTAG_W + 1;
  localparam integer RR_W = CH_W + FTAG_W + 8 + 4 + 23 + 16 + 16 + 1 + 23 + 16 + 6 + 6 + 5 + 1;

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_vlc_pack: DATA_W must be 64 or 128");
    end
    if (TAG_W < 4) begin : g_bad_tag_w
      $error("fv_vlc_pack: TAG_W must be at least 4");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // P1: command decode and bit position of the selected row
  // ---------------------------------------------------------------------------------------
  reg [1:0] p1_row_sel;  // row context selected by MBSEL
  reg [4:0] rc_fill[0:3];  // bits in the row's partial word
  reg [22:0] rc_bits[0:3];  // body bits of the row
  reg [22:0] rc_qpdp[0:3];  // carrier insertion offset
  reg rc_qpdv[0:3];
  reg [15:0] rc_pcmn[0:3];  // alignment points
  reg [ADDR_W-1:0] rc_base[0:3];
  reg [19:0] rc_size[0:3];
  reg [19:0] rc_bofs[0:3];
  reg [CH_W-1:0] rc_ch[0:3];
  reg [FTAG_W-1:0] rc_ftag[0:3];

  reg p1_valid;
  reg [3:0] p1_cmd;
  reg [1:0] p1_row;
  reg [31:0] p1_code;
  reg [5:0] p1_len;
  reg [4:0] p1_fill;  // fill before this pair
  reg p1_wout;  // this pair completes the partial word
  reg [19:0] p1_aoff;  // ALIGN: table entry offset in the slot
  reg [22:0] p1_bits;  // ALIGN: body bit offset recorded
  wire p1_free;
  reg p2_valid;
  reg p3_valid;
  reg p4_valid;
  wire in_cmd_ok;  // records needed by the command are present
  wire in_take;
  wire [3:0] in_cmd;
  wire [1:0] in_row;
  wire [5:0] in_sum;

  assign in_cmd = vlc_pr_tag[3:0];
  assign in_row = (in_cmd == PK_MBSEL) ? vlc_pr_code[1:0] : p1_row_sel;
  assign in_sum = {1'b0, rc_fill[in_row]} + vlc_pr_len;
  // A ROWBEG waits until P1 to P5 are empty: P5 reads the row context of the previous row in
  // the same context (header, last beat, limits), which ROWBEG resets at P1. One stall of a
  // few cycles per row.
  assign in_cmd_ok = (in_cmd != PK_ROWBEG) ||
                     (vlc_rb_valid && !p1_valid && !p2_valid && !p3_valid && !p4_valid);
  assign in_take = vlc_pr_valid && p1_free && in_cmd_ok;
  assign vlc_pr_ready = p1_free && in_cmd_ok;
  assign vlc_rb_ready = in_take && (in_cmd == PK_ROWBEG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid   <= 1'b0;
      p1_row_sel <= 2'd0;
    end else begin
      if (p1_free) p1_valid <= vlc_pr_valid && in_cmd_ok;
      if (in_take && (in_cmd == PK_MBSEL)) p1_row_sel <= vlc_pr_code[1:0];
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      p1_cmd  <= in_cmd;
      p1_row  <= in_row;
      p1_code <= vlc_pr_code;
      p1_len  <= vlc_pr_len;
      p1_fill <= rc_fill[in_row];
      p1_wout <= in_sum[5];
      p1_aoff <= 20'd32 + {2'd0, rc_pcmn[in_row], 2'd0};
      p1_bits <= rc_bits[in_row];
    end
  end

  // MB size: counted data bits since the last MBEND (MBs are contiguous in the stream)
  reg [11:0] mb_bits;

  // The count is control state: reset, so that the first MB's size is right from reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlc_sz_valid <= 1'b0;
      mb_bits      <= 12'd0;
    end else begin
      vlc_sz_valid <= in_take && (in_cmd == PK_MBEND);
      if (in_take && (in_cmd == PK_MBEND)) mb_bits <= 12'd0;
      else if (in_take && (in_cmd == PK_DATA)) mb_bits <= mb_bits + {6'd0, vlc_pr_len};
    end
  end

  always @(posedge clk) begin
    if (in_take && (in_cmd == PK_MBEND)) begin
      vlc_sz_bits <= mb_bits;
      vlc_sz_arg  <= vlc_pr_code;
    end
  end

  // Row context updates (the only loop: fill and bit count of the selected row)
  always @(posedge clk) begin
    if (in_take) begin
      case (in_cmd)
        PK_ROWBEG: begin
          rc_fill[in_row] <= 5'd0;
          rc_bits[in_row] <= 23'd0;
          rc_qpdp[in_row] <= 23'd0;
          rc_qpdv[in_row] <= 1'b0;
          rc_pcmn[in_row] <= 16'd0;
          rc_base[in_row] <= vlc_rb_base;
          rc_size[in_row] <= vlc_rb_size;
          rc_bofs[in_row] <= vlc_rb_bofs;
          rc_ch[in_row]   <= vlc_rb_ch;
          rc_ftag[in_row] <= vlc_rb_ftag;
        end
        PK_QPD: begin
          rc_qpdp[in_row] <= rc_bits[in_row];
          rc_qpdv[in_row] <= 1'b1;
        end
        PK_ALIGN: begin
          rc_pcmn[in_row] <= rc_pcmn[in_row] + 16'd1;
        end
        PK_DATA, PK_DATA_NC: begin
          rc_fill[in_row] <= in_sum[4:0];
          rc_bits[in_row] <= rc_bits[in_row] + {17'd0, vlc_pr_len};
        end
        default: begin
          // MBSEL, MBEND, ROWEND: no row-context change at P1
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // P2: left-align the code in 32 bits
  // ---------------------------------------------------------------------------------------
  reg  [ 3:0] p2_cmd;
  reg  [ 1:0] p2_row;
  reg  [31:0] p2_code;  // MSB aligned
  reg  [ 4:0] p2_fill;
  reg         p2_wout;
  reg  [19:0] p2_aoff;
  reg  [22:0] p2_bits;
  wire        p2_free;
  wire [31:0] p1_code_la;

  assign p1_code_la = (p1_len == 6'd0) ? 32'd0 : (p1_code << (6'd32 - p1_len));
  assign p1_free    = !p1_valid || p2_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p2_valid <= 1'b0;
    else if (p2_free) p2_valid <= p1_valid;
  end

  always @(posedge clk) begin
    if (p1_valid && p2_free) begin
      p2_cmd  <= p1_cmd;
      p2_row  <= p1_row;
      p2_code <= p1_code_la;
      p2_fill <= p1_fill;
      p2_wout <= p1_wout;
      p2_aoff <= p1_aoff;
      p2_bits <= p1_bits;
    end
  end

  // ---------------------------------------------------------------------------------------
  // P3: place the code after the row's fill in a 64-bit window
  // ---------------------------------------------------------------------------------------
  reg  [ 3:0] p3_cmd;
  reg  [ 1:0] p3_row;
  reg  [63:0] p3_win;
  reg         p3_wout;
  reg  [19:0] p3_aoff;
  reg  [22:0] p3_bits;
  wire        p3_free;

  assign p2_free = !p2_valid || p3_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p3_valid <= 1'b0;
    else if (p3_free) p3_valid <= p2_valid;
  end

  always @(posedge clk) begin
    if (p2_valid && p3_free) begin
      p3_cmd  <= p2_cmd;
      p3_row  <= p2_row;
      p3_win  <= {p2_code, 32'd0} >> p2_fill;
      p3_wout <= p2_wout;
      p3_aoff <= p2_aoff;
      p3_bits <= p2_bits;
    end
  end

  // ---------------------------------------------------------------------------------------
  // P4: OR into the row's partial word; a completed word goes on to P5
  // ---------------------------------------------------------------------------------------
  reg  [31:0] rc_part                                      [0:3];  // partial word, MSB first
  reg  [ 3:0] p4_cmd;
  reg  [ 1:0] p4_row;
  reg         p4_word;  // p4_data is a completed body word
  reg  [31:0] p4_data;
  reg  [19:0] p4_aoff;
  reg  [22:0] p4_bits;
  wire        p4_free;
  wire [63:0] p3_acc;

  assign p3_acc  = {rc_part[p3_row], 32'd0} | p3_win;
  assign p3_free = !p3_valid || p4_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p4_valid <= 1'b0;
    else if (p4_free) p4_valid <= p3_valid;
  end

  always @(posedge clk) begin
    if (p3_valid && p4_free) begin
      p4_cmd  <= p3_cmd;
      p4_row  <= p3_row;
      p4_aoff <= p3_aoff;
      p4_bits <= p3_bits;
      case (p3_cmd)
        PK_ROWBEG: begin
          rc_part[p3_row] <= 32'd0;
          p4_word         <= 1'b0;
        end
        PK_ROWEND: begin
          // the partial word is flushed by P5 when it has bits
          p4_data <= rc_part[p3_row];
          p4_word <= 1'b0;
        end
        PK_DATA, PK_DATA_NC: begin
          p4_word         <= p3_wout;
          p4_data         <= p3_acc[63:32];
          rc_part[p3_row] <= p3_wout ? p3_acc[31:0] : p3_acc[63:32];
        end
        default: begin
          p4_word <= 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // P5: beat assembly per row, header and I_PCM table writes into the write FIFO
  // ---------------------------------------------------------------------------------------
  reg [DATA_W-1:0] rc_beat[0:3];  // beat being filled, little-endian
  reg [ WPB_W-1:0] rc_widx[0:3];  // next word index in the beat
  reg [      19:0] rc_boff[0:3];  // slot offset of the beat being filled
  reg              rc_ovf [0:3];  // the row has overflowed

  localparam [2:0] E_IDLE = 3'd0;  // ROWEND sequence states
  localparam [2:0] E_LAST = 3'd1;  // write the partial beat
  localparam [2:0] E_HDR = 3'd2;  // write header beat e_hdr
  reg  [       2:0] e_state;
  reg  [       2:0] e_hdr;  // header beat index
  reg  [     255:0] e_hdr_data;  // 32-byte header, little-endian
  reg  [  RR_W-1:0] e_rowrec;  // row-done record being completed

  wire              wq_in_valid;
  wire              wq_in_ready;
  reg  [  WQ_W-1:0] wq_in_data;
  wire              wq_out_valid;
  wire              wq_out_ready;
  wire [  WQ_W-1:0] wq_out_data;
  wire [       3:0] wq_level;
  wire              rr_in_ready;
  wire              p5_ok;  // write FIFO and row-record FIFO have room

  wire [      31:0] p4_word_le;  // body word with its first byte lowest
  wire [DATA_W-1:0] p4_beat_new;  // beat with p4_data inserted
  wire              p4_beat_full;
  wire              p4_room;  // the word lies inside the slot's body area
  wire [      19:0] p4_woff;  // slot offset of the word
  wire [      19:0] p4_limit;  // slot end
  wire              p4_is_end;
  wire              p4_is_align;
  wire              p4_done;  // P5 finishes the element this cycle
  wire [       1:0] r;
  wire [      31:0] p4_bits_w;  // ALIGN: table entry value
  wire [BEAT_B-1:0] p4_astrb;  // ALIGN: strobes of the table entry
  wire [       1:0] p4_alane;  // ALIGN: word lane in the beat
  wire              last_ovf;  // ROWEND: the partial word does not fit
  wire [      19:0] p4_lim_rel;  // slot end relative to the beat being filled
  wire [BEAT_B-1:0] p4_bstrb;  // strobes of a body beat

  assign r = p4_row;
  assign p4_word_le = {p4_data[7:0], p4_data[15:8], p4_data[23:16], p4_data[31:24]};
  assign p4_woff = rc_boff[r] + {{(18 - WPB_W) {1'b0}}, rc_widx[r], 2'd0};
  assign p4_limit = rc_size[r];
  assign p4_room = (p4_woff + 20'd4) <= p4_limit;
  assign p4_beat_full = (rc_widx[r] == WLAST);
  assign p5_ok = wq_in_ready && rr_in_ready;
  assign p4_is_end = (p4_cmd == PK_ROWEND);
  assign p4_is_align = (p4_cmd == PK_ALIGN);
  assign last_ovf = rc_ovf[r] || ((rc_fill[r] != 5'd0) && !p4_room);
  // The I_PCM point table (slot offset 32) holds one entry per MB column of the row
  // Body beats never write past the slot end: strobes stop there
  assign p4_lim_rel = p4_limit - rc_boff[r];
  assign p4_bstrb = (p4_lim_rel >= BEAT_B[19:0]) ? {BEAT_B{1'b1}} :
                    ~({BEAT_B{1'b1}} << p4_lim_rel[BEAT_SH-1:0]);
  assign p4_bits_w = {9'd0, p4_bits};
  assign p4_alane = (BEAT_B == 16) ? p4_aoff[3:2] : {1'b0, p4_aoff[2]};
  assign p4_astrb = {{(BEAT_B - 4) {1'b0}}, 4'hF} << {p4_alane, 2'b00};

  genvar gw;
  generate
    for (gw = 0; gw < WPB; gw = gw + 1) begin : g_word
      assign p4_beat_new[32*gw +: 32] = (rc_widx[r] == gw[WPB_W-1:0]) ? p4_word_le :
                                        rc_beat[r][32*gw +: 32];
    end
  endgenerate

  wire [DATA_W-1:0] e_hdr_beat;  // header beat e_hdr
  generate
    if (DATA_W == 128) begin : g_hdr128
      assign e_hdr_beat = e_hdr[0] ? e_hdr_data[255:128] : e_hdr_data[127:0];
    end else begin : g_hdr64
      assign e_hdr_beat = (e_hdr[1:0] == 2'd0) ? e_hdr_data[63:0] :
                          (e_hdr[1:0] == 2'd1) ? e_hdr_data[127:64] :
                          (e_hdr[1:0] == 2'd2) ? e_hdr_data[191:128] : e_hdr_data[255:192];
    end
  endgenerate

  // Header words (formats: BITS, SKIP, MBS, QPD_POS, INFO, SEQ, PCM count, reserved)
  wire [255:0] hdr_now;
  wire [ 22:0] end_bits;
  assign end_bits = rc_bits[r];
  assign hdr_now = {
    32'd0,
    {16'd0, rc_pcmn[r]},
    {16'd0, vlc_re_seq},
    {13'd0, vlc_re_flg[1], vlc_re_flg[0], vlc_re_carrier, 2'd0, vlc_re_endqp, 2'd0, vlc_re_qp},
    {9'd0, rc_qpdp[r]},
    {{(8 - FTAG_W) {1'b0}}, vlc_re_ftag, vlc_re_mby, vlc_re_mbcnt},
    {vlc_re_trail, vlc_re_lead},
    {9'd0, end_bits}
  };

  // Element completion in P5
  assign p4_done = p4_valid && p5_ok &&
                   ((p4_is_end && (e_state == E_HDR) && (e_hdr == HDR_LAST)) ||
                    (!p4_is_end));
  assign p4_free = !p4_valid || p4_done;
  assign vlc_re_ready = p4_valid && p4_is_end && (e_state == E_IDLE) && p5_ok;

  // Write FIFO entry: {addr, data, strb, ch, ftag, row-done flag}
  reg wq_push;
  always @(*) begin
    wq_push    = 1'b0;
    wq_in_data = {WQ_W{1'b0}};
    if (p4_valid) begin
      if (p4_is_end) begin
        if (e_state == E_LAST) begin
          wq_push = !last_ovf && ((rc_widx[r] != {WPB_W{1'b0}}) || (rc_fill[r] != 5'd0));
          wq_in_data = {
            rc_base[r] + {{(ADDR_W - 20) {1'b0}}, rc_boff[r]},
            (rc_fill[r] != 5'd0) ? p4_beat_new : rc_beat[r],
            p4_bstrb,
            rc_ch[r],
            rc_ftag[r],
            1'b0
          };
        end else if (e_state == E_HDR) begin
          wq_push = 1'b1;
          wq_in_data = {
            rc_base[r] + ({{(ADDR_W - 3) {1'b0}}, e_hdr} << BEAT_SH),
            e_hdr_beat,
            {BEAT_B{1'b1}},
            rc_ch[r],
            rc_ftag[r],
            (e_hdr == HDR_LAST)
          };
        end
      end else if (p4_is_align) begin
        wq_push = 1'b1;
        wq_in_data = {
          rc_base[r] + {{(ADDR_W - 20) {1'b0}}, p4_aoff & ~(BEAT_B[19:0] - 20'd1)},
          {(DATA_W / 32) {p4_bits_w}},
          p4_astrb,
          rc_ch[r],
          rc_ftag[r],
          1'b0
        };
      end else if (p4_word && p4_beat_full) begin
        wq_push = p4_room && !rc_ovf[r];
        wq_in_data = {
          rc_base[r] + {{(ADDR_W - 20) {1'b0}}, rc_boff[r]},
          p4_beat_new,
          p4_bstrb,
          rc_ch[r],
          rc_ftag[r],
          1'b0
        };
      end
    end
  end



  assign wq_in_valid = wq_push && p5_ok;

  // P5 state: ROWEND sequence and the row's beat registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_state <= E_IDLE;
      e_hdr   <= 3'd0;
    end else if (p4_valid && p4_is_end && p5_ok) begin
      case (e_state)
        E_IDLE: if (vlc_re_valid) e_state <= E_LAST;
        E_LAST: begin
          e_state <= E_HDR;
          e_hdr   <= 3'd0;
        end
        default: begin
          if (e_hdr == HDR_LAST) e_state <= E_IDLE;
          e_hdr <= e_hdr + 3'd1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (vlc_re_ready && vlc_re_valid) begin
      e_hdr_data <= hdr_now;
      e_rowrec <= {
        vlc_re_ch,
        vlc_re_ftag,
        vlc_re_mby,
        vlc_re_slot,
        rc_bits[r],
        vlc_re_lead,
        vlc_re_trail,
        rc_qpdv[r],
        rc_qpdp[r],
        rc_pcmn[r],
        vlc_re_qp,
        vlc_re_endqp,
        vlc_re_flg,
        1'b0
      };
    end else if (p4_valid && p4_is_end && (e_state == E_LAST)) begin
      e_rowrec[0] <= last_ovf;
    end
  end

  // Row beat registers
  always @(posedge clk) begin
    if (p4_valid && p5_ok) begin
      if (p4_cmd == PK_ROWBEG) begin
        rc_widx[r] <= {WPB_W{1'b0}};
        rc_boff[r] <= rc_bofs[r];
        rc_ovf[r]  <= 1'b0;
        rc_beat[r] <= {DATA_W{1'b0}};
      end else if (p4_word) begin
        if (!p4_room) rc_ovf[r] <= 1'b1;
        if (p4_beat_full) begin
          rc_widx[r] <= {WPB_W{1'b0}};
          rc_boff[r] <= rc_boff[r] + BEAT_B[19:0];
          rc_beat[r] <= {DATA_W{1'b0}};
        end else begin
          rc_widx[r] <= rc_widx[r] + 1'b1;
          rc_beat[r] <= p4_beat_new;
        end
      end
    end
  end

  fv_fifo_sync #(
    .WIDTH  (WQ_W),
    .DEPTH  (8),
    .OUT_REG(1),
    .LEVEL_W(4)
  ) u_wq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wq_in_valid),
    .in_ready (wq_in_ready),
    .in_data  (wq_in_data),
    .out_valid(wq_out_valid),
    .out_ready(wq_out_ready),
    .out_data (wq_out_data),
    .level    (wq_level)
  );

  // ---------------------------------------------------------------------------------------
  // Write issue: the head entry's request, then its beat in a later cycle
  // ---------------------------------------------------------------------------------------
  reg  mw_req_done;  // request of the head entry taken
  wire mw_head_done;
  wire mw_rowdone;  // head entry is a row's last header beat
  wire pend_in_ready;

  assign mw_rowdone       = wq_out_data[0];
  assign vlc_mw_req_valid = wq_out_valid && !mw_req_done && pend_in_ready;
  assign vlc_mw_dat_valid = wq_out_valid && mw_req_done;
  assign vlc_mw_req_addr  = wq_out_data[WQ_W-1 -: ADDR_W];
  assign vlc_mw_dat_data  = wq_out_data[WQ_W-ADDR_W-1 -: DATA_W];
  assign vlc_mw_dat_strb  = wq_out_data[CH_W+FTAG_W+1 +: BEAT_B];
  assign vlc_mw_req_ch    = wq_out_data[FTAG_W+1 +: CH_W];
  assign vlc_mw_req_ftag  = wq_out_data[1 +: FTAG_W];
  assign mw_head_done     = vlc_mw_dat_valid && vlc_mw_dat_ready;
  assign wq_out_ready     = mw_head_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mw_req_done <= 1'b0;
    else if (mw_head_done) mw_req_done <= 1'b0;
    else if (vlc_mw_req_valid && vlc_mw_req_ready) mw_req_done <= 1'b1;
  end

  // Responses in issue order: one marker per write, row records wait for their marker
  wire            pend_out_valid;
  wire            pend_out_data;
  wire [     4:0] pend_level;
  wire [RR_W-1:0] rr_out_data;
  wire [     2:0] rr_level;
  wire            rr_out_valid_w;
  wire            rr_push;

  fv_fifo_sync #(
    .WIDTH  (1),
    .DEPTH  (16),
    .OUT_REG(0),
    .LEVEL_W(5)
  ) u_pend (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (vlc_mw_req_valid && vlc_mw_req_ready),
    .in_ready (pend_in_ready),
    .in_data  (mw_rowdone),
    .out_valid(pend_out_valid),
    .out_ready(vlc_mw_rsp_valid && pend_out_valid),
    .out_data (pend_out_data),
    .level    (pend_level)
  );

  // Row records: pushed at ROWEND (after the overflow flag is final), popped to nal when the
  // response of the row's last header beat has returned (rr_ok counts those responses).
  reg [2:0] rr_ok;
  assign rr_push = p4_valid && p4_is_end && (e_state == E_HDR) && (e_hdr == HDR_LAST) && p5_ok;

  fv_fifo_sync #(
    .WIDTH  (RR_W),
    .DEPTH  (4),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_rr (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rr_push),
    .in_ready (rr_in_ready),
    .in_data  (e_rowrec),
    .out_valid(rr_out_valid_w),
    .out_ready(vlc_rd_valid && vlc_rd_ready),
    .out_data (rr_out_data),
    .level    (rr_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_ok <= 3'd0;
    else
      rr_ok <= rr_ok + {2'd0, vlc_mw_rsp_valid && pend_out_valid && pend_out_data}
                        - {2'd0, vlc_rd_valid && vlc_rd_ready};
  end

  assign vlc_rd_valid = rr_out_valid_w && (rr_ok != 3'd0);
  assign {vlc_rd_ch, vlc_rd_ftag, vlc_rd_mby, vlc_rd_slot, vlc_rd_nbits, vlc_rd_lead,
          vlc_rd_trail, vlc_rd_qpdv, vlc_rd_qpdp, vlc_rd_pcmn, vlc_rd_qp, vlc_rd_endqp,
          vlc_rd_flg, vlc_rd_ovf} = rr_out_data;

  // Overflow event, once per row, when its record is complete
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vlc_ovf_valid <= 1'b0;
    else vlc_ovf_valid <= rr_push && e_rowrec[0];
  end

  always @(posedge clk) begin
    if (rr_push) vlc_ovf_ftag <= rc_ftag[r];
  end

  // Deliberately unread: FIFO levels and the row FIFO's ready (four rows in flight at most;
  // the record FIFO holds four)
  wire unused_pack = |{wq_level, pend_level, rr_level};

endmodule
