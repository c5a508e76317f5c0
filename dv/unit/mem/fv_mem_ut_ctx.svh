// fv_mem_ut_ctx: state shared by the components of the memory-port unit test: the cycle
// counters of both clocks, the error count, the knobs of the current traffic phase (gaps,
// backpressure, burst lengths, request quotas, the tags each client uses, error pages), the
// channel register values and abort bits that the scheduler model drives, and the address map.
// Address map: window w (4 MB, 64 pages of 4 KB) at Base + w * 4 MB. Windows 0 to FV_TAG_N - 1
// belong to the frames of tags 0 to FV_TAG_N - 1 (channel frame_ch[tag]); window FV_TAG_N + ch
// holds the untagged (TAGV = 0) descriptor traffic of channel ch. Pages ErrPage0 and up of a
// window are the error pages used when the phase enables them. Every checker reports through
// flag(checker, message), which counts a finding of the deliberately broken checker (+fv_break)
// as caught and any other finding as an error.
class fv_mem_ut_ctx;

  localparam longint unsigned Base = 64'h9A_5000_0000;  // above 4 GB: 40-bit addresses
  localparam longint unsigned WinBytes = 64'h40_0000;
  localparam int unsigned PagesPerWin = 64;
  localparam int unsigned ErrPage0 = 56;
  localparam int unsigned NumWin = FV_TAG_N + CFG_NUM_CH;

  string name;
  int unsigned errors;
  longint unsigned core_cycle;
  longint unsigned axi_cycle;
  fv_axi_pkg::fv_axi_mem_cfg mem_cfg;

  // Phase knobs (percentages per cycle)
  int unsigned ar_gap_pct;
  int unsigned aw_gap_pct;
  int unsigned w_gap_pct;
  int unsigned r_ready_pct;
  int unsigned err_ready_pct;
  int unsigned len_min;  // beats
  int unsigned len_max;
  int unsigned rd_quota[UtNumRd];  // requests still to generate per port
  int unsigned wr_quota[UtNumWr];
  longint unsigned gen_stop_cycle;  // with quota_unlimited: generate until this core cycle
  bit rd_unlimited[UtNumRd];
  bit wr_unlimited[UtNumWr];
  int unsigned rd_tags[UtNumRd][$];  // tags a port's requests use (TAGV = 1)
  int unsigned wr_tags[UtNumWr][$];
  int unsigned untagged_pct;  // desc port: share of TAGV = 0 requests
  int unsigned untagged_ch[$];  // channels of the untagged requests
  int err_tag;  // tag whose window has error pages, -1 for none
  int err_tag2;  // a second tag with error pages, -1 for none
  int err_port;  // with err_all: the one port whose requests meet error pages, -1 for all
  bit err_port_wr;  // direction of err_port
  bit err_all;  // every window has error pages
  int err_untagged_ch;  // channel whose untagged window has error pages, -1 for none
  int unsigned err_page_pct;  // share of the error-window requests that go to error pages
  int stall_rd_port;  // read port holding r_ready low in [stall_from, stall_to)
  longint unsigned stall_from;
  longint unsigned stall_to;

  // Scheduler-side values (driven by fv_mem_ut_sch)
  int unsigned frame_ch[FV_TAG_N];
  bit [3:0] qos[CFG_NUM_CH];
  bit [15:0] rate[CFG_NUM_CH];
  bit [23:0] depth[CFG_NUM_CH];
  bit depth_wr_req[CFG_NUM_CH];
  bit abort[FV_TAG_N];
  bit tag_vld[FV_TAG_N];  // sch_tag_vld: the tag belongs to a frame (0 while it is released)
  bit drain;  // sch_drain (soft-reset drain)
  longint unsigned drain_cycle;  // first core cycle mem sees sch_drain, 0 outside the drain
  longint unsigned abort_cycle[FV_TAG_N];
  bit auto_abort;  // set sch_abort[tag] on a tagged error report
  int unsigned abort_delay_max;  // cycles from the report to sch_abort, at most

  // Write-slot observation for the reserved-credit case: cycle since which a write port's
  // request waits for its handshake (0: none waiting)
  longint unsigned aw_wait_since[UtNumWr];

  // Byte log of AXI requests (regulator measurement): core cycle, channel, bytes
  bit log_bytes;
  longint unsigned log_cycle[$];
  int unsigned log_ch[$];
  int unsigned log_bytes_n[$];

  // Largest return-buffer occupancy seen per read port (beats on AR not yet taken)
  int unsigned rbuf_max[UtNumRd];

  // Deliberate break (+fv_break=<checker>): one checker's expectation, or the stimulus it
  // judges, is made wrong on purpose (fv_mem_ut_test lists the checkers and their faults). That
  // checker's findings are counted in caught instead of errors; every other finding is still an
  // error, and the test passes only when the broken checker caught the fault.
  string brk;
  int unsigned caught;
  int unsigned brk_at;  // +fv_break_at=<n>: which checked beat or write the fault hits

  function new(string name, fv_axi_pkg::fv_axi_mem_cfg mem_cfg);
    this.name    = name;
    this.mem_cfg = mem_cfg;
    errors       = 0;
    core_cycle   = 0;
    axi_cycle    = 0;
    brk          = "";
    caught       = 0;
    brk_at       = 0;
    log_bytes    = 1'b0;
    auto_abort   = 1'b0;
    drain        = 1'b0;
    drain_cycle  = 0;
    for (int t = 0; t < FV_TAG_N; t++) begin
      frame_ch[t] = t % CFG_NUM_CH;
      tag_vld[t]  = 1'b1;
      abort[t]    = 1'b0;
    end
    for (int c = 0; c < CFG_NUM_CH; c++) begin
      qos[c]          = '0;
      rate[c]         = '0;
      depth[c]        = 24'h1000;
      depth_wr_req[c] = 1'b0;
    end
    foreach (aw_wait_since[i]) aw_wait_since[i] = 0;
    foreach (rbuf_max[i]) rbuf_max[i] = 0;
    set_default_knobs();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("%t ERROR %s: %s", $time, name, msg);
  endfunction

  function bit is_brk(string chk);
    return brk == chk;
  endfunction

  // A finding of checker chk: an error, or a caught fault when chk is the broken checker.
  function void flag(string chk, string msg);
    if (brk == chk) begin
      caught++;
      if (caught <= 4)
        $display("%t NOTE %s: broken checker %s caught the fault: %s", $time, name, chk, msg);
    end else fail({"[", chk, "] ", msg});
  endfunction

  function void set_default_knobs();
    ar_gap_pct      = 30;
    aw_gap_pct      = 30;
    w_gap_pct       = 25;
    r_ready_pct     = 70;
    err_ready_pct   = 80;
    len_min         = 1;
    len_max         = UtMaxBeats;
    gen_stop_cycle  = 0;
    untagged_pct    = 40;
    err_tag         = -1;
    err_tag2        = -1;
    abort_delay_max = 6;
    err_port        = -1;
    err_port_wr     = 1'b0;
    err_all         = 1'b0;
    err_untagged_ch = -1;
    err_page_pct    = 0;
    stall_rd_port   = -1;
    stall_from      = 0;
    stall_to        = 0;
    untagged_ch.delete();
    for (int c = 0; c < CFG_NUM_CH; c++) untagged_ch.push_back(c);
    for (int p = 0; p < UtNumRd; p++) begin
      rd_quota[p]     = 0;
      rd_unlimited[p] = 1'b0;
      rd_tags[p].delete();
      for (int t = 0; t < FV_TAG_N; t++) rd_tags[p].push_back(t);
    end
    for (int p = 0; p < UtNumWr; p++) begin
      wr_quota[p]     = 0;
      wr_unlimited[p] = 1'b0;
      wr_tags[p].delete();
      for (int t = 0; t < FV_TAG_N; t++) wr_tags[p].push_back(t);
    end
  endfunction

  // Address map
  function longint unsigned win_base(int unsigned w);
    return Base + longint'(w) * WinBytes;
  endfunction

  function longint unsigned page_addr(int unsigned w, int unsigned page);
    return win_base(w) + longint'(page) * 4096;
  endfunction

  function int unsigned win_of_addr(longint unsigned addr);
    if (addr < Base || addr >= Base + longint'(NumWin) * WinBytes) return NumWin;
    return int'((addr - Base) / WinBytes);
  endfunction

  // Channel of the traffic at addr (CFG_NUM_CH when outside every window)
  function int unsigned chan_of_addr(longint unsigned addr);
    int unsigned w = win_of_addr(addr);
    if (w >= NumWin) return CFG_NUM_CH;
    if (w < FV_TAG_N) return frame_ch[w];
    return w - FV_TAG_N;
  endfunction

  function bit tag_aborted_before(int unsigned tag, longint unsigned cycle);
    return abort[tag] && abort_cycle[tag] <= cycle;
  endfunction

  function bit gen_allowed(bit unlimited);
    return unlimited && core_cycle < gen_stop_cycle;
  endfunction

endclass
