// fv_nal_bpk: bit packer of the NAL packer: (code, length) pairs to NAL unit bytes.
// Function: appends each pair's code (right aligned, 0..32 bits) MSB first to a 48-bit
//   buffer and sends the buffer's bytes in order. A pair marked align pads zero bits after
//   its code up to the next byte boundary (pcm_alignment_zero_bit, rbsp_trailing_bits); a pair
//   marked first starts a NAL unit and is taken only when the buffer is empty, its first byte
//   leaves marked first; after a pair marked last (byte aligned by the producer) the NAL
//   unit's final byte leaves marked last.
// Pipeline: A (input register: left alignment, shift by 32 - length) -> B (placement after
//   the fill, shift by at most 16, one byte out per cycle) -> output register.
// Throughput: one pair per cycle while the fill after the byte going out is at most 16 bits;
//   one byte per cycle out.
// Handshakes: valid/ready on bpk_in_* and bpk_out_*; bpk_in_ready depends only on registers
//   and bpk_out_ready; outputs from registers.
module fv_nal_bpk (
  // Clock and reset
  input  wire        clk,            // core clock
  input  wire        rst_n,          // reset, active low, asynchronous
  // Pairs
  input  wire        bpk_in_valid,   // pair offered
  output wire        bpk_in_ready,   // pair taken
  input  wire [31:0] bpk_in_code,    // code, right aligned
  input  wire [ 5:0] bpk_in_len,     // length 0..32
  input  wire        bpk_in_align,   // pad zeros to the byte boundary after the code
  input  wire        bpk_in_first,   // first pair of a NAL unit
  input  wire        bpk_in_last,    // last pair of a NAL unit (byte aligned after it)
  // Bytes
  output reg         bpk_out_valid,  // byte offered
  input  wire        bpk_out_ready,  // byte taken
  output reg  [ 7:0] bpk_out_byte,   // byte
  output reg         bpk_out_first,  // first byte of a NAL unit
  output reg         bpk_out_last    // last byte of a NAL unit
);

  localparam integer BUF_W = 48;  // buffer: 16 bits of fill plus one 32-bit code
  localparam integer CNT_W = 6;  // fill count 0..48

  // Stage A: left-aligned pair
  reg              a_valid;
  reg  [     31:0] a_code;
  reg  [      5:0] a_len;
  reg              a_align;
  reg              a_first;
  reg              a_last;
  // Stage B: buffer, MSB first
  reg  [BUF_W-1:0] b_buf;
  reg  [CNT_W-1:0] b_cnt;
  reg              b_fpend;  // the next byte out is the first of a NAL unit
  reg              b_lpend;  // the NAL unit's last pair is in the buffer
  wire             out_free;
  wire             emit;  // a byte leaves the buffer this cycle
  wire [CNT_W-1:0] cnt_e;  // fill after the byte leaving
  wire             a_take;
  wire [     31:0] in_left;  // input code left aligned
  wire [BUF_W-1:0] place;  // stage A code placed after the fill
  wire [CNT_W-1:0] cnt_sum;
  wire [CNT_W-1:0] cnt_up8;  // cnt_sum rounded up to a multiple of 8
  wire [BUF_W-1:0] buf_sh;
  wire [BUF_W-1:0] keep;  // the cnt_e filled bits

  assign out_free     = !bpk_out_valid || bpk_out_ready;
  assign emit         = out_free && (b_cnt >= 6'd8);
  assign cnt_e        = emit ? (b_cnt - 6'd8) : b_cnt;
  assign a_take       = a_valid && (cnt_e <= 6'd16) && (!a_first || (cnt_e == 6'd0));
  assign bpk_in_ready = !a_valid || a_take;

  // Left alignment (a zero length gives a zero code)
  assign in_left      = (bpk_in_len == 6'd0) ? 32'd0 : (bpk_in_code << (6'd32 - bpk_in_len));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (bpk_in_ready) a_valid <= bpk_in_valid;
  end

  always @(posedge clk) begin
    if (bpk_in_valid && bpk_in_ready) begin
      a_code  <= in_left;
      a_len   <= bpk_in_len;
      a_align <= bpk_in_align;
      a_first <= bpk_in_first;
      a_last  <= bpk_in_last;
    end
  end

  // Placement: the code goes right after the cnt_e bits already held
  assign place   = {a_code, 16'd0} >> cnt_e;
  assign cnt_sum = cnt_e + a_len;
  assign cnt_up8 = (cnt_sum[2:0] == 3'd0) ? cnt_sum : {cnt_sum[CNT_W-1:3] + 3'd1, 3'd0};
  assign buf_sh  = emit ? {b_buf[BUF_W-9:0], 8'd0} : b_buf;
  assign keep    = ~({BUF_W{1'b1}} >> cnt_e);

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
      else if (emit && (b_cnt == 6'd8)) b_lpend <= 1'b0;
    end
  end

  // Bits beyond the fill are cleared when a code is placed, so padding needs no write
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
      bpk_out_byte  <= b_buf[BUF_W-1-:8];
      bpk_out_first <= b_fpend;
      bpk_out_last  <= b_lpend && (b_cnt == 6'd8);
    end
  end

endmodule
