// fv_dbf_mem: memory-port model of the deblocking filter's clients RECW (write) and DBSV (read
// and write), doc/interfaces.rst (memory-port client interface): random ready on requests and
// beats (none in fast mode), bursts written with their strobes into the scoreboard's byte
// memory, one write response per request in order after a random latency, restore reads
// answered in order with LEN + 1 beats and r_last, with random gaps and held while r_ready is
// low. It checks the request records (client, TAGV, beat alignment, no 4 KB crossing), that
// beats follow their request with w_last exactly on the final one, and samples the run-done
// events before the write responses of the same edge (a done event must not overtake them).
// In late mode (withheld responses) write requests and beats are taken at once, and the write
// responses of each client are withheld over stretches of thousands of cycles (RECW on a
// timer; DBSV from the first save write after its previous stretch, so that the saves of two
// runs fall into one stretch), then released in order, one per cycle. In every mode each write
// request is counted until its response, per client: more than TAG_FIFO_DEPTH of them is an
// error (doc/dbf.rst: the write engine offers a request only while its client's tag FIFO has
// room), and the peak count and the most tags among them at once are kept for the reach check;
// a restore read while a DBSV write has no response is an error (doc/dbf.rst, restore).
class fv_dbf_mem;
  localparam int TAG_FIFO_DEPTH = 16;  // entries per client, doc/dbf.rst (write engine)
  localparam int REC_HOLD_MIN = 2000;  // cycles of a withheld RECW stretch
  localparam int REC_HOLD_MAX = 8000;
  localparam int REC_FLOW_MIN = 200;  // cycles between two RECW stretches
  localparam int REC_FLOW_MAX = 3000;
  localparam int SV_HOLD_MIN = 8000;  // cycles of a withheld DBSV stretch
  localparam int SV_HOLD_MAX = 30000;
  localparam int SV_FLOW_MIN = 500;  // cycles before the next DBSV stretch may begin
  localparam int SV_FLOW_MAX = 5000;
  virtual fv_dbf_if vif;
  fv_dbf_sb sb;
  bit fast;
  bit late;  // withheld write responses
  int writes;
  int reads;
  // per write port (0 RECW, 1 DBSV), from the start: the most writes without a response at
  // once, the most tags among them at once, the withheld stretches begun, the responses
  // released at the end of a stretch
  int peak_out[2];
  int peak_tags[2];
  int holds[2];
  int released[2];
  int late_restores;  // restore reads behind a withheld DBSV stretch
  local longint cycle;
  // per write port (0 RECW, 1 DBSV): requests waiting for beats, responses due
  local longint wq_addr[2][$];
  local int wq_len[2][$];
  local int wq_tag[2][$];
  local int w_beat[2];
  local longint rsp_due[2][$];
  local int rsp_tag[2][$];
  local int b_tag[2];
  local int n_out[2];
  local bit held[2];
  local bit armed[2];  // DBSV: a stretch begins with the next save write
  local longint ph_end[2];  // end of the current stretch or of the gap after it
  local bit sv_rel;  // a DBSV stretch has ended since the last restore read
  // restore reads
  local longint rq_addr[$];
  local int rq_len[$];
  local int r_beat;
  local bit r_busy;

  function new(virtual fv_dbf_if vif, fv_dbf_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  local function void flush();
    for (int p = 0; p < 2; p++) begin
      wq_addr[p].delete();
      wq_len[p].delete();
      wq_tag[p].delete();
      rsp_due[p].delete();
      rsp_tag[p].delete();
      w_beat[p] = 0;
      b_tag[p]  = -1;
      n_out[p]  = 0;
      held[p]   = 0;
      armed[p]  = 0;
      ph_end[p] = cycle;
    end
    rq_addr.delete();
    rq_len.delete();
    r_beat = 0;
    r_busy = 0;
    sv_rel = 0;
  endfunction

  local function void request(int p, logic [FV_MRQ_W-1:0] r, bit rd);
    longint a = longint'(r[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    int     len = int'(r[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]);
    int     tag = int'(r[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
    string  id = p == 0 ? "RECW" : rd ? "DBSV read" : "DBSV write";
    if ($isunknown(r)) fv_ut_report::error($sformatf("dbf: %s request with unknown bits", id));
    if (a % longint'(FV_MEM_BEAT_B) != 0)
      fv_ut_report::error($sformatf("dbf: %s address %h", id, a));
    if ((a % 4096) + longint'(FV_MEM_BEAT_B) * (longint'(len) + 1) > 4096) begin
      fv_ut_report::error($sformatf("dbf: %s burst %h + %0d beats crosses 4 KB", id, a, len + 1));
    end
    if (r[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] != (p == 0 ? FV_CLI_RECW : FV_CLI_DBSV)) begin
      fv_ut_report::error($sformatf(
                          "dbf: %s request with client %0d", id, r[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]));
    end
    if (r[FV_MRQ_TAGV_LSB] !== 1'b1) fv_ut_report::error($sformatf("dbf: %s without TAGV", id));
    if (rd) begin
      // A restore reads only once every save write has its response (doc/dbf.rst)
      if (n_out[1] != 0) begin
        fv_ut_report::error($sformatf(
                            "dbf: restore read with %0d DBSV writes without a response", n_out[1]));
      end
      if (sv_rel) late_restores++;
      sv_rel = 0;
      sb.read_req(a, len, tag, int'(r[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]));
      rq_addr.push_back(a);
      rq_len.push_back(len);
      reads++;
    end else begin
      sb.write_req(p == 1, a, len, tag, int'(r[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]));
      wq_addr[p].push_back(a);
      wq_len[p].push_back(len);
      wq_tag[p].push_back(tag);
      writes++;
      count_out(p, id);
      if (late && armed[p]) begin
        armed[p]  = 0;
        held[p]   = 1;
        ph_end[p] = cycle + longint'($urandom_range(SV_HOLD_MIN, SV_HOLD_MAX));
        holds[p]++;
      end
    end
  endfunction

  // A write request taken: one more without a response on port p
  local function void count_out(int p, string id);
    bit seen[int];
    n_out[p]++;
    if (n_out[p] > TAG_FIFO_DEPTH) begin
      fv_ut_report::error($sformatf(
                          "dbf: %0d %s requests without a response, over its tag FIFO's %0d",
                          n_out[p],
                          id,
                          TAG_FIFO_DEPTH
                          ));
    end
    if (n_out[p] > peak_out[p]) peak_out[p] = n_out[p];
    foreach (wq_tag[p][i]) seen[wq_tag[p][i]] = 1;
    foreach (rsp_tag[p][i]) seen[rsp_tag[p][i]] = 1;
    if (seen.num() > peak_tags[p]) peak_tags[p] = seen.num();
  endfunction

  // Late mode: the withheld stretches of port p (RECW on a timer; DBSV armed after its gap,
  // begun by the next save write in request())
  local function void phases(int p);
    int gap;
    if (!late) begin
      held[p]  = 0;
      armed[p] = 0;
      return;
    end
    if (held[p] || armed[p] || cycle < ph_end[p]) begin
      if (held[p] && cycle >= ph_end[p]) begin
        held[p] = 0;
        released[p] += rsp_tag[p].size();
        if (p == 1 && rsp_tag[p].size() != 0) sv_rel = 1;
        gap = p == 0 ? $urandom_range(REC_FLOW_MIN, REC_FLOW_MAX) :
          $urandom_range(SV_FLOW_MIN, SV_FLOW_MAX);
        ph_end[p] = cycle + longint'(gap);
      end
      return;
    end
    if (p == 0) begin
      held[p]   = 1;
      ph_end[p] = cycle + longint'($urandom_range(REC_HOLD_MIN, REC_HOLD_MAX));
      holds[p]++;
    end else begin
      armed[p] = 1;
    end
  endfunction

  local function void beat(int p, logic [FV_MEM_DATA_W-1:0] d, logic [FV_MEM_STRB_W-1:0] s,
                           logic last);
    longint a;
    bit     fin;
    if (wq_addr[p].size() == 0) begin
      fv_ut_report::error($sformatf("dbf: %s beat without a request", p == 0 ? "RECW" : "DBSV"));
      return;
    end
    a   = wq_addr[p][0] + longint'(FV_MEM_BEAT_B * w_beat[p]);
    fin = w_beat[p] == wq_len[p][0];
    if (last !== fin) begin
      fv_ut_report::error($sformatf(
                          "dbf: %s w_last %b at beat %0d of %0d",
                          p == 0 ? "RECW" : "DBSV",
                          last,
                          w_beat[p],
                          wq_len[p][0] + 1
                          ));
    end
    for (int b = 0; b < FV_MEM_STRB_W; b++)
    if (s[b] === 1'b1) sb.write_byte(a + longint'(b), d[8*b+:8]);
    w_beat[p]++;
    if (fin) begin
      rsp_due[p].push_back(cycle + (fast ? 64'd1 : longint'($urandom_range(1, 30))));
      rsp_tag[p].push_back(wq_tag[p][0]);
      void'(wq_addr[p].pop_front());
      void'(wq_len[p].pop_front());
      void'(wq_tag[p].pop_front());
      w_beat[p] = 0;
    end
  endfunction

  local function logic [FV_MEM_DATA_W-1:0] rd_data();
    logic   [FV_MEM_DATA_W-1:0] d;
    longint                     a = rq_addr[0] + longint'(FV_MEM_BEAT_B * r_beat);
    for (int b = 0; b < FV_MEM_STRB_W; b++) d[8*b+:8] = sb.read_byte(a + longint'(b));
    return d;
  endfunction

  task run();
    flush();
    vif.recw_aw_ready <= 1'b0;
    vif.recw_w_ready  <= 1'b0;
    vif.recw_b_valid  <= 1'b0;
    vif.recw_b_resp   <= FV_MRSP_OKAY;
    vif.dbsv_ar_ready <= 1'b0;
    vif.dbsv_r_valid  <= 1'b0;
    vif.dbsv_r_last   <= 1'b0;
    vif.dbsv_r_resp   <= FV_MRSP_OKAY;
    vif.dbsv_aw_ready <= 1'b0;
    vif.dbsv_w_ready  <= 1'b0;
    vif.dbsv_b_valid  <= 1'b0;
    vif.dbsv_b_resp   <= FV_MRSP_OKAY;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        flush();
        vif.recw_aw_ready <= 1'b0;
        vif.recw_w_ready  <= 1'b0;
        vif.recw_b_valid  <= 1'b0;
        vif.dbsv_ar_ready <= 1'b0;
        vif.dbsv_r_valid  <= 1'b0;
        vif.dbsv_aw_ready <= 1'b0;
        vif.dbsv_w_ready  <= 1'b0;
        vif.dbsv_b_valid  <= 1'b0;
        if (vif.recw_aw_valid !== 1'b0 || vif.dbsv_aw_valid !== 1'b0 ||
            vif.dbsv_ar_valid !== 1'b0 || vif.done_valid !== 1'b0) begin
          fv_ut_report::error("dbf: request or done event during reset");
        end
        continue;
      end
      if ($isunknown(
          vif.done_valid
        ) || $isunknown(
          vif.recw_aw_valid
        ) || $isunknown(
          vif.dbsv_aw_valid
        ) || $isunknown(
          vif.dbsv_ar_valid
        )) begin
        fv_ut_report::error("dbf: output valid unknown");
      end
      // Done first: responses taken at this edge do not count for it
      if (vif.done_valid === 1'b1) sb.run_done(int'(vif.done_tag));
      if (vif.recw_b_valid === 1'b1) begin
        sb.write_rsp(b_tag[0]);
        n_out[0]--;
      end
      if (vif.dbsv_b_valid === 1'b1) begin
        sb.write_rsp(b_tag[1]);
        n_out[1]--;
      end
      if (vif.recw_aw_valid === 1'b1 && vif.recw_aw_ready === 1'b1) request(0, vif.recw_aw_data, 0);
      if (vif.dbsv_aw_valid === 1'b1 && vif.dbsv_aw_ready === 1'b1) request(1, vif.dbsv_aw_data, 0);
      if (vif.dbsv_ar_valid === 1'b1 && vif.dbsv_ar_ready === 1'b1) request(1, vif.dbsv_ar_data, 1);
      if (vif.recw_w_valid === 1'b1 && vif.recw_w_ready === 1'b1) begin
        beat(0, vif.recw_w_data, vif.recw_w_strb, vif.recw_w_last);
      end
      if (vif.dbsv_w_valid === 1'b1 && vif.dbsv_w_ready === 1'b1) begin
        beat(1, vif.dbsv_w_data, vif.dbsv_w_strb, vif.dbsv_w_last);
      end
      // Write responses, in order per port, none while withheld
      vif.recw_b_valid <= 1'b0;
      vif.dbsv_b_valid <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        phases(p);
        if (!held[p] && rsp_due[p].size() > 0 && rsp_due[p][0] <= cycle) begin
          if (p == 0) vif.recw_b_valid <= 1'b1;
          else vif.dbsv_b_valid <= 1'b1;
          b_tag[p] = rsp_tag[p].pop_front();
          void'(rsp_due[p].pop_front());
        end
      end
      // Read beats
      if (r_busy && vif.dbsv_r_ready === 1'b1) begin
        r_busy = 0;
        if (r_beat == rq_len[0]) begin
          void'(rq_addr.pop_front());
          void'(rq_len.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!r_busy) begin
        if (rq_addr.size() > 0 && (fast || $urandom_range(0, 99) < 70)) begin
          vif.dbsv_r_valid <= 1'b1;
          vif.dbsv_r_data  <= rd_data();
          vif.dbsv_r_last  <= r_beat == rq_len[0];
          r_busy = 1;
        end else begin
          vif.dbsv_r_valid <= 1'b0;
        end
      end
      vif.recw_aw_ready <= fast || late || 1'($urandom_range(0, 99) < 60);
      vif.recw_w_ready  <= fast || late || 1'($urandom_range(0, 99) < 60);
      vif.dbsv_ar_ready <= fast || 1'($urandom_range(0, 99) < 60);
      vif.dbsv_aw_ready <= fast || late || 1'($urandom_range(0, 99) < 60);
      vif.dbsv_w_ready  <= fast || late || 1'($urandom_range(0, 99) < 60);
    end
  endtask
endclass
