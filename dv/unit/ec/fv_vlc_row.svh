// fv_vlc_row: one MB row of the CAVLC coder's test: its slot (doc/formats.rst, row staging
// slots), its MBs in coding order, and the expected row: body bits (the model's bits of the
// coded MBs with ue(mb_skip_run) between coded MBs in P and B slices), LEAD and TRAIL skip
// counts, the carrier's insertion point, the I_PCM points and the row flags.
class fv_vlc_row;
  int              tag;
  int              ch;
  int              mby;
  int              stg;
  int              w;
  int              ft;
  int              qp;
  longint          base;
  longint          size;
  longint          bofs;
  fv_vlc_mbx       mbs    [$];
  bit              body   [$];
  int              lead;
  int              trail;
  bit              carr;
  int              qpdp;
  int              pcm_pos[$];
  bit        [4:0] flg;

  function new(fv_vlc_mbx m, longint stgb, int stgsz);
    tag  = m.t.tag;
    ch   = m.t.tag;
    mby  = m.t.mby;
    stg  = m.t.stg;
    w    = m.w;
    ft   = m.t.ft;
    qp   = m.t.qp;
    size = longint'(stgsz);
    base = stgb + longint'(stg) * size;
    bofs = 64'd32 + 64'd16 * ((longint'(w) + 64'd3) / 64'd4);
  endfunction

  local function void put_ue(int v);
    int n = 0;
    while (((v + 1) >> (n + 1)) != 0) n++;
    for (int i = 0; i < n; i++) body.push_back(1'b0);
    for (int i = n; i >= 0; i--) body.push_back(1'(((v + 1) >> i) & 1));
  endfunction

  // The row's last MB has been handed over: expected values
  function void finish();
    int          skip = 0;
    bit          any = 0;
    int          start;
    fv_tq_mb_txn last = mbs[$].t;
    foreach (mbs[i]) begin
      if (!mbs[i].coded) begin
        skip++;
        continue;
      end
      if (!any) lead = skip;
      else if (ft != int'(FV_FTYPE_I)) put_ue(skip);
      start = body.size();
      if (mbs[i].carrier) begin
        carr = 1;
        qpdp = start + mbs[i].qpd_pos;
      end
      if (mbs[i].pcm_pos >= 0) pcm_pos.push_back(start + mbs[i].pcm_pos);
      foreach (mbs[i].bits[k]) body.push_back(mbs[i].bits[k]);
      any  = 1;
      skip = 0;
    end
    trail = any ? skip : 0;
    if (!any) lead = w;
    flg                  = '0;
    flg[FV_RWF_SLC_ROW0] = last.flg[FV_MBF_SLC_ROW0];
    flg[FV_RWF_SLC_LAST] = last.flg[FV_MBF_SLC_LAST];
    flg[FV_RWF_FRM_LAST] = last.flg[FV_MBF_FRM_LAST];
    flg[FV_RWF_RUN_LAST] = last.flg[FV_MBF_RUN_LAST];
  endfunction
endclass
