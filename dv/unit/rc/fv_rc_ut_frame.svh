// fv_rc_ut_frame: one frame of one channel in the rate-control testbench: type (I frames are
// IDR), rate-control mode and register values, descriptor QP and QP_OVR, size in MBs, slice
// height, the MB coding order of doc/architecture.rst (MB coding order), a random coded size
// per MB, each MB's coding-order index since the channel's last IDR reset, and the expected
// QP of every row, which the reference model computes in coding order (fv_rc_ut_gen).
class fv_rc_ut_frame;
  int seq;  // frame number of the channel
  int ch;
  int ft;
  int epoch;  // IDR resets of the channel before and at this frame
  int mode;
  int qp_x[3];
  int qp_min;
  int qp_max;
  int dqp_row;
  int tgt[3];
  int gain;
  bit qp_ovr;
  int qp;
  int wmb;
  int hmb;
  int slh;  // FV_SLH_*
  int tag;
  int mb_x[$];  // coding order
  int mb_y[$];
  int bits[$];
  int idx[$];  // coding-order index since the channel's last reset
  int exp_qp[];  // per MB row
  int reported;  // size reports sent

  function int mbs();
    return mb_x.size();
  endfunction

  function bit counted();
    return !qp_ovr && (mode == int'(FV_RCM_CBR) || mode == int'(FV_RCM_VBR));
  endfunction

  // First row of a slice (one row, one group of four rows, or the whole frame)
  function bit slc0(int y);
    if (slh == int'(FV_SLH_ROW)) return 1'b1;
    if (slh == int'(FV_SLH_GROUP)) return (y % 4) == 0;
    return y == 0;
  endfunction

  // MB coding order (doc/architecture.rst, MB coding order)
  function void order();
    int s;
    s = (FV_SKEW_RIT != 0) ? wmb : FV_SKEW;
    for (int g = 0; 4 * g < hmb; g++) begin
      int rg;
      rg = (hmb - 4 * g < 4) ? hmb - 4 * g : 4;
      for (int t = 0; t <= wmb - 1 + s * (rg - 1); t++) begin
        for (int r = 0; r < rg; r++) begin
          int x;
          x = t - s * r;
          if (x >= 0 && x < wmb) begin
            mb_x.push_back(x);
            mb_y.push_back(4 * g + r);
          end
        end
      end
    end
    exp_qp = new[hmb];
  endfunction

  // Frame-parameter table entry: the fields rc reads, every other field random
  function logic [FV_FTB_W-1:0] entry();
    logic [FV_FTB_W-1:0] e;
    for (int i = 0; i < FV_FTB_W; i += 32) e[i+:32] = $urandom;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    e[FV_FTB_IDR_LSB]                   = (ft == int'(FV_FTYPE_I));
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(wmb - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(hmb - 1);
    e[FV_FTB_QP_LSB+:FV_FTB_QP_W]       = FV_FTB_QP_W'(qp);
    e[FV_FTB_QPOVR_LSB]                 = qp_ovr;
    e[FV_FTB_RCM_LSB+:FV_FTB_RCM_W]     = FV_FTB_RCM_W'(mode);
    e[FV_FTB_SLH_LSB+:FV_FTB_SLH_W]     = FV_FTB_SLH_W'(slh);
    return e;
  endfunction

  function string regs();
    return $sformatf(
      "QP %0d/%0d/%0d limits %0d..%0d row step %0d targets %0d/%0d/%0d gain %0d",
      qp_x[0],
      qp_x[1],
      qp_x[2],
      qp_min,
      qp_max,
      dqp_row,
      tgt[0],
      tgt[1],
      tgt[2],
      gain
    );
  endfunction

  function string describe();
    string t;
    string m;
    string o;
    string l;
    t = (ft == 0) ? "I" : ((ft == 1) ? "P" : "B");
    m = (mode == int'(FV_RCM_CBR)) ? "CBR" : ((mode == int'(FV_RCM_VBR)) ? "VBR" : "fixed QP");
    o = qp_ovr ? $sformatf(", QP_OVR %0d", qp) : "";
    l = (slh == int'(FV_SLH_ROW)) ? "one row" : ((slh == int'(FV_SLH_GROUP)) ? "one group" :
                                                 "the frame");
    return $sformatf(
      "ch %0d frame %0d (%s, tag %0d, %s%s, %0dx%0d MBs, slices of %s)",
      ch,
      seq,
      t,
      tag,
      m,
      o,
      wmb,
      hmb,
      l
    );
  endfunction
endclass
