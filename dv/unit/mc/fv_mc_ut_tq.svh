// fv_mc_ut_tq: the reconstruction side (fv_tq_mb) of both handoffs, written from
// doc/interfaces.rst (Stage handoff) and doc/mc.rst (Prediction handoff to tq). It takes md's
// headers while it owns fewer than two md halves and mc's headers while it owns fewer than
// two prediction halves, each with random readiness. It models the producer's ownership (write
// half wh, free count) and checks every mc write against it: only to wh, only while the free
// count is at least 1, never to a half whose header is offered. At each mc header transfer it
// checks the header (the FV_MBH of the next inter MB in coding order), that all 24 words of
// the half were written, and every word against the reference model's prediction. It codes
// the MBs in order, each after its md header and, for an inter MB, its mc header, taking a
// random period, then pulses md_tq_rel and (inter MBs) mc_tq_rel, the latter at random up to
// mc_rel_lag_max cycles later (releases stay in order, one per cycle): a legal consumer that
// holds the prediction half longer, so that mc's free count, not md's flow, limits the claim.
class fv_mc_ut_tq;
  virtual fv_mc_if vif;
  fv_mc_ut_cfg cfg;
  fv_mc_ut_md md;
  fv_mc_ut_mb exp_inter[$];  // inter MBs in coding order, not yet handed
  fv_mc_ut_mb mc_got[$];  // prediction headers taken, MB not yet coded
  int mc_own;  // prediction halves owned
  longint rel_due[$];  // cycles of the owed mc releases
  // Producer model of the prediction handoff
  bit wh;
  int free_cnt = 2;
  logic [FV_BUF_W-1:0] buf_q[2][24];
  bit [23:0] wmask[2];
  int rel_mc_seen;
  // MB being coded
  int md_own;  // md halves owned
  int next_idx;  // index in md.sent of the next MB to code
  bit coding;
  longint done_at;
  fv_mc_ut_mb cur;
  // Counts
  int n_done;
  int n_mc_hdr;
  int n_words;
  int n_bad_words;
  int n_bad_mb;
  int n_wr;

  function new(virtual fv_mc_if v, fv_mc_ut_cfg c, fv_mc_ut_md m);
    vif = v;
    cfg = c;
    md  = m;
  endfunction

  function void add(fv_mc_ut_mb mb);
    if (mb.inter()) exp_inter.push_back(mb);
  endfunction

  function bit busy();
    return exp_inter.size() != 0 || mc_own != 0 || coding || next_idx < md.sent.size() || md.busy();
  endfunction

  function void check_half(fv_mc_ut_mb mb, int h);
    int bad = 0;
    if (wmask[h] != 24'hff_ffff)
      fv_ut_report::error(
        $sformatf("header of %s offered with words %06h of half %0d written", mb.name(), wmask[h], h
        ));
    for (int w = 0; w < 24; w++) begin
      logic [FV_BUF_W-1:0] e = mb.exp_word(w);
      n_words++;
      if (buf_q[h][w] !== e) begin
        n_bad_words++;
        if (bad == 0) begin
          for (int b = 0; b < 16; b++) begin
            if (buf_q[h][w][8*b+:8] !== e[8*b+:8]) begin
              $display("[%0t] MISMATCH %s word %0d byte %0d: got %0h expected %0h (motion%s)",
                       $time, mb.name(), w, b, buf_q[h][w][8*b+:8], e[8*b+:8], mb.motion());
              break;
            end
          end
        end
        bad++;
      end
    end
    if (bad != 0) begin
      n_bad_mb++;
      fv_ut_report::error($sformatf(
                          "%s: %0d of 24 prediction words differ from the model", mb.name(), bad));
    end
  endfunction

  task sample (longint cyc);
    // Writes of this edge, against the producer's ownership before any handoff of this edge
    if (vif.wr_en) begin
      int a = int'(vif.wr_addr);
      n_wr++;
      if (vif.wr_half !== wh)
        fv_ut_report::error($sformatf("write to half %0d, write half %0d", vif.wr_half, wh));
      else if (free_cnt < 1) fv_ut_report::error("write while tq owns both halves");
      else if (vif.hdr_valid) fv_ut_report::error("write to the half whose header is offered");
      if (a >= 24) begin
        fv_ut_report::error($sformatf("write to word %0d", a));
      end else begin
        buf_q[vif.wr_half][a] = vif.wr_data;
        wmask[vif.wr_half][a] = 1'b1;
      end
    end
    free_cnt += rel_mc_seen;
    rel_mc_seen = 0;
    // mc header transfer: the half goes to tq
    if (vif.hdr_valid && vif.hdr_ready) begin
      n_mc_hdr++;
      if (exp_inter.size() == 0) begin
        fv_ut_report::error("prediction header without an inter MB");
      end else begin
        fv_mc_ut_mb mb = exp_inter.pop_front();
        mb.t_hdr = cyc;
        if (vif.hdr_data !== mb.mbh())
          fv_ut_report::error($sformatf(
                              "prediction header %0h, expected %s", vif.hdr_data, mb.name()));
        check_half(mb, int'(wh));
        mc_got.push_back(mb);
        mc_own++;
      end
      wmask[wh] = '0;
      wh        = !wh;
      free_cnt--;
    end
    // md header transfer
    if (vif.md_valid && vif.md_ready) md_own++;
    // Coding
    if (coding && cyc >= done_at) begin
      coding = 1'b0;
      n_done++;
    end
  endtask

  task drive(longint cyc);
    bit rel_mc = 1'b0;
    if (!coding && cur != null) begin
      // Release md's half of the MB just coded; mc's half now or a few cycles later
      md_own--;
      md.release_half();
      if (cur.inter()) begin
        longint due = cyc;
        if (fv_mc_ut_cfg::chance(cfg.mc_rel_lag_pct))
          due = cyc + longint'(fv_mc_ut_cfg::urand(cfg.mc_rel_lag_max, 1));
        if (rel_due.size() != 0 && due < rel_due[rel_due.size()-1]) due = rel_due[rel_due.size()-1];
        rel_due.push_back(due);
      end
      cur = null;
    end else if (!coding && next_idx < md.sent.size()) begin
      fv_mc_ut_mb mb = md.sent[next_idx];
      if (!mb.inter() || (mc_got.size() != 0 && mc_got[0] == mb)) begin
        if (mb.inter()) void'(mc_got.pop_front());
        cur     = mb;
        coding  = 1'b1;
        done_at = cyc + longint'(fv_mc_ut_cfg::urand(cfg.tq_per_max, cfg.tq_per_min));
        next_idx++;
      end
    end
    // One mc release per cycle, oldest owned half first
    if (rel_due.size() != 0 && rel_due[0] <= cyc) begin
      void'(rel_due.pop_front());
      mc_own--;
      rel_mc_seen++;
      rel_mc = 1'b1;
    end
    vif.md_ready  <= (md_own < 2) && fv_mc_ut_cfg::chance(cfg.tq_hdr_ready_pct);
    vif.hdr_ready <= (mc_own < 2) && fv_mc_ut_cfg::chance(cfg.mc_hdr_ready_pct);
    // md's release reaches md's model through release_half(): mc has no md_tq_rel port
    vif.tq_rel    <= rel_mc;
  endtask

  // Reset: both handoffs back to their reset state (doc/interfaces.rst, Stage handoff, rule 1)
  function void flush();
    exp_inter.delete();
    mc_got.delete();
    mc_own = 0;
    rel_due.delete();
    wh          = 1'b0;
    free_cnt    = 2;
    wmask       = '{default: '0};
    rel_mc_seen = 0;
    md_own      = 0;
    next_idx    = 0;
    coding      = 1'b0;
    cur         = null;
    vif.md_ready  <= 1'b0;
    vif.hdr_ready <= 1'b0;
    vif.tq_rel    <= 1'b0;
  endfunction
endclass
