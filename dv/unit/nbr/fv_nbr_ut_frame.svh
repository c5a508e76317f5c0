// fv_nbr_ut_frame: one run of a frame of the neighbor-context testbench, on one tag (the whole
// frame, or groups grp_lo .. grp_hi of a best-effort frame preempted at a group boundary):
// type, size in MBs, slice height, channel, colocated bases, and its MBs in the configuration's
// coding order (the reference model's fvm::coding_order: wavefront groups with the skew, or the
// rows of a group in turn). The MB headers follow doc/interfaces.rst (MB command): AVL from the
// frame edges and the slices (doc/algorithms-coding.rst, availability), DEPV and DEP from A and
// C (or B), the flags, row QPs and staging slots. An aborted frame ends after MB abort_at of
// its coding order, which then carries FRM_LAST, RUN_LAST, GRP_LAST and SLC_LAST
// (doc/sched.rst, run end). The frame-parameter table entry holds the fields nbr reads (CH,
// MBWM1, COLW, COLR) and random values elsewhere.
class fv_nbr_ut_frame;
  int id;
  int ft;
  int wmb;
  int hmb;
  int slh;
  int ch;
  int tag;
  longint colw_base;
  longint colr_base;
  int abort_at;  // -1: not aborted
  int grp_lo;  // the run's groups: grp_lo .. grp_hi of the frame
  int grp_hi;
  bit col_from_frame;  // B: COLR is the colocated area of an earlier frame
  fv_nbr_ut_mb mbs[$];  // coding order, up to the run's last MB
  fv_nbr_ut_mb grid[int];  // by raster address
  logic [FV_FTB_W-1:0] junk_entry;
  // Progress
  bit started;
  bit retired;
  bit abandoned;  // dropped by a reset under traffic
  bit done_seen;
  longint start_cyc;
  longint end_cyc;
  int wr_taken;  // colocated write requests taken by the memory
  int wr_resp;  // colocated write responses returned
  longint last_b_cyc;  // cycle of the last write response

  function new(int id, int ft, int wmb, int hmb, int slh, int ch);
    this.id  = id;
    this.ft  = ft;
    this.wmb = wmb;
    this.hmb = hmb;
    this.slh = slh;
    this.ch  = ch;
    abort_at = -1;
    grp_lo   = 0;
    grp_hi   = FV_MAX_MBH;
    tag      = 0;
    for (int b = 0; b < FV_FTB_W; b += 32) junk_entry[b+:32] = $urandom();
  endfunction

  function int slice_of(int y);
    if (slh == SLH_ROW) return y;
    if (slh == SLH_GROUP) return y / CFG_GROUP_ROWS;
    return 0;
  endfunction

  function bit row_starts_slice(int y);
    return y == 0 || slice_of(y) != slice_of(y - 1);
  endfunction

  function fv_nbr_ut_mb at(int x, int y);
    if (x < 0 || y < 0 || x >= wmb || y >= hmb) return null;
    if (!grid.exists(y * wmb + x)) return null;
    return grid[y*wmb+x];
  endfunction

  // Builds the MBs of the run (groups grp_lo .. grp_hi of the frame) and their headers;
  // abort_at must be set before
  function void build();
    int n;
    int frm_last;
    int qp_row   [];
    int last_slc [int];
    int grp_first[int];
    int grp_last [int];
    n        = nbrut_order(wmb, hmb);
    frm_last = -1;
    qp_row   = new[hmb];
    foreach (qp_row[y]) qp_row[y] = $urandom_range(0, FV_QP_MAX);
    for (int i = 0; i < n; i++) begin
      fv_nbr_ut_mb m;
      if (nbrut_order_get(i, 3) < grp_lo || nbrut_order_get(i, 3) > grp_hi) continue;
      m       = new();
      m.idx   = mbs.size();
      m.frm   = this;
      m.ch    = ch;
      m.ft    = ft;
      m.mbx   = nbrut_order_get(i, 0);
      m.mby   = nbrut_order_get(i, 1);
      m.pos   = nbrut_order_get(i, 2);
      m.grp   = nbrut_order_get(i, 3);
      m.grow  = nbrut_order_get(i, 4);
      m.slice = slice_of(m.mby);
      m.qp    = qp_row[m.mby];
      m.stg   = m.mby % 16;
      for (int l = 0; l < FV_NLIST; l++) begin
        m.btop[l] = (l == 0 && ft != FT_I) || (l == 1 && ft == FT_B) ?
          $urandom_range(0, 2 * FV_MAX_MBH) - FV_MAX_MBH : 0;
      end
      grid[m.mby*wmb+m.mbx] = m;
      if (i == n - 1) frm_last = m.idx;
      last_slc[m.slice] = m.idx;
      if (!grp_first.exists(m.grp)) grp_first[m.grp] = m.idx;
      grp_last[m.grp] = m.idx;
      mbs.push_back(m);
    end
    foreach (mbs[i]) begin
      fv_nbr_ut_mb m;
      fv_nbr_ut_mb a;
      fv_nbr_ut_mb b;
      fv_nbr_ut_mb c;
      int          dp;
      m               = mbs[i];
      m.avl           = '0;
      m.avl[FV_AVL_A] = m.mbx > 0;
      m.avl[FV_AVL_B] = !row_starts_slice(m.mby);
      m.avl[FV_AVL_C] = m.avl[FV_AVL_B] && m.mbx < wmb - 1;
      m.avl[FV_AVL_D] = m.avl[FV_AVL_B] && m.mbx > 0;
      a               = at(m.mbx - 1, m.mby);
      b               = at(m.mbx, m.mby - 1);
      c               = at(m.mbx + 1, m.mby - 1);
      dp              = -1;
      if (m.avl[FV_AVL_A]) dp = a.pos;
      if (m.avl[FV_AVL_C]) dp = (c.pos > dp) ? c.pos : dp;
      else if (m.avl[FV_AVL_B]) dp = (b.pos > dp) ? b.pos : dp;
      m.depv                  = dp >= 0;
      m.dep                   = (dp >= 0) ? dp : 0;
      m.flg                   = '0;
      m.flg[FV_MBF_FRM_FIRST] = m.pos == 0;
      m.flg[FV_MBF_FRM_LAST]  = i == frm_last;
      m.flg[FV_MBF_RUN_FIRST] = i == 0;
      m.flg[FV_MBF_RUN_LAST]  = i == mbs.size() - 1;
      m.flg[FV_MBF_GRP_FIRST] = grp_first[m.grp] == i;
      m.flg[FV_MBF_GRP_LAST]  = grp_last[m.grp] == i;
      m.flg[FV_MBF_ROW_FIRST] = m.mbx == 0;
      m.flg[FV_MBF_ROW_LAST]  = m.mbx == wmb - 1;
      m.flg[FV_MBF_SLC_FIRST] = m.mbx == 0 && row_starts_slice(m.mby);
      m.flg[FV_MBF_SLC_LAST]  = last_slc[m.slice] == i;
      m.flg[FV_MBF_SLC_ROW0]  = row_starts_slice(m.mby);
      m.flg[FV_MBF_QPD]       = m.mbx == 0 && !row_starts_slice(m.mby);
    end
    // An aborted run ends with one more MB that carries the end flags
    if (abort_at >= 0 && abort_at < mbs.size() - 1) begin
      while (mbs.size() > abort_at + 1) begin
        fv_nbr_ut_mb m;
        m = mbs.pop_back();
        grid.delete(m.mby * wmb + m.mbx);
      end
      mbs[abort_at].flg[FV_MBF_FRM_LAST] = 1'b1;
      mbs[abort_at].flg[FV_MBF_RUN_LAST] = 1'b1;
      mbs[abort_at].flg[FV_MBF_GRP_LAST] = 1'b1;
      mbs[abort_at].flg[FV_MBF_SLC_LAST] = 1'b1;
    end else begin
      abort_at = -1;
    end
  endfunction

  function void set_tag(int t);
    tag = t;
    foreach (mbs[i]) mbs[i].tag = t;
  endfunction

  function logic [FV_FTB_W-1:0] entry();
    logic [FV_FTB_W-1:0] e;
    e                                   = junk_entry;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(wmb - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(hmb - 1);
    e[FV_FTB_COLW_LSB+:FV_FTB_COLW_W]   = FV_FTB_COLW_W'(colw_base);
    e[FV_FTB_COLR_LSB+:FV_FTB_COLR_W]   = FV_FTB_COLR_W'(colr_base);
    e[FV_FTB_SLH_LSB+:FV_FTB_SLH_W]     = FV_FTB_SLH_W'(slh);
    e[FV_FTB_RUNR_LSB]                  = grp_lo > 0;
    e[FV_FTB_RUNY0_LSB+:FV_FTB_RUNY0_W] = FV_FTB_RUNY0_W'(grp_lo * CFG_GROUP_ROWS);
    return e;
  endfunction

  function string describe();
    return $sformatf(
      "frame %0d (%s, %0dx%0d MBs, %s slices%s%s)",
      id,
      ft_name(
        ft
      ),
      wmb,
      hmb,
      slh_name(
        slh
      ),
      (grp_lo > 0 || grp_hi < (hmb - 1) / CFG_GROUP_ROWS) ? $sformatf(
        ", run of groups %0d to %0d", grp_lo, grp_hi
      ) : "",
      (abort_at >= 0) ? $sformatf(
        ", aborted after MB %0d", abort_at
      ) : ""
    );
  endfunction
endclass
