// fv_nbr_ut_mem: memory model of the clients colr and colw (doc/interfaces.rst, memory-port
// client interface) with the colocated records of doc/formats.rst (colocated motion data) as
// 32-bit words by byte address. Read requests are matched in order against the B-frame MB
// commands (address COLR + 16 x (MBY x W + MBX), LEN, CH, TAG, TAGV, CLI) and answered after a
// random latency, in request order, with one 128-bit beat or two 64-bit beats (low half first);
// the words returned are kept with the MB for its expected direct motion. Write requests are
// matched in order against the coding-final write-backs of I and P MBs (same address rule at
// COLW), the data beats against the model's colocated record (strobes all ones, w_last on the
// final beat, no beat before its request), and answered in order after a random latency. An
// aborted frame: requests accepted from its abort point on complete with FV_MRSP_DROP, reads
// with zero data, writes without changing memory (doc/architecture.rst, error handling by
// draining). mem_colr_r_ready must be 1 whenever a beat is offered.
class fv_nbr_ut_mem;
  typedef struct {
    fv_nbr_ut_mb mb;
    int          words[4];
    bit          drop;
  } req_t;

  virtual fv_nbr_if vif;
  fv_nbr_ut_trk trk;
  int mem[longint];  // 32-bit words by byte address
  // Expected requests, in order
  fv_nbr_ut_mb exp_rd[$];
  req_t exp_wr[$];
  // Tags whose frame is aborted (set by the MB-command driver at the abort point)
  bit aborting[FV_TAG_N];
  // Timing
  int ar_pct;
  int aw_pct;
  int w_pct;
  int lat_min;
  int lat_max;
  // Read returns and write responses in flight
  local req_t rd_q[$];
  local longint rd_due[$];
  local int rd_beat;
  local req_t wr_q[$];  // requests taken, data beats pending
  local int wr_beat;
  local req_t b_q[$];
  local longint b_due[$];
  local bit ar_rdy;
  local bit aw_rdy;
  local bit w_rdy;
  local bit r_vld;
  local bit b_vld;
  // Counters
  int reads;
  int writes;
  int drops;

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
    ar_pct   = 100;
    aw_pct   = 100;
    w_pct    = 100;
    lat_min  = 1;
    lat_max  = 1;
  endfunction

  task init();
    vif.ar_ready <= 1'b0;
    vif.r_valid  <= 1'b0;
    vif.r_data   <= '0;
    vif.r_last   <= 1'b0;
    vif.r_resp   <= '0;
    vif.aw_ready <= 1'b0;
    vif.w_ready  <= 1'b0;
    vif.b_valid  <= 1'b0;
    vif.b_resp   <= '0;
  endtask

  // Random colocated records of a frame of wmb x hmb MBs at base (B frames that read an area no
  // frame of the test wrote): intra MBs, and words with or without L0 motion, small vectors
  // (colZeroFlag candidates) and large ones
  function void preload(longint base, int wmb, int hmb);
    for (int a = 0; a < wmb * hmb; a++) begin
      bit intra;
      intra = $urandom_range(0, 5) == 0;
      for (int c = 0; c < 4; c++) begin
        int w;
        int x;
        int y;
        if (intra) begin
          w = 32'h2000_0000;
        end else if ($urandom_range(0, 4) == 0) begin
          w = 0;
        end else begin
          if ($urandom_range(0, 1) != 0) begin
            x = $urandom_range(0, 4) - 2;
            y = $urandom_range(0, 4) - 2;
          end else begin
            x = $urandom_range(0, 2 * 1024) - 1024;
            y = $urandom_range(0, 2 * 512) - 512;
          end
          w = (x & 32'h3fff) | ((y & 32'h3fff) << 14) | (1 << 28);
        end
        mem[base+16*a+4*c] = w;
      end
    end
  endfunction

  local function longint rec_addr(longint base, fv_nbr_ut_mb m, fv_nbr_ut_frame f);
    int a;
    a = m.mby * f.wmb + m.mbx;
    return base + 16 * longint'(a);
  endfunction

  local function void check_req(string what, logic [FV_MRQ_W-1:0] d, longint addr, fv_nbr_ut_mb m,
                                logic [FV_CLI_W-1:0] cli);
    longint got;
    got = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    if (got != addr || int'(d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]) != UT_REC_BEATS - 1 ||
        int'(d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]) != m.ch ||
        int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]) != m.tag || d[FV_MRQ_TAGV_LSB] !== 1'b1 ||
        d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] !== cli) begin
      fv_ut_report::error($sformatf(
                          {
                            "%s request of %s: ADDR 0x%0h LEN %0d CH %0d TAG %0d TAGV %0d CLI ",
                            "%0d, expected ADDR 0x%0h LEN %0d CH %0d TAG %0d TAGV 1 CLI %0d"
                          },
                          what,
                          m.describe(),
                          got,
                          d[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W],
                          d[FV_MRQ_CH_LSB+:FV_MRQ_CH_W],
                          d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W],
                          d[FV_MRQ_TAGV_LSB],
                          d[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W],
                          addr,
                          UT_REC_BEATS - 1,
                          m.ch,
                          m.tag,
                          cli
                          ));
    end
  endfunction

  local function int lat();
    return $urandom_range(lat_min, lat_max);
  endfunction

  // Read requests and read data
  local task step_rd();
    if (r_vld && vif.r_ready !== 1'b1) begin
      fv_ut_report::error("mem_colr_r_ready is not 1 while a read beat is offered");
    end
    if (r_vld) begin
      rd_beat++;
      if (rd_beat == UT_REC_BEATS) begin
        rd_beat = 0;
        void'(rd_q.pop_front());
        void'(rd_due.pop_front());
      end
    end
    if (vif.ar_valid && ar_rdy) begin
      req_t           r;
      fv_nbr_ut_frame f;
      if (exp_rd.size() == 0) begin
        fv_ut_report::error("colocated read request without a B-frame MB command");
      end else begin
        r.mb = exp_rd.pop_front();
        f    = r.mb.frm;
        check_req("colocated read", vif.ar_data, rec_addr(f.colr_base, r.mb, f), r.mb, FV_CLI_COLR);
        r.drop = aborting[r.mb.tag];
        for (int c = 0; c < 4; c++) begin
          longint a;
          a = rec_addr(f.colr_base, r.mb, f) + 4 * c;
          if (r.drop) r.words[c] = 0;
          else if (mem.exists(a)) r.words[c] = mem[a];
          else begin
            r.words[c] = 0;
            fv_ut_report::error(
              $sformatf("colocated read of %s at 0x%0h: never written", r.mb.describe(), a));
          end
          r.mb.colw[c] = r.words[c];
        end
        r.mb.col_known = 1'b1;
        if (r.drop) drops++;
        reads++;
        rd_q.push_back(r);
        rd_due.push_back(trk.cyc + longint'(lat()));
      end
    end
    ar_rdy = $urandom_range(1, 100) <= ar_pct;
    vif.ar_ready <= ar_rdy;
    r_vld = rd_q.size() != 0 && rd_due[0] <= trk.cyc;
    vif.r_valid <= r_vld;
    if (r_vld) begin
      logic [FV_MEM_DATA_W-1:0] d;
      for (int c = 0; c < FV_MEM_DATA_W / 32; c++)
      d[32*c+:32] = rd_q[0].words[rd_beat*(FV_MEM_DATA_W/32)+c];
      vif.r_data <= d;
      vif.r_last <= rd_beat == UT_REC_BEATS - 1;
      vif.r_resp <= rd_q[0].drop ? FV_MRSP_DROP : FV_MRSP_OKAY;
    end else begin
      vif.r_data <= {(FV_MEM_DATA_W / 32) {$urandom()}};
      vif.r_last <= 1'($urandom_range(0, 1));
      vif.r_resp <= FV_MRSP_W'($urandom_range(0, 3));
    end
  endtask

  // Write requests, data and responses
  local task step_wr();
    if (b_vld) begin
      req_t           r;
      fv_nbr_ut_frame f;
      r = b_q.pop_front();
      void'(b_due.pop_front());
      f = r.mb.frm;
      f.wr_resp++;
      f.last_b_cyc = trk.cyc;
    end
    if (vif.aw_valid && aw_rdy) begin
      req_t           r;
      fv_nbr_ut_frame f;
      if (exp_wr.size() == 0) begin
        fv_ut_report::error("colocated write request without an I or P coding-final write-back");
      end else begin
        r = exp_wr.pop_front();
        f = r.mb.frm;
        check_req("colocated write", vif.aw_data, rec_addr(f.colw_base, r.mb, f), r.mb,
                  FV_CLI_COLW);
        r.drop = aborting[r.mb.tag];
        f.wr_taken++;
        wr_q.push_back(r);
      end
    end
    if (vif.w_valid && w_rdy) begin
      if (wr_q.size() == 0) begin
        fv_ut_report::error("colocated write beat before its write request");
      end else begin
        logic           [FV_MEM_DATA_W-1:0] d;
        fv_nbr_ut_frame                     f;
        for (int c = 0; c < FV_MEM_DATA_W / 32; c++) begin
          d[32*c+:32] = wr_q[0].words[wr_beat*(FV_MEM_DATA_W/32)+c];
        end
        if (vif.w_data !== d || vif.w_strb !== '1 || vif.w_last !== (wr_beat == UT_REC_BEATS - 1)
            ) begin
          fv_nbr_ut_brk::error("colw", $sformatf(
                               {
                                 "colocated write of %s, beat %0d: data %h strobes %h last %b, ",
                                 "expected %h, all ones, %b"
                               },
                               wr_q[0].mb.describe(),
                               wr_beat,
                               vif.w_data,
                               vif.w_strb,
                               vif.w_last,
                               d,
                               wr_beat == UT_REC_BEATS - 1
                               ));
        end
        wr_beat++;
        if (wr_beat == UT_REC_BEATS) begin
          req_t r;
          wr_beat = 0;
          r       = wr_q.pop_front();
          f       = r.mb.frm;
          if (!r.drop) begin
            for (int c = 0; c < 4; c++) mem[rec_addr(f.colw_base, r.mb, f)+4*c] = r.words[c];
          end else begin
            drops++;
          end
          writes++;
          b_q.push_back(r);
          b_due.push_back(trk.cyc + longint'(lat()));
        end
      end
    end
    aw_rdy = $urandom_range(1, 100) <= aw_pct;
    w_rdy  = $urandom_range(1, 100) <= w_pct;
    vif.aw_ready <= aw_rdy;
    vif.w_ready  <= w_rdy;
    b_vld = b_q.size() != 0 && b_due[0] <= trk.cyc;
    vif.b_valid <= b_vld;
    vif.b_resp <= b_vld ? (b_q[0].drop ? FV_MRSP_DROP : FV_MRSP_OKAY) : FV_MRSP_W'($urandom_range(
      0, 3
    ));
  endtask

  // Reset under traffic: every request in flight and every expectation is dropped
  function void reset();
    rd_q.delete();
    rd_due.delete();
    wr_q.delete();
    b_q.delete();
    b_due.delete();
    exp_rd.delete();
    exp_wr.delete();
    rd_beat = 0;
    wr_beat = 0;
    ar_rdy  = 1'b0;
    aw_rdy  = 1'b0;
    w_rdy   = 1'b0;
    r_vld   = 1'b0;
    b_vld   = 1'b0;
    foreach (aborting[t]) aborting[t] = 1'b0;
  endfunction

  function bit idle();
    return rd_q.size() == 0 && wr_q.size() == 0 && b_q.size() == 0 && exp_rd.size() == 0 &&
        exp_wr.size() == 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        step_rd();
        step_wr();
      end
    end
  endtask
endclass
