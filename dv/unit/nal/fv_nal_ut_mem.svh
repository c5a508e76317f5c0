// fv_nal_ut_mem: memory model and memory-port responder of the packer's clients STGR and BSW
// (doc/interfaces.rst, memory-port client interface). Bytes in an associative array. STGR:
// random request back-pressure, 2 to 30 cycles to the first beat, random gaps between beats,
// beats in request order with r_last on the final one. BSW: random request and beat
// back-pressure, beats written with their strobes, one response per burst in order 5 to 65
// cycles after its last beat. Requests of a tag whose sch_abort bit is set when they are taken
// complete without memory access (FV_MRSP_DROP, zero read data). A read that the error plan
// of its row's frame selects returns SLVERR on every beat and sets the tag's sch_abort bit; so
// does the response of a write burst that the frame's ring-write error plan selects.
// The error response is SLVERR, or DECERR with +decerr. Ring write beats are reported to the
// environment (throughput and ring fill). With stall_pct 0 (throughput runs) the read data has
// no gaps and the ports no back-pressure.
// Checks client, TAGV, the channel's slot or ring, bursts against 4 KB (reads) and 256-byte
// (writes) boundaries, beat counts and w_last; read beats only of slots still held.
typedef class fv_nal_ut_env;

class fv_nal_ut_mem;
  typedef struct {
    longint unsigned addr;
    int              len;
    int              ch;
    int              tag;
    bit              drop;
    bit              err;
    int              slot;
    longint unsigned t_ok;
  } req_t;

  virtual fv_nal_if                 vif;
  fv_nal_ut_env                     env;
  byte unsigned                     m[longint unsigned];
  req_t                             rq                  [$];
  int                               r_beat;
  req_t                             wq                  [$];
  int                               w_beat;
  longint unsigned                  bq                  [$];  // response times
  bit                               bq_drop             [$];
  bit                               bq_err              [$];
  int                               bq_tag              [$];
  int                               reads;
  int                               writes;
  int                               stall_pct;
  bit               [FV_MRSP_W-1:0] err_resp;

  function new(virtual fv_nal_if vif, fv_nal_ut_env env);
    this.vif  = vif;
    this.env  = env;
    r_beat    = 0;
    w_beat    = 0;
    stall_pct = 25;
    err_resp  = FV_MRSP_SLVERR;
  endfunction

  function byte unsigned rd8(longint unsigned a);
    return m.exists(a) ? m[a] : 8'h00;
  endfunction

  function void wr8(longint unsigned a, byte unsigned b);
    m[a] = b;
  endfunction

  function void reset_ports();
    vif.ar_ready = 1'b0;
    vif.r_valid  = 1'b0;
    vif.r_data   = '0;
    vif.r_last   = 1'b0;
    vif.r_resp   = FV_MRSP_OKAY;
    vif.aw_ready = 1'b0;
    vif.w_ready  = 1'b0;
    vif.b_valid  = 1'b0;
    vif.b_resp   = FV_MRSP_OKAY;
    rq.delete();
    wq.delete();
    bq.delete();
    bq_drop.delete();
    bq_err.delete();
    bq_tag.delete();
    r_beat = 0;
    w_beat = 0;
  endfunction

  function req_t decode(bit [FV_MRQ_W-1:0] d, int cli);
    req_t q;
    q.addr = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    q.len  = int'(d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]);
    q.ch   = int'(d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]);
    q.tag  = int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
    q.drop = vif.sch_abort[q.tag];
    q.err  = 1'b0;
    q.slot = -1;
    if (d[FV_MRQ_TAGV_LSB+:FV_MRQ_TAGV_W] != 1'b1) env.error($sformatf("request with TAGV 0"));
    if (int'(d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]) != cli)
      env.error($sformatf("request with CLI %0d, expected %0d", d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W], cli
                ));
    if (q.addr % longint'(UT_BEAT_B) != 0)
      env.error($sformatf("request address %h not beat aligned", q.addr));
    return q;
  endfunction

  // One falling edge: take the transfers of the last rising edge, then drive the next values.
  function void step(longint unsigned now);
    req_t            q;
    longint unsigned a;
    longint unsigned t;
    int              nbytes;
    // STGR
    if (vif.ar_fire_q) begin
      q      = decode(vif.ar_data_q, int'(FV_CLI_STGR));
      q.t_ok = now + longint'($urandom_range(2, 30));
      nbytes = (q.len + 1) * UT_BEAT_B;
      if ((q.addr >> 12) != ((q.addr + longint'(nbytes) - 64'd1) >> 12))
        env.error($sformatf("STGR burst at %h, %0d beats, crosses 4 KB", q.addr, q.len + 1));
      q.slot = env.slot_of_read(q.ch, q.tag, q.addr, (q.len + 1) * UT_BEAT_B);
      q.err  = env.read_error(q.ch, q.slot, q.drop);
      rq.push_back(q);
      reads++;
    end
    if (vif.r_fire_q) begin
      if (rq.size() == 0) env.error("STGR beat without a request");
      else begin
        if (!env.slot_held(rq[0].ch, rq[0].slot))
          env.error($sformatf("STGR beat of ch %0d slot %0d after its release", rq[0].ch, rq[0].slot
                    ));
        r_beat++;
        if (r_beat > rq[0].len) begin
          void'(rq.pop_front());
          r_beat = 0;
        end
      end
      vif.r_valid = 1'b0;
    end
    if (!vif.r_valid && rq.size() > 0 && now >= rq[0].t_ok && $urandom_range(
        0, 99
      ) >= stall_pct) begin
      a = rq[0].addr + longint'(r_beat * UT_BEAT_B);
      for (int i = 0; i < UT_BEAT_B; i++)
      vif.r_data[8*i+:8] = rq[0].drop ? 8'h00 : rd8(a + longint'(i));
      vif.r_last  = (r_beat == rq[0].len);
      vif.r_resp  = rq[0].drop ? FV_MRSP_DROP : (rq[0].err ? err_resp : FV_MRSP_OKAY);
      vif.r_valid = 1'b1;
      if (rq[0].err) vif.sch_abort[rq[0].tag] = 1'b1;
    end
    vif.ar_ready = ($urandom_range(0, 99) >= stall_pct);
    // BSW
    if (vif.aw_fire_q) begin
      env.rec_abort(vif.aw_data_q);
      q      = decode(vif.aw_data_q, int'(FV_CLI_BSW));
      nbytes = (q.len + 1) * UT_BEAT_B;
      if ((q.addr >> 8) != ((q.addr + longint'(nbytes) - 64'd1) >> 8))
        env.error($sformatf("BSW burst at %h, %0d beats, crosses 256 bytes", q.addr, q.len + 1));
      env.check_write(q.ch, q.tag, q.addr, (q.len + 1) * UT_BEAT_B);
      q.err = env.write_error(q.ch, q.tag, q.addr, q.drop);
      wq.push_back(q);
      writes++;
    end
    if (vif.w_fire_q) begin
      if (wq.size() == 0) env.error("BSW beat before its request");
      else begin
        a = wq[0].addr + longint'(w_beat * UT_BEAT_B);
        if (vif.w_strb_q == '0) env.error("BSW beat with all strobes low");
        if (!wq[0].drop)
          for (int i = 0; i < UT_BEAT_B; i++)
          if (vif.w_strb_q[i]) wr8(a + longint'(i), vif.w_data_q[8*i+:8]);
        env.ring_beat(wq[0].ch, a, vif.w_strb_q, now);
        if (vif.w_last_q != (w_beat == wq[0].len))
          env.error($sformatf(
                    "BSW w_last %0d at beat %0d of %0d", vif.w_last_q, w_beat, wq[0].len + 1));
        w_beat++;
        if (vif.w_last_q || w_beat > wq[0].len) begin
          t = now + longint'($urandom_range(5, 65));
          if (bq.size() > 0 && bq[$] >= t) t = bq[$] + 1;
          bq.push_back(t);
          bq_drop.push_back(wq[0].drop);
          bq_err.push_back(wq[0].err);
          bq_tag.push_back(wq[0].tag);
          void'(wq.pop_front());
          w_beat = 0;
        end
      end
    end
    vif.b_valid = 1'b0;
    if (bq.size() > 0 && now >= bq[0]) begin
      vif.b_valid = 1'b1;
      vif.b_resp  = bq_drop[0] ? FV_MRSP_DROP : (bq_err[0] ? err_resp : FV_MRSP_OKAY);
      if (bq_err[0]) vif.sch_abort[bq_tag[0]] = 1'b1;
      void'(bq_err.pop_front());
      void'(bq_tag.pop_front());
      void'(bq.pop_front());
      void'(bq_drop.pop_front());
    end
    vif.aw_ready = ($urandom_range(0, 99) >= stall_pct);
    vif.w_ready  = ($urandom_range(0, 99) >= stall_pct);
  endfunction
endclass
