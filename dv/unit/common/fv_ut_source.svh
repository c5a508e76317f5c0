// fv_ut_source: drives the producer side of a valid/ready stream with random gaps.
// Drives at the rising edge with nonblocking assignments, so the cell samples the previous
// values; holds valid and data until the transfer; drops the entry on reset.
class fv_ut_source #(int W = 32);
  virtual fv_ut_stream_if #(W) vif;
  fv_ut_scoreboard #(W)        sb;
  int unsigned                 gap_pct = 30;   // chance of idle cycles after an entry
  int unsigned                 gap_max = 4;    // longest idle run
  bit                          enabled = 1;    // offer new entries
  int                          accepted;       // transfers since the start
  local bit                    holding;
  local int unsigned           idle;

  function new(virtual fv_ut_stream_if #(W) vif, fv_ut_scoreboard #(W) sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    fv_ut_txn #(W) txn;
    vif.valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.valid <= 1'b0;
        holding = 0;
        idle    = 0;
      end else begin
        if (vif.valid && vif.ready) begin
          sb.push(vif.data);
          accepted++;
          holding = 0;
        end
        if (!holding) begin
          if (idle > 0) begin
            idle--;
            vif.valid <= 1'b0;
          end else if (enabled) begin
            txn = new();
            txn.fill(gap_pct, gap_max);
            vif.valid <= 1'b1;
            vif.data  <= txn.data;
            holding = 1;
            idle    = txn.gap;
          end else begin
            vif.valid <= 1'b0;
          end
        end
      end
    end
  endtask
endclass
