// fv_rc_ut_gen: frames of the rate-control testbench and their expected QPs. Each channel gets
// a frame sequence that starts with an IDR frame and mixes I (IDR), P and B frames, CBR, VBR,
// fixed-QP and QP_OVR frames, random register values per frame (targets, gain, QP limits,
// row step), slices of one row, one group or the whole frame, and random coded sizes (zero
// for skipped MBs, up to 3,200 bits). The reference model computes every row QP in the
// channel's coding order. The channels' frames are then interleaved into one dispatch order
// in bursts of one to three frames, so that an IDR frame often follows the channel's
// previous frame while that frame's sizes are still in flight. One channel runs long P frames
// with the largest target and no coded bits, which drives VBUF into its lower saturation.
class fv_rc_ut_gen;
  fv_rc_ut_frame sched      [$];  // dispatch order
  int            mbs_total;
  int            rows_total;

  // Field numbers of rcut_set
  localparam int F_MODE = 0;
  localparam int F_QP_I = 1;
  localparam int F_QP_P = 2;
  localparam int F_QP_B = 3;
  localparam int F_QP_MIN = 4;
  localparam int F_QP_MAX = 5;
  localparam int F_DQP_ROW = 6;
  localparam int F_TGT_I = 7;
  localparam int F_TGT_P = 8;
  localparam int F_TGT_B = 9;
  localparam int F_GAIN = 10;

  // A coded size: zero (skipped), near the 3,200-bit bound, or up to level (at most 3,200)
  local function int rand_bits(int level);
    int p;
    if (level > 3200) level = 3200;
    p = $urandom_range(0, 99);
    if (p < 15) return 0;  // skipped MB
    if (p < 18) return $urandom_range(3000, 3200);
    return $urandom_range(0, level);
  endfunction

  // A random frame of channel ch (sat: the saturation channel's frame)
  local function fv_rc_ut_frame make(int ch, int seq, bit sat, int max_w, int sat_w, int sat_h);
    fv_rc_ut_frame f;
    int            lo;
    int            hi;
    f     = new();
    f.ch  = ch;
    f.seq = seq;
    if (sat) begin
      f.ft      = (seq == 0) ? int'(FV_FTYPE_I) : int'(FV_FTYPE_P);
      f.mode    = int'(FV_RCM_CBR);
      f.qp_ovr  = 1'b0;
      f.wmb     = sat_w;
      f.hmb     = sat_h;
      f.slh     = int'(FV_SLH_FRAME);
      f.qp_min  = 0;
      f.qp_max  = 51;
      f.dqp_row = 12;
      foreach (f.qp_x[i]) f.qp_x[i] = 30;
      foreach (f.tgt[i]) f.tgt[i] = 32'hFFFFFF;
      f.gain = $urandom_range(1, 3);
      f.qp   = $urandom_range(0, 51);
      f.order();
      for (int k = 0; k < f.mbs(); k++) f.bits.push_back(($urandom_range(0, 99) < 3) ? 3200 : 0);
      return f;
    end
    if (seq == 0) f.ft = int'(FV_FTYPE_I);
    else f.ft = ($urandom_range(0, 99) < 20) ? int'(FV_FTYPE_I) : $urandom_range(1, 2);
    case ($urandom_range(
      0, 9
    ))
      0, 1:       f.mode = int'(FV_RCM_FIXED);
      2, 3, 4, 5: f.mode = int'(FV_RCM_CBR);
      default:    f.mode = int'(FV_RCM_VBR);
    endcase
    f.qp_ovr = ($urandom_range(0, 9) == 0);
    f.qp     = $urandom_range(0, 51);
    if (max_w == 1) begin
      f.wmb = 1;
      f.hmb = $urandom_range(1, 40);
    end else begin
      f.wmb = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : $urandom_range(4, max_w);
      f.hmb = $urandom_range(1, 9);
    end
    f.slh     = $urandom_range(0, 2);
    lo        = $urandom_range(0, 40);
    hi        = $urandom_range(lo, 51);
    f.qp_min  = lo;
    f.qp_max  = hi;
    f.dqp_row = $urandom_range(0, 12);
    foreach (f.qp_x[i]) f.qp_x[i] = $urandom_range(0, 51);
    foreach (f.tgt[i]) f.tgt[i] = 16 * $urandom_range(0, 900);
    if ($urandom_range(0, 19) == 0) f.tgt[$urandom_range(0, 2)] = 32'hFFFFFF;
    // gain of six QP steps per deviation of 2,000 to 2,000,000 bits, sometimes the extremes
    f.gain = int'((64'd1 << 28) * 6 / (2000 * (64'd1 << $urandom_range(0, 10))));
    if ($urandom_range(0, 19) == 0) f.gain = ($urandom_range(0, 1) != 0) ? 32'hFFFFFF : 0;
    // a third of the frames swing: wide QP limits, the largest row step, strong gain, slices
    // of several rows, so that the slice clamp of +/-12 acts
    if ($urandom_range(0, 2) == 0) begin
      f.qp_min  = $urandom_range(0, 8);
      f.qp_max  = $urandom_range(44, 51);
      f.dqp_row = $urandom_range(8, 12);
      f.gain    = int'((64'd1 << 28) * 6 / (200 * (64'd1 << $urandom_range(0, 3))));
      if (f.slh == int'(FV_SLH_ROW)) f.slh = $urandom_range(1, 2);
    end
    f.order();
    for (int k = 0; k < f.mbs(); k++) f.bits.push_back(rand_bits(f.tgt[f.ft] / 8 + 50));
    return f;
  endfunction

  // Expected QPs of a frame from the model, in the channel's coding order
  local function void expect_qps(fv_rc_ut_frame f, ref int epoch, ref int index);
    if (f.ft == int'(FV_FTYPE_I)) begin
      void'(rcut_reset(f.ch));
      epoch++;
      index = 0;
    end
    f.epoch = epoch;
    void'(rcut_set(f.ch, F_MODE, f.mode));
    void'(rcut_set(f.ch, F_QP_I, f.qp_x[0]));
    void'(rcut_set(f.ch, F_QP_P, f.qp_x[1]));
    void'(rcut_set(f.ch, F_QP_B, f.qp_x[2]));
    void'(rcut_set(f.ch, F_QP_MIN, f.qp_min));
    void'(rcut_set(f.ch, F_QP_MAX, f.qp_max));
    void'(rcut_set(f.ch, F_DQP_ROW, f.dqp_row));
    void'(rcut_set(f.ch, F_TGT_I, f.tgt[0]));
    void'(rcut_set(f.ch, F_TGT_P, f.tgt[1]));
    void'(rcut_set(f.ch, F_TGT_B, f.tgt[2]));
    void'(rcut_set(f.ch, F_GAIN, f.gain));
    void'(rcut_frame_start(f.ch));
    for (int k = 0; k < f.mbs(); k++) begin
      if (f.mb_x[k] == 0) begin
        f.exp_qp[f.mb_y[k]] =
          rcut_row_qp(f.ch, f.ft, int'(f.slc0(f.mb_y[k])), int'(f.qp_ovr), f.qp);
        if (f.exp_qp[f.mb_y[k]] < 0) fv_ut_report::fail("model row QP refused");
        rows_total++;
      end
      f.idx.push_back(index);
      index = (index + 1) % 65536;
      void'(rcut_add_size(f.ch, f.bits[k], f.ft, int'(f.counted())));
    end
    mbs_total += f.mbs();
  endfunction

  // frames frames of at most max_w MB columns on channels 0 .. nch - 1 (max_w = 1: one column,
  // 1 to 40 rows); channel sat_ch (when >= 0) is the saturation channel with sat_frames frames
  // of sat_w x sat_h MBs
  function void build(int nch, int frames, int max_w, int sat_ch, int sat_frames, int sat_w,
                      int sat_h);
    fv_rc_ut_frame per_ch[][$];
    int            n;
    per_ch = new[nch];
    for (int c = 0; c < nch; c++) begin
      int epoch;
      int index;
      epoch = 0;
      index = 0;
      n     = (c == sat_ch) ? sat_frames : frames;
      for (int s = 0; s < n; s++) begin
        fv_rc_ut_frame f;
        f = make(c, s, c == sat_ch, max_w, sat_w, sat_h);
        expect_qps(f, epoch, index);
        per_ch[c].push_back(f);
      end
    end
    // interleave in bursts of one to three frames of one channel
    forever begin
      int left  [$];
      int c;
      int burst;
      for (int i = 0; i < nch; i++) if (per_ch[i].size() != 0) left.push_back(i);
      if (left.size() == 0) break;
      left.shuffle();
      c     = left[0];
      burst = $urandom_range(1, 3);
      for (int b = 0; b < burst && per_ch[c].size() != 0; b++) begin
        sched.push_back(per_ch[c].pop_front());
      end
    end
  endfunction
endclass
