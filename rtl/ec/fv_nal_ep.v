// fv_nal_ep: start codes and emulation prevention of the NAL packer (Annex B, clause 7.4.1).
// Function: NAL unit beats in (stream order), ring-aligned beats out. Before a beat marked
//   ep_in_first it inserts the start code 00 00 00 01 and restarts the zero count; inside a NAL
//   unit it inserts 0x03 before every byte <= 0x03 that follows two zero bytes
//   (doc/algorithms-coding.rst, Emulation prevention), every byte position of a beat decided in
//   parallel: each byte is a map of the zero count (0..2), and the beat's prefix compositions
//   form a log-depth network over two registered stages; the count carried across beats, row
//   joins and the ring wrap is one map application. The positions after insertion are a prefix
//   sum; the bytes are scattered into an expanded beat and a byte funnel packs them into beats
//   aligned to the ring (ep_arm_lane: the byte lane of the slice's first ring offset, leading
//   strobes low). The beat marked ep_in_send ends the ring slice; its final beat leaves marked
//   last.
// Pipeline: S1 input, S2 and S3 map prefixes, S4 zero count and insertion flags, S5 positions,
//   S6 expanded beat, S7 funnel and output register: 7 cycles from input to output.
// Throughput: one beat per cycle in and out while insertions fit (the funnel holds 3 beats).
// Handshakes: valid/ready on both sides; ep_in_ready depends only on registers; outputs from
//   registers. ep_arm_valid (pulse) arms the funnel for one ring slice and may not arrive while
//   one is armed.
module fv_nal_ep #(
  parameter integer DATA_W = 128  // beat width, bits (64 or 128)
) (
  // Clock and reset
  input  wire                clk,           // core clock
  input  wire                rst_n,         // reset, active low, asynchronous
  // Ring slice start
  input  wire                ep_arm_valid,  // pulse: a ring slice starts
  input  wire [         3:0] ep_arm_lane,   // byte lane of its first ring offset
  // Input beats (NAL unit bytes before emulation prevention)
  input  wire                ep_in_valid,   // beat offered
  output wire                ep_in_ready,   // beat taken
  input  wire [  DATA_W-1:0] ep_in_data,    // bytes in stream order, first at the MSB
  input  wire [         4:0] ep_in_nb,      // bytes in the beat, 1..DATA_W / 8
  input  wire                ep_in_first,   // the beat starts a NAL unit (start code first)
  input  wire                ep_in_send,    // the beat ends the ring slice
  // Output beats (Annex B byte stream, ring aligned)
  output reg                 ep_out_valid,  // beat offered
  input  wire                ep_out_ready,  // beat taken
  output reg  [  DATA_W-1:0] ep_out_data,   // beat, little-endian lanes
  output reg  [DATA_W/8-1:0] ep_out_strb,   // lanes holding bytes (contiguous)
  output reg  [         4:0] ep_out_nb,     // bytes in the beat
  output reg                 ep_out_last    // the beat ends the ring slice
);

  localparam integer B = DATA_W / 8;  // bytes per beat
  localparam integer XN = B + B / 2 + 4;  // expanded beat: bytes, 0x03 bytes, start code
  localparam integer CAP = 3 * B;  // funnel bytes
  localparam integer FW = 6;  // funnel fill width
  localparam integer PW = 5;  // expanded positions, 0..XN - 1
  localparam integer CW = 4;  // insertions per beat, 0..B / 2

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_ep: DATA_W must be 64 or 128");
    end
  endgenerate

  // Zero-count maps: three 2-bit images, [1:0] of count 0, [3:2] of 1, [5:4] of 2
  localparam [5:0] MAP_ID = 6'b10_01_00;  // byte outside the beat
  localparam [5:0] MAP_ZERO = 6'b01_10_01;  // 0x00 (at count 2 after its 0x03: count 1)
  localparam [5:0] MAP_NZ = 6'b00_00_00;  // any other byte

  // later o earlier: the image of earlier's image under later
  function automatic [5:0] cmp;
    input [5:0] later;
    input [5:0] earlier;
    integer s;
    begin
      for (s = 0; s < 3; s = s + 1) begin
        case (earlier[2*s+:2])
          2'd0:    cmp[2*s+:2] = later[1:0];
          2'd1:    cmp[2*s+:2] = later[3:2];
          default: cmp[2*s+:2] = later[5:4];
        endcase
      end
    end
  endfunction

  function automatic [1:0] app;
    input [5:0] m;
    input [1:0] z;
    begin
      case (z)
        2'd0:    app = m[1:0];
        2'd1:    app = m[3:2];
        default: app = m[5:4];
      endcase
    end
  endfunction

  // Loop indices, one per always block, so that each has one driver
  integer i1;
  integer i2;
  integer i3;
  integer i4;
  integer i5;
  integer i6;
  integer i7;
  integer k;

  // Pipeline advance: every stage moves when the funnel takes S6 or S6 is empty
  reg     v1;
  reg     v2;
  reg     v3;
  reg     v4;
  reg     v5;
  reg     v6;
  wire    take7;
  wire    en = !v6 || take7;

  assign ep_in_ready = en;

  // ---------------------------------------------------------------------------------------
  // S1: input register
  // ---------------------------------------------------------------------------------------
  reg [DATA_W-1:0] s1_data;
  reg [       4:0] s1_nb;
  reg              s1_first;
  reg              s1_send;

  always @(posedge clk) begin
    if (en && ep_in_valid) begin
      s1_data  <= ep_in_data;
      s1_nb    <= ep_in_nb;
      s1_first <= ep_in_first;
      s1_send  <= ep_in_send;
    end
  end

  // Byte maps, insertion candidates (<= 0x03) and byte valid flags
  reg [6*B-1:0] m0;
  reg [  B-1:0] le3_0;
  reg [  B-1:0] bv_0;
  reg [    7:0] by;
  always @(*) begin
    for (i1 = 0; i1 < B; i1 = i1 + 1) begin
      by          = s1_data[DATA_W-1-8*i1-:8];
      bv_0[i1]    = (i1[4:0] < s1_nb);
      le3_0[i1]   = bv_0[i1] && (by <= 8'h03);
      m0[6*i1+:6] = !bv_0[i1] ? MAP_ID : (by == 8'h00) ? MAP_ZERO : MAP_NZ;
    end
  end

  // Prefix levels 1 and 2 (distances 1, 2)
  reg [6*B-1:0] m1;
  reg [6*B-1:0] m2;
  always @(*) begin
    m1[5:0] = m0[5:0];
    for (i2 = 1; i2 < B; i2 = i2 + 1) m1[6*i2+:6] = cmp(m0[6*i2+:6], m0[6*i2-6+:6]);
    m2[11:0] = m1[11:0];
    for (i2 = 2; i2 < B; i2 = i2 + 1) m2[6*i2+:6] = cmp(m1[6*i2+:6], m1[6*i2-12+:6]);
  end

  // ---------------------------------------------------------------------------------------
  // S2: partial prefixes
  // ---------------------------------------------------------------------------------------
  reg [   6*B-1:0] s2_m;
  reg [     B-1:0] s2_le3;
  reg [     B-1:0] s2_bv;
  reg [DATA_W-1:0] s2_data;
  reg [       4:0] s2_nb;
  reg              s2_first;
  reg              s2_send;

  always @(posedge clk) begin
    if (en && v1) begin
      s2_m     <= m2;
      s2_le3   <= le3_0;
      s2_bv    <= bv_0;
      s2_data  <= s1_data;
      s2_nb    <= s1_nb;
      s2_first <= s1_first;
      s2_send  <= s1_send;
    end
  end

  // Prefix levels 3 and 4 (distances 4, 8)
  reg [6*B-1:0] m3;
  reg [6*B-1:0] m4;
  always @(*) begin
    m3[23:0] = s2_m[23:0];
    for (i3 = 4; i3 < B; i3 = i3 + 1) m3[6*i3+:6] = cmp(s2_m[6*i3+:6], s2_m[6*i3-24+:6]);
    m4[47:0] = m3[47:0];
    for (i3 = 8; i3 < B; i3 = i3 + 1) m4[6*i3+:6] = cmp(m3[6*i3+:6], m3[6*i3-48+:6]);
  end

  // ---------------------------------------------------------------------------------------
  // S3: inclusive prefixes (map of bytes 0..i)
  // ---------------------------------------------------------------------------------------
  reg [   6*B-1:0] s3_p;
  reg [     B-1:0] s3_le3;
  reg [     B-1:0] s3_bv;
  reg [DATA_W-1:0] s3_data;
  reg [       4:0] s3_nb;
  reg              s3_first;
  reg              s3_send;

  always @(posedge clk) begin
    if (en && v2) begin
      s3_p     <= m4;
      s3_le3   <= s2_le3;
      s3_bv    <= s2_bv;
      s3_data  <= s2_data;
      s3_nb    <= s2_nb;
      s3_first <= s2_first;
      s3_send  <= s2_send;
    end
  end

  // Zero count before each byte from the count carried in (0 after a start code)
  reg  [  1:0] zc;  // zero count after the previous beat
  wire [  1:0] z_st = s3_first ? 2'd0 : zc;
  reg  [B-1:0] ins;
  reg  [  1:0] zb;
  always @(*) begin
    ins[0] = s3_le3[0] && (z_st == 2'd2);
    for (i4 = 1; i4 < B; i4 = i4 + 1) begin
      zb      = app(s3_p[6*i4-6+:6], z_st);
      ins[i4] = s3_le3[i4] && (zb == 2'd2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) zc <= 2'd0;
    else if (en && v3) zc <= app(s3_p[6*(B-1)+:6], z_st);
  end

  // ---------------------------------------------------------------------------------------
  // S4: insertion flags
  // ---------------------------------------------------------------------------------------
  reg [     B-1:0] s4_ins;
  reg [     B-1:0] s4_bv;
  reg [DATA_W-1:0] s4_data;
  reg [       4:0] s4_nb;
  reg              s4_first;
  reg              s4_send;

  always @(posedge clk) begin
    if (en && v3) begin
      s4_ins   <= ins;
      s4_bv    <= s3_bv;
      s4_data  <= s3_data;
      s4_nb    <= s3_nb;
      s4_first <= s3_first;
      s4_send  <= s3_send;
    end
  end

  // Insertions at or before each byte: prefix sum (distances 1, 2, 4, 8)
  reg [CW*B-1:0] c0;
  reg [CW*B-1:0] c1;
  reg [CW*B-1:0] c2;
  reg [CW*B-1:0] c3;
  reg [CW*B-1:0] c4;
  reg [PW*B-1:0] pos;
  always @(*) begin
    for (i5 = 0; i5 < B; i5 = i5 + 1) c0[CW*i5+:CW] = {{(CW - 1) {1'b0}}, s4_ins[i5]};
    c1[CW*1-1:0] = c0[CW*1-1:0];
    for (i5 = 1; i5 < B; i5 = i5 + 1) c1[CW*i5+:CW] = c0[CW*i5+:CW] + c0[CW*i5-CW*1+:CW];
    c2[CW*2-1:0] = c1[CW*2-1:0];
    for (i5 = 2; i5 < B; i5 = i5 + 1) c2[CW*i5+:CW] = c1[CW*i5+:CW] + c1[CW*i5-CW*2+:CW];
    c3[CW*4-1:0] = c2[CW*4-1:0];
    for (i5 = 4; i5 < B; i5 = i5 + 1) c3[CW*i5+:CW] = c2[CW*i5+:CW] + c2[CW*i5-CW*4+:CW];
    c4[CW*8-1:0] = c3[CW*8-1:0];
    for (i5 = 8; i5 < B; i5 = i5 + 1) c4[CW*i5+:CW] = c3[CW*i5+:CW] + c3[CW*i5-CW*8+:CW];
    for (i5 = 0; i5 < B; i5 = i5 + 1) begin
      pos[PW*i5+:PW] = i5[PW-1:0] + {2'b00, s4_first, 2'b00} + {1'b0, c4[CW*i5+:CW]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // S5: expanded position of each byte (its 0x03, if any, one before it)
  // ---------------------------------------------------------------------------------------
  reg [  PW*B-1:0] s5_pos;
  reg [     B-1:0] s5_ins;
  reg [     B-1:0] s5_bv;
  reg [DATA_W-1:0] s5_data;
  reg [       4:0] s5_n;
  reg              s5_first;
  reg              s5_send;

  always @(posedge clk) begin
    if (en && v4) begin
      s5_pos   <= pos;
      s5_ins   <= s4_ins;
      s5_bv    <= s4_bv;
      s5_data  <= s4_data;
      s5_n     <= s4_nb + {2'b00, s4_first, 2'b00} + {1'b0, c4[CW*(B-1)+:CW]};
      s5_first <= s4_first;
      s5_send  <= s4_send;
    end
  end

  // Scatter: each expanded byte is an AND-OR over the beat's bytes
  reg [8*XN-1:0] xb;
  always @(*) begin
    for (k = 0; k < XN; k = k + 1) begin
      xb[8*(XN-1-k)+:8] = 8'h00;
      if (s5_first && (k == 3)) xb[8*(XN-1-k)+:8] = 8'h01;
      for (i6 = 0; i6 < B; i6 = i6 + 1) begin
        if (s5_bv[i6] && (s5_pos[PW*i6+:PW] == k[PW-1:0])) begin
          xb[8*(XN-1-k)+:8] = xb[8*(XN-1-k)+:8] | s5_data[DATA_W-1-8*i6-:8];
        end
        if (s5_ins[i6] && (s5_pos[PW*i6+:PW] == (k[PW-1:0] + 1'b1))) begin
          xb[8*(XN-1-k)+:8] = xb[8*(XN-1-k)+:8] | 8'h03;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // S6: expanded beat, first byte at the MSB
  // ---------------------------------------------------------------------------------------
  reg [8*XN-1:0] s6_x;
  reg [     4:0] s6_n;
  reg            s6_send;

  always @(posedge clk) begin
    if (en && v5) begin
      s6_x    <= xb;
      s6_n    <= s5_n;
      s6_send <= s5_send;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      v2 <= 1'b0;
      v3 <= 1'b0;
      v4 <= 1'b0;
      v5 <= 1'b0;
      v6 <= 1'b0;
    end else if (en) begin
      v1 <= ep_in_valid;
      v2 <= v1;
      v3 <= v2;
      v4 <= v3;
      v5 <= v4;
      v6 <= v5;
    end
  end

  // ---------------------------------------------------------------------------------------
  // S7: byte funnel (first byte at the MSB) and ring-aligned output beats
  // ---------------------------------------------------------------------------------------
  localparam [FW-1:0] F_B = B[FW-1:0];
  localparam [FW:0] F_CAP = CAP[FW:0];

  reg  [8*CAP-1:0] f_buf;
  reg  [   FW-1:0] f_fill;  // bytes held, placeholders of the first beat included
  reg  [      3:0] f_lead;  // placeholders at the front of the next beat out
  reg              f_armed;  // a ring slice is armed
  reg              f_flush;  // the slice's last bytes are held
  wire             out_free = !ep_out_valid || ep_out_ready;
  wire             f_ge_b = (f_fill >= F_B);
  wire             f_emit = out_free && f_armed && (f_ge_b || (f_flush && (f_fill != 0)));
  wire [   FW-1:0] f_out_n = f_ge_b ? F_B : f_fill;  // bytes of the beat out (with leads)
  wire             f_tail = f_flush && (f_fill <= F_B);
  wire [   FW-1:0] f_fe = f_emit ? (f_fill - f_out_n) : f_fill;
  wire [8*CAP-1:0] f_sh = f_emit ? (f_buf << (8 * B)) : f_buf;
  wire [8*CAP-1:0] f_keep = ~({(8 * CAP) {1'b1}} >> {f_fe, 3'b000});
  wire [8*CAP-1:0] f_place = {s6_x, {(8 * (CAP - XN)) {1'b0}}} >> {f_fe, 3'b000};

  assign take7 = v6 && f_armed && !f_flush && (({1'b0, f_fill} + {2'b00, s6_n}) <= F_CAP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_fill  <= {FW{1'b0}};
      f_lead  <= 4'd0;
      f_armed <= 1'b0;
      f_flush <= 1'b0;
    end else if (ep_arm_valid) begin
      f_fill  <= {2'b00, ep_arm_lane};
      f_lead  <= ep_arm_lane;
      f_armed <= 1'b1;
      f_flush <= 1'b0;
    end else begin
      if (take7) f_fill <= f_fe + {1'b0, s6_n};
      else f_fill <= f_fe;
      if (f_emit) f_lead <= 4'd0;
      if (take7 && s6_send) f_flush <= 1'b1;
      else if (f_emit && f_tail) f_flush <= 1'b0;
      if (f_emit && f_tail) f_armed <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take7) f_buf <= (f_sh & f_keep) | f_place;
    else if (f_emit) f_buf <= f_sh;
  end

  // Output register: lane j holds funnel byte j
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ep_out_valid <= 1'b0;
    else if (out_free) ep_out_valid <= f_emit;
  end

  always @(posedge clk) begin
    if (f_emit) begin
      for (i7 = 0; i7 < B; i7 = i7 + 1) begin
        ep_out_data[8*i7+:8] <= f_buf[8*CAP-1-8*i7-:8];
        ep_out_strb[i7]      <= (i7[3:0] >= f_lead) && (i7[FW-1:0] < f_out_n);
      end
      ep_out_nb   <= f_out_n[4:0] - {1'b0, f_lead};
      ep_out_last <= f_tail;
    end
  end

endmodule
