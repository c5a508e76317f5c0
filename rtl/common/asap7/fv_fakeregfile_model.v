// fv_fakeregfile_model: simulation model of an ASAP7 fakeregfile 1R1W register-file macro.
// Function: WORDS words of BITS bits, one write port (wclk) and one read port (rclk). At a
//   rising edge of wclk with wen_in high, the bits of wdata_in selected by wmask_in are written
//   at waddr_in. At a rising edge of rclk with ren_in high, raddr_in is read into rdata_out;
//   with ren_in low, rdata_out holds.
// Undefined behavior made visible: a read of the address written at the same edge returns X
//   (random values under Verilator's --x-assign unique). WORDS is 2**ADDR_W on every macro.
// Pins (from the macro's Liberty view): rclk, wclk (clocks), ren_in, raddr_in (setup/hold to
//   rclk), wen_in, waddr_in, wdata_in, wmask_in (setup/hold to wclk), rdata_out (launched by
//   rclk rising). The collision check assumes rclk and wclk are the same clock.
// Latency: read data one cycle after the read edge.
// Simulation only: synthesis takes the macro from its LEF and Liberty views.
module fv_fakeregfile_model #(
  parameter integer BITS   = 64,  // word width
  parameter integer WORDS  = 64,  // words
  parameter integer ADDR_W = 6    // address width
) (
  input  wire              rclk,       // read clock
  input  wire              ren_in,     // read enable, active high
  input  wire [ADDR_W-1:0] raddr_in,   // read address
  output reg  [  BITS-1:0] rdata_out,  // read data
  input  wire              wclk,       // write clock
  input  wire              wen_in,     // write enable, active high
  input  wire [ADDR_W-1:0] waddr_in,   // write address
  input  wire [  BITS-1:0] wdata_in,   // write data
  input  wire [  BITS-1:0] wmask_in    // write bit mask, active high
);

  reg [BITS-1:0] mem_q[0:WORDS-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {BITS{1'bx}};
      end else begin
        rdata_out <= mem_q[raddr_in];
      end
    end
  end

endmodule
