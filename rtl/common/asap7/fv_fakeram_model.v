// fv_fakeram_model: simulation model of an ASAP7 fakeram7 one-port SRAM macro (no write mask).
// Function: WORDS words of BITS bits. At a rising edge of clk with ce_in high: we_in high
//   writes wd_in at addr_in; we_in low reads addr_in into rd_out. With ce_in low, rd_out holds.
// Undefined behavior made visible: rd_out after a write cycle is X (a random value when built
//   with --x-assign unique). WORDS is 2**ADDR_W on every macro of the platform.
// Pins (from the macro's Liberty view): clk (clock), ce_in, we_in, addr_in, wd_in (inputs,
//   setup/hold to clk rising), rd_out (output, launched by clk rising).
// Latency: read data one cycle after the read edge.
// Simulation only: synthesis takes the macro from its LEF and Liberty views.
module fv_fakeram_model #(
  parameter integer BITS   = 32,   // word width
  parameter integer WORDS  = 256,  // words
  parameter integer ADDR_W = 8     // address width
) (
  input  wire              clk,      // clock
  input  wire              ce_in,    // chip enable, active high
  input  wire              we_in,    // write enable, active high
  input  wire [ADDR_W-1:0] addr_in,  // address
  input  wire [  BITS-1:0] wd_in,    // write data
  output reg  [  BITS-1:0] rd_out    // read data
);

  reg [BITS-1:0] mem_q[0:WORDS-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
