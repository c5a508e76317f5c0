// fv_mem_chk: bound checker of fv_mem_port (client interfaces, AXI4 master, error stream,
// outstanding limits, write-slot reservation, write data phase).
// Client rules (doc/interfaces.rst, memory-port client interface): request payload held until
// ready, CLI equal to the port's client number, beat-aligned address, no 4 KB crossing; read
// beats held until ready, exactly LEN + 1 beats per burst with r_last on the final one, in
// request order; write beats held until ready, w_last on beat LEN; one b_valid per request; per
// write client at most ORD_DEPTH + 1 bursts past their last beat without a response (the
// response order queue, where a locally completed burst waits behind the AXI bursts before it)
// and ORD_DEPTH + 3 requests without a response (with the two of the request skid buffer).
// AXI side: payload held until ready on AR, AW and W, INCR bursts of the bus width, no 4 KB
// crossing, at most MAX_RD_OUT reads and MAX_WR_OUT writes outstanding, RLAST after ARLEN + 1
// beats per ID. Core side: write slots within their pools, the owner of the data phase one-hot.
module fv_mem_chk #(
  parameter int              NCLI       = 11,
  parameter int              MRQ_W      = 56,
  parameter int              ADDR_W     = 40,
  parameter int              LEN_W      = 5,
  parameter int              CLI_LSB    = 52,
  parameter int              CLI_W      = 4,
  parameter int              DATA_W     = 128,
  parameter int              ID_W       = 4,
  parameter int              MAX_RD_OUT = 32,
  parameter int              MAX_WR_OUT = 16,
  parameter int              ORD_DEPTH  = 16,
  parameter int              RSV_REC    = 4,
  parameter int              RSV_BS     = 4,
  parameter int              MERR_W     = 54,
  parameter int              RESP_LSB   = 12,
  parameter logic [NCLI-1:0] RD_MASK    = 11'h29F,
  parameter logic [NCLI-1:0] WR_MASK    = 11'h5E1,
  parameter logic [NCLI-1:0] REC_MASK   = 11'h040,
  parameter logic [NCLI-1:0] BS_MASK    = 11'h500
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     axi_clk,
  input logic                     axi_rst_n,
  // Client ports, packed by client number
  input logic [         NCLI-1:0] ar_valid,
  input logic [         NCLI-1:0] ar_ready,
  input logic [   NCLI*MRQ_W-1:0] ar_rec,
  input logic [         NCLI-1:0] r_valid,
  input logic [         NCLI-1:0] r_ready,
  input logic [  NCLI*DATA_W-1:0] r_data,
  input logic [         NCLI-1:0] r_last,
  input logic [       NCLI*2-1:0] r_resp,
  input logic [         NCLI-1:0] aw_valid,
  input logic [         NCLI-1:0] aw_ready,
  input logic [   NCLI*MRQ_W-1:0] aw_rec,
  input logic [         NCLI-1:0] w_valid,
  input logic [         NCLI-1:0] w_ready,
  input logic [  NCLI*DATA_W-1:0] w_data,
  input logic [NCLI*DATA_W/8-1:0] w_strb,
  input logic [         NCLI-1:0] w_last,
  input logic [         NCLI-1:0] b_valid,
  // Error stream
  input logic                     err_valid,
  input logic                     err_ready,
  input logic [       MERR_W-1:0] err_data,
  // Core-side state of the write path
  input logic                     wr_busy,
  input logic [         NCLI-1:0] wr_owner,
  input logic [        LEN_W-1:0] wr_cnt,
  input logic [        LEN_W-1:0] wr_len,
  input logic [         NCLI-1:0] wr_gnt,
  input logic                     wr_sel_drop,
  input logic                     wr_sel_own,
  input logic [         NCLI-1:0] wr_ret_valid,
  input logic [         NCLI-1:0] wr_ret_own,
  input logic [         NCLI-1:0] rd_gnt,
  // Soft-reset drain and the W register input (doc/mem.rst, soft-reset drain)
  input logic                     sch_drain,
  input logic                     w_reg_in_valid,
  input logic                     w_reg_in_ready,
  input logic [     DATA_W/8-1:0] w_reg_in_strb,
  // AXI4 master
  input logic [         ID_W-1:0] m_axi_awid,
  input logic [       ADDR_W-1:0] m_axi_awaddr,
  input logic [              7:0] m_axi_awlen,
  input logic [              2:0] m_axi_awsize,
  input logic [              1:0] m_axi_awburst,
  input logic                     m_axi_awvalid,
  input logic                     m_axi_awready,
  input logic [       DATA_W-1:0] m_axi_wdata,
  input logic [     DATA_W/8-1:0] m_axi_wstrb,
  input logic                     m_axi_wlast,
  input logic                     m_axi_wvalid,
  input logic                     m_axi_wready,
  input logic [         ID_W-1:0] m_axi_bid,
  input logic                     m_axi_bvalid,
  input logic                     m_axi_bready,
  input logic [         ID_W-1:0] m_axi_arid,
  input logic [       ADDR_W-1:0] m_axi_araddr,
  input logic [              7:0] m_axi_arlen,
  input logic [              2:0] m_axi_arsize,
  input logic [              1:0] m_axi_arburst,
  input logic                     m_axi_arvalid,
  input logic                     m_axi_arready,
  input logic [         ID_W-1:0] m_axi_rid,
  input logic                     m_axi_rlast,
  input logic                     m_axi_rvalid,
  input logic                     m_axi_rready
);

  localparam int BEAT_B = DATA_W / 8;
  localparam int SIZE = $clog2(BEAT_B);
  localparam int RSV_SH = MAX_WR_OUT - RSV_REC - RSV_BS;

  // ---------------------------------------------------------------- core clock
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Burst fits below the next 4 KB boundary and starts on a beat.
  function automatic bit burst_ok(logic [ADDR_W-1:0] addr, int unsigned len);
    longint unsigned a = longint'(addr);
    longint unsigned bytes = (longint'(len) + 1) * longint'(BEAT_B);
    return (a % longint'(BEAT_B) == 0) && ((a % 4096) + bytes <= 4096);
  endfunction

  for (genvar i = 0; i < NCLI; i++) begin : g_cli
    // Payload-hold rules compare with copies registered here: Verilator 5.052 evaluates
    // $stable and $past wrongly inside a generate loop of more than one iteration.
    wire  [      MRQ_W-1:0] arq = ar_rec[i*MRQ_W+:MRQ_W];
    wire  [      MRQ_W-1:0] awq = aw_rec[i*MRQ_W+:MRQ_W];
    wire  [     DATA_W+2:0] rbeat = {r_data[i*DATA_W+:DATA_W], r_last[i], r_resp[2*i+:2]};
    wire  [DATA_W+BEAT_B:0] wbeat = {w_data[i*DATA_W+:DATA_W], w_strb[i*BEAT_B+:BEAT_B], w_last[i]};
    logic [      MRQ_W-1:0] arq_q;
    logic [      MRQ_W-1:0] awq_q;
    logic [     DATA_W+2:0] rbeat_q;
    logic [DATA_W+BEAT_B:0] wbeat_q;
    logic                   ar_wait_q;
    logic                   aw_wait_q;
    logic                   r_wait_q;
    logic                   w_wait_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ar_wait_q <= 1'b0;
        aw_wait_q <= 1'b0;
        r_wait_q  <= 1'b0;
        w_wait_q  <= 1'b0;
      end else begin
        ar_wait_q <= ar_valid[i] && !ar_ready[i];
        aw_wait_q <= aw_valid[i] && !aw_ready[i];
        r_wait_q  <= r_valid[i] && !r_ready[i];
        w_wait_q  <= w_valid[i] && !w_ready[i];
      end
    end
    always @(posedge clk) begin
      arq_q   <= arq;
      awq_q   <= awq;
      rbeat_q <= rbeat;
      wbeat_q <= wbeat;
    end
    if (RD_MASK[i]) begin : g_rd
      int unsigned rd_len_q[$];  // lengths of accepted reads, request order
      int unsigned rd_beat;  // beats delivered of the oldest burst
      a_ar_known :
      assert property (!$isunknown({ar_valid[i], ar_ready[i]}));
      a_ar_hold :
      assert property (ar_wait_q |-> ar_valid[i] && arq == arq_q);
      a_ar_cli :
      assert property (ar_valid[i] |-> int'(arq[CLI_LSB+:CLI_W]) == i);
      a_ar_4k :
      assert property (ar_valid[i] |-> burst_ok(arq[ADDR_W-1:0], int'(arq[ADDR_W+:LEN_W])));
      a_r_known :
      assert property (!$isunknown({r_valid[i], r_ready[i]}));
      a_r_hold :
      assert property (r_wait_q |-> r_valid[i] && rbeat == rbeat_q);
      a_r_expected :
      assert property (r_valid[i] |-> rd_len_q.size() != 0);
      a_r_last :
      assert property (r_valid[i] && rd_len_q.size() != 0 |->
                                 r_last[i] == (rd_beat == rd_len_q[0]));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_len_q.delete();
          rd_beat = 0;
        end else begin
          if (r_valid[i] && r_ready[i] && rd_len_q.size() != 0) begin
            if (r_last[i]) begin
              void'(rd_len_q.pop_front());
              rd_beat = 0;
            end else begin
              rd_beat++;
            end
          end
          if (ar_valid[i] && ar_ready[i]) rd_len_q.push_back(int'(arq[ADDR_W+:LEN_W]));
        end
      end
    end
    if (WR_MASK[i]) begin : g_wr
      int wr_pend;  // accepted writes without response
      int wr_cmpl;  // writes past their last beat without response
      a_aw_known :
      assert property (!$isunknown({aw_valid[i], aw_ready[i], b_valid[i]}));
      a_aw_hold :
      assert property (aw_wait_q |-> aw_valid[i] && awq == awq_q);
      a_aw_cli :
      assert property (aw_valid[i] |-> int'(awq[CLI_LSB+:CLI_W]) == i);
      a_aw_4k :
      assert property (aw_valid[i] |-> burst_ok(awq[ADDR_W-1:0], int'(awq[ADDR_W+:LEN_W])));
      a_w_known :
      assert property (!$isunknown({w_valid[i], w_ready[i]}));
      a_w_hold :
      assert property (w_wait_q |-> w_valid[i] && wbeat == wbeat_q);
      a_w_last :
      assert property (w_valid[i] && w_ready[i] |-> w_last[i] == (wr_cnt == wr_len));
      a_w_owner :
      assert property (w_ready[i] |-> wr_busy && wr_owner[i]);
      a_b_expected :
      assert property (b_valid[i] |-> wr_pend > 0);
      // The order queue holds ORD_DEPTH + 1 bursts; b_valid is registered one cycle after the
      // burst leaves the queue, and a grant needs room for the burst, so the bursts of the
      // queue, the one answered in the cycle before and the one in its data phase together stay
      // within ORD_DEPTH + 1; at most two more requests wait in the skid buffer.
      a_wr_oq_max :
      assert property (wr_cmpl <= ORD_DEPTH + 1);
      a_wr_out_max :
      assert property (wr_pend <= ORD_DEPTH + 3);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_pend = 0;
          wr_cmpl = 0;
        end else begin
          wr_pend = wr_pend + int'(aw_valid[i] && aw_ready[i]) - int'(b_valid[i]);
          wr_cmpl = wr_cmpl + int'(w_valid[i] && w_ready[i] && w_last[i]) - int'(b_valid[i]);
        end
      end
    end else begin : g_no_wr
      a_no_w :
      assert property (!w_ready[i] && !aw_ready[i] && !b_valid[i]);
    end
    if (!RD_MASK[i]) begin : g_no_rd
      a_no_r :
      assert property (!r_valid[i] && !ar_ready[i]);
    end
  end

  // Grants and the write data phase
  // Drain: no read or AXI write granted, every beat entering the W register without strobes
  a_drain_no_issue :
  assert property (sch_drain |-> rd_gnt == '0 && (wr_gnt == '0 || wr_sel_drop));
  a_drain_wstrb :
  assert property (sch_drain && w_reg_in_valid && w_reg_in_ready |-> w_reg_in_strb == '0);
  a_rd_gnt_onehot :
  assert property ($onehot0(rd_gnt));
  a_wr_gnt_onehot :
  assert property ($onehot0(wr_gnt));
  a_wr_owner_onehot :
  assert property ($onehot0(wr_owner));
  a_wr_owner_busy :
  assert property (wr_busy == (wr_owner != '0));
  a_wr_gnt_idle :
  assert property (wr_gnt != '0 |-> !wr_busy);

  // Write slots per pool: a client outside REC_MASK and BS_MASK never holds a reserved slot,
  // and no pool is over-subscribed (count of AXI bursts granted minus returned).
  int  sh_used;
  int  rec_used;
  int  bs_used;
  wire gen_take = (wr_gnt != '0) && !wr_sel_drop && !wr_sel_own;
  wire rec_take = ((wr_gnt & REC_MASK) != '0) && !wr_sel_drop && wr_sel_own;
  wire bs_take = ((wr_gnt & BS_MASK) != '0) && !wr_sel_drop && wr_sel_own;
  wire sh_ret = (wr_ret_valid & ~wr_ret_own) != '0;
  wire rec_ret = (wr_ret_valid & wr_ret_own & REC_MASK) != '0;
  wire bs_ret = (wr_ret_valid & wr_ret_own & BS_MASK) != '0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_used  = 0;
      rec_used = 0;
      bs_used  = 0;
    end else begin
      sh_used  = sh_used + int'(gen_take) - int'(sh_ret);
      rec_used = rec_used + int'(rec_take) - int'(rec_ret);
      bs_used  = bs_used + int'(bs_take) - int'(bs_ret);
    end
  end
  a_own_pool_owner :
  assert property (wr_gnt != '0 && wr_sel_own |-> ((wr_gnt & (REC_MASK | BS_MASK)) != '0));
  a_sh_pool :
  assert property (sh_used >= 0 && sh_used <= RSV_SH);
  a_rec_pool :
  assert property (rec_used >= 0 && rec_used <= RSV_REC);
  a_bs_pool :
  assert property (bs_used >= 0 && bs_used <= RSV_BS);
  a_ret_own_valid :
  assert property ((wr_ret_valid & wr_ret_own & ~(REC_MASK | BS_MASK)) == '0);

  // Error stream
  a_err_known :
  assert property (!$isunknown({err_valid, err_ready}));
  a_err_hold :
  assert property (err_valid && !err_ready |=> err_valid && $stable(err_data));
  a_err_resp :
  assert property (err_valid |-> err_data[RESP_LSB+1]);  // SLVERR or DECERR

  // ---------------------------------------------------------------- AXI clock
  int ax_rd_out;  // AR handshakes minus final R beats
  int ax_wr_out;  // AW handshakes minus B handshakes
  int unsigned ax_rlen[int][$];  // ARLEN per ID, issue order
  int unsigned ax_rbeat[int];  // beats received of the oldest burst per ID
  always @(posedge axi_clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      ax_rd_out = 0;
      ax_wr_out = 0;
      ax_rlen.delete();
      ax_rbeat.delete();
    end else begin
      if (m_axi_rvalid && m_axi_rready && ax_rlen.exists(
          int'(m_axi_rid)
        ) && ax_rlen[int'(m_axi_rid)].size() != 0) begin
        if (m_axi_rlast) begin
          void'(ax_rlen[int'(m_axi_rid)].pop_front());
          ax_rbeat[int'(m_axi_rid)] = 0;
        end else begin
          ax_rbeat[int'(m_axi_rid)]++;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ax_rlen[int'(m_axi_arid)].push_back(int'(m_axi_arlen));
        if (!ax_rbeat.exists(int'(m_axi_arid))) ax_rbeat[int'(m_axi_arid)] = 0;
      end
      ax_rd_out = ax_rd_out + int'(m_axi_arvalid && m_axi_arready) -
                  int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      ax_wr_out = ax_wr_out + int'(m_axi_awvalid && m_axi_awready) -
                  int'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_ax_known :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n) !$isunknown(
    {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ));
  a_ax_ar_hold :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
    $stable(
    {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_ax_aw_hold :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
    $stable(
    {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_ax_w_hold :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
    $stable(
    {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ax_ar_burst :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_arvalid |-> int'(m_axi_arsize) == SIZE && m_axi_arburst == 2'b01 &&
    m_axi_arlen < (1 << LEN_W) && burst_ok(
    m_axi_araddr, int'(m_axi_arlen)
  ));
  a_ax_aw_burst :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_awvalid |-> int'(m_axi_awsize) == SIZE && m_axi_awburst == 2'b01 &&
    m_axi_awlen < (1 << LEN_W) && burst_ok(
    m_axi_awaddr, int'(m_axi_awlen)
  ));
  a_ax_rd_out :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    ax_rd_out >= 0 && ax_rd_out <= MAX_RD_OUT);
  a_ax_wr_out :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    ax_wr_out >= 0 && ax_wr_out <= MAX_WR_OUT);
  a_ax_rlast :
  assert property (@(posedge axi_clk) disable iff (!axi_rst_n)
    m_axi_rvalid && m_axi_rready && ax_rlen.exists(
    int'(m_axi_rid)
  ) && ax_rlen[int'(m_axi_rid)].size() != 0 |-> m_axi_rlast ==
    (ax_rbeat[int'(m_axi_rid)] == ax_rlen[int'(m_axi_rid)][0]));

endmodule
