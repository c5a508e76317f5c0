// fakeregfile_64x64: simulation model of the ASAP7 fakeregfile macro of 64 words by 64 bits.
// One read and one write port with a write bit mask: see fv_fakeregfile_model for the
// behavior. Port names and widths follow the macro's LEF and Liberty views. Simulation only.
module fakeregfile_64x64 (
  input  wire        rclk,       // read clock
  input  wire        ren_in,     // read enable, active high
  input  wire [ 5:0] raddr_in,   // read address
  output wire [63:0] rdata_out,  // read data
  input  wire        wclk,       // write clock
  input  wire        wen_in,     // write enable, active high
  input  wire [ 5:0] waddr_in,   // write address
  input  wire [63:0] wdata_in,   // write data
  input  wire [63:0] wmask_in    // write bit mask, active high
);

  fv_fakeregfile_model #(
    .BITS  (64),
    .WORDS (64),
    .ADDR_W(6)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule
