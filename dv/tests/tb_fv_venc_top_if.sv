// tb_fv_venc_top_if: the top-level signals of fv_venc that the register and descriptor tests
// drive and check from classes, apart from the AXI4 port (fv_axi_if) and the APB4 port
// (fv_apb_if): clocks, resets, the DFT input, the interrupt and a flag that every DUT output is
// known. The harness generates the clocks (core_clk 500 MHz, axi_aclk 400 MHz, PCLK 100 MHz);
// the test drives the resets and test_en. core_cycle counts core clock edges since time zero, so
// that tests can measure timer ticks against an independent count.
interface tb_fv_venc_top_if;
  // Clocks, resets, DFT
  logic         core_clk;
  logic         axi_aclk;
  logic         PCLK;
  logic         core_rst_n;
  logic         axi_aresetn;
  logic         PRESETn;
  logic         test_en;
  // Interrupt
  logic         irq;
  // Every DUT output is known (no X or Z bit; always 1 in a two-state simulator)
  logic         out_known;
  // Core clock edges since time zero
  longint       core_cycle;
  // Probes (observed, never driven by a test): the reset nets of fv_venc {APB, AXI, core units,
  // register file's core side} and the register file's soft-reset request
  logic   [3:0] rst_nets;
  logic         srst_req;
endinterface
