// fv_apb_if: APB4 signals between the testbench's master agent and the block's register slave.
// Addresses are 32 bits here; the harness connects the low bits the DUT decodes. Classes drive
// the master side with nonblocking assignments after a rising edge of PCLK and sample PREADY,
// PRDATA and PSLVERR at the rising edge that ends the access phase.
interface fv_apb_if (
  input logic PCLK,
  input logic PRESETn
);
  logic        PSEL;
  logic        PENABLE;
  logic        PWRITE;
  logic [31:0] PADDR;
  logic [31:0] PWDATA;
  logic [ 3:0] PSTRB;
  logic [ 2:0] PPROT;
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;
endinterface
