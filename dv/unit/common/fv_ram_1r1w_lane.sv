// fv_ram_1r1w_lane: one fv_ram_1r1w shape: the wrapper as built for the technology (macros
// under `FV_ASAP7) and a flip-flop reference instance (FLOPS_ONLY) get the same random
// writes and reads (never of the address written at the same edge, which is undefined);
// read data is compared with the reference instance and an associative-array model, the
// cycle after each read of a written word and through the idle cycles that follow it.
module fv_ram_1r1w_lane #(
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

  logic          wr_en;
  logic [AW-1:0] wr_addr;
  logic [ W-1:0] wr_data;
  logic          rd_en;
  logic [AW-1:0] rd_addr;
  logic [ W-1:0] dut_rdata;
  logic [ W-1:0] ref_rdata;
  logic [ W-1:0] model                                             [int];
  logic [ W-1:0] exp_rdata;
  bit            exp_known;  // the word last read had been written
  logic          nxt_wr_en;
  logic [AW-1:0] nxt_wr_addr;
  logic          nxt_rd_en;
  logic [AW-1:0] nxt_rd_addr;

  fv_ram_1r1w #(
    .WIDTH (W),
    .DEPTH (D),
    .ADDR_W(AW)
  ) u_dut (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(dut_rdata)
  );
  fv_ram_1r1w #(
    .WIDTH     (W),
    .DEPTH     (D),
    .ADDR_W    (AW),
    .FLOPS_ONLY(1)
  ) u_ref (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(ref_rdata)
  );

`ifdef FV_ASAP7
  if (W * D > 4096) begin : g_expect_macro
    initial $display("%s: %0d x %0d bits on macro %0d", NAME, D, W, u_dut.g_macro.SEL);
  end
`endif

  initial begin
    wr_en     = 1'b0;
    wr_addr   = '0;
    wr_data   = '0;
    rd_en     = 1'b0;
    rd_addr   = '0;
    exp_known = 0;
    reads     = 0;
  end

  always @(posedge clk) begin
    if (exp_known) begin
      if (dut_rdata !== ref_rdata) begin
        fv_ut_report::error($sformatf("%s: rdata %h, flop reference %h", NAME, dut_rdata, ref_rdata
                            ));
      end
      if (dut_rdata !== exp_rdata) begin
        fv_ut_report::error($sformatf("%s: rdata %h, model %h", NAME, dut_rdata, exp_rdata));
      end
    end
    // The read sees the array before this edge's write (different addresses only)
    if (rd_en) begin
      exp_known = model.exists(int'(rd_addr));
      if (exp_known) begin
        exp_rdata = model[int'(rd_addr)];
        reads++;
      end
    end
    if (wr_en) begin
      model[int'(wr_addr)] = wr_data;
    end
    nxt_wr_en   = run && ($urandom_range(99) < 50);
    nxt_wr_addr = AW'($urandom_range(D - 1));
    nxt_rd_en   = run && ($urandom_range(99) < 60);
    nxt_rd_addr = AW'($urandom_range(D - 1));
    if (nxt_wr_en && nxt_rd_en && (nxt_wr_addr == nxt_rd_addr)) begin
      nxt_rd_en = 1'b0;
    end
    wr_en   <= nxt_wr_en;
    wr_addr <= nxt_wr_addr;
    rd_en   <= nxt_rd_en;
    rd_addr <= nxt_rd_addr;
    wr_data <= (wr_data << 32) ^ W'({$urandom(), $urandom(), $urandom(), $urandom()});
  end
endmodule
