// fv_mc_ut_mem: memory model of the CFETCH client (doc/interfaces.rst, Memory-port client
// interface): takes requests with random readiness, checks each (client ID, TAGV, the tag's
// channel, beat-aligned address, at most 32 beats, no 4 KB crossing, inside a chroma tile
// buffer REFC[l] of the tag's frame, 128 W_mb H_mb bytes, doc/formats.rst) and returns LEN + 1
// beats in request order after a random latency, with random gaps, the data read from the
// reference pictures' chroma tiles. Some bursts carry SLVERR or DECERR on every beat with the
// data intact: mc uses an error burst as returned (doc/mc.rst, Abort and errors), so the
// prediction stays that of the model. r_ready must be high whenever a beat is offered
// (doc/mc.rst, Chroma fetch plan).
class fv_mc_ut_mem;
  virtual fv_mc_if vif;
  fv_mc_ut_cfg cfg;
  fv_mc_ut_frame ftab[FV_TAG_N];  // frame of each tag (null: none)
  // Pictures by chroma address
  int pic_id[$];
  longint pic_base[$];
  longint pic_size[$];
  // Bursts taken, not yet returned
  longint b_addr[$];
  int b_beats[$];
  int b_pic[$];
  longint b_due[$];
  logic [FV_MRSP_W-1:0] b_resp[$];  // response code of every beat of the burst
  int beat;  // next beat of the head burst
  // Counts
  int n_ar;
  int n_beats;
  int n_err;  // bursts answered with SLVERR or DECERR
  longint n_bytes[FV_TAG_N];

  function new(virtual fv_mc_if v, fv_mc_ut_cfg c);
    vif = v;
    cfg = c;
  endfunction

  function void add_pic(int id, longint base, longint size);
    pic_id.push_back(id);
    pic_base.push_back(base);
    pic_size.push_back(size);
  endfunction

  function bit busy();
    return b_addr.size() != 0;
  endfunction

  // Picture whose chroma buffer holds [addr, addr + n) for frame f, list base only; -1 if none
  function int find_pic(fv_mc_ut_frame f, longint addr, longint n);
    if (f == null) return -1;
    for (int l = 0; l < f.nlists(); l++) begin
      foreach (pic_id[i]) begin
        if (pic_id[i] == f.pic[l] && addr >= pic_base[i] && addr + n <= pic_base[i] + pic_size[i])
          return i;
      end
    end
    return -1;
  endfunction

  task sample (longint cyc);
    if (vif.r_valid && !vif.r_ready) fv_ut_report::error("CFETCH beat offered with r_ready low");
    if (vif.ar_valid && vif.ar_ready) begin
      logic   [FV_MRQ_W-1:0] d = vif.ar_data;
      longint                addr = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
      int                    beats = int'(d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]) + 1;
      int                    ch = int'(d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]);
      int                    tag = int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
      int                    tagv = int'(d[FV_MRQ_TAGV_LSB+:FV_MRQ_TAGV_W]);
      int                    cli = int'(d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]);
      longint                n = longint'(beats) * BEAT_B;
      int                    pi;
      string                 rq = $sformatf("CFETCH read %0h len %0d tag %0d", addr, beats, tag);
      n_ar++;
      if (cli != int'(FV_CLI_CFETCH)) fv_ut_report::error($sformatf("%s: client %0d", rq, cli));
      if (tagv != 1) fv_ut_report::error($sformatf("%s: TAGV 0", rq));
      if (addr % longint'(BEAT_B) != 0) fv_ut_report::error($sformatf("%s: not beat aligned", rq));
      if ((addr % PAGE_B) + n > PAGE_B) fv_ut_report::error($sformatf("%s: crosses 4 KB", rq));
      if (ftab[tag] == null || ftab[tag].ft == FT_I) begin
        fv_ut_report::error($sformatf("%s: tag without a P or B frame", rq));
        pi = -1;
      end else begin
        if (ch != ftab[tag].ch) fv_ut_report::error($sformatf("%s: channel %0d", rq, ch));
        pi = find_pic(ftab[tag], addr, n);
        if (pi < 0) fv_ut_report::error($sformatf("%s: outside the frame's chroma references", rq));
        n_bytes[tag] += n;
      end
      b_addr.push_back(addr);
      b_beats.push_back(beats);
      b_pic.push_back(pi);
      b_due.push_back(cyc + longint'(fv_mc_ut_cfg::urand(cfg.mem_lat_max, cfg.mem_lat_min)));
      if (fv_mc_ut_cfg::chance(cfg.err_pct)) begin
        b_resp.push_back(fv_mc_ut_cfg::urand(1, 0) != 0 ? FV_MRSP_SLVERR : FV_MRSP_DECERR);
        n_err++;
      end else begin
        b_resp.push_back(FV_MRSP_OKAY);
      end
    end
    if (vif.r_valid && vif.r_ready) begin
      n_beats++;
      beat++;
      if (beat == b_beats[0]) begin
        beat = 0;
        void'(b_addr.pop_front());
        void'(b_beats.pop_front());
        void'(b_pic.pop_front());
        void'(b_due.pop_front());
        void'(b_resp.pop_front());
      end
    end
  endtask

  // Offers the next beat (drives r_valid, r_data, r_last, r_resp) and the request readiness
  task drive(longint cyc);
    logic [FV_MEM_DATA_W-1:0] d = '0;
    vif.ar_ready <= fv_mc_ut_cfg::chance(cfg.ar_ready_pct);
    if (b_addr.size() != 0 && b_due[0] <= cyc && !fv_mc_ut_cfg::chance(cfg.beat_gap_pct)) begin
      longint a = b_addr[0] + longint'(beat) * BEAT_B;
      for (int b = 0; b < BEAT_B; b++) begin
        int v = (b_pic[0] < 0) ? 0 : mcut_cbyte(
          pic_id[b_pic[0]], int'(a + longint'(b) - pic_base[b_pic[0]])
        );
        d[8*b+:8] = 8'(unsigned'(v));
      end
      vif.r_valid <= 1'b1;
      vif.r_data  <= d;
      vif.r_last  <= (beat == b_beats[0] - 1);
      vif.r_resp  <= b_resp[0];
    end else begin
      vif.r_valid <= 1'b0;
      vif.r_last  <= 1'b0;
    end
  endtask

  // Reset: bursts dropped (the memory port is reset with the unit)
  function void flush();
    b_addr.delete();
    b_beats.delete();
    b_pic.delete();
    b_due.delete();
    b_resp.delete();
    beat = 0;
    vif.r_valid  <= 1'b0;
    vif.r_last   <= 1'b0;
    vif.ar_ready <= 1'b0;
  endfunction
endclass
