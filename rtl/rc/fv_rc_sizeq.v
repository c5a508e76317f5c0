// fv_rc_sizeq: per-channel size queues of rate control (SIZE_Q, doc/rc.rst).
// Function: NUM_CH queues of DEPTH entries of WIDTH bits in one fv_ram_1r1w, channel n at words
//   n * DEPTH ..; write and read pointers per channel; a flush empties one channel's queue.
// Latency: an entry written at edge t can be read from edge t + 1; read data one cycle after
//   the read edge.
// Handshakes: none; the caller writes only when not full and reads only when not empty (the
//   bound checker asserts both). A write and a flush of the same channel at one edge: the
//   flush wins and the entry is dropped.
module fv_rc_sizeq #(
  parameter integer NUM_CH = 8,   // channels
  parameter integer CH_W   = 3,   // channel index width
  parameter integer DEPTH  = 32,  // entries per channel, a power of two
  parameter integer PTR_W  = 5,   // log2(DEPTH)
  parameter integer WIDTH  = 28   // entry width
) (
  // Clock and reset
  input  wire                        clk,       // core clock
  input  wire                        rst_n,     // core reset, active low, asynchronous
  // Write (size arrival)
  input  wire                        wr_en,     // append an entry
  input  wire [            CH_W-1:0] wr_ch,     // its channel
  input  wire [           WIDTH-1:0] wr_data,   // entry
  // Read (counting)
  input  wire                        rd_en,     // take the oldest entry
  input  wire [            CH_W-1:0] rd_ch,     // of this channel
  output wire [           WIDTH-1:0] rd_data,   // entry, one cycle after rd_en
  // Flush
  input  wire                        flush,     // empty a channel's queue
  input  wire [            CH_W-1:0] flush_ch,  // the channel
  // Status
  output wire [NUM_CH*(PTR_W+1)-1:0] level      // entries held per channel
);

  localparam integer AW = CH_W + PTR_W;

  // Elaboration-time parameter checks
  generate
    if (((1 << PTR_W) != DEPTH) || ((1 << CH_W) < NUM_CH)) begin : g_bad_size
      $error("fv_rc_sizeq: DEPTH must be 2^PTR_W and NUM_CH at most 2^CH_W");
      fv_rc_illegal_parameter u_stop ();
    end
  endgenerate

  reg [PTR_W:0] sq_wp[0:NUM_CH-1];  // write pointers (one extra bit: full vs empty)
  reg [PTR_W:0] sq_rp[0:NUM_CH-1];  // read pointers

  genvar n;
  generate
    for (n = 0; n < NUM_CH; n = n + 1) begin : g_ch
      wire sq_fl = flush && (flush_ch == n[CH_W-1:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sq_wp[n] <= {(PTR_W + 1) {1'b0}};
          sq_rp[n] <= {(PTR_W + 1) {1'b0}};
        end else if (sq_fl) begin
          sq_rp[n] <= sq_wp[n];
        end else begin
          if (wr_en && (wr_ch == n[CH_W-1:0])) sq_wp[n] <= sq_wp[n] + 1'b1;
          if (rd_en && (rd_ch == n[CH_W-1:0])) sq_rp[n] <= sq_rp[n] + 1'b1;
        end
      end
      assign level[n*(PTR_W+1)+:PTR_W+1] = sq_wp[n] - sq_rp[n];
    end
  endgenerate

  // Pointers of the addressed channels
  reg     [PTR_W:0] sq_wsel;
  reg     [PTR_W:0] sq_rsel;
  integer           k;
  always @* begin
    sq_wsel = {(PTR_W + 1) {1'b0}};
    sq_rsel = {(PTR_W + 1) {1'b0}};
    for (k = 0; k < NUM_CH; k = k + 1) begin
      if (wr_ch == k[CH_W-1:0]) sq_wsel = sq_wp[k];
      if (rd_ch == k[CH_W-1:0]) sq_rsel = sq_rp[k];
    end
  end

  wire sq_wr = wr_en && !(flush && (flush_ch == wr_ch));

  fv_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (NUM_CH * DEPTH),
    .ADDR_W(AW)
  ) u_ram (
    .clk    (clk),
    .wr_en  (sq_wr),
    .wr_addr({wr_ch, sq_wsel[PTR_W-1:0]}),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr({rd_ch, sq_rsel[PTR_W-1:0]}),
    .rd_data(rd_data)
  );

  wire sq_unused = &{1'b0, sq_wsel[PTR_W], sq_rsel[PTR_W]};

endmodule
