// fv_vlc_pack_drv: drives the packer's pair stream and its row-begin and row-end record
// streams. Up to four rows are open at once, one per row context, and their MBs interleave as
// the rows of a group do: each MB is preceded by MBSEL of its context, a row's first MB by
// ROWBEG and its last by ROWEND; the records are offered in command order. Random gaps on all
// three streams; everything on offer is dropped at a reset.
class fv_vlc_pack_drv;
  virtual fv_vlc_pack_if        vif;
  fv_vlc_pack_sb                sb;
  int                           to_send;
  int                           started;
  int                           ended;
  local fv_vlc_pack_row         open_row[4];
  local int                     next_mb [4];
  local fv_vlc_pack_row::pair_t pq      [$];
  local fv_vlc_pack_row         rb_q    [$];
  local fv_vlc_pack_row         re_q    [$];
  local bit                     pr_busy;

  function new(virtual fv_vlc_pack_if vif, fv_vlc_pack_sb sb, int to_send);
    this.vif     = vif;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  local function fv_vlc_pack_row::pair_t cmd(int c, bit [31:0] code);
    fv_vlc_pack_row::pair_t p;
    p.cmd  = c;
    p.code = code;
    p.len  = 0;
    return p;
  endfunction

  // Next MB of a random open row (a new row on a free context while rows remain)
  local function void schedule();
    int             c = $urandom_range(0, 3);
    fv_vlc_pack_row r;
    if (open_row[c] == null) begin
      if (started >= to_send) begin
        for (int i = 0; i < 4; i++) if (open_row[i] != null) c = i;
        if (open_row[c] == null) return;
      end else begin
        r = new();
        r.make(started, c, $urandom_range(1, 12), $urandom_range(0, 7) == 0);
        started++;
        open_row[c] = r;
        next_mb[c]  = 0;
        pq.push_back(cmd(fv_vlc_pack_row::PK_MBSEL, 32'(c)));
        pq.push_back(cmd(fv_vlc_pack_row::PK_ROWBEG, 0));
        rb_q.push_back(r);
        sb.row_started(r);
      end
    end
    if (next_mb[c] > 0 || pq.size() == 0) pq.push_back(cmd(fv_vlc_pack_row::PK_MBSEL, 32'(c)));
    r = open_row[c];
    foreach (r.mbs[next_mb[c]][i]) pq.push_back(r.mbs[next_mb[c]][i]);
    sb.mb_scheduled(r, next_mb[c]);
    next_mb[c]++;
    if (next_mb[c] == r.mbs.size()) begin
      pq.push_back(cmd(fv_vlc_pack_row::PK_ROWEND, 0));
      re_q.push_back(r);
      sb.row_ended(r);
      ended++;
      open_row[c] = null;
    end
  endfunction

  function bit done();
    return started >= to_send && ended == started && pq.size() == 0 && !pr_busy;
  endfunction

  task run();
    vif.pr_valid <= 1'b0;
    vif.rb_valid <= 1'b0;
    vif.re_valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.pr_valid <= 1'b0;
        vif.rb_valid <= 1'b0;
        vif.re_valid <= 1'b0;
        pq.delete();
        rb_q.delete();
        re_q.delete();
        foreach (open_row[i]) open_row[i] = null;
        ended   = started;  // the open rows are dropped with the reset
        pr_busy = 0;
        continue;
      end
      // Pairs
      if (vif.pr_valid && vif.pr_ready) pr_busy = 0;
      if (!pr_busy) begin
        if (pq.size() == 0) schedule();
        if (pq.size() > 0 && $urandom_range(0, 99) >= 15) begin
          fv_vlc_pack_row::pair_t p = pq.pop_front();
          vif.pr_valid <= 1'b1;
          vif.pr_tag   <= 4'(p.cmd);
          vif.pr_code  <= p.code;
          vif.pr_len   <= 6'(p.len);
          pr_busy = 1;
        end else begin
          vif.pr_valid <= 1'b0;
        end
      end
      // Row-begin records
      if (vif.rb_valid && vif.rb_ready) void'(rb_q.pop_front());
      if (rb_q.size() > 0 && (vif.rb_valid || $urandom_range(0, 99) >= 30)) begin
        vif.rb_valid <= 1'b1;
        vif.rb_base  <= 40'(rb_q[0].base);
        vif.rb_size  <= 20'(rb_q[0].size);
        vif.rb_bofs  <= 20'(rb_q[0].bofs);
        vif.rb_ch    <= 3'(rb_q[0].ch);
        vif.rb_ftag  <= 2'(rb_q[0].ftag);
      end else begin
        vif.rb_valid <= 1'b0;
      end
      // Row-end records
      if (vif.re_valid && vif.re_ready) void'(re_q.pop_front());
      if (re_q.size() > 0 && (vif.re_valid || $urandom_range(0, 99) >= 30)) begin
        vif.re_valid   <= 1'b1;
        vif.re_ch      <= 3'(re_q[0].ch);
        vif.re_ftag    <= 2'(re_q[0].ftag);
        vif.re_mby     <= 8'(re_q[0].mby);
        vif.re_slot    <= 4'(re_q[0].slot);
        vif.re_lead    <= 16'(re_q[0].lead);
        vif.re_trail   <= 16'(re_q[0].trail);
        vif.re_mbcnt   <= 16'(re_q[0].mbcnt);
        vif.re_qp      <= 6'(re_q[0].qp);
        vif.re_endqp   <= 6'(re_q[0].qp);
        vif.re_carrier <= re_q[0].carrier;
        vif.re_flg     <= re_q[0].flg;
        vif.re_seq     <= 16'(re_q[0].rseq);
      end else begin
        vif.re_valid <= 1'b0;
      end
    end
  endtask
endclass
