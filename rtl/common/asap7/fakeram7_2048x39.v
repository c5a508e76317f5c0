// fakeram7_2048x39: simulation model of the ASAP7 fakeram7 macro of 2048 words by 39 bits.
// One port, no write mask: see fv_fakeram_model for the behavior. Port names and widths follow
// the macro's LEF and Liberty views. Simulation only (not in the synthesis file list).
module fakeram7_2048x39 (
  input  wire        clk,      // clock
  input  wire        ce_in,    // chip enable, active high
  input  wire        we_in,    // write enable, active high
  input  wire [10:0] addr_in,  // address
  input  wire [38:0] wd_in,    // write data
  output wire [38:0] rd_out    // read data
);

  fv_fakeram_model #(
    .BITS  (39),
    .WORDS (2048),
    .ADDR_W(11)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
