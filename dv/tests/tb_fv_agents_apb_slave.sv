// tb_fv_agents_apb_slave: testbench-side APB4 register slave of the agents' self-test.
// Map: 64 read/write words at 0x000 to 0x0FC with byte strobes (reset value zero), one read-only
// word at 0x100 holding FV_ID_VALUE; every other address, a write to 0x100 and a misaligned
// address complete with PSLVERR (no change, read data zero). Wait states: 0 to 2 at random per
// access, 1 to 3 for the words at 0x080 and above. PREADY, PRDATA and PSLVERR are decoded from
// the request and a wait counter loaded in the setup phase; writes take effect at the
// completing edge.
// Fault (plusarg +break=apb_slverr): an access with PPROT 3'b111 to a slow word drives PSLVERR in
// its first wait cycle, before PREADY, once.
module tb_fv_agents_apb_slave
  import fv_regs_pkg::*;
(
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

  localparam int NumWords = 64;
  localparam logic [31:0] RoAddr = 32'h100;
  localparam logic [31:0] SlowAddr = 32'h080;
  localparam logic [2:0] FaultProt = 3'b111;

  logic        [31:0] slv_regs     [NumWords];
  int unsigned        slv_wait_cnt;
  bit                 slv_brk_en;
  bit                 slv_brk_done;

  initial begin
    string brk;
    slv_brk_en = $value$plusargs("break=%s", brk) && brk == "apb_slverr";
  end

  wire slv_rw_hit = PADDR < RoAddr && PADDR[1:0] == 2'b00;
  wire slv_ro_hit = PADDR == RoAddr && !PWRITE;
  wire slv_err = !(slv_rw_hit || slv_ro_hit);
  wire slv_done = PSEL && PENABLE && PREADY;
  wire slv_fault = slv_brk_en && !slv_brk_done && PSEL && PENABLE && !PREADY && PPROT == FaultProt;

  assign PREADY = (slv_wait_cnt == 0);
  assign PSLVERR = (slv_done && slv_err) || slv_fault;
  assign PRDATA  = (slv_done && !PWRITE && !slv_err) ?
      (slv_ro_hit ? FV_ID_VALUE : slv_regs[PADDR[7:2]]) : 32'd0;

  // Wait states: drawn in the setup phase, counted down in the access phase
  always @(posedge PCLK or negedge PRESETn) begin
    if (!PRESETn) slv_wait_cnt <= 0;
    else if (PSEL && !PENABLE)
      slv_wait_cnt <= (PADDR >= SlowAddr && PADDR < RoAddr) ? $urandom_range(
        3, 1
      ) : $urandom_range(
        2
      );
    else if (PSEL && PENABLE && slv_wait_cnt != 0) slv_wait_cnt <= slv_wait_cnt - 1;
  end

  always @(posedge PCLK or negedge PRESETn) begin
    if (!PRESETn) begin
      for (int i = 0; i < NumWords; i++) slv_regs[i] <= 32'd0;
      slv_brk_done <= 1'b0;
    end else begin
      if (slv_done && PWRITE && !slv_err) begin
        for (int b = 0; b < 4; b++) begin
          if (PSTRB[b]) slv_regs[PADDR[7:2]][8*b+:8] <= PWDATA[8*b+:8];
        end
      end
      if (slv_fault) slv_brk_done <= 1'b1;
    end
  end

endmodule
