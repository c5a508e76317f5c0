// fv_mem_ut_sch: the scheduler side of the memory port. It drives the channel register copies
// (sch_reg_qos, sch_reg_rate, sch_reg_depth and a one-cycle sch_reg_depth_wr pulse on request),
// sch_abort, sch_tag_vld (every tag in use, except while the test releases the tags between
// tag lifetimes) and sch_drain from ctx, takes the error reports with a random ready, checks the report
// stream's rules (valid held until ready with its record stable, no X) and keeps every report
// with its decoded fields. With ctx.auto_abort it aborts a tagged report's frame as sch does
// (doc/interfaces.rst, abort, status and frame done): sch_abort[TAG] rises 1 to
// ctx.abort_delay_max (6 unless a phase sets it) cycles after the report and stays set until the test retires the tag. Reset clears every abort bit.
// With the drop checker deliberately broken the abort bits are kept in ctx (the testbench
// expects the frame's later requests to complete with DROP) but never driven to mem.
class fv_mem_ut_sch;


  virtual fv_mem_ut_sch_if vif;
  fv_mem_ut_ctx ctx;
  string reports[$];  // decoded, in arrival order
  int unsigned report_tag[$];  // fields of each report, parallel to reports
  bit report_tagv[$];
  int unsigned report_ch[$];
  longint unsigned report_cycle[$];
  int unsigned n_tagged;
  int unsigned n_untagged;
  int unsigned n_rep_rd[FV_NUM_CLI];  // reports per client and direction
  int unsigned n_rep_wr[FV_NUM_CLI];
  longint unsigned abort_due[FV_TAG_N];  // 0: none pending
  int unsigned rst_edges;  // core edges since reset was asserted
  bit prev_valid;
  bit prev_ready;
  bit [FV_MERR_W-1:0] prev_data;

  function new(virtual fv_mem_ut_sch_if vif, fv_mem_ut_ctx ctx);
    this.vif = vif;
    this.ctx = ctx;
    foreach (abort_due[t]) abort_due[t] = 0;
    clear_counts();
    prev_valid = 1'b0;
    prev_ready = 1'b0;
    rst_edges  = 0;
  endfunction

  function void clear_counts();
    n_tagged   = 0;
    n_untagged = 0;
    foreach (n_rep_rd[c]) n_rep_rd[c] = 0;
    foreach (n_rep_wr[c]) n_rep_wr[c] = 0;
  endfunction

  // Report key: the fields the scoreboard expects; TAG only counts with TAGV = 1.
  static function string key(int unsigned cli, int unsigned ch, int unsigned tag, bit tagv, bit wr,
                             bit [1:0] resp, longint unsigned addr);
    return $sformatf(
      "cli %0d ch %0d tag %0d tagv %0d wr %0d resp %0d addr 0x%0h",
      cli,
      ch,
      tagv ? tag : 0,
      tagv,
      wr,
      resp,
      addr
    );
  endfunction

  function void take_report(bit [FV_MERR_W-1:0] d);
    int unsigned     tag = int'(d[FV_MERR_TAG_LSB+:FV_MERR_TAG_W]);
    bit              tagv = d[FV_MERR_TAGV_LSB];
    longint unsigned addr = longint'(d[FV_MERR_ADDR_LSB+:FV_MERR_ADDR_W]);
    reports.push_back(key(
                      int'(d[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]),
                      int'(d[FV_MERR_CH_LSB+:FV_MERR_CH_W]),
                      tag,
                      tagv,
                      d[FV_MERR_WR_LSB],
                      d[FV_MERR_RESP_LSB+:FV_MERR_RESP_W],
                      addr
                      ));
    report_cycle.push_back(ctx.core_cycle);
    report_tag.push_back(tag);
    report_tagv.push_back(tagv);
    report_ch.push_back(int'(d[FV_MERR_CH_LSB+:FV_MERR_CH_W]));
    if (d[FV_MERR_WR_LSB]) n_rep_wr[d[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]]++;
    else n_rep_rd[d[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]]++;
    if (tagv) begin
      n_tagged++;
      if (ctx.auto_abort && !ctx.abort[tag] && abort_due[tag] == 0)
        abort_due[tag] = ctx.core_cycle + longint'($urandom_range(ctx.abort_delay_max, 1));
    end else n_untagged++;
  endfunction

  function void drive_regs();
    bit [ CFG_NUM_CH*4-1:0] q;
    bit [CFG_NUM_CH*16-1:0] r;
    bit [CFG_NUM_CH*24-1:0] d;
    bit [   CFG_NUM_CH-1:0] w;
    bit [     FV_TAG_N-1:0] a;
    bit [     FV_TAG_N-1:0] v;
    for (int c = 0; c < CFG_NUM_CH; c++) begin
      q[c*4+:4]           = ctx.qos[c];
      r[c*16+:16]         = ctx.rate[c];
      d[c*24+:24]         = ctx.depth[c];
      w[c]                = ctx.depth_wr_req[c];
      ctx.depth_wr_req[c] = 1'b0;
    end
    for (int t = 0; t < FV_TAG_N; t++) a[t] = ctx.abort[t] && !ctx.is_brk("drop");
    for (int t = 0; t < FV_TAG_N; t++) v[t] = ctx.tag_vld[t];
    vif.sch_reg_qos      <= q;
    vif.sch_reg_rate     <= r;
    vif.sch_reg_depth    <= d;
    vif.sch_reg_depth_wr <= w;
    vif.sch_abort        <= a;
    vif.sch_tag_vld      <= v;
    vif.sch_drain        <= ctx.drain;
  endfunction

  function void step();
    if ($isunknown(vif.err_valid)) ctx.fail("X on mem_sch_err_valid");
    if (prev_valid && !prev_ready) begin
      if (vif.err_valid !== 1'b1) ctx.fail("mem_sch_err_valid dropped before ready");
      else if (vif.err_data !== prev_data) ctx.fail("mem_sch_err_data changed before ready");
    end
    if (vif.err_valid === 1'b1 && $isunknown(vif.err_data)) ctx.fail("X on mem_sch_err_data");
    if (vif.err_valid === 1'b1 && vif.err_ready === 1'b1) take_report(vif.err_data);
    prev_valid = (vif.err_valid === 1'b1);
    prev_ready = (vif.err_ready === 1'b1);
    prev_data  = vif.err_data;
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (abort_due[t] != 0 && ctx.core_cycle + 1 >= abort_due[t]) begin
        ctx.abort[t]       = 1'b1;
        ctx.abort_cycle[t] = ctx.core_cycle + 1;  // visible to mem from the next edge
        abort_due[t]       = 0;
      end
    end
    vif.err_ready <= ($urandom_range(99) < ctx.err_ready_pct);
    drive_regs();
  endfunction

  // An abort decided on a report and not yet applied
  function bit abort_pending();
    foreach (abort_due[t]) if (abort_due[t] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function void clear_reports();
    reports.delete();
    report_cycle.delete();
    report_tag.delete();
    report_tagv.delete();
    report_ch.delete();
  endfunction

  // Retire every tag: clear the abort bits (the test calls it with the port idle).
  function void retire_all();
    for (int t = 0; t < FV_TAG_N; t++) begin
      ctx.abort[t] = 1'b0;
      abort_due[t] = 0;
    end
  endfunction

  // One core-clock edge (called by the environment's clock loop, after the cycle count).
  function void tick();
    if (vif.rst_n !== 1'b1) begin
      retire_all();
      prev_valid = 1'b0;
      if (++rst_edges > 1 && vif.err_valid === 1'b1) ctx.fail("mem_sch_err_valid high in reset");
      drive_regs();
      vif.err_ready <= 1'b0;
      return;
    end
    rst_edges = 0;
    step();
  endfunction

endclass
