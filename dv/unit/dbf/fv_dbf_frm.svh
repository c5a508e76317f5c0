// fv_dbf_frm: one frame of the deblocking test: its parameters (size, type, slice height,
// disable_deblocking_filter_idc, alpha and beta offsets, chroma_qp_index_offset, tile and
// save-area bases; for B frames whether L0 and L1 are one picture, SAMEREF), its MBs in the coding order of doc/algorithms-coding.rst (coding order:
// groups of four rows, in the wavefront of the configuration's skew, or with the rows of a
// group one after another when the configuration codes rows in turn) with the MB header
// flags, its runs (split at group boundaries, where the slice height allows a switch), and
// the reference model's results over DPI-C: the deblocked frame, and for each run boundary
// the frame deblocked only down to the run's last row (the state of that row before the row
// below filters its top edges: the save area's pixels).
class fv_dbf_frm;
  int        id;
  int        ch;
  int        w;
  int        h;
  int        ft;
  int        didc;
  int        alpha;
  int        beta;
  int        cqpo;
  int        slh;
  bit        sameref;  // B frame whose L0 and L1 are one picture
  longint    recy;
  longint    recc;
  longint    dbsv;
  fv_dbf_mbx coded     [$];  // coding order
  fv_dbf_mbx grid      [16]                            [8];  // [mbx][mby]
  int        run_g0    [$];  // first group of each run
  int        row_qp    [8];
  int        runs_done;
  int        nslices;

  function int slice_of(int y);
    return slh == int'(FV_SLH_ROW) ? y : slh == int'(FV_SLH_GROUP) ? y / 4 : 0;
  endfunction

  function bit slice_row0(int y);
    return slh == int'(FV_SLH_ROW) ? 1'b1 : slh == int'(FV_SLH_GROUP) ? (y % 4 == 0) : (y == 0);
  endfunction

  function int groups();
    return (h + 3) / 4;
  endfunction

  function int nruns();
    return run_g0.size();
  endfunction

  // Model handle of the whole frame (k = 0) or of the frame cut after run k - 1 (k >= 1)
  function int mid(int k);
    return 16 * id + k;
  endfunction

  local function int clip(int v);
    return v < 0 ? 0 : v > 255 ? 255 : v;
  endfunction

  local function void fill_kind(fv_dbf_mbx m, int usage, int bmx[2], int bmy[2]);
    bit swap;
    int r = $urandom_range(0, 99);
    case (ft)
      0: m.mbk = r < 45 ? int'(FV_MBK_I4) : r < 92 ? int'(FV_MBK_I16) : int'(FV_MBK_IPCM);
      1:
      m.mbk = r < 10 ? int'(FV_MBK_I4) : r < 18 ? int'(FV_MBK_I16) : r < 21 ? int'(FV_MBK_IPCM) :
          r < 50 ? int'(FV_MBK_P_SKIP) : int'(FV_MBK_P_INTER);
      default:
      m.mbk = r < 8 ? int'(FV_MBK_I4) : r < 14 ? int'(FV_MBK_I16) : r < 17 ? int'(FV_MBK_IPCM) :
          r < 40 ? int'(FV_MBK_B_SKIP) : r < 60 ? int'(FV_MBK_B_DIRECT) : int'(FV_MBK_B_INTER);
    endcase
    for (int e = 0; e < 8; e++) begin
      m.ref_idx[e] = -1;
      m.mvx[e]     = 0;
      m.mvy[e]     = 0;
    end
    for (int q = 0; q < 4; q++) begin
      // List use of the quadrant: 0 L0, 1 L1, 2 both; the same for the whole MB or per quadrant
      int u = ft == 1 ? 0 : usage >= 0 ? usage : $urandom_range(0, 2);
      if (m.is_intra()) continue;
      // With one picture in both lists, a bi-predicted quadrant may carry the base MVs of the
      // two lists crossed, so that pairing by list and by picture differ
      swap = sameref && u == 2 && $urandom_range(0, 1) != 0;
      for (int l = 0; l < 2; l++) begin
        int d = $urandom_range(0, 99);
        int lb = swap ? 1 - l : l;
        if (!(u == 2 || u == l)) continue;
        m.ref_idx[2*q+l] = 0;
        m.mvx[2*q+l] = bmx[lb] +
          (d < 55 ? 0 : d < 80 ? $urandom_range(0, 8) - 4 : $urandom_range(0, 128) - 64);
        m.mvy[2*q+l] = bmy[lb] +
          (d < 55 ? 0 : d < 80 ? $urandom_range(0, 8) - 4 : $urandom_range(0, 128) - 64);
      end
    end
    for (int b = 0; b < 16; b++) begin
      m.nz[b] = (m.mbk == int'(FV_MBK_P_SKIP) || m.mbk == int'(FV_MBK_B_SKIP)) ? 1'b0 :
          1'($urandom_range(0, 99) < 30);
    end
  endfunction

  // Smooth content with 4x4 block steps of a per-MB contrast and a little noise, so that
  // every filter decision (no filter, bS < 4, bS 4 with strong and weak branches) occurs
  local function void fill_samples(fv_dbf_mbx m, int base_y, int base_c[2], int gx, int gy);
    int c = $urandom_range(0, 9);
    int amp = c < 3 ? 1 : c < 6 ? 4 : c < 8 ? 10 : c < 9 ? 30 : 128;
    int off                                                         [4][4];
    for (int j = 0; j < 4; j++)
    for (int i = 0; i < 4; i++) off[j][i] = $urandom_range(0, 2 * amp) - amp;
    for (int j = 0; j < 16; j++) begin
      for (int i = 0; i < 16; i++) begin
        int px = 16 * m.mbx + i;
        int py = 16 * m.mby + j;
        m.y[j][i] =
          clip(base_y + (gx * px) / 16 + (gy * py) / 16 + off[j/4][i/4] + $urandom_range(0, 2) - 1);
      end
    end
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) begin
        m.cb[j][i] = clip(base_c[0] + off[j/2][i/2] + $urandom_range(0, 2) - 1);
        m.cr[j][i] = clip(base_c[1] - off[j/2][i/2] + $urandom_range(0, 2) - 1);
      end
    end
  endfunction

  // late: the frame shapes of the withheld-response mode (half of the frames 9 to 16 MBs wide,
  // so that the saves of two runs hold more than 16 DBSV writes; idc 0 and runs split at a
  // group boundary where the slice height allows it, mostly)
  function void build(int id_i, int ch_i, bit perf, bit late);
    int total;
    int bmx                              [2];
    int bmy                              [2];
    int base_y = $urandom_range(30, 220);
    int base_c                           [2];
    int gx = $urandom_range(0, 8) - 4;
    int gy = $urandom_range(0, 8) - 4;
    int k;
    bit split                            [8];
    bit cut;
    id = id_i;
    ch = ch_i;
    w = perf ? 8 : $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : $urandom_range(3, 6);
    h = perf ? 8 : $urandom_range(0, 2) == 0 ? $urandom_range(1, 4) : $urandom_range(5, 8);
    if (late && $urandom_range(0, 1) != 0) w = $urandom_range(9, 16);
    if (late && $urandom_range(0, 3) != 0) h = $urandom_range(5, 8);
    ft = $urandom_range(0, 2);
    didc = late && $urandom_range(0, 3) != 0 ? 0 : $urandom_range(0, 2);
    alpha = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, 12) - 6;
    beta = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, 12) - 6;
    cqpo = $urandom_range(0, 3) == 0 ? ($urandom_range(0, 1) != 0 ? 12 : -12) :
      $urandom_range(0, 24) - 12;
    slh = perf ? int'(FV_SLH_FRAME) : late ? $urandom_range(0, 4) / 2 : $urandom_range(0, 2);
    recy = 64'h30_0000_0000 + 64'(id % 64) * 64'h10_0000;
    recc = recy + 64'h8_0000;
    dbsv = recy + 64'hC_0000;
    total = w * h;
    base_c[0] = $urandom_range(40, 210);
    base_c[1] = $urandom_range(40, 210);
    nslices = slh == int'(FV_SLH_ROW) ? h : slh == int'(FV_SLH_GROUP) ? groups() : 1;
    for (int l = 0; l < 2; l++) begin
      bmx[l] = $urandom_range(0, 2048) - 1024;
      bmy[l] = $urandom_range(0, 1024) - 512;
    end
    // Half of the B frames have one picture in both lists (descriptor L0_Y = L1_Y), with the
    // lists' base MVs equal (a quarter of them), 3 apart (a quarter) or 16 apart, so that an
    // L0-only block meets an L1-only block with near and far MVs
    sameref = ft == 2 && $urandom_range(0, 1) != 0;
    if (sameref) begin
      int d = $urandom_range(0, 3);
      bmx[1] = bmx[0] + (d == 0 ? 0 : d == 1 ? 3 : 16);
      bmy[1] = bmy[0] + (d >= 2 ? $urandom_range(0, 1) * 16 : 0);
    end
    for (int y = 0; y < h; y++) begin
      // QPs over the whole range, mostly where the filter acts
      row_qp[y] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 51) : $urandom_range(20, 51);
    end
    // Runs: a switch is possible at a group boundary when slices are rows or groups
    run_g0.delete();
    run_g0.push_back(0);
    foreach (split[g]) split[g] = 0;
    cut = !perf && slh != int'(FV_SLH_FRAME) && groups() >= 2;
    cut = cut && (late || $urandom_range(0, 2) != 0);
    if (cut) begin
      k        = $urandom_range(1, groups() - 1);
      split[k] = 1;
      if (groups() >= 3 && $urandom_range(0, 1) != 0) split[$urandom_range(1, groups() - 1)] = 1;
    end
    for (int g = 1; g < groups(); g++) if (split[g]) run_g0.push_back(g);
    // MBs, then the coding order, then positions and flags along the coding order
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int        usage = $urandom_range(0, 1) == 0 ? $urandom_range(0, 2) : -1;
        fv_dbf_mbx m = new();
        m.ch            = ch;
        m.ft            = ft;
        m.mbx           = x;
        m.mby           = y;
        m.grow          = y % 4;
        m.qp            = row_qp[y];
        m.avl           = '0;
        m.avl[FV_AVL_A] = x > 0;
        // Neighbors in another slice are unavailable
        m.avl[FV_AVL_B] = y > 0 && slice_of(y - 1) == slice_of(y);
        m.avl[FV_AVL_C] = m.avl[FV_AVL_B] && x < w - 1;
        m.avl[FV_AVL_D] = m.avl[FV_AVL_B] && x > 0;
        fill_kind(m, usage, bmx, bmy);
        fill_samples(m, base_y, base_c, gx, gy);
        grid[x][y] = m;
      end
    end
    coded.delete();
    for (int g = 0; g < groups(); g++) begin
      int rows = (h - 4 * g) < 4 ? (h - 4 * g) : 4;
      if (CFG_ROWS_IN_TURN != 0) begin
        // Rows of the group one after another
        for (int r = 0; r < rows; r++) for (int x = 0; x < w; x++) coded.push_back(grid[x][4*g+r]);
      end else begin
        // Wavefront: in column step t, rows r = 0..3 code MB x = t - SKEW r
        for (int t = 0; t < w + CFG_GROUP_SKEW * (rows - 1); t++) begin
          for (int r = 0; r < rows; r++) begin
            int x = t - CFG_GROUP_SKEW * r;
            if (x >= 0 && x < w) coded.push_back(grid[x][4*g+r]);
          end
        end
      end
    end
    foreach (coded[i]) begin
      fv_dbf_mbx m = coded[i];
      fv_dbf_mbx n = i + 1 < coded.size() ? coded[i+1] : null;
      fv_dbf_mbx p = i > 0 ? coded[i-1] : null;
      int        g = m.mby / 4;
      bit        gfirst = p == null || p.mby / 4 != g;
      bit        glast = n == null || n.mby / 4 != g;
      bit        rfirst = 0;
      bit        rlast = 0;
      bit        slast = 1;
      foreach (run_g0[k]) begin
        if (run_g0[k] == g) rfirst = 1;
        if ((k + 1 < run_g0.size() && run_g0[k+1] == g + 1) || g == groups() - 1) rlast = 1;
      end
      for (int j = i + 1; j < coded.size(); j++)
      if (slice_of(coded[j].mby) == slice_of(m.mby)) slast = 0;
      m.pos                   = i;
      m.flg                   = '0;
      m.flg[FV_MBF_FRM_FIRST] = i == 0;
      m.flg[FV_MBF_FRM_LAST]  = i == total - 1;
      m.flg[FV_MBF_RUN_FIRST] = rfirst && gfirst;
      m.flg[FV_MBF_RUN_LAST]  = rlast && glast;
      m.flg[FV_MBF_GRP_FIRST] = gfirst;
      m.flg[FV_MBF_GRP_LAST]  = glast;
      m.flg[FV_MBF_ROW_FIRST] = m.mbx == 0;
      m.flg[FV_MBF_ROW_LAST]  = m.mbx == w - 1;
      m.flg[FV_MBF_SLC_ROW0]  = slice_row0(m.mby);
      m.flg[FV_MBF_SLC_FIRST] = m.mbx == 0 && slice_row0(m.mby);
      m.flg[FV_MBF_SLC_LAST]  = slast;
      m.flg[FV_MBF_QPD]       = m.mbx == 0 && !slice_row0(m.mby);
    end
  endfunction

  // Frame model k: the whole frame (k = 0) or rows 0 .. 4 run_g0[k] - 1 (k >= 1)
  local function void model(int k);
    int hh = k == 0 ? h : 4 * run_g0[k];
    int id_k = mid(k);
    dbfut_new(id_k, w, hh, cqpo, nslices);
    for (int s = 0; s < nslices; s++) dbfut_slice(id_k, s, didc, alpha, beta);
    for (int y = 0; y < hh; y++) begin
      for (int x = 0; x < w; x++) begin
        fv_dbf_mbx m = grid[x][y];
        dbfut_mb(id_k, x, y, int'(m.is_intra()), int'(m.is_pcm()), m.qp, slice_of(y));
        for (int b = 0; b < 16; b++) begin
          int x4 = fv_dbf_mbx::blk_x4(b);
          int y4 = fv_dbf_mbx::blk_y4(b);
          int q = 2 * (y4 / 2) + x4 / 2;
          // One reference picture per list: L0's is picture 0, L1's picture 1, or picture 0
          // when the frame's two lists are one picture
          dbfut_blk(id_k, x, y, x4, y4, int'(m.nz[b]), m.ref_idx[2*q] >= 0 ? 0 : -1, m.mvx[2*q],
                    m.mvy[2*q], m.ref_idx[2*q+1] >= 0 ? (sameref ? 0 : 1) : -1, m.mvx[2*q+1],
                    m.mvy[2*q+1]);
        end
        for (int j = 0; j < 16; j++) begin
          for (int i = 0; i < 16; i++) dbfut_px(id_k, 0, 16 * x + i, 16 * y + j, m.y[j][i]);
        end
        for (int j = 0; j < 8; j++) begin
          for (int i = 0; i < 8; i++) begin
            dbfut_px(id_k, 1, 8 * x + i, 8 * y + j, m.cb[j][i]);
            dbfut_px(id_k, 2, 8 * x + i, 8 * y + j, m.cr[j][i]);
          end
        end
      end
    end
    if (dbfut_run(id_k, int'(k == 0)) != 0)
      fv_ut_report::fail($sformatf("model rejects frame %0d", id));
  endfunction

  function void run_model();
    model(0);
    for (int k = 1; k < run_g0.size(); k++) model(k);
  endfunction

  function void free_model();
    for (int k = 0; k < run_g0.size(); k++) dbfut_free(mid(k));
  endfunction

  // Expected byte of the reconstruction at address a (luma or CbCr tile), -1 outside
  function int exp_rec(longint a);
    longint o;
    int     mb;
    if (a >= recy && a < recy + 256 * longint'(w * h)) begin
      o  = a - recy;
      mb = int'(o / 256);
      return dbfut_get(
        mid(0), 0, 16 * (mb % w) + int'(o % 16), 16 * (mb / w) + int'((o % 256) / 16)
      );
    end
    if (a >= recc && a < recc + 128 * longint'(w * h)) begin
      o  = a - recc;
      mb = int'(o / 128);
      return dbfut_get(
        mid(
          0
        ),
        int'(o % 2) + 1,
        8 * (mb % w) + int'((o % 16) / 2),
        8 * (mb / w) + int'((o % 128) / 16)
      );
    end
    return -1;
  endfunction

  // Unfiltered byte of the reconstruction at tile address a (within the frame's tiles)
  function int unf_rec(longint a);
    longint    o;
    fv_dbf_mbx m;
    if (a >= recy && a < recy + 256 * longint'(w * h)) begin
      o = a - recy;
      m = grid[int'(o/256)%w][int'(o/256)/w];
      return m.y[int'((o%256)/16)][int'(o%16)];
    end
    o = a - recc;
    m = grid[int'(o/128)%w][int'(o/128)/w];
    return o % 2 == 0 ? m.cb[int'((o%128)/16)][int'((o%16)/2)] :
        m.cr[int'((o%128)/16)][int'((o%16)/2)];
  endfunction

  // Tile of a tile address: MB address, chroma tiles after the luma tiles
  function int tile_of(longint a);
    if (a >= recy && a < recy + 256 * longint'(w * h)) return int'((a - recy) / 256);
    return w * h + int'((a - recc) / 128);
  endfunction

  // MB row of a tile address
  function int rec_row(longint a);
    if (a >= recy && a < recy + 256 * longint'(w * h)) return int'((a - recy) / 256) / w;
    return int'((a - recc) / 128) / w;
  endfunction

  // Motion record of quadrant q (doc/formats.rst, deblocking save area)
  local function logic [57:0] motion(fv_dbf_mbx m, int q);
    logic [57:0] r = '0;
    if (m.is_intra()) return r;
    if (m.ref_idx[2*q] >= 0) begin
      r[0]     = 1'b1;
      r[15:2]  = 14'(m.mvx[2*q]);
      r[29:16] = 14'(m.mvy[2*q]);
    end
    if (m.ref_idx[2*q+1] >= 0) begin
      r[1]     = 1'b1;
      r[43:30] = 14'(m.mvx[2*q+1]);
      r[57:44] = 14'(m.mvy[2*q+1]);
    end
    return r;
  endfunction

  // Expected byte o (0..111) of the save record of column x at the end of run k - 1
  function int exp_save(int k, int x, int o);
    int                y = 4 * run_g0[k] - 1;
    fv_dbf_mbx         m = grid[x][y];
    logic      [127:0] dw = '0;
    if (o < 64) return dbfut_get(mid(k), 0, 16 * x + o % 16, 16 * y + 12 + o / 16);
    if (o < 96)
      return dbfut_get(mid(k), (o % 2) + 1, 8 * x + (o % 16) / 2, 8 * y + 6 + (o - 64) / 16);
    dw[5:0] = m.is_pcm() ? 6'd0 : 6'(m.qp);
    dw[6]   = m.is_intra();
    for (int b = 0; b < 16; b++) begin
      if (fv_dbf_mbx::blk_y4(b) == 3) dw[7+fv_dbf_mbx::blk_x4(b)] = m.nz[b];
    end
    dw[68:11]  = motion(m, 2);
    dw[126:69] = motion(m, 3);
    return int'(dw[8*(o-96)+:8]);
  endfunction

  // Frame-parameter table entry of run k (random fields the unit does not read)
  function logic [FV_FTB_W-1:0] ftab(int k);
    logic [FV_FTB_W-1:0] e;
    for (int i = 0; i < FV_FTB_W; i += 32) e[i+:32] = $urandom;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]         = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]         = FV_FTB_FT_W'(ft);
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W]   = FV_FTB_MBWM1_W'(w - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W]   = FV_FTB_MBHM1_W'(h - 1);
    e[FV_FTB_RECY_LSB+:FV_FTB_RECY_W]     = FV_FTB_RECY_W'(recy);
    e[FV_FTB_RECC_LSB+:FV_FTB_RECC_W]     = FV_FTB_RECC_W'(recc);
    e[FV_FTB_DBSV_LSB+:FV_FTB_DBSV_W]     = FV_FTB_DBSV_W'(dbsv);
    e[FV_FTB_SLH_LSB+:FV_FTB_SLH_W]       = FV_FTB_SLH_W'(slh);
    e[FV_FTB_DIDC_LSB+:FV_FTB_DIDC_W]     = FV_FTB_DIDC_W'(didc);
    e[FV_FTB_DALPHA_LSB+:FV_FTB_DALPHA_W] = FV_FTB_DALPHA_W'(alpha);
    e[FV_FTB_DBETA_LSB+:FV_FTB_DBETA_W]   = FV_FTB_DBETA_W'(beta);
    e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W]     = FV_FTB_CQPO_W'(cqpo);
    e[FV_FTB_RUNR_LSB+:FV_FTB_RUNR_W]     = FV_FTB_RUNR_W'(k > 0);
    e[FV_FTB_RUNY0_LSB+:FV_FTB_RUNY0_W]   = FV_FTB_RUNY0_W'(4 * run_g0[k]);
    e[FV_FTB_SAMEREF_LSB]                 = sameref;
    return e;
  endfunction
endclass
