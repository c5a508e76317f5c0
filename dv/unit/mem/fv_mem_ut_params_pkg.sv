// fv_mem_ut_params_pkg: configuration of the memory-port unit testbench. The shipped
// configuration's constants (multi-camera by default, sensor-node with the define
// FV_MEM_UT_SENSOR) and the shared definitions of rtl/include, plus the testbench's client
// tables: the read and write ports of doc/interfaces.rst (memory-port client interface) in the
// harness's port order, with their client numbers (AXI IDs), the buffer sizes of doc/mem.rst
// (buffer sizes) that the harness passes to fv_mem_port, and the clock periods.
package fv_mem_ut_params_pkg;

`ifdef FV_MEM_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Client numbers as int (the FV_CLI_* encodings of fv_defs.vh)
  localparam int unsigned CliDesc = int'(FV_CLI_DESC);
  localparam int unsigned CliSrc = int'(FV_CLI_SRC);
  localparam int unsigned CliFill = int'(FV_CLI_FILL);
  localparam int unsigned CliCfetch = int'(FV_CLI_CFETCH);
  localparam int unsigned CliColr = int'(FV_CLI_COLR);
  localparam int unsigned CliColw = int'(FV_CLI_COLW);
  localparam int unsigned CliRecw = int'(FV_CLI_RECW);
  localparam int unsigned CliDbsv = int'(FV_CLI_DBSV);
  localparam int unsigned CliStgw = int'(FV_CLI_STGW);
  localparam int unsigned CliStgr = int'(FV_CLI_STGR);
  localparam int unsigned CliBsw = int'(FV_CLI_BSW);

  localparam int UtNumRd = 7;  // read ports: desc src fill cfetch colr dbsv stgr
  localparam int UtNumWr = 6;  // write ports: desc colw recw dbsv stgw bsw
  localparam int unsigned UtRdCli[UtNumRd] = '{
    CliDesc,
    CliSrc,
    CliFill,
    CliCfetch,
    CliColr,
    CliDbsv,
    CliStgr
  };
  localparam int unsigned UtWrCli[UtNumWr] = '{CliDesc, CliColw, CliRecw, CliDbsv, CliStgw, CliBsw};
  localparam string UtCliName[FV_NUM_CLI] = '{
    "desc",
    "src",
    "fill",
    "cfetch",
    "colr",
    "colw",
    "recw",
    "dbsv",
    "stgw",
    "stgr",
    "bsw"
  };
  localparam int unsigned UtBeatB = FV_MEM_BEAT_B;
  localparam int unsigned UtMaxBeats = 1 << FV_MEM_LEN_W;
  // Write slots the other write clients (neither RECW nor STGW/BSW) may hold at once
  localparam int unsigned UtWrShared = CFG_MAX_WR_OUT - FV_WR_RSV_REC - FV_WR_RSV_BS;

  // Buffer sizes of doc/mem.rst (buffer sizes): return buffer of SRC and FILL 64 beats in
  // multi-camera and 32 in sensor-node, of CFETCH 128 and 32, 32 beats for the other read
  // clients; ORD_DEPTH 16 / 4.
`ifdef FV_MEM_UT_SENSOR
  localparam int unsigned UtRbufSrcBeats = 32;
  localparam int unsigned UtRbufCfBeats = 32;
  localparam int unsigned UtOrdDepth = 4;
`else
  localparam int unsigned UtRbufSrcBeats = 64;
  localparam int unsigned UtRbufCfBeats = 128;
  localparam int unsigned UtOrdDepth = 16;
`endif
  localparam int unsigned UtRbufBeats = 32;

  // Return-buffer beats of a read client
  function automatic int unsigned ut_rbuf_beats(int unsigned cli);
    if (cli == CliCfetch) return UtRbufCfBeats;
    return (cli == CliSrc || cli == CliFill) ? UtRbufSrcBeats : UtRbufBeats;
  endfunction

  // Clock periods in ps: +core_period_ps=<n> (default 2,000: 500 MHz) and +axi_period_ps=<n>
  // (default 2,500: 400 MHz), the requirements' clocks unless a test sets another ratio.
  function automatic int unsigned ut_period_ps(bit axi);
    int unsigned p;
    if (axi) begin
      if (!$value$plusargs("axi_period_ps=%d", p)) p = 2500;
    end else if (!$value$plusargs("core_period_ps=%d", p)) p = 2000;
    return p;
  endfunction

  // The clocks of the specification's throughput figures: the core at least 5/4 times as fast
  // as the AXI clock (500 / 400 MHz), where every R beat is accepted at once.
  function automatic bit ut_nominal_ratio();
    return ut_period_ps(1'b0) * 5 <= ut_period_ps(1'b1) * 4;
  endfunction

endpackage
