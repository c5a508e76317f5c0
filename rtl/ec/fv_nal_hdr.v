// fv_nal_hdr: parameter-set and slice-header generator of the NAL packer.
// Function: on a request, emits the bits of one NAL unit header part as (code, length) pairs,
//   MSB first: an SPS (nal_unit_type 7) or a PPS (8) with its rbsp_trailing_bits, or the
//   NAL header byte and slice_header() of a slice (IDR 5, others 1), with the values of
//   doc/algorithms-coding.rst (Bitstream: SPS, PPS, slice header). The first pair of an SPS,
//   PPS or slice carries hdr_first (the start code goes before it); the last pair of an SPS or
//   PPS carries hdr_last (byte aligned); a slice header ends without alignment, its slice data
//   follows.
// Cycles: one syntax element per cycle, absent elements take one cycle without a pair; the
//   request is taken when the previous header has left (SPS 20, PPS 17, slice header 20 cycles).
// Handshakes: valid/ready on hdr_rq_* (fields sampled at the transfer) and hdr_out_*; the
//   output pair comes from a register.
module fv_nal_hdr (
  // Clock and reset
  input  wire        clk,              // core clock
  input  wire        rst_n,            // reset, active low, asynchronous
  // Request
  input  wire        hdr_rq_valid,     // request offered
  output wire        hdr_rq_ready,     // request taken
  input  wire [ 1:0] hdr_rq_kind,      // HK_SPS, HK_PPS, HK_SLICE
  input  wire [ 7:0] hdr_rq_level,     // level_idc
  input  wire [ 7:0] hdr_rq_wm1,       // pic_width_in_mbs_minus1
  input  wire [ 7:0] hdr_rq_hm1,       // pic_height_in_map_units_minus1
  input  wire [12:0] hdr_rq_cropw,     // visible width, pixels (even)
  input  wire [11:0] hdr_rq_croph,     // visible height, pixels (even)
  input  wire [ 4:0] hdr_rq_cqpo,      // chroma_qp_index_offset, two's complement
  input  wire [15:0] hdr_rq_first_mb,  // first_mb_in_slice
  input  wire [ 1:0] hdr_rq_ftype,     // FV_FTYPE_I, _P, _B
  input  wire        hdr_rq_idr,       // IDR picture
  input  wire [ 7:0] hdr_rq_fnum,      // frame_num
  input  wire [15:0] hdr_rq_idr_id,    // idr_pic_id
  input  wire [ 7:0] hdr_rq_poc,       // pic_order_cnt_lsb
  input  wire [ 5:0] hdr_rq_qp,        // slice QP
  input  wire [ 1:0] hdr_rq_didc,      // disable_deblocking_filter_idc
  input  wire [ 3:0] hdr_rq_alpha,     // slice_alpha_c0_offset_div2, two's complement
  input  wire [ 3:0] hdr_rq_beta,      // slice_beta_offset_div2, two's complement
  // Pairs
  output reg         hdr_out_valid,    // pair offered
  input  wire        hdr_out_ready,    // pair taken
  output reg  [31:0] hdr_out_code,     // code, right aligned
  output reg  [ 5:0] hdr_out_len,      // length 1..32
  output reg         hdr_out_first,    // first pair of the NAL unit
  output reg         hdr_out_last      // last pair of an SPS or PPS (RBSP complete)
);

  localparam [1:0] HK_SPS = 2'd0;
  localparam [1:0] HK_PPS = 2'd1;
  localparam [1:0] HK_SLICE = 2'd2;
  localparam [1:0] FT_I = 2'd0;
  localparam [1:0] FT_P = 2'd1;
  localparam [1:0] FT_B = 2'd2;
  // Element kinds
  localparam [1:0] EK_U = 2'd0;  // u(n): value, n bits
  localparam [1:0] EK_UE = 2'd1;  // ue(v) of the value
  localparam [1:0] EK_SE = 2'd2;  // se(v) of the value
  localparam [1:0] EK_TRAIL = 2'd3;  // rbsp_trailing_bits (stop bit, zeros to the byte end)

  // Request fields, sampled at the transfer
  reg         busy;
  reg  [ 1:0] r_kind;
  reg  [ 7:0] r_level;
  reg  [ 7:0] r_wm1;
  reg  [ 7:0] r_hm1;
  reg  [ 7:0] r_cropr;  // frame_crop_right_offset
  reg  [ 7:0] r_cropb;  // frame_crop_bottom_offset
  reg  [ 4:0] r_cqpo;
  reg  [15:0] r_first_mb;
  reg  [ 1:0] r_ftype;
  reg         r_idr;
  reg  [ 7:0] r_fnum;
  reg  [15:0] r_idr_id;
  reg  [ 7:0] r_poc;
  reg  [ 5:0] r_qp;
  reg  [ 1:0] r_didc;
  reg  [ 3:0] r_alpha;
  reg  [ 3:0] r_beta;
  reg  [ 4:0] step;  // syntax element index
  reg  [ 2:0] bitpos;  // bits emitted modulo 8
  wire        out_free;
  wire        rq_take;
  wire [13:0] crop_w_pad;  // 16 (wm1 + 1) - width
  wire [12:0] crop_h_pad;  // 16 (hm1 + 1) - height (13 bits: at most 4,096)

  assign out_free     = !hdr_out_valid || hdr_out_ready;
  assign hdr_rq_ready = !busy;
  assign rq_take      = hdr_rq_valid && !busy;
  assign crop_w_pad   = {1'b0, ({1'b0, hdr_rq_wm1} + 9'd1), 4'd0} - {1'b0, hdr_rq_cropw};
  assign crop_h_pad   = {({1'b0, hdr_rq_hm1} + 9'd1), 4'd0} - {1'b0, hdr_rq_croph};

  always @(posedge clk) begin
    if (rq_take) begin
      r_kind     <= hdr_rq_kind;
      r_level    <= hdr_rq_level;
      r_wm1      <= hdr_rq_wm1;
      r_hm1      <= hdr_rq_hm1;
      r_cropr    <= crop_w_pad[8:1];
      r_cropb    <= crop_h_pad[8:1];
      r_cqpo     <= hdr_rq_cqpo;
      r_first_mb <= hdr_rq_first_mb;
      r_ftype    <= hdr_rq_ftype;
      r_idr      <= hdr_rq_idr;
      r_fnum     <= hdr_rq_fnum;
      r_idr_id   <= hdr_rq_idr_id;
      r_poc      <= hdr_rq_poc;
      r_qp       <= hdr_rq_qp;
      r_didc     <= hdr_rq_didc;
      r_alpha    <= hdr_rq_alpha;
      r_beta     <= hdr_rq_beta;
    end
  end

  // Syntax element of the current step: present, kind, value, u(n) width, last
  reg         e_on;
  reg  [ 1:0] e_kind;
  reg  [16:0] e_val;  // u(n) value or ue(v) codeNum; se(v): two's complement in [5:0]
  reg  [ 5:0] e_n;
  reg         e_end;
  wire        crop = (r_cropr != 8'd0) || (r_cropb != 8'd0);
  wire        pb = (r_ftype != FT_I);
  // Reference slices: I and P (nal_ref_idc 3 at IDR, 2 otherwise); B slices are not
  wire        ref_sl = (r_ftype != FT_B);
  wire [ 7:0] nal_byte = r_idr ? 8'h65 : ref_sl ? 8'h41 : 8'h01;
  wire [ 5:0] qpd = r_qp - 6'd26;

  always @(*) begin
    e_on   = 1'b1;
    e_kind = EK_U;
    e_val  = 17'd0;
    e_n    = 6'd1;
    e_end  = 1'b0;
    if (r_kind == HK_SPS) begin
      case (step)
        5'd0: begin
          e_val = 17'h67;
          e_n   = 6'd8;
        end  // NAL header
        5'd1: begin
          e_val = 17'd77;
          e_n   = 6'd8;
        end  // profile_idc
        5'd2: begin
          e_val = 17'h40;
          e_n   = 6'd8;
        end  // constraint_set flags, reserved
        5'd3: begin
          e_val = {9'd0, r_level};
          e_n   = 6'd8;
        end
        5'd4:  e_kind = EK_UE;  // seq_parameter_set_id
        5'd5: begin
          e_kind = EK_UE;
          e_val  = 17'd4;
        end  // log2_max_frame_num_minus4
        5'd6:  e_kind = EK_UE;  // pic_order_cnt_type
        5'd7: begin
          e_kind = EK_UE;
          e_val  = 17'd4;
        end  // log2_max_pic_order_cnt_lsb_minus4
        5'd8: begin
          e_kind = EK_UE;
          e_val  = 17'd2;
        end  // max_num_ref_frames
        5'd9:  e_val = 17'd0;  // gaps_in_frame_num_value_allowed_flag
        5'd10: begin
          e_kind = EK_UE;
          e_val  = {9'd0, r_wm1};
        end
        5'd11: begin
          e_kind = EK_UE;
          e_val  = {9'd0, r_hm1};
        end
        5'd12: begin
          e_val = 17'd3;
          e_n   = 6'd2;
        end  // frame_mbs_only, direct_8x8_inference
        5'd13: e_val = {16'd0, crop};  // frame_cropping_flag
        5'd14: begin
          e_on   = crop;
          e_kind = EK_UE;
        end  // frame_crop_left_offset
        5'd15: begin
          e_on   = crop;
          e_kind = EK_UE;
          e_val  = {9'd0, r_cropr};
        end
        5'd16: begin
          e_on   = crop;
          e_kind = EK_UE;
        end  // frame_crop_top_offset
        5'd17: begin
          e_on   = crop;
          e_kind = EK_UE;
          e_val  = {9'd0, r_cropb};
        end
        5'd18: e_val = 17'd0;  // vui_parameters_present_flag
        default: begin
          e_kind = EK_TRAIL;
          e_end  = 1'b1;
        end
      endcase
    end else if (r_kind == HK_PPS) begin
      case (step)
        5'd0: begin
          e_val = 17'h68;
          e_n   = 6'd8;
        end  // NAL header
        5'd1: e_kind = EK_UE;  // pic_parameter_set_id
        5'd2: e_kind = EK_UE;  // seq_parameter_set_id
        5'd3: e_n = 6'd2;  // entropy_coding_mode_flag, bottom_field_pic_order_in_frame_present
        5'd4: e_kind = EK_UE;  // num_slice_groups_minus1
        5'd5: e_kind = EK_UE;  // num_ref_idx_l0_default_active_minus1
        5'd6: e_kind = EK_UE;  // num_ref_idx_l1_default_active_minus1
        5'd7: e_n = 6'd3;  // weighted_pred_flag, weighted_bipred_idc
        5'd8: e_kind = EK_SE;  // pic_init_qp_minus26
        5'd9: e_kind = EK_SE;  // pic_init_qs_minus26
        5'd10: begin
          e_kind = EK_SE;
          e_val  = {{12{r_cqpo[4]}}, r_cqpo};
        end
        5'd11: begin
          e_val = 17'd4;
          e_n   = 6'd3;
        end  // deblocking control 1, 0, 0
        default: begin
          e_kind = EK_TRAIL;
          e_end  = 1'b1;
        end
      endcase
    end else begin
      case (step)
        5'd0: begin
          e_val = {9'd0, nal_byte};
          e_n   = 6'd8;
        end  // NAL header
        5'd1: begin
          e_kind = EK_UE;
          e_val  = {1'b0, r_first_mb};
        end
        5'd2: begin
          e_kind = EK_UE;  // slice_type
          e_val  = (r_ftype == FT_I) ? 17'd7 : (r_ftype == FT_P) ? 17'd5 : 17'd6;
        end
        5'd3:  e_kind = EK_UE;  // pic_parameter_set_id
        5'd4: begin
          e_val = {9'd0, r_fnum};
          e_n   = 6'd8;
        end
        5'd5: begin
          e_on   = r_idr;
          e_kind = EK_UE;
          e_val  = {1'b0, r_idr_id};
        end
        5'd6: begin
          e_val = {9'd0, r_poc};
          e_n   = 6'd8;
        end
        5'd7: begin
          e_on  = (r_ftype == FT_B);
          e_val = 17'd1;
        end  // direct_spatial_mv_pred
        5'd8:  e_on = pb;  // num_ref_idx_active_override_flag
        5'd9:  e_on = pb;  // ref_pic_list_modification_flag_l0
        5'd10: e_on = (r_ftype == FT_B);  // ref_pic_list_modification_flag_l1
        5'd11: begin
          e_on = r_idr;
          e_n  = 6'd2;
        end  // no_output_of_prior_pics, long_term
        5'd12: e_on = !r_idr && ref_sl;  // adaptive_ref_pic_marking_mode_flag
        5'd13: begin
          e_kind = EK_SE;
          e_val  = {{11{qpd[5]}}, qpd};
        end  // slice_qp_delta
        5'd14: begin
          e_kind = EK_UE;
          e_val  = {15'd0, r_didc};
        end
        5'd15: begin
          e_on   = (r_didc != 2'd1);
          e_kind = EK_SE;
          e_val  = {{13{r_alpha[3]}}, r_alpha};
        end
        5'd16: begin
          e_on   = (r_didc != 2'd1);
          e_kind = EK_SE;
          e_val  = {{13{r_beta[3]}}, r_beta};
          e_end  = 1'b1;
        end
        default: begin
          e_on  = 1'b0;
          e_end = 1'b1;
        end
      endcase
    end
  end

  // ue(v) and se(v) codes: codeNum k gives k + 1 in 2 floor(log2(k + 1)) + 1 bits
  wire [5:0] se_v = e_val[5:0];
  wire [16:0] se_k = se_v[5] ? {10'd0, ~se_v, 1'b0} + 17'd2 :
                     (se_v == 6'd0) ? 17'd0 : {10'd0, se_v, 1'b0} - 17'd1;
  wire [16:0] ue_k = (e_kind == EK_SE) ? se_k : e_val;
  wire [17:0] ue_v = {1'b0, ue_k} + 18'd1;
  reg [4:0] ue_n;  // floor(log2(k + 1))
  integer ui;
  always @(*) begin
    ue_n = 5'd0;
    for (ui = 1; ui < 18; ui = ui + 1) begin
      if (ue_v[ui]) ue_n = ui[4:0];
    end
  end

  reg [31:0] el_code;
  reg [ 5:0] el_len;
  always @(*) begin
    case (e_kind)
      EK_UE, EK_SE: begin
        el_code = {14'd0, ue_v};
        el_len  = {ue_n, 1'b1};
      end
      EK_TRAIL: begin
        // stop bit, then zeros to the byte boundary
        el_code = 32'd1 << (3'd7 - bitpos);
        el_len  = {3'd0, 3'd7 - bitpos} + 6'd1;
      end
      default: begin
        el_code = {15'd0, e_val};
        el_len  = e_n;
      end
    endcase
  end

  // Sequencer: one element per cycle while the output register is free
  wire adv = busy && out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      hdr_out_valid <= 1'b0;
      step          <= 5'd0;
      bitpos        <= 3'd0;
    end else begin
      if (out_free) hdr_out_valid <= adv && e_on;
      if (rq_take) begin
        busy   <= 1'b1;
        step   <= 5'd0;
        bitpos <= 3'd0;
      end else if (adv) begin
        step <= step + 5'd1;
        if (e_on) bitpos <= bitpos + el_len[2:0];
        if (e_end) busy <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (adv && e_on) begin
      hdr_out_code  <= el_code;
      hdr_out_len   <= el_len;
      hdr_out_first <= (step == 5'd0);
      hdr_out_last  <= e_end && (r_kind != HK_SLICE);
    end
  end

  // Deliberately unread: the crop paddings' low bit (visible sizes are even) and high bits
  // (the crop is below 16 pixels)
  wire unused_hdr = |{crop_w_pad[13:9], crop_w_pad[0], crop_h_pad[12:9], crop_h_pad[0]};

endmodule
