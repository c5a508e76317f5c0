// fv_rfc_if: signals of fv_rfc for the sliding reference cache testbench classes, sized by the
// configuration of the build (FV_RFC_UT_SENSOR selects sensor-node, else multi-camera). The
// three block-read ports (rfn, md, mc) are elements 0, 1 and 2 of the brd_* arrays.
interface fv_rfc_if (
  input logic clk,
  input logic rst_n
);
`ifdef FV_RFC_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Frame-parameter table and abort
  logic [FV_TAG_N*FV_FTB_W-1:0]               ftab;
  logic [         FV_TAG_N-1:0]               ftab_vld;
  logic [         FV_TAG_N-1:0]               abort_tag;
  // MB commands and group-start events
  logic                                       mbc_valid;
  logic                                       mbc_ready;
  logic [         FV_MBH_W-1:0]               mbc_data;
  logic                                       grp_valid;
  logic                                       grp_ready;
  logic [         FV_GRP_W-1:0]               grp_data;
  // Leases
  logic                                       lease_valid;
  logic                                       lease_ready;
  logic [         FV_LSQ_W-1:0]               lease_data;
  logic                                       rel_valid;
  logic [         FV_LSR_W-1:0]               rel_data;
  // Subsampled reads
  logic                                       srd_valid;
  logic                                       srd_ready;
  logic [         FV_SRQ_W-1:0]               srd_data;
  logic                                       srd_rvalid;
  logic [         FV_SRD_W-1:0]               srd_rdata;
  // Block reads: 0 rfn, 1 md, 2 mc
  logic [                  2:0]               brd_valid;
  logic [                  2:0]               brd_ready;
  logic [                  2:0][FV_BRQ_W-1:0] brd_data;
  logic [                  2:0]               brd_rvalid;
  logic [                  2:0][FV_BRD_W-1:0] brd_rdata;
  // Memory-port client FILL
  logic                                       ar_valid;
  logic                                       ar_ready;
  logic [         FV_MRQ_W-1:0]               ar_data;
  logic                                       r_valid;
  logic                                       r_ready;
  logic [    FV_MEM_DATA_W-1:0]               r_data;
  logic                                       r_last;
  logic [        FV_MRSP_W-1:0]               r_resp;
  // Fill report and idle
  logic                                       fill_valid;
  logic [         FV_TAG_W-1:0]               fill_tag;
  logic                                       idle;
endinterface
