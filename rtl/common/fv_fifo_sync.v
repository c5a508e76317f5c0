// fv_fifo_sync: synchronous FIFO on flip-flops, one clock, valid/ready on both sides.
// Function: stores up to CAPACITY = DEPTH + OUT_REG entries of WIDTH bits in order.
//   OUT_REG = 0: out_data is read from the array through the read-pointer multiplexer.
//   OUT_REG = 1: out_data comes straight from a flip-flop; an entry written into an empty FIFO
//   goes directly to that output register.
// Latency: an entry accepted at edge t is presented on out_valid/out_data after edge t (one
//   cycle), in both modes.
// Throughput: one entry per cycle on each side at the same time. in_ready depends only on the
//   FIFO state (never on out_ready), and out_valid never on in_valid.
// Handshakes: a transfer happens at a rising edge with valid and ready high; once out_valid is
//   high it and out_data stay stable until out_ready; the producer must do the same on in_*.
// level: number of entries held (0..CAPACITY), registered state only.
// Reset: rst_n (active low, asynchronous) empties the FIFO; the storage is not reset.
module fv_fifo_sync #(
  parameter integer WIDTH   = 8,  // entry width in bits
  parameter integer DEPTH   = 4,  // array entries, a power of two, at least 2
  parameter integer OUT_REG = 0,  // 1: registered output (one more entry of capacity)
  parameter integer LEVEL_W = 3   // width of level; must hold DEPTH + OUT_REG
) (
  // Clock and reset
  input  wire               clk,        // clock
  input  wire               rst_n,      // reset, active low, asynchronous
  // Write side
  input  wire               in_valid,   // entry offered
  output wire               in_ready,   // FIFO can accept an entry
  input  wire [  WIDTH-1:0] in_data,    // entry
  // Read side
  output wire               out_valid,  // entry available
  input  wire               out_ready,  // consumer takes the entry
  output wire [  WIDTH-1:0] out_data,   // oldest entry
  // Status
  output wire [LEVEL_W-1:0] level       // entries held
);

  // Address width of the array; pointers carry one more bit to tell full from empty.
  localparam integer AW = (DEPTH <= 2)    ? 1 :
                          (DEPTH <= 4)    ? 2 :
                          (DEPTH <= 8)    ? 3 :
                          (DEPTH <= 16)   ? 4 :
                          (DEPTH <= 32)   ? 5 :
                          (DEPTH <= 64)   ? 6 :
                          (DEPTH <= 128)  ? 7 :
                          (DEPTH <= 256)  ? 8 :
                          (DEPTH <= 512)  ? 9 :
                          (DEPTH <= 1024) ? 10 : 11;
  localparam integer PW = AW + 1;
  localparam integer CAPACITY = DEPTH + OUT_REG;
  localparam [PW-1:0] PTR_FULL_XOR = {1'b1, {AW{1'b0}}};

  // Elaboration-time parameter checks
  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("fv_fifo_sync: WIDTH must be at least 1");
    end
    if ((DEPTH < 2) || (DEPTH > 2048) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
      $error("fv_fifo_sync: DEPTH must be a power of two from 2 to 2048");
    end
    if ((OUT_REG != 0) && (OUT_REG != 1)) begin : g_bad_out_reg
      $error("fv_fifo_sync: OUT_REG must be 0 or 1");
    end
    if ((LEVEL_W < 1) || (LEVEL_W > 31) || ((1 << LEVEL_W) <= CAPACITY)) begin : g_bad_level_w
      $error("fv_fifo_sync: LEVEL_W must hold DEPTH + OUT_REG");
    end
  endgenerate

  // Array and pointers
  reg [WIDTH-1:0] fifo_mem_q[0:DEPTH-1];  // storage, written at fifo_wr_ptr_q
  reg [PW-1:0] fifo_wr_ptr_q;  // next write position (with wrap bit)
  reg [PW-1:0] fifo_rd_ptr_q;  // oldest entry (with wrap bit)
  wire arr_empty;  // array holds no entry
  wire arr_full;  // array holds DEPTH entries
  wire [PW-1:0] arr_level;  // entries in the array
  wire in_fire;  // write-side transfer
  wire arr_write;  // entry goes into the array
  wire arr_read;  // oldest array entry leaves the array
  wire [WIDTH-1:0] arr_head;  // oldest array entry
  wire [PW-1:0] level_pw;  // entries held, pointer width

  assign arr_empty = (fifo_wr_ptr_q == fifo_rd_ptr_q);
  assign arr_full  = ((fifo_wr_ptr_q ^ fifo_rd_ptr_q) == PTR_FULL_XOR);
  assign arr_level = fifo_wr_ptr_q - fifo_rd_ptr_q;
  assign arr_head  = fifo_mem_q[fifo_rd_ptr_q[AW-1:0]];
  assign in_ready  = !arr_full;
  assign in_fire   = in_valid && !arr_full;

  // Pointer registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {PW{1'b0}};
    end else if (arr_write) begin
      fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= {PW{1'b0}};
    end else if (arr_read) begin
      fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
    end
  end

  // Storage: datapath, written with an enable, not reset
  always @(posedge clk) begin
    if (arr_write) begin
      fifo_mem_q[fifo_wr_ptr_q[AW-1:0]] <= in_data;
    end
  end

  generate
    if (OUT_REG == 0) begin : g_direct
      // The array is the whole FIFO; the head is read through the pointer multiplexer.
      assign arr_write = in_fire;
      assign arr_read  = !arr_empty && out_ready;
      assign out_valid = !arr_empty;
      assign out_data  = arr_head;
      assign level_pw  = arr_level;
    end else begin : g_out_reg
      // Output register in front of the array. It is empty only while the array is empty,
      // so an entry bypasses the array exactly when both are empty or the register drains
      // while the array is empty.
      reg              out_valid_q;  // output register holds an entry
      reg  [WIDTH-1:0] out_data_q;  // output register
      wire             out_load;  // output register takes a new entry or empties
      wire             bypass;  // incoming entry goes straight to the output register

      assign out_load  = !out_valid_q || out_ready;
      assign bypass    = arr_empty && out_load;
      assign arr_write = in_fire && !bypass;
      assign arr_read  = out_load && !arr_empty;
      assign out_valid = out_valid_q;
      assign out_data  = out_data_q;
      assign level_pw  = arr_level + {{(PW - 1) {1'b0}}, out_valid_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_valid_q <= 1'b0;
        end else if (out_load) begin
          out_valid_q <= !arr_empty || in_fire;
        end
      end

      always @(posedge clk) begin
        if (arr_read) begin
          out_data_q <= arr_head;
        end else if (bypass && in_fire) begin
          out_data_q <= in_data;
        end
      end
    end
  endgenerate

  // Level output, zero-extended to LEVEL_W (the check above guarantees LEVEL_W >= PW)
  generate
    if (LEVEL_W == PW) begin : g_level_same
      assign level = level_pw;
    end else begin : g_level_ext
      assign level = {{(LEVEL_W - PW) {1'b0}}, level_pw};
    end
  endgenerate

endmodule
