// fv_ime_ut_gen: frame generator of the coarse-search testbench. Makes a frame of a given tag,
// type and size with random level_idc (the configuration's legal values, doc/algorithms-me.rst,
// search center), row QPs over 0 .. 51 (or only the extremes), belt offsets d16 in -6 .. 6 per
// segment and list, a texture (flat pictures make every candidate's SAD equal, so the MV cost
// and the tie-breaks decide; noise; smooth), a global motion and a predictor distribution, builds
// its pictures in the DPI glue and its MBs with their expected records. With level_case the
// belt tops of two segments are set off the belt position rule so that the level clamp decides
// the vertical center of MBs with extreme predictors.
class fv_ime_ut_gen;
  fv_ime_ut_cov cov;
  int slot_next;
  int frames;
  int tex_count[3];
  bit level_case;  // next frames: belt tops across the level bound, extreme predictors

  function new(fv_ime_ut_cov cov);
    this.cov = cov;
  endfunction

  static function int pick_level();
    int mc[5];
    int sn[6];
    mc = '{21, 30, 31, 40, 51};
    sn = '{11, 20, 21, 30, 31, 40};
    if (UT_SENSOR != 0) return sn[$urandom_range(0, 5)];
    return mc[$urandom_range(0, 4)];
  endfunction

  // texture < 0 or pmv_mode < 0: random choice
  function fv_ime_ut_frame make(int tag, int ft, int wmb, int hmb, int texture, int pmv_mode);
    fv_ime_ut_frame f;
    int             qp_kind;
    int             flat_v;
    int             dx;
    int             dy;
    f = new(frames, tag, ft, wmb, hmb);
    frames++;
    f.level = pick_level();
    if (level_case) begin
      // Belt tops that place the belt interval across the level bound (VMAX 256): the top
      // segment's BT lies below its rows (high bound), the fourth segment's far above (low
      // bound), so that extreme predictors end on the level clamp (multi-camera only)
      f.level  = ($urandom_range(0, 1) != 0) ? 21 : 30;
      f.bt_set = new[f.nseg()];
      f.bt_ofs = new[f.nseg()];
      if (f.nseg() >= 4) begin
        f.bt_set[0] = 1'b1;
        f.bt_ofs[0] = (ft == FT_B) ? 176 : 96;
        f.bt_set[3] = 1'b1;
        f.bt_ofs[3] = (ft == FT_B) ? -272 : -288;
      end
    end
    f.texture = (texture >= 0) ? texture :
      $urandom_range(0, 9) < 2 ? TEX_FLAT : ($urandom_range(0, 1) != 0 ? TEX_NOISE : TEX_SMOOTH);
    tex_count[f.texture]++;
    if (level_case) pmv_mode = 3;
    f.pmv_mode = (pmv_mode >= 0) ?
      pmv_mode : ($urandom_range(0, 2) == 0 ? $urandom_range(0, 4) : 5);
    qp_kind = $urandom_range(0, 3);
    f.qp_row = new[hmb];
    for (int y = 0; y < hmb; y++) begin
      case (qp_kind)
        0:       f.qp_row[y] = ($urandom_range(0, 1) != 0) ? 51 : 0;
        1:       f.qp_row[y] = $urandom_range(0, 12);
        2:       f.qp_row[y] = $urandom_range(40, 51);
        default: f.qp_row[y] = $urandom_range(0, 51);
      endcase
    end
    f.d16 = new[f.nseg()];
    for (int s = 0; s < f.nseg(); s++) begin
      for (int l = 0; l < FV_NLIST; l++) begin
        case ($urandom_range(
          0, 3
        ))
          0:       f.d16[s][l] = 0;
          1:       f.d16[s][l] = ($urandom_range(0, 1) != 0) ? FV_BELT_D16_MAX : -FV_BELT_D16_MAX;
          default: f.d16[s][l] = $urandom_range(0, 2 * FV_BELT_D16_MAX) - FV_BELT_D16_MAX;
        endcase
      end
    end
    // Pictures: list 0 and list 1 references, current picture from list 0
    flat_v = $urandom_range(0, 255);
    for (int l = 0; l < FV_NLIST; l++) begin
      if (imeut_ref(f.id, l, 16 * wmb, 16 * hmb, f.texture, flat_v, $urandom) != 0) begin
        fv_ut_report::fail("imeut_ref refused a picture");
      end
    end
    dx = $urandom_range(0, 2 * CFG_P_SR_X) - CFG_P_SR_X;
    dy = $urandom_range(0, 2 * CFG_P_SR_Y) - CFG_P_SR_Y;
    if (imeut_cur(
        f.id,
        dx,
        dy,
        $urandom_range(
          0, 6
        ),
        (f.texture == TEX_FLAT) ? $urandom_range(
          0, 255
        ) : -1,
        $urandom
      ) != 0) begin
      fv_ut_report::fail("imeut_cur refused a picture");
    end
    f.build(cov, slot_next);
    return f;
  endfunction
endclass
