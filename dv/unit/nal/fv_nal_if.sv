// fv_nal_if: signals of fv_nal for the testbench classes. The classes drive and sample at the
// falling clock edge only; the registers below capture, at the rising edge, which handshakes
// transferred and the events and payloads of that edge, so no class process races the design.
interface fv_nal_if
  import fv_nal_ut_defs_pkg::*;
(
  input logic clk
);
  // Drivers: reset, frame-parameter table, abort, register copies
  logic                               rst_n;
  logic [      FV_TAG_N*FV_FTB_W-1:0] sch_ftab;
  logic [               FV_TAG_N-1:0] sch_ftab_vld;
  logic [               FV_TAG_N-1:0] sch_abort;
  logic [              UT_NUM_CH-1:0] sch_reg_ch_en;
  logic [            UT_NUM_CH*5-1:0] sch_reg_stg_cnt;
  logic [UT_NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_bs_base;
  logic [    UT_NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;
  logic [    UT_NUM_CH*FV_RING_W-1:0] sch_reg_bs_rd_ptr;
  logic [              UT_NUM_CH-1:0] sch_reg_bs_size_wr;
  // Row records
  logic                               row_valid;
  logic                               row_ready;
  logic [              FV_ROWR_W-1:0] row_data;
  // Reports
  logic                               free_valid;
  logic [                FV_CH_W-1:0] free_ch;
  logic [          FV_STG_SLOT_W-1:0] free_slot;
  logic                               sdn_valid;
  logic                               sdn_ready;
  logic [               FV_SDN_W-1:0] sdn_data;
  logic                               stall_valid;
  logic [                FV_CH_W-1:0] stall_ch;
  // Client STGR
  logic                               ar_valid;
  logic                               ar_ready;
  logic [               FV_MRQ_W-1:0] ar_data;
  logic                               r_valid;
  logic                               r_ready;
  logic [          FV_MEM_DATA_W-1:0] r_data;
  logic                               r_last;
  logic [              FV_MRSP_W-1:0] r_resp;
  // Client BSW
  logic                               aw_valid;
  logic                               aw_ready;
  logic [               FV_MRQ_W-1:0] aw_data;
  logic                               w_valid;
  logic                               w_ready;
  logic [          FV_MEM_DATA_W-1:0] w_data;
  logic [          FV_MEM_STRB_W-1:0] w_strb;
  logic                               w_last;
  logic                               b_valid;
  logic [              FV_MRSP_W-1:0] b_resp;

  // Captured at the rising edge: transfers and events of that edge with their payloads.
  logic                               row_fire_q;
  logic                               free_q;
  logic [                FV_CH_W-1:0] free_ch_q;
  logic [          FV_STG_SLOT_W-1:0] free_slot_q;
  logic                               sdn_fire_q;
  logic [               FV_SDN_W-1:0] sdn_data_q;
  logic                               stall_q;
  logic [                FV_CH_W-1:0] stall_ch_q;
  logic                               ar_fire_q;
  logic [               FV_MRQ_W-1:0] ar_data_q;
  logic                               r_fire_q;
  logic                               aw_fire_q;
  logic [               FV_MRQ_W-1:0] aw_data_q;
  logic                               w_fire_q;
  logic [          FV_MEM_DATA_W-1:0] w_data_q;
  logic [          FV_MEM_STRB_W-1:0] w_strb_q;
  logic                               w_last_q;
  logic                               b_fire_q;

  always @(posedge clk) begin
    row_fire_q  <= rst_n && row_valid && row_ready;
    free_q      <= rst_n && free_valid;
    free_ch_q   <= free_ch;
    free_slot_q <= free_slot;
    sdn_fire_q  <= rst_n && sdn_valid && sdn_ready;
    sdn_data_q  <= sdn_data;
    stall_q     <= rst_n && stall_valid;
    stall_ch_q  <= stall_ch;
    ar_fire_q   <= rst_n && ar_valid && ar_ready;
    ar_data_q   <= ar_data;
    r_fire_q    <= rst_n && r_valid && r_ready;
    aw_fire_q   <= rst_n && aw_valid && aw_ready;
    aw_data_q   <= aw_data;
    w_fire_q    <= rst_n && w_valid && w_ready;
    w_data_q    <= w_data;
    w_strb_q    <= w_strb;
    w_last_q    <= w_last;
    b_fire_q    <= rst_n && b_valid;
  end
endinterface
