// fakeram7_128x64: simulation model of the ASAP7 fakeram7 macro of 128 words by 64 bits.
// One port, no write mask: see fv_fakeram_model for the behavior. Port names and widths follow
// the macro's LEF and Liberty views. Simulation only (not in the synthesis file list).
module fakeram7_128x64 (
  input  wire        clk,      // clock
  input  wire        ce_in,    // chip enable, active high
  input  wire        we_in,    // write enable, active high
  input  wire [ 6:0] addr_in,  // address
  input  wire [63:0] wd_in,    // write data
  output wire [63:0] rd_out    // read data
);

  fv_fakeram_model #(
    .BITS  (64),
    .WORDS (128),
    .ADDR_W(7)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
