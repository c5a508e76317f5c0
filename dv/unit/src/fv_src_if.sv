// fv_src_if: signals of fv_src (doc/interfaces.rst: frame-parameter table lookup, MB command,
// memory-port client interface of client src, source queue outputs) for the source fetch
// testbench classes.
interface fv_src_if (
  input logic clk,
  input logic rst_n
);
  import fv_src_ut_defs_pkg::*;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  // MB commands
  logic                         mbc_valid;
  logic                         mbc_ready;
  logic [         FV_MBH_W-1:0] mbc_data;
  logic                         room2;  // src would take two MB commands in a row (unchecked)
  // Memory-port client: read requests and data
  logic                         ar_valid;
  logic                         ar_ready;
  logic [         FV_MRQ_W-1:0] ar_data;
  logic                         r_valid;
  logic                         r_ready;
  logic [    FV_MEM_DATA_W-1:0] r_data;
  logic                         r_last;
  logic [        FV_MRSP_W-1:0] r_resp;
  // Subsampled MB to ime
  logic                         ime_valid;
  logic                         ime_ready;
  logic [       FV_SUBMB_W-1:0] ime_data;
  // Slot reads and release (rfn)
  logic                         rd_en;
  logic [    FV_SRC_SLOT_W-1:0] rd_slot;
  logic [       FV_SRCW_AW-1:0] rd_addr;
  logic [         FV_BUF_W-1:0] rd_data;
  logic                         rel_valid;
  logic [    FV_SRC_SLOT_W-1:0] rel_slot;
endinterface
