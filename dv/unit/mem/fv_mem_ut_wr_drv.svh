// fv_mem_ut_wr_drv: the client side of one write port. Every core-clock edge it takes the
// handshakes (request, data beat) and the response event, then drives the next cycle: a new
// request after a random gap, and the data beats of accepted requests in request order with
// random gaps (beat 0 never before its request's handshake; exactly LEN + 1 beats, w_last on
// the final one). Each response event completes the oldest request still waiting for one; a
// response before all of that request's beats were taken, or without a request, is an error.
// It records how long its current request has waited (ctx.aw_wait_since) for the
// reserved-credit case. In reset it drops its state and drives every valid low.
class fv_mem_ut_wr_drv;


  virtual fv_mem_ut_wr_if vif;
  virtual fv_mem_ut_sch_if sch_vif;
  fv_mem_ut_ctx ctx;
  fv_mem_ut_gen gen;
  fv_mem_ut_sb sb;
  int unsigned port;
  int unsigned cli;
  fv_mem_ut_req pend;  // presented, not yet accepted
  fv_mem_ut_req w_q[$];  // accepted, beats still to send
  fv_mem_ut_req b_q[$];  // accepted, response outstanding
  bit w_busy;  // a beat is on the port
  int unsigned n_accepted;
  int unsigned n_done;
  int unsigned rst_edges;  // core edges since reset was asserted
  fv_mem_ut_req accepted_log[$];  // kept while log_accepts is set
  bit log_accepts;

  function new(virtual fv_mem_ut_wr_if vif, virtual fv_mem_ut_sch_if sch_vif, fv_mem_ut_ctx ctx,
               fv_mem_ut_gen gen, fv_mem_ut_sb sb, int unsigned port);
    this.vif     = vif;
    this.sch_vif = sch_vif;
    this.ctx     = ctx;
    this.gen     = gen;
    this.sb      = sb;
    this.port    = port;
    this.cli     = UtWrCli[port];
    n_accepted   = 0;
    n_done       = 0;
    rst_edges    = 0;
    pend         = null;
    w_busy       = 1'b0;
    log_accepts  = 1'b0;
  endfunction

  function bit busy();
    return pend != null || b_q.size() != 0;
  endfunction

  function void drive_idle();
    vif.aw_valid <= 1'b0;
    vif.aw_data  <= '0;
    vif.w_valid  <= 1'b0;
    vif.w_data   <= '0;
    vif.w_strb   <= '0;
    vif.w_last   <= 1'b0;
  endfunction

  function void clear();
    pend   = null;
    w_busy = 1'b0;
    w_q.delete();
    b_q.delete();
    ctx.aw_wait_since[port] = 0;
  endfunction

  // Another write port (neither RECW nor STGW/BSW) has waited at least 20 cycles for its
  // request's handshake.
  function bit others_blocked();
    for (int p = 0; p < UtNumWr; p++) begin
      if (UtWrCli[p] == CliRecw || UtWrCli[p] == CliStgw || UtWrCli[p] == CliBsw) continue;
      if (ctx.aw_wait_since[p] != 0 && ctx.core_cycle >= ctx.aw_wait_since[p] + 20) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void take_b();
    fv_mem_ut_req r;
    if (b_q.size() == 0) begin
      ctx.fail($sformatf("%s: write response with no request outstanding", UtCliName[cli]));
      return;
    end
    r = b_q.pop_front();
    if (r.w_sent != r.beats())
      ctx.fail($sformatf(
               "%s: response after %0d of %0d data beats", r.to_string(), r.w_sent, r.beats()));
    r.bresp  = vif.b_resp;
    r.t_done = ctx.core_cycle;
    n_done++;
    sb.write_done(r);
  endfunction

  function void drive_w();
    fv_mem_ut_req                     r;
    bit           [FV_MEM_DATA_W-1:0] d;
    bit           [FV_MEM_STRB_W-1:0] s;
    vif.w_valid <= 1'b0;
    w_busy = 1'b0;
    if (w_q.size() == 0 || $urandom_range(99) < ctx.w_gap_pct) return;
    r = w_q[0];
    for (int unsigned j = 0; j < UtBeatB; j++) begin
      d[8*j+:8] = r.wdata[r.w_sent*UtBeatB+j];
      s[j]      = r.wstrb[r.w_sent*UtBeatB+j];
    end
    vif.w_valid <= 1'b1;
    vif.w_data  <= d;
    vif.w_strb  <= s;
    vif.w_last  <= (r.w_sent == r.len);
    w_busy = 1'b1;
  endfunction

  function void step();
    if ($isunknown(vif.b_valid) || $isunknown(vif.aw_ready) || $isunknown(vif.w_ready))
      ctx.fail($sformatf("%s: X on b_valid, aw_ready or w_ready", UtCliName[cli]));
    if (vif.b_valid === 1'b1) take_b();
    if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1 && pend != null) begin
      pend.t_accept = ctx.core_cycle;
      pend.abort_at_accept = pend.tagv &&
        (sch_vif.sch_abort[pend.tag] || (ctx.is_brk("drop") && ctx.abort[pend.tag]));
      pend.drain_at_accept = (sch_vif.sch_drain === 1'b1);
      pend.others_blocked = others_blocked();
      w_q.push_back(pend);
      b_q.push_back(pend);
      n_accepted++;
      if (log_accepts) accepted_log.push_back(pend);
      pend                    = null;
      ctx.aw_wait_since[port] = 0;
    end
    if (w_busy && vif.w_ready === 1'b1) begin
      w_q[0].w_sent++;
      if (w_q[0].w_sent == w_q[0].beats()) void'(w_q.pop_front());
      w_busy = 1'b0;
    end
    // Next cycle
    if (!w_busy) drive_w();
    if (pend == null) begin
      vif.aw_valid <= 1'b0;
      if ($urandom_range(99) >= ctx.aw_gap_pct) begin
        pend = gen.next(1'b1, port);
        if (pend != null) begin
          pend.t_present          = ctx.core_cycle + 1;
          ctx.aw_wait_since[port] = ctx.core_cycle + 1;
          vif.aw_valid <= 1'b1;
          vif.aw_data  <= pend.pack();
        end
      end
    end
  endfunction

  // One core-clock edge (called by the environment's clock loop, after the cycle count).
  function void tick();
    if (vif.rst_n !== 1'b1) begin
      // From the second edge in reset on (the first may precede an asynchronous reset that
      // started at time zero without an edge)
      if (++rst_edges > 1 && vif.b_valid === 1'b1)
        ctx.fail($sformatf("%s: b_valid high in reset", UtCliName[cli]));
      clear();
      drive_idle();
      return;
    end
    rst_edges = 0;
    step();
  endfunction

endclass
