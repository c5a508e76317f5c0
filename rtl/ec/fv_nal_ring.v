// fv_nal_ring: bitstream ring writer of the NAL packer (doc/formats.rst, bitstream ring).
// Function: takes one slice at a time (ring_st_*: channel, frame tag, ring base and size),
//   then its Annex B bytes as ring-aligned beats (ring_in_*: lane j of a beat is ring offset
//   j modulo the beat size, contiguous strobes, the last beat marked), and writes them at the
//   channel's internal offset W, wrapping at the ring size. Beats are gathered into one burst
//   per 256-byte aligned block of the ring (never across a 256-byte boundary, so never across
//   the ring end) in two banks of a burst buffer RAM: one bank fills while the other is
//   written. A burst of n bytes is issued only when n <= (RD_PTR - W_burst - 1) mod S; while
//   it waits, the channel's stall event is raised once. From the first cycle ring_drop is seen
//   the slice is dropped: closed banks not yet issued are discarded without a request or a
//   space check. After the write response of the slice's last burst, the slice is reported
//   (ring_sdn_*) with the offset after its last byte (the new CH_BS_WR_PTR); a dropped slice
//   returns W to its first offset and reports that offset with ring_sdn_drop = 1; ring_undo
//   after a report returns W there too. ring_st_lane: lane of the offered slice's first byte.
// Throughput: one beat per cycle in; a burst of k beats goes out in k + 2 cycles (its request
//   follows the previous burst's last beat). Latency: slice done one cycle after its last write
//   response.
// Handshakes: valid/ready on ring_st_*, ring_in_*, the BSW request and beat (the beat follows
//   its request), ring_sdn_*; the write response is an event; outputs from registers but
//   ring_st_lane (the channel's offset register selected by ring_st_ch).
module fv_nal_ring #(
  parameter integer NUM_CH = 8,    // channels
  parameter integer CH_W   = 3,    // channel index width
  parameter integer FTAG_W = 2,    // frame tag width
  parameter integer DATA_W = 128,  // memory-port data width, 64 or 128
  parameter integer ADDR_W = 40,   // byte address width
  parameter integer PTR_W  = 28    // ring offset width
) (
  // Clock and reset
  input  wire                    clk,               // core clock
  input  wire                    rst_n,             // reset, active low, asynchronous
  // Ring configuration (register file copies)
  input  wire [NUM_CH*PTR_W-1:0] ring_rd_ptr,       // CH_BS_RD_PTR of channel n at [n*PTR_W]
  input  wire [      NUM_CH-1:0] ring_size_wr,      // pulse: CH_BS_SIZE written (W := 0)
  // Slice start
  input  wire                    ring_st_valid,     // slice offered
  output wire                    ring_st_ready,     // slice taken
  input  wire [        CH_W-1:0] ring_st_ch,        // channel
  input  wire [      FTAG_W-1:0] ring_st_ftag,      // frame tag
  input  wire [      ADDR_W-1:0] ring_st_base,      // CH_BS_BASE (256-byte aligned)
  input  wire [       PTR_W-1:0] ring_st_size,      // CH_BS_SIZE (a multiple of 256)
  output wire [             3:0] ring_st_lane,      // lane of the channel's offset W
  // Slice beats
  input  wire                    ring_in_valid,     // beat offered
  output wire                    ring_in_ready,     // beat taken
  input  wire [      DATA_W-1:0] ring_in_data,      // beat, little-endian lanes
  input  wire [    DATA_W/8-1:0] ring_in_strb,      // lanes holding bytes
  input  wire [             4:0] ring_in_nb,        // bytes in the beat
  input  wire                    ring_in_last,      // last beat of the slice
  input  wire                    ring_drop,         // level: discard the slice in progress
  input  wire                    ring_undo,         // pulse: the reported slice was dropped
  // Memory-port client BSW
  output wire                    ring_aw_valid,     // write request offered
  input  wire                    ring_aw_ready,     // request taken
  output reg  [      ADDR_W-1:0] ring_aw_addr,      // beat-aligned byte address
  output reg  [             4:0] ring_aw_len,       // beats - 1
  output reg  [        CH_W-1:0] ring_aw_ch,        // channel
  output reg  [      FTAG_W-1:0] ring_aw_ftag,      // frame tag
  output wire                    ring_w_valid,      // beat offered
  input  wire                    ring_w_ready,      // beat taken
  output wire [      DATA_W-1:0] ring_w_data,       // beat, little-endian
  output wire [    DATA_W/8-1:0] ring_w_strb,       // byte strobes
  output wire                    ring_w_last,       // last beat of the burst
  input  wire                    ring_b_valid,      // event: write response, in order
  // Slice done and ring stall
  output reg                     ring_sdn_valid,    // slice done offered
  input  wire                    ring_sdn_ready,    // taken
  output reg  [        CH_W-1:0] ring_sdn_ch,       // channel
  output reg  [      FTAG_W-1:0] ring_sdn_ftag,     // frame tag
  output reg  [       PTR_W-1:0] ring_sdn_wptr,     // offset after the slice's last byte
  output reg                     ring_sdn_drop,     // the slice was discarded
  output reg                     ring_stall_valid,  // event: the channel waits for space
  output reg  [        CH_W-1:0] ring_stall_ch      // that channel
);

  localparam integer BEAT_B = DATA_W / 8;  // bytes per beat
  localparam integer BEAT_SH = $clog2(BEAT_B);
  localparam integer NBEATS = 256 / BEAT_B;  // beats per 256-byte block
  localparam integer BI_W = $clog2(NBEATS);  // beat index in the block
  localparam integer RW = DATA_W + BEAT_B;  // burst buffer word: strobes and data

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_ring: DATA_W must be 64 or 128");
    end
    if ((PTR_W < 9) || (PTR_W > 32)) begin : g_bad_ptr_w
      $error("fv_nal_ring: PTR_W must be from 9 to 32");
    end
  endgenerate

  // Per-channel write offset W (ahead of the published pointer by the slice in progress)
  reg  [ PTR_W-1:0] wp_q                                                    [0:NUM_CH-1];
  // Current slice
  reg               sl_active;  // a slice is being written
  reg  [  CH_W-1:0] sl_ch;
  reg  [FTAG_W-1:0] sl_ftag;
  reg  [ADDR_W-1:0] sl_base;
  reg  [ PTR_W-1:0] sl_size;
  reg  [ PTR_W-1:0] sl_w;  // offset of the next byte
  reg  [ PTR_W-1:0] sl_w0;  // offset of the slice's first byte
  reg               sl_ended;  // last beat taken, waiting for responses
  reg               sl_dq;  // ring_drop has been seen during the slice
  // Banks of the burst buffer (one 256-byte block each)
  reg  [       1:0] bk_any;  // the bank holds bytes
  reg  [       1:0] bk_full;  // the bank is closed (block end or slice end)
  reg  [  BI_W-1:0] bk_first                                                [       0:1];
  reg  [  BI_W-1:0] bk_lastb                                                [       0:1];
  reg  [ PTR_W-1:0] bk_off                                                  [       0:1];
  reg  [       8:0] bk_bytes                                                [       0:1];
  reg               wb;  // bank being filled
  reg               ib;  // bank being issued
  // Issue
  reg               is_aw;  // burst issued, request or beats going
  reg               aw_done;  // the burst's request has been taken
  reg  [  BI_W-1:0] rd_beat;  // next beat to read from the bank
  reg  [       5:0] rd_left;  // beats of the burst still to read
  reg               rv;  // a read beat waits in the RAM output
  reg  [  BI_W-1:0] is_beat;  // index of the beat waiting in the RAM output
  reg               stall_q;  // stall already reported for this burst
  reg  [       6:0] pend_n;  // bursts written, response outstanding

  // RD_PTR of the slice's channel
  wire [ PTR_W-1:0] rd_arr                                                  [0:NUM_CH-1];
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_rd
      assign rd_arr[gc] = ring_rd_ptr[gc*PTR_W+:PTR_W];
    end
  endgenerate

  wire [PTR_W-1:0] st_w = wp_q[ring_st_ch];
  assign ring_st_lane = {{(4 - BEAT_SH) {1'b0}}, st_w[BEAT_SH-1:0]};

  wire             sl_take = ring_st_valid && !sl_active;
  wire [ BI_W-1:0] by_beat = sl_w[BI_W+BEAT_SH-1:BEAT_SH];  // beat of the incoming beat
  wire [PTR_W-1:0] sl_w_add = sl_w + {{(PTR_W - 5) {1'b0}}, ring_in_nb};
  wire [PTR_W-1:0] sl_w_inc = (sl_w_add == sl_size) ? {PTR_W{1'b0}} : sl_w_add;
  wire             by_blk_end = (sl_w_add[7:0] == 8'h00);  // the beat ends its block
  wire             by_take;

  assign ring_st_ready = !sl_active;
  assign ring_in_ready = sl_active && !sl_ended && !bk_full[wb];
  assign by_take       = ring_in_valid && ring_in_ready;

  // Free space: (RD_PTR - W - 1) mod S, with W the burst's first offset
  wire [PTR_W-1:0] rd_sel = rd_arr[sl_ch];
  wire [PTR_W-1:0] is_off = bk_off[ib];
  wire [PTR_W-1:0] free_raw = rd_sel - is_off - 1'b1;
  wire [PTR_W-1:0] free_b = (rd_sel > is_off) ? free_raw : (free_raw + sl_size);
  wire space_ok = ({{(PTR_W - 9) {1'b0}}, bk_bytes[ib]} <= free_b);
  wire sl_drop = ring_drop || sl_dq;  // the slice is dropped
  wire wait_sp = bk_full[ib] && !is_aw && !space_ok && !sl_drop;
  wire issue = bk_full[ib] && !is_aw && space_ok && !sl_drop;
  wire discard = bk_full[ib] && !is_aw && sl_drop;  // a dropped slice's bank: no burst
  wire beat_take = ring_w_valid && ring_w_ready;
  wire burst_done;
  wire rd_en = is_aw && (rd_left != 6'd0) && (!rv || beat_take);
  wire [RW-1:0] rd_word;
  wire sl_fin = sl_ended && (bk_any == 2'b00) && !is_aw && (pend_n == 7'd0) && !ring_sdn_valid;

  assign ring_aw_valid = is_aw && !aw_done;
  assign ring_w_valid  = is_aw && aw_done && rv;
  assign ring_w_last   = (is_beat == bk_lastb[ib]);
  assign burst_done    = beat_take && ring_w_last;
  assign ring_w_data   = rd_word[DATA_W-1:0];
  assign ring_w_strb   = rd_word[RW-1:DATA_W];

  // Slice state and the per-channel offsets
  integer ci;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_active <= 1'b0;
      sl_ended  <= 1'b0;
      sl_dq     <= 1'b0;
      for (ci = 0; ci < NUM_CH; ci = ci + 1) wp_q[ci] <= {PTR_W{1'b0}};
    end else begin
      for (ci = 0; ci < NUM_CH; ci = ci + 1) begin
        if (ring_size_wr[ci]) wp_q[ci] <= {PTR_W{1'b0}};
      end
      if (sl_take) begin
        sl_active <= 1'b1;
        sl_ended  <= 1'b0;
      end else if (by_take && ring_in_last) begin
        sl_ended <= 1'b1;
      end else if (sl_fin) begin
        // all bursts written and answered: publish
        sl_active   <= 1'b0;
        sl_ended    <= 1'b0;
        wp_q[sl_ch] <= sl_drop ? sl_w0 : sl_w;
      end else if (ring_undo) begin
        // the slice-table record of the reported slice was not written
        wp_q[sl_ch] <= sl_w0;
      end
      if (sl_take) sl_dq <= 1'b0;
      else if (sl_active && ring_drop) sl_dq <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sl_take) begin
      sl_ch   <= ring_st_ch;
      sl_ftag <= ring_st_ftag;
      sl_base <= ring_st_base;
      sl_size <= ring_st_size;
      sl_w    <= st_w;
      sl_w0   <= st_w;
    end else if (by_take) begin
      sl_w <= sl_w_inc;
    end
  end

  // Bank fill: the beat goes to word {wb, beat index}
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_any  <= 2'b00;
      bk_full <= 2'b00;
      wb      <= 1'b0;
      ib      <= 1'b0;
    end else begin
      if (by_take) begin
        bk_any[wb]  <= 1'b1;
        bk_full[wb] <= by_blk_end || ring_in_last;
        if (by_blk_end || ring_in_last) wb <= !wb;
      end
      if (burst_done || discard) begin
        bk_any[ib]  <= 1'b0;
        bk_full[ib] <= 1'b0;
        ib          <= !ib;
      end
    end
  end

  always @(posedge clk) begin
    if (by_take) begin
      if (!bk_any[wb]) begin
        bk_first[wb] <= by_beat;
        bk_off[wb]   <= sl_w;
        bk_bytes[wb] <= {4'd0, ring_in_nb};
      end else begin
        bk_bytes[wb] <= bk_bytes[wb] + {4'd0, ring_in_nb};
      end
      bk_lastb[wb] <= by_beat;
    end
  end

  fv_ram_1r1w #(
    .WIDTH (RW),
    .DEPTH (2 * NBEATS),
    .ADDR_W(BI_W + 1)
  ) u_bbuf (
    .clk    (clk),
    .wr_en  (by_take),
    .wr_addr({wb, by_beat}),
    .wr_data({ring_in_strb, ring_in_data}),
    .rd_en  (rd_en),
    .rd_addr({ib, rd_beat}),
    .rd_data(rd_word)
  );

  // Issue: request, then the beats from bk_first to bk_lastb read ahead of the beat channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_aw   <= 1'b0;
      aw_done <= 1'b0;
      stall_q <= 1'b0;
      rv      <= 1'b0;
    end else begin
      if (issue) begin
        is_aw   <= 1'b1;
        aw_done <= 1'b0;
        stall_q <= 1'b0;
      end else if (discard) begin
        stall_q <= 1'b0;
      end else if (burst_done) begin
        is_aw <= 1'b0;
      end else if (ring_aw_valid && ring_aw_ready) begin
        aw_done <= 1'b1;
      end
      if (wait_sp) stall_q <= 1'b1;
      if (rd_en) rv <= 1'b1;
      else if (beat_take) rv <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ring_aw_addr <= sl_base + {{(ADDR_W - PTR_W) {1'b0}}, is_off[PTR_W-1:BEAT_SH],
                                 {BEAT_SH{1'b0}}};
      ring_aw_len <= {{(5 - BI_W) {1'b0}}, bk_lastb[ib] - bk_first[ib]};
      ring_aw_ch <= sl_ch;
      ring_aw_ftag <= sl_ftag;
      rd_beat <= bk_first[ib];
      rd_left <= {{(5 - BI_W) {1'b0}}, bk_lastb[ib] - bk_first[ib]} + 6'd1;
    end else if (rd_en) begin
      rd_beat <= rd_beat + 1'b1;
      rd_left <= rd_left - 6'd1;
    end
    if (rd_en) is_beat <= rd_beat;
  end

  // Stall event: once per waiting burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_stall_valid <= 1'b0;
    end else begin
      ring_stall_valid <= wait_sp && !stall_q;
    end
  end

  always @(posedge clk) begin
    if (wait_sp && !stall_q) ring_stall_ch <= sl_ch;
  end

  // Outstanding bursts (responses return in order; at most ORD_DEPTH + 3 <= 67 of the port)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_n <= 7'd0;
    else pend_n <= pend_n + {6'd0, burst_done} - {6'd0, ring_b_valid};
  end

  // Slice done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_sdn_valid <= 1'b0;
    end else if (sl_fin) begin
      ring_sdn_valid <= 1'b1;
    end else if (ring_sdn_ready) begin
      ring_sdn_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sl_fin) begin
      ring_sdn_ch   <= sl_ch;
      ring_sdn_ftag <= sl_ftag;
      ring_sdn_wptr <= sl_drop ? sl_w0 : sl_w;
      ring_sdn_drop <= sl_drop;
    end
  end

endmodule
