// fv_nal_ring: bitstream ring writer of the NAL packer (doc/formats.rst, bitstream ring).
// Function: takes one slice at a time (ring_st_*: channel, frame tag, ring base and size),
//   then its Annex B bytes (ring_in_*, the last one marked), and writes them at the channel's
//   internal offset W, wrapping at the ring size. Bytes are gathered into one burst per
//   256-byte aligned block of the ring (at most 256 bytes, never across a 256-byte boundary,
//   so never across the ring end); a beat's unused bytes have their strobes low. A burst of n
//   bytes is issued only when n <= (RD_PTR - W_burst - 1) mod S; while it waits, the channel's
//   stall event is raised once. After the write response of the slice's last burst, the slice
//   is reported (ring_sdn_*) with the offset after its last byte (the new CH_BS_WR_PTR); when
//   ring_drop is high at that point the slice is discarded: W returns to the slice's first
//   offset, and the report carries that offset and ring_sdn_drop = 1.
// Throughput: one byte per cycle into the burst buffer; a burst of k beats holds the input for
//   k + 2 cycles. Latency: slice done one cycle after its last write response.
// Handshakes: valid/ready on ring_st_*, ring_in_*, the BSW request and beat (the beat follows
//   its request), ring_sdn_*; the write response is an event; outputs from registers.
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
  // Slice bytes
  input  wire                    ring_in_valid,     // byte offered
  output wire                    ring_in_ready,     // byte taken
  input  wire [             7:0] ring_in_byte,      // byte
  input  wire                    ring_in_last,      // last byte of the slice
  input  wire                    ring_drop,         // level: discard the slice in progress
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

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_ring: DATA_W must be 64 or 128");
    end
    if ((PTR_W < 9) || (PTR_W > 32)) begin : g_bad_ptr_w
      $error("fv_nal_ring: PTR_W must be from 9 to 32");
    end
  endgenerate

  // Per-channel write offset W (ahead of the published pointer by the slice in progress)
  reg  [   PTR_W-1:0] wp_q                                                      [0:NUM_CH-1];
  // Current slice
  reg                 sl_active;  // a slice is being written
  reg  [    CH_W-1:0] sl_ch;
  reg  [  FTAG_W-1:0] sl_ftag;
  reg  [  ADDR_W-1:0] sl_base;
  reg  [   PTR_W-1:0] sl_size;
  reg  [   PTR_W-1:0] sl_w;  // offset of the next byte
  reg  [   PTR_W-1:0] sl_w0;  // offset of the slice's first byte
  reg                 sl_ended;  // last byte taken, waiting for responses
  // Burst buffer: beats of the current 256-byte block
  reg  [  DATA_W-1:0] bb_data                                                   [0:NBEATS-1];
  reg  [DATA_W/8-1:0] bb_strb                                                   [0:NBEATS-1];
  reg  [    BI_W-1:0] bb_first;  // first beat holding bytes
  reg  [   PTR_W-1:0] bb_off;  // ring offset of the burst's first byte
  reg  [         8:0] bb_bytes;  // bytes in the burst
  reg                 bb_any;  // the burst holds bytes
  reg                 bb_full;  // the burst is closed (block end or slice end)
  reg                 bb_last;  // the burst ends the slice
  // Issue
  reg                 is_aw;  // request issued, beats going
  reg  [    BI_W-1:0] is_beat;  // beat being sent
  reg                 stall_q;  // stall already reported for this burst
  reg                 aw_done;  // the burst's request has been taken
  reg  [    BI_W-1:0] bb_lastbeat;  // last beat holding bytes
  reg  [         4:0] pend_n;  // bursts written, response outstanding
  wire                sl_take;
  wire                by_take;
  wire [    BI_W-1:0] by_beat;  // beat of the incoming byte
  wire [ BEAT_SH-1:0] by_lane;  // lane of the incoming byte
  wire [   PTR_W-1:0] sl_w_inc;  // offset after the incoming byte
  wire                by_blk_end;  // the byte is the last of its 256-byte block
  wire [   PTR_W-1:0] rd_sel;  // RD_PTR of the slice's channel
  wire [   PTR_W-1:0] free_raw;  // RD_PTR - W_burst - 1
  wire [   PTR_W-1:0] free_b;  // free space modulo S
  wire                space_ok;
  wire                issue;  // the request goes out this cycle
  wire                beat_take;
  wire                burst_done;

  // RD_PTR of the slice's channel
  wire [   PTR_W-1:0] rd_arr                                                    [0:NUM_CH-1];
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_rd
      assign rd_arr[gc] = ring_rd_ptr[gc*PTR_W+:PTR_W];
    end
  endgenerate
  assign rd_sel        = rd_arr[sl_ch];
  assign by_beat       = sl_w[BI_W+BEAT_SH-1:BEAT_SH];
  assign by_lane       = sl_w[BEAT_SH-1:0];
  assign sl_w_inc      = ((sl_w + 1'b1) == sl_size) ? {PTR_W{1'b0}} : (sl_w + 1'b1);
  assign by_blk_end    = (sl_w[7:0] == 8'hFF);

  assign ring_st_ready = !sl_active;
  assign sl_take       = ring_st_valid && !sl_active;
  assign ring_in_ready = sl_active && !sl_ended && !bb_full;
  assign by_take       = ring_in_valid && ring_in_ready;

  // Free space: (RD_PTR - W - 1) mod S, with W the burst's first offset
  assign free_raw      = rd_sel - bb_off - 1'b1;
  assign free_b        = (rd_sel > bb_off) ? free_raw : (free_raw + sl_size);
  assign space_ok      = ({{(PTR_W - 9) {1'b0}}, bb_bytes} <= free_b);
  assign issue         = bb_full && bb_any && !is_aw && space_ok;
  assign ring_aw_valid = is_aw && !aw_done;
  assign ring_w_valid  = is_aw && aw_done;
  assign beat_take     = ring_w_valid && ring_w_ready;
  assign ring_w_last   = (is_beat == bb_lastbeat);
  assign burst_done    = beat_take && ring_w_last;

  // Beat data
  assign ring_w_data   = bb_data[is_beat];
  assign ring_w_strb   = bb_strb[is_beat];

  // Slice state and the per-channel offsets
  integer ci;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_active <= 1'b0;
      sl_ended  <= 1'b0;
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
      end else if (sl_ended && !bb_any && !is_aw && (pend_n == 5'd0) && !ring_sdn_valid) begin
        // all bursts written and answered: publish
        sl_active   <= 1'b0;
        sl_ended    <= 1'b0;
        wp_q[sl_ch] <= ring_drop ? sl_w0 : sl_w;
      end
    end
  end

  always @(posedge clk) begin
    if (sl_take) begin
      sl_ch   <= ring_st_ch;
      sl_ftag <= ring_st_ftag;
      sl_base <= ring_st_base;
      sl_size <= ring_st_size;
      sl_w    <= wp_q[ring_st_ch];
      sl_w0   <= wp_q[ring_st_ch];
    end else if (by_take) begin
      sl_w <= sl_w_inc;
    end
  end

  // Burst buffer fill
  integer bi;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bb_any  <= 1'b0;
      bb_full <= 1'b0;
    end else if (by_take) begin
      bb_any  <= 1'b1;
      bb_full <= by_blk_end || ring_in_last;
    end else if (burst_done) begin
      bb_any  <= 1'b0;
      bb_full <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (by_take) begin
      if (!bb_any) begin
        bb_first <= by_beat;
        bb_off   <= sl_w;
        bb_bytes <= 9'd1;
        for (bi = 0; bi < NBEATS; bi = bi + 1) bb_strb[bi] <= {(DATA_W / 8) {1'b0}};
      end else begin
        bb_bytes <= bb_bytes + 9'd1;
      end
      bb_data[by_beat][{by_lane, 3'd0}+:8] <= ring_in_byte;
      bb_strb[by_beat][by_lane]            <= 1'b1;
      bb_lastbeat                          <= by_beat;
      bb_last                              <= ring_in_last;
    end
  end

  // Issue: request, then the beats from bb_first to bb_lastbeat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_aw   <= 1'b0;
      aw_done <= 1'b0;
      stall_q <= 1'b0;
    end else begin
      if (issue) begin
        is_aw   <= 1'b1;
        aw_done <= 1'b0;
        stall_q <= 1'b0;
      end else if (burst_done) begin
        is_aw <= 1'b0;
      end else if (ring_aw_valid && ring_aw_ready) begin
        aw_done <= 1'b1;
      end
      if (bb_full && bb_any && !is_aw && !space_ok) stall_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ring_aw_addr <= sl_base + {{(ADDR_W - PTR_W) {1'b0}}, bb_off[PTR_W-1:BEAT_SH],
                                 {BEAT_SH{1'b0}}};
      ring_aw_len <= {{(5 - BI_W) {1'b0}}, bb_lastbeat - bb_first};
      ring_aw_ch <= sl_ch;
      ring_aw_ftag <= sl_ftag;
      is_beat <= bb_first;
    end else if (beat_take) begin
      is_beat <= is_beat + 1'b1;
    end
  end

  // Stall event: once per waiting burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_stall_valid <= 1'b0;
    end else begin
      ring_stall_valid <= bb_full && bb_any && !is_aw && !space_ok && !stall_q;
    end
  end

  always @(posedge clk) begin
    if (bb_full && bb_any && !is_aw && !space_ok && !stall_q) ring_stall_ch <= sl_ch;
  end

  // Outstanding bursts (responses return in order)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_n <= 5'd0;
    else pend_n <= pend_n + {4'd0, burst_done} - {4'd0, ring_b_valid};
  end

  // Slice done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_sdn_valid <= 1'b0;
    end else if (sl_ended && !bb_any && !is_aw && (pend_n == 5'd0) && !ring_sdn_valid) begin
      ring_sdn_valid <= 1'b1;
    end else if (ring_sdn_ready) begin
      ring_sdn_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sl_ended && !bb_any && !is_aw && (pend_n == 5'd0) && !ring_sdn_valid) begin
      ring_sdn_ch   <= sl_ch;
      ring_sdn_ftag <= sl_ftag;
      ring_sdn_wptr <= ring_drop ? sl_w0 : sl_w;
      ring_sdn_drop <= ring_drop;
    end
  end

  // Deliberately unread: the burst's slice-end flag (the slice end is tracked by sl_ended)
  wire unused_ring = bb_last;

endmodule
