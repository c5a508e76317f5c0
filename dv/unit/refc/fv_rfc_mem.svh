// fv_rfc_mem: memory-port responder of the FILL client (doc/interfaces.rst, Memory-port client
// interface) and the fill checks. Read requests are taken with random back-pressure; the data
// of each request returns in request order after a random latency, exactly LEN + 1 beats with
// random gaps between them, r_last on the final beat, valid and data held until r_ready. A
// request of a tag whose abort bit is set when it is taken completes as mem completes it
// locally (zero data, FV_MRSP_DROP); one taken earlier whose tag is aborted when its data is
// due completes so with probability one half (mem had not issued it). Checks: every request
// one 256-byte tile of the FILL client (LEN, CLI, TAGV, channel and tag of its frame, no 4 KB
// crossing), inside the reference frame's tiles and equal to the next read of the fill order
// of doc/belt.rst (Fill order and look-ahead); an aborted frame's columns may be missing whole
// (doc/refc.rst, Abort); the fill rule for every column read; one rfc_sch_fill event per
// request, with its tag, in the cycle of the request's transfer (doc/refc.rst, Ports).
// sample() reads the signals before a rising edge, drive() sets them for the next cycle.
class fv_rfc_mem;
  virtual fv_rfc_if vif;
  fv_rfc_seg segs[$];  // segments of P and B frames in event order
  int seg_ptr;
  // Requests taken, in order
  longint rd_addr[$];
  longint rd_due[$];  // cycle from which its first beat may be offered
  bit rd_drop[$];
  fv_rfc_seg rd_seg[$];
  int rd_col[$];
  int beat;  // next beat of the head request
  bit r_on;  // a beat is offered
  // Fill events expected
  int ev_tag[$];
  longint ev_cyc[$];
  // Settings
  int ar_ready_pct = 70;
  int lat_min = 2;
  int lat_max = 40;
  int gap_pct = 20;
  // Counts
  int n_ar;
  int n_beats;
  int n_drop;
  int n_ar_abort;  // requests taken with their tag's abort bit set
  longint min_slack = 1000;  // least ring positions the fill rule left at a read

  function new(virtual fv_rfc_if vif);
    this.vif = vif;
  endfunction

  function void set_ideal(bit ideal);
    ar_ready_pct = ideal ? 100 : 70;
    lat_min      = ideal ? 0 : 2;
    lat_max      = ideal ? 0 : 40;
    gap_pct      = ideal ? 0 : 20;
  endfunction

  // A fill read of the tag is in flight
  function bit reading(int tag);
    foreach (rd_seg[i]) if (rd_seg[i].pic.tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Appends a segment of a P or B frame to the fill order and gives it its ring positions
  function void add_seg(fv_rfc_seg seg);
    int n = seg.pic.w_mb + 2 * GEO_K[seg.kb];
    seg.base = ring_next;
    ring_next += longint'(n);
    segs.push_back(seg);
  endfunction

  // Reset in the middle of traffic: the fill order and the reads in flight are dropped
  function void flush();
    segs.delete();
    seg_ptr = 0;
    rd_addr.delete();
    rd_due.delete();
    rd_drop.delete();
    rd_seg.delete();
    rd_col.delete();
    beat = 0;
    r_on = 1'b0;
    ev_tag.delete();
    ev_cyc.delete();
    ring_next = 0;
    ring_lpos = 0;
    vif.r_valid <= 1'b0;
    vif.r_last  <= 1'b0;
  endfunction

  function bit busy();
    return rd_addr.size() != 0 || ev_tag.size() != 0;
  endfunction

  function bit col_start(fv_rfc_seg s, int j);
    return j == 0 || s.exp_col[j] != s.exp_col[j-1];
  endfunction

  // Matches a request with the fill order; returns 0 when it is not the next expected read
  function bit match(longint addr, int tag, int ch, output fv_rfc_seg seg, output int col);
    while (seg_ptr < segs.size()) begin
      fv_rfc_seg s = segs[seg_ptr];
      int        j = s.exp_ptr;
      if (j < s.exp_addr.size() && s.exp_addr[j] == addr && s.pic.tag == tag &&
          s.pic.ch == ch) begin
        seg = s;
        col = s.exp_col[j];
        s.exp_ptr++;
        if (s.reads_complete()) seg_ptr++;
        return 1;
      end
      if (!s.pic.aborted || !col_start(s, j)) return 0;
      // Aborted frame: columns admitted with the abort bit set issue no read
      for (int k = j + 1; k < s.exp_addr.size(); k++) begin
        if (col_start(s, k) && s.exp_addr[k] == addr && s.pic.tag == tag) begin
          seg       = s;
          col       = s.exp_col[k];
          s.exp_ptr = k + 1;
          if (s.reads_complete()) seg_ptr++;
          return 1;
        end
      end
      s.exp_ptr = s.exp_addr.size();
      seg_ptr++;
    end
    return 0;
  endfunction

  function void take_ar(longint cyc);
    logic      [FV_MRQ_W-1:0] d = vif.ar_data;
    longint                   addr = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    int                       len = int'(d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]);
    int                       ch = int'(d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]);
    int                       tag = int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
    bit                       tagv = d[FV_MRQ_TAGV_LSB];
    int                       cli = int'(d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]);
    fv_rfc_seg                seg;
    int                       col;
    longint                   due;
    longint                   q;
    n_ar++;
    if (len != FV_TILE_Y_BEATS - 1 || cli != int'(FV_CLI_FILL) || !tagv) begin
      fv_ut_report::error($sformatf(
                          "fill read 0x%0h: LEN %0d CLI %0d TAGV %0d", addr, len, cli, tagv));
    end
    if (addr % 256 != 0 || (addr % 4096) + 256 > 4096) begin
      fv_ut_report::error($sformatf("fill read 0x%0h not one aligned tile (4 KB rule)", addr));
    end
    if (!match(addr, tag, ch, seg, col)) begin
      string exp = "none";
      if (seg_ptr < segs.size() && segs[seg_ptr].exp_ptr < segs[seg_ptr].exp_addr.size()) begin
        exp = $sformatf(
          "0x%0h (segment %0d column %0d)",
          segs[seg_ptr].exp_addr[segs[seg_ptr].exp_ptr],
          seg_ptr,
          segs[seg_ptr].exp_col[segs[seg_ptr].exp_ptr]
        );
      end
      fv_ut_report::fail(
        $sformatf(
        "fill read 0x%0h tag %0d ch %0d out of fill order, expected %s", addr, tag, ch, exp));
    end
    if (!seg.pic.refs[0].holds(addr) && !(seg.nl == 2 && seg.pic.refs[1].holds(addr))) begin
      fv_ut_report::error($sformatf("fill read 0x%0h outside the reference tiles", addr));
    end
    due = cyc + longint'($urandom_range(lat_min, lat_max));
    if (rd_due.size() != 0 && rd_due[$] > due) due = rd_due[$];
    rd_addr.push_back(addr);
    rd_due.push_back(due);
    rd_drop.push_back(vif.abort_tag[tag]);
    rd_seg.push_back(seg);
    rd_col.push_back(col);
    seg.col_taken[col]++;
    // Fill rule (doc/belt.rst): position q is written only when q - NTC < L_pos; the read of a
    // column follows its admission, and L_pos never decreases
    q = seg.base + longint'(GEO_K[seg.kb]) + longint'(col);
    if (ring_lpos + longint'(GEO_NTC[seg.kb]) - 1 - q < min_slack) begin
      min_slack = ring_lpos + longint'(GEO_NTC[seg.kb]) - 1 - q;
    end
    if (q - longint'(GEO_NTC[seg.kb]) >= ring_lpos) begin
      fv_ut_report::error($sformatf(
                          "fill rule: segment %0d column %0d (ring position %0d) %s %0d",
                          seg.idx,
                          col,
                          q,
                          "read with the left bound at",
                          ring_lpos
                          ));
    end
    fill_seg_latest = seg.idx;
    if (vif.abort_tag[tag]) begin
      n_drop++;
      n_ar_abort++;
    end
    ev_tag.push_back(tag);
    ev_cyc.push_back(cyc);
  endfunction

  function void take_beat(longint cyc);
    fv_rfc_seg s = rd_seg[0];
    int        c = rd_col[0];
    n_beats++;
    if (beat == 0 && s.col_beat0[c] < 0) s.col_beat0[c] = cyc;
    if (beat == FV_TILE_Y_BEATS - 1) begin
      s.col_done[c]++;
      if (s.idx > fill_wr_seg_latest) fill_wr_seg_latest = s.idx;
      void'(rd_addr.pop_front());
      void'(rd_due.pop_front());
      void'(rd_drop.pop_front());
      void'(rd_seg.pop_front());
      void'(rd_col.pop_front());
      beat = 0;
    end else begin
      beat++;
    end
  endfunction

  task sample (longint cyc);
    if (vif.ar_valid && vif.ar_ready) take_ar(cyc);
    if (vif.r_valid && vif.r_ready) begin
      take_beat(cyc);
      r_on = 1'b0;
    end
    if (vif.fill_valid) begin
      if (ev_tag.size() == 0) begin
        fv_ut_report::error("rfc_sch_fill event without a fill read");
      end else begin
        if (int'(vif.fill_tag) != ev_tag[0] || cyc != ev_cyc[0]) begin
          fv_ut_report::error($sformatf(
                              "rfc_sch_fill tag %0d at cycle %0d, read tag %0d at %0d",
                              vif.fill_tag,
                              cyc,
                              ev_tag[0],
                              ev_cyc[0]
                              ));
        end
        void'(ev_tag.pop_front());
        void'(ev_cyc.pop_front());
      end
    end
    if (ev_cyc.size() != 0 && cyc > ev_cyc[0]) begin
      fv_ut_report::error($sformatf("no rfc_sch_fill event for the read of cycle %0d", ev_cyc[0]));
      void'(ev_tag.pop_front());
      void'(ev_cyc.pop_front());
    end
  endtask

  task drive(longint cyc);
    vif.ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);
    if (r_on) return;  // the offered beat is held until taken
    if (rd_addr.size() != 0 && cyc + 1 >= rd_due[0] && $urandom_range(0, 99) >= gap_pct) begin
      logic      [FV_MEM_DATA_W-1:0] d = '0;
      fv_rfc_ref                     rf;
      longint                        a = rd_addr[0] + FV_MEM_BEAT_B * beat;
      if (beat == 0 && !rd_drop[0] && vif.abort_tag[rd_seg[0].pic.tag] && $urandom_range(
          0, 1
        ) == 0) begin
        rd_drop[0] = 1'b1;
        n_drop++;
      end
      rf = rd_seg[0].pic.refs[0].holds(a) ? rd_seg[0].pic.refs[0] : rd_seg[0].pic.refs[1];
      if (!rd_drop[0] && rf != null && rf.holds(a)) begin
        for (int b = 0; b < FV_MEM_BEAT_B; b++) d[8*b+:8] = rf.mem_byte(a + longint'(b));
      end
      vif.r_valid <= 1'b1;
      vif.r_data  <= d;
      vif.r_last  <= (beat == FV_TILE_Y_BEATS - 1);
      vif.r_resp  <= rd_drop[0] ? FV_MRSP_DROP : FV_MRSP_OKAY;
      r_on = 1'b1;
    end else begin
      vif.r_valid <= 1'b0;
      vif.r_last  <= 1'b0;
    end
  endtask
endclass
