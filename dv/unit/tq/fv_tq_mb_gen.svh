// fv_tq_mb_gen: stimulus generator of the reconstruction stage. Frames of random type (I, P,
// B), size (1 to 6 MBs wide, 1 to 8 rows), chroma_qp_index_offset (-12..12) and row QPs
// (0..51, low QPs favored so that the I_PCM bound is reached), coded in the wavefront order
// of doc/architecture.rst (groups of four rows, skew 2) as one slice; MB header flags,
// availability and DEP as the MB sequencer forms them. Each MB gets a random kind allowed by
// the frame type with consistent motion or intra fields, random source and prediction of
// several shapes, and its expected results from the model. The carrier candidate follows
// the carrier rule (column 0 of a later row, passed on while candidates fall back to I_PCM).
// In perf mode (throughput measurement) every frame is 8 MBs wide and 8 rows high.
class fv_tq_mb_gen;

  fv_tq_mb_txn frame_q[$];  // generated MBs of the current frame, coding order
  int seq;
  int next_tag;
  int frames;
  bit pending[4];  // carrier role passed on within the group row
  int ftab_cqpo[4];
  int ftab_ft[4];
  int qp_sweep;
  bit perf;
  int cur_w;  // size in MBs of the frame being generated
  int cur_h;

  function void reset();
    frame_q.delete();
    foreach (pending[i]) pending[i] = 0;
  endfunction

  local function int rand_mvd(bit big);
    return big ? $urandom_range(0, 32767) - 16384 : $urandom_range(0, 128) - 64;
  endfunction

  local function void new_frame();
    int w = perf ? 8 : $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : $urandom_range(3, 6);
    int h = perf ? 8 : $urandom_range(1, 8);
    int tag = next_tag;
    int ft = $urandom_range(0, 2);
    int cqpo = $urandom_range(
      0, 3
    ) == 0 ? ($urandom_range(
      0, 1
    ) != 0 ? 12 : -12) : $urandom_range(
      0, 24
    ) - 12;
    int posmap[8][8];
    int row_qp[8];
    int pos = 0;
    int total = w * h;
    next_tag = (next_tag + 1) % 4;
    cur_w    = w;
    cur_h    = h;
    frames++;
    ftab_cqpo[tag] = cqpo;
    ftab_ft[tag]   = ft;
    for (int y = 0; y < h; y++) begin
      // Three rows in four sweep QP 0..51 in turn, the others favor low QPs (I_PCM fallback)
      if ($urandom_range(0, 3) != 0) begin
        row_qp[y] = qp_sweep;
        qp_sweep  = (qp_sweep + 1) % 52;
      end else begin
        row_qp[y] = $urandom_range(0, 2) == 0 ? $urandom_range(0, 12) : $urandom_range(0, 51);
      end
    end
    for (int g = 0; g * 4 < h; g++) begin
      int rows = (h - 4 * g) < 4 ? (h - 4 * g) : 4;
      int nstep = w + 2 * (rows - 1);
      for (int t = 0; t < nstep; t++) begin
        for (int r = 0; r < rows; r++) begin
          int          x = t - 2 * r;
          int          y = 4 * g + r;
          fv_tq_mb_txn m;
          bit          a;
          bit          b;
          bit          c;
          bit          d;
          if (x < 0 || x >= w) continue;
          m            = new();
          m.seq        = seq++;
          m.tag        = tag;
          m.ft         = ft;
          m.cqpo       = cqpo;
          m.mbx        = x;
          m.mby        = y;
          m.pos        = pos;
          posmap[x][y] = pos;
          a            = x > 0;
          b            = y > 0;
          c            = b && x < w - 1;
          d            = b && x > 0;
          m.avl        = {d, c, b, a};
          m.depv       = a || b || c;
          m.dep        = 0;
          if (a) m.dep = posmap[x-1][y];
          if (c && posmap[x+1][y-1] > m.dep) m.dep = posmap[x+1][y-1];
          if (!c && b && posmap[x][y-1] > m.dep) m.dep = posmap[x][y-1];
          m.grow                  = r;
          m.flg                   = '0;
          m.flg[FV_MBF_FRM_FIRST] = pos == 0;
          m.flg[FV_MBF_FRM_LAST]  = pos == total - 1;
          m.flg[FV_MBF_RUN_FIRST] = pos == 0;
          m.flg[FV_MBF_RUN_LAST]  = pos == total - 1;
          m.flg[FV_MBF_GRP_FIRST] = t == 0 && r == 0;
          m.flg[FV_MBF_GRP_LAST]  = t == nstep - 1 && r == rows - 1;
          m.flg[FV_MBF_ROW_FIRST] = x == 0;
          m.flg[FV_MBF_ROW_LAST]  = x == w - 1;
          m.flg[FV_MBF_SLC_FIRST] = x == 0 && y == 0;
          m.flg[FV_MBF_SLC_LAST]  = pos == total - 1;
          m.flg[FV_MBF_SLC_ROW0]  = y == 0;
          m.flg[FV_MBF_QPD]       = x == 0 && y > 0;
          m.qp                    = row_qp[y];
          m.stg                   = y % 16;
          m.btop[0]               = $urandom_range(0, 15);
          m.btop[1]               = ft == 2 ? $urandom_range(0, 15) : 0;
          pos++;
          frame_q.push_back(m);
        end
      end
    end
  endfunction

  local function void fill_kind(fv_tq_mb_txn m);
    int r = $urandom_range(0, 99);
    int np;
    bit big = $urandom_range(0, 9) == 0;
    for (int e = 0; e < 8; e++) begin
      m.ref_idx[e] = -1;
      m.mvx[e]     = 0;
      m.mvy[e]     = 0;
      m.mvdx[e]    = 0;
      m.mvdy[e]    = 0;
    end
    for (int k = 0; k < 4; k++) begin
      m.pd[k]  = 0;
      m.spt[k] = 0;
    end
    for (int b = 0; b < 16; b++) m.i4c[b] = 0;
    m.pt   = 0;
    m.i16m = 0;
    m.cim  = 0;
    case (m.ft)
      0: m.mbk = r < 50 ? int'(FV_MBK_I4) : int'(FV_MBK_I16);
      1:
      m.mbk = r < 20 ? int'(FV_MBK_I4) : r < 40 ? int'(FV_MBK_I16) :
          r < 60 ? int'(FV_MBK_P_SKIP) : int'(FV_MBK_P_INTER);
      default:
      m.mbk = r < 15 ? int'(FV_MBK_I4) : r < 30 ? int'(FV_MBK_I16) :
          r < 50 ? int'(FV_MBK_B_SKIP) : r < 65 ? int'(FV_MBK_B_DIRECT) : int'(FV_MBK_B_INTER);
    endcase
    if (m.is_intra()) begin
      m.cim  = $urandom_range(0, 3);
      m.i16m = m.mbk == int'(FV_MBK_I16) ? $urandom_range(0, 3) : 0;
      if (m.mbk == int'(FV_MBK_I4)) for (int b = 0; b < 16; b++) m.i4c[b] = $urandom_range(0, 15);
      return;
    end
    if (m.mbk == int'(FV_MBK_P_INTER) || m.mbk == int'(FV_MBK_B_INTER)) begin
      m.pt = $urandom_range(0, 3);
    end
    np = m.pt == 0 ? 1 : m.pt == 3 ? 4 : 2;
    for (int k = 0; k < np; k++) begin
      if (m.mbk == int'(FV_MBK_B_INTER)) m.pd[k] = $urandom_range(0, m.pt == 3 ? 3 : 2);
    end
    for (int q = 0; q < 4; q++) begin
      // Partition of quadrant q: 16x8 by row, 8x16 by column, 8x8 itself
      int k = m.pt == 0 ? 0 : m.pt == 1 ? q / 2 : m.pt == 2 ? q % 2 : q;
      for (int l = 0; l < 2; l++) begin
        bit used;
        if (m.ft == 1) used = l == 0;
        else if (m.mbk == int'(FV_MBK_B_INTER)) used = m.pd[k] == 2 || m.pd[k] == l || m.pd[k] == 3;
        else used = l == 0 || $urandom_range(0, 1) != 0;
        if (used) begin
          m.ref_idx[2*q+l] = 0;
          m.mvx[2*q+l]     = $urandom_range(0, 1023) - 512;
          m.mvy[2*q+l]     = $urandom_range(0, 511) - 256;
        end
      end
    end
    if (m.mbk == int'(FV_MBK_P_SKIP)) begin
      m.mvdx[0] = rand_mvd(big);
      m.mvdy[0] = rand_mvd(big);
    end
    if (m.mbk == int'(FV_MBK_P_INTER) || m.mbk == int'(FV_MBK_B_INTER)) begin
      for (int k = 0; k < np; k++) begin
        for (int l = 0; l < 2; l++) begin
          bit used = m.ft == 1 ? l == 0 : (m.pd[k] == 2 || m.pd[k] == l);
          if (used) begin
            m.mvdx[2*k+l] = rand_mvd(big);
            m.mvdy[2*k+l] = rand_mvd(big);
          end
        end
      end
    end
  endfunction

  local function void fill_samples(fv_tq_mb_txn m);
    int shape = $urandom_range(0, 4);
    int amp = shape == 0 ? 255 : shape == 1 ? 32 : shape == 2 ? 8 : shape == 3 ? 2 : 0;
    int base = $urandom_range(0, 255);
    for (int i = 0; i < 384; i++) begin
      int s = $urandom_range(0, 3) == 0 ? base : $urandom_range(0, 255);
      int p = s + $urandom_range(0, 2 * amp) - amp;
      if ($urandom_range(0, 19) == 0 && amp == 255) p = s > 127 ? 0 : 255;
      m.src[i]  = s;
      m.pred[i] = p < 0 ? 0 : p > 255 ? 255 : p;
    end
  endfunction

  // Next MB in coding order with its expected results
  function fv_tq_mb_txn next();
    fv_tq_mb_txn m;
    if (frame_q.size() == 0) new_frame();
    m = frame_q.pop_front();
    fill_kind(m);
    fill_samples(m);
    m.cand = m.flg[FV_MBF_ROW_FIRST] ? m.flg[FV_MBF_QPD] : pending[m.grow];
    m.compute();
    pending[m.grow] = m.cand && m.pcm;
    return m;
  endfunction
endclass
