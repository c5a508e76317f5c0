// fv_venc_regs_test: register map test of fv_venc through its pins, for either configuration
// (doc/registers.rst; expectations from fv_venc_reg_model, i.e. the register description
// sw/regs/fv_venc_regs.csv and the configuration, never from the design). Sequence after a reset
// from random state:
// - the names of the generated fv_regs.vh that the tests use agree with the description;
// - reset value of every register of the global block and of every channel, read first;
//   TIMER.TICK against an independent count of core cycles;
// - unmapped addresses (gaps of both blocks, channels at or above NUM_CH, 0x1000 and above,
//   PADDR[1:0] not zero) give PSLVERR, read zero and write nothing (aliases checked);
// - writes of all-RO registers give PSLVERR and keep the value (PSTRB 0000 completes OKAY);
//   RO fields of a register with writable fields ignore writes;
// - RW masks: random legal values with random reserved bits in every RW register of every
//   channel, read back through a model of the current values; CH_DESC_SIZE and CH_BS_SIZE
//   clear their pointers; HEAD and RD_PTR below their sizes;
// - PSTRB merges with the range check on the merged value, PSTRB 0000, the full rule;
// - legal ranges refused outside (QUANTUM, LEVEL_IDC per configuration, CHROMA_QP_OFS, SLICE_H,
//   RC_MODE, QPs, DQP_ROW, CH_REG_RATE 1 to REG_RATE_MIN - 1, QP_MIN above QP_MAX);
// - CH_CTRL.EN refused on an invalid setup (each condition), accepted on a valid one; lock
//   registers refused while enabled; no AXI traffic from an enabled empty ring;
// - interrupts: CH_INT_SET, W1C (with strobes), CH_INT_ENABLE, IRQ_SUMMARY PEND and RAW, irq
//   against a model; CH_ABORT of an idle channel raises ABORT_DONE and clears CH_CTRL.EN;
// - TIMER_PRESCALE changes the tick rate; CTRL.SOFT_RST keeps the register file, clears the
//   enables and resets the core registers;
// - wait states: none for apb-domain accesses and shadow reads, at least 1 for crossing
//   accesses, at most the bound at the clock ratio in use (fv_venc_top_env) for every access;
//   random APB idle gaps and PPROT.
// +fv_flip_rst=<addr>:<bit> inverts one expected reset bit (the test must then fail); with
// +fv_flip_expect as well, the test passes only when exactly that mismatch was reported.
// A cycle watchdog ends the test. Last line: TEST PASSED <name> or TEST FAILED <name>: ...
class fv_venc_regs_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;
  typedef fv_venc_reg_model::reg_t reg_t;
  typedef fv_venc_reg_model::range_t range_t;

  localparam longint unsigned WatchdogCycles = 4000000;
  localparam int unsigned RandomWrites = 3;  // random values per RW register and channel
  localparam int unsigned PstrbWrites = 6;  // random strobe writes per register and channel
  localparam int unsigned PollReads = 200;

  env_t               env;
  string              name;
  bit                 flip_expect;
  int unsigned        flip_hits;
  bit          [31:0] exp[bit      [31:0]];  // current value of every RW register (RW bits)
  // Wait-state classes seen (for the report)
  int unsigned        n_local;
  int unsigned        n_cross;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string name);
    env         = new(vif, axi_vif, apb_vif, cfg, name);
    this.name   = name;
    flip_expect = $test$plusargs("fv_flip_expect");
    flip_hits   = 0;
    n_local     = 0;
    n_cross     = 0;
  endfunction

  function reg_t get(string reg_name);
    return env.rm.get(reg_name);
  endfunction

  function bit [31:0] ra(string reg_name, int unsigned ch = 0);
    return env.rm.addr_of(reg_name, ch);
  endfunction

  // Register at an address, or found = 0 when the address is unmapped.
  function reg_t lookup(bit [31:0] a, output bit found);
    found = 1'b0;
    if (a[1:0] != 0 || a >= 32'h1000) return env.rm.regs[0];
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      if (!r.chan && a == 32'(r.ofs)) begin
        found = 1'b1;
        return r;
      end
      if (r.chan && a >= 32'h100 && ((a >> 8) - 1) < env.cfg.num_ch && a[7:0] == r.ofs[7:0]) begin
        found = 1'b1;
        return r;
      end
    end
    return env.rm.regs[0];
  endfunction

  // Access with the wait-state rule of the register's domain (doc/registers.rst, clock domains
  // and wait states): apb-domain accesses and shadow reads have none; a shadow write or a core
  // access waits for the crossing (at least one wait state). Refused and PSTRB-0000 accesses
  // are only held to the global bound, which env.access() checks.
  task automatic acc(bit write, bit [31:0] a, bit [31:0] wdata, bit [3:0] strb,
                     output bit [31:0] rdata, output bit slverr);
    int unsigned waits;
    bit          found;
    reg_t        r;
    env.access(write, a, wdata, strb, rdata, slverr, waits);
    r = lookup(a, found);
    if (!found || slverr || (write && strb == 4'h0)) return;
    if (r.dom == fv_regs_pkg::FV_DOM_APB || (r.dom == fv_regs_pkg::FV_DOM_SHADOW && !write)) begin
      n_local++;
      if (waits != 0)
        env.fail($sformatf(
                 "%s: %s of an %s-domain register took %0d wait states (expected 0)",
                 env.where(
                   a
                 ),
                 write ? "write" : "read",
                 r.dom == fv_regs_pkg::FV_DOM_APB ? "apb" : "shadow",
                 waits
                 ));
    end else begin
      n_cross++;
      if (waits == 0)
        env.fail(
          $sformatf(
          "%s: crossing %s completed without a wait state", env.where(a), write ? "write" : "read"
          ));
    end
  endtask

  task automatic rd(bit [31:0] a, output bit [31:0] d, output bit e);
    acc(1'b0, a, 32'd0, 4'h0, d, e);
  endtask

  task automatic wr(bit [31:0] a, bit [31:0] d, output bit e, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    acc(1'b1, a, d, strb, unused, e);
  endtask

  task automatic check(bit [31:0] a, bit [31:0] expv, bit [31:0] mask, string what);
    bit [31:0] d;
    bit        e;
    rd(a, d, e);
    if (e) env.fail($sformatf("%s (%s): read gave PSLVERR", env.where(a), what));
    else if ((d & mask) != (expv & mask))
      env.fail($sformatf(
               "%s (%s): expected %s, observed %s (compared bits %s)",
               env.where(
                 a
               ),
               what,
               env.hex(
                 expv & mask
               ),
               env.hex(
                 d & mask
               ),
               env.hex(
                 mask
               )
               ));
  endtask

  task automatic wr_ok(bit [31:0] a, bit [31:0] d, string what, input bit [3:0] strb = 4'hF);
    bit e;
    wr(a, d, e, strb);
    if (e)
      env.fail($sformatf(
               "%s (%s): write of %s strobes %b gave PSLVERR (expected OKAY)",
               env.where(
                 a
               ),
               what,
               env.hex(
                 d
               ),
               strb
               ));
  endtask

  task automatic wr_err(bit [31:0] a, bit [31:0] d, string what, input bit [3:0] strb = 4'hF);
    bit e;
    wr(a, d, e, strb);
    if (!e)
      env.fail($sformatf(
               "%s (%s): write of %s strobes %b completed without PSLVERR",
               env.where(
                 a
               ),
               what,
               env.hex(
                 d
               ),
               strb
               ));
  endtask

  task automatic rd_err(bit [31:0] a, string what);
    bit [31:0] d;
    bit        e;
    rd(a, d, e);
    if (!e) env.fail($sformatf("%s (%s): read completed without PSLVERR", env.where(a), what));
  endtask

  static function bit [31:0] lane_mask(bit [3:0] strb);
    bit [31:0] m = 0;
    for (int i = 0; i < 4; i++) if (strb[i]) m[8*i+:8] = 8'hFF;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model of the RW registers
  // ---------------------------------------------------------------------------------------------
  function void model_reset();
    exp.delete();
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      if (r.rwmask == 0) continue;
      if (!r.chan) exp[env.rm.addr(r)] = r.rst & r.rwmask;
      else
        for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++)
        exp[env.rm.addr(r, ch)] = r.rst & r.rwmask;
    end
  endfunction

  // A write of value (already merged) was accepted: update the model with its side effects.
  function void model_write(reg_t r, int unsigned ch, bit [31:0] value);
    bit [31:0] a = env.rm.addr(r, ch);
    if (r.rwmask != 0) exp[a] = value & r.rwmask;
    if (r.name == "CH_DESC_SIZE") exp[ra("CH_DESC_HEAD", ch)] = 0;
    if (r.name == "CH_BS_SIZE") exp[ra("CH_BS_RD_PTR", ch)] = 0;
  endfunction

  function int unsigned cur(string reg_name, int unsigned ch);
    return exp[ra(reg_name, ch)];
  endfunction

  // Every RW register of every channel equals the model, reserved bits read zero.
  task automatic check_all_rw(string what);
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      if (r.rwmask == 0) continue;
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        bit [31:0] d;
        bit        e;
        rd(a, d, e);
        if (e) env.fail($sformatf("%s (%s): read gave PSLVERR", env.where(a), what));
        else begin
          if ((d & r.rwmask) != exp[a])
            env.fail($sformatf(
                     "%s (%s): RW bits expected %s, observed %s",
                     env.where(
                       a
                     ),
                     what,
                     env.hex(
                       exp[a]
                     ),
                     env.hex(
                       d & r.rwmask
                     )
                     ));
          if ((d & ~env.rm.read_mask(r)) != 0)
            env.fail($sformatf(
                     "%s (%s): reserved bits read %s (expected 0)",
                     env.where(
                       a
                     ),
                     what,
                     env.hex(
                       d & ~env.rm.read_mask(r)
                     )
                     ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------------------------
  task automatic check_reset_values();
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        bit [31:0] expv = env.rm.reset_value(r, a);
        bit [31:0] d;
        bit        e;
        rd(a, d, e);
        if (e) begin
          env.fail($sformatf("%s reset value: read gave PSLVERR", env.where(a)));
          continue;
        end
        if (r.name == "TIMER") begin
          check_tick(d, get("TIMER_PRESCALE").rst, env.core_cycle_at_reset,
                     "TIMER.TICK after reset");
          continue;
        end
        if (d != expv) begin
          bit [31:0] diff = d ^ expv;
          if (flip_expect && a == env.rm.flip_addr && diff == (32'd1 << env.rm.flip_bit)) begin
            flip_hits++;
            env.note($sformatf(
                     "flipped expectation detected at %s bit %0d", env.where(a), env.rm.flip_bit));
          end else begin
            if (a == env.rm.flip_addr) flip_hits++;
            env.fail($sformatf(
                     "%s reset value: expected %s, observed %s (differing bits %s)",
                     env.where(
                       a
                     ),
                     env.hex(
                       expv
                     ),
                     env.hex(
                       d
                     ),
                     env.hex(
                       diff
                     )
                     ));
          end
        end
      end
    end
  endtask

  // TIMER.TICK read as d: ticks of div + 1 core cycles since the given core cycle; the read
  // is served a little before it completes and the reset synchronizer takes two or three
  // cycles, so the observed value may lie up to two ticks below the count at completion.
  task automatic check_tick(bit [31:0] d, int unsigned div, longint since, string what);
    longint unsigned hi = env.tick_model(div, since);
    longint unsigned lo = (hi >= 2) ? hi - 2 : 0;
    if (longint'(d) < lo || longint'(d) > hi)
      env.fail($sformatf(
               "%s: TICK %0d, expected %0d to %0d (%0d core cycles of %0d)",
               what,
               d,
               lo,
               hi,
               env.vif.core_cycle - since,
               div + 1
               ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Unmapped addresses
  // ---------------------------------------------------------------------------------------------
  task automatic check_unmapped();
    bit [31:0] addrs                                       [$];
    bit [31:0] qos_alias = 32'(fv_regs_pkg::FV_CH_QOS_OFS);
    // Gaps of the global block
    for (bit [31:0] a = 0; a < 32'h100; a += 4) begin
      bit found;
      void'(lookup(a, found));
      if (!found) addrs.push_back(a);
    end
    // Gaps of channel blocks (all channels)
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++)
      for (bit [31:0] o = 0; o < 32'h100; o += 4) begin
        bit        found;
        bit [31:0] a = 32'h100 + 32'(ch) * 32'h100 + o;
        void'(lookup(a, found));
        if (!found && ($urandom_range(3) == 0 || ch == 0)) addrs.push_back(a);
      end
    // Channel blocks at or above NUM_CH: every register offset of the first absent channel and
    // random offsets above
    for (int unsigned ch = env.cfg.num_ch; ch < 15; ch++) begin
      addrs.push_back(32'h100 + 32'(ch) * 32'h100 + qos_alias);
      addrs.push_back(32'h100 + 32'(ch) * 32'h100 + 32'($urandom_range(63) * 4));
    end
    foreach (env.rm.regs[i])
      if (env.rm.regs[i].chan && env.cfg.num_ch < 15)
        addrs.push_back(env.rm.addr(env.rm.regs[i], env.cfg.num_ch));
    // 0x1000 and above: aliases of mapped registers and random words
    addrs.push_back(32'h1000);
    addrs.push_back(32'hFFFC);
    addrs.push_back(32'h1000 + 32'(fv_regs_pkg::FV_TIMER_PRESCALE_OFS));
    addrs.push_back(32'h1100 + qos_alias);
    addrs.push_back(32'h8100 + qos_alias);
    addrs.push_back(32'hF000 + 32'(fv_regs_pkg::FV_ID_OFS));
    repeat (16) addrs.push_back(32'h1000 + 32'($urandom_range(32'hEFFC) & 32'hFFFC));
    // PADDR[1:0] not zero on mapped registers
    addrs.push_back(32'(fv_regs_pkg::FV_ID_OFS) + 1);
    addrs.push_back(32'(fv_regs_pkg::FV_TIMER_PRESCALE_OFS) + 2);
    addrs.push_back(32'h100 + qos_alias + 1);
    addrs.push_back(32'h100 + qos_alias + 2);
    addrs.push_back(32'h100 + qos_alias + 3);
    addrs.push_back(32'h100 + 32'(fv_regs_pkg::FV_CH_INT_SET_OFS) + 1);
    addrs.shuffle();
    foreach (addrs[i]) begin
      rd_err(addrs[i], "unmapped");
      wr_err(addrs[i], $urandom | 32'h0000_0F0F, "unmapped", 4'hF);
    end
    // Nothing was written anywhere: every RW register, and CH_INT_STATUS (no cause set)
    check_all_rw("after writes of unmapped addresses");
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++)
      check(ra("CH_INT_STATUS", ch), 0, '1, "after writes of unmapped addresses");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Read-only registers
  // ---------------------------------------------------------------------------------------------
  task automatic check_ro_writes();
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      if (!env.rm.all_ro(r)) continue;
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        bit [ 3:0] strb = 4'($urandom_range(14, 1));
        wr_err(a, ~r.rst, "all fields RO", 4'hF);
        wr_err(a, $urandom, "all fields RO, partial strobes", strb);
        wr_ok(a, ~r.rst, "all fields RO, PSTRB 0000 changes nothing", 4'h0);
        if (r.name != "TIMER") check(a, r.rst, '1, "value kept after refused writes");
      end
    end
    // RO fields of a register with writable fields ignore the written value; its W1C bits
    // written 0 leave it unchanged (CH_ERR_INFO: nothing captured yet)
    foreach (env.rm.regs[i]) begin
      reg_t r = env.rm.regs[i];
      if (r.romask == 0 || env.rm.all_ro(r)) continue;
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        wr_ok(a, r.romask, "RO fields written with ones, W1C bits with zeros");
        check(a, r.rst, '1, "RO fields ignore the written value");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // RW masks and values
  // ---------------------------------------------------------------------------------------------
  // Registers written by the mask test with random legal values and full strobes; the
  // registers with actions or cross-register rules are tested on their own.
  function bit plain_rw(reg_t r);
    return r.rwmask != 0 && r.name != "CTRL" && r.name != "CH_CTRL" &&
        r.name != "CH_DESC_HEAD" && r.name != "CH_BS_RD_PTR" && r.name != "CH_INT_ENABLE";
  endfunction

  task automatic write_plain(reg_t r, int unsigned ch, bit [31:0] v, string what);
    bit e;
    wr(env.rm.addr(r, ch), v, e);
    if (e)
      env.fail($sformatf(
               "%s (%s): write of legal value %s gave PSLVERR",
               env.where(
                 env.rm.addr(r, ch)
               ),
               what,
               env.hex(
                 v
               )
               ));
    else model_write(r, ch, v);
  endtask

  task automatic check_rw_masks();
    reg_t list[$];
    foreach (env.rm.regs[i]) if (plain_rw(env.rm.regs[i])) list.push_back(env.rm.regs[i]);
    for (int unsigned k = 0; k < RandomWrites; k++) begin
      list.shuffle();
      foreach (list[i]) begin
        for (int unsigned ch = 0; ch < (list[i].chan ? env.cfg.num_ch : 1); ch++) begin
          bit [31:0] v = env.rm.random_legal(list[i]);
          // All ones and all zeros where they are legal
          if (k == 0 && !env.rm.has_ranges(list[i])) v = '1;
          if (k == 1 && !env.rm.has_ranges(list[i])) v = '0;
          write_plain(list[i], ch, v, "RW mask");
          check(env.rm.addr(list[i], ch), v & list[i].rwmask, '1, "read back, RW mask");
        end
      end
    end
    // CTRL: the RW bits with SOFT_RST = 0, EN left at 0
    begin
      reg_t        r = get("CTRL");
      bit   [31:0] v = ($urandom & ~get("CTRL").w1smask) & ~(32'd1 << fv_regs_pkg::FV_CTRL_EN_LSB);
      write_plain(r, 0, v, "CTRL RW bits");
      check(ga("CTRL"), v & r.rwmask, '1, "CTRL read back");
      write_plain(r, 0, r.rst, "CTRL back to its reset value");
    end
    // CH_INT_ENABLE: every pattern of the six enables in turn on one channel
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      reg_t        r = get("CH_INT_ENABLE");
      bit   [31:0] v = $urandom;
      write_plain(r, ch, v, "CH_INT_ENABLE");
      check(env.rm.addr(r, ch), v & r.rwmask, '1, "CH_INT_ENABLE read back");
      write_plain(r, ch, 0, "CH_INT_ENABLE cleared");
    end
    check_ring_pointers();
    check_all_rw("after the RW mask test");
  endtask

  // HEAD below ENTRIES and RD_PTR below the ring size; a size write clears both pointers.
  task automatic check_ring_pointers();
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      int unsigned entries = $urandom_range(300, 2);
      int unsigned bs_size = 256 * $urandom_range(64, 1);
      int unsigned head;
      int unsigned rdp;
      // Reset: ENTRIES 0, so no HEAD is legal, not even 0
      if (cur("CH_DESC_SIZE", ch) == 0) wr_err(ra("CH_DESC_HEAD", ch), 0, "HEAD 0 >= ENTRIES 0");
      write_plain(get("CH_DESC_SIZE"), ch, entries, "ring size");
      head = $urandom_range(entries - 1);
      write_plain(get("CH_DESC_HEAD"), ch, head, "HEAD below ENTRIES");
      check(ra("CH_DESC_HEAD", ch), head, '1, "HEAD read back");
      wr_err(ra("CH_DESC_HEAD", ch), entries, "HEAD equal to ENTRIES");
      wr_err(ra("CH_DESC_HEAD", ch), entries + $urandom_range(100, 1), "HEAD above ENTRIES");
      check(ra("CH_DESC_HEAD", ch), head, '1, "HEAD kept after refused writes");
      check(ra("CH_DESC_TAIL", ch), 0, '1, "TAIL of an idle channel");
      write_plain(get("CH_DESC_SIZE"), ch, entries, "ring size rewritten");
      check(ra("CH_DESC_HEAD", ch), 0, '1, "HEAD cleared by a CH_DESC_SIZE write");
      check(ra("CH_DESC_TAIL", ch), 0, '1, "TAIL cleared by a CH_DESC_SIZE write");
      write_plain(get("CH_BS_SIZE"), ch, bs_size, "bitstream ring size");
      rdp = $urandom_range(bs_size - 1);
      write_plain(get("CH_BS_RD_PTR"), ch, rdp, "RD_PTR below the size");
      check(ra("CH_BS_RD_PTR", ch), rdp, '1, "RD_PTR read back");
      wr_err(ra("CH_BS_RD_PTR", ch), bs_size, "RD_PTR equal to the size");
      wr_err(ra("CH_BS_RD_PTR", ch), bs_size + $urandom_range(4096, 1), "RD_PTR above the size");
      check(ra("CH_BS_RD_PTR", ch), rdp, '1, "RD_PTR kept after refused writes");
      write_plain(get("CH_BS_SIZE"), ch, bs_size, "bitstream ring size rewritten");
      check(ra("CH_BS_RD_PTR", ch), 0, '1, "RD_PTR cleared by a CH_BS_SIZE write");
      check(ra("CH_BS_WR_PTR", ch), 0, '1, "WR_PTR cleared by a CH_BS_SIZE write");
      // Leave a legal HEAD and RD_PTR for the strobe test
      head = $urandom_range(entries - 1);
      write_plain(get("CH_DESC_HEAD"), ch, head, "HEAD");
      write_plain(get("CH_BS_RD_PTR"), ch, $urandom_range(bs_size - 1), "RD_PTR");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Byte strobes and the full rule
  // ---------------------------------------------------------------------------------------------
  // Legal merged value of r (field ranges and the cross-register rules).
  function bit legal_merged(reg_t r, int unsigned ch, bit [31:0] v);
    if (!env.rm.in_range(r, v)) return 1'b0;
    if (r.name == "CH_RC_QP_LIMIT" &&
        v[fv_regs_pkg::FV_CH_RC_QP_LIMIT_QP_MIN_LSB+:6] >
        v[fv_regs_pkg::FV_CH_RC_QP_LIMIT_QP_MAX_LSB+:6])
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_pstrb();
    reg_t  list     [$];
    string full_regs[$] = '{"CTRL", "CH_CTRL", "CH_ABORT", "CH_DESC_HEAD", "CH_BS_RD_PTR"};
    foreach (env.rm.regs[i]) if (plain_rw(env.rm.regs[i])) list.push_back(env.rm.regs[i]);
    list.shuffle();
    foreach (list[i]) begin
      reg_t r = list[i];
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        for (int unsigned k = 0; k < PstrbWrites; k++) begin
          bit [31:0] a = env.rm.addr(r, ch);
          bit [ 3:0] strb = 4'($urandom_range(14, 1));
          bit [31:0] v = (k % 2 == 0) ? env.rm.random_legal(r) : $urandom;
          bit [31:0] merged = (exp[a] & ~lane_mask(strb)) | (v & lane_mask(strb));
          bit        e;
          if (k == PstrbWrites - 1) strb = 4'h0;
          merged = (exp[a] & ~lane_mask(strb)) | (v & lane_mask(strb));
          wr(a, v, e, strb);
          if (strb == 4'h0 || legal_merged(r, ch, merged)) begin
            if (e)
              env.fail($sformatf(
                       "%s: write of %s strobes %b (merged %s, legal) gave PSLVERR",
                       env.where(
                         a
                       ),
                       env.hex(
                         v
                       ),
                       strb,
                       env.hex(
                         merged & r.rwmask
                       )
                       ));
            else if (strb != 4'h0) model_write(r, ch, merged);
          end else if (!e)
            env.fail($sformatf(
                     "%s: write of %s strobes %b (merged %s, out of range) %s",
                     env.where(
                       a
                     ),
                     env.hex(
                       v
                     ),
                     strb,
                     env.hex(
                       merged & r.rwmask
                     ),
                     "completed without PSLVERR"
                     ));
          check(a, exp[a], r.rwmask, $sformatf("after a write with strobes %b", strb));
        end
      end
    end
    // Full registers refuse any strobes other than 1111, PSTRB 0000 included
    foreach (full_regs[i]) begin
      reg_t r = get(full_regs[i]);
      for (int unsigned ch = 0; ch < (r.chan ? env.cfg.num_ch : 1); ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        bit [31:0] v = (r.name == "CTRL") ? 32'h7 : '1;
        wr_err(a, v, "full rule", 4'($urandom_range(14, 1)));
        wr_err(a, v, "full rule, PSTRB 0000", 4'h0);
      end
    end
    check_all_rw("after the strobe test");
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      check(ra("CH_INT_STATUS", ch), 0, '1, "no ABORT_DONE from a refused CH_ABORT write");
      check(ra("CH_ABORT", ch), 0, '1, "no abort from a refused CH_ABORT write");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Legal ranges
  // ---------------------------------------------------------------------------------------------
  // v with QP_MIN <= QP_MAX of CH_RC_QP_LIMIT restored after a limit was written into the field
  // at lsb: a QP_MAX minimum takes QP_MIN to 0, a QP_MIN maximum takes QP_MAX to 51.
  function bit [31:0] with_limit(reg_t r, bit [31:0] v, int unsigned lsb, bit is_max);
    int unsigned lmin;
    int unsigned lmax;
    if (r.name != "CH_RC_QP_LIMIT") return v;
    lmin = env.rm.lsb("CH_RC_QP_LIMIT.QP_MIN");
    lmax = env.rm.lsb("CH_RC_QP_LIMIT.QP_MAX");
    if (v[lmin+:6] <= v[lmax+:6]) return v;
    if (lsb == lmax && !is_max) v[lmin+:6] = 6'd0;
    if (lsb == lmin && is_max) v[lmax+:6] = 6'd51;
    return v;
  endfunction

  task automatic check_ranges();
    foreach (env.rm.ranges[i]) begin
      range_t f = env.rm.ranges[i];
      reg_t   r = get(f.reg_name);
      for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
        bit [31:0] a = env.rm.addr(r, ch);
        bit [31:0] m = 32'(((33'd1 << f.width) - 33'd1) << f.lsb);
        int        bad;
        for (int k = 0; k < 3; k++) begin
          bad = env.rm.illegal_value(f);
          if (bad == -99999) break;  // every value of the field is legal (CH_CLASS.CLASS)
          wr_err(a, (exp[a] & ~m) | ((32'(bad) << f.lsb) & m), $sformatf(
                 "field at bit %0d out of range: %0d (legal %0d to %0d)", f.lsb, bad, f.min, f.max
                 ));
        end
        // The limits themselves are legal (QP_MIN <= QP_MAX kept by moving the other limit)
        write_plain(r, ch, with_limit(r, (exp[a] & ~m) | ((32'(f.min) << f.lsb) & m), f.lsb, 1'b0),
                    "range minimum");
        write_plain(r, ch, with_limit(r, (exp[a] & ~m) | ((32'(f.max) << f.lsb) & m), f.lsb, 1'b1),
                    "range maximum");
        check(a, exp[a], r.rwmask, "range limits");
      end
    end
    // QP_MIN above QP_MAX
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      bit [31:0] a = ra("CH_RC_QP_LIMIT", ch);
      int        qmax = $urandom_range(50, 0);
      bit [31:0] v = (exp[a] & ~32'h3F3F) | (32'(qmax) << 8) | 32'(qmax);
      write_plain(get("CH_RC_QP_LIMIT"), ch, v, "QP_MIN equal to QP_MAX");
      wr_err(a, (v & ~32'h3F) | 32'($urandom_range(51, qmax + 1)), "QP_MIN above QP_MAX");
      // Through a merge: lower QP_MAX in byte 1 below QP_MIN
      if (qmax > 0) wr_err(a, 32'(qmax - 1) << 8, "QP_MAX below QP_MIN (strobes 0010)", 4'h2);
      check(a, exp[a], get("CH_RC_QP_LIMIT").rwmask, "kept after refused QP limits");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Channel enable, setup validity and the lock rule
  // ---------------------------------------------------------------------------------------------
  task automatic set_valid_setup(int unsigned ch);
    write_plain(get("CH_DESC_SIZE"), ch, $urandom_range(64, 2), "setup: ring size");
    write_plain(get("CH_STG_SLOT_CNT"), ch, $urandom_range(16, 4), "setup: slot count");
    write_plain(get("CH_STG_SLOT_SIZE"), ch, 256 * $urandom_range(4095, 1), "setup: slot size");
    write_plain(get("CH_BS_SIZE"), ch, 256 * $urandom_range(1024, 1), "setup: ring size");
  endtask

  task automatic check_enable_lock();
    string        lock_regs                                    [$];
    bit    [31:0] en = 32'd1 << fv_regs_pkg::FV_CH_CTRL_EN_LSB;
    foreach (env.rm.regs[i]) if (env.rm.regs[i].lock) lock_regs.push_back(env.rm.regs[i].name);
    if (lock_regs.size() != 13)
      env.fail($sformatf(
               "register description has %0d lock registers, the page lists 13", lock_regs.size()));
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      // Each invalid condition in turn
      set_valid_setup(ch);
      write_plain(get("CH_DESC_SIZE"), ch, $urandom_range(1), "invalid: ring size below 2");
      wr_err(ra("CH_CTRL", ch), en, "EN with CH_DESC_SIZE below 2");
      set_valid_setup(ch);
      write_plain(get("CH_STG_SLOT_CNT"), ch, $urandom_range(3), "invalid: slot count below 4");
      wr_err(ra("CH_CTRL", ch), en, "EN with CH_STG_SLOT_CNT below 4");
      write_plain(get("CH_STG_SLOT_CNT"), ch, $urandom_range(31, 17), "invalid: count above 16");
      wr_err(ra("CH_CTRL", ch), en, "EN with CH_STG_SLOT_CNT above 16");
      set_valid_setup(ch);
      write_plain(get("CH_STG_SLOT_SIZE"), ch, 0, "invalid: slot size zero");
      wr_err(ra("CH_CTRL", ch), en, "EN with CH_STG_SLOT_SIZE zero");
      set_valid_setup(ch);
      write_plain(get("CH_BS_SIZE"), ch, 0, "invalid: bitstream ring size zero");
      wr_err(ra("CH_CTRL", ch), en, "EN with CH_BS_SIZE zero");
      check(ra("CH_CTRL", ch), 0, '1, "EN not set by refused writes");
      // Boundary values of a valid setup
      set_valid_setup(ch);
      write_plain(get("CH_DESC_SIZE"), ch, 2, "ring size 2");
      write_plain(get("CH_STG_SLOT_CNT"), ch, (ch % 2 == 0) ? 4 : 16, "slot count 4 or 16");
      wr_ok(ra("CH_CTRL", ch), en | ($urandom & ~32'h1), "EN with a valid setup");
      model_write(get("CH_CTRL"), ch, en);
      check(ra("CH_CTRL", ch), en, '1, "EN set");
      // EN written 1 while it reads 1 (BUSY 0): no rise, no error (doc/registers.rst, rule 8)
      wr_ok(ra("CH_CTRL", ch), en, "EN written 1 again while EN is 1");
      check(ra("CH_STATUS", ch), get("CH_STATUS").rst, '1,
            "enabled empty channel: NEED_IDR and DESC_EMPTY, not BUSY");
      // Lock registers refuse writes while EN is 1, other registers do not
      foreach (lock_regs[i]) begin
        reg_t        r = get(lock_regs[i]);
        bit   [31:0] a = env.rm.addr(r, ch);
        bit   [31:0] v = env.rm.random_legal(r);
        if ((v & r.rwmask) == exp[a]) v ^= r.rwmask & ~(r.rwmask - 1);  // differ in one bit
        wr_err(a, v, "lock register while CH_CTRL.EN is 1");
        check(a, exp[a], r.rwmask, "lock register kept while enabled");
      end
      write_plain(get("CH_QOS"), ch, $urandom, "non-lock register while enabled");
      check(ra("CH_QOS", ch), exp[ra("CH_QOS", ch)], '1, "non-lock register while enabled");
    end
    // CTRL.EN on as well: an enabled channel with an empty ring fetches nothing
    write_plain(get("CTRL"), 0, get("CTRL").rst | 32'h1, "CTRL.EN");
    env.wait_core(2000);
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      check(ra("CH_DESC_TAIL", ch), 0, '1, "empty ring: TAIL unchanged");
      wr_ok(ra("CH_CTRL", ch), 0, "EN cleared");
      model_write(get("CH_CTRL"), ch, 0);
      foreach (lock_regs[i]) begin
        reg_t        r = get(lock_regs[i]);
        bit   [31:0] v = env.rm.random_legal(r);
        write_plain(r, ch, v, "lock register while disabled and idle");
      end
    end
    write_plain(get("CTRL"), 0, get("CTRL").rst, "CTRL back to reset value");
    check_all_rw("after the enable and lock test");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------------
  task automatic check_summary(bit [5:0] sts[], bit [5:0] en[], bit irq_en, string what);
    bit [31:0] s = 0;
    bit        any = 0;
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      s[fv_regs_pkg::FV_IRQ_SUMMARY_PEND_LSB+ch] = ((sts[ch] & en[ch]) != 0);
      s[fv_regs_pkg::FV_IRQ_SUMMARY_RAW_LSB+ch]  = (sts[ch] != 0);
      any |= ((sts[ch] & en[ch]) != 0);
    end
    check(ga("IRQ_SUMMARY"), s, '1, what);
    env.check_irq(irq_en && any, what);
  endtask

  task automatic check_interrupts();
    bit [ 5:0] sts                    [] = new[env.cfg.num_ch];
    bit [ 5:0] en                     [] = new[env.cfg.num_ch];
    bit        irq_en;
    bit [31:0] ctrl = get("CTRL").rst;
    foreach (sts[i]) begin
      sts[i] = 0;
      en[i]  = 0;
    end
    irq_en = 1'b0;
    for (int k = 0; k < 40; k++) begin
      int unsigned        ch = $urandom_range(env.cfg.num_ch - 1);
      int unsigned        op = $urandom_range(5);
      bit          [31:0] v = $urandom;
      bit          [ 3:0] strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      case (op)
        0: begin  // CH_INT_SET; WO bits of a disabled lane are taken as 0
          wr_ok(ra("CH_INT_SET", ch), v, "CH_INT_SET", strb);
          if (strb[0]) sts[ch] |= v[5:0];
          check(ra("CH_INT_SET", ch), 0, '1, "CH_INT_SET reads zero");
        end
        1, 2: begin  // W1C
          if ($urandom_range(1) == 0) v = 32'(sts[ch]);  // the service sequence
          wr_ok(ra("CH_INT_STATUS", ch), v, "CH_INT_STATUS W1C", strb);
          if (strb[0]) sts[ch] &= ~v[5:0];
        end
        3: begin
          wr_ok(ra("CH_INT_ENABLE", ch), v, "CH_INT_ENABLE", strb);
          if (strb[0]) en[ch] = v[5:0];
        end
        4: begin
          irq_en                                = 1'($urandom_range(1));
          ctrl[fv_regs_pkg::FV_CTRL_IRQ_EN_LSB] = irq_en;
          wr_ok(ga("CTRL"), ctrl, "CTRL.IRQ_EN");
        end
        default: begin
          env.check_irq(irq_en && ((sts[ch] & en[ch]) != 0) || irq_pending(sts, en, irq_en),
                        "idle interval");
        end
      endcase
      check(ra("CH_INT_STATUS", ch), 32'(sts[ch]), '1, "CH_INT_STATUS model");
      check(ra("CH_INT_ENABLE", ch), 32'(en[ch]), '1, "CH_INT_ENABLE model");
      check_summary(sts, en, irq_en, $sformatf("summary after operation %0d on channel %0d", op, ch
                    ));
    end
    // Service sequence clearing the last enabled cause: irq falls
    irq_en                                = 1'b1;
    ctrl[fv_regs_pkg::FV_CTRL_IRQ_EN_LSB] = 1'b1;
    wr_ok(ga("CTRL"), ctrl, "CTRL.IRQ_EN");
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      wr_ok(ra("CH_INT_ENABLE", ch), 32'h3F, "enable all causes");
      en[ch] = 6'h3F;
      wr_ok(ra("CH_INT_SET", ch), 32'h3F, "set all causes");
      sts[ch] = 6'h3F;
    end
    check_summary(sts, en, irq_en, "all causes pending");
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      for (int b = 0; b < 6; b++) begin
        wr_ok(ra("CH_INT_STATUS", ch), 32'd1 << b, "clear one cause");
        sts[ch][b] = 1'b0;
        check_summary(sts, en, irq_en, $sformatf("channel %0d cause %0d cleared", ch, b));
      end
    end
    // Leave the block quiet
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++)
      wr_ok(ra("CH_INT_ENABLE", ch), 0, "disable causes");
    wr_ok(ga("CTRL"), get("CTRL").rst, "CTRL reset value");
    model_reset_int();
  endtask

  function bit irq_pending(bit [5:0] sts[], bit [5:0] en[], bit irq_en);
    foreach (sts[i]) if (irq_en && (sts[i] & en[i]) != 0) return 1'b1;
    return 1'b0;
  endfunction

  function void model_reset_int();
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) exp[ra("CH_INT_ENABLE", ch)] = 0;
    exp[ga("CTRL")] = get("CTRL").rst & get("CTRL").rwmask;
  endfunction

  function bit [31:0] ga(string reg_name);
    return env.rm.addr_of(reg_name, 0);
  endfunction

  // CH_ABORT of a channel with nothing in flight: EN cleared, ABORT_DONE after the crossing.
  task automatic check_abort_idle();
    for (int unsigned ch = 0; ch < env.cfg.num_ch; ch++) begin
      bit [31:0] v;
      bit        ok;
      set_valid_setup(ch);
      wr_ok(ra("CH_CTRL", ch), 32'h1, "EN before abort");
      model_write(get("CH_CTRL"), ch, 1);
      // Writing 0 has no effect
      wr_ok(ra("CH_ABORT", ch), 32'h0, "CH_ABORT with ABORT 0");
      env.wait_pclk(8);
      check(ra("CH_CTRL", ch), 1, '1, "CH_ABORT 0 keeps EN");
      check(ra("CH_INT_STATUS", ch), 0, '1, "CH_ABORT 0 raises nothing");
      wr_ok(ra("CH_ABORT", ch), 32'h1, "CH_ABORT");
      model_write(get("CH_CTRL"), ch, 0);
      env.poll(ra("CH_INT_STATUS", ch), 32'h3F,
               32'd1 << fv_regs_pkg::FV_CH_INT_STATUS_ABORT_DONE_LSB, PollReads, v, ok);
      if (!ok)
        env.fail($sformatf(
                 "CH_INT_STATUS[%0d]: ABORT_DONE alone expected after CH_ABORT of an idle %s%s",
                 ch,
                 "channel, observed ",
                 env.hex(
                   v
                 )
                 ));
      check(ra("CH_ABORT", ch), 0, '1, "ABORT reads 0 after ABORT_DONE");
      check(ra("CH_CTRL", ch), 0, '1, "EN cleared by CH_ABORT");
      for (int unsigned o = 0; o < env.cfg.num_ch; o++)
      if (o != ch) check(ra("CH_INT_STATUS", o), 0, '1, "other channel untouched by abort");
      wr_ok(ra("CH_INT_STATUS", ch), 32'h3F, "clear ABORT_DONE");
    end
    check_all_rw("after the abort test");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Timer prescaler and soft reset
  // ---------------------------------------------------------------------------------------------
  task automatic check_timer();
    bit          [31:0] t1;
    bit          [31:0] t2;
    longint             c1;
    longint             c2;
    int unsigned        div = $urandom_range(15, 4);
    longint             d_exp;
    bit          [31:0] dt;
    write_plain(get("TIMER_PRESCALE"), 0, div, "TIMER_PRESCALE");
    env.rd_ok(ga("TIMER"), t1);
    c1 = env.vif.core_cycle;
    env.wait_core($urandom_range(3000, 1000));
    env.rd_ok(ga("TIMER"), t2);
    c2    = env.vif.core_cycle;
    d_exp = (c2 - c1) / (longint'(div) + 1);
    dt    = t2 - t1;
    if (longint'(dt) < d_exp - 3 || longint'(dt) > d_exp + 3)
      env.fail($sformatf(
               "TIMER: %0d ticks in %0d core cycles with DIV %0d, expected %0d +/- 3",
               t2 - t1,
               c2 - c1,
               div,
               d_exp
               ));
    write_plain(get("TIMER_PRESCALE"), 0, get("TIMER_PRESCALE").rst, "DIV reset value");
  endtask

  task automatic check_soft_reset();
    bit          [31:0] v;
    bit                 ok;
    bit                 e;
    bit                 seen_busy;
    bit          [31:0] ctrl;
    int unsigned        ch = $urandom_range(env.cfg.num_ch - 1);
    longint             c0;
    set_valid_setup(ch);
    wr_ok(ra("CH_CTRL", ch), 1, "EN before soft reset");
    write_plain(get("CTRL"), 0, get("CTRL").rst | 32'h3, "CTRL.EN and IRQ_EN");
    write_plain(get("CH_QOS"), ch, $urandom, "a shadow value to keep");
    wr_ok(ga("CTRL"), get("CTRL").rst | 32'h3 | get("CTRL").w1smask, "CTRL.SOFT_RST");
    c0 = env.vif.core_cycle;
    model_write(get("CH_CTRL"), ch, 0);
    exp[ga("CTRL")] = (get("CTRL").rst | 32'h2) & get("CTRL").rwmask;
    // While SOFT_RST reads 1, shadow and core registers other than CTRL refuse accesses; an
    // access is judged only when CTRL reads 1 before and after it.
    seen_busy       = 1'b0;
    for (int unsigned i = 0; i < PollReads; i++) begin
      env.rd_ok(ga("CTRL"), ctrl);
      if (!ctrl[fv_regs_pkg::FV_CTRL_SOFT_RST_LSB]) break;
      rd(ra("CH_QOS", ch), v, e);
      env.rd_ok(ga("CTRL"), ctrl);
      if (ctrl[fv_regs_pkg::FV_CTRL_SOFT_RST_LSB]) begin
        seen_busy = 1'b1;
        if (!e) env.fail("CH_QOS read during soft reset completed without PSLVERR");
      end
    end
    if (ctrl[fv_regs_pkg::FV_CTRL_SOFT_RST_LSB])
      env.fail("CTRL.SOFT_RST still reads 1 after the polling limit");
    if (!seen_busy) env.note("soft reset completed before an access could be judged against it");
    check(ga("CTRL"), exp[ga("CTRL")], '1, "after soft reset: EN cleared, IRQ_EN and FME_EN kept");
    check_all_rw("after soft reset (register file keeps its values)");
    // Every core-domain register returns to its reset value (TIMER restarts: below)
    foreach (env.rm.regs[i]) begin
      reg_t rg = env.rm.regs[i];
      if (rg.dom != fv_venc_reg_model::DomCore || rg.name == "TIMER") continue;
      for (int unsigned c = 0; c < (rg.chan ? env.cfg.num_ch : 1); c++)
      check(env.rm.addr(rg, c), rg.rst, '1, "core register at its reset value after soft reset");
    end
    env.rd_ok(ga("TIMER"), v);
    check_tick(v, get("TIMER_PRESCALE").rst, c0 - 200, "TIMER restarted by soft reset");
    wr_ok(ga("CTRL"), get("CTRL").rst, "CTRL reset value");
    exp[ga("CTRL")] = get("CTRL").rst & get("CTRL").rwmask;
  endtask

  task automatic check_axi_quiet();
    if (env.mem.monitor.n_rd != 0 || env.mem.monitor.n_wr != 0)
      env.fail($sformatf(
               "AXI traffic without any descriptor: %0d reads, %0d writes",
               env.mem.monitor.n_rd,
               env.mem.monitor.n_wr
               ));
  endtask

  task automatic section(string s);
    env.apb.driver.idle_min = 0;
    env.apb.driver.idle_max = $urandom_range(6);
    $display("%t %s: %s (APB idle gap 0 to %0d)", $time, name, s, env.apb.driver.idle_max);
  endtask

  task automatic run();
    $display("%s: starting (%s, %0d channels)", name, env.cfg.name, env.cfg.num_ch);
    fork
      env.watchdog(WatchdogCycles);
    join_none
    env.assert_resets();
    env.start();
    env.release_resets();
    model_reset();
    section("register description");
    if (env.rm.msgs.size() == 0)
      env.note($sformatf(
               "%0d registers read from %s; the names of fv_regs.vh agree with it",
               env.rm.regs.size(),
               env.rm.path
               ));
    section("reset values");
    check_reset_values();
    section("unmapped addresses");
    check_unmapped();
    section("read-only registers");
    check_ro_writes();
    section("RW masks");
    check_rw_masks();
    section("byte strobes and the full rule");
    check_pstrb();
    section("legal ranges");
    check_ranges();
    section("channel enable and lock");
    check_enable_lock();
    section("interrupts");
    check_interrupts();
    section("abort of idle channels");
    check_abort_idle();
    section("timer");
    check_timer();
    section("soft reset");
    check_soft_reset();
    check_axi_quiet();
    $display("%t %s: %0d accesses, %0d local and %0d crossing checked, at most %0d wait states",
             $time, name, env.n_access, n_local, n_cross, env.max_wait_seen);
    if (n_local == 0 || n_cross == 0) env.fail("no access completed without PSLVERR");
    if (env.rm.flip_bit >= 0) begin
      if (flip_expect && flip_hits == 0)
        env.fail("+fv_flip_rst: the flipped reset expectation was not detected");
      if (!flip_expect)
        env.note($sformatf(
                 "+fv_flip_rst inverted the expectation of bit %0d at 0x%08h",
                 env.rm.flip_bit,
                 env.rm.flip_addr
                 ));
    end
    env.finish();
  endtask

endclass
