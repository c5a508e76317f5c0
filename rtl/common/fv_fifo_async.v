// fv_fifo_async: asynchronous FIFO between two clock domains, Gray-coded pointers.
// Function: DEPTH entries of WIDTH bits on flip-flops. Each side keeps a binary and a Gray
//   pointer; only the Gray pointer crosses, through fv_sync_2ff (SYNC_STAGES flip-flops), so a
//   sampled pointer is always a value the other side held. Full and empty are registered and
//   conservative: full may stay high, and empty, after the other side has moved.
// Latency: an entry written at a wr_clk edge reaches rd_valid after the Gray pointer crosses:
//   one wr_clk cycle plus SYNC_STAGES to SYNC_STAGES + 1 rd_clk cycles.
// Throughput: one entry per cycle in each domain; sustained full rate when DEPTH covers the
//   pointer round trip (8 for two-stage synchronizers at clocks within a factor of two).
// Handshakes: valid/ready on both sides; rd_valid and rd_data stay stable until rd_ready; the
//   producer holds wr_valid and wr_data until wr_ready.
// Levels: wr_level never under-counts, rd_level never over-counts the entries held.
// Reset: wr_rst_n and rd_rst_n (active low, asynchronous, each released in its own domain)
//   must be asserted together; the storage is not reset. The read data path rd_data is taken
//   from the array without a synchronizer: an entry is read only after its Gray pointer
//   crossed, so it is stable for SYNC_STAGES rd_clk cycles before use (set max delay).
module fv_fifo_async #(
  parameter integer WIDTH       = 8,  // entry width in bits
  parameter integer DEPTH       = 8,  // entries, a power of two, 2 to 1024
  parameter integer SYNC_STAGES = 2,  // synchronizer flip-flops per pointer
  parameter integer LEVEL_W     = 4   // width of the level outputs; must hold DEPTH
) (
  // Write clock domain
  input  wire               wr_clk,    // write clock
  input  wire               wr_rst_n,  // write-side reset, active low, asynchronous
  input  wire               wr_valid,  // entry offered
  output wire               wr_ready,  // FIFO not full
  input  wire [  WIDTH-1:0] wr_data,   // entry
  output wire [LEVEL_W-1:0] wr_level,  // entries held, as seen from the write side
  // Read clock domain
  input  wire               rd_clk,    // read clock
  input  wire               rd_rst_n,  // read-side reset, active low, asynchronous
  output wire               rd_valid,  // FIFO not empty
  input  wire               rd_ready,  // consumer takes the entry
  output wire [  WIDTH-1:0] rd_data,   // oldest entry
  output wire [LEVEL_W-1:0] rd_level   // entries held, as seen from the read side
);

  localparam integer AW = (DEPTH <= 2)   ? 1 :
                          (DEPTH <= 4)   ? 2 :
                          (DEPTH <= 8)   ? 3 :
                          (DEPTH <= 16)  ? 4 :
                          (DEPTH <= 32)  ? 5 :
                          (DEPTH <= 64)  ? 6 :
                          (DEPTH <= 128) ? 7 :
                          (DEPTH <= 256) ? 8 :
                          (DEPTH <= 512) ? 9 : 10;
  localparam integer PW = AW + 1;
  // A full FIFO has the write Gray pointer equal to the read one with the two MSBs inverted.
  localparam [PW-1:0] GRAY_FULL_XOR = 3 << (PW - 2);

  // Elaboration-time parameter checks
  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("fv_fifo_async: WIDTH must be at least 1");
    end
    if ((DEPTH < 2) || (DEPTH > 1024) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
      $error("fv_fifo_async: DEPTH must be a power of two from 2 to 1024");
    end
    if (SYNC_STAGES < 2) begin : g_bad_stages
      $error("fv_fifo_async: SYNC_STAGES must be at least 2");
    end
    if ((LEVEL_W < PW) || (LEVEL_W > 31)) begin : g_bad_level_w
      $error("fv_fifo_async: LEVEL_W must be at least log2(DEPTH) + 1");
    end
  endgenerate

  // Gray code to binary: bit i is the XOR of Gray bits i and above.
  function [PW-1:0] gray_to_bin;
    input [PW-1:0] gray;
    integer i;
    begin
      gray_to_bin[PW-1] = gray[PW-1];
      for (i = PW - 2; i >= 0; i = i - 1) begin
        gray_to_bin[i] = gray_to_bin[i + 1] ^ gray[i];
      end
    end
  endfunction

  // Storage, written in the write domain
  reg [WIDTH-1:0] fifo_mem_q[0:DEPTH-1];

  // Write-domain state
  reg [PW-1:0] wr_bin_q;  // write pointer, binary
  reg [PW-1:0] wr_gray_q;  // write pointer, Gray, launched to the read domain
  reg wr_full_q;  // registered full flag
  wire [PW-1:0] wr_rd_gray_s2;  // read Gray pointer synchronized into the write domain
  wire wr_fire;  // write transfer
  wire [PW-1:0] wr_bin_next;  // write pointer after this cycle
  wire [PW-1:0] wr_gray_next;  // its Gray code
  wire [PW-1:0] wr_level_pw;  // entries held, pessimistic

  // Read-domain state
  reg [PW-1:0] rd_bin_q;  // read pointer, binary
  reg [PW-1:0] rd_gray_q;  // read pointer, Gray, launched to the write domain
  reg rd_empty_q;  // registered empty flag
  wire [PW-1:0] rd_wr_gray_s2;  // write Gray pointer synchronized into the read domain
  wire rd_fire;  // read transfer
  wire [PW-1:0] rd_bin_next;  // read pointer after this cycle
  wire [PW-1:0] rd_gray_next;  // its Gray code
  wire [PW-1:0] rd_level_pw;  // entries held, never over-counted

  // ---------------------------------------------------------------- write domain

  assign wr_ready     = !wr_full_q;
  assign wr_fire      = wr_valid && !wr_full_q;
  assign wr_bin_next  = wr_bin_q + {{(PW - 1) {1'b0}}, wr_fire};
  assign wr_gray_next = wr_bin_next ^ (wr_bin_next >> 1);
  assign wr_level_pw  = wr_bin_q - gray_to_bin(wr_rd_gray_s2);

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= {PW{1'b0}};
      wr_gray_q <= {PW{1'b0}};
      wr_full_q <= 1'b0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_gray_next;
      wr_full_q <= (wr_gray_next == (wr_rd_gray_s2 ^ GRAY_FULL_XOR));
    end
  end

  always @(posedge wr_clk) begin
    if (wr_fire) begin
      fifo_mem_q[wr_bin_q[AW-1:0]] <= wr_data;
    end
  end

  fv_sync_2ff #(
    .WIDTH (PW),
    .STAGES(SYNC_STAGES)
  ) u_sync_rd_ptr (
    .clk   (wr_clk),
    .rst_n (wr_rst_n),
    .sync_d(rd_gray_q),
    .sync_q(wr_rd_gray_s2)
  );

  // ---------------------------------------------------------------- read domain

  assign rd_valid     = !rd_empty_q;
  assign rd_fire      = rd_ready && !rd_empty_q;
  assign rd_bin_next  = rd_bin_q + {{(PW - 1) {1'b0}}, rd_fire};
  assign rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);
  assign rd_level_pw  = gray_to_bin(rd_wr_gray_s2) - rd_bin_q;
  assign rd_data      = fifo_mem_q[rd_bin_q[AW-1:0]];

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q   <= {PW{1'b0}};
      rd_gray_q  <= {PW{1'b0}};
      rd_empty_q <= 1'b1;
    end else begin
      rd_bin_q   <= rd_bin_next;
      rd_gray_q  <= rd_gray_next;
      rd_empty_q <= (rd_gray_next == rd_wr_gray_s2);
    end
  end

  fv_sync_2ff #(
    .WIDTH (PW),
    .STAGES(SYNC_STAGES)
  ) u_sync_wr_ptr (
    .clk   (rd_clk),
    .rst_n (rd_rst_n),
    .sync_d(wr_gray_q),
    .sync_q(rd_wr_gray_s2)
  );

  // Level outputs, zero-extended to LEVEL_W
  generate
    if (LEVEL_W == PW) begin : g_level_same
      assign wr_level = wr_level_pw;
      assign rd_level = rd_level_pw;
    end else begin : g_level_ext
      assign wr_level = {{(LEVEL_W - PW) {1'b0}}, wr_level_pw};
      assign rd_level = {{(LEVEL_W - PW) {1'b0}}, rd_level_pw};
    end
  endgenerate

endmodule
