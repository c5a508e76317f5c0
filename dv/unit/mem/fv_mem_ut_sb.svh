// fv_mem_ut_sb: scoreboard of the memory-port unit test. It judges every completed client
// request against the interface's rules (doc/interfaces.rst, memory-port client interface;
// abort, status and frame done) and the testbench's reference image:
// - A request completed locally (FV_MRSP_DROP) must have TAGV = 1 and its frame aborted before
//   its completion, or have completed during the soft-reset drain (any TAGV); a read so completed has every beat DROP with zero data. It must never have
//   reached AXI: every burst the AXI monitor saw is matched to exactly one request that
//   completed with an AXI response, and none may be left over when the port is idle.
// - A request accepted while sch_abort[TAG] or sch_drain was already set must complete with
//   DROP. During the drain a write burst issued before it may end on AXI with a run of beats
//   whose WSTRB is all zero (doc/mem.rst, soft-reset drain): the beats before it must match,
//   and only they are applied to the image.
// - Any other request matches an AXI burst of its client's ID with its address and length
//   (writes: the same data and strobes). A write's response is the AXI response (OKAY,
//   SLVERR, DECERR). A read beat's response is the AXI response of that beat up to the
//   burst's first error beat and that error's code on every later beat (doc/mem.rst, error
//   routing). The AXI responses must be the memory model's for that address (error windows;
//   in a beat-error window at least one error beat). Read data of OKAY beats equals the
//   reference image; an OKAY write is applied to the image. A read or write error adds one
//   error burst to the model of doc/mem.rst, error routing (client, channel, tag, TAGV,
//   direction, first error code, start address), reconciled when the port is idle: every
//   report is one of the error bursts; every tag with tagged error bursts since its release
//   has exactly one report and every channel with untagged error bursts at least one; the
//   bursts not reported equal the merged-event count's increase.
// Findings go to ctx.flag under the checker names rdata, wdata, axi_match, err_resp, drop and
// err_report; the deliberate breaks of those checkers (ctx.brk) are applied here: a wrong
// expected read byte (rdata) or write byte (wdata) on the ctx.brk_at-th checked beat or write,
// FILL reads looked up under CFETCH's ID (axi_match), each beat's own AXI code expected after a
// burst's first error beat (err_resp), expected report addresses one beat off (err_report).
class fv_mem_ut_sb;

  typedef fv_axi_pkg::fv_axi_monitor#(FV_MEM_DATA_W, FV_MEM_ADDR_W, CFG_AXI_ID_W) monitor_t;
  typedef fv_mem_ut_axi_slave#(FV_MEM_DATA_W, FV_MEM_ADDR_W, CFG_AXI_ID_W) slave_t;

  fv_mem_ut_ctx ctx;
  fv_mem_ut_ref ref_img;
  monitor_t mon;
  slave_t slave;  // set by the environment: the beat-error windows
  string exp_reports[$];
  int unsigned exp_tag[$];  // fields of each error burst, parallel to exp_reports
  bit exp_tagv[$];
  int unsigned exp_ch[$];
  int unsigned n_wr_drained;  // writes that ended on AXI with WSTRB zero beats (drain)
  // Statistics (per phase: cleared by clear_stats)
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_rd_drop;
  int unsigned n_wr_drop;
  int unsigned n_rd_err;
  int unsigned n_rd_err_mid;  // read errors whose first error beat is not beat 0
  int unsigned n_wr_err;
  int unsigned n_rd_beats_checked;
  int unsigned n_rd_dut_written;  // reads of a page written earlier through mem
  int unsigned n_done_port_rd[UtNumRd];
  int unsigned n_other_after_abort;  // other frames' requests done after the error abort
  int unsigned n_drop_lat;  // DROP reads with no earlier burst pending: latency measured
  longint unsigned drop_lat_min;
  longint unsigned drop_lat_max;
  // Deliberate breaks: running counts of checked read beats and compared writes
  int unsigned beats_checked_total;
  int unsigned writes_compared_total;
  int unsigned n_data_mismatch;

  function new(fv_mem_ut_ctx ctx, fv_mem_ut_ref ref_img, monitor_t mon);
    this.ctx              = ctx;
    this.ref_img          = ref_img;
    this.mon              = mon;
    beats_checked_total   = 0;
    writes_compared_total = 0;
    n_data_mismatch       = 0;
    clear_stats();
  endfunction

  function void clear_stats();
    n_rd               = 0;
    n_wr               = 0;
    n_rd_drop          = 0;
    n_wr_drop          = 0;
    n_rd_err           = 0;
    n_rd_err_mid       = 0;
    n_wr_err           = 0;
    n_rd_beats_checked = 0;
    n_rd_dut_written   = 0;
    foreach (n_done_port_rd[i]) n_done_port_rd[i] = 0;
    n_other_after_abort = 0;
    n_drop_lat          = 0;
    drop_lat_min        = 0;
    drop_lat_max        = 0;
    n_wr_drained        = 0;
  endfunction

  static function bit [1:0] map_resp(bit [1:0] axi_resp);
    case (axi_resp)
      fv_axi_pkg::FV_AXI_RESP_SLVERR: return FV_MRSP_SLVERR;
      fv_axi_pkg::FV_AXI_RESP_DECERR: return FV_MRSP_DECERR;
      default:                        return FV_MRSP_OKAY;
    endcase
  endfunction

  // Response the memory model gives a burst over the request's bytes (error windows)
  function bit [1:0] window_resp(fv_mem_ut_req r);
    return map_resp(ctx.mem_cfg.window_resp(r.addr, r.end_addr() - 1, r.is_write));
  endfunction

  // Oldest AXI burst of the request's ID with its address and length, removed from the list.
  function fv_axi_pkg::fv_axi_txn take_axi(ref fv_axi_pkg::fv_axi_txn q[$], input fv_mem_ut_req r);
    int unsigned id = r.cli;
    if (ctx.is_brk("axi_match") && !r.is_write && r.cli == CliFill) id = CliCfetch;
    foreach (q[i]) begin
      if (q[i].id == id && q[i].addr == r.addr && q[i].len == r.len) begin
        fv_axi_pkg::fv_axi_txn t = q[i];
        q.delete(i);
        return t;
      end
    end
    return null;
  endfunction

  // Common rules of a local completion.
  function void check_drop(fv_mem_ut_req r);
    if (ctx.drain_cycle != 0 && r.t_done >= ctx.drain_cycle) return;  // soft-reset drain
    if (!r.tagv) ctx.flag("drop", {r.to_string(), ": completed with DROP although TAGV = 0"});
    else if (!ctx.tag_aborted_before(r.tag, r.t_done))
      ctx.flag("drop", $sformatf(
               "%s: completed with DROP but sch_abort[%0d] was not set", r.to_string(), r.tag));
  endfunction

  function void add_report(fv_mem_ut_req r, bit [1:0] resp);
    longint unsigned addr = r.addr;
    if (ctx.is_brk("err_report")) addr += longint'(UtBeatB);
    exp_reports.push_back(fv_mem_ut_sch::key(r.cli, r.ch, r.tag, r.tagv, r.is_write, resp, addr));
    exp_tag.push_back(r.tagv ? r.tag : 0);
    exp_cli.push_back(r.cli);
    exp_tagv.push_back(r.tagv);
    exp_ch.push_back(r.ch);
  endfunction

  // Requests of frames other than the error tag's, accepted after that frame was aborted
  function void count_other(fv_mem_ut_req r);
    int t = ctx.err_tag;
    if (t < 0 || !ctx.abort[t] || r.t_accept <= ctx.abort_cycle[t]) return;
    if (!(r.tagv && int'(r.tag) == t)) n_other_after_abort++;
  endfunction

  function void read_done(fv_mem_ut_req r);
    bit                          all_drop = 1'b1;
    bit                          any_drop = 1'b0;
    bit                    [1:0] exp_resp;
    bit                    [1:0] first_err;
    fv_axi_pkg::fv_axi_txn       t;
    n_rd++;
    n_done_port_rd[r.port]++;
    count_other(r);
    foreach (r.rresp[i]) begin
      if (r.rresp[i] == FV_MRSP_DROP) any_drop = 1'b1;
      else all_drop = 1'b0;
    end
    ref_img.unlock(r.page_key, 1'b0);
    if (any_drop && !all_drop) ctx.flag("drop", {r.to_string(), ": DROP on some beats only"});
    if (all_drop) begin
      n_rd_drop++;
      check_drop(r);
      // doc/mem.rst, latency: a read of an aborted frame offers its first beat 2 core edges
      // after its AR transfer when no earlier burst of the client is pending; counted here as
      // sampling edges after the transfer edge.
      if (r.alone_at_accept && r.abort_at_accept) begin
        longint unsigned lat = r.t_first_valid - r.t_accept;
        n_drop_lat++;
        if (lat > drop_lat_max) drop_lat_max = lat;
        if (lat < drop_lat_min || drop_lat_min == 0) drop_lat_min = lat;
      end
      foreach (r.rdata[i]) begin
        if (r.rdata[i] != 8'h00) begin
          ctx.flag("drop", $sformatf(
                   "%s: DROP beat %0d with non-zero data", r.to_string(), i / UtBeatB));
          break;
        end
      end
      return;
    end
    if (r.drain_at_accept)
      ctx.flag("drain", {r.to_string(), ": accepted during the drain but not completed with DROP"});
    if (r.abort_at_accept)
      ctx.flag(
        "drop", $sformatf(
        "%s: accepted with sch_abort[%0d] set but not completed with DROP", r.to_string(), r.tag));
    t = take_axi(mon.rd_done, r);
    if (t == null) begin
      ctx.flag("axi_match", {
               r.to_string(), ": completed with an AXI response but no such AXI read seen"});
      return;
    end
    exp_resp = window_resp(r);
    if (ref_img.dut_written.exists(r.page_key)) n_rd_dut_written++;
    if (t.resp.size() != r.beats()) begin
      ctx.flag("axi_match", $sformatf("%s: %0d beats on AXI R", r.to_string(), t.resp.size()));
      return;
    end
    // The memory model's answer: a whole-burst error window, else a beat-error window.
    if (slave.beat_window_resp(
        r.addr, r.end_addr() - 1
      ) != fv_axi_pkg::FV_AXI_RESP_OKAY && exp_resp == FV_MRSP_OKAY) begin
      if (t.worst_resp() < fv_axi_pkg::FV_AXI_RESP_SLVERR)
        ctx.flag("err_resp", {r.to_string(), ": no error beat on AXI in a beat-error window"});
    end else begin
      foreach (t.resp[b]) begin
        if (map_resp(t.resp[b]) != exp_resp)
          ctx.flag("err_resp", $sformatf(
                   "%s: AXI beat %0d response %0d, the model's is %0d",
                   r.to_string(),
                   b,
                   map_resp(
                     t.resp[b]
                   ),
                   exp_resp
                   ));
      end
    end
    first_err = FV_MRSP_OKAY;
    for (int unsigned b = 0; b < r.beats(); b++) begin
      bit [1:0] axi_resp = map_resp(t.resp[b]);
      bit [1:0] exp_b;
      if (first_err == FV_MRSP_OKAY && axi_resp != FV_MRSP_OKAY) begin
        first_err = axi_resp;
        if (b != 0) n_rd_err_mid++;
      end
      exp_b = (first_err != FV_MRSP_OKAY) ? first_err : FV_MRSP_OKAY;
      // Deliberate break: the rule "every later beat carries the first error's code" replaced
      // by the AXI beat's own code
      if (ctx.is_brk("err_resp") && first_err != FV_MRSP_OKAY) exp_b = axi_resp;
      if (r.rresp[b] != exp_b)
        ctx.flag("err_resp", $sformatf(
                 "%s: beat %0d response %0d, expected %0d (AXI gave %0d)",
                 r.to_string(),
                 b,
                 r.rresp[b],
                 exp_b,
                 axi_resp
                 ));
      if (r.rresp[b] == FV_MRSP_OKAY && exp_b == FV_MRSP_OKAY) begin
        bit mism = 1'b0;
        bit corrupt;
        beats_checked_total++;
        n_rd_beats_checked++;
        corrupt = ctx.is_brk("rdata") && beats_checked_total == ctx.brk_at;
        for (int unsigned j = 0; j < UtBeatB; j++) begin
          longint unsigned       a = r.addr + longint'(b) * UtBeatB + longint'(j);
          bit              [7:0] e = ref_img.expect_byte(a);
          if (corrupt && j == 0) e ^= 8'h01;  // deliberately wrong expectation
          if (r.rdata[b*UtBeatB+j] != e && !mism) begin
            string msg = $sformatf(
              "%s: beat %0d byte %0d (0x%0h) read 0x%02h, expected 0x%02h",
              r.to_string(),
              b,
              j,
              a,
              r.rdata[b*UtBeatB+j],
              e
            );
            mism = 1'b1;
            n_data_mismatch++;
            // Only the corrupted beat counts as the broken checker's catch
            if (corrupt) ctx.flag("rdata", msg);
            else ctx.fail({"[rdata] ", msg});
          end
        end
      end
    end
    if (first_err != FV_MRSP_OKAY) begin
      n_rd_err++;
      add_report(r, first_err);
    end
  endfunction

  function void write_done(fv_mem_ut_req r);
    fv_axi_pkg::fv_axi_txn       t;
    bit                    [1:0] exp_resp;
    n_wr++;
    count_other(r);
    ref_img.unlock(r.page_key, 1'b1);
    if (r.bresp == FV_MRSP_DROP) begin
      n_wr_drop++;
      check_drop(r);
      return;
    end
    if (r.drain_at_accept)
      ctx.flag("drain", {r.to_string(), ": accepted during the drain but not completed with DROP"});
    if (r.abort_at_accept)
      ctx.flag(
        "drop", $sformatf(
        "%s: accepted with sch_abort[%0d] set but not completed with DROP", r.to_string(), r.tag));
    t = take_axi(mon.wr_done, r);
    if (t == null) begin
      ctx.flag("axi_match", {
               r.to_string(), ": completed with an AXI response but no such AXI write seen"});
      return;
    end
    writes_compared_total++;
    if (t.data.size() != r.wdata.size())
      ctx.fail(
        $sformatf(
        "[wdata] %s: %0d bytes on AXI W, %0d sent", r.to_string(), t.data.size(), r.wdata.size()));
    else begin
      // Deliberate break: one strobed byte of the ctx.brk_at-th compared write expected wrong
      int          corrupt_i = -1;
      int unsigned nb = r.wdata.size() / UtBeatB;
      int unsigned k_zero = nb;  // first beat of a WSTRB-zero run that ends the burst
      bit          drained = 1'b0;
      if (ctx.drain_cycle != 0 && r.t_done >= ctx.drain_cycle) begin
        for (int b = int'(nb) - 1; b >= 0; b--) begin
          bit z = 1'b1;
          for (int unsigned j = 0; j < UtBeatB; j++) if (t.strb[b*UtBeatB+j]) z = 1'b0;
          if (!z) break;
          k_zero = b;
        end
        for (int unsigned i = k_zero * UtBeatB; i < r.wdata.size(); i++)
        if (r.wstrb[i]) drained = 1'b1;
        if (!drained) k_zero = nb;
      end
      if (ctx.is_brk("wdata") && writes_compared_total == ctx.brk_at)
        foreach (r.wstrb[i]) if (r.wstrb[i] && corrupt_i < 0) corrupt_i = i;
      if (drained) begin
        // The drained beats carry no byte: only the beats before them reach memory.
        n_wr_drained++;
        for (int unsigned i = k_zero * UtBeatB; i < r.wdata.size(); i++) r.wstrb[i] = 1'b0;
      end
      for (int unsigned i = 0; i < r.wdata.size(); i++) begin
        bit [7:0] e = r.wdata[i];
        if (int'(i) == corrupt_i) e ^= 8'h80;
        if (t.strb[i] != r.wstrb[i] || (r.wstrb[i] && t.data[i] != e)) begin
          string msg = $sformatf(
            "%s: AXI W byte %0d strobe %0d data 0x%02h, sent %0d 0x%02h",
            r.to_string(),
            i,
            t.strb[i],
            t.data[i],
            r.wstrb[i],
            e
          );
          if (int'(i) == corrupt_i) ctx.flag("wdata", msg);
          else ctx.fail({"[wdata] ", msg});
          break;
        end
      end
    end
    exp_resp = window_resp(r);
    if (r.bresp != map_resp(t.resp[0]))
      ctx.flag("err_resp", $sformatf(
               "%s: response %0d, AXI gave %0d", r.to_string(), r.bresp, map_resp(t.resp[0])));
    if (r.bresp != exp_resp)
      ctx.flag("err_resp", $sformatf(
               "%s: response %0d, expected %0d", r.to_string(), r.bresp, exp_resp));
    if (r.bresp == FV_MRSP_OKAY) ref_img.apply_write(r);
    else begin
      n_wr_err++;
      add_report(r, r.bresp);
    end
  endfunction

  bit tag_err_seen[FV_TAG_N];  // the last reconciliation's tags with tagged error bursts
  bit [FV_NUM_CLI-1:0] tag_err_cli[FV_TAG_N];  // and the clients of those bursts
  int unsigned exp_cli[$];  // client of each error burst, parallel to exp_reports

  function void clear_expected();
    exp_reports.delete();
    exp_tag.delete();
    exp_tagv.delete();
    exp_ch.delete();
    exp_cli.delete();
  endfunction

  // With the port idle: no AXI burst left unmatched, and the reports reconciled.
  function void check_idle(fv_mem_ut_sch sch, int unsigned merged_delta, string phase);
    foreach (mon.rd_done[i]) begin
      ctx.flag("axi_match", $sformatf(
               "%s: AXI %s matches no request completed with AXI", phase, mon.rd_done[i].to_string()
               ));
    end
    foreach (mon.wr_done[i]) begin
      ctx.flag("axi_match", $sformatf(
               "%s: AXI %s matches no request completed with AXI", phase, mon.wr_done[i].to_string()
               ));
    end
    mon.rd_done.delete();
    mon.wr_done.delete();
    // Error routing model (doc/mem.rst): reports are error bursts; per tag lifetime exactly
    // one report for a tag with tagged error bursts; per channel at least one report for
    // untagged error bursts; the rest are merged.
    begin
      int unsigned n_tag_err[  FV_TAG_N];
      int unsigned n_tag_rep[  FV_TAG_N];
      int unsigned n_ch_err [CFG_NUM_CH];
      int unsigned n_ch_rep [CFG_NUM_CH];
      foreach (n_tag_err[t]) begin
        n_tag_err[t] = 0;
        n_tag_rep[t] = 0;
      end
      foreach (n_ch_err[c]) begin
        n_ch_err[c] = 0;
        n_ch_rep[c] = 0;
      end
      foreach (tag_err_cli[t]) tag_err_cli[t] = '0;
      foreach (exp_reports[j]) begin
        if (exp_tagv[j]) begin
          n_tag_err[exp_tag[j]]++;
          tag_err_cli[exp_tag[j]][exp_cli[j]] = 1'b1;
        end else n_ch_err[exp_ch[j]]++;
      end
      foreach (sch.reports[i]) begin
        int k = -1;
        foreach (exp_reports[j]) begin
          if (exp_reports[j] == sch.reports[i]) begin
            k = j;
            break;
          end
        end
        if (k < 0)
          ctx.flag("err_report", $sformatf("%s: report of no error burst: %s", phase, sch.reports[i]
                   ));
        else begin
          exp_reports.delete(k);
          exp_tag.delete(k);
          exp_tagv.delete(k);
          exp_ch.delete(k);
          exp_cli.delete(k);
        end
        if (sch.report_tagv[i]) n_tag_rep[sch.report_tag[i]]++;
        else if (sch.report_ch[i] < CFG_NUM_CH) n_ch_rep[sch.report_ch[i]]++;
      end
      foreach (n_tag_err[t]) begin
        if ((n_tag_err[t] != 0 && n_tag_rep[t] != 1) || (n_tag_err[t] == 0 && n_tag_rep[t] != 0))
          ctx.flag("err_report", $sformatf(
                   "%s: tag %0d: %0d tagged error bursts, %0d reports (expected %0d)",
                   phase,
                   t,
                   n_tag_err[t],
                   n_tag_rep[t],
                   (n_tag_err[t] != 0) ? 1 : 0
                   ));
      end
      foreach (n_ch_err[c]) begin
        if (n_ch_err[c] != 0 && n_ch_rep[c] == 0)
          ctx.flag("err_report", $sformatf(
                   "%s: channel %0d: %0d untagged error bursts and no report", phase, c, n_ch_err[c]
                   ));
      end
      foreach (n_tag_err[t]) tag_err_seen[t] = (n_tag_err[t] != 0);
    end
    if (exp_reports.size() != merged_delta) begin
      ctx.flag("err_report", $sformatf(
               "%s: %0d error bursts not reported, merged-event count rose by %0d",
               phase,
               exp_reports.size(),
               merged_delta
               ));
      foreach (exp_reports[i]) if (i < 4) $display("  not reported: %s", exp_reports[i]);
    end
    clear_expected();
    sch.clear_reports();
  endfunction

endclass
