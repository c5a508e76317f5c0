// fv_vlc_res: residual_block_cavlc coder (ITU-T Rec. H.264, clause 7.3.5.3.2, 9.2) with a raw
//   pair bypass, so that one in-order element stream carries a whole macroblock_layer.
// Function: a block element (levels in coded order, nC class) leaves as (code, length) pairs in
//   bitstream order: coeff_token with the trailing_ones_sign_flags, one pair per level
//   (level_prefix and level_suffix), then total_zeros with the run_before codes packed into
//   pairs of up to 32 bits. A raw element (code, length, tag) passes unchanged, in order; only
//   raw elements carry a tag to the output (block pairs leave with tag 0).
// Pipeline: S1 input register (sign/magnitude, masks) -> S2 TotalCoeff, top three nonzero
//   coefficients -> walker (one nonzero coefficient per cycle, highest scan position first;
//   coeff_token in the block's first cycle) -> L1 suffixLength -> L2 levelCode -> L3 escape
//   and prefix -> L4 code assembly -> output register (fv_skid). total_zeros and run_before
//   leave the walker into R1 (table lookup, packing) and a run FIFO that the output drains
//   after the block's last level pair.
// Throughput: a block takes 1 + TotalCoeff walker cycles; the output emits 1 + (TotalCoeff -
//   TrailingOnes) + ceil(total_zeros and run_before bits / 32) pairs, overlapped with the next
//   block's walk. A raw element takes one cycle. Latency: 7 cycles from input to first pair.
// Handshakes: valid/ready on vlc_in_* and vlc_out_*; vlc_out_valid comes from a register.
// Inputs: levels are 16-bit two's complement with magnitude at most 4,095 (the quantizer's
//   clamp is 2,063); entries beyond the block's coefficient count are ignored.
module fv_vlc_res #(
  parameter integer TAG_W = 4  // raw element tag width
) (
  // Clock and reset
  input  wire             clk,            // core clock
  input  wire             rst_n,          // reset, active low, asynchronous
  // Element input (from fv_vlc_mb)
  input  wire             vlc_in_valid,   // element offered
  output wire             vlc_in_ready,   // element accepted at this edge when valid
  input  wire             vlc_in_raw,     // 1: raw pair; 0: residual block
  input  wire [     31:0] vlc_in_code,    // raw: code, right aligned
  input  wire [      5:0] vlc_in_len,     // raw: length 0..32
  input  wire [TAG_W-1:0] vlc_in_tag,     // raw: tag passed to the output
  input  wire [    255:0] vlc_in_lvl,     // block: level of coded coefficient i at [16i +: 16]
  input  wire [      4:0] vlc_in_nc,      // block: nC, 0..16 (ignored for chroma DC)
  input  wire             vlc_in_cdc,     // block: chroma DC (nC = -1, maxNumCoeff 4)
  input  wire             vlc_in_ac,      // block: maxNumCoeff 15 (Intra16x16 AC, chroma AC)
  // Pair output (to fv_vlc_pack)
  output wire             vlc_out_valid,  // pair offered
  input  wire             vlc_out_ready,  // pair taken
  output wire [     31:0] vlc_out_code,   // code, right aligned
  output wire [      5:0] vlc_out_len,    // length 0..32
  output wire [TAG_W-1:0] vlc_out_tag     // tag of a raw element, else 0
);

  // Elaboration-time parameter check
  generate
    if ((TAG_W < 1) || (TAG_W > 16)) begin : g_bad_tag_w
      $error("fv_vlc_res: TAG_W must be from 1 to 16");
    end
  endgenerate

  localparam integer MAG_W = 12;  // level magnitude
  localparam integer RUNQ_DEPTH = 8;  // run FIFO array entries
  localparam integer RUNQ_W = 32 + 6 + 1;  // code, length, end of block
  localparam [2:0] COL_CDC = 3'd4;  // coeff_token column of nC = -1

  // Log-depth helpers (synthesis runs without logic restructuring)
  // Highest set bit as one-hot: x & ~(suffix-OR of the bits above).
  function [15:0] hi_onehot;
    input [15:0] x;
    reg [15:0] q;
    begin
      q         = x;
      q         = q | (q >> 1);
      q         = q | (q >> 2);
      q         = q | (q >> 4);
      q         = q | (q >> 8);
      hi_onehot = x & ~(q >> 1);
    end
  endfunction

  // Binary position of a one-hot vector
  function [3:0] onehot_pos;
    input [15:0] h;
    begin
      onehot_pos[0] = |(h & 16'hAAAA);
      onehot_pos[1] = |(h & 16'hCCCC);
      onehot_pos[2] = |(h & 16'hF0F0);
      onehot_pos[3] = |(h & 16'hFF00);
    end
  endfunction

  // Population count of 16 bits as an adder tree
  function [4:0] popcount16;
    input [15:0] x;
    reg     [1:0] s1[0:7];
    reg     [2:0] s2[0:3];
    reg     [3:0] s3[0:1];
    integer       i;
    begin
      for (i = 0; i < 8; i = i + 1) s1[i] = {1'b0, x[2*i]} + {1'b0, x[2*i+1]};
      for (i = 0; i < 4; i = i + 1) s2[i] = {1'b0, s1[2*i]} + {1'b0, s1[2*i+1]};
      for (i = 0; i < 2; i = i + 1) s3[i] = {1'b0, s2[2*i]} + {1'b0, s2[2*i+1]};
      popcount16 = {1'b0, s3[0]} + {1'b0, s3[1]};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // S1: input register. Levels become sign and magnitude; masks of nonzero and unit levels.
  // ---------------------------------------------------------------------------------------
  reg                 s1_valid;
  reg                 s1_raw;
  reg  [        31:0] s1_code;
  reg  [         5:0] s1_len;
  reg  [   TAG_W-1:0] s1_tag;
  reg  [16*MAG_W-1:0] s1_mag;
  reg  [        15:0] s1_neg;
  reg  [        15:0] s1_nz;
  reg  [        15:0] s1_one;
  reg  [         2:0] s1_col;
  reg                 s1_cdc;
  reg                 s1_ac;
  wire                s1_free;
  wire                s1_load;

  wire [        15:0] in_range;  // coefficients that exist in the block
  wire [16*MAG_W-1:0] in_mag;
  wire [        15:0] in_neg;
  wire [        15:0] in_nz;
  wire [        15:0] in_one;
  wire [         2:0] in_col;

  assign in_range = vlc_in_cdc ? 16'h000F : (vlc_in_ac ? 16'h7FFF : 16'hFFFF);

  genvar gi;
  generate
    for (gi = 0; gi < 16; gi = gi + 1) begin : g_in
      wire [15:0] lvl = vlc_in_lvl[16*gi +: 16];
      wire [15:0] mag = lvl[15] ? (~lvl + 16'd1) : lvl;
      assign in_mag[MAG_W*gi +: MAG_W] = mag[MAG_W-1:0];
      assign in_neg[gi]                = lvl[15];
      assign in_nz[gi]                 = in_range[gi] && (lvl != 16'd0);
      assign in_one[gi]                = (mag == 16'd1);
    end
  endgenerate

  assign in_col = vlc_in_cdc ? COL_CDC :
                  (vlc_in_nc < 5'd2) ? 3'd0 :
                  (vlc_in_nc < 5'd4) ? 3'd1 :
                  (vlc_in_nc < 5'd8) ? 3'd2 : 3'd3;

  assign vlc_in_ready = s1_free;
  assign s1_load = vlc_in_valid && s1_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_free) s1_valid <= vlc_in_valid;
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s1_raw  <= vlc_in_raw;
      s1_code <= vlc_in_code;
      s1_len  <= vlc_in_len;
      s1_tag  <= vlc_in_tag;
      s1_mag  <= in_mag;
      s1_neg  <= in_neg;
      s1_nz   <= in_raw_mask(vlc_in_raw, in_nz);
      s1_one  <= in_one;
      s1_col  <= in_col;
      s1_cdc  <= vlc_in_cdc;
      s1_ac   <= vlc_in_ac;
    end
  end

  // A raw element has no coefficients
  function [15:0] in_raw_mask;
    input raw;
    input [15:0] nz;
    begin
      in_raw_mask = raw ? 16'd0 : nz;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // S2: TotalCoeff, the three highest nonzero coefficients (trailing-one candidates), the
  // position after the last nonzero coefficient.
  // ---------------------------------------------------------------------------------------
  reg                 s2_valid;
  reg                 s2_raw;
  reg  [        31:0] s2_code;
  reg  [         5:0] s2_len;
  reg  [   TAG_W-1:0] s2_tag;
  reg  [16*MAG_W-1:0] s2_mag;
  reg  [        15:0] s2_neg;
  reg  [        15:0] s2_nz;
  reg  [         2:0] s2_col;
  reg                 s2_cdc;
  reg                 s2_ac;
  reg  [         4:0] s2_tc;  // TotalCoeff
  reg  [         4:0] s2_endp;  // last nonzero position + 1 (0: none)
  reg  [         2:0] s2_top_nz;  // k-th highest nonzero exists, k = 0..2
  reg  [         2:0] s2_top_one;  // k-th highest nonzero is +-1
  reg  [         2:0] s2_top_neg;  // k-th highest nonzero is negative
  wire                s2_free;
  wire                s2_take;  // walker takes the S2 element

  wire [        15:0] a_h1;
  wire [        15:0] a_h2;
  wire [        15:0] a_h3;

  assign a_h1    = hi_onehot(s1_nz);
  assign a_h2    = hi_onehot(s1_nz & ~a_h1);
  assign a_h3    = hi_onehot(s1_nz & ~a_h1 & ~a_h2);
  assign s1_free = !s1_valid || s2_free;
  assign s2_free = !s2_valid || s2_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (s2_free) s2_valid <= s1_valid;
  end

  always @(posedge clk) begin
    if (s1_valid && s2_free) begin
      s2_raw     <= s1_raw;
      s2_code    <= s1_code;
      s2_len     <= s1_len;
      s2_tag     <= s1_tag;
      s2_mag     <= s1_mag;
      s2_neg     <= s1_neg;
      s2_nz      <= s1_nz;
      s2_col     <= s1_col;
      s2_cdc     <= s1_cdc;
      s2_ac      <= s1_ac;
      s2_tc      <= popcount16(s1_nz);
      s2_endp    <= (s1_nz == 16'd0) ? 5'd0 : ({1'b0, onehot_pos(a_h1)} + 5'd1);
      s2_top_nz  <= {|a_h3, |a_h2, |a_h1};
      s2_top_one <= {|(a_h3 & s1_one), |(a_h2 & s1_one), |(a_h1 & s1_one)};
      s2_top_neg <= {|(a_h3 & s1_neg), |(a_h2 & s1_neg), |(a_h1 & s1_neg)};
    end
  end

  // Block parameters derived from S2 for the coeff_token cycle
  wire [ 1:0] b_t1;  // TrailingOnes
  wire [ 2:0] b_signs;  // trailing_ones_sign_flags, first flag at the MSB
  wire [ 4:0] b_maxc;  // maxNumCoeff
  wire [ 4:0] b_tz;  // total_zeros
  wire        b_tzc;  // total_zeros is coded
  wire        b_sl0;  // initial suffixLength
  wire [15:0] b_ct_code;
  wire [ 4:0] b_ct_len;

  assign b_t1 = !(s2_top_nz[0] && s2_top_one[0]) ? 2'd0 :
                !(s2_top_nz[1] && s2_top_one[1]) ? 2'd1 :
                !(s2_top_nz[2] && s2_top_one[2]) ? 2'd2 : 2'd3;
  assign b_signs = (b_t1 == 2'd0) ? 3'b000 :
                   (b_t1 == 2'd1) ? {2'b00, s2_top_neg[0]} :
                   (b_t1 == 2'd2) ? {1'b0, s2_top_neg[0], s2_top_neg[1]} :
                   {s2_top_neg[0], s2_top_neg[1], s2_top_neg[2]};
  assign b_maxc = s2_cdc ? 5'd4 : (s2_ac ? 5'd15 : 5'd16);
  assign b_tz = s2_endp - s2_tc;
  assign b_tzc = (s2_tc != 5'd0) && (s2_tc != b_maxc);
  assign b_sl0 = (s2_tc > 5'd10) && (b_t1 != 2'd3);

  fv_vlc_ctok u_ctok (
    .ctok_col (s2_col),
    .ctok_tc  (s2_tc),
    .ctok_t1  (b_t1),
    .ctok_code(b_ct_code),
    .ctok_len (b_ct_len)
  );

  // ---------------------------------------------------------------------------------------
  // Walker: coeff_token element in the block's first cycle (loaded straight from S2), then
  // one nonzero coefficient per cycle from the highest scan position down.
  // ---------------------------------------------------------------------------------------
  localparam [1:0] K_PAIR = 2'd0;  // raw pair or coeff_token pair
  localparam [1:0] K_CT = 2'd1;  // coeff_token pair (sets suffixLength)
  localparam [1:0] K_CF = 2'd2;  // coefficient

  reg                    wk_busy;  // coefficient steps of a block remain
  reg     [        15:0] wk_rem;  // nonzero coefficients not yet walked
  reg     [16*MAG_W-1:0] wk_mag;
  reg     [        15:0] wk_neg;
  reg     [         3:0] wk_k;  // index of the next coefficient, from the top
  reg     [         1:0] wk_t1;
  reg     [         3:0] wk_prev;  // position of the previous coefficient
  reg     [         4:0] wk_left;  // TotalCoeff - k
  reg                    wk_tzc;  // the block codes total_zeros and run_before

  // Walker output element (W)
  reg                    w_valid;
  reg     [         1:0] w_kind;
  reg     [        31:0] w_code;
  reg     [         5:0] w_len;
  reg     [   TAG_W-1:0] w_tag;
  reg     [   MAG_W-1:0] w_mag;
  reg                    w_neg;
  reg                    w_t1;  // coefficient is a trailing one (no level pair)
  reg                    w_first;  // first level after fewer than three trailing ones
  reg                    w_sl0;  // K_CT: initial suffixLength
  reg                    w_last;  // last element of the block
  reg                    w_runs;  // the block has run FIFO entries to drain

  // R1: total_zeros or run_before element for the run path
  reg                    r1_valid;
  reg                    r1_tz;  // 1: total_zeros, 0: run_before
  reg                    r1_flush;  // last element of the block's run data
  reg                    r1_cdc;
  reg     [         4:0] r1_tc;
  reg     [         4:0] r1_tzv;  // total_zeros
  reg     [         3:0] r1_prev;  // run_before: position of the coefficient
  reg     [         3:0] r1_pos;  // run_before: position of the next lower one
  reg     [         4:0] r1_left;  // run_before: nonzeros below the coefficient
  wire                   r1_take;
  wire                   rp_two_push;  // flush with a code that does not fit
  wire                   runq_in_ready;

  wire                   w_free;  // W can load an element this cycle
  wire                   r1_free;
  wire                   step_ok;  // walker may act this cycle
  wire                   wk_load;  // take a new element from S2
  wire                   wk_step;  // walk one coefficient
  wire    [        15:0] wk_h;  // coefficient walked: one-hot
  wire    [         3:0] wk_pos;
  wire    [        15:0] wk_rem_next;
  reg     [   MAG_W-1:0] wk_mag_sel;
  wire                   wk_neg_sel;
  integer                bi;

  assign wk_h        = hi_onehot(wk_rem);
  assign wk_pos      = onehot_pos(wk_h);
  assign wk_rem_next = wk_rem & ~wk_h;
  assign wk_neg_sel  = |(wk_h & wk_neg);

  // One-hot AND-OR selection of the walked magnitude
  always @(*) begin
    for (bi = 0; bi < MAG_W; bi = bi + 1) begin
      wk_mag_sel[bi] = |(wk_h & mag_column(wk_mag, bi));
    end
  end

  function [15:0] mag_column;
    input [16*MAG_W-1:0] m;
    input integer b;
    integer c;
    begin
      mag_column = 16'd0;
      for (c = 0; c < 16; c = c + 1) mag_column[c] = m[MAG_W*c + b];
    end
  endfunction

  assign r1_free = !r1_valid || r1_take;
  assign step_ok = w_free && r1_free;
  assign wk_load = step_ok && !wk_busy && s2_valid;
  assign wk_step = step_ok && wk_busy;
  assign s2_take = wk_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_busy <= 1'b0;
    end else if (wk_load) begin
      wk_busy <= !s2_raw && (s2_tc != 5'd0);
    end else if (wk_step) begin
      wk_busy <= (wk_rem_next != 16'd0);
    end
  end

  always @(posedge clk) begin
    if (wk_load) begin
      wk_rem  <= s2_nz;
      wk_mag  <= s2_mag;
      wk_neg  <= s2_neg;
      wk_k    <= 4'd0;
      wk_t1   <= b_t1;
      wk_left <= s2_tc;
      wk_tzc  <= b_tzc;
    end else if (wk_step) begin
      wk_rem  <= wk_rem_next;
      wk_k    <= wk_k + 4'd1;
      wk_prev <= wk_pos;
      wk_left <= wk_left - 5'd1;
    end
  end

  // W register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_valid <= 1'b0;
    else if (w_free) w_valid <= wk_load || wk_step;
  end

  always @(posedge clk) begin
    if (wk_load) begin
      w_kind  <= s2_raw ? K_PAIR : K_CT;
      w_code  <= s2_raw ? s2_code : ({16'd0, b_ct_code} << b_t1) | {29'd0, b_signs};
      w_len   <= s2_raw ? s2_len : ({1'b0, b_ct_len} + {4'd0, b_t1});
      w_tag   <= s2_raw ? s2_tag : {TAG_W{1'b0}};
      w_sl0   <= b_sl0;
      w_t1    <= 1'b0;
      w_first <= 1'b0;
      w_last  <= s2_raw || (s2_tc == 5'd0);
      w_runs  <= 1'b0;
    end else if (wk_step) begin
      w_kind  <= K_CF;
      w_tag   <= {TAG_W{1'b0}};
      w_mag   <= wk_mag_sel;
      w_neg   <= wk_neg_sel;
      w_t1    <= ({1'b0, wk_k} < {3'd0, wk_t1});
      w_first <= ({1'b0, wk_k} == {3'd0, wk_t1}) && (wk_t1 != 2'd3);
      w_last  <= (wk_rem_next == 16'd0);
      w_runs  <= wk_tzc;
    end
  end

  // R1 register: total_zeros at the coeff_token cycle, run_before of the previous
  // coefficient at each later step, flush at the block's last step.
  wire r1_new_tz;
  wire r1_new_run;

  assign r1_new_tz  = wk_load && !s2_raw && b_tzc;
  assign r1_new_run = wk_step && wk_tzc && ((wk_k != 4'd0) || (wk_rem_next == 16'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid <= 1'b0;
    else if (r1_free) r1_valid <= r1_new_tz || r1_new_run;
  end

  always @(posedge clk) begin
    if (r1_new_tz) begin
      r1_tz    <= 1'b1;
      r1_flush <= 1'b0;
      r1_cdc   <= s2_cdc;
      r1_tc    <= s2_tc;
      r1_tzv   <= b_tz;
    end else if (r1_new_run) begin
      r1_tz    <= 1'b0;
      r1_flush <= (wk_rem_next == 16'd0);
      r1_prev  <= wk_prev;
      r1_pos   <= wk_pos;
      r1_left  <= (wk_k == 4'd0) ? 5'd0 : wk_left;
    end else if (rp_two_push && runq_in_ready) begin
      // flush whose code did not fit: the pending code is pushed now, the flush remains
      r1_tz   <= 1'b0;
      r1_left <= {1'b0, r1_prev};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Run path: table lookup and packing of total_zeros and run_before codes into the FIFO
  // ---------------------------------------------------------------------------------------
  wire [       4:0] rp_zl;  // zerosLeft before this run_before
  wire [       3:0] rp_run;
  wire [       2:0] rp_zl_idx;
  wire [       8:0] rp_tz_code;
  wire [       3:0] rp_tz_len;
  wire [      10:0] rp_rb_code;
  wire [       3:0] rp_rb_len;
  wire              rp_c_valid;  // R1 carries a code
  wire [      10:0] rp_c_code;
  wire [       3:0] rp_c_len;
  reg               rp_pend_valid;
  reg  [      31:0] rp_pend_code;
  reg  [       5:0] rp_pend_len;
  wire              rp_fits;
  wire [      31:0] rp_merged;
  wire              runq_in_valid;
  reg  [RUNQ_W-1:0] runq_in_data;
  wire              runq_out_valid;
  wire              runq_out_ready;
  wire [RUNQ_W-1:0] runq_out_data;
  wire [       3:0] runq_level;

  assign rp_zl     = {1'b0, r1_prev} - r1_left;
  assign rp_run    = r1_prev - r1_pos - 4'd1;
  assign rp_zl_idx = (rp_zl > 5'd6) ? 3'd7 : rp_zl[2:0];

  fv_vlc_ztab u_ztab (
    .tz_cdc (r1_cdc),
    .tz_tc  (r1_tc[3:0]),
    .tz_tz  (r1_tzv[3:0]),
    .tz_code(rp_tz_code),
    .tz_len (rp_tz_len),
    .rb_zl  (rp_zl_idx),
    .rb_run (rp_run),
    .rb_code(rp_rb_code),
    .rb_len (rp_rb_len)
  );

  // A run_before exists while zeros remain (r1_left = 0 marks a flush without a run)
  assign rp_c_valid = r1_tz || ((r1_left != 5'd0) && (rp_zl != 5'd0));
  assign rp_c_code = r1_tz ? {2'b00, rp_tz_code} : rp_rb_code;
  assign rp_c_len = r1_tz ? rp_tz_len : rp_rb_len;
  assign rp_fits = ({1'b0, rp_pend_len} + {3'd0, rp_c_len}) <= 7'd32;
  assign rp_merged = (rp_pend_code << rp_c_len) | {21'd0, rp_c_code};
  assign rp_two_push = r1_flush && rp_c_valid && rp_pend_valid && !rp_fits;
  assign r1_take = r1_valid && runq_in_ready && !rp_two_push;

  // Push decision
  assign runq_in_valid = r1_valid && runq_in_ready &&
                         (r1_flush || (rp_c_valid && rp_pend_valid && !rp_fits));

  always @(*) begin
    if (!rp_pend_valid) begin
      runq_in_data = {21'd0, rp_c_code, 2'd0, rp_c_len, r1_flush};
    end else if (rp_c_valid && rp_fits) begin
      runq_in_data = {rp_merged, rp_pend_len + {2'd0, rp_c_len}, r1_flush};
    end else begin
      runq_in_data = {rp_pend_code, rp_pend_len, r1_flush && !rp_c_valid};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_pend_valid <= 1'b0;
    end else if (r1_valid && runq_in_ready) begin
      if (r1_flush && !rp_two_push) rp_pend_valid <= 1'b0;
      else if (rp_c_valid) rp_pend_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (r1_valid && runq_in_ready && rp_c_valid) begin
      if (!rp_pend_valid || !rp_fits) begin
        rp_pend_code <= {21'd0, rp_c_code};
        rp_pend_len  <= {2'd0, rp_c_len};
      end else begin
        rp_pend_code <= rp_merged;
        rp_pend_len  <= rp_pend_len + {2'd0, rp_c_len};
      end
    end
  end

  fv_fifo_sync #(
    .WIDTH  (RUNQ_W),
    .DEPTH  (RUNQ_DEPTH),
    .OUT_REG(1),
    .LEVEL_W(4)
  ) u_runq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (runq_in_valid),
    .in_ready (runq_in_ready),
    .in_data  (runq_in_data),
    .out_valid(runq_out_valid),
    .out_ready(runq_out_ready),
    .out_data (runq_out_data),
    .level    (runq_level)
  );

  // ---------------------------------------------------------------------------------------
  // Level path L1..L4
  // ---------------------------------------------------------------------------------------
  reg              l1_valid;
  reg  [      1:0] l1_kind;
  reg  [     31:0] l1_code;
  reg  [      5:0] l1_len;
  reg  [TAG_W-1:0] l1_tag;
  reg  [MAG_W-1:0] l1_mag;
  reg              l1_neg;
  reg              l1_t1;
  reg              l1_first;
  reg  [      2:0] l1_sl;  // suffixLength used by this level
  reg              l1_last;
  reg              l1_runs;
  reg  [      2:0] sl_state;  // suffixLength for the block's next level
  wire             l1_free;
  wire             w_lvl;  // W holds a level (not a trailing one)
  wire [      2:0] sl_one;  // suffixLength after the first-level rule
  reg  [MAG_W-1:0] sl_thr;  // 3 << (suffixLength - 1)
  wire [      2:0] sl_next;

  assign w_free  = !w_valid || l1_free;
  assign w_lvl   = (w_kind == K_CF) && !w_t1;
  assign sl_one  = (sl_state == 3'd0) ? 3'd1 : sl_state;
  assign sl_next = ((w_mag > sl_thr) && (sl_one != 3'd6)) ? (sl_one + 3'd1) : sl_one;

  always @(*) begin
    case (sl_one)
      3'd1:    sl_thr = 12'd3;
      3'd2:    sl_thr = 12'd6;
      3'd3:    sl_thr = 12'd12;
      3'd4:    sl_thr = 12'd24;
      3'd5:    sl_thr = 12'd48;
      default: sl_thr = 12'd4095;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l1_valid <= 1'b0;
    else if (l1_free) l1_valid <= w_valid;
  end

  always @(posedge clk) begin
    if (w_valid && l1_free) begin
      l1_kind  <= w_kind;
      l1_code  <= w_code;
      l1_len   <= w_len;
      l1_tag   <= w_tag;
      l1_mag   <= w_mag;
      l1_neg   <= w_neg;
      l1_t1    <= w_t1;
      l1_first <= w_first;
      l1_sl    <= sl_state;
      l1_last  <= w_last;
      l1_runs  <= w_runs;
      if (w_kind == K_CT) sl_state <= {2'd0, w_sl0};
      else if (w_lvl) sl_state <= sl_next;
    end
  end

  // L2: levelCode = 2 (|level| - 1 - first adjustment) + sign
  reg              l2_valid;
  reg              l2_pair;  // element is a pair (raw or coeff_token)
  reg              l2_lvl;  // element is a level
  reg  [     31:0] l2_code;
  reg  [      5:0] l2_len;
  reg  [TAG_W-1:0] l2_tag;
  reg  [     12:0] l2_lc;  // levelCode
  reg  [      2:0] l2_sl;
  reg              l2_last;
  reg              l2_runs;
  wire             l2_free;
  wire [MAG_W-1:0] l1_mag_m;

  assign l1_free  = !l1_valid || l2_free;
  assign l1_mag_m = l1_mag - (l1_first ? 12'd2 : 12'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l2_valid <= 1'b0;
    else if (l2_free) l2_valid <= l1_valid;
  end

  always @(posedge clk) begin
    if (l1_valid && l2_free) begin
      l2_pair <= (l1_kind != K_CF);
      l2_lvl  <= (l1_kind == K_CF) && !l1_t1;
      l2_code <= l1_code;
      l2_len  <= l1_len;
      l2_tag  <= l1_tag;
      l2_lc   <= {l1_mag_m, l1_neg};
      l2_sl   <= l1_sl;
      l2_last <= l1_last;
      l2_runs <= l1_runs;
    end
  end

  // L3: escape decision, prefix and suffix
  localparam [1:0] ESC_NONE = 2'd0;  // prefix = levelCode >> suffixLength
  localparam [1:0] ESC_14 = 2'd1;  // level_prefix 14, 4-bit suffix
  localparam [1:0] ESC_15 = 2'd2;  // level_prefix 15, 12-bit suffix

  reg              l3_valid;
  reg              l3_pair;
  reg              l3_lvl;
  reg  [     31:0] l3_code;
  reg  [      5:0] l3_len;
  reg  [TAG_W-1:0] l3_tag;
  reg  [      1:0] l3_esc;
  reg  [      3:0] l3_prefix;
  reg  [     11:0] l3_suffix;
  reg  [      2:0] l3_sl;
  reg              l3_last;
  reg              l3_runs;
  wire             l3_free;
  reg  [     12:0] l2_thr;  // 15 << suffixLength
  reg  [     12:0] l2_low;  // levelCode mod 2^suffixLength
  reg  [     12:0] l2_pre;  // levelCode >> suffixLength
  wire [     12:0] l2_d14;
  wire [     12:0] l2_d30;
  wire [     12:0] l2_dthr;
  reg  [      1:0] l2_esc;
  reg  [     11:0] l2_suf;

  assign l2_free = !l2_valid || l3_free;
  assign l2_d14  = l2_lc - 13'd14;
  assign l2_d30  = l2_lc - 13'd30;
  assign l2_dthr = l2_lc - l2_thr;

  always @(*) begin
    l2_thr = 13'd15 << l2_sl;
    l2_low = l2_lc & ~(13'h1FFF << l2_sl);
    l2_pre = l2_lc >> l2_sl;
  end

  always @(*) begin
    if (l2_sl == 3'd0) begin
      if (l2_lc < 13'd14) begin
        l2_esc = ESC_NONE;
        l2_suf = 12'd0;
      end else if (l2_lc < 13'd30) begin
        l2_esc = ESC_14;
        l2_suf = l2_d14[11:0];
      end else begin
        l2_esc = ESC_15;
        l2_suf = l2_d30[11:0];
      end
    end else if (l2_lc < l2_thr) begin
      l2_esc = ESC_NONE;
      l2_suf = l2_low[11:0];
    end else begin
      l2_esc = ESC_15;
      l2_suf = l2_dthr[11:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l3_valid <= 1'b0;
    else if (l3_free) l3_valid <= l2_valid;
  end

  always @(posedge clk) begin
    if (l2_valid && l3_free) begin
      l3_pair   <= l2_pair;
      l3_lvl    <= l2_lvl;
      l3_code   <= l2_code;
      l3_len    <= l2_len;
      l3_tag    <= l2_tag;
      l3_esc    <= l2_esc;
      l3_prefix <= l2_pre[3:0];
      l3_suffix <= l2_suf;
      l3_sl     <= l2_sl;
      l3_last   <= l2_last;
      l3_runs   <= l2_runs;
    end
  end

  // L4: code assembly
  reg              l4_valid;
  reg              l4_pair;  // L4 holds a pair to emit
  reg  [     31:0] l4_code;
  reg  [      5:0] l4_len;
  reg  [TAG_W-1:0] l4_tag;
  reg              l4_last;
  reg              l4_runs;
  wire             l4_free;
  wire             l4_take;
  reg  [     31:0] l3_lv_code;
  reg  [      5:0] l3_lv_len;

  always @(*) begin
    case (l3_esc)
      ESC_14: begin
        l3_lv_code = {27'd0, 1'b1, l3_suffix[3:0]};
        l3_lv_len  = 6'd19;
      end
      ESC_15: begin
        l3_lv_code = {19'd0, 1'b1, l3_suffix};
        l3_lv_len  = 6'd28;
      end
      default: begin
        l3_lv_code = ({31'd0, 1'b1} << l3_sl) | {20'd0, l3_suffix};
        l3_lv_len  = {2'd0, l3_prefix} + {3'd0, l3_sl} + 6'd1;
      end
    endcase
  end

  assign l3_free = !l3_valid || l4_free;
  assign l4_free = !l4_valid || l4_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l4_valid <= 1'b0;
    else if (l4_free) l4_valid <= l3_valid;
  end

  always @(posedge clk) begin
    if (l3_valid && l4_free) begin
      l4_pair <= l3_pair || l3_lvl;
      l4_code <= l3_pair ? l3_code : l3_lv_code;
      l4_len  <= l3_pair ? l3_len : l3_lv_len;
      l4_tag  <= l3_tag;
      l4_last <= l3_last;
      l4_runs <= l3_runs;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output: level-path pairs, then the block's run FIFO entries (drain), into a skid buffer
  // ---------------------------------------------------------------------------------------
  localparam integer OUT_W = 32 + 6 + TAG_W;

  reg              drain_q;  // emitting the run FIFO entries of a block
  wire             oq_in_valid;
  wire             oq_in_ready;
  wire [OUT_W-1:0] oq_in_data;
  wire [OUT_W-1:0] oq_out_data;
  wire             runq_eob;

  assign runq_eob = runq_out_data[0];
  assign oq_in_valid = drain_q ? runq_out_valid : (l4_valid && l4_pair);
  assign oq_in_data = drain_q ? {runq_out_data[RUNQ_W-1:1], {TAG_W{1'b0}}} :
                      {l4_code, l4_len, l4_tag};
  assign l4_take = l4_valid && !drain_q && (!l4_pair || oq_in_ready);
  assign runq_out_ready = drain_q && oq_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (l4_take && l4_last && l4_runs) begin
      drain_q <= 1'b1;
    end else if (runq_out_valid && runq_out_ready && runq_eob) begin
      drain_q <= 1'b0;
    end
  end

  fv_skid #(
    .WIDTH(OUT_W)
  ) u_out (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (oq_in_valid),
    .in_ready (oq_in_ready),
    .in_data  (oq_in_data),
    .out_valid(vlc_out_valid),
    .out_ready(vlc_out_ready),
    .out_data (oq_out_data)
  );

  assign vlc_out_code = oq_out_data[OUT_W-1 -: 32];
  assign vlc_out_len  = oq_out_data[TAG_W +: 6];
  assign vlc_out_tag  = oq_out_data[TAG_W-1:0];

  // Deliberately unread: FIFO level (the walker gates on in_ready); high bits that the value
  // ranges leave zero (TotalCoeff and total_zeros below 16 where looked up, levelCode below
  // 2^12 after the escape subtraction, prefix below 16 without escape)
  wire unused_res = |{runq_level, r1_tc[4], r1_tzv[4], l2_low[12], l2_pre[12:4], l2_d14[12],
                      l2_d30[12], l2_dthr[12]};

endmodule
