// fv_fme_ut_rfn: refinement's side of the refinement-to-fractional handoff (doc/interfaces.rst,
// stage handoff and refinement to fractional; doc/fme.rst, handoff from refinement). The producer
// P: write half wh (reset 0) and free count (reset 2); it writes an MB's half while it owns it:
// the 24 source words, the NB blocks of each region and the result entries of every searched list
// (an MB without windows: the nine list-0 entries, all zero), one write per port and cycle with
// probability wr_pct, in random order, plus words fme must ignore (list-1 entries of a P or I MB,
// blocks of unused regions; with extra set). The header follows at the earliest in the cycle after
// the last write, delayed with offer_pct, and is held until the transfer. With the free count at 2
// (fme owns no half), the next MB may be written into half wh ^ 1 before the header of half wh
// transfers (the producer rule of doc/fme.rst), with probability next_pct, the writes of both
// halves interleaved. A release increments the free count in the cycle after the pulse, and the
// released half may be written from then on. Checked: a release only of an owned half, ready never
// unknown.
class fv_fme_ut_rfn;
  virtual fv_fme_if vif;
  fv_fme_ut_trk trk;
  fv_fme_ut_ftab ftab;
  int wr_pct;
  int offer_pct;
  int next_pct;
  bit extra;  // also write words fme must ignore
  int sent;  // headers transferred
  int next_half_writes;  // writes to wh ^ 1 before the header of wh transferred
  int both_owned;  // cycles in which fme owns both halves
  local int wh;
  local int free_cnt;
  local int owned;
  local int next;  // next MB to write
  local int njobs;  // MBs being written or offered: job 0 in half wh, job 1 in wh ^ 1
  local int job_mb[2];
  local int job_half[2];
  local int job_src[2][$];
  local int job_reg[2][$];
  local int job_res[2][$];
  local bit offered;  // job 0's header is offered

  function new(virtual fv_fme_if vif, fv_fme_ut_trk trk, fv_fme_ut_ftab ftab);
    this.vif  = vif;
    this.trk  = trk;
    this.ftab = ftab;
    wr_pct    = 100;
    offer_pct = 100;
    next_pct  = 100;
    extra     = 1'b1;
    free_cnt  = 2;
  endfunction

  local task idle_ports();
    vif.wr_en   <= 1'b0;
    vif.wr_half <= 1'($urandom);
    vif.wr_addr <= FV_RFB_AW'($urandom);
    vif.wr_data <= {$urandom, $urandom, $urandom, $urandom};
    vif.bw_en   <= 1'b0;
    vif.bw_half <= 1'($urandom);
    vif.bw_addr <= FV_RFG_AW'($urandom);
    vif.rw_en   <= 1'b0;
    vif.rw_half <= 1'($urandom);
    vif.rw_addr <= FV_RFR_AW'($urandom);
  endtask

  task init();
    idle_ports();
    vif.bw_data   <= '0;
    vif.rw_data   <= '0;
    vif.hdr_valid <= 1'b0;
    vif.hdr_data  <= '0;
  endtask

  // Reset of the test: both halves return to the producer, the next MB written is `from`
  function void reset(int from);
    wh       = 0;
    free_cnt = 2;
    owned    = 0;
    njobs    = 0;
    offered  = 1'b0;
    next     = from;
    sent     = from;
    for (int j = 0; j < 2; j++) begin
      job_src[j].delete();
      job_reg[j].delete();
      job_res[j].delete();
    end
  endfunction

  function bit idle();
    return owned == 0 && njobs == 0;
  endfunction

  function int next_mb();
    return next;
  endfunction

  local function void start_job(int j, int half);
    fv_fme_ut_mb mb;
    mb          = trk.mbs[next];
    job_mb[j]   = next;
    job_half[j] = half;
    job_src[j].delete();
    job_reg[j].delete();
    job_res[j].delete();
    for (int w = 0; w < FV_RFB_WORDS; w++) job_src[j].push_back(w);
    for (int n = 0; n < FV_NREGION; n++) begin
      // Blocks of unused regions are written now and then: fme must not use them
      if (n < mb.nwin || (extra && $urandom_range(0, 3) == 0)) begin
        for (int k = 0; k < UT_NB; k++) job_reg[j].push_back(n * UT_NB + k);
      end
    end
    for (int l = 0; l < FV_NLIST; l++) begin
      if (mb.luse[l] || (l == 0 && mb.luse == 0) || (extra && $urandom_range(0, 2) == 0)) begin
        for (int p = 0; p < 9; p++) job_res[j].push_back(9 * l + p);
      end
    end
    next++;
    njobs++;
  endfunction

  // Takes one random element of a pending list
  local function int take(ref int q[$]);
    int i;
    int v;
    i = $urandom_range(0, q.size() - 1);
    v = q[i];
    q.delete(i);
    return v;
  endfunction

  local function logic [FV_RFR_W-1:0] garbage_entry();
    logic [FV_RFR_W-1:0] e;
    for (int b = 0; b < FV_RFR_W; b += 32) e[b+:32] = $urandom;
    e[FV_RFR_VLD_LSB]                 = 1'b1;
    e[FV_RFR_COST_LSB+:FV_RFR_COST_W] = FV_RFR_COST_W'($urandom_range(0, 3));
    return e;
  endfunction

  local function logic [FV_BRD_W-1:0] garbage_block();
    logic [FV_BRD_W-1:0] b;
    for (int i = 0; i < FV_BRD_W; i += 32) b[i+:32] = $urandom;
    return b;
  endfunction

  // Job whose word a port writes next: job 0 or job 1 (the next half), at random while both
  // have words pending; -1 when neither has
  local function int pick(int n0, int n1);
    if (n0 != 0 && (njobs == 1 || n1 == 0 || $urandom_range(0, 1) == 0)) return 0;
    if (njobs == 2 && n1 != 0) return 1;
    return -1;
  endfunction

  // One write per port and cycle, with probability wr_pct
  local task write();
    int j;
    j = pick(job_src[0].size(), (njobs == 2) ? job_src[1].size() : 0);
    if (j >= 0 && $urandom_range(1, 100) <= wr_pct) begin
      int a;
      a = take(job_src[j]);
      if (j == 1) next_half_writes++;
      vif.wr_en   <= 1'b1;
      vif.wr_half <= 1'(job_half[j]);
      vif.wr_addr <= FV_RFB_AW'(a);
      vif.wr_data <= trk.mbs[job_mb[j]].src[a];
    end
    j = pick(job_reg[0].size(), (njobs == 2) ? job_reg[1].size() : 0);
    if (j >= 0 && $urandom_range(1, 100) <= wr_pct) begin
      int          a;
      fv_fme_ut_mb mb;
      mb = trk.mbs[job_mb[j]];
      a  = take(job_reg[j]);
      if (j == 1) next_half_writes++;
      vif.bw_en   <= 1'b1;
      vif.bw_half <= 1'(job_half[j]);
      vif.bw_addr <= FV_RFG_AW'(a);
      vif.bw_data <= (a / UT_NB < mb.nwin) ? mb.block(a / UT_NB, a % UT_NB) : garbage_block();
    end
    j = pick(job_res[0].size(), (njobs == 2) ? job_res[1].size() : 0);
    if (j >= 0 && $urandom_range(1, 100) <= wr_pct) begin
      int          a;
      int          l;
      fv_fme_ut_mb mb;
      mb = trk.mbs[job_mb[j]];
      a  = take(job_res[j]);
      l  = a / 9;
      if (j == 1) next_half_writes++;
      vif.rw_en <= 1'b1;
      vif.rw_half <= 1'(job_half[j]);
      vif.rw_addr <= FV_RFR_AW'(a);
      vif.rw_data <= (mb.luse[l] || (l == 0 && mb.luse == 0)) ? mb.entry(
        l, a % 9
      ) : garbage_entry();
    end
  endtask

  local function bit written(int j);
    return job_src[j].size() == 0 && job_reg[j].size() == 0 && job_res[j].size() == 0;
  endfunction

  task step();
    bit xfer;
    bit rel;
    bit done0;
    xfer = vif.hdr_valid && vif.hdr_ready;
    rel  = vif.rel;
    if (vif.hdr_ready === 1'bx || vif.rel === 1'bx) begin
      fv_ut_report::error("rfn_fme_hdr_ready or rfn_fme_rel unknown");
    end
    if (rel && owned == 0) fv_ut_report::error("rfn_fme_rel with no half owned by fme");
    if (xfer) begin
      if (!offered || njobs == 0) fv_ut_report::error("header transfer of the test bench lost");
      trk.rfn_xfer[job_mb[0]] = trk.cyc;
      sent++;
      owned++;
      wh       = wh ^ 1;
      free_cnt = free_cnt - 1;
      offered  = 1'b0;
      if (njobs == 2) begin
        job_mb[0]   = job_mb[1];
        job_half[0] = job_half[1];
        job_src[0]  = job_src[1];
        job_reg[0]  = job_reg[1];
        job_res[0]  = job_res[1];
      end
      njobs--;
    end
    if (rel) begin
      owned--;
      free_cnt++;
    end
    if (owned == 2) both_owned++;
    if (owned > 2) fv_ut_report::error("fme owns more than two halves");
    idle_ports();
    // Start writing an MB: into half wh, or into wh ^ 1 under the producer rule
    if (next < trk.mbs.size()) begin
      if (njobs == 0 && free_cnt >= 1) begin
        if (ftab.ready(trk.mbs[next].frame)) start_job(0, wh);
      end else if (njobs == 1 && free_cnt == 2 && $urandom_range(1, 100) <= next_pct) begin
        if (ftab.ready(trk.mbs[next].frame)) start_job(1, wh ^ 1);
      end
    end
    // Header of job 0 once its writes ended in an earlier cycle
    done0 = njobs != 0 && written(0);
    if (njobs != 0) write();
    if (done0 && !offered && free_cnt >= 1 && $urandom_range(1, 100) <= offer_pct) begin
      offered = 1'b1;
    end
    vif.hdr_valid <= offered;
    if (offered) vif.hdr_data <= trk.mbs[job_mb[0]].rfh();
  endtask
endclass
