// fakeram7_64x25: simulation model of the ASAP7 fakeram7 macro of 64 words by 25 bits.
// One port, no write mask: see fv_fakeram_model for the behavior. Port names and widths follow
// the macro's LEF and Liberty views. Simulation only (not in the synthesis file list).
module fakeram7_64x25 (
  input  wire        clk,      // clock
  input  wire        ce_in,    // chip enable, active high
  input  wire        we_in,    // write enable, active high
  input  wire [ 5:0] addr_in,  // address
  input  wire [24:0] wd_in,    // write data
  output wire [24:0] rd_out    // read data
);

  fv_fakeram_model #(
    .BITS  (25),
    .WORDS (64),
    .ADDR_W(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
