// fv_src_ut_mem: client-side memory responder of the source fetch testbench (memory-port
// client interface of doc/interfaces.rst). Takes read requests with random acceptance delays,
// returns exactly LEN + 1 beats per request in request order after a random latency, with
// random gaps between beats, r_last on the final beat, data from the planes of the request's
// frame; bursts of aborted frames with FV_MRSP_DROP and zero data, a few others with SLVERR or
// DECERR and their data. An offered beat is held while r_ready is low, and src's r_ready rule
// is checked: high in every cycle but the one after the last beat of an odd NV12 chroma row
// (doc/src.rst, assembly). Each request is checked against the request that doc/src.rst gives
// for it (address, length, order, CH, TAG, TAGV, CLI) and on its own: beat aligned, not
// across 4 KB, inside one picture row of one source plane of its frame.
class fv_src_ut_mem;
  virtual fv_src_if vif;
  fv_src_ut_sch sch;
  int ar_gap_pct;
  int r_gap_pct;
  int lat_min;
  int lat_max;
  int requests;
  int beats;
  int split_reqs;  // requests that end at a 4 KB boundary inside a row
  int bubbles;  // r_ready low cycles seen (all of them documented)
  int err_bursts;  // bursts answered with SLVERR or DECERR
  int drop_bursts;  // bursts of aborted frames (DROP, zero data)
  local fv_src_ut_req pend[$];  // accepted, expected attribution
  local longint pend_addr[$];  // accepted, actual address
  local int pend_beats[$];  // accepted, actual beat count
  local longint pend_due[$];  // cycle from which the first beat may be returned
  local logic [FV_MRSP_W-1:0] pend_resp[$];  // response code of the burst
  local int beat;
  local bit bubble_next;
  local longint cyc;

  function new(virtual fv_src_if vif, fv_src_ut_sch sch);
    this.vif = vif;
    this.sch = sch;
  endfunction

  function bit idle();
    return pend.size() == 0;
  endfunction

  local function void reset_state();
    pend.delete();
    pend_addr.delete();
    pend_beats.delete();
    pend_due.delete();
    pend_resp.delete();
    beat        = 0;
    bubble_next = 1'b0;
  endfunction

  // Checks one accepted request and queues it
  local function void take_request();
    logic           [FV_MRQ_W-1:0] d;
    longint                        addr;
    int                            nbeats;
    int                            ch;
    int                            tag;
    fv_src_ut_req                  e;
    fv_src_ut_frame                f;
    d      = vif.ar_data;
    addr   = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    nbeats = int'(d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]) + 1;
    ch     = int'(d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]);
    tag    = int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
    requests++;
    if (addr % longint'(FV_MEM_BEAT_B) != 0)
      fv_ut_report::error($sformatf("read at 0x%0h not beat aligned", addr));
    if ((addr % 4096) + longint'(nbeats * FV_MEM_BEAT_B) > 4096) begin
      fv_ut_report::error($sformatf("read at 0x%0h of %0d beats crosses 4 KB", addr, nbeats));
    end
    if (d[FV_MRQ_TAGV_LSB] !== 1'b1) fv_ut_report::error("read request with TAGV = 0");
    if (d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] !== FV_CLI_SRC) begin
      fv_ut_report::error("read request with CLI other than FV_CLI_SRC");
    end
    f = sch.tag_frame[tag];
    if (f == null) begin
      fv_ut_report::error($sformatf("read request for tag %0d without a frame", tag));
    end else if (!f.inside_rows(addr, nbeats * FV_MEM_BEAT_B)) begin
      fv_ut_report::error(
        $sformatf(
        "read at 0x%0h of %0d beats outside the picture rows of %s", addr, nbeats, f.describe()));
    end
    if (sch.req_q.size() == 0) begin
      fv_ut_report::error($sformatf("unexpected read request at 0x%0h", addr));
      e = new(addr, nbeats, 0, 0, 1'b1, 1'b0, ch, tag);
    end else begin
      e = sch.req_q.pop_front();
      if (e.addr != addr || e.beats != nbeats || e.ch != ch || e.tag != tag) begin
        fv_ut_report::error($sformatf(
                            {
                              "read request 0x%0h %0d beats ch %0d tag %0d, ",
                              "expected 0x%0h %0d beats ch %0d tag %0d (plane %0d row %0d)"
                            },
                            addr,
                            nbeats,
                            ch,
                            tag,
                            e.addr,
                            e.beats,
                            e.ch,
                            e.tag,
                            e.plane,
                            e.row
                            ));
      end
      if (!e.row_last) split_reqs++;
    end
    pend.push_back(e);
    pend_addr.push_back(addr);
    pend_beats.push_back(nbeats);
    pend_due.push_back(cyc + longint'($urandom_range(lat_min, lat_max)));
    // aborted frames complete with DROP and zero data; one burst in fifty carries a bus error
    // with its data (src uses the data as is, doc/src.rst, abort and errors)
    if (f != null && f.drop) begin
      pend_resp.push_back(FV_MRSP_DROP);
      drop_bursts++;
    end else if ($urandom_range(0, 49) == 0) begin
      pend_resp.push_back(($urandom_range(0, 1) != 0) ? FV_MRSP_SLVERR : FV_MRSP_DECERR);
      err_bursts++;
    end else begin
      pend_resp.push_back(FV_MRSP_OKAY);
    end
  endfunction

  local function logic [FV_MEM_DATA_W-1:0] beat_data(int tag, longint addr);
    logic           [FV_MEM_DATA_W-1:0] d;
    fv_src_ut_frame                     f;
    f = sch.tag_frame[tag];
    for (int i = 0; i < FV_MEM_BEAT_B; i++) begin
      byte unsigned v;
      if (f == null || !f.mem_byte(addr + longint'(i), v)) v = 8'($urandom);
      d[8*i+:8] = v;
    end
    return d;
  endfunction

  task run();
    vif.ar_ready <= 1'b0;
    vif.r_valid  <= 1'b0;
    vif.r_last   <= 1'b0;
    vif.r_resp   <= FV_MRSP_OKAY;
    vif.r_data   <= '0;
    reset_state();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!vif.rst_n) begin
        vif.ar_ready <= 1'b0;
        vif.r_valid  <= 1'b0;
        reset_state();
        continue;
      end
      // src's r_ready: low only in the cycle after the last beat of an odd NV12 chroma row
      if (vif.r_ready !== !bubble_next) begin
        fv_ut_report::error(
          $sformatf("mem_src_r_ready = %b, expected %b (bubble rule)", vif.r_ready, !bubble_next));
      end
      if (vif.r_ready === 1'b0) bubbles++;
      bubble_next = 1'b0;
      if (vif.r_valid && vif.r_ready) begin
        beats++;
        beat++;
        if (beat == pend_beats[0]) begin
          bubble_next = pend[0].bubble_after_last();
          void'(pend.pop_front());
          void'(pend_addr.pop_front());
          void'(pend_beats.pop_front());
          void'(pend_due.pop_front());
          void'(pend_resp.pop_front());
          beat = 0;
        end
      end
      if (vif.ar_valid && vif.ar_ready) take_request();
      vif.ar_ready <= ($urandom_range(0, 99) >= ar_gap_pct);
      if (vif.r_valid && !vif.r_ready) continue;  // the offered beat stays
      if (pend.size() != 0 && pend_due[0] <= cyc && $urandom_range(0, 99) >= r_gap_pct) begin
        vif.r_valid <= 1'b1;
        if (pend_resp[0] == FV_MRSP_DROP) vif.r_data <= '0;
        else vif.r_data <= beat_data(pend[0].tag, pend_addr[0] + longint'(beat * FV_MEM_BEAT_B));
        vif.r_last <= (beat == pend_beats[0] - 1);
        vif.r_resp <= pend_resp[0];
      end else begin
        vif.r_valid <= 1'b0;
        vif.r_last  <= 1'b0;
      end
    end
  endtask
endclass
