// fv_mem_bucket_chk: bound checker of fv_mem_bucket (token bucket of one channel), written
// from doc/mem.rst (regulators). Once a setting has passed the three stages, the gain and the
// capacity equal the page's formulas, recomputed here from the register values; the bucket
// never exceeds the capacity and never owes more than one burst; the headroom register equals
// capacity minus bucket; the gates of an enabled bucket are open only while the bucket is not
// negative with no charge and no setting on its way in, never for both directions at once; a
// charge is at most one burst; a disabled bucket never closes a gate. From the charges
// themselves (each one cycle after its issue edge): while the rate is one the register map
// accepts and the setting is unchanged, any 10,032 consecutive cycles (the requirements'
// 10,000 plus the page's 32-cycle skew margin) carry at most 105% of RATE / 256 x 10,000 bytes.
module fv_mem_bucket_chk #(
  parameter int BYTES_W = 11,
  parameter int RATE_W  = 16,
  parameter int DEPTH_W = 24,
  parameter int BURST_B = 512,
  parameter int BEAT_B  = 16,
  parameter int BKT_W   = 34
) (
  input logic               clk,
  input logic               rst_n,
  input logic [ RATE_W-1:0] rate,
  input logic [DEPTH_W-1:0] depth,
  input logic               refill,
  input logic               chg_hit,
  input logic [BYTES_W-1:0] chg_bytes,
  input logic               ok_rd,
  input logic               ok_wr,
  input logic               tb_en_q,
  input logic               tb_inc_chg_q,
  input logic [  BKT_W-1:0] tb_bkt_q,
  input logic [  BKT_W-1:0] tb_hdr_q,
  input logic               set_chg1_q,
  input logic               set_chg2_q,
  input logic               set_chg3_q,
  input logic [ RATE_W-1:0] set_gain_q,
  input logic [DEPTH_W-1:0] set_cap_q
);

  localparam longint Win = 10000;  // the requirements' window
  localparam longint Skew = 32;  // doc/mem.rst: issue-to-AXI delay variation margin
  localparam longint RateMin = 32;  // doc/registers.rst: REG_RATE_MIN
  localparam longint GainK = (256 * longint'(BURST_B) + Win - 2 + Skew) / (Win - 1 + Skew);
  localparam longint DebtMax = -256 * longint'(BURST_B);  // one burst, 1/256 byte

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The page's formulas, in plain integers
  function automatic longint gain_of(longint r);
    longint k = GainK - (3 * r) / 64;
    if (k <= 0) return r;
    return (r > k) ? r - k : 0;
  endfunction

  function automatic longint cap_of(longint r, longint d);
    longint c = (7 * r) / 4 - longint'(BURST_B);
    if (c < 2 * longint'(BEAT_B)) c = 2 * longint'(BEAT_B);
    return (d < c) ? d : c;
  endfunction

  wire signed  [    BKT_W:0] cap256 = {3'b000, set_cap_q, 8'h00};
  wire signed  [    BKT_W:0] bkt = {tb_bkt_q[BKT_W-1], tb_bkt_q};
  wire signed  [    BKT_W:0] hdr = {tb_hdr_q[BKT_W-1], tb_hdr_q};
  wire                       set_busy = set_chg1_q || set_chg2_q || set_chg3_q;

  // Cycles since the register values last changed (or the depth was written)
  logic        [ RATE_W-1:0] rate_q;
  logic        [DEPTH_W-1:0] depth_q;
  logic                      chg3_q;  // set_chg3_q one cycle earlier
  wire                       changed = refill || (rate != rate_q) || (depth != depth_q);
  wire                       settled;  // the stages hold the current register values
  int unsigned               stable_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q   <= '0;
      depth_q  <= '0;
      chg3_q   <= 1'b1;
      stable_n <= 0;
    end else begin
      rate_q   <= rate;
      depth_q  <= depth;
      chg3_q   <= set_chg3_q;
      stable_n <= changed ? 0 : (stable_n < 1000 ? stable_n + 1 : stable_n);
    end
  end

  assign settled = (stable_n >= 4) && !changed;

  a_known :
  assert property (!$isunknown({chg_hit, ok_rd, ok_wr, tb_en_q, tb_inc_chg_q, set_busy}));
  a_gain :
  assert property (settled |-> longint'(set_gain_q) == gain_of(longint'(rate)));
  a_cap :
  assert property (settled |-> longint'(set_cap_q) == cap_of(longint'(rate), longint'(depth)));
  a_below_cap :
  assert property (!set_chg3_q |-> bkt <= cap256);
  a_headroom :
  assert property (!set_chg3_q && !chg3_q |-> hdr + bkt == cap256);
  a_debt :
  assert property (tb_en_q |-> longint'(bkt) >= DebtMax);
  a_gate :
  assert property (tb_en_q && (ok_rd || ok_wr) |->
      !tb_bkt_q[BKT_W-1] && !chg_hit && !tb_inc_chg_q && !set_busy);
  a_one_dir :
  assert property (tb_en_q |-> !(ok_rd && ok_wr));
  a_one_burst :
  assert property (tb_en_q && chg_hit |-> longint'(chg_bytes) <= longint'(BURST_B));
  a_disabled_open :
  assert property (!tb_en_q |-> ok_rd && ok_wr);

  // Sliding window of the charges (cycle, bytes) over the last Win + Skew cycles
  longint cyc;
  longint win_cyc  [$];
  longint win_bytes[$];
  longint win_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc     <= 0;
      win_sum <= 0;
      win_cyc.delete();
      win_bytes.delete();
    end else begin
      longint s;
      s = win_sum;
      cyc <= cyc + 1;
      if (!tb_en_q || !settled || longint'(rate) < RateMin) begin
        win_cyc.delete();
        win_bytes.delete();
        s = 0;
      end else begin
        while (win_cyc.size() > 0 && win_cyc[0] <= cyc - (Win + Skew)) begin
          s -= win_bytes[0];
          void'(win_cyc.pop_front());
          void'(win_bytes.pop_front());
        end
        if (chg_hit) begin
          win_cyc.push_back(cyc);
          win_bytes.push_back(longint'(chg_bytes));
          s += longint'(chg_bytes);
        end
        a_window :
        assert (s * 256 * 100 <= 105 * longint'(rate) * Win)
        else
          $error(
            "fv_mem_bucket_chk: %0d bytes in %0d cycles, over 105%% of RATE %0d x %0d / 256",
            s,
            Win + Skew,
            rate,
            Win
          );
      end
      win_sum <= s;
    end
  end

endmodule
