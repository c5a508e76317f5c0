// fv_mem_bucket: token bucket of one channel (used by fv_mem_regul).
// Function: the bucket, in units of 1/256 byte, gains rate every cycle up to depth bytes and
//   loses the bytes charged by the channel's requests (chg_bytes, read and write together), so
//   it may go negative by up to two bursts. ok allows the channel's requests while the bucket
//   is not negative and no charge is still on its way in; rate 0 disables the bucket (ok high,
//   no charge). refill (a depth-register write) sets the bucket to depth at the next edge.
// Pipeline: chg_hit/chg_bytes (charge registered by the arbiters at the issue edge t) form the
//   increment inc = rate - charge at edge t + 1; edge t + 2 adds it to the bucket. ok is low
//   while chg_hit or the increment register holds a charge, so every request sees a bucket
//   that includes all earlier charges.
// Saturation: hdr = depth - bucket is kept beside the bucket, so the clamp at depth is decided
//   by one subtraction (hdr - inc < 0) in parallel with the addition bucket + inc.
// Latency: ok reflects a charge two cycles after the issue edge. Handshakes: none.
module fv_mem_bucket #(
  parameter integer BYTES_W = 11,  // charge width, bytes
  parameter integer RATE_W  = 16,  // rate, 1/256 byte per cycle
  parameter integer DEPTH_W = 24   // depth, bytes
) (
  // Clock and reset
  input  wire               clk,        // core clock
  input  wire               rst_n,      // core reset, active low, asynchronous
  // Register values of the channel
  input  wire [ RATE_W-1:0] rate,       // CH_REG_RATE
  input  wire [DEPTH_W-1:0] depth,      // CH_REG_DEPTH
  input  wire               refill,     // event: CH_REG_DEPTH written
  // Charge of this cycle (registered requests of the channel)
  input  wire               chg_hit,    // a request of the channel was issued at the last edge
  input  wire [BYTES_W-1:0] chg_bytes,  // its bytes (read and write together)
  // Gate
  output wire               ok          // the channel may issue
);

  localparam integer FRAC_W = 8;  // 1/256 byte
  localparam integer BKT_W = DEPTH_W + FRAC_W + 2;  // signed bucket and headroom
  localparam integer INC_W = BYTES_W + FRAC_W + 1;  // signed increment

  wire [INC_W-1:0] inc_next;  // increment of the next cycle
  wire [BKT_W-1:0] inc_ext;  // increment, sign-extended
  wire [BKT_W-1:0] depth_ext;  // depth in 1/256 byte
  wire [BKT_W-1:0] bkt_sum;  // bucket plus increment
  wire [BKT_W-1:0] hdr_diff;  // headroom minus increment
  wire             over;  // the bucket would pass its depth
  reg              tb_en_q;  // bucket enabled (rate not zero)
  reg              tb_refill_q;  // refill pending (depth write, or after reset)
  reg              tb_inc_chg_q;  // the increment register holds a charge
  reg  [INC_W-1:0] tb_inc_q;  // increment applied at the next edge
  reg  [BKT_W-1:0] tb_bkt_q;  // bucket, signed, 1/256 byte
  reg  [BKT_W-1:0] tb_hdr_q;  // depth minus bucket, signed

  // rate - (chg_bytes << 8): the fraction bits are the rate's, the rest one subtraction.
  assign inc_next  = {{(INC_W - RATE_W) {1'b0}}, rate} -
                     {1'b0, (chg_hit ? chg_bytes : {BYTES_W{1'b0}}), {FRAC_W{1'b0}}};
  assign inc_ext = {{(BKT_W - INC_W) {tb_inc_q[INC_W-1]}}, tb_inc_q};
  assign depth_ext = {2'b00, depth, {FRAC_W{1'b0}}};
  assign bkt_sum = tb_bkt_q + inc_ext;
  assign hdr_diff = tb_hdr_q - inc_ext;
  assign over = hdr_diff[BKT_W-1];
  assign ok = !tb_en_q || (!tb_bkt_q[BKT_W-1] && !chg_hit && !tb_inc_chg_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_en_q      <= 1'b0;
      tb_refill_q  <= 1'b1;
      tb_inc_chg_q <= 1'b0;
      tb_inc_q     <= {INC_W{1'b0}};
    end else begin
      tb_en_q      <= (rate != {RATE_W{1'b0}});
      tb_refill_q  <= refill;
      tb_inc_chg_q <= tb_en_q && chg_hit;
      tb_inc_q     <= tb_en_q ? inc_next : {INC_W{1'b0}};
    end
  end

  // Bucket and headroom: refill and clamp load depth, otherwise both move by the increment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_bkt_q <= {BKT_W{1'b0}};
      tb_hdr_q <= {BKT_W{1'b0}};
    end else if (tb_refill_q || over) begin
      tb_bkt_q <= depth_ext;
      tb_hdr_q <= {BKT_W{1'b0}};
    end else begin
      tb_bkt_q <= bkt_sum;
      tb_hdr_q <= hdr_diff;
    end
  end

endmodule
