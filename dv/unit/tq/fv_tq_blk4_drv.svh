// fv_tq_blk4_drv: drives blocks into fv_tq_blk4 at the rising edge (nonblocking), so the
// pipeline samples them at the next edge. A block is presented for exactly one cycle (the
// pipeline has no back-pressure); idle cycles are random, with full-rate bursts.
class fv_tq_blk4_drv #(
  int SB_W = 16
);
  virtual fv_tq_blk4_if #(SB_W) vif;
  fv_tq_blk4_gen                gen;
  fv_tq_blk4_sb                 sb;
  int                           idle_pct = 30;
  int                           to_send;
  int                           sent;
  int                           cycle;

  function new(virtual fv_tq_blk4_if #(SB_W) vif, fv_tq_blk4_gen gen, fv_tq_blk4_sb sb,
               int to_send);
    this.vif     = vif;
    this.gen     = gen;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  task run();
    fv_tq_blk4_txn t;
    vif.in_valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      // A burst phase of 100 cycles in every 500: a block on every cycle
      cycle++;
      if (cycle % 500 < 100) idle_pct = 0;
      else idle_pct = 30;
      if (!vif.rst_n || sent >= to_send || $urandom_range(0, 99) < idle_pct) begin
        vif.in_valid <= 1'b0;
        vif.in_res   <= {16 * 9{1'bx}};
        vif.in_pred  <= {16 * 8{1'bx}};
      end else begin
        t = gen.next();
        for (int i = 0; i < 16; i++) begin
          vif.in_res[9*i+:9]  <= 9'(t.res[i]);
          vif.in_pred[8*i+:8] <= 8'(t.pred[i]);
        end
        vif.in_valid <= 1'b1;
        vif.in_qp    <= t.qp;
        vif.in_intra <= t.intra;
        vif.in_sb    <= SB_W'(t.seq);
        sb.expect_blk(t);
        sent++;
      end
    end
  endtask
endclass
