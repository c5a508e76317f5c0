// fv_md_ut_fme: the fractional-search side of the fme to md handoff (doc/interfaces.rst, Stage
// handoff; Fractional to mode decision). For each MB in coding order it waits until it owns
// write half wh (free count at least 1), writes the 24 source words (FV_SRCW) and the nine
// FV_FMR entries in a random order with random gaps, then offers the FV_FMH header from the
// next cycle, held until ready. At the header transfer it toggles wh and decrements the free
// count; each fme_md_rel pulse increments it in the next cycle. A release of a half md does not
// own is an error.
class fv_md_ut_fme;
  virtual fv_md_if vif;
  fv_md_ut_cfg cfg;
  fv_md_ut_mb q[$];  // MBs still to hand over
  fv_md_ut_mb cur;
  fv_md_ut_mb taken;  // MB whose header md took in this cycle, else null
  bit wh;
  int free_cnt;
  int md_own;  // halves md owns
  int wr_src[$];  // pending source words
  int wr_res[$];  // pending result entries
  int gap;
  bit offering;
  int n_hdr;
  int n_rel;

  function new(virtual fv_md_if v, fv_md_ut_cfg c);
    vif = v;
    cfg = c;
    flush();
  endfunction

  function bit busy();
    return q.size() != 0 || cur != null || md_own != 0;
  endfunction

  function void sample (longint cyc);
    if (vif.fme_rel) begin
      n_rel++;
      if (md_own == 0) fv_md_ut_log::bad("fme release", "fme_md_rel without a half owned by md");
      else begin
        md_own--;
        free_cnt++;
      end
    end
    taken = null;
    if (offering && vif.fme_hdr_valid && vif.fme_hdr_ready) begin
      cur.t_fme = cyc;
      taken     = cur;
      n_hdr++;
      wh       = !wh;
      free_cnt = free_cnt - 1;
      md_own++;
      offering = 1'b0;
      cur      = null;
    end
  endfunction

  function void drive();
    bit w_en = 1'b0;
    bit r_en = 1'b0;
    if (cur == null && !offering && q.size() != 0 && free_cnt >= 1) begin
      cur = q.pop_front();
      wr_src.delete();
      wr_res.delete();
      for (int i = 0; i < FV_FMB_WORDS; i++) wr_src.push_back(i);
      for (int i = 0; i < FV_FMR_ENTRIES; i++) wr_res.push_back(i);
      wr_src.shuffle();
      wr_res.shuffle();
      gap = fv_md_ut_cfg::urand(cfg.fme_gap_max, 0);
    end
    if (cur != null && !offering) begin
      if (wr_src.size() != 0 && fv_md_ut_cfg::chance(80)) begin
        int a = wr_src.pop_front();
        vif.fme_wr_addr <= FV_FMB_AW'(a);
        vif.fme_wr_data <= cur.src_word(a);
        vif.fme_wr_half <= wh;
        w_en = 1'b1;
      end
      if (wr_res.size() != 0 && fv_md_ut_cfg::chance(80)) begin
        int a = wr_res.pop_front();
        vif.fme_rw_addr <= FV_FMR_AW'(a);
        vif.fme_rw_data <= cur.fmr(a);
        vif.fme_rw_half <= wh;
        r_en = 1'b1;
      end
      if (!w_en && !r_en && wr_src.size() == 0 && wr_res.size() == 0) begin
        if (gap != 0) gap--;
        else begin
          offering = 1'b1;
          vif.fme_hdr_data <= cur.fmh();
        end
      end
    end
    vif.fme_wr_en     <= w_en;
    vif.fme_rw_en     <= r_en;
    vif.fme_hdr_valid <= offering;
  endfunction

  function void flush();
    q.delete();
    cur      = null;
    wh       = 1'b0;
    free_cnt = 2;
    md_own   = 0;
    offering = 1'b0;
    if (vif != null) begin
      vif.fme_wr_en     <= 1'b0;
      vif.fme_rw_en     <= 1'b0;
      vif.fme_hdr_valid <= 1'b0;
    end
  endfunction
endclass
