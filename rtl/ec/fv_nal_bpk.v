// fv_nal_bpk: bit packer of the NAL packer: left-aligned fields to NAL unit beats.
// Function: appends each field (0..DATA_W bits, left aligned: bit DATA_W-1 first) to a
//   2 DATA_W-bit buffer at the running bit offset (a funnel shifter) and sends the buffer's
//   bytes as beats of DATA_W / 8 bytes in stream order (the first byte in bits
//   [DATA_W-1 -: 8]). A field marked align pads zero bits up to the next byte boundary; a
//   field marked first starts a NAL unit and is taken only when the buffer is empty, so every
//   NAL unit starts a beat (marked first); after a field marked last (byte aligned by the
//   producer) the NAL unit's final beat, full or partial, leaves marked last with its byte
//   count.
// Pipeline: A (input register) -> B (placement after the fill, shift by 0..DATA_W; a beat out
//   per cycle) -> output register.
// Throughput: one field per cycle while the fill after the beat going out is at most DATA_W
//   bits; one beat per cycle out.
// Handshakes: valid/ready on bpk_in_* and bpk_out_*; bpk_in_ready depends only on registers
//   and bpk_out_ready; outputs from registers.
module fv_nal_bpk #(
  parameter integer DATA_W = 128  // field and beat width, bits (64 or 128)
) (
  // Clock and reset
  input  wire              clk,            // core clock
  input  wire              rst_n,          // reset, active low, asynchronous
  // Fields
  input  wire              bpk_in_valid,   // field offered
  output wire              bpk_in_ready,   // field taken
  input  wire [DATA_W-1:0] bpk_in_code,    // field, left aligned
  input  wire [       7:0] bpk_in_len,     // length 0..DATA_W
  input  wire              bpk_in_align,   // pad zeros to the byte boundary after the field
  input  wire              bpk_in_first,   // first field of a NAL unit
  input  wire              bpk_in_last,    // last field of a NAL unit (byte aligned after it)
  // Beats
  output reg               bpk_out_valid,  // beat offered
  input  wire              bpk_out_ready,  // beat taken
  output reg  [DATA_W-1:0] bpk_out_data,   // bytes in stream order, first at the MSB
  output reg  [       4:0] bpk_out_nb,     // bytes in the beat, 1..DATA_W / 8
  output reg               bpk_out_first,  // the beat starts a NAL unit
  output reg               bpk_out_last    // the beat ends a NAL unit
);

  localparam integer BUF_W = 2 * DATA_W;  // fill below DATA_W plus one field
  localparam integer CNT_W = 9;  // fill count 0..2 DATA_W

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_bpk: DATA_W must be 64 or 128");
    end
  endgenerate

  localparam [CNT_W-1:0] CNT_BEAT = DATA_W[CNT_W-1:0];  // bits of a beat

  // Stage A: field register
  reg a_valid;
  reg [DATA_W-1:0] a_code;
  reg [7:0] a_len;
  reg a_align;
  reg a_first;
  reg a_last;
  // Stage B: buffer, MSB first
  reg [BUF_W-1:0] b_buf;
  reg [CNT_W-1:0] b_cnt;
  reg b_fpend;  // the next beat out starts a NAL unit
  reg b_lpend;  // the NAL unit's last field is in the buffer

  wire out_free = !bpk_out_valid || bpk_out_ready;
  wire b_full = (b_cnt >= CNT_BEAT);  // a whole beat is held
  wire b_tail = b_lpend && (b_cnt <= CNT_BEAT);  // the held bits end the NAL unit
  wire emit = out_free && (b_full || (b_lpend && (b_cnt != {CNT_W{1'b0}})));
  wire [CNT_W-1:0] cnt_e = !emit ? b_cnt : b_full ? (b_cnt - CNT_BEAT) : {CNT_W{1'b0}};
  wire lp_e = b_lpend && !(emit && b_tail);  // last field still held after emit
  wire a_take = a_valid && (cnt_e <= CNT_BEAT) && !lp_e && (!a_first || (cnt_e == {CNT_W{1'b0}}));

  assign bpk_in_ready = !a_valid || a_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (bpk_in_ready) a_valid <= bpk_in_valid;
  end

  always @(posedge clk) begin
    if (bpk_in_valid && bpk_in_ready) begin
      a_code  <= bpk_in_code & ~({DATA_W{1'b1}} >> bpk_in_len);  // bits past the length cleared
      a_len   <= bpk_in_len;
      a_align <= bpk_in_align;
      a_first <= bpk_in_first;
      a_last  <= bpk_in_last;
    end
  end

  // Placement: the field goes right after the cnt_e bits still held (funnel shift)
  wire [BUF_W-1:0] place = {a_code, {DATA_W{1'b0}}} >> cnt_e;
  wire [CNT_W-1:0] cnt_sum = cnt_e + {1'b0, a_len};
  wire [CNT_W-1:0] cnt_up8 = (cnt_sum[2:0] == 3'd0) ? cnt_sum : {cnt_sum[CNT_W-1:3] + 1'b1, 3'd0};
  wire [BUF_W-1:0] buf_sh = emit ? {b_buf[DATA_W-1:0], {DATA_W{1'b0}}} : b_buf;
  wire [BUF_W-1:0] keep = ~({BUF_W{1'b1}} >> cnt_e);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_cnt   <= {CNT_W{1'b0}};
      b_fpend <= 1'b0;
      b_lpend <= 1'b0;
    end else begin
      if (a_take) b_cnt <= a_align ? cnt_up8 : cnt_sum;
      else b_cnt <= cnt_e;
      if (a_take && a_first) b_fpend <= 1'b1;
      else if (emit) b_fpend <= 1'b0;
      if (a_take && a_last) b_lpend <= 1'b1;
      else if (emit && b_tail) b_lpend <= 1'b0;
    end
  end

  // Bits beyond the fill are cleared when a field is placed, so padding needs no write
  always @(posedge clk) begin
    if (a_take) b_buf <= (buf_sh & keep) | place;
    else if (emit) b_buf <= buf_sh;
  end

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bpk_out_valid <= 1'b0;
    else if (out_free) bpk_out_valid <= emit;
  end

  always @(posedge clk) begin
    if (emit) begin
      bpk_out_data  <= b_buf[BUF_W-1-:DATA_W];
      bpk_out_nb    <= b_full ? CNT_BEAT[7:3] : b_cnt[7:3];
      bpk_out_first <= b_fpend;
      bpk_out_last  <= b_tail;
    end
  end

endmodule
