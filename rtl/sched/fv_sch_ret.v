// fv_sch_ret: frame records, retirement, abort and error handling of the command processor
// (doc/interfaces.rst, abort, status and frame done; doc/architecture.rst, error handling by
// draining).
// Function: per tag, collects the run end from the MB sequencer and the done reports of dbf,
//   nbr and nal (slice done with RLAST); a tag with all four retires (table entry freed, one
//   retirement per cycle). Per channel, a frame record holds the first error cause, the bus
//   error details, T_START, the deadline, the slices, their byte sum (BYTE_COUNT) and
//   RING_END; the frame completes when its dispatch has finished (last MB, abort, or a dropped
//   preempted frame), no run of it is in flight and no slice length of it is in the length
//   steps, and its completion record goes to the status write-back. Bus errors
//   (mem_sch_err with TAGV), staging overflow (vlc_sch_ovf) and software abort (CH_ABORT) set
//   the first cause and raise sch_abort for every tag of the frame (level, until the tag
//   retires); a preempted frame with a cause is dropped. ABORT_DONE is raised when nothing of
//   the channel is in flight. Holds CH_BS_WR_PTR, CH_ERR_*, CH_REF_BYTES, RING_STALL, BUSY.
// Latency: last done report to retirement 1 cycle; completion to status record 2 cycles;
//   slice done to CH_BS_WR_PTR 1 cycle, to the SLICE_DONE cause 2 cycles, to BYTE_COUNT 3.
// Handshakes: nal_sch_sdn and mem_sch_err are always ready; dma_st and st_imm valid/ready
//   (the completion record has priority over an immediate completion).
module fv_sch_ret #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  sch_tick,
  sch_reg_class,
  sch_reg_abort,
  sch_reg_soft_rst,
  sch_reg_err_clr,
  sch_reg_bs_size_wr,
  sch_reg_bs_size,
  st_frm_valid,
  st_frm_dl,
  st_run_valid,
  st_run_tag,
  st_run_ch,
  st_busy,
  st_cur_ch,
  st_imm_valid,
  st_imm_ready,
  st_imm_ch,
  st_imm_code,
  st_imm_resp,
  st_imm_addr,
  st_imm_late,
  ret_set_nidr,
  seq_end_valid,
  seq_end_tag,
  seq_end_frm,
  seq_pre,
  ret_drop,
  sch_src_mbc_valid,
  sch_src_mbc_ready,
  sch_src_mbc_data,
  dbf_sch_done_valid,
  dbf_sch_done_tag,
  nbr_sch_done_valid,
  nbr_sch_done_tag,
  nal_sch_sdn_valid,
  nal_sch_sdn_ready,
  nal_sch_sdn_data,
  nal_sch_stall_valid,
  nal_sch_stall_ch,
  mem_sch_err_valid,
  mem_sch_err_ready,
  mem_sch_err_data,
  vlc_sch_ovf_valid,
  vlc_sch_ovf_tag,
  rfc_sch_fill_valid,
  rfc_sch_fill_tag,
  ft_clr,
  ft_abort_set,
  dma_st_valid,
  dma_st_ready,
  dma_st_data,
  dma_st_pend,
  ev_b_valid,
  ev_b_ch,
  ev_b_cause,
  ev_c_valid,
  ev_c_ch,
  ev_c_cause,
  ev_d_valid,
  ev_d_ch,
  ev_d_cause,
  ret_act,
  ret_abt,
  ret_idle,
  sch_stat_busy,
  sch_stat_ring_stall,
  sch_stat_bs_wr_ptr,
  sch_stat_err_addr,
  sch_stat_err_cli,
  sch_stat_err_resp,
  sch_stat_err_wr,
  sch_stat_err_vld,
  sch_stat_ref_bytes
);

  // Configuration constants under their CFG_* names for the include files
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Completion record layout (the same in fv_sch_dma)
  localparam integer ST_CH_LSB = 0;
  localparam integer ST_CODE_LSB = ST_CH_LSB + FV_CH_W;
  localparam integer ST_CLI_LSB = ST_CODE_LSB + 8;
  localparam integer ST_RESP_LSB = ST_CLI_LSB + 4;
  localparam integer ST_WR_LSB = ST_RESP_LSB + 2;
  localparam integer ST_EADDR_LSB = ST_WR_LSB + 1;
  localparam integer ST_BYTES_LSB = ST_EADDR_LSB + FV_MEM_ADDR_W;
  localparam integer ST_SLICES_LSB = ST_BYTES_LSB + 32;
  localparam integer ST_TSTART_LSB = ST_SLICES_LSB + 16;
  localparam integer ST_TEND_LSB = ST_TSTART_LSB + 32;
  localparam integer ST_REND_LSB = ST_TEND_LSB + 32;
  localparam integer ST_LATE_LSB = ST_REND_LSB + FV_RING_W;
  localparam integer ST_W = ST_LATE_LSB + 1;
  localparam integer RW = FV_RING_W;
  localparam integer AW = FV_MEM_ADDR_W;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  input wire [31:0] sch_tick;  // TIMER.TICK
  // Register copies
  input wire [NUM_CH-1:0] sch_reg_class;  // CH_CLASS.CLASS
  input wire [NUM_CH-1:0] sch_reg_abort;  // pulse: CH_ABORT written
  input wire sch_reg_soft_rst;  // CTRL.SOFT_RST: abort every frame
  input wire [NUM_CH-1:0] sch_reg_err_clr;  // pulse: CH_ERR_INFO.VALID cleared
  input wire [NUM_CH-1:0] sch_reg_bs_size_wr;  // pulse: CH_BS_SIZE written
  input wire [NUM_CH*RW-1:0] sch_reg_bs_size;  // CH_BS_SIZE in bytes
  // Frame start engine
  input wire st_frm_valid;  // pulse: frame of st_cur_ch starts
  input wire [31:0] st_frm_dl;
  input wire st_run_valid;  // pulse: run starts
  input wire [FV_TAG_W-1:0] st_run_tag;
  input wire [FV_CH_W-1:0] st_run_ch;
  input wire st_busy;
  input wire [FV_CH_W-1:0] st_cur_ch;
  input wire st_imm_valid;  // immediate completion
  output wire st_imm_ready;
  input wire [FV_CH_W-1:0] st_imm_ch;
  input wire [7:0] st_imm_code;
  input wire [FV_MRSP_W-1:0] st_imm_resp;
  input wire [AW-1:0] st_imm_addr;
  input wire st_imm_late;
  output wire [NUM_CH-1:0] ret_set_nidr;  // pulse: frame ended with an error
  // MB sequencer
  input wire seq_end_valid;  // pulse: run's last MB issued
  input wire [FV_TAG_W-1:0] seq_end_tag;
  input wire seq_end_frm;  // and the frame's dispatch ended
  input wire [NUM_CH-1:0] seq_pre;  // preempted frames
  output wire [NUM_CH-1:0] ret_drop;  // drop the preempted frame
  input wire sch_src_mbc_valid;  // src MB command stream (T_START)
  input wire sch_src_mbc_ready;
  input wire [FV_MBH_W-1:0] sch_src_mbc_data;
  // Done reports
  input wire dbf_sch_done_valid;
  input wire [FV_TAG_W-1:0] dbf_sch_done_tag;
  input wire nbr_sch_done_valid;
  input wire [FV_TAG_W-1:0] nbr_sch_done_tag;
  input wire nal_sch_sdn_valid;
  output wire nal_sch_sdn_ready;
  input wire [FV_SDN_W-1:0] nal_sch_sdn_data;
  input wire nal_sch_stall_valid;
  input wire [FV_CH_W-1:0] nal_sch_stall_ch;
  // Errors
  input wire mem_sch_err_valid;
  output wire mem_sch_err_ready;
  input wire [FV_MERR_W-1:0] mem_sch_err_data;
  input wire vlc_sch_ovf_valid;
  input wire [FV_TAG_W-1:0] vlc_sch_ovf_tag;
  // Reference traffic (one event per 256-byte luma tile read of the fill engine)
  input wire rfc_sch_fill_valid;
  input wire [FV_TAG_W-1:0] rfc_sch_fill_tag;
  // Frame-parameter table
  output wire [FV_TAG_N-1:0] ft_clr;  // pulse: tag retires
  output wire [FV_TAG_N-1:0] ft_abort_set;  // level: frame of the tag aborts
  // Status write-back
  output wire dma_st_valid;
  input wire dma_st_ready;
  output wire [ST_W-1:0] dma_st_data;
  input wire [NUM_CH-1:0] dma_st_pend;
  // Interrupt causes
  output wire ev_b_valid;  // ABORT_DONE
  output wire [FV_CH_W-1:0] ev_b_ch;
  output wire [5:0] ev_b_cause;
  output wire ev_c_valid;  // SLICE_DONE
  output wire [FV_CH_W-1:0] ev_c_ch;
  output wire [5:0] ev_c_cause;
  output wire ev_d_valid;  // RING_STALL
  output wire [FV_CH_W-1:0] ev_d_ch;
  output wire [5:0] ev_d_cause;
  // Frame state
  output wire [NUM_CH-1:0] ret_act;  // frame started, not completed
  output wire [NUM_CH-1:0] ret_abt;  // its frame has an error cause
  output wire ret_idle;  // no tag, frame or record open
  // Core-domain register values
  output wire [NUM_CH-1:0] sch_stat_busy;  // CH_STATUS.BUSY
  output wire [NUM_CH-1:0] sch_stat_ring_stall;  // CH_STATUS.RING_STALL
  output wire [NUM_CH*RW-1:0] sch_stat_bs_wr_ptr;  // CH_BS_WR_PTR
  output wire [NUM_CH*AW-1:0] sch_stat_err_addr;  // CH_ERR_ADDR_HI, _LO
  output wire [NUM_CH*4-1:0] sch_stat_err_cli;  // CH_ERR_INFO.CLIENT
  output wire [NUM_CH*2-1:0] sch_stat_err_resp;  // CH_ERR_INFO.RESP
  output wire [NUM_CH-1:0] sch_stat_err_wr;  // CH_ERR_INFO.WRITE
  output wire [NUM_CH-1:0] sch_stat_err_vld;  // CH_ERR_INFO.VALID
  output wire [NUM_CH*32-1:0] sch_stat_ref_bytes;  // CH_REF_BYTES

  integer i1;  // loop index of one always block
  integer i2;  // loop index of one always block
  integer i3;  // loop index of one always block
  integer i4;  // loop index of one always block
  integer i5;  // loop index of one always block
  integer i6;  // loop index of one always block
  integer i10;  // loop index of one always block

  // ---- Decoded events ----------------------------------------------------------------------
  wire [FV_CH_W-1:0] sd_ch = nal_sch_sdn_data[FV_SDN_CH_LSB +: FV_SDN_CH_W];
  wire [FV_TAG_W-1:0] sd_tag = nal_sch_sdn_data[FV_SDN_TAG_LSB +: FV_SDN_TAG_W];
  wire [RW-1:0] sd_wptr = nal_sch_sdn_data[FV_SDN_WPTR_LSB +: FV_SDN_WPTR_W];
  wire sd_rlast = nal_sch_sdn_data[FV_SDN_RLAST_LSB];
  wire sd_abt = nal_sch_sdn_data[FV_SDN_ABT_LSB];
  wire sd_pub = nal_sch_sdn_valid && !sd_abt;  // a slice is published
  wire [FV_CH_W-1:0] me_ch = mem_sch_err_data[FV_MERR_CH_LSB +: FV_MERR_CH_W];
  wire me_tagv = mem_sch_err_data[FV_MERR_TAGV_LSB];
  wire [3:0] me_cli = mem_sch_err_data[FV_MERR_CLI_LSB +: FV_MERR_CLI_W];
  wire [1:0] me_resp = mem_sch_err_data[FV_MERR_RESP_LSB +: FV_MERR_RESP_W];
  wire me_wr = mem_sch_err_data[FV_MERR_WR_LSB];
  wire [AW-1:0] me_addr = mem_sch_err_data[FV_MERR_ADDR_LSB +: FV_MERR_ADDR_W];
  wire [FV_TAG_W-1:0] ms_tag = sch_src_mbc_data[FV_MBH_TAG_LSB +: FV_MBH_TAG_W];
  wire                ms_first = sch_src_mbc_valid && sch_src_mbc_ready &&
                                 sch_src_mbc_data[FV_MBH_FLG_LSB + FV_MBF_FRM_FIRST];

  // ---- Per-tag state and retirement --------------------------------------------------------
  reg [FV_TAG_N-1:0] tb_q;  // tag allocated to a run
  reg [FV_TAG_N*FV_CH_W-1:0] tch_q;  // its channel
  reg [FV_TAG_N-1:0] tdb_q;  // dbf done
  reg [FV_TAG_N-1:0] tnb_q;  // nbr done
  reg [FV_TAG_N-1:0] tnl_q;  // last slice published or discarded
  reg [FV_TAG_N-1:0] ten_q;  // run dispatch ended
  reg [FV_TAG_N-1:0] rt_pick;  // tag retiring this cycle (one-hot or zero)
  reg [FV_CH_W-1:0] rt_ch;  // its channel

  always @(*) begin
    rt_pick = {FV_TAG_N{1'b0}};
    rt_ch   = {FV_CH_W{1'b0}};
    for (i1 = FV_TAG_N - 1; i1 >= 0; i1 = i1 - 1) begin
      if (tb_q[i1] && tdb_q[i1] && tnb_q[i1] && tnl_q[i1] && ten_q[i1]) begin
        rt_pick     = {FV_TAG_N{1'b0}};
        rt_pick[i1] = 1'b1;
        rt_ch       = tch_q[i1*FV_CH_W +: FV_CH_W];
      end
    end
  end

  // Next state of tb_q, tch_q, tdb_q, tnb_q, tnl_q, ten_q
  reg [        FV_TAG_N-1:0] tb_q_nx;
  reg [FV_TAG_N*FV_CH_W-1:0] tch_q_nx;
  reg [        FV_TAG_N-1:0] tdb_q_nx;
  reg [        FV_TAG_N-1:0] tnb_q_nx;
  reg [        FV_TAG_N-1:0] tnl_q_nx;
  reg [        FV_TAG_N-1:0] ten_q_nx;
  always @(*) begin
    tb_q_nx  = tb_q;
    tch_q_nx = tch_q;
    tdb_q_nx = tdb_q;
    tnb_q_nx = tnb_q;
    tnl_q_nx = tnl_q;
    ten_q_nx = ten_q;
    for (i2 = 0; i2 < FV_TAG_N; i2 = i2 + 1) begin
      if (rt_pick[i2]) begin
        tb_q_nx[i2] = 1'b0;
      end
      if (st_run_valid && (st_run_tag == i2[FV_TAG_W-1:0])) begin
        tb_q_nx[i2]                     = 1'b1;
        tch_q_nx[i2*FV_CH_W +: FV_CH_W] = st_run_ch;
        tdb_q_nx[i2]                    = 1'b0;
        tnb_q_nx[i2]                    = 1'b0;
        tnl_q_nx[i2]                    = 1'b0;
        ten_q_nx[i2]                    = 1'b0;
      end else begin
        if (dbf_sch_done_valid && (dbf_sch_done_tag == i2[FV_TAG_W-1:0])) begin
          tdb_q_nx[i2] = 1'b1;
        end
        if (nbr_sch_done_valid && (nbr_sch_done_tag == i2[FV_TAG_W-1:0])) begin
          tnb_q_nx[i2] = 1'b1;
        end
        if (nal_sch_sdn_valid && sd_rlast && (sd_tag == i2[FV_TAG_W-1:0])) begin
          tnl_q_nx[i2] = 1'b1;
        end
        if (seq_end_valid && (seq_end_tag == i2[FV_TAG_W-1:0])) begin
          ten_q_nx[i2] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q  <= {FV_TAG_N{1'b0}};
      tch_q <= {(FV_TAG_N * FV_CH_W) {1'b0}};
      tdb_q <= {FV_TAG_N{1'b0}};
      tnb_q <= {FV_TAG_N{1'b0}};
      tnl_q <= {FV_TAG_N{1'b0}};
      ten_q <= {FV_TAG_N{1'b0}};
    end else begin
      tb_q  <= tb_q_nx;
      tch_q <= tch_q_nx;
      tdb_q <= tdb_q_nx;
      tnb_q <= tnb_q_nx;
      tnl_q <= tnl_q_nx;
      ten_q <= ten_q_nx;
    end
  end

  // ---- Per-channel frame records -----------------------------------------------------------
  reg [NUM_CH-1:0] act_q;  // frame started, not completed
  reg [NUM_CH*3-1:0] runs_q;  // runs of the frame in flight
  reg [NUM_CH-1:0] dsp_q;  // dispatch of the frame ended
  reg [NUM_CH*8-1:0] code_q;  // first cause, FV_ST_*
  reg [NUM_CH*4-1:0] fcli_q;  // bus error details of the frame
  reg [NUM_CH*2-1:0] frsp_q;
  reg [NUM_CH-1:0] fwr_q;
  reg [NUM_CH*AW-1:0] fadr_q;
  reg [NUM_CH*32-1:0] tst_q;  // T_START
  reg [NUM_CH*32-1:0] dl_q;  // deadline
  reg [NUM_CH*32-1:0] byt_q;  // bytes of the frame's published slices (BYTE_COUNT)
  reg [NUM_CH*RW-1:0] rend_q;  // CH_BS_WR_PTR after the frame's last published slice
  reg [NUM_CH*16-1:0] slc_q;  // slices published
  reg [NUM_CH*24-1:0] tile_q;  // luma reference tiles read (saturating)
  reg [NUM_CH-1:0] abtp_q;  // CH_ABORT request pending
  reg [NUM_CH-1:0] stall_q;  // RING_STALL
  reg [NUM_CH*RW-1:0] bsw_q;  // CH_BS_WR_PTR
  reg [NUM_CH-1:0] evld_q;  // CH_ERR_INFO.VALID
  reg [NUM_CH*4-1:0] ecli_q;
  reg [NUM_CH*2-1:0] ersp_q;
  reg [NUM_CH-1:0] ewr_q;
  reg [NUM_CH*AW-1:0] eadr_q;
  reg [NUM_CH*32-1:0] refb_q;  // CH_REF_BYTES
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire [FV_CH_W-1:0] tch_q_v[0:FV_TAG_N-1];
  wire [32-1:0] dl_q_v[0:NUM_CH-1];
  wire [RW-1:0] rend_q_v[0:NUM_CH-1];
  wire [32-1:0] byt_q_v[0:NUM_CH-1];
  wire [RW-1:0] sch_reg_bs_size_v[0:NUM_CH-1];
  wire [8-1:0] code_q_v[0:NUM_CH-1];
  wire [4-1:0] fcli_q_v[0:NUM_CH-1];
  wire [2-1:0] frsp_q_v[0:NUM_CH-1];
  wire [AW-1:0] fadr_q_v[0:NUM_CH-1];
  wire [16-1:0] slc_q_v[0:NUM_CH-1];
  wire [32-1:0] tst_q_v[0:NUM_CH-1];
  wire [RW-1:0] bsw_q_v[0:NUM_CH-1];
  genvar gv;
  generate
    for (gv = 0; gv < FV_TAG_N; gv = gv + 1) begin : g_view0
      assign tch_q_v[gv] = tch_q[gv*FV_CH_W +: FV_CH_W];
    end
    for (gv = 0; gv < NUM_CH; gv = gv + 1) begin : g_view1
      assign dl_q_v[gv]            = dl_q[gv*32 +: 32];
      assign rend_q_v[gv]          = rend_q[gv*RW +: RW];
      assign byt_q_v[gv]           = byt_q[gv*32 +: 32];
      assign sch_reg_bs_size_v[gv] = sch_reg_bs_size[gv*RW +: RW];
      assign code_q_v[gv]          = code_q[gv*8 +: 8];
      assign fcli_q_v[gv]          = fcli_q[gv*4 +: 4];
      assign frsp_q_v[gv]          = frsp_q[gv*2 +: 2];
      assign fadr_q_v[gv]          = fadr_q[gv*AW +: AW];
      assign slc_q_v[gv]           = slc_q[gv*16 +: 16];
      assign tst_q_v[gv]           = tst_q[gv*32 +: 32];
      assign bsw_q_v[gv]           = bsw_q[gv*RW +: RW];
    end
  endgenerate
  wire [FV_CH_W-1:0] ov_ch = tch_q_v[vlc_sch_ovf_tag];
  wire [FV_CH_W-1:0] fl_ch = tch_q_v[rfc_sch_fill_tag];
  wire [FV_CH_W-1:0] ms_ch = tch_q_v[ms_tag];
  wire [FV_CH_W-1:0] se_ch = tch_q_v[seq_end_tag];

  // Slice lengths for BYTE_COUNT (doc/formats.rst, status area: the bytes of the published
  // slices, not RING_END minus the start, since a frame may hold more bytes than the ring). L1:
  // WPTR minus the previous CH_BS_WR_PTR and the borrow; L2: plus CH_BS_SIZE on a borrow (a
  // slice has 1 to CH_BS_SIZE - 1 bytes; the size is a multiple of 256, not a power of two);
  // L3: the addition into the channel's byte count. One add per step.
  reg                l1_v_q;  // a published slice of a started frame in L1
  reg  [FV_CH_W-1:0] l1_ch_q;
  reg  [     RW-1:0] l1_diff_q;  // WPTR - previous CH_BS_WR_PTR, modulo 2^RW
  reg                l1_brw_q;  // the subtraction borrowed
  reg                l2_v_q;  // its length in L2
  reg  [FV_CH_W-1:0] l2_ch_q;
  reg  [     RW-1:0] l2_len_q;  // slice length, bytes
  wire [       RW:0] l1_sub = {1'b0, sd_wptr} - {1'b0, bsw_q_v[sd_ch]};
  wire [       31:0] l3_sum = byt_q_v[l2_ch_q] + {{(32 - RW) {1'b0}}, l2_len_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_v_q  <= 1'b0;
      l1_ch_q <= {FV_CH_W{1'b0}};
      l2_v_q  <= 1'b0;
      l2_ch_q <= {FV_CH_W{1'b0}};
    end else begin
      l1_v_q  <= sd_pub && act_q[sd_ch];
      l1_ch_q <= sd_ch;
      l2_v_q  <= l1_v_q;
      l2_ch_q <= l1_ch_q;
    end
  end

  always @(posedge clk) begin
    if (sd_pub) begin
      l1_diff_q <= l1_sub[RW-1:0];
      l1_brw_q  <= l1_sub[RW];
    end
    if (l1_v_q) begin
      l2_len_q <= l1_brw_q ? (l1_diff_q + sch_reg_bs_size_v[l1_ch_q]) : l1_diff_q;
    end
  end

  // Completion pipeline: C1 picks a channel and forms differences, C2 holds the record.
  reg                c1_v_q;
  reg  [FV_CH_W-1:0] c1_ch_q;
  reg  [     32-1:0] c1_bytes_q;  // BYTE_COUNT
  reg                c1_late_q;  // real-time frame ended after its deadline
  reg                c2_v_q;
  reg  [   ST_W-1:0] c2_rec_q;
  reg  [FV_CH_W-1:0] c2_ch_q;
  reg                cp_pick;  // a channel completes this cycle
  reg  [FV_CH_W-1:0] cp_ch;
  reg  [ NUM_CH-1:0] ad_pick;  // ABORT_DONE this cycle (one channel)
  reg  [FV_CH_W-1:0] ad_ch;
  wire [       31:0] cp_lat = sch_tick - dl_q_v[cp_ch];
  wire               c2_free = !c2_v_q || dma_st_ready;

  always @(*) begin
    cp_pick = 1'b0;
    cp_ch   = {FV_CH_W{1'b0}};
    ad_pick = {NUM_CH{1'b0}};
    ad_ch   = {FV_CH_W{1'b0}};
    for (i3 = NUM_CH - 1; i3 >= 0; i3 = i3 - 1) begin
      if (act_q[i3] && dsp_q[i3] && (runs_q[i3*3 +: 3] == 3'd0) &&
          !(sd_pub && (sd_ch == i3[FV_CH_W-1:0])) &&
          !(l1_v_q && (l1_ch_q == i3[FV_CH_W-1:0])) &&
          !(l2_v_q && (l2_ch_q == i3[FV_CH_W-1:0]))) begin
        cp_pick = !c1_v_q;
        cp_ch   = i3[FV_CH_W-1:0];
      end
      if (abtp_q[i3] && !act_q[i3] && !dma_st_pend[i3] &&
          !(st_busy && (st_cur_ch == i3[FV_CH_W-1:0])) &&
          !(c1_v_q && (c1_ch_q == i3[FV_CH_W-1:0])) &&
          !(c2_v_q && (c2_ch_q == i3[FV_CH_W-1:0]))) begin
        ad_pick     = {NUM_CH{1'b0}};
        ad_pick[i3] = 1'b1;
        ad_ch       = i3[FV_CH_W-1:0];
      end
    end
  end

  // First cause of a frame: index of the channel and code per source
  wire                 ab_me = mem_sch_err_valid && me_tagv;  // bus error of a frame

  // Next state of act_q, runs_q, dsp_q, code_q, abtp_q, stall_q, bsw_q, evld_q, refb_q, tile_q
  reg  [   NUM_CH-1:0] act_q_nx;
  reg  [ NUM_CH*3-1:0] runs_q_nx;
  reg  [   NUM_CH-1:0] dsp_q_nx;
  reg  [ NUM_CH*8-1:0] code_q_nx;
  reg  [   NUM_CH-1:0] abtp_q_nx;
  reg  [   NUM_CH-1:0] stall_q_nx;
  reg  [NUM_CH*RW-1:0] bsw_q_nx;
  reg  [   NUM_CH-1:0] evld_q_nx;
  reg  [NUM_CH*32-1:0] refb_q_nx;
  reg  [NUM_CH*24-1:0] tile_q_nx;
  always @(*) begin
    act_q_nx   = act_q;
    runs_q_nx  = runs_q;
    dsp_q_nx   = dsp_q;
    code_q_nx  = code_q;
    abtp_q_nx  = abtp_q;
    stall_q_nx = stall_q;
    bsw_q_nx   = bsw_q;
    evld_q_nx  = evld_q;
    refb_q_nx  = refb_q;
    tile_q_nx  = tile_q;
    for (i4 = 0; i4 < NUM_CH; i4 = i4 + 1) begin
      // frame start and completion
      if (st_frm_valid && (st_cur_ch == i4[FV_CH_W-1:0])) begin
        act_q_nx[i4]           = 1'b1;
        dsp_q_nx[i4]           = 1'b0;
        code_q_nx[i4*8 +: 8]   = FV_ST_OK;
        tile_q_nx[i4*24 +: 24] = 24'd0;
      end else if (cp_pick && (cp_ch == i4[FV_CH_W-1:0])) begin
        act_q_nx[i4]           = 1'b0;
        refb_q_nx[i4*32 +: 32] = {tile_q[i4*24 +: 24], 8'd0};
      end
      runs_q_nx[i4*3 +: 3] = runs_q[i4*3 +: 3] +
                          ((st_run_valid && (st_run_ch == i4[FV_CH_W-1:0])) ? 3'd1 : 3'd0) -
                          (((rt_pick != {FV_TAG_N{1'b0}}) && (rt_ch == i4[FV_CH_W-1:0])) ?
                           3'd1 : 3'd0);
      if ((seq_end_valid && seq_end_frm && (se_ch == i4[FV_CH_W-1:0])) || ret_drop[i4]) begin
        dsp_q_nx[i4] = 1'b1;
      end
      // first cause (a cause only counts for an active frame without one)
      if (act_q[i4] && (code_q[i4*8 +: 8] == FV_ST_OK)) begin
        if (ab_me && (me_ch == i4[FV_CH_W-1:0])) begin
          code_q_nx[i4*8 +: 8] = FV_ST_BUS_ERR;
        end else if (vlc_sch_ovf_valid && (ov_ch == i4[FV_CH_W-1:0])) begin
          code_q_nx[i4*8 +: 8] = FV_ST_STG_OVF;
        end else if (sch_reg_abort[i4] || sch_reg_soft_rst) begin
          code_q_nx[i4*8 +: 8] = FV_ST_ABORTED;
        end
      end
      // software abort requests and their completion
      if (sch_reg_abort[i4]) begin
        abtp_q_nx[i4] = 1'b1;
      end else if (ad_pick[i4]) begin
        abtp_q_nx[i4] = 1'b0;
      end
      // bitstream write pointer and ring stall
      if (sd_pub && (sd_ch == i4[FV_CH_W-1:0])) begin
        bsw_q_nx[i4*RW +: RW] = sd_wptr;
        stall_q_nx[i4]        = 1'b0;
      end else if (sch_reg_bs_size_wr[i4]) begin
        bsw_q_nx[i4*RW +: RW] = {RW{1'b0}};
      end
      if (nal_sch_stall_valid && (nal_sch_stall_ch == i4[FV_CH_W-1:0])) begin
        stall_q_nx[i4] = 1'b1;
      end
      // error capture
      if (mem_sch_err_valid && (me_ch == i4[FV_CH_W-1:0]) && !evld_q[i4]) begin
        evld_q_nx[i4] = 1'b1;
      end else if (sch_reg_err_clr[i4]) begin
        evld_q_nx[i4] = 1'b0;
      end
      // reference tiles
      if (rfc_sch_fill_valid && (fl_ch == i4[FV_CH_W-1:0]) &&
          (tile_q[i4*24 +: 24] != {24{1'b1}}) &&
          !(st_frm_valid && (st_cur_ch == i4[FV_CH_W-1:0]))) begin
        tile_q_nx[i4*24 +: 24] = tile_q[i4*24 +: 24] + 24'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q   <= {NUM_CH{1'b0}};
      runs_q  <= {(NUM_CH * 3) {1'b0}};
      dsp_q   <= {NUM_CH{1'b0}};
      code_q  <= {(NUM_CH * 8) {1'b0}};
      abtp_q  <= {NUM_CH{1'b0}};
      stall_q <= {NUM_CH{1'b0}};
      bsw_q   <= {(NUM_CH * RW) {1'b0}};
      evld_q  <= {NUM_CH{1'b0}};
      refb_q  <= {(NUM_CH * 32) {1'b0}};
      tile_q  <= {(NUM_CH * 24) {1'b0}};
    end else begin
      act_q   <= act_q_nx;
      runs_q  <= runs_q_nx;
      dsp_q   <= dsp_q_nx;
      code_q  <= code_q_nx;
      abtp_q  <= abtp_q_nx;
      stall_q <= stall_q_nx;
      bsw_q   <= bsw_q_nx;
      evld_q  <= evld_q_nx;
      refb_q  <= refb_q_nx;
      tile_q  <= tile_q_nx;
    end
  end

  // Datapath fields of the records (enabled registers)
  always @(posedge clk) begin
    for (i5 = 0; i5 < NUM_CH; i5 = i5 + 1) begin
      if (st_frm_valid && (st_cur_ch == i5[FV_CH_W-1:0])) begin
        dl_q[i5*32 +: 32]   <= st_frm_dl;
        tst_q[i5*32 +: 32]  <= sch_tick;
        byt_q[i5*32 +: 32]  <= 32'd0;
        rend_q[i5*RW +: RW] <= bsw_q[i5*RW +: RW];
        slc_q[i5*16 +: 16]  <= 16'd0;
        fcli_q[i5*4 +: 4]   <= 4'd0;
        frsp_q[i5*2 +: 2]   <= 2'd0;
        fwr_q[i5]           <= 1'b0;
        fadr_q[i5*AW +: AW] <= {AW{1'b0}};
      end else begin
        if (ms_first && (ms_ch == i5[FV_CH_W-1:0])) begin
          tst_q[i5*32 +: 32] <= sch_tick;
        end
        if (sd_pub && (sd_ch == i5[FV_CH_W-1:0]) && act_q[i5]) begin
          rend_q[i5*RW +: RW] <= sd_wptr;
          slc_q[i5*16 +: 16]  <= slc_q[i5*16 +: 16] + 16'd1;
        end
        if (l2_v_q && (l2_ch_q == i5[FV_CH_W-1:0])) begin
          byt_q[i5*32 +: 32] <= l3_sum;
        end
        if (ab_me && (me_ch == i5[FV_CH_W-1:0]) && act_q[i5] &&
            (code_q[i5*8 +: 8] == FV_ST_OK)) begin
          fcli_q[i5*4 +: 4]   <= me_cli;
          frsp_q[i5*2 +: 2]   <= me_resp;
          fwr_q[i5]           <= me_wr;
          fadr_q[i5*AW +: AW] <= me_addr;
        end
      end
    end
  end

  // Error capture (CH_ERR_ADDR_*, CH_ERR_INFO): software-visible registers with reset value 0
  // (doc/registers.rst, error capture), so they are reset; a capture needs VALID = 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecli_q <= {(NUM_CH * 4) {1'b0}};
      ersp_q <= {(NUM_CH * 2) {1'b0}};
      ewr_q  <= {NUM_CH{1'b0}};
      eadr_q <= {(NUM_CH * AW) {1'b0}};
    end else begin
      for (i6 = 0; i6 < NUM_CH; i6 = i6 + 1) begin
        if (mem_sch_err_valid && (me_ch == i6[FV_CH_W-1:0]) && !evld_q[i6]) begin
          ecli_q[i6*4 +: 4]   <= me_cli;
          ersp_q[i6*2 +: 2]   <= me_resp;
          ewr_q[i6]           <= me_wr;
          eadr_q[i6*AW +: AW] <= me_addr;
        end
      end
    end
  end

  // ---- Completion records ------------------------------------------------------------------
  reg  [ST_W-1:0] c2_rec;
  wire            c2_take = c2_v_q && dma_st_ready;

  always @(*) begin
    c2_rec                       = {ST_W{1'b0}};
    c2_rec[ST_CH_LSB +: FV_CH_W] = c1_ch_q;
    c2_rec[ST_CODE_LSB +: 8]     = code_q_v[c1_ch_q];
    c2_rec[ST_CLI_LSB +: 4]      = fcli_q_v[c1_ch_q];
    c2_rec[ST_RESP_LSB +: 2]     = frsp_q_v[c1_ch_q];
    c2_rec[ST_WR_LSB]            = fwr_q[c1_ch_q];
    c2_rec[ST_EADDR_LSB +: AW]   = fadr_q_v[c1_ch_q];
    c2_rec[ST_BYTES_LSB +: 32]   = c1_bytes_q;
    c2_rec[ST_SLICES_LSB +: 16]  = slc_q_v[c1_ch_q];
    c2_rec[ST_TSTART_LSB +: 32]  = tst_q_v[c1_ch_q];
    c2_rec[ST_TEND_LSB +: 32]    = sch_tick;
    c2_rec[ST_REND_LSB +: RW]    = rend_q_v[c1_ch_q];
    c2_rec[ST_LATE_LSB]          = c1_late_q;
  end

  // Immediate completion record (nothing coded: T_START = T_END, no bytes, no slices)
  reg [ST_W-1:0] im_rec;
  always @(*) begin
    im_rec                       = {ST_W{1'b0}};
    im_rec[ST_CH_LSB +: FV_CH_W] = st_imm_ch;
    im_rec[ST_CODE_LSB +: 8]     = st_imm_code;
    im_rec[ST_CLI_LSB +: 4]      = (st_imm_code == FV_ST_BUS_ERR) ? FV_CLI_DESC : 4'd0;
    im_rec[ST_RESP_LSB +: 2]     = (st_imm_code == FV_ST_BUS_ERR) ? st_imm_resp : 2'd0;
    im_rec[ST_EADDR_LSB +: AW]   = st_imm_addr;
    im_rec[ST_TSTART_LSB +: 32]  = sch_tick;
    im_rec[ST_TEND_LSB +: 32]    = sch_tick;
    im_rec[ST_REND_LSB +: RW]    = bsw_q_v[st_imm_ch];
    im_rec[ST_LATE_LSB]          = st_imm_late;
  end

  reg [NUM_CH-1:0] nidr_q;  // set NEED_IDR (pulse)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_v_q  <= 1'b0;
      c1_ch_q <= {FV_CH_W{1'b0}};
      c2_v_q  <= 1'b0;
      c2_ch_q <= {FV_CH_W{1'b0}};
      nidr_q  <= {NUM_CH{1'b0}};
    end else begin
      nidr_q <= {NUM_CH{1'b0}};
      if (cp_pick) begin
        c1_v_q  <= 1'b1;
        c1_ch_q <= cp_ch;
      end else if (c1_v_q && c2_free) begin
        c1_v_q <= 1'b0;
      end
      if (c1_v_q && c2_free) begin
        c2_v_q  <= 1'b1;
        c2_ch_q <= c1_ch_q;
        if (code_q_v[c1_ch_q] != FV_ST_OK) begin
          nidr_q[c1_ch_q] <= 1'b1;
        end
      end else if (c2_take) begin
        c2_v_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cp_pick) begin
      c1_bytes_q <= byt_q_v[cp_ch];
      c1_late_q  <= sch_reg_class[cp_ch] && !cp_lat[31] && (cp_lat != 32'd0);
    end
    if (c1_v_q && c2_free) begin
      c2_rec_q <= c2_rec;
    end
  end

  assign dma_st_valid = c2_v_q || st_imm_valid;
  assign dma_st_data  = c2_v_q ? c2_rec_q : im_rec;
  assign st_imm_ready = !c2_v_q && dma_st_ready;

  // ---- Aborts ------------------------------------------------------------------------------
  reg [FV_TAG_N-1:0] abs_lvl;
  reg [  NUM_CH-1:0] drop;
  always @(*) begin
    for (i10 = 0; i10 < FV_TAG_N; i10 = i10 + 1) begin
      abs_lvl[i10] = tb_q[i10] && act_q[tch_q_v[i10]] && (code_q_v[tch_q_v[i10]] != FV_ST_OK);
    end
    for (i10 = 0; i10 < NUM_CH; i10 = i10 + 1) begin
      drop[i10] = seq_pre[i10] && act_q[i10] && (code_q[i10*8 +: 8] != FV_ST_OK);
    end
  end

  // ---- Causes ------------------------------------------------------------------------------
  reg               evb_q;
  reg [FV_CH_W-1:0] evb_ch_q;
  reg               evc_q;
  reg [FV_CH_W-1:0] evc_ch_q;
  reg               evd_q;
  reg [FV_CH_W-1:0] evd_ch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_q    <= 1'b0;
      evb_ch_q <= {FV_CH_W{1'b0}};
      evc_q    <= 1'b0;
      evc_ch_q <= {FV_CH_W{1'b0}};
      evd_q    <= 1'b0;
      evd_ch_q <= {FV_CH_W{1'b0}};
    end else begin
      evb_q    <= (ad_pick != {NUM_CH{1'b0}});
      evb_ch_q <= ad_ch;
      evc_q    <= sd_pub;
      evc_ch_q <= sd_ch;
      evd_q    <= nal_sch_stall_valid;
      evd_ch_q <= nal_sch_stall_ch;
    end
  end

  // A channel whose completion record is in C1 or C2 still counts as active, so that its
  // descriptor cannot be chosen again before fv_sch_dma has taken the record.
  wire [NUM_CH-1:0] ch_code_err;
  wire [NUM_CH-1:0] ch_cpl;  // completion record of the channel in C1 or C2
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_abt
      assign ch_code_err[gc] = (code_q[gc*8 +: 8] != FV_ST_OK);
      assign ch_cpl[gc]      = (c1_v_q && (c1_ch_q == gc[FV_CH_W-1:0])) ||
                               (c2_v_q && (c2_ch_q == gc[FV_CH_W-1:0]));
    end
  endgenerate

  // ---- Outputs -----------------------------------------------------------------------------
  assign nal_sch_sdn_ready = 1'b1;
  assign mem_sch_err_ready = 1'b1;
  assign ret_set_nidr = nidr_q;
  assign ret_drop = drop;
  assign ft_clr = rt_pick;
  assign ft_abort_set = abs_lvl;
  assign ev_b_valid = evb_q;
  assign ev_b_ch = evb_ch_q;
  assign ev_b_cause = 6'b001000;
  assign ev_c_valid = evc_q;
  assign ev_c_ch = evc_ch_q;
  assign ev_c_cause = 6'b000001;
  assign ev_d_valid = evd_q;
  assign ev_d_ch = evd_ch_q;
  assign ev_d_cause = 6'b010000;
  assign ret_act = act_q | ch_cpl;
  assign ret_abt = act_q & ch_code_err;
  assign ret_idle = (tb_q == {FV_TAG_N{1'b0}}) && (act_q == {NUM_CH{1'b0}}) && !c1_v_q && !c2_v_q;
  // BUSY holds through the status write until the edge that advances CH_DESC_TAIL
  // (dma_st_pend falls with it), so a read never sees BUSY = 0 with the old TAIL.
  assign sch_stat_busy = act_q | ch_cpl | dma_st_pend;
  assign sch_stat_ring_stall = stall_q;
  assign sch_stat_bs_wr_ptr = bsw_q;
  assign sch_stat_err_addr = eadr_q;
  assign sch_stat_err_cli = ecli_q;
  assign sch_stat_err_resp = ersp_q;
  assign sch_stat_err_wr = ewr_q;
  assign sch_stat_err_vld = evld_q;
  assign sch_stat_ref_bytes = refb_q;

  wire ret_unused = ^{mem_sch_err_data[FV_MERR_TAG_LSB +: FV_MERR_TAG_W], sch_src_mbc_data};

endmodule
