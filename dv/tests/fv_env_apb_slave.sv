// fv_env_apb_slave: APB4 register slave of the producer self-test. Every word address of the
// 4 KB register map reads what was last written there; the test presets a word (CH_DESC_TAIL)
// through slv_set. No wait states, no PSLVERR. Writes take effect at the completing edge.
module fv_env_apb_slave (
  input  logic        PCLK,
  input  logic        PRESETn,
  input  logic        PSEL,
  input  logic        PENABLE,
  input  logic        PWRITE,
  input  logic [31:0] PADDR,
  input  logic [31:0] PWDATA,
  input  logic [ 3:0] PSTRB,
  input  logic [ 2:0] PPROT,
  output logic [31:0] PRDATA,
  output logic        PREADY,
  output logic        PSLVERR
);

  localparam int Words = 1024;

  logic [31:0] slv_regs[Words];

  // Presets the word at a byte address of the map (word aligned, below 4 KB).
  function automatic void slv_set(logic [31:0] addr, logic [31:0] value);
    if (addr[31:12] != 0 || addr[1:0] != 0) $fatal(1, "fv_env_apb_slave: address %h", addr);
    slv_regs[addr[11:2]] = value;
  endfunction

  assign PREADY  = 1'b1;
  assign PSLVERR = 1'b0;
  assign PRDATA  = (PSEL && !PWRITE) ? slv_regs[PADDR[11:2]] : 32'd0;

  // The words are not reset: the test presets what it reads (slv_set).
  always @(posedge PCLK) begin
    if (PRESETn && PSEL && PENABLE && PWRITE) slv_regs[PADDR[11:2]] <= PWDATA;
  end

  // The slave ignores the byte strobes (the producer writes whole registers), PPROT and the
  // address bits outside the map.
  wire unused_slv = ^{PSTRB, PPROT, PADDR[31:12], PADDR[1:0]};

endmodule
