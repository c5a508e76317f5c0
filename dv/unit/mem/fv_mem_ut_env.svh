// fv_mem_ut_env: environment of the memory-port unit test: the AXI4 memory agent (store and
// monitor) on the AXI port with the testbench's memory model (fv_mem_ut_axi_slave, per-beat
// errors) in place of the agent's, one driver per read and per write client port, the
// scheduler model, the reference image, the generator, the scoreboard and the AXI observer.
// start() forks the memory model, the monitor, the observer and the core-clock loop, which at
// every rising core-clock edge counts the cycle, runs the scheduler model and every driver in
// a fixed order, then checks the return-buffer bound of every read client: beats of its reads
// seen on AR minus beats of AXI bursts it has taken never exceed its buffer (doc/mem.rst,
// buffer sizes), since mem issues a read only with room for the whole burst (checker rbuf; its
// deliberate break takes the buffer as one beat smaller), and that mem_idle is low while the AXI
// observer counts a read or write outstanding (checker idle: a slot is taken at issue, before
// the AXI address handshake, and returned after the last beat or the response is back in the
// core domain, so the port cannot be idle then; its deliberate break inverts the sampled flag).
class fv_mem_ut_env;


  typedef fv_axi_pkg::fv_axi_mem_agent#(FV_MEM_DATA_W, FV_MEM_ADDR_W, CFG_AXI_ID_W) agent_t;
  typedef fv_mem_ut_axi_slave#(FV_MEM_DATA_W, FV_MEM_ADDR_W, CFG_AXI_ID_W) slave_t;
  typedef virtual fv_axi_if #(
    .DATA_W(FV_MEM_DATA_W),
    .ADDR_W(FV_MEM_ADDR_W),
    .ID_W  (CFG_AXI_ID_W)
  ) axi_vif_t;

  fv_mem_ut_ctx            ctx;
  agent_t                  agent;
  slave_t                  slave;
  fv_mem_ut_ref            ref_img;
  fv_mem_ut_gen            gen;
  fv_mem_ut_sb             sb;
  fv_mem_ut_sch            sch;
  fv_mem_ut_axi_obs        obs;
  fv_mem_ut_rd_drv         rd_drv  [UtNumRd];
  fv_mem_ut_wr_drv         wr_drv  [UtNumWr];
  virtual fv_mem_ut_sch_if sch_vif;
  virtual fv_mem_ut_rst_if rst_vif;

  function new(string name, axi_vif_t axi_vif, virtual fv_mem_ut_sch_if sch_vif,
               virtual fv_mem_ut_rst_if rst_vif, virtual fv_mem_ut_rd_if rd_vif[UtNumRd],
               virtual fv_mem_ut_wr_if wr_vif[UtNumWr]);
    fv_axi_pkg::fv_axi_mem_cfg cfg = new();
    cfg.max_rd_out = CFG_MAX_RD_OUT;
    cfg.max_wr_out = CFG_MAX_WR_OUT;
    this.sch_vif   = sch_vif;
    this.rst_vif   = rst_vif;
    ctx            = new(name, cfg);
    agent          = new(axi_vif, cfg, "axi_mem");
    slave          = new(axi_vif, cfg, agent.store, "axi_mem");
    agent.slave    = slave;  // the agent's own model is never started
    ref_img        = new(agent.store);
    gen            = new(ctx, ref_img);
    sb             = new(ctx, ref_img, agent.monitor);
    sb.slave       = slave;
    sch            = new(sch_vif, ctx);
    obs            = new(axi_vif, ctx);
    for (int p = 0; p < UtNumRd; p++) rd_drv[p] = new(rd_vif[p], sch_vif, ctx, gen, sb, p);
    for (int p = 0; p < UtNumWr; p++) wr_drv[p] = new(wr_vif[p], sch_vif, ctx, gen, sb, p);
  endfunction

  task automatic core_loop();
    forever begin
      @(posedge sch_vif.clk);
      ctx.core_cycle++;
      sch.tick();
      foreach (rd_drv[p]) rd_drv[p].tick();
      foreach (wr_drv[p]) wr_drv[p].tick();
      check_rbuf();
      check_idle();
    end
  endtask

  function bit mem_idle();
    return (sch_vif.mem_idle === 1'b1) ^ ctx.is_brk("idle");
  endfunction

  function void check_idle();
    if (rst_vif.core_rst_n !== 1'b1 || rst_vif.axi_rst_n !== 1'b1) return;
    if (obs.rd_out + obs.wr_out != 0 && mem_idle())
      ctx.flag(
        "idle", $sformatf(
        "mem_idle high with %0d reads and %0d writes outstanding on AXI", obs.rd_out, obs.wr_out));
  endfunction

  function void check_rbuf();
    if (rst_vif.core_rst_n !== 1'b1 || rst_vif.axi_rst_n !== 1'b1) return;
    foreach (rd_drv[p]) begin
      int unsigned cli = UtRdCli[p];
      longint      held = longint'(obs.rd_beats_issued[cli]) - longint'(rd_drv[p].beats_taken);
      if (held > longint'(ctx.rbuf_max[p])) ctx.rbuf_max[p] = int'(held);
      if (held > longint'(ut_rbuf_beats(cli)) - longint'(ctx.is_brk("rbuf")))
        ctx.flag("rbuf", $sformatf(
                 "%s: %0d beats of reads on AR not yet taken, return buffer %0d",
                 UtCliName[cli],
                 held,
                 ut_rbuf_beats(
                   cli
                 )
                 ));
    end
  endfunction

  task start();
    fork
      slave.run();
      agent.monitor.run();
      obs.run();
      core_loop();
    join_none
  endtask

  function bit clients_busy();
    foreach (rd_drv[p]) if (rd_drv[p].busy() || ctx.rd_quota[p] != 0) return 1'b1;
    foreach (wr_drv[p]) if (wr_drv[p].busy() || ctx.wr_quota[p] != 0) return 1'b1;
    if (ctx.core_cycle < ctx.gen_stop_cycle) return 1'b1;
    return 1'b0;
  endfunction

endclass
