// fv_tq_mb_nbr: model of nbr's side of tq's interfaces (doc/interfaces.rst, neighbor
// scoreboard and neighbor context interface). The coding-final counter of a tag is 1 + POS of
// its latest write-back, published in the cycle after the write-back is applied, and 0 again
// in the cycle after the run's last MB is applied. A total_coeff query must respect the wait
// rule; its response (random counts, zero where the neighbor is unavailable) comes after a
// random delay and is recorded for the scoreboard. Ready of the query and write-back streams
// is random; in fast mode (throughput measurement) both are always ready and the response
// comes without delay.
class fv_tq_mb_nbr;

  virtual fv_tq_mb_if                vif;
  fv_tq_mb_sb                        sb;
  int                                queries;
  bit                                fast;
  local int                          cnt       [4];
  local logic         [FV_NNR_W-1:0] rsp_q     [$];
  local int                          rsp_delay;
  local int                          pub_tag;
  local int                          pub_val;
  local bit                          pub_pend;
  local bit                          clr_pend;

  function new(virtual fv_tq_mb_if vif, fv_tq_mb_sb sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  local function void query(logic [FV_MBH_W-1:0] h);
    int                  tag = int'(h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]);
    int                  pos = int'(h[FV_MBH_POS_LSB+:FV_MBH_POS_W]);
    bit                  depv = h[FV_MBH_DEPV_LSB];
    int                  dep = int'(h[FV_MBH_DEP_LSB+:FV_MBH_DEP_W]);
    logic [FV_AVL_W-1:0] avl = h[FV_MBH_AVL_LSB+:FV_MBH_AVL_W];
    logic [FV_NNR_W-1:0] r = '0;
    int                  na                                          [8];
    int                  nb                                          [8];
    queries++;
    if (depv && !(cnt[tag] > dep)) begin
      fv_ut_report::error(
        $sformatf(
        "tq_nbr_nq: query of tag %0d POS %0d before the write-back of DEP %0d", tag, pos, dep));
    end
    for (int i = 0; i < 8; i++) begin
      na[i] = avl[FV_AVL_A] ? ($urandom_range(0, 3) == 0 ? 16 : $urandom_range(0, 16)) : 0;
      nb[i] = avl[FV_AVL_B] ? ($urandom_range(0, 3) == 0 ? 16 : $urandom_range(0, 16)) : 0;
      r[FV_NNR_NA_LSB+i*FV_NNR_NA_W+:FV_NNR_NA_W] = FV_NNR_NA_W'(na[i]);
      r[FV_NNR_NB_LSB+i*FV_NNR_NB_W+:FV_NNR_NB_W] = FV_NNR_NB_W'(nb[i]);
    end
    sb.nbr_response(h, na, nb);
    rsp_q.push_back(r);
  endfunction

  task run();
    vif.nr_valid <= 1'b0;
    vif.nq_ready <= 1'b0;
    vif.wc_ready <= 1'b0;
    vif.cf_nxt   <= '0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        foreach (cnt[i]) cnt[i] = 0;
        rsp_q.delete();
        pub_pend = 0;
        clr_pend = 0;
        vif.nr_valid <= 1'b0;
        vif.nq_ready <= 1'b0;
        vif.wc_ready <= 1'b0;
        vif.cf_nxt   <= '0;
        continue;
      end
      // Publication of the counter applied at the previous edge
      if (pub_pend) begin
        vif.cf_nxt[pub_tag*(FV_POS_W+1)+:FV_POS_W+1] <= (FV_POS_W + 1)'(clr_pend ? 0 : pub_val);
        cnt[pub_tag] = clr_pend ? 0 : pub_val;
        pub_pend     = 0;
        clr_pend     = 0;
      end
      if (vif.nq_valid === 1'b1 && vif.nq_ready === 1'b1) query(vif.nq_data);
      if (vif.nr_valid === 1'b1 && vif.nr_ready === 1'b1) begin
        vif.nr_valid <= 1'b0;
        void'(rsp_q.pop_front());
        rsp_delay = (!fast && $urandom_range(0, 3) == 0) ? $urandom_range(0, 30) : 0;
      end else if (vif.nr_valid !== 1'b1 && rsp_q.size() > 0) begin
        if (rsp_delay > 0) begin
          rsp_delay--;
        end else begin
          vif.nr_valid <= 1'b1;
          vif.nr_data  <= rsp_q[0];
        end
      end
      if (vif.wc_valid === 1'b1 && vif.wc_ready === 1'b1) begin
        logic [FV_MBH_W-1:0] h = vif.wc_data[FV_NWC_MBH_LSB+:FV_NWC_MBH_W];
        sb.check_wc(vif.wc_data);
        pub_tag  = int'(h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]);
        pub_val  = int'(h[FV_MBH_POS_LSB+:FV_MBH_POS_W]) + 1;
        pub_pend = 1;
        clr_pend = h[FV_MBH_FLG_LSB+FV_MBF_RUN_LAST];
      end
      vif.nq_ready <= fast || 1'($urandom_range(0, 99) < 70);
      vif.wc_ready <= fast || 1'($urandom_range(0, 99) < 70);
    end
  endtask
endclass
