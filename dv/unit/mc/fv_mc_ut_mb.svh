// fv_mc_ut_mb: one MB of the md header stream (FV_MDR, doc/interfaces.rst, mode decision to
// reconstruction) with its expected prediction from the reference model (384 samples: Y
// raster, Cb raster, Cr raster), its expected luma read plan (doc/mc.rst, Luma reads) and
// the cycles at which it passed the handoffs.
class fv_mc_ut_mb;
  fv_mc_ut_frame frm;
  int mbx;
  int mby;
  int pos;
  int mbk;
  int pt;
  int pd[4];
  int spt[4];
  int ref_idx[8];  // element 2q + l, REF_NONE: list l does not predict q
  int mvx[8];
  int mvy[8];
  int qp;
  byte unsigned pred[384];
  // Expected luma block reads, in issue order
  int rd_list[$];
  int rd_px[$];
  int rd_py[$];
  // Progress
  int n_rd;
  int n_resp;
  longint t_md = -1;  // md header transfer
  longint t_hdr = -1;  // mc header transfer
  longint t_rel = -1;  // lease release
  longint t_last_resp = -1;

  function new(fv_mc_ut_frame f, int x, int y);
    frm = f;
    mbx = x;
    mby = y;
    pos = mby * frm.w_mb + mbx;
    mbk = MBK_I16;
    pt  = 0;
    qp  = fv_mc_ut_cfg::urand(51, 0);
    foreach (pd[k]) pd[k] = 0;
    foreach (spt[k]) spt[k] = 0;
    foreach (ref_idx[e]) begin
      ref_idx[e] = REF_NONE;
      mvx[e]     = 0;
      mvy[e]     = 0;
    end
  endfunction

  function bit leased();
    return frm.ft != FT_I;
  endfunction

  function bit inter();
    return frm.ft != FT_I && mbk >= MBK_P_SKIP;
  endfunction

  function bit uses(int q, int l);
    return ref_idx[2*q+l] != REF_NONE;
  endfunction

  function void set_motion(int q, int l, int x, int y);
    ref_idx[2*q+l] = 0;
    mvx[2*q+l]     = x;
    mvy[2*q+l]     = y;
  endfunction

  function string name();
    return $sformatf("%s tag %0d MB (%0d, %0d) pos %0d kind %0d", frm.kind_name(), frm.tag, mbx,
                     mby, pos, mbk);
  endfunction

  function string motion();
    string s = "";
    for (int q = 0; q < 4; q++) begin
      for (int l = 0; l < 2; l++) begin
        if (uses(q, l)) s = {s, $sformatf(" q%0d L%0d (%0d, %0d)", q, l, mvx[2*q+l], mvy[2*q+l])};
      end
    end
    return s;
  endfunction

  // FV_MBH of the MB
  function logic [FV_MBH_W-1:0] mbh();
    logic [FV_MBH_W-1:0] h = '0;
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W] = FV_MBH_TAG_W'(unsigned'(frm.tag));
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]   = FV_MBH_CH_W'(unsigned'(frm.ch));
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]   = FV_MBH_FT_W'(unsigned'(frm.ft));
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W] = FV_MBH_MBX_W'(unsigned'(mbx));
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W] = FV_MBH_MBY_W'(unsigned'(mby));
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W] = FV_MBH_POS_W'(unsigned'(pos));
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]   = FV_MBH_QP_W'(unsigned'(qp));
    for (int l = 0; l < FV_MBH_BTOP_N; l++) begin
      h[FV_MBH_BTOP_LSB+l*FV_MBH_BTOP_W+:FV_MBH_BTOP_W] =
        FV_MBH_BTOP_W'(unsigned'(frm.btop(l, mby)));
    end
    return h;
  endfunction

  // FV_MDR record of the MB (MVD, intra modes zero: mc does not read them)
  function logic [FV_MDR_W-1:0] mdr();
    logic [FV_MDR_W-1:0] r = '0;
    r[FV_MDR_MBH_LSB+:FV_MDR_MBH_W] = mbh();
    r[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = FV_MDR_MBK_W'(unsigned'(mbk));
    r[FV_MDR_PT_LSB+:FV_MDR_PT_W]   = FV_MDR_PT_W'(unsigned'(pt));
    for (int k = 0; k < 4; k++) begin
      r[FV_MDR_PD_LSB+k*FV_MDR_PD_W+:FV_MDR_PD_W]    = FV_MDR_PD_W'(unsigned'(pd[k]));
      r[FV_MDR_SPT_LSB+k*FV_MDR_SPT_W+:FV_MDR_SPT_W] = FV_MDR_SPT_W'(unsigned'(spt[k]));
    end
    for (int e = 0; e < 8; e++) begin
      r[FV_MDR_REF_LSB+e*FV_MDR_REF_W+:FV_MDR_REF_W]  = FV_MDR_REF_W'(unsigned'(ref_idx[e]));
      r[FV_MDR_MV_LSB+e*FV_MDR_MV_W+:FV_MV_W]         = FV_MV_W'(unsigned'(mvx[e]));
      r[FV_MDR_MV_LSB+e*FV_MDR_MV_W+FV_MV_W+:FV_MV_W] = FV_MV_W'(unsigned'(mvy[e]));
    end
    return r;
  endfunction

  // Expected prediction (reference model) and luma read plan: job j = 2q + l in that order;
  // quadrant position X = 16 MBX + 8 (q mod 2) + (mvx >> 2), area partition
  // PX = floor((X - 2) / 4); one read per job, or four at (PX + 2 sx, PY + 2 sy) in order
  // sx + 2 sy when FV_RD_BLK = 8
  function void prepare();
    rd_list.delete();
    rd_px.delete();
    rd_py.delete();
    if (!inter()) return;
    mcut_mb_clear();
    for (int q = 0; q < 4; q++) begin
      for (int l = 0; l < 2; l++) begin
        int e = 2 * q + l;
        mcut_mb_quad(q, l, uses(q, l) ? 1 : 0, mvx[e], mvy[e]);
        if (uses(q, l)) begin
          int x = 16 * mbx + 8 * (q % 2) + (mvx[e] >>> 2);
          int y = 16 * mby + 8 * (q / 2) + (mvy[e] >>> 2);
          int px = (x - 2) >>> 2;
          int py = (y - 2) >>> 2;
          for (int r = 0; r < RD_PER_JOB; r++) begin
            rd_list.push_back(l);
            rd_px.push_back(px + 2 * (r % 2));
            rd_py.push_back(py + 2 * (r / 2));
          end
        end
      end
    end
    if (mcut_mb_run(frm.pic[0], frm.pic[1], mbx, mby) != 0) begin
      fv_ut_report::fail($sformatf("reference model failed on %s", name()));
    end
    for (int i = 0; i < 384; i++) pred[i] = 8'(unsigned'(mcut_mb_get(i)));
  endfunction

  // Expected 16-byte word w of the prediction half (FV_SRCW layout)
  function logic [FV_BUF_W-1:0] exp_word(int w);
    logic [FV_BUF_W-1:0] d = '0;
    for (int b = 0; b < 16; b++) begin
      int s;
      if (w < 16) s = 16 * w + b;
      else if (w < 20) s = 256 + 8 * (2 * (w - 16) + b / 8) + b % 8;
      else s = 320 + 8 * (2 * (w - 20) + b / 8) + b % 8;
      d[8*b+:8] = pred[s];
    end
    return d;
  endfunction
endclass
