// fv_skid: two-entry skid buffer (pipeline register with registered ready).
// Function: breaks the valid/data path and the ready path of a stream with registers. The
//   output register holds the entry presented downstream; the skid register catches the one
//   entry that arrives in the cycle in which downstream stalls, because in_ready is the
//   registered "skid register empty" and reaches the producer one cycle late.
// Latency: one cycle from in_valid to out_valid.
// Throughput: one entry per cycle with out_ready high; no bubble after a stall.
// Handshakes: valid/ready on both sides; out_valid and out_data stay stable until out_ready;
//   in_ready and out_valid come from flip-flops only. The producer holds in_valid and in_data
//   until in_ready.
// Reset: rst_n (active low, asynchronous) empties both registers; data is not reset.
module fv_skid #(
  parameter integer WIDTH = 8  // entry width in bits
) (
  // Clock and reset
  input  wire             clk,        // clock
  input  wire             rst_n,      // reset, active low, asynchronous
  // Input stream
  input  wire             in_valid,   // entry offered
  output wire             in_ready,   // skid register empty
  input  wire [WIDTH-1:0] in_data,    // entry
  // Output stream
  output wire             out_valid,  // output register holds an entry
  input  wire             out_ready,  // consumer takes the entry
  output wire [WIDTH-1:0] out_data    // entry
);

  // Elaboration-time parameter check
  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("fv_skid: WIDTH must be at least 1");
    end
  endgenerate

  reg              skd_out_valid_q;  // output register full
  reg  [WIDTH-1:0] skd_out_data_q;  // output register
  reg              skd_skid_valid_q;  // skid register full
  reg  [WIDTH-1:0] skd_skid_data_q;  // skid register
  wire             in_fire;  // input transfer
  wire             out_free;  // output register empty or draining this cycle
  wire             skid_load;  // input entry parks in the skid register
  wire             out_from_skid;  // output register reloads from the skid register
  wire             out_from_in;  // output register loads the input entry

  assign in_ready      = !skd_skid_valid_q;
  assign in_fire       = in_valid && !skd_skid_valid_q;
  assign out_free      = !skd_out_valid_q || out_ready;
  assign skid_load     = in_fire && !out_free;
  assign out_from_skid = out_free && skd_skid_valid_q;
  assign out_from_in   = out_free && !skd_skid_valid_q && in_fire;
  assign out_valid     = skd_out_valid_q;
  assign out_data      = skd_out_data_q;

  // Control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skd_out_valid_q <= 1'b0;
    end else if (out_free) begin
      skd_out_valid_q <= skd_skid_valid_q || in_fire;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skd_skid_valid_q <= 1'b0;
    end else if (skid_load) begin
      skd_skid_valid_q <= 1'b1;
    end else if (out_from_skid) begin
      skd_skid_valid_q <= 1'b0;
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (out_from_skid) begin
      skd_out_data_q <= skd_skid_data_q;
    end else if (out_from_in) begin
      skd_out_data_q <= in_data;
    end
  end

  always @(posedge clk) begin
    if (skid_load) begin
      skd_skid_data_q <= in_data;
    end
  end

endmodule
