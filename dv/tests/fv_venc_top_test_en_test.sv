// fv_venc_top_test_en_test: test mode at the top level, for either configuration
// (doc/integration.rst, design for test: with test_en = 1 every reset synchronizer is bypassed
// and each domain's reset comes straight from its pin). test_en stays 1 for the whole run.
// Throughout, 1 ps after every rising edge of each clock (off the 100 ps grid on which the test
// moves the pins), each reset net of fv_venc equals its pin: the register file's core net and
// the other core units' net follow core_rst_n, the AXI net axi_aresetn, the APB net PRESETn
// (the harness's probes of the four nets and of the soft-reset request).
// 1. With the three pins low, each pin alone is raised and lowered again.
// 2. The three pins are released; ID reads its value; CTRL.SOFT_RST = 1 is written: the
//    register file raises its soft-reset request, the unit and AXI nets stay high with their
//    pins, and SOFT_RST reads 0 again after it.
// 3. The three pins are lowered together and released again; ID reads its value.
// Each net must have risen three times and fallen twice (counted at core_clk edges), and the
// soft-reset request must have been high. A cycle watchdog ends the test.
// Last line: TEST PASSED <name> or TEST FAILED <name>: ...
class fv_venc_top_test_en_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;

  localparam longint unsigned WatchdogCycles = 200000;
  localparam int unsigned PinCycles = 6;  // PCLK cycles each pin is held in one state
  localparam int unsigned SoftRstPolls = 200;  // reads of CTRL until SOFT_RST reads 0
  localparam int unsigned NumNets = 4;  // core, unit, AXI and APB reset nets

  env_t        env;
  string       name;
  bit          done;
  int unsigned mismatches;
  int unsigned rises                                                        [NumNets];
  int unsigned falls                                                        [NumNets];
  int unsigned srst_cycles;  // core cycles with the soft-reset request high

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string name);
    env         = new(vif, axi_vif, apb_vif, cfg, name);
    this.name   = name;
    done        = 1'b0;
    mismatches  = 0;
    srst_cycles = 0;
    foreach (rises[i]) begin
      rises[i] = 0;
      falls[i] = 0;
    end
  endfunction

  // The pin each reset net must follow, in the order of the harness's probe vector
  // {APB, AXI, unit, core}.
  function bit [NumNets-1:0] pins();
    return {env.vif.PRESETn, env.vif.axi_aresetn, env.vif.core_rst_n, env.vif.core_rst_n};
  endfunction

  function string net_name(int unsigned i);
    case (i)
      0:       return "core reset net (register file)";
      1:       return "unit reset net (core units)";
      2:       return "AXI reset net";
      default: return "APB reset net";
    endcase
  endfunction

  // Compare the nets with their pins; at core_clk edges (the fastest clock) count their edges.
  task automatic compare(string clk_name, bit count, ref bit [NumNets-1:0] last);
    bit [NumNets-1:0] nets = env.vif.rst_nets;
    bit [NumNets-1:0] exp = pins();
    for (int unsigned i = 0; i < NumNets; i++) begin
      if (nets[i] != exp[i]) begin
        mismatches++;
        if (mismatches <= 10)
          env.fail($sformatf(
                   "at a %s edge with test_en = 1: %s is %0d, its pin %0d (soft-reset request %0d)",
                   clk_name,
                   net_name(
                     i
                   ),
                   nets[i],
                   exp[i],
                   env.vif.srst_req
                   ));
      end
      if (count && nets[i] && !last[i]) rises[i]++;
      if (count && !nets[i] && last[i]) falls[i]++;
    end
    last = nets;
  endtask

  task automatic monitor();
    bit [NumNets-1:0] last_core = '0;
    bit [NumNets-1:0] last_axi = '0;
    bit [NumNets-1:0] last_apb = '0;
    fork
      while (!done) begin
        @(posedge env.vif.core_clk);
        #1ps;
        if (env.vif.test_en) begin
          compare("core_clk", 1'b1, last_core);
          if (env.vif.srst_req) srst_cycles++;
        end
      end
      while (!done) begin
        @(posedge env.vif.axi_aclk);
        #1ps;
        if (env.vif.test_en) compare("axi_aclk", 1'b0, last_axi);
      end
      while (!done) begin
        @(posedge env.vif.PCLK);
        #1ps;
        if (env.vif.test_en) compare("PCLK", 1'b0, last_apb);
      end
    join_none
  endtask

  // Raise one pin alone for PinCycles PCLK cycles, then lower it again.
  task automatic pulse_pin(int unsigned which);
    #($urandom_range(1, 99) * 0.1ns);
    case (which)
      0:       env.vif.core_rst_n = 1'b1;
      1:       env.vif.axi_aresetn = 1'b1;
      default: env.vif.PRESETn = 1'b1;
    endcase
    env.wait_pclk(PinCycles);
    #($urandom_range(1, 99) * 0.1ns);
    case (which)
      0:       env.vif.core_rst_n = 1'b0;
      1:       env.vif.axi_aresetn = 1'b0;
      default: env.vif.PRESETn = 1'b0;
    endcase
    env.wait_pclk(PinCycles);
  endtask

  // Release the three pins, each at its own time off the clock edges.
  task automatic release_pins();
    fork
      begin
        #($urandom_range(1, 199) * 0.1ns);
        env.vif.core_rst_n = 1'b1;
      end
      begin
        #($urandom_range(1, 199) * 0.1ns);
        env.vif.axi_aresetn = 1'b1;
      end
      begin
        #($urandom_range(1, 199) * 0.1ns);
        env.vif.PRESETn = 1'b1;
      end
    join
    env.wait_pclk(PinCycles);
  endtask

  task automatic check_id(string what);
    env.check(env.ga("ID"), env.rm.get("ID").rst, '1, what);
  endtask

  task automatic run();
    bit [31:0] ctrl;
    bit [31:0] soft_rst = env.rm.bit_of("CTRL.SOFT_RST");
    bit        srst_done;
    $display("%s: starting (%s, %0d channels)", name, env.cfg.name, env.cfg.num_ch);
    fork
      env.watchdog(WatchdogCycles);
    join_none
    env.assert_resets();
    env.vif.test_en = 1'b1;
    env.start();
    monitor();
    env.wait_pclk(PinCycles);

    // 1. Each pin alone
    for (int unsigned p = 0; p < 3; p++) pulse_pin(p);

    // 2. Pins released, soft reset requested
    release_pins();
    check_id("ID in test mode");
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | soft_rst, "CTRL.SOFT_RST = 1 in test mode");
    srst_done = 1'b0;
    for (int unsigned i = 0; i < SoftRstPolls && !srst_done; i++) begin
      env.rd_ok(env.ga("CTRL"), ctrl);
      srst_done = (ctrl & soft_rst) == 0;
    end
    if (!srst_done) env.fail($sformatf("CTRL.SOFT_RST still 1 after %0d reads", SoftRstPolls));
    if (srst_cycles == 0) env.fail("the soft-reset request never rose");
    env.note($sformatf("soft-reset request high for %0d core cycles", srst_cycles));

    // 3. The three pins together
    env.wait_pclk(PinCycles);
    #($urandom_range(1, 99) * 0.1ns);
    env.vif.core_rst_n  = 1'b0;
    env.vif.axi_aresetn = 1'b0;
    env.vif.PRESETn     = 1'b0;
    env.wait_pclk(PinCycles);
    release_pins();
    check_id("ID after the pins were lowered together in test mode");

    done = 1'b1;
    env.wait_pclk(2);
    for (int unsigned i = 0; i < NumNets; i++) begin
      env.note($sformatf("%s: %0d rises, %0d falls", net_name(i), rises[i], falls[i]));
      if (rises[i] != 3 || falls[i] != 2)
        env.fail(
          $sformatf(
          "%s rose %0d and fell %0d times (3 and 2 expected)", net_name(i), rises[i], falls[i]));
    end
    env.finish();
  endtask

endclass
