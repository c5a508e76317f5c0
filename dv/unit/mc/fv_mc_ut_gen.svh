// fv_mc_ut_gen: builds the frames and the md header stream of a phase: reference pictures
// (DPI glue) with their chroma tile bases, and per frame the MBs in raster coding order with
// kinds, partitions, directions and MVs. Mode MIX: I frames of intra MBs; P frames mixing
// intra, P_Skip and P_L0 16x16, 16x8, 8x16 and 8x8; B frames mixing intra, B_Skip,
// B_Direct_16x16 (spatial direct: one direction per MB, each quadrant's MV the MB's or zero)
// and B partitions of every type with L0, L1 or Bi per partition and direct 8x8 sub-MBs.
// Mode P16: P_L0_16x16 only; mode BI4: B_8x8 with Bi in every quadrant, four MV pairs;
// mode FRAC: every luma and chroma fraction in turn (gen_frac).
// MVs stay inside the lease columns and belt rows of doc/mc.rst (Luma reads, lease): the
// MB-level footprint 16 MBX + (mvx >> 2) - 2 .. + 18 inside tile columns MBX - K .. MBX + K,
// and likewise its rows inside the belt rows; within that range small, uniform and extreme
// vectors are mixed, so footprints reach far outside the picture.
class fv_mc_ut_gen;
  typedef enum int {
    MIX,
    P16,
    BI4,
    FRAC
  } mode_e;
  localparam int PIC_SPACING = 4194304;  // bytes between the chroma buffers of two pictures
  int          next_pic = 0;
  int          frac_n   = 0;  // MBs generated in mode FRAC
  fv_mc_ut_mem mem;

  function new(fv_mc_ut_mem m);
    mem = m;
  endfunction

  function fv_mc_ut_frame new_frame(int tag, int ch, int ft, int w_mb, int h_mb);
    fv_mc_ut_frame f = new(tag, ch, ft, w_mb, h_mb);
    for (int l = 0; l < f.nlists(); l++) begin
      int id = next_pic;
      next_pic = next_pic + 1;
      mcut_pic_new(id, w_mb, h_mb, int'($urandom()), fv_mc_ut_cfg::urand(1, 0));
      f.pic[l]  = id;
      // 256-byte aligned base, 4 MB apart, at a varying place in its 4 KB page
      f.refc[l] = longint'(PIC_SPACING) * (longint'(id) + 1);
      f.refc[l] = f.refc[l] + longint'(256) * longint'(fv_mc_ut_cfg::urand(31, 0));
      mem.add_pic(id, f.refc[l], 128 * w_mb * h_mb);
    end
    return f;
  endfunction

  // An integer MV part in [lo, hi]: small, uniform or at an end of the range
  function int pick(int lo, int hi);
    int c = fv_mc_ut_cfg::urand(99, 0);
    int v;
    if (c < 45) v = fv_mc_ut_cfg::urand(12, 0) - 6;
    else if (c < 70) v = lo + fv_mc_ut_cfg::urand(hi - lo, 0);
    else if (c < 85) v = lo + fv_mc_ut_cfg::urand(3, 0);
    else v = hi - fv_mc_ut_cfg::urand(3, 0);
    return (v < lo) ? lo : ((v > hi) ? hi : v);
  endfunction

  // A random usable MV of list l for MB mb (quarter samples)
  function void rand_mv(fv_mc_ut_mb mb, int l, output int x, output int y);
    int k = GEO_K[mb.frm.kind()];
    int rows = GEO_ROWS[mb.frm.kind()];
    int bt = mb.frm.btop(l, mb.mby);
    int xi = pick(-16 * k + 2, 16 * k - 3);
    int yi = pick(16 * bt - 16 * mb.mby + 2, 16 * bt + rows - 19 - 16 * mb.mby);
    x = 4 * xi + fv_mc_ut_cfg::urand(3, 0);
    y = 4 * yi + fv_mc_ut_cfg::urand(3, 0);
  endfunction

  // Partition k of quadrant q for partition type pt
  static function int part_of(int pt, int q);
    case (pt)
      int'(FV_PT_16X16): return 0;
      int'(FV_PT_16X8):  return q / 2;
      int'(FV_PT_8X16):  return q % 2;
      default:           return q;
    endcase
  endfunction

  // Spatial-direct style motion: direction for the MB, each quadrant the MB's MV or zero
  function void direct_motion(fv_mc_ut_mb mb, bit all_q, int q_only);
    int dir = fv_mc_ut_cfg::urand(2, 0);  // 0 L0, 1 L1, 2 Bi
    int x                                                    [2];
    int y                                                    [2];
    for (int l = 0; l < 2; l++) rand_mv(mb, l, x[l], y[l]);
    for (int q = 0; q < 4; q++) begin
      if (!all_q && q != q_only) continue;
      for (int l = 0; l < 2; l++) begin
        if (dir == 2 || dir == l) begin
          if (fv_mc_ut_cfg::urand(3, 0) == 0) mb.set_motion(q, l, 0, 0);
          else mb.set_motion(q, l, x[l], y[l]);
        end
      end
    end
  endfunction

  function void gen_intra(fv_mc_ut_mb mb);
    int c = fv_mc_ut_cfg::urand(2, 0);
    mb.mbk = (c == 0) ? MBK_I4 : ((c == 1) ? MBK_I16 : MBK_IPCM);
  endfunction

  // Mode FRAC: P_8x8, quadrant q of the n-th MB takes chroma fraction c = (4 n + q) mod 64
  // (xF = c mod 8, yF = c / 8), so 16 MBs predict every luma and chroma fraction
  function void gen_frac(fv_mc_ut_mb mb);
    mb.mbk = MBK_P_INTER;
    mb.pt  = int'(FV_PT_8X8);
    for (int q = 0; q < 4; q++) begin
      int c = (4 * frac_n + q) % 64;
      mb.pd[q]  = int'(FV_PD_L0);
      mb.spt[q] = int'(FV_SPT_8X8);
      mb.set_motion(q, 0, 8 * (fv_mc_ut_cfg::urand(4, 0) - 2) + c % 8, 8 * (fv_mc_ut_cfg::urand(2, 0
                    ) - 1) + c / 8);
    end
    frac_n++;
  endfunction

  function void gen_p(fv_mc_ut_mb mb, mode_e mode);
    int x [4];
    int y [4];
    int c;
    if (mode == FRAC) begin
      gen_frac(mb);
      return;
    end
    c = (mode == P16) ? 99 : fv_mc_ut_cfg::urand(99, 0);
    if (c < 12) begin
      gen_intra(mb);
      return;
    end
    mb.mbk = (c < 27) ? MBK_P_SKIP : MBK_P_INTER;
    mb.pt  = (mb.mbk == MBK_P_SKIP || mode == P16) ? int'(FV_PT_16X16) : fv_mc_ut_cfg::urand(3, 0);
    for (int k = 0; k < 4; k++) begin
      rand_mv(mb, 0, x[k], y[k]);
      mb.pd[k]  = int'(FV_PD_L0);  // FV_PD_L0 is zero, the value of unused elements too
      mb.spt[k] = int'(FV_SPT_8X8);
    end
    for (int q = 0; q < 4; q++) begin
      int k = part_of(mb.pt, q);
      mb.set_motion(q, 0, x[k], y[k]);
    end
  endfunction

  function void gen_b(fv_mc_ut_mb mb, mode_e mode);
    int c = (mode == BI4) ? 99 : fv_mc_ut_cfg::urand(99, 0);
    int x                                                   [4][2];
    int y                                                   [4][2];
    if (c < 12) begin
      gen_intra(mb);
      return;
    end
    if (c < 36) begin
      mb.mbk = (c < 24) ? MBK_B_SKIP : MBK_B_DIRECT;
      mb.pt  = int'(FV_PT_16X16);
      direct_motion(mb, 1'b1, 0);
      return;
    end
    mb.mbk = MBK_B_INTER;
    mb.pt  = (mode == BI4) ? int'(FV_PT_8X8) : fv_mc_ut_cfg::urand(3, 0);
    for (int k = 0; k < 4; k++) begin
      for (int l = 0; l < 2; l++) rand_mv(mb, l, x[k][l], y[k][l]);
      mb.pd[k] = (mode == BI4) ? int'(FV_PD_BI) :
        ((mb.pt == int'(FV_PT_8X8)) ? fv_mc_ut_cfg::urand(3, 0) : fv_mc_ut_cfg::urand(2, 0));
      mb.spt[k] = int'(FV_SPT_8X8);
    end
    // Unused partition elements are zero
    for (int k = 0; k < 4; k++) begin
      if ((mb.pt == int'(FV_PT_16X16) && k > 0) ||
          ((mb.pt == int'(FV_PT_16X8) || mb.pt == int'(FV_PT_8X16)) && k > 1)) begin
        mb.pd[k]  = 0;
        mb.spt[k] = 0;
      end
    end
    for (int q = 0; q < 4; q++) begin
      int k = part_of(mb.pt, q);
      if (mb.pd[k] == int'(FV_PD_DIRECT)) begin
        direct_motion(mb, 1'b0, q);
      end else begin
        for (int l = 0; l < 2; l++) begin
          if (mb.pd[k] == int'(FV_PD_BI) || mb.pd[k] == l) mb.set_motion(q, l, x[k][l], y[k][l]);
        end
      end
    end
  endfunction

  // The MBs of frame f in raster coding order, appended to mbs
  function void fill(fv_mc_ut_frame f, mode_e mode, ref fv_mc_ut_mb mbs[$]);
    for (int my = 0; my < f.h_mb; my++) begin
      for (int mx = 0; mx < f.w_mb; mx++) begin
        fv_mc_ut_mb mb = new(f, mx, my);
        if (f.ft == FT_I) gen_intra(mb);
        else if (f.ft == FT_P) gen_p(mb, mode);
        else gen_b(mb, mode);
        mb.prepare();
        mbs.push_back(mb);
      end
    end
  endfunction
endclass
