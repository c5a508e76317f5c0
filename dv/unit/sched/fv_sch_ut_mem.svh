// fv_sch_ut_mem: the memory port as seen by client desc. Descriptor reads are accepted with
// random ready, up to four open, and answered in order after a random latency with random gaps
// between beats (data from the descriptor images, an error response on every beat of a burst
// whose address is marked, with a bus error report on mem_sch_err after its last beat). Status
// writes: random AW and W ready, the data beats collected, the write response after a random
// latency. Reads of a marked address can be held back until a given cycle. The error report
// stream also carries the reports the test injects.
class fv_sch_ut_mem;
  typedef struct {
    longint addr;
    int     beats;
    int     ch;
    int     resp;
    longint due;
    int     num;    // reads accepted before it
  } rd_t;
  typedef struct {
    int unsigned w[8];
    longint      due;
  } wr_t;

  virtual fv_sch_ut_if vif;
  fv_sch_ut_sb sb;
  bit [31:0] words[longint];  // by byte address / 4
  int err_resp[longint];  // fetch error response by descriptor address
  longint hold[longint];  // read of this address held until this cycle
  int ar_rdy_pct;
  int w_rdy_pct;
  int r_gap_pct;
  int lat_min;
  int lat_max;
  local rd_t rd_q[$];
  local int beat;
  local bit r_on;
  local int aw_cnt;
  local int w_beat;
  local int unsigned w_buf[8];
  local wr_t b_q[$];
  local bit b_on;
  local logic [FV_MERR_W-1:0] err_q[$];
  local bit err_on;
  int reads;
  int rd_count[longint];  // descriptor reads per address
  int writes;

  function new(virtual fv_sch_ut_if vif, fv_sch_ut_sb sb);
    this.vif   = vif;
    this.sb    = sb;
    ar_rdy_pct = 70;
    w_rdy_pct  = 70;
    r_gap_pct  = 20;
    lat_min    = 4;
    lat_max    = 40;
  endfunction

  function void report(int cli, int ch, int tag, bit tagv, bit wr, int resp, longint addr);
    logic [FV_MERR_W-1:0] e;
    e                                   = '0;
    e[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]   = cli;
    e[FV_MERR_CH_LSB+:FV_MERR_CH_W]     = ch;
    e[FV_MERR_TAG_LSB+:FV_MERR_TAG_W]   = tag;
    e[FV_MERR_TAGV_LSB]                 = tagv;
    e[FV_MERR_WR_LSB]                   = wr;
    e[FV_MERR_RESP_LSB+:FV_MERR_RESP_W] = resp;
    e[FV_MERR_ADDR_LSB+:FV_MERR_ADDR_W] = addr;
    err_q.push_back(e);
  endfunction

  function bit idle();
    return rd_q.size() == 0 && aw_cnt == 0 && b_q.size() == 0 && !b_on && err_q.size() == 0 &&
        !err_on;
  endfunction

  local function int lat();
    return $urandom_range(lat_min, lat_max);
  endfunction

  function void step(longint cyc);
    // Read requests
    if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1) begin
      rd_t r;
      r.addr  = longint'(vif.ar_data[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
      r.beats = int'(vif.ar_data[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]) + 1;
      r.ch    = int'(vif.ar_data[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]);
      r.resp  = err_resp.exists(r.addr) ? err_resp[r.addr] : 0;
      r.due   = cyc + lat();
      r.num   = reads;
      if (hold.exists(r.addr) && hold[r.addr] > r.due) r.due = hold[r.addr];
      sb.fetch(vif.ar_data);
      rd_q.push_back(r);
      reads++;
      rd_count[r.addr] = rd_count.exists(r.addr) ? rd_count[r.addr] + 1 : 1;
      if (rd_q.size() > 4) fv_sch_ut_log::error("more than four descriptor reads open");
    end
    vif.ar_ready <= ($urandom_range(0, 99) < ar_rdy_pct);
    // Read data
    if (r_on && vif.r_ready === 1'b1) begin
      r_on = 1'b0;
      beat++;
      if (beat == rd_q[0].beats) begin
        if (rd_q[0].resp != 0) begin
          report(FV_CLI_DESC, rd_q[0].ch, 0, 1'b0, 1'b0, rd_q[0].resp, rd_q[0].addr);
          err_resp.delete(rd_q[0].addr);
        end
        void'(rd_q.pop_front());
        beat = 0;
      end
    end
    if (!r_on && rd_q.size() > 0 && rd_q[0].due <= cyc && $urandom_range(0, 99) >= r_gap_pct) begin
      logic   [FV_MEM_DATA_W-1:0] d;
      longint                     a;
      a = rd_q[0].addr + beat * FV_MEM_BEAT_B;
      for (int j = 0; j < FV_MEM_BEAT_B / 4; j++) begin
        d[32*j+:32] = words.exists((a >> 2) + j) ? words[(a>>2)+j] : 32'h0bad_0bad;
      end
      // Self-test: IDR_PIC_ID of the second descriptor read changed on its way
      if (fv_sch_ut_log::breaking("fetch") && rd_q[0].num == 1 && beat == 0) d[32] = ~d[32];
      vif.r_valid <= 1'b1;
      vif.r_data  <= d;
      vif.r_last  <= (beat == rd_q[0].beats - 1);
      vif.r_resp  <= rd_q[0].resp;
      r_on = 1'b1;
    end else if (!r_on) begin
      vif.r_valid <= 1'b0;
    end
    // Write requests and data
    if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1) begin
      sb.status_aw(vif.aw_data);
      aw_cnt++;
    end
    if (vif.w_valid === 1'b1 && vif.w_ready === 1'b1) begin
      if (aw_cnt == 0) fv_sch_ut_log::error("status write data before its request");
      if (vif.w_strb !== '1) fv_sch_ut_log::error("status write beat with strobes low");
      for (int j = 0; j < FV_MEM_BEAT_B / 4; j++) begin
        if (w_beat * FV_MEM_BEAT_B / 4 + j < 8)
          w_buf[w_beat*FV_MEM_BEAT_B/4+j] = vif.w_data[32*j+:32];
      end
      w_beat++;
      if (vif.w_last === 1'b1) begin
        wr_t b;
        if (w_beat != 32 / FV_MEM_BEAT_B) begin
          fv_sch_ut_log::error($sformatf("status write of %0d beats", w_beat));
        end
        // Self-test: BYTE_COUNT of the third status write changed on its way
        if (fv_sch_ut_log::breaking("stat") && writes == 2) w_buf[2] = w_buf[2] ^ 1;
        b.w   = w_buf;
        b.due = cyc + lat();
        b_q.push_back(b);
        w_beat = 0;
        if (aw_cnt > 0) aw_cnt--;
        writes++;
      end
    end
    vif.aw_ready <= ($urandom_range(0, 99) < w_rdy_pct);
    vif.w_ready  <= ($urandom_range(0, 99) < w_rdy_pct);
    // Write responses: a one-cycle event each
    if (!b_on && b_q.size() > 0 && b_q[0].due <= cyc) begin
      vif.b_valid <= 1'b1;
      vif.b_resp  <= FV_MRSP_OKAY;
      sb.status_done(b_q[0].w);
      void'(b_q.pop_front());
      b_on = 1'b1;
    end else begin
      vif.b_valid <= 1'b0;
      b_on = 1'b0;
    end
    // Error reports
    if (err_on && vif.err_ready === 1'b1) begin
      sb.err_report(err_q[0]);
      void'(err_q.pop_front());
      err_on = 1'b0;
    end
    if (!err_on && err_q.size() > 0) begin
      vif.err_valid <= 1'b1;
      vif.err_data  <= err_q[0];
      err_on = 1'b1;
    end else if (!err_on) begin
      vif.err_valid <= 1'b0;
    end
  endfunction
endclass
