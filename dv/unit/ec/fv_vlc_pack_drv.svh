// fv_vlc_pack_drv: drives the packer's pair stream and its row-begin and row-end record
// streams. Up to four rows are open at once, one per row context, and their MBs interleave as
// the rows of a group do: each MB is preceded by MBSEL of its context, a row's first MB by
// ROWBEG and its last by ROWEND; the records are offered in command order. Random gaps on all
// three streams; everything on offer is dropped at a reset. NAL path: the bytes of the closed
// slices (fv_vlc_pack_sb) into fv_nal_ep with the header byte marked first and the slice's
// last byte marked last, and the slice starts into fv_nal_ring in the same order, both with
// random gaps. Header mode (run_hdr): for each slice job of the scoreboard, the SPS and PPS
// requests (when the job has them) and the slice request go to fv_nal_hdr one after another;
// its pairs (random ready) are collected until the request is done (ready again, no pair
// left), checked for the first and last marks, packed MSB first into bytes and, for the
// slice, followed by the job's slice data bits and rbsp_slice_trailing_bits; the bytes go to
// the NAL input queue with the header byte marked first and the slice's last byte marked
// last.
class fv_vlc_pack_drv;
  virtual fv_vlc_pack_if        vif;
  fv_vlc_pack_sb                sb;
  int                           to_send;
  int                           started;
  int                           ended;
  local fv_vlc_pack_row         open_row  [4];
  local int                     next_mb   [4];
  local fv_vlc_pack_row::pair_t pq        [$];
  local fv_vlc_pack_row         rb_q      [$];
  local fv_vlc_pack_row         re_q      [$];
  local bit                     pr_busy;
  local bit                     ep_busy;
  local bit                     st_busy;
  int                           hdr_reqs;
  int                           hdr_pairs;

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

  // Bytes of one NAL unit from its bits (MSB first, zero-padded) into the NAL input queue
  local function void put_bytes(ref bit bits[$], input bit last);
    bit [7:0] b;
    for (int i = 0; i < bits.size(); i += 8) begin
      b = 8'h00;
      for (int k = 0; k < 8 && i + k < bits.size(); k++) b[7-k] = bits[i+k];
      sb.nal_in_q.push_back({i == 0, last && i + 8 >= bits.size(), b});
    end
  endfunction

  task run_hdr();
    fv_vlc_pack_sb::hdr_job_t j;
    bit                       bits                                                       [$];
    int                       kinds                                                      [$];
    int                       state = 0;  // 0 idle, 1 request offered, 2 request running
    int                       npairs;
    bit                       lastseen;
    vif.hq_valid <= 1'b0;
    vif.ho_ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.hq_valid <= 1'b0;
        vif.ho_ready <= 1'b0;
        state = 0;
        bits.delete();
        kinds.delete();
        continue;
      end
      if (vif.ho_valid === 1'b1 && vif.ho_ready === 1'b1) begin
        hdr_pairs++;
        if (state != 2) fv_ut_report::error("nal_hdr: pair without a request");
        if (vif.ho_len == 0 || vif.ho_len > 32) fv_ut_report::error("nal_hdr: pair length");
        if (vif.ho_first !== (npairs == 0)) fv_ut_report::error("nal_hdr: first mark misplaced");
        if (lastseen) fv_ut_report::error("nal_hdr: pair after the last mark");
        lastseen = vif.ho_last === 1'b1;
        for (int k = int'(vif.ho_len) - 1; k >= 0; k--) bits.push_back(vif.ho_code[k]);
        npairs++;
      end
      vif.ho_ready <= 1'($urandom_range(0, 99) < 70);
      case (state)
        0: begin
          if (sb.job_q.size() > 0) begin
            j = sb.job_q.pop_front();
            if (j.ps) begin
              kinds.push_back(0);
              kinds.push_back(1);
            end
            kinds.push_back(2);
            state = 1;
          end
        end
        1: begin
          if (vif.hq_valid === 1'b1 && vif.hq_ready === 1'b1) begin
            vif.hq_valid <= 1'b0;
            hdr_reqs++;
            npairs   = 0;
            lastseen = 0;
            bits.delete();
            state = 2;
          end else if (vif.hq_valid !== 1'b1 && $urandom_range(0, 99) < 70) begin
            vif.hq_valid    <= 1'b1;
            vif.hq_kind     <= 2'(kinds[0]);
            vif.hq_level    <= j.level;
            vif.hq_wm1      <= j.wm1;
            vif.hq_hm1      <= j.hm1;
            vif.hq_cropw    <= j.cropw;
            vif.hq_croph    <= j.croph;
            vif.hq_cqpo     <= j.cqpo;
            vif.hq_first_mb <= j.first_mb;
            vif.hq_ftype    <= j.ftype;
            vif.hq_idr      <= j.idr;
            vif.hq_fnum     <= j.fnum;
            vif.hq_idr_id   <= j.idr_id;
            vif.hq_poc      <= j.poc;
            vif.hq_qp       <= j.qp;
            vif.hq_didc     <= j.didc;
            vif.hq_alpha    <= j.alpha;
            vif.hq_beta     <= j.beta;
          end
        end
        default: begin
          // The request is done when fv_nal_hdr takes requests again and no pair is left
          if (vif.hq_ready === 1'b1 && vif.ho_valid !== 1'b1) begin
            if (kinds[0] != 2 && (!lastseen || bits.size() % 8 != 0)) begin
              fv_ut_report::error(
                $sformatf("nal_hdr: parameter set of %0d bits, last mark %0d", bits.size(), lastseen
                ));
            end
            if (kinds[0] == 2) begin
              int nb = sb.job_nbits_q.pop_front();
              if (lastseen) fv_ut_report::error("nal_hdr: last mark in a slice header");
              for (int i = 0; i < nb; i++) bits.push_back(sb.job_bits_q.pop_front());
              bits.push_back(1'b1);  // rbsp_stop_one_bit, then zero bits to the byte end
            end
            put_bytes(bits, kinds[0] == 2);
            void'(kinds.pop_front());
            state = kinds.size() > 0 ? 1 : 0;
          end
        end
      endcase
    end
  endtask

  task run_nal();
    vif.ep_valid <= 1'b0;
    vif.st_valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.ep_valid <= 1'b0;
        vif.st_valid <= 1'b0;
        ep_busy = 0;
        st_busy = 0;
        continue;
      end
      if (vif.ep_valid && vif.ep_ready) ep_busy = 0;
      if (!ep_busy) begin
        if (sb.nal_in_q.size() > 0 && $urandom_range(0, 99) >= 15) begin
          bit [9:0] e = sb.nal_in_q.pop_front();
          vif.ep_valid <= 1'b1;
          vif.ep_first <= e[9];
          vif.ep_last  <= e[8];
          vif.ep_byte  <= e[7:0];
          ep_busy = 1;
        end else begin
          vif.ep_valid <= 1'b0;
        end
      end
      if (vif.st_valid && vif.st_ready) st_busy = 0;
      if (!st_busy) begin
        if (sb.st_ch_q.size() > 0 && $urandom_range(0, 99) >= 30) begin
          int c = sb.st_ch_q.pop_front();
          vif.st_valid <= 1'b1;
          vif.st_ch    <= 3'(c);
          vif.st_ftag  <= 2'(sb.st_ftag_q.pop_front());
          vif.st_base  <= 40'(sb.ring_base[c]);
          vif.st_size  <= 28'(sb.ring_size[c]);
          st_busy = 1;
        end else begin
          vif.st_valid <= 1'b0;
        end
      end
    end
  endtask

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
