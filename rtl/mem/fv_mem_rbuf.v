// fv_mem_rbuf: read return buffer of one memory-port client, with beat reservation.
// Function: DEPTH beats of WIDTH bits in an fv_ram_1r1w, written in arrival order by the read
//   data of the client's AXI ID and read in the same order through a two-entry prefetch FIFO.
//   rsv_free counts the beats neither held nor reserved: a read burst is issued only when
//   rsv_free covers its whole length (rsv_valid takes rsv_beats at issue), and a beat returns
//   to the free count when the client takes it, so a write never finds the buffer full.
// Latency: a beat written at edge t is offered on out_valid after edge t + 2 (RAM read at
//   t + 1, prefetch register at t + 2). rsv_free is registered and includes the edge's take.
// Throughput: one beat per cycle on each side.
// Handshakes: wr_valid has no ready (space is reserved); out_* is valid/ready, out_data stable
//   until out_ready. Reset: rst_n (active low, asynchronous) empties the buffer; data not reset.
module fv_mem_rbuf #(
  parameter integer WIDTH  = 131,  // beat width: data, response, last
  parameter integer DEPTH  = 32,   // beats, a power of two, 2 to 1024
  parameter integer BEAT_W = 6,    // width of rsv_beats
  parameter integer FREE_W = 6     // width of rsv_free; must hold DEPTH
) (
  // Clock and reset
  input  wire              clk,        // core clock
  input  wire              rst_n,      // core reset, active low, asynchronous
  // Reservation (read issue)
  input  wire              rsv_valid,  // a burst of rsv_beats is issued at this edge
  input  wire [BEAT_W-1:0] rsv_beats,  // beats of the issued burst
  output wire [FREE_W-1:0] rsv_free,   // beats free and not reserved
  // Write side (read data arrival)
  input  wire              wr_valid,   // beat arrives
  input  wire [ WIDTH-1:0] wr_data,    // beat
  // Read side (client)
  output wire              out_valid,  // beat offered
  input  wire              out_ready,  // client takes it
  output wire [ WIDTH-1:0] out_data    // beat
);

  localparam integer AW = (DEPTH > 2) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_U32 = DEPTH;
  localparam [FREE_W-1:0] FREE_RST = DEPTH_U32[FREE_W-1:0];
  localparam [2:0] PREFETCH = 3'd2;  // prefetch FIFO entries kept in use or in flight

  // Elaboration-time parameter checks
  generate
    if ((DEPTH < 2) || (DEPTH > 1024) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
      $error("fv_mem_rbuf: DEPTH must be a power of two from 2 to 1024");
      fv_mem_illegal_parameter u_stop ();
    end
    if ((FREE_W < 2) || (FREE_W > 16) || ((1 << FREE_W) <= DEPTH)) begin : g_bad_free_w
      $error("fv_mem_rbuf: FREE_W must hold DEPTH");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  reg  [    AW-1:0] rb_wr_ptr_q;  // next RAM word written
  reg  [    AW-1:0] rb_rd_ptr_q;  // next RAM word read
  reg  [      AW:0] rb_ram_cnt_q;  // beats in the RAM, not yet read out
  reg               rb_rd_pend_q;  // a RAM read was issued at the last edge
  reg  [FREE_W-1:0] rb_free_q;  // beats free and not reserved
  reg  [FREE_W-1:0] free_next;  // free count after this edge
  wire [       1:0] pf_level;  // entries in the prefetch FIFO
  wire [ WIDTH-1:0] ram_rd_data;  // RAM word read at the last edge
  wire              ram_rd;  // read the oldest RAM beat at this edge
  wire              out_fire;  // the client takes a beat
  wire              pf_in_ready;  // prefetch FIFO has room (always, by the issue rule)

  // A RAM read is issued only while the prefetch FIFO, counting the read in flight, keeps
  // room: the read data then always finds a free entry one cycle later.
  assign ram_rd   = (rb_ram_cnt_q != {(AW + 1) {1'b0}}) &&
                    (({1'b0, pf_level} + {2'b00, rb_rd_pend_q}) < PREFETCH);
  assign out_fire = out_valid && out_ready;
  assign rsv_free = rb_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_wr_ptr_q <= {AW{1'b0}};
    end else if (wr_valid) begin
      rb_wr_ptr_q <= rb_wr_ptr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_rd_ptr_q <= {AW{1'b0}};
    end else if (ram_rd) begin
      rb_rd_ptr_q <= rb_rd_ptr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ram_cnt_q <= {(AW + 1) {1'b0}};
      rb_rd_pend_q <= 1'b0;
    end else begin
      rb_ram_cnt_q <= rb_ram_cnt_q + {{AW{1'b0}}, wr_valid} - {{AW{1'b0}}, ram_rd};
      rb_rd_pend_q <= ram_rd;
    end
  end

  // Free count: a burst's beats are taken at issue, each beat returns when the client takes it.
  always @(*) begin
    free_next = rb_free_q + {{(FREE_W - 1) {1'b0}}, out_fire};
    if (rsv_valid) begin
      free_next = free_next - {{(FREE_W - BEAT_W) {1'b0}}, rsv_beats};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_free_q <= FREE_RST;
    end else begin
      rb_free_q <= free_next;
    end
  end

  fv_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(AW)
  ) u_ram (
    .clk    (clk),
    .wr_en  (wr_valid),
    .wr_addr(rb_wr_ptr_q),
    .wr_data(wr_data),
    .rd_en  (ram_rd),
    .rd_addr(rb_rd_ptr_q),
    .rd_data(ram_rd_data)
  );

  fv_fifo_sync #(
    .WIDTH  (WIDTH),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_prefetch (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rb_rd_pend_q),
    .in_ready (pf_in_ready),
    .in_data  (ram_rd_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (pf_level)
  );

  // pf_in_ready is high whenever rb_rd_pend_q is (issue rule above); the checker asserts it.
  wire rb_unused = &{1'b0, pf_in_ready};

endmodule
