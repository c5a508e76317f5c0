// fv_venc_enc_ring_full_test: one channel's bitstream ring left full while another channel's
// frames complete (doc/testplan.rst, top-level function: fv_venc_enc_ring_full_multicam;
// doc/formats.rst, bitstream ring; doc/sched.rst, operation at the top level). Channel 0 is
// real-time with frame slices (three 64x48 frames of the moving texture); its software does not
// move CH_BS_RD_PTR until channel 1 has completed every frame, so channel 0's second frame slice
// waits for its ring (CH_STATUS.RING_STALL) while channel 1 (best-effort, one-row slices, ten
// 64x64 frames of a panning texture) is coded, published and checked bit-exact. Then channel 0's
// software consumes its ring and its frames complete, bit-exact too. The rings are sized from
// the model's streams so that the ring end falls inside a start code and exactly at a slice end
// (cover points cg_ring.cp_wrap.start_code and slice_end): the I frame's QP and each ring size
// are searched on an unused model channel (same set-up, same idr_pic_id) before the plan codes
// the frames on the real channels. The plan must hold both wraps; at the end the scoreboard must
// have read across every planned wrap, and at the release channel 0 must have been stalled.
class fv_venc_enc_ring_full_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int HeldFrames = 3;
  localparam int HeldW = 64;
  localparam int HeldH = 48;
  localparam int RunFrames = 10;
  localparam int RunW = 64;
  localparam int RunH = 64;
  localparam int ScratchCh = 5;  // model channel of the search (no hardware channel uses it)
  localparam int QpLo = 20;  // I-frame QPs of the search
  localparam int QpHi = 51;
  // Wrap kinds as mask bits
  localparam int MaskStart = 1;
  localparam int MaskEnd = 2;

  int planned_wraps[2];  // wraps of each channel's ring inside its stream
  int planned_mask[2];  // kinds among them (MaskStart, MaskEnd)
  int held_q;  // I-frame QP of each channel (-1: the channel's own)
  int run_q;
  bit released;
  int done_at_release[2];  // frames completed by each channel at the release
  bit stall_at_release;  // CH_STATUS.RING_STALL of channel 0 at the release
  // Search: the stream the scratch channel coded and its slice ends
  byte unsigned scan_st[$];
  bit scan_end[int];

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    planned_wraps    = '{0, 0};
    planned_mask     = '{0, 0};
    held_q           = -1;
    run_q            = -1;
    released         = 1'b0;
    done_at_release  = '{0, 0};
    stall_at_release = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ring-size search
  // ---------------------------------------------------------------------------------------------
  // Non-zero when the scratch stream holds the zero bytes of a start code of len bytes
  // (00 00 01 or 00 00 00 01) from s.
  function bit start_code_at(int s, int len);
    if (s < 0 || s + len > scan_st.size()) return 1'b0;
    for (int k = 0; k < len - 1; k++) if (scan_st[s+k] != 8'h00) return 1'b0;
    return scan_st[s+len-1] == 8'h01;
  endfunction

  // Wraps of a ring of sz bytes from offset 0 over the scratch stream (the slice after a slice
  // end starts at the ring start), and the kinds among them: a wrap after byte p is at a slice
  // end when p + 1 ends a slice, inside a start code when one starts in p - 2 .. p (four bytes)
  // or p - 1 .. p (three bytes).
  function void wraps_of(int sz, output int n, output int mask);
    n    = 0;
    mask = 0;
    for (int p = sz - 1; p + 1 < scan_st.size(); p += sz) begin
      n++;
      if (scan_end.exists(p + 1)) mask |= MaskEnd;
      else if (start_code_at(
          p - 2, 4
        ) || start_code_at(
          p - 1, 4
        ) || start_code_at(
          p, 4
        ) || start_code_at(
          p - 1, 3
        ) || start_code_at(
          p, 3
        ))
        mask |= MaskStart;
    end
  endfunction

  // The frames of channel c coded on the scratch model channel with I-frame QP q: stream bytes
  // and slice ends (scan_st, scan_end); largest: the largest slice. Returns 0 on success.
  function int scratch_code(chan_t c, fv_env_pkg::fv_env_layout lays[$], int slice_h, int q,
                            output int largest);
    chan_t s = new(env, sb, prod, cov, ScratchCh, c.is_rt);
    s.level_idc = c.level_idc;
    s.cqpo      = c.cqpo;
    s.model_setup();
    scan_st.delete();
    scan_end.delete();
    largest = 0;
    foreach (lays[i]) begin
      int pos0 = scan_st.size();
      int n;
      if (prod.load_model(ScratchCh, lays[i]) != 0) return -1;
      if (fvm_dpi_pkg::fvm_dpi_encode(
          ScratchCh,
          i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          int'(i == 0),
          int'(i == 0),
          slice_h,
          0,
          0,
          0,
          2 * i,
          c.ch,
          int'(i == 0),
          q,
          1
        ) != 0)
        return -1;
      n = fvm_dpi_pkg::fvm_dpi_stream_size(ScratchCh);
      for (int b = 0; b < n; b++)
      scan_st.push_back(byte'(fvm_dpi_pkg::fvm_dpi_stream_byte(ScratchCh, b)));
      for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(ScratchCh); k++) begin
        int len = fvm_dpi_pkg::fvm_dpi_slice(ScratchCh, k, fvm_dpi_pkg::FVM_SLC_LEN);
        scan_end[pos0+fvm_dpi_pkg::fvm_dpi_slice(ScratchCh, k, fvm_dpi_pkg::FVM_SLC_OFFSET)+len] =
          1;
        if (len > largest) largest = len;
      end
    end
    return 0;
  endfunction

  // Searches an I-frame QP and a ring size for channel c (index ci) whose wraps hold the kinds
  // of want (first the QP, then the smallest ring); sets c.bs_size and the planned wraps.
  // Returns the QP, or -1 when nothing holds them all (the smallest ring is then taken).
  function int search(chan_t c, int ci, fv_env_pkg::fv_env_layout lays[$], int slice_h, int want);
    byte unsigned st      [$];
    bit           is_end  [int];
    int           largest;
    int           n;
    int           m;
    for (int q = QpLo; q <= QpHi; q++) begin
      if (scratch_code(c, lays, slice_h, q, largest) != 0) begin
        env.fail($sformatf("plan: scratch model: %s", fvm_dpi_pkg::fvm_dpi_error()));
        return -1;
      end
      for (int sz = (largest / 256 + 1) * 256; sz < scan_st.size(); sz += 256) begin
        wraps_of(sz, n, m);
        if ((m & want) == want) begin
          c.bs_size         = sz;
          planned_wraps[ci] = n;
          planned_mask[ci]  = m;
          return q;
        end
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------------------------
  function void place_frames(chan_t c, fv_env_pkg::fv_env_texture t, int n, int w, int h,
                             ref fv_env_pkg::fv_env_frame frs[$],
                             ref fv_env_pkg::fv_env_layout lays[$]);
    for (int i = 0; i < n; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, w, h);
      fv_env_pkg::fv_env_layout lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
      prod.place(f, lay);
      frs.push_back(f);
      lays.push_back(lay);
    end
  endfunction

  function int code_frames(chan_t c, fv_env_pkg::fv_env_frame frs[$],
                           fv_env_pkg::fv_env_layout lays[$], int slice_h, int q);
    c.model_setup();
    foreach (frs[i]) begin
      if (c.add_frame(
          frs[i],
          lays[i],
          i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          i == 0,
          slice_h,
          i == 0 && q >= 0,
          q >= 0 ? q : 0
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function int plan();
    chan_t                     held = add_chan(0, 1'b1);
    chan_t                     run = add_chan(1, 1'b0);
    fv_env_pkg::fv_env_texture th = new(31, fv_env_pkg::FV_TEX_PAN, 3, 1);
    fv_env_pkg::fv_env_texture tr = new(47, fv_env_pkg::FV_TEX_PAN, 2, 1);
    fv_env_pkg::fv_env_frame   fh                                         [$];
    fv_env_pkg::fv_env_frame   fr                                         [$];
    fv_env_pkg::fv_env_layout  lh                                         [$];
    fv_env_pkg::fv_env_layout  lr                                         [$];
    run.desc_n = RunFrames + 2;  // the descriptor ring holds every frame of the plan
    place_frames(held, th, HeldFrames, HeldW, HeldH, fh, lh);
    place_frames(run, tr, RunFrames, RunW, RunH, fr, lr);
    // Both kinds on the running channel's ring, else one on each ring
    run_q = search(run, 1, lr, fv_env_pkg::FV_DSC_SLICE_ROW, MaskStart | MaskEnd);
    if (run_q < 0) begin
      run_q  = search(run, 1, lr, fv_env_pkg::FV_DSC_SLICE_ROW, MaskEnd);
      held_q = search(held, 0, lh, fv_env_pkg::FV_DSC_SLICE_FRAME, MaskStart);
    end else begin
      held_q = search(held, 0, lh, fv_env_pkg::FV_DSC_SLICE_FRAME, 0);
    end
    if (run_q < 0 || held_q < 0) begin
      env.fail($sformatf(
               "plan: no I-frame QP %0d..%0d and ring size puts the ring end %s",
               QpLo,
               QpHi,
               "inside a start code and at a slice end"
               ));
      return -1;
    end
    if (code_frames(held, fh, lh, fv_env_pkg::FV_DSC_SLICE_FRAME, held_q) != 0) return -1;
    if (code_frames(run, fr, lr, fv_env_pkg::FV_DSC_SLICE_ROW, run_q) != 0) return -1;
    held.hold_rd = 1'b1;
    foreach (chans[k])
    $display(
      "%s: channel %0d: I-frame QP %0d, %0d-byte ring, %0d wraps (%s%s)",
      name,
      chans[k].ch,
      k == 0 ? held_q : run_q,
      chans[k].bs_size,
      planned_wraps[k],
      (planned_mask[k] & MaskStart) != 0 ? "inside a start code; " : "",
      (planned_mask[k] & MaskEnd) != 0 ? "at a slice end" : ""
    );
    return 0;
  endfunction

  virtual function void check_plan();
    int m = planned_mask[0] | planned_mask[1];
    if ((m & MaskStart) == 0) env.fail("plan: no ring end inside a start code");
    if ((m & MaskEnd) == 0) env.fail("plan: no ring end at a slice end");
    // The scratch search must have predicted the streams the plan codes
    foreach (chans[k]) begin
      int                        n = 0;
      fv_env_pkg::fv_env_sb_chan sc = sb.chan(chans[k].ch);
      for (int p = chans[k].bs_size - 1; p + 1 < sc.exp_all.size(); p += chans[k].bs_size) n++;
      if (n != planned_wraps[k])
        env.fail($sformatf(
                 "plan: channel %0d's stream wraps %0d times, the search found %0d",
                 chans[k].ch,
                 n,
                 planned_wraps[k]
                 ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  // After each service: once channel 1 has completed every frame, channel 0's software reads
  // CH_STATUS and consumes its ring.
  virtual task automatic service();
    super.service();
    if (!released && chans[1].n_done == chans[1].descs.size()) begin
      bit [31:0] st;
      released           = 1'b1;
      done_at_release[0] = chans[0].n_done;
      done_at_release[1] = chans[1].n_done;
      env.rd_ok(chans[0].ca("CH_STATUS"), st);
      stall_at_release = (st & env.rm.bit_of("CH_STATUS.RING_STALL")) != 0;
      $display("%s: channel 1 completed %0d frames while channel 0's ring was held (%0d of %0d %s",
               name, done_at_release[1], done_at_release[0], chans[0].descs.size(),
               $sformatf("frames completed, CH_STATUS 0x%08h); consuming ring 0", st));
      chans[0].hold_rd = 1'b0;
      chans[0].consume();
    end
  endtask

  virtual function void check_end();
    if (!released) env.fail("channel 0's ring was never released");
    if (done_at_release[0] >= chans[0].descs.size())
      env.fail("channel 0 completed every frame while its ring was held");
    if (!stall_at_release) env.fail("CH_STATUS.RING_STALL of channel 0 was 0 at the release");
    if (chans[0].n_stall == 0) env.fail("no RING_STALL interrupt on channel 0");
    foreach (chans[k]) begin
      int got = sb.chan(chans[k].ch).wraps;
      if (got != planned_wraps[k])
        env.fail($sformatf(
                 "channel %0d: the scoreboard read across %0d ring wraps, the plan has %0d",
                 chans[k].ch,
                 got,
                 planned_wraps[k]
                 ));
    end
  endfunction

endclass
