// fv_axi_pkg: AXI4 verification components: transaction, memory-model configuration, sparse
// byte store, slave memory model (responder), passive monitor and the agent that holds them.
// The classes that touch the bus are parameterized by the interface widths (fv_axi_if).
// Rule violations of the master are reported through fv_chk_log_pkg (rule names mem_*).
package fv_axi_pkg;

  import fv_chk_log_pkg::*;

  // AxBURST and xRESP encodings (AMBA AXI4)
  localparam bit [1:0] FV_AXI_BURST_FIXED = 2'd0;
  localparam bit [1:0] FV_AXI_BURST_INCR = 2'd1;
  localparam bit [1:0] FV_AXI_BURST_WRAP = 2'd2;
  localparam bit [1:0] FV_AXI_RESP_OKAY = 2'd0;
  localparam bit [1:0] FV_AXI_RESP_EXOKAY = 2'd1;
  localparam bit [1:0] FV_AXI_RESP_SLVERR = 2'd2;
  localparam bit [1:0] FV_AXI_RESP_DECERR = 2'd3;
  // Bursts must not cross this boundary (bytes)
  localparam longint unsigned FV_AXI_BOUNDARY = 4096;

  // An address window [lo, hi] (inclusive) whose bursts get the response resp: a burst that
  // touches any byte of the window, in the selected directions.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
    bit              on_read;
    bit              on_write;
  } fv_axi_err_window_t;

  `include "fv_axi_txn.sv"
  `include "fv_axi_mem_cfg.sv"
  `include "fv_axi_mem_store.sv"
  `include "fv_axi_mem_slave.sv"
  `include "fv_axi_monitor.sv"
  `include "fv_axi_mem_agent.sv"

endpackage
