// fv_nal_ut_chan: one channel as the scheduler and the CAVLC coder present it to the packer.
// Its frames in coding order; slots assigned cyclically in dispatch order, a group (four MB
// rows, or the frame's remaining rows) dispatched only when as many slots are free
// (doc/formats.rst, row staging slots); each row's slot image (header, I_PCM point table,
// body, zero fill to the beat end, stale bytes beyond) written before its record is queued;
// the records of a group queued in random order with random delays (rows of a group finish
// in any order). Keeps the slot ownership that the scoreboard checks releases against. Before
// the frames listed in en_frs it waits (the environment then disables and enables the channel).
// skip_pct: the chance that a cycle dispatches nothing; rec_delay: the records' largest delay.
typedef class fv_nal_ut_drv;

class fv_nal_ut_chan;
  int               ch;
  int               wmb;
  int               hmb;
  bit               cls;
  int               stg_cnt;
  longint unsigned  stgb;
  int               stgsz;
  longint unsigned  ring_base;
  int               ring_size;
  fv_nal_ut_frame   frames                                                               [ $];
  int               fi_disp;  // frame being dispatched
  int               next_row;  // its next row to dispatch
  bit               entry_wait;  // table entry written, valid bit rises at the next edge
  int               fi_rep;  // frame whose reports come next
  int               si_rep;  // its next report
  fv_nal_ut_row     slot_row                                                             [16];
  int               stg_wr;
  int               stg_rd;
  int               held;
  int               wp;  // ring offset after the last published slice
  int               stalls;
  int               slices;
  int               rows_freed;
  int               en_frs                                                               [ $];
  int               skip_pct;
  int               rec_delay;
  virtual fv_nal_if vif;
  fv_nal_ut_mem     mem;
  fv_nal_ut_drv     drv;

  function new(int ch, virtual fv_nal_if vif, fv_nal_ut_mem mem, fv_nal_ut_drv drv);
    this.ch    = ch;
    this.vif   = vif;
    this.mem   = mem;
    this.drv   = drv;
    fi_disp    = 0;
    next_row   = 0;
    entry_wait = 1'b0;
    fi_rep     = 0;
    si_rep     = 0;
    stg_wr     = 0;
    stg_rd     = 0;
    held       = 0;
    wp         = 0;
    skip_pct   = 70;
    rec_delay  = 120;
  endfunction

  function bit done();
    return fi_rep >= frames.size();
  endfunction

  function fv_nal_ut_slice next_report();
    if (done()) return null;
    return frames[fi_rep].slices[si_rep];
  endfunction

  function void advance_report();
    si_rep++;
    if (si_rep >= frames[fi_rep].slices.size()) begin
      si_rep = 0;
      fi_rep++;
    end
  endfunction

  function void wr32(longint unsigned a, int unsigned v);
    for (int i = 0; i < 4; i++) mem.wr8(a + longint'(i), byte'(v >> (8 * i)));
  endfunction

  // The coder's staging writes of one row (doc/formats.rst, slot layout).
  function void stage(fv_nal_ut_row r, int seq);
    longint unsigned b;
    int              bo;
    int              nb;
    int              zend;
    int              o;
    b  = stgb + longint'(r.slot) * longint'(stgsz);
    bo = r.body_ofs();
    nb = r.body.size();
    for (int i = 0; i < stgsz; i++) mem.wr8(b + longint'(i), byte'($urandom_range(0, 255)));
    wr32(b + 0, r.nbits);
    wr32(b + 4, r.lead | (r.trail << 16));
    wr32(b + 8, wmb | (r.mby << 16) | (r.tag << 24));
    wr32(b + 12, r.qpdp);
    wr32(b + 16,
         r.qp | (r.qp << 8) | (int'(r.carr) << 16) | (int'(r.flg[FV_RWF_SLC_ROW0]) << 17) |
         (int'(r.flg[FV_RWF_SLC_LAST]) << 18));
    wr32(b + 20, seq % 65536);
    wr32(b + 24, r.pcm.size());
    wr32(b + 28, 0);
    foreach (r.pcm[i]) wr32(b + longint'(32 + 4 * i), r.pcm[i]);
    foreach (r.body[i]) begin
      o = bo + i;
      mem.wr8(b + longint'(o), r.body[i]);
    end
    zend = ((bo + nb + UT_BEAT_B - 1) / UT_BEAT_B) * UT_BEAT_B;
    for (int i = bo + nb; i < zend; i++) mem.wr8(b + longint'(i), 8'h00);
  endfunction

  // One falling edge of the dispatch side.
  function void step(longint unsigned now, ref bit tag_busy[FV_TAG_N],
                     ref fv_nal_ut_frame tag_frame[FV_TAG_N]);
    fv_nal_ut_frame f;
    fv_nal_ut_row   grp[$];
    int             n;
    int             t;
    if (fi_disp >= frames.size()) return;
    f = frames[fi_disp];
    if (en_frs.size() > 0 && fi_disp == en_frs[0] && f.tag == -1) return;
    if (f.tag == -1) begin
      t = -1;
      for (int i = 0; i < FV_TAG_N; i++) if (!tag_busy[i] && t < 0) t = i;
      if (t < 0) return;
      tag_busy[t]  = 1'b1;
      tag_frame[t] = f;
      f.tag        = t;
      foreach (f.rows[i]) f.rows[i].tag = t;
      vif.sch_ftab[t*FV_FTB_W+:FV_FTB_W] = f.entry();
      for (int i = 0; i < 16 * (f.nsl + 1); i++) mem.wr8(f.stab + longint'(i), 8'hee);
      entry_wait = 1'b1;
      return;
    end
    if (entry_wait) begin
      vif.sch_ftab_vld[f.tag] = 1'b1;
      entry_wait              = 1'b0;
      return;
    end
    if (next_row >= hmb) begin
      fi_disp++;
      next_row = 0;
      return;
    end
    n = (hmb - next_row < 4) ? hmb - next_row : 4;
    if (stg_cnt - held < n || $urandom_range(0, 99) < skip_pct) return;
    for (int i = 0; i < n; i++) begin
      fv_nal_ut_row r;
      r      = f.rows[next_row+i];
      r.slot = stg_wr;
      stg_wr = (stg_wr + 1) % stg_cnt;
      held++;
      slot_row[r.slot] = r;
      r.hold           = (r.mby == f.abort_row);
      stage(r, next_row + i);
      grp.push_back(r);
    end
    grp.shuffle();
    foreach (grp[i]) drv.push(grp[i], now + longint'($urandom_range(1, rec_delay)));
    next_row += n;
  endfunction
endclass
