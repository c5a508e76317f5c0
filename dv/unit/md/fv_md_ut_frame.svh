// fv_md_ut_frame: one frame of the mode-decision testbench, encoded by the reference model
// (mdut_frame): type, size, QP, slice height, FME_ON, tag and channel, and its MBs in the
// model's coding order. The frame-parameter table entry holds the fields md reads (CH, FT,
// MBWM1, MBHM1, CQPO, LEVEL, FME, SLH) and random values elsewhere.
class fv_md_ut_frame;
  int                        fid;
  int                        ft;
  int                        wmb;
  int                        hmb;
  int                        qp;
  int                        slh;
  int                        fme_on;
  int                        tag;
  int                        ch;
  int                        cqpo;
  int                        level;
  fv_md_ut_mb                mbs    [$];
  logic       [FV_FTB_W-1:0] junk;

  function new(int ft, int wmb, int hmb, int qp, int slh, int fme_on, int tag, int ch);
    this.ft     = ft;
    this.wmb    = wmb;
    this.hmb    = hmb;
    this.qp     = qp;
    this.slh    = slh;
    this.fme_on = fme_on;
    this.tag    = tag;
    this.ch     = ch;
    fid         = mdut_frame(ft, wmb, hmb, qp, slh, fme_on);
    if (fid < 0) fv_ut_report::fail($sformatf("model: frame not encoded (code %0d)", fid));
    if (mdut_frame_get(fid, 7) != 0)
      fv_ut_report::fail($sformatf(
                         "model: frame %0d has %0d I_PCM fallbacks; their md decision is %s",
                         fid,
                         mdut_frame_get(
                           fid, 7
                         ),
                         "not recoverable from the model's record, choose other content"
                         ));
    cqpo  = mdut_frame_get(fid, 4);
    level = mdut_frame_get(fid, 5);
    for (int b = 0; b < FV_FTB_W; b += 32) junk[b+:32] = $urandom();
    for (int i = 0; i < mdut_frame_get(fid, 0); i++) begin
      fv_md_ut_mb m = new(fid, i, tag, ch, ft);
      mbs.push_back(m);
    end
  endfunction

  function logic [FV_FTB_W-1:0] entry();
    logic [FV_FTB_W-1:0] e = junk;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    e[FV_FTB_IDR_LSB]                   = ft == FT_I;
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(wmb - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(hmb - 1);
    e[FV_FTB_SLH_LSB+:FV_FTB_SLH_W]     = FV_FTB_SLH_W'(slh);
    e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W]   = FV_FTB_CQPO_W'(cqpo);
    e[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W] = FV_FTB_LEVEL_W'(level);
    e[FV_FTB_FME_LSB]                   = fme_on != 0;
    e[FV_FTB_QP_LSB+:FV_FTB_QP_W]       = FV_FTB_QP_W'(qp);
    e[FV_FTB_QPOVR_LSB]                 = 1'b1;
    e[FV_FTB_RUNR_LSB]                  = 1'b0;
    e[FV_FTB_RUNY0_LSB+:FV_FTB_RUNY0_W] = '0;
    return e;
  endfunction

  function string describe();
    return $sformatf(
      "frame %0d: %s %0dx%0d MBs, QP %0d, slices %0d, FME %0d, tag %0d, ch %0d",
      fid,
      ft_name(
        ft
      ),
      wmb,
      hmb,
      qp,
      slh,
      fme_on,
      tag,
      ch
    );
  endfunction
endclass
