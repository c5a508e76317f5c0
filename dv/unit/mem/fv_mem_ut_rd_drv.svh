// fv_mem_ut_rd_drv: the client side of one read port. Every core-clock edge it takes the
// handshakes (request, data beat), then drives the next cycle: a new request after a random gap
// (valid and data held until ready, valid independent of ready), and a random r_ready (held low
// for the stall window of the phase). Beats are collected into the oldest accepted request;
// after the beat with r_last the request goes to the scoreboard. It checks the beat count
// against LEN + 1, r_last on the final beat only, no beat without an accepted request, and no
// X on r_valid or ar_ready. It stamps the edge at which a request's first beat is first offered
// (for the local-completion latency of doc/mem.rst). In reset it drops its state and drives
// every valid low.
class fv_mem_ut_rd_drv;

  virtual fv_mem_ut_rd_if vif;
  virtual fv_mem_ut_sch_if sch_vif;
  fv_mem_ut_ctx ctx;
  fv_mem_ut_gen gen;
  fv_mem_ut_sb sb;
  int unsigned port;
  int unsigned cli;
  fv_mem_ut_req pend;  // presented, not yet accepted
  fv_mem_ut_req acc_q[$];  // accepted, data not complete
  int unsigned n_accepted;
  int unsigned n_done;
  int unsigned beats_taken;  // beats of AXI bursts (not DROP) taken since reset
  int unsigned rst_edges;  // core edges since reset was asserted
  // Beat offered and not taken at the previous edge: it must still be offered, unchanged
  bit held;
  bit [FV_MEM_DATA_W-1:0] held_data;
  bit held_last;
  bit [FV_MRSP_W-1:0] held_resp;

  function new(virtual fv_mem_ut_rd_if vif, virtual fv_mem_ut_sch_if sch_vif, fv_mem_ut_ctx ctx,
               fv_mem_ut_gen gen, fv_mem_ut_sb sb, int unsigned port);
    this.vif     = vif;
    this.sch_vif = sch_vif;
    this.ctx     = ctx;
    this.gen     = gen;
    this.sb      = sb;
    this.port    = port;
    this.cli     = UtRdCli[port];
    n_accepted   = 0;
    n_done       = 0;
    beats_taken  = 0;
    rst_edges    = 0;
    pend         = null;
    held         = 1'b0;
  endfunction

  function bit busy();
    return pend != null || acc_q.size() != 0;
  endfunction

  function void drive_idle();
    vif.ar_valid <= 1'b0;
    vif.ar_data  <= '0;
    vif.r_ready  <= 1'b0;
  endfunction

  function void clear();
    held        = 1'b0;
    pend        = null;
    beats_taken = 0;
    acc_q.delete();
  endfunction

  function void take_beat();
    fv_mem_ut_req r;
    if (acc_q.size() == 0) begin
      ctx.fail($sformatf("%s: read beat with no request outstanding", UtCliName[cli]));
      return;
    end
    r = acc_q[0];
    for (int unsigned j = 0; j < UtBeatB; j++) r.rdata.push_back(vif.r_data[8*j+:8]);
    r.rresp.push_back(vif.r_resp);
    if (vif.r_resp != FV_MRSP_DROP) beats_taken++;
    if (vif.r_last !== 1'b1 && r.rresp.size() == r.beats())
      ctx.fail($sformatf("%s: r_last low on the final beat %0d", r.to_string(), r.beats()));
    if (vif.r_last === 1'b1 || r.rresp.size() == r.beats()) begin
      if (r.rresp.size() != r.beats())
        ctx.fail($sformatf("%s: r_last on beat %0d of %0d", r.to_string(), r.rresp.size(), r.beats()
                 ));
      r.t_done = ctx.core_cycle;
      void'(acc_q.pop_front());
      n_done++;
      sb.read_done(r);
    end
  endfunction

  function void step();
    bit stall;
    if ($isunknown(vif.r_valid) || $isunknown(vif.ar_ready))
      ctx.fail($sformatf("%s: X on r_valid or ar_ready", UtCliName[cli]));
    if (held && (vif.r_valid !== 1'b1 || vif.r_data !== held_data ||
                 vif.r_last !== held_last || vif.r_resp !== held_resp))
      ctx.fail($sformatf("%s: read beat withdrawn or changed before r_ready", UtCliName[cli]));
    held      = (vif.r_valid === 1'b1 && vif.r_ready !== 1'b1);
    held_data = vif.r_data;
    held_last = vif.r_last;
    held_resp = vif.r_resp;
    // Handshakes at this edge
    if (vif.r_valid === 1'b1 && acc_q.size() != 0 && acc_q[0].rresp.size() == 0 &&
        acc_q[0].t_first_valid == 0)
      acc_q[0].t_first_valid = ctx.core_cycle;
    if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1 && pend != null) begin
      pend.t_accept = ctx.core_cycle;
      pend.alone_at_accept = (acc_q.size() == 0);
      pend.t_first_valid = 0;
      pend.abort_at_accept = pend.tagv &&
        (sch_vif.sch_abort[pend.tag] || (ctx.is_brk("drop") && ctx.abort[pend.tag]));
      pend.drain_at_accept = (sch_vif.sch_drain === 1'b1);
      acc_q.push_back(pend);
      n_accepted++;
      pend = null;
    end
    if (vif.r_valid === 1'b1 && vif.r_ready === 1'b1) take_beat();
    // Next cycle
    if (pend == null) begin
      vif.ar_valid <= 1'b0;
      if ($urandom_range(99) >= ctx.ar_gap_pct) begin
        pend = gen.next(1'b0, port);
        if (pend != null) begin
          pend.t_present = ctx.core_cycle + 1;
          vif.ar_valid <= 1'b1;
          vif.ar_data  <= pend.pack();
        end
      end
    end
    stall = (int'(port) == ctx.stall_rd_port) && ctx.core_cycle >= ctx.stall_from &&
        ctx.core_cycle < ctx.stall_to;
    vif.r_ready <= !stall && ($urandom_range(99) < ctx.r_ready_pct);
  endfunction

  // One core-clock edge (called by the environment's clock loop, after the cycle count).
  function void tick();
    if (vif.rst_n !== 1'b1) begin
      // From the second edge in reset on (the first may precede an asynchronous reset that
      // started at time zero without an edge)
      if (++rst_edges > 1 && vif.r_valid === 1'b1)
        ctx.fail($sformatf("%s: r_valid high in reset", UtCliName[cli]));
      clear();
      drive_idle();
      return;
    end
    rst_edges = 0;
    step();
  endfunction

endclass
