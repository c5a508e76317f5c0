// fv_ut_sink: drives the consumer side of a valid/ready stream with random backpressure and
// checks every delivered entry against the scoreboard.
class fv_ut_sink #(int W = 32);
  virtual fv_ut_stream_if #(W) vif;
  fv_ut_scoreboard #(W)        sb;
  int unsigned                 stall_pct = 30;  // chance of ready low in a cycle
  int                          delivered;       // transfers since the start

  function new(virtual fv_ut_stream_if #(W) vif, fv_ut_scoreboard #(W) sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  task run();
    vif.ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.ready <= 1'b0;
      end else begin
        if (vif.valid && vif.ready) begin
          sb.check(vif.data);
          delivered++;
        end
        vif.ready <= ($urandom_range(99) >= stall_pct);
      end
    end
  endtask
endclass
