// fv_sch_ut_geom: the coding-order, belt-position and belt-offset formulas of the specification,
// written independently of the RTL: position q(x, r) (doc/architecture.rst, MB coding order),
// belt top BT / 16 (doc/belt.rst, belt position), d16 (doc/belt.rst, the average rule) and the
// row QP that the testbench's rate-control model answers.
class fv_sch_ut_geom;
  // Skew S: CFG_GROUP_SKEW in wavefront order, the frame width in rows-in-turn order
  static function int skew(int w);
    return (CFG_ROWS_IN_TURN != 0) ? w : CFG_GROUP_SKEW;
  endfunction

  // Rows of group g of a frame of h MB rows
  static function int grp_rows(int h, int g);
    return (h - 4 * g < 4) ? h - 4 * g : 4;
  endfunction

  // Coding-order position of MB (x, y) in a frame of w x h MBs (formula of the specification)
  static function int pos(int x, int y, int w, int h);
    int g;
    int r;
    int rg;
    int s;
    int q;
    int v;
    g  = y / 4;
    r  = y - 4 * g;
    rg = grp_rows(h, g);
    s  = skew(w);
    q  = 0;
    for (int rr = 0; rr < rg; rr++) begin
      v = x + s * (r - rr);
      if (v < 0) v = 0;
      if (v > w) v = w;
      q += v;
      if (rr < r && x + s * (r - rr) <= w - 1) q++;
    end
    return 4 * w * g + q;
  endfunction

  // Belt top BT / 16 of list l (MB rows) for a segment whose top MB row is ys, offset d16
  static function int btop(int ft, int l, int ys, int d16, int h);
    int rows16;
    int seg;
    int top;
    int lo;
    int hi;
    int v;
    if (ft == FV_FTYPE_I || (ft == FV_FTYPE_P && l == 1)) return 0;
    rows16 = ((ft == FV_FTYPE_P) ? CFG_P_BELT_ROWS : CFG_B_BELT_ROWS) / 16;
    seg    = (CFG_ROWS_IN_TURN != 0) ? 1 : 4;
    top    = (rows16 - seg) / 2;
    lo     = -top;
    hi     = h + top - rows16;
    if (hi < lo) hi = lo;
    v = ys + d16 - top;
    if (v < lo) v = lo;
    if (v > hi) v = hi;
    return v;
  endfunction

  // d16 from n counted MBs whose vertical MVs (quarter-pel) sum to s
  static function int d16(longint s, int n);
    longint a;
    int     q;
    int     q2;
    if (n == 0) return 0;
    a = (s < 0) ? -s : s;
    q = 0;
    for (int k = 1; k <= 6; k++) if (a >= longint'(32 * n * (2 * k - 1))) q++;
    q2 = int'((a + 32 * n) / (64 * n));
    if (q2 > 6) q2 = 6;
    if (q2 != q) fv_sch_ut_log::error($sformatf("reference d16 forms disagree: s %0d n %0d", s, n));
    return (s < 0) ? -q : q;
  endfunction

  // MBs of a group excluded from the average at its end (FV_BELT_AVG_EXCL: 32 / 8)
  static function int avg_excl();
    return (CFG_ROWS_IN_TURN != 0) ? 8 : 32;
  endfunction

  // The row QP of the testbench's rate-control model: a fixed function of the request
  static function int row_qp(int ch, int mby, int pos);
    return (ch * 11 + mby * 7 + pos * 3 + 5) % 52;
  endfunction
endclass
