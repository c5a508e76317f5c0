// fv_ime_ut_frame: one frame of the coarse-search testbench: tag, type, size in MBs, level_idc,
// row QPs, the belt offset d16 of every segment and list, the textures of its pictures (built in
// the DPI glue) and its MBs in coding order (doc/architecture.rst, MB order: a wavefront of
// skew CFG_GROUP_SKEW over groups of CFG_GROUP_ROWS rows, or rows in turn), each with its MB
// header (availability, DEPV and DEP as doc/interfaces.rst, MB command, one slice per frame),
// its predictors and its expected record from the reference model. The belt top of each MB
// follows the belt position rule of doc/belt.rst from the segment's d16.
class fv_ime_ut_frame;
  int id;
  int tag;
  int ch;
  int ft;
  int wmb;
  int hmb;
  int level;
  int texture;
  int pmv_mode;  // predictor distribution, see pick_pmv
  int qp_row[];
  int d16[][FV_NLIST];  // per segment
  fv_ime_ut_mb mbs[$];
  int done;  // records transferred
  bit wb_done;  // the write-back of the last MB is applied and the counter cleared
  bit aborted;  // a reset ended the frame
  // Belt top off the belt position rule: segment s uses BT = Ys + bt_ofs[s] when bt_set[s]
  // (the unit takes BTOP as given; used to let the level clamp decide a center)
  bit bt_set[];
  int bt_ofs[];
  local int pos_of[];

  function new(int id, int tag, int ft, int wmb, int hmb);
    this.id  = id;
    this.tag = tag;
    this.ft  = ft;
    this.wmb = wmb;
    this.hmb = hmb;
    ch       = $urandom_range(0, CFG_NUM_CH - 1);
  endfunction

  function string ftype_name();
    return ft == FT_I ? "I" : (ft == FT_P ? "P" : "B");
  endfunction

  function bit finished();
    return aborted || (done == mbs.size() && wb_done);
  endfunction

  // Frame-parameter table entry (the fields the unit reads, and the type and QP)
  function logic [FV_FTB_W-1:0] ftab_entry();
    logic [FV_FTB_W-1:0] e;
    e                                   = '0;
    e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(wmb - 1);
    e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(hmb - 1);
    e[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W] = FV_FTB_LEVEL_W'(level);
    e[FV_FTB_QP_LSB+:FV_FTB_QP_W]       = FV_FTB_QP_W'(qp_row[0]);
    e[FV_FTB_FME_LSB+:FV_FTB_FME_W]     = 1'b1;
    return e;
  endfunction

  static function int seg_rows();
    return (CFG_ROWS_IN_TURN != 0) ? 1 : CFG_GROUP_ROWS;
  endfunction

  function int nseg();
    return (hmb + seg_rows() - 1) / seg_rows();
  endfunction

  // Belt top row BT of list l's belt for MB row mby (doc/belt.rst, belt position, unless set)
  function int belt_top(int l, int mby);
    int rows;
    int top_ofs;
    int seg;
    int ys;
    int a;
    int b;
    rows    = (ft == FT_B) ? CFG_B_BELT_ROWS : CFG_P_BELT_ROWS;
    top_ofs = (ft == FT_B) ? FV_BELT_B_TOP_OFS : FV_BELT_P_TOP_OFS;
    seg     = mby / seg_rows();
    ys      = 16 * seg_rows() * seg;
    if (bt_set.size() > seg && bt_set[seg]) return ys + bt_ofs[seg];
    a = ys + 16 * d16[seg][l] - top_ofs;
    if (a < -top_ofs) a = -top_ofs;
    b = 16 * hmb + top_ofs - rows;
    if (b < -top_ofs) b = -top_ofs;
    return (a < b) ? a : b;
  endfunction

  // One predictor component (quarter-pel, 14-bit range) of the frame's distribution: small,
  // inside the window, large, the extremes of the 14-bit range, zero, or pointing far outside
  // the picture from MBs at its edges.
  function int pick_comp(int mode, int range, int pos_in, int size_in);
    int kind;
    kind = (mode == 5) ? $urandom_range(0, 5) : mode;
    case (kind)
      0: return $urandom_range(0, 64) - 32;
      1: return $urandom_range(0, 8 * range) - 4 * range;
      2: return $urandom_range(0, 6000) - 3000;
      3: return ($urandom_range(0, 1) != 0) ? 8191 : -8192;
      4: return 0;
      default: begin
        if (pos_in == 0 && $urandom_range(0, 1) != 0) return -$urandom_range(256, 2048);
        if (pos_in == size_in - 1 && $urandom_range(0, 1) != 0) return $urandom_range(256, 2048);
        return $urandom_range(0, 16 * range) - 8 * range;
      end
    endcase
  endfunction

  // Coding order, MB headers, predictors and expected records
  function void build(fv_ime_ut_cov cov, ref int slot_next);
    int order_x[$];
    int order_y[$];
    int n;
    int rows_g;
    pos_of = new[wmb * hmb];
    // Coding order
    for (int y0 = 0; y0 < hmb; y0 += CFG_GROUP_ROWS) begin
      rows_g = (hmb - y0 < CFG_GROUP_ROWS) ? hmb - y0 : CFG_GROUP_ROWS;
      if (CFG_ROWS_IN_TURN != 0) begin
        for (int r = 0; r < rows_g; r++) begin
          for (int x = 0; x < wmb; x++) begin
            order_x.push_back(x);
            order_y.push_back(y0 + r);
          end
        end
      end else begin
        for (int t = 0; t < wmb + CFG_GROUP_SKEW * (rows_g - 1); t++) begin
          for (int r = 0; r < rows_g; r++) begin
            if (t - CFG_GROUP_SKEW * r >= 0 && t - CFG_GROUP_SKEW * r < wmb) begin
              order_x.push_back(t - CFG_GROUP_SKEW * r);
              order_y.push_back(y0 + r);
            end
          end
        end
      end
    end
    n = order_x.size();
    for (int p = 0; p < n; p++) pos_of[order_y[p]*wmb+order_x[p]] = p;
    for (int p = 0; p < n; p++) begin
      fv_ime_ut_mb mb;
      int          x;
      int          y;
      int          dep_b;
      mb        = new(this);
      x         = order_x[p];
      y         = order_y[p];
      mb.tag    = tag;
      mb.ch     = ch;
      mb.ft     = ft;
      mb.mbx    = x;
      mb.mby    = y;
      mb.pos    = p;
      mb.grow   = y % CFG_GROUP_ROWS;
      mb.qp     = qp_row[y];
      mb.stg    = (id + y) % 16;
      mb.slot   = slot_next;
      slot_next = (slot_next + 1) % FV_SRC_SLOTS;
      mb.avl    = 0;
      if (x > 0) mb.avl[FV_AVL_A] = 1'b1;
      if (y > 0) mb.avl[FV_AVL_B] = 1'b1;
      if (y > 0 && x < wmb - 1) mb.avl[FV_AVL_C] = 1'b1;
      if (y > 0 && x > 0) mb.avl[FV_AVL_D] = 1'b1;
      mb.depv = (mb.avl[FV_AVL_A] || mb.avl[FV_AVL_B] || mb.avl[FV_AVL_C]) ? 1 : 0;
      mb.dep  = 0;
      if (mb.avl[FV_AVL_A]) mb.dep = pos_of[y*wmb+x-1];
      if (mb.avl[FV_AVL_C]) dep_b = pos_of[(y-1)*wmb+x+1];
      else if (mb.avl[FV_AVL_B]) dep_b = pos_of[(y-1)*wmb+x];
      else dep_b = 0;
      if (dep_b > mb.dep) mb.dep = dep_b;
      mb.flg = 0;
      if (p == 0) mb.flg[FV_MBF_FRM_FIRST] = 1'b1;
      if (p == n - 1) mb.flg[FV_MBF_FRM_LAST] = 1'b1;
      if (p == 0) mb.flg[FV_MBF_RUN_FIRST] = 1'b1;
      if (p == n - 1) mb.flg[FV_MBF_RUN_LAST] = 1'b1;
      if (p == 0 || order_y[p-1] / CFG_GROUP_ROWS != y / CFG_GROUP_ROWS) begin
        mb.flg[FV_MBF_GRP_FIRST] = 1'b1;
      end
      if (p == n - 1 || order_y[p+1] / CFG_GROUP_ROWS != y / CFG_GROUP_ROWS) begin
        mb.flg[FV_MBF_GRP_LAST] = 1'b1;
      end
      if (x == 0) mb.flg[FV_MBF_ROW_FIRST] = 1'b1;
      if (x == wmb - 1) mb.flg[FV_MBF_ROW_LAST] = 1'b1;
      if (x == 0 && y == 0) mb.flg[FV_MBF_SLC_FIRST] = 1'b1;
      if (p == n - 1) mb.flg[FV_MBF_SLC_LAST] = 1'b1;
      if (y == 0) mb.flg[FV_MBF_SLC_ROW0] = 1'b1;
      if (x == 0 && y > 0) mb.flg[FV_MBF_QPD] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          mb.cur6[4*j+i] = imeut_cur6(id, x, y, i, j);
          if (mb.cur6[4*j+i] < 0) fv_ut_report::fail("imeut_cur6 refused an MB");
        end
      end
      mb.luse = (ft == FT_P) ? 1 : ((ft == FT_B) ? 3 : 0);
      for (int l = 0; l < FV_NLIST; l++) begin
        mb.btop[l]  = 0;
        mb.pmv_x[l] = 0;
        mb.pmv_y[l] = 0;
        mb.ctr_x[l] = 0;
        mb.ctr_y[l] = 0;
        for (int k = 0; k < 2; k++) begin
          mb.cvld[2*l+k]  = 0;
          mb.cmv_x[2*l+k] = 0;
          mb.cmv_y[2*l+k] = 0;
          mb.ccost[2*l+k] = 0;
        end
        if (mb.luse[l]) begin
          int srx;
          int sry;
          srx         = (ft == FT_B) ? CFG_B_SR_X : CFG_P_SR_X;
          sry         = (ft == FT_B) ? CFG_B_SR_Y : CFG_P_SR_Y;
          mb.btop[l]  = belt_top(l, y) / 16;
          mb.pmv_x[l] = pick_comp(pmv_mode, 4 * srx, x, wmb);
          mb.pmv_y[l] = pick_comp(pmv_mode, 4 * sry, y, hmb);
          if (imeut_search(
              id,
              l,
              (ft == FT_B) ? 1 : 0,
              x,
              y,
              wmb,
              hmb,
              mb.qp,
              level,
              mb.pmv_x[l],
              mb.pmv_y[l],
              16 * mb.btop[l]
            ) != 0) begin
            fv_ut_report::fail("imeut_search refused an MB");
          end
          mb.ctr_x[l] = 16 * imeut_res(0);
          mb.ctr_y[l] = 16 * imeut_res(1);
          cov.center(mb, l, imeut_res(0), imeut_res(1));
          for (int k = 0; k < 2; k++) begin
            mb.cvld[2*l+k]  = 1;
            mb.cmv_x[2*l+k] = imeut_res(2 + 2 * k);
            mb.cmv_y[2*l+k] = imeut_res(3 + 2 * k);
            mb.ccost[2*l+k] = imeut_res(6 + k);
          end
        end
      end
      mbs.push_back(mb);
    end
  endfunction
endclass
