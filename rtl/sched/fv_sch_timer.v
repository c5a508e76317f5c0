// fv_sch_timer: deadline timer of the command processor (TIMER.TICK, doc/registers.rst).
// Function: a prescaler counts core cycles from 0 to TIMER_PRESCALE.DIV and advances the 32-bit
//   tick counter when it wraps, so TICK advances every DIV + 1 core cycles; a write of
//   TIMER_PRESCALE (sch_reg_tdiv_wr) restarts the prescaler count. TICK wraps at 2^32;
//   deadlines are compared by signed 32-bit difference (fv_sch_arb).
// Latency: tick_q changes in the cycle after the prescaler reaches DIV.
// Handshakes: none (levels and one pulse).
module fv_sch_timer (
  // Clock and reset
  input  wire        clk,              // core clock
  input  wire        rst_n,            // core reset, active low, asynchronous
  // Register copies
  input  wire [15:0] sch_reg_tdiv,     // TIMER_PRESCALE.DIV
  input  wire        sch_reg_tdiv_wr,  // pulse: TIMER_PRESCALE written
  // Timer
  output wire [31:0] sch_tick          // TIMER.TICK
);

  reg  [15:0] tmr_pre_q;  // prescaler count, 0..DIV
  reg  [31:0] tmr_tick_q;  // tick counter
  wire        tmr_wrap;  // prescaler reaches DIV this cycle

  assign tmr_wrap = (tmr_pre_q >= sch_reg_tdiv);
  assign sch_tick = tmr_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_pre_q  <= 16'd0;
      tmr_tick_q <= 32'd0;
    end else begin
      if (sch_reg_tdiv_wr || tmr_wrap) begin
        tmr_pre_q <= 16'd0;
      end else begin
        tmr_pre_q <= tmr_pre_q + 16'd1;
      end
      if (tmr_wrap && !sch_reg_tdiv_wr) begin
        tmr_tick_q <= tmr_tick_q + 32'd1;
      end
    end
  end

endmodule
