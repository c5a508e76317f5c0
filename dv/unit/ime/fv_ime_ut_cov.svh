// fv_ime_ut_cov: search-center check and clamp coverage of the coarse-search testbench. Computes
// each list's center from the predictor with an implementation of doc/algorithms-me.rst (search
// center: rounding to the grid, level, frame and belt clamps, in that order) written from that
// text, compares it with the reference model's center, and counts for every clamp, component,
// side and frame kind the MBs where that clamp moved the center, and the MBs whose vertical
// center the level clamp decides (it differs from the center without that clamp). The test
// requires every clamp bin, and at multi-camera the level-decided centers on both sides.
class fv_ime_ut_cov;
  // hits[kind][clamp][component][side]: kind 0 P, 1 B; clamp 0 level, 1 frame, 2 belt;
  // component 0 x, 1 y; side 0 low, 1 high
  int hits    [2][3] [2][2];
  int centers;
  // vis[kind][side]: MBs whose vertical center differs from the one without the level clamp
  int vis     [2][2];

  static function int grid_lo(int a);
    return (a + 3) >>> 2;
  endfunction

  static function int grid_hi(int a);
    return a >>> 2;
  endfunction

  static function int vmax(int level_idc);
    if (level_idc <= 10) return 64;
    if (level_idc <= 20) return 128;
    if (level_idc <= 30) return 256;
    return 512;
  endfunction

  local function int clip(int kind, int clamp, int comp, int lo, int hi, int v);
    if (v < lo) begin
      hits[kind][clamp][comp][0]++;
      return lo;
    end
    if (v > hi) begin
      hits[kind][clamp][comp][1]++;
      return hi;
    end
    return v;
  endfunction

  function void center(fv_ime_ut_mb mb, int l, int model_gx, int model_gy);
    int kind;
    int srx;
    int sry;
    int clamp_x;
    int cy_min;
    int cy_max;
    int x0;
    int y0;
    int rel;
    int gx;
    int gy;
    kind = mb.bframe() ? 1 : 0;
    srx = mb.bframe() ? CFG_B_SR_X : CFG_P_SR_X;
    sry = mb.bframe() ? CFG_B_SR_Y : CFG_P_SR_Y;
    clamp_x = mb.bframe() ? FV_BELT_B_CLAMP_X : FV_BELT_P_CLAMP_X;
    cy_min = mb.bframe() ? FV_BELT_B_CY_MIN : FV_BELT_P_CY_MIN;
    cy_max = mb.bframe() ? FV_BELT_B_CY_MAX : FV_BELT_P_CY_MAX;
    x0 = 16 * mb.mbx;
    y0 = 16 * mb.mby;
    rel = y0 - 16 * mb.btop[l];
    gx = (mb.pmv_x[l] + 8) >>> 4;
    gy = (mb.pmv_y[l] + 8) >>> 4;
    gx = clip(kind, 0, 0, grid_lo(-2048 + srx + 4), grid_hi(2047 - srx - 4), gx);
    gy = clip(
      kind,
      0,
      1,
      grid_lo(
        -vmax(mb.frame.level) + sry + 3
      ),
      grid_hi(
        vmax(mb.frame.level) - 1 - sry - 3
      ),
      gy
    );
    gx = clip(kind, 1, 0, grid_lo(-x0 - 16), grid_hi(16 * mb.frame.wmb - x0), gx);
    gy = clip(kind, 1, 1, grid_lo(-y0 - 16), grid_hi(16 * mb.frame.hmb - y0), gy);
    gx = clip(kind, 2, 0, -(clamp_x >>> 2), clamp_x >>> 2, gx);
    gy = clip(kind, 2, 1, (cy_min - rel) >>> 2, (cy_max - rel) >>> 2, gy);
    centers++;
    begin
      int fy;
      fy = (mb.pmv_y[l] + 8) >>> 4;
      if (fy < grid_lo(-y0 - 16)) fy = grid_lo(-y0 - 16);
      if (fy > grid_hi(16 * mb.frame.hmb - y0)) fy = grid_hi(16 * mb.frame.hmb - y0);
      if (fy < (cy_min - rel) >>> 2) fy = (cy_min - rel) >>> 2;
      if (fy > (cy_max - rel) >>> 2) fy = (cy_max - rel) >>> 2;
      if (fy != gy) vis[kind][(fy > gy) ? 1 : 0]++;
    end
    if (gx != model_gx || gy != model_gy) begin
      fv_ut_report::error($sformatf(
                          "L%0d center (%0d, %0d) of the specification, model (%0d, %0d) (%s)",
                          l,
                          gx,
                          gy,
                          model_gx,
                          model_gy,
                          mb.describe()
                          ));
    end
  endfunction

  // Bins never hit, as text ("" when every bin is hit); frame kinds that did not run are skipped
  function string missing(bit p_ran, bit b_ran);
    string s;
    string cn[3];
    cn = '{"level", "frame", "belt"};
    s  = "";
    for (int k = 0; k < 2; k++) begin
      if ((k == 0 && !p_ran) || (k == 1 && !b_ran)) continue;
      for (int c = 0; c < 3; c++) begin
        for (int m = 0; m < 2; m++) begin
          for (int sd = 0; sd < 2; sd++) begin
            if (hits[k][c][m][sd] == 0) begin
              s = {
                s,
                $sformatf(
                  " %s-%s-%s-%s",
                  (k != 0) ? "B" : "P",
                  cn[c],
                  (m != 0) ? "y" : "x",
                  (sd != 0) ? "high" : "low"
                )
              };
            end
          end
        end
      end
    end
    return s;
  endfunction

  function string summary();
    string s;
    s = $sformatf("level-decided y P %0d/%0d B %0d/%0d; ", vis[0][0], vis[0][1], vis[1][0],
                  vis[1][1]);
    for (int k = 0; k < 2; k++) begin
      s = {
        s,
        $sformatf(
          "%s level %0d/%0d/%0d/%0d frame %0d/%0d/%0d/%0d belt %0d/%0d/%0d/%0d; ",
          (k != 0) ? "B" : "P",
          hits[k][0][0][0],
          hits[k][0][0][1],
          hits[k][0][1][0],
          hits[k][0][1][1],
          hits[k][1][0][0],
          hits[k][1][0][1],
          hits[k][1][1][0],
          hits[k][1][1][1],
          hits[k][2][0][0],
          hits[k][2][0][1],
          hits[k][2][1][0],
          hits[k][2][1][1]
        )
      };
    end
    return s;
  endfunction
endclass
