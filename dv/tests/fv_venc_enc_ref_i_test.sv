// fv_venc_enc_ref_i_test: a non-IDR I frame as the reference of the next P frame
// (doc/testplan.rst, top-level function: fv_venc_enc_ref_i_multicam and _sensor; doc/formats.rst,
// CTRL word). One best-effort channel codes four 64x48 frames of a panning texture in one-row
// slices, in ring order: I (IDR, POC 2), P (POC 4), I (IDR 0, POC 6), P (POC 8); each P frame's
// L0 is the reconstruction of the frame before it. Every byte is compared with the model and
// ffmpeg's decode must equal the reconstructions (fv_venc_enc_test). From the ring bytes, and
// from the specification alone, every slice's NAL unit header and the start of its slice header
// are checked: nal_ref_idc 3 and nal_unit_type 5 (0x65) for the IDR frame, nal_ref_idc 2 and
// nal_unit_type 1 (0x41) for the other three; frame_num 0, 1, 2, 3 (0 at the IDR frame, one more
// after each reference frame; log2_max_frame_num 8, doc/algorithms-coding.rst, SPS);
// pic_order_cnt_lsb the descriptor's POC; adaptive_ref_pic_marking_mode_flag 0 in the slices of
// the three non-IDR frames. The plan requires inter MBs in the P frames.
class fv_venc_enc_ref_i_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 4;
  localparam int W = 64;
  localparam int H = 48;
  localparam int Log2MaxFrameNum = 8;
  localparam int Log2MaxPocLsb = 8;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;

  chan_t        c;
  int           types         [Frames];
  bit           idrs          [Frames];
  int           pocs          [Frames];
  int           slc_frame     [     $];  // frame of each slice of the plan, coding order
  int           n_hdr_checked;
  // Bit reader over one NAL unit's RBSP (emulation prevention removed)
  byte unsigned rbsp          [     $];
  int           bitpos;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    types         = '{I, P, I, P};
    idrs          = '{1'b1, 1'b0, 1'b0, 1'b0};
    pocs          = '{2, 4, 6, 8};
    n_hdr_checked = 0;
  endfunction

  virtual function int plan();
    fv_env_pkg::fv_env_texture t = new(23, fv_env_pkg::FV_TEX_PAN, 3, 1);
    c = add_chan(0, 1'b0);
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, W, H);
      fv_env_pkg::fv_env_layout lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(i));
      if (c.add_frame(
          f, lay, types[i], idrs[i], fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, pocs[i]
        ) != 0)
        return -1;
      for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(c.ch); k++) slc_frame.push_back(i);
      if (types[i] == P && c.frame_l0[i] != i - 1) begin
        env.fail($sformatf("plan: frame %0d's L0 is frame %0d", i, c.frame_l0[i]));
        return -1;
      end
    end
    return 0;
  endfunction

  virtual function void check_plan();
    if (c.n_p_inter == 0) env.fail("plan: the P frames hold no inter MB");
  endfunction

  function int get_bits(int n);
    int v = 0;
    for (int k = 0; k < n; k++) begin
      int b = bitpos >> 3;
      v = v << 1;
      if (b < rbsp.size()) v |= (int'(rbsp[b]) >> (7 - (bitpos & 7))) & 1;
      bitpos++;
    end
    return v;
  endfunction

  function int get_ue();
    int z = 0;
    while (get_bits(1) == 0 && z < 32) z++;
    return (1 << z) - 1 + get_bits(z);
  endfunction

  // The slice NAL unit at stream position h (its header byte) of the s-th slice in the ring
  // bytes, the NAL unit ending before lim: header byte and the start of the slice header.
  function void check_slice(byte unsigned st[$], int s, int h, int lim);
    int           f = slc_frame[s];
    byte unsigned hdr = st[h];
    int           exp_hdr = idrs[f] ? 'h65 : 'h41;
    int           exp_fn = f;  // every frame of the plan is a reference frame
    int           fn;
    int           poc;
    int           zeros = 0;
    rbsp.delete();
    for (int q = h + 1; q < lim && rbsp.size() < 32; q++) begin
      if (zeros >= 2 && st[q] == 8'h03) begin
        zeros = 0;
        continue;
      end
      zeros = st[q] == 8'h00 ? zeros + 1 : 0;
      rbsp.push_back(st[q]);
    end
    bitpos = 0;
    void'(get_ue());  // first_mb_in_slice
    void'(get_ue());  // slice_type
    void'(get_ue());  // pic_parameter_set_id
    fn = get_bits(Log2MaxFrameNum);
    if (idrs[f]) void'(get_ue());  // idr_pic_id
    poc = get_bits(Log2MaxPocLsb);
    if (hdr != 8'(exp_hdr) || fn != exp_fn || poc != (pocs[f] & 255))
      env.fail($sformatf(
               "frame %0d: NAL header 0x%02h at stream byte %0d, frame_num %0d, %s %0d; %s",
               f,
               hdr,
               h,
               fn,
               "pic_order_cnt_lsb",
               poc,
               $sformatf(
                 "expected 0x%02h, %0d, %0d", exp_hdr, exp_fn, pocs[f] & 255
               )
               ));
    if (!idrs[f]) begin
      int amm;
      if (types[f] == P) void'(get_bits(2));  // num_ref_idx_active_override, modification l0
      amm = get_bits(1);
      if (amm != 0)
        env.fail($sformatf(
                 "frame %0d: NAL unit at stream byte %0d: adaptive_ref_pic_marking_mode_flag %0d",
                 f,
                 h,
                 amm
                 ));
    end
    if (f == 2)
      $display(
        "%s: frame 2 (non-IDR I): NAL header at stream byte %0d: 0x%02h, %s %0d",
        name,
        h,
        hdr,
        "frame_num",
        fn
      );
    n_hdr_checked++;
  endfunction

  // The NAL units of the ring bytes in order (after each start code 00 00 01); those of type 1
  // or 5 are the plan's slices in coding order.
  virtual function void check_end();
    byte unsigned st    [$] = sb.chan(c.ch).got_all;
    int           hs    [$];
    int           s = 0;
    for (int q = 0; q + 3 < st.size(); q++)
    if (st[q] == 8'h00 && st[q+1] == 8'h00 && st[q+2] == 8'h01) hs.push_back(q + 3);
    foreach (hs[i]) begin
      int t = int'(st[hs[i]]) & 'h1F;
      int lim = i + 1 < hs.size() ? hs[i+1] - 3 : st.size();
      if (t != 1 && t != 5) continue;
      if (s >= slc_frame.size()) begin
        env.fail($sformatf("slice NAL unit at stream byte %0d beyond the plan's slices", hs[i]));
        break;
      end
      check_slice(st, s, hs[i], lim);
      s++;
    end
    $display("%s: %0d slice headers checked from the ring bytes", name, n_hdr_checked);
    if (n_hdr_checked != slc_frame.size() || n_hdr_checked == 0)
      env.fail($sformatf("%0d of %0d slice headers checked", n_hdr_checked, slc_frame.size()));
  endfunction

endclass
