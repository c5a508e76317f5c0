// fv_ram_sp_lane: one fv_ram_sp shape: the wrapper as built for the technology (macros under
// `FV_ASAP7) and a flip-flop reference instance (FLOPS_ONLY) get the same random accesses;
// read data is compared with both the reference instance and an associative-array model,
// the cycle after each read of a written word and through the idle cycles that follow it.
module fv_ram_sp_lane #(
  parameter int    W    = 32,
  parameter int    D    = 256,
  parameter string NAME = "lane"
) (
  input  logic clk,
  input  logic run,
  output int   reads
);
  import fv_ut_pkg::*;

  localparam int AW = (D <= 2) ? 1 : $clog2(D);

  logic          ram_en;
  logic          ram_we;
  logic [AW-1:0] ram_addr;
  logic [ W-1:0] ram_wdata;
  logic [ W-1:0] dut_rdata;
  logic [ W-1:0] ref_rdata;
  logic [ W-1:0] model                                                              [int];
  logic [ W-1:0] exp_rdata;
  bit            exp_valid;  // ram_rdata is defined (a read, then only idle cycles)
  bit            exp_known;  // the word read had been written

  fv_ram_sp #(
    .WIDTH (W),
    .DEPTH (D),
    .ADDR_W(AW)
  ) u_dut (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(dut_rdata)
  );
  fv_ram_sp #(
    .WIDTH     (W),
    .DEPTH     (D),
    .ADDR_W    (AW),
    .FLOPS_ONLY(1)
  ) u_ref (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ref_rdata)
  );

`ifdef FV_ASAP7
  // Under ASAP7 an array over 4,096 bits must be built from macros: the hierarchical
  // reference below does not elaborate otherwise.
  if (W * D > 4096) begin : g_expect_macro
    initial $display("%s: %0d x %0d bits on macro %0d", NAME, D, W, u_dut.g_macro.SEL);
  end
`endif

  initial begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    exp_valid = 0;
    reads     = 0;
  end

  always @(posedge clk) begin
    // Check the data of the previous read (held through idle cycles)
    if (exp_valid && exp_known) begin
      if (dut_rdata !== ref_rdata) begin
        fv_ut_report::error($sformatf("%s: rdata %h, flop reference %h", NAME, dut_rdata, ref_rdata
                            ));
      end
      if (dut_rdata !== exp_rdata) begin
        fv_ut_report::error($sformatf("%s: rdata %h, model %h", NAME, dut_rdata, exp_rdata));
      end
    end
    if (ram_en) begin
      if (ram_we) begin
        model[int'(ram_addr)] = ram_wdata;
        exp_valid             = 0;
      end else begin
        exp_valid = 1;
        exp_known = model.exists(int'(ram_addr));
        if (exp_known) begin
          exp_rdata = model[int'(ram_addr)];
          reads++;
        end
      end
    end
    // Next access: writes first fill the array, then a random mix
    ram_en   <= run && ($urandom_range(99) < 70);
    ram_we   <= ($urandom_range(99) < 45);
    ram_addr <= AW'($urandom_range(D - 1));
    for (int i = 0; i < W; i += 32) begin
      ram_wdata <= (ram_wdata << 32) ^ W'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
  end
endmodule
