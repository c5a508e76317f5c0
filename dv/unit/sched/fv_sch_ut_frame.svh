// fv_sch_ut_frame: the expected dispatch of one started frame, built from its descriptor, the
// channel's registers and the specification alone: every MB header in coding order (position,
// neighbors and DEP, availability, flags, row QP of the rate-control model, staging slot, belt
// tops from d16), the group-start events, the row QP requests, and the motion reports the
// testbench's nbr model sends (random vertical MVs with a per-group bias, so that d16 takes
// every value from -6 to +6). Cursors record how far each stream has got.
class fv_sch_ut_frame;
  fv_sch_ut_desc d;
  int ch;
  int cls;
  int slh;  // effective slice height code
  int w;
  int h;
  int ft;
  int n;  // MBs
  int ngrp;
  int stg_base;  // slot of row 0: the channel's slot counter at the first event
  int stg_cnt;
  int fnum;
  fv_sch_ut_mb_t mb[];
  fv_sch_ut_ev_t ev[];
  fv_sch_ut_rq_t rq[];
  int mot_inter[];  // per position
  int mot_pf[];
  int mot_mvy0[];
  int mot_mvy1[];
  int d16_0[];  // per group
  int d16_1[];
  // Cursors and observations
  int next_k[3];
  int next_ev;
  int next_rq;
  int runs_started;
  int runs_done;  // runs whose three done reports were sent
  int run_tag[$];
  bit ended;  // the last run of the frame has ended on every stream
  bit abort_req;  // the test aborted it (abort, bus error or overflow)
  int first_src_tick;
  bit first_src_seen;
  longint last_done_cycle;
  int last_done_tick;
  int slices;
  int fills;  // reference tile fill reports sent for its runs
  int ring_start;
  int ring_end;
  int bytes;  // sum of the published slices' lengths (doc/formats.rst, BYTE_COUNT)
  int ev_runf[];  // RUNF of each group-start event as taken (-1: not yet)
  int rq_tag[];  // TAG of each row's QP request as taken (-1: not yet)

  function new(fv_sch_ut_desc d, int cls, int slh, int stg_base, int stg_cnt, int fnum);
    this.d        = d;
    this.ch       = d.ch;
    this.cls      = cls;
    this.slh      = slh;
    this.w        = d.wmb();
    this.h        = d.hmb();
    this.ft       = d.ftype;
    this.stg_base = stg_base;
    this.stg_cnt  = stg_cnt;
    this.fnum     = fnum;
    n             = w * h;
    ngrp          = (h + 3) / 4;
    make_motion();
    make_d16();
    make_order();
    make_events();
    make_requests();
  endfunction

  function bit slc_row0(int y);
    if (slh == FV_SLH_ROW) return 1'b1;
    if (slh == FV_SLH_GROUP) return (y % 4) == 0;
    return y == 0;
  endfunction

  local function void make_motion();
    int bias;
    int pf;
    mot_inter = new[n];
    mot_pf    = new[n];
    mot_mvy0  = new[n];
    mot_mvy1  = new[n];
    bias      = 0;
    for (int p = 0; p < n; p++) begin
      if (p % (4 * w) == 0) bias = int'($urandom_range(0, 1600)) - 800;
      mot_inter[p] = (ft != FV_FTYPE_I) && ($urandom_range(0, 99) < 85);
      if (ft == FV_FTYPE_P) pf = 1;
      else if (ft == FV_FTYPE_B) pf = $urandom_range(1, 3);
      else pf = 0;
      if (!mot_inter[p]) pf = 0;
      mot_pf[p]   = pf;
      mot_mvy0[p] = bias + int'($urandom_range(0, 128)) - 64;
      mot_mvy1[p] = -(bias / 2) + int'($urandom_range(0, 128)) - 64;
    end
  endfunction

  local function void make_d16();
    longint s0;
    longint s1;
    int     n0;
    int     n1;
    int     nmb;
    int     p0;
    d16_0    = new[ngrp];
    d16_1    = new[ngrp];
    d16_0[0] = 0;
    d16_1[0] = 0;
    for (int g = 1; g < ngrp; g++) begin
      s0  = 0;
      s1  = 0;
      n0  = 0;
      n1  = 0;
      nmb = w * fv_sch_ut_geom::grp_rows(h, g - 1);
      p0  = 4 * w * (g - 1);
      for (int i = 0; i < nmb - fv_sch_ut_geom::avg_excl(); i++) begin
        if (mot_inter[p0+i] && mot_pf[p0+i][0]) begin
          s0 += mot_mvy0[p0+i];
          n0++;
        end
        if (mot_inter[p0+i] && mot_pf[p0+i][1]) begin
          s1 += mot_mvy1[p0+i];
          n1++;
        end
      end
      d16_0[g] = fv_sch_ut_geom::d16(s0, n0);
      d16_1[g] = fv_sch_ut_geom::d16(s1, n1);
      if ($test$plusargs("fv_trace")) begin
        $display(
          "frame ch %0d %0dx%0d ft %0d group %0d: L0 s %0d n %0d d16 %0d, L1 s %0d n %0d d16 %0d",
          d.ch, w, h, ft, g, s0, n0, d16_0[g], s1, n1, d16_1[g]);
      end
    end
  endfunction

  local function void make_order();
    int s;
    int k;
    int rg;
    int x;
    int y;
    int a;
    int b;
    int c;
    int dd;
    int f;
    int ys;
    mb = new[n];
    s  = fv_sch_ut_geom::skew(w);
    k  = 0;
    for (int g = 0; g < ngrp; g++) begin
      rg = fv_sch_ut_geom::grp_rows(h, g);
      for (int t = 0; t <= w - 1 + s * (rg - 1); t++) begin
        for (int r = 0; r < rg; r++) begin
          x = t - s * r;
          if (x < 0 || x > w - 1) continue;
          y          = 4 * g + r;
          mb[k].x    = x;
          mb[k].y    = y;
          mb[k].grow = r;
          mb[k].pos  = fv_sch_ut_geom::pos(x, y, w, h);
          if (mb[k].pos != k) begin
            fv_sch_ut_log::error(
              $sformatf("reference order: MB (%0d,%0d) at %0d, formula %0d", x, y, k, mb[k].pos));
          end
          a          = x > 0;
          b          = y > 0 && !slc_row0(y);
          c          = b && x < w - 1;
          dd         = b && x > 0;
          mb[k].avl  = a | (b << 1) | (c << 2) | (dd << 3);
          mb[k].depv = a | b;
          if (a) mb[k].dep = fv_sch_ut_geom::pos(x - 1, y, w, h);
          else if (c) mb[k].dep = fv_sch_ut_geom::pos(x + 1, y - 1, w, h);
          else if (b) mb[k].dep = fv_sch_ut_geom::pos(x, y - 1, w, h);
          else mb[k].dep = 0;
          f = 0;
          if (k == 0) f |= 1 << FV_MBF_FRM_FIRST;
          if (k == n - 1) f |= 1 << FV_MBF_FRM_LAST;
          if (x == 0 && r == 0) f |= 1 << FV_MBF_GRP_FIRST;
          if (x == w - 1 && r == rg - 1) f |= 1 << FV_MBF_GRP_LAST;
          if (x == 0) f |= 1 << FV_MBF_ROW_FIRST;
          if (x == w - 1) f |= 1 << FV_MBF_ROW_LAST;
          if (x == 0 && slc_row0(y)) f |= 1 << FV_MBF_SLC_FIRST;
          if (slh == FV_SLH_ROW && x == w - 1) f |= 1 << FV_MBF_SLC_LAST;
          if (slh == FV_SLH_GROUP && x == w - 1 && r == rg - 1) f |= 1 << FV_MBF_SLC_LAST;
          if (slh == FV_SLH_FRAME && k == n - 1) f |= 1 << FV_MBF_SLC_LAST;
          if (slc_row0(y)) f |= 1 << FV_MBF_SLC_ROW0;
          if (x == 0 && !slc_row0(y)) f |= 1 << FV_MBF_QPD;
          mb[k].flg   = f;
          mb[k].qp    = fv_sch_ut_geom::row_qp(ch, y, fv_sch_ut_geom::pos(0, y, w, h));
          ys          = (CFG_ROWS_IN_TURN != 0) ? y : 4 * g;
          mb[k].btop0 = fv_sch_ut_geom::btop(ft, 0, ys, d16_0[g], h);
          mb[k].btop1 = fv_sch_ut_geom::btop(ft, 1, ys, d16_1[g], h);
          k++;
        end
      end
    end
    if (k != n) fv_sch_ut_log::error($sformatf("reference order: %0d MBs, expected %0d", k, n));
  endfunction

  local function void make_events();
    int rg;
    int ne;
    int j;
    ne      = (CFG_ROWS_IN_TURN != 0) ? h : ngrp;
    ev      = new[ne];
    ev_runf = new[ne];
    foreach (ev_runf[i]) ev_runf[i] = -1;
    j = 0;
    for (int g = 0; g < ngrp; g++) begin
      rg = fv_sch_ut_geom::grp_rows(h, g);
      for (int r = 0; r < ((CFG_ROWS_IN_TURN != 0) ? rg : 1); r++) begin
        ev[j].gy0   = 4 * g;
        ev[j].rows  = rg;
        ev[j].rit   = CFG_ROWS_IN_TURN != 0;
        ev[j].rrow  = r;
        ev[j].btop0 = fv_sch_ut_geom::btop(ft, 0, 4 * g + r, d16_0[g], h);
        ev[j].btop1 = fv_sch_ut_geom::btop(ft, 1, 4 * g + r, d16_1[g], h);
        j++;
      end
    end
  endfunction

  local function void make_requests();
    rq     = new[h];
    rq_tag = new[h];
    foreach (rq_tag[i]) rq_tag[i] = -1;
    for (int y = 0; y < h; y++) begin
      rq[y].pos  = fv_sch_ut_geom::pos(0, y, w, h);
      rq[y].mby  = y;
      rq[y].frm0 = y == 0;
      rq[y].slc0 = slc_row0(y);
    end
  endfunction

  // Index of the first event of group g
  function int ev_of_group(int g);
    return (CFG_ROWS_IN_TURN != 0) ? 4 * g : g;
  endfunction

  function string str();
    return $sformatf("%s %0dx%0d MBs ft %0d", d.str(), w, h, ft);
  endfunction
endclass
