// fv_apb_protocol_chk: APB4 protocol checker of a register port (the block's APB4 slave), bound
// by dv/assert/top/fv_venc_bind.sv or instantiated by a harness. Concurrent assertions on PCLK,
// disabled in reset:
// - PENABLE only with PSEL, only in an access phase that follows a one-cycle setup phase (or a
//   wait cycle of the same access), and low again after the completing cycle;
// - PADDR, PWRITE, PPROT, PSTRB (and PWDATA of a write) stable and PSEL held from the setup
//   phase to the completing cycle; PSTRB low for reads;
// - slave side: PSLVERR high only in the completing cycle (PSEL, PENABLE and PREADY high); with
//   MAX_WAIT_STATES above zero, at most that many wait states per access, plus, with
//   WAIT_REF_CYCLES above zero, ceil(WAIT_REF_CYCLES x ref_clk period / PCLK period) for a slave
//   whose accesses cross to the clock ref_clk (the periods measured here between rising edges;
//   ref_clk is unused otherwise);
// - no X on PSEL, on the request while PSEL is high, on PREADY in the access phase, nor on
//   PSLVERR and (reads) PRDATA in the completing cycle.
// Every failure goes to fv_chk_log under a rule name apb_*.
module fv_apb_protocol_chk
  import fv_chk_log_pkg::*;
#(
  parameter int ADDR_W          = 16,
  parameter int MAX_WAIT_STATES = 0,
  parameter int WAIT_REF_CYCLES = 0
) (
  input logic              PCLK,
  input logic              ref_clk,
  input logic              PRESETn,
  input logic              PSEL,
  input logic              PENABLE,
  input logic              PWRITE,
  input logic [ADDR_W-1:0] PADDR,
  input logic [      31:0] PWDATA,
  input logic [       3:0] PSTRB,
  input logic [       2:0] PPROT,
  input logic [      31:0] PRDATA,
  input logic              PREADY,
  input logic              PSLVERR
);

  default clocking cb @(posedge PCLK);
  endclocking
  default disable iff (!PRESETn);

  function automatic void fail(string rule, string msg);
    fv_chk_log::report(rule, $sformatf("%m: %s", msg));
  endfunction

  wire setup_phase = PSEL && !PENABLE;
  wire access_wait = PSEL && PENABLE && !PREADY;
  wire access_done = PSEL && PENABLE && PREADY;

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  a_penable_psel :
  assert property (PENABLE |-> PSEL)
  else fail("apb_setup", "PENABLE high without PSEL");
  a_access_after_setup :
  assert property (PSEL && PENABLE |-> $past(setup_phase || access_wait))
  else fail("apb_setup", "access phase without a setup phase");
  a_setup_one_cycle :
  assert property (setup_phase |=> PSEL && PENABLE)
  else fail("apb_setup", "setup phase not followed by the access phase");
  a_penable_drop :
  assert property (access_done |=> !PENABLE)
  else fail("apb_setup", "PENABLE still high after the completing cycle");

  // ---------------------------------------------------------------------------------------------
  // Request stable through the access phase
  // ---------------------------------------------------------------------------------------------
  a_request_stable :
  assert property (setup_phase || access_wait |=> PSEL && $stable({PADDR, PWRITE, PPROT, PSTRB}))
  else fail("apb_stable", "PSEL, PADDR, PWRITE, PPROT or PSTRB changed before PREADY");
  a_wdata_stable :
  assert property ((setup_phase || access_wait) && PWRITE |=> $stable(PWDATA))
  else fail("apb_stable", "PWDATA changed before PREADY");
  a_read_strobe :
  assert property (PSEL && !PWRITE |-> PSTRB == 4'h0)
  else fail("apb_rd_strb", "PSTRB not zero on a read");

  // ---------------------------------------------------------------------------------------------
  // Slave response
  // ---------------------------------------------------------------------------------------------
  a_slverr_ready :
  assert property (PSLVERR |-> access_done)
  else fail("apb_slverr", "PSLVERR high outside the completing cycle of an access");

  generate
    if (MAX_WAIT_STATES > 0) begin : g_wait_bound
      int unsigned wait_cnt;
      always @(posedge PCLK or negedge PRESETn) begin
        if (!PRESETn) wait_cnt <= 0;
        else if (access_wait) wait_cnt <= wait_cnt + 1;
        else wait_cnt <= 0;
      end
      // Bound: fixed, or scaled with the measured clock ratio (0 until both periods are
      // measured, so that an access waiting then fails).
      realtime pclk_edge_t = 0;
      realtime ref_edge_t = 0;
      realtime pclk_period = 0;
      realtime ref_period = 0;
      int      wait_bound;
      always @(posedge PCLK) begin
        if (pclk_edge_t > 0) pclk_period = $realtime - pclk_edge_t;
        pclk_edge_t = $realtime;
      end
      if (WAIT_REF_CYCLES > 0) begin : g_ref
        always @(posedge ref_clk) begin
          if (ref_edge_t > 0) ref_period = $realtime - ref_edge_t;
          ref_edge_t = $realtime;
        end
        assign wait_bound = (pclk_period > 0 && ref_period > 0) ? MAX_WAIT_STATES + int'($ceil(
          real'(WAIT_REF_CYCLES) * ref_period / pclk_period
        )) : 0;
      end else begin : g_fixed
        assign wait_bound = MAX_WAIT_STATES;
      end
      a_wait_states :
      assert property (access_wait |-> wait_cnt < wait_bound)
      else fail("apb_wait", $sformatf("more than %0d wait states", wait_bound));
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------------------------
  a_x_psel :
  assert property (!$isunknown(PSEL))
  else fail("apb_x", "X or Z on PSEL");
  a_x_request :
  assert property (PSEL |-> !$isunknown({PENABLE, PADDR, PWRITE, PPROT, PSTRB}))
  else fail("apb_x", "X or Z on the request");
  a_x_pready :
  assert property (PSEL && PENABLE |-> !$isunknown(PREADY))
  else fail("apb_x", "X or Z on PREADY in the access phase");
  a_x_response :
  assert property (access_done |-> !$isunknown(PSLVERR))
  else fail("apb_x", "X or Z on PSLVERR in the completing cycle");
  a_x_prdata :
  assert property (access_done && !PWRITE |-> !$isunknown(PRDATA))
  else fail("apb_x", "X or Z on PRDATA in the completing cycle of a read");

endmodule
