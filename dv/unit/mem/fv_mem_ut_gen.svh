// fv_mem_ut_gen: request generator of the memory-port unit test. For a port it draws the
// frame (tag and its channel, or an untagged descriptor request on the desc port), a page of
// the request's window that the page locks allow, a burst length in the phase's range (short,
// medium and maximum bursts alike) and a beat-aligned start that keeps the burst inside its
// 4 KB page: a quarter of the bursts end exactly at the page boundary and some start at it.
// In a phase with error pages, a share of the error tags' (and the error channel's untagged)
// requests go to them; with every window erroring, optionally only one port's requests. Write payloads are random, with random strobes on a fifth of the
// bursts. Returns null when the quota is spent or no page is free this cycle.
class fv_mem_ut_gen;


  localparam int unsigned SlotsPerPage = 4096 / UtBeatB;

  fv_mem_ut_ctx ctx;
  fv_mem_ut_ref ref_img;
  int unsigned  n_gen;
  int unsigned  n_at_4k_end;

  function new(fv_mem_ut_ctx ctx, fv_mem_ut_ref ref_img);
    this.ctx     = ctx;
    this.ref_img = ref_img;
    n_gen        = 0;
    n_at_4k_end  = 0;
  endfunction

  function int unsigned draw_beats();
    int unsigned lo = ctx.len_min;
    int unsigned hi = ctx.len_max;
    int unsigned k = $urandom_range(99);
    if (hi <= lo) return lo;
    if (k < 35) return $urandom_range((lo + 3 < hi) ? lo + 3 : hi, lo);
    if (k < 60) return hi;
    return $urandom_range(hi, lo);
  endfunction

  function fv_mem_ut_req next(bit is_write, int unsigned port);
    fv_mem_ut_req    r;
    int unsigned     win;
    int unsigned     page;
    int unsigned     slot;
    int unsigned     beats;
    int unsigned     k;
    bit              untagged;
    bit              err_win;
    bit              found;
    longint unsigned key;
    // Quota
    if (is_write) begin
      if (!(ctx.wr_quota[port] > 0 || ctx.gen_allowed(ctx.wr_unlimited[port]))) return null;
      if (ctx.wr_tags[port].size() == 0) return null;
    end else begin
      if (!(ctx.rd_quota[port] > 0 || ctx.gen_allowed(ctx.rd_unlimited[port]))) return null;
      if (ctx.rd_tags[port].size() == 0) return null;
    end
    r          = new();
    r.is_write = is_write;
    r.port     = port;
    r.cli      = is_write ? UtWrCli[port] : UtRdCli[port];
    untagged   = (r.cli == CliDesc) && ($urandom_range(99) < ctx.untagged_pct);
    if (untagged) begin
      r.ch    = ctx.untagged_ch[$urandom_range(ctx.untagged_ch.size() - 1)];
      r.tagv  = 1'b0;
      r.tag   = $urandom_range(FV_TAG_N - 1);  // ignored by mem: TAGV = 0
      win     = FV_TAG_N + r.ch;
      err_win = (int'(r.ch) == ctx.err_untagged_ch) || ctx.err_all;
    end else begin
      k = is_write ? ctx.wr_tags[port][$urandom_range(ctx.wr_tags[port].size() - 1)] :
        ctx.rd_tags[port][$urandom_range(ctx.rd_tags[port].size() - 1)];
      r.tag = k;
      r.tagv = 1'b1;
      r.ch = ctx.frame_ch[k];
      win = k;
      err_win = (int'(k) == ctx.err_tag) || (int'(k) == ctx.err_tag2) || ctx.err_all;
    end
    // With err_all restricted to one port, only that port's requests meet error pages.
    if (ctx.err_all && ctx.err_port >= 0 &&
        !(int'(port) == ctx.err_port && is_write == ctx.err_port_wr))
      err_win = 1'b0;
    // Page
    found = 1'b0;
    for (int tries = 0; tries < 6 && !found; tries++) begin
      if (err_win && $urandom_range(99) < ctx.err_page_pct)
        page = $urandom_range(ctx.PagesPerWin - 1, ctx.ErrPage0);
      else page = $urandom_range(ctx.ErrPage0 - 1);
      key   = ctx.page_addr(win, page) / 4096;
      found = is_write ? ref_img.can_write(key) : ref_img.can_read(key);
    end
    if (!found) return null;
    // Burst
    beats = draw_beats();
    k     = $urandom_range(99);
    if (k < 25) slot = SlotsPerPage - beats;
    else if (k < 35) slot = 0;
    else slot = $urandom_range(SlotsPerPage - beats);
    if (slot + beats == SlotsPerPage) n_at_4k_end++;
    r.addr     = ctx.page_addr(win, page) + longint'(slot) * UtBeatB;
    r.len      = beats - 1;
    r.page_key = key;
    if (is_write) begin
      bit rnd_strb = ($urandom_range(4) == 0);
      for (int unsigned i = 0; i < beats * UtBeatB; i++) begin
        r.wdata.push_back(8'($urandom));
        r.wstrb.push_back(rnd_strb ? 1'($urandom) : 1'b1);
      end
      if (ctx.wr_quota[port] > 0) ctx.wr_quota[port]--;
    end else if (ctx.rd_quota[port] > 0) ctx.rd_quota[port]--;
    ref_img.lock(key, is_write);
    n_gen++;
    return r;
  endfunction

endclass
