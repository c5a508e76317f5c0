// fv_nal_stab: slice-table writer and slice-done report of the NAL packer.
// Function: after the ring writer's slice report, writes the slice's 16-byte slice-table
//   record (doc/formats.rst, slice table: RING_OFS, LEN, MB, INFO) at STAB + 16 k when the
//   slice was not dropped and k < STAB_N, waits for its write response, then offers the
//   slice-done record (FV_SDN: CH, TAG, WPTR, RLAST, ABT) to sch and pulses sd_done when sch
//   has taken it. A record response other than OKAY (the frame aborted after the ring report:
//   FV_MRSP_DROP, or an error) drops the slice: ABT = 1, WPTR = its first offset, and a
//   st_undo pulse returns the ring writer's offset. A direct request (a run end whose rows
//   were all discarded) is reported with ABT = 1 and RLAST = 1 without a record.
// Latency: record request 1 cycle after the ring report; slice-done record 1 cycle after the
//   record's write response (or after the ring report without a record).
// Handshakes: valid/ready on rs_* (ring report), dr_* (direct request), the BSW request and
//   beats (the beats follow the request; st_own marks the cycles in which this unit owns
//   client BSW) and nal_sch_sdn_*; st_b_valid is an event; outputs from registers.
module fv_nal_stab #(
  parameter integer DATA_W = 128,  // memory-port data width, 64 or 128
  parameter integer ADDR_W = 40,   // byte address width
  parameter integer CH_W   = 3,    // channel index width
  parameter integer FTAG_W = 2,    // frame tag width
  parameter integer PTR_W  = 28,   // ring offset width
  parameter integer SDN_W  = 35    // FV_SDN record width: CH, TAG, WPTR, RLAST, ABT
) (
  // Clock and reset
  input  wire              clk,                // core clock
  input  wire              rst_n,              // reset, active low, asynchronous
  // Slice in progress (stable until sd_done)
  input  wire [  CH_W-1:0] sl_ch,              // channel
  input  wire [FTAG_W-1:0] sl_tag,             // frame tag
  input  wire [ PTR_W-1:0] sl_ofs,             // ring offset of the first byte
  input  wire [      31:0] sl_len,             // bytes of the slice's NAL units
  input  wire [      15:0] sl_k,               // slice index in the frame
  input  wire [ADDR_W-1:0] sl_stab,            // slice table base, byte address
  input  wire [      15:0] sl_stabn,           // slice table entries
  input  wire [      15:0] sl_didx,            // ring index of the frame's descriptor
  input  wire [       5:0] sl_qp,              // slice QP
  input  wire              sl_sps,             // SPS and PPS precede the slice
  input  wire              sl_last,            // last slice of the frame
  input  wire              sl_rlast,           // last slice of the run
  input  wire [      15:0] sl_fmb,             // first_mb_in_slice
  input  wire [      15:0] sl_mbs,             // MBs in the slice
  // Ring writer's slice report
  input  wire              rs_valid,           // report offered
  output wire              rs_ready,           // report taken
  input  wire [ PTR_W-1:0] rs_wptr,            // offset after the slice
  input  wire              rs_drop,            // the slice was discarded
  // Direct request: discarded run end
  input  wire              dr_valid,           // request offered
  output wire              dr_ready,           // request taken
  input  wire [  CH_W-1:0] dr_ch,              // channel
  input  wire [FTAG_W-1:0] dr_tag,             // frame tag
  input  wire [ PTR_W-1:0] dr_wptr,            // ring offset W
  // Client BSW while st_own
  output wire              st_own,             // this unit drives BSW
  output wire              st_aw_valid,        // record write request
  input  wire              st_aw_ready,        // request taken
  output reg  [ADDR_W-1:0] st_aw_addr,         // record address
  output wire              st_w_valid,         // beat offered
  input  wire              st_w_ready,         // beat taken
  output wire [DATA_W-1:0] st_w_data,          // beat
  output wire              st_w_last,          // last beat
  input  wire              st_b_valid,         // event: the record's write response
  input  wire              st_b_ok,            // the response is FV_MRSP_OKAY
  output reg               st_undo,            // pulse: the record failed, return W
  // Slice done (to sch)
  output reg               nal_sch_sdn_valid,  // record offered
  input  wire              nal_sch_sdn_ready,  // record taken
  output reg  [ SDN_W-1:0] nal_sch_sdn_data,   // FV_SDN: {ABT, RLAST, WPTR, TAG, CH}
  // Done
  output reg               sd_done_valid,      // event: the ring report's slice is reported
  output reg  [ PTR_W-1:0] sd_done_wptr,       // its offset after the slice
  output reg               sd_done_drop        // it was discarded
);

  localparam integer NB = 128 / DATA_W;  // beats of a record (1 or 2)
  localparam [0:0] NB_LAST = NB[0:0] - 1'b1;  // index of the record's last beat
  localparam integer ABT_B = SDN_W - 1;  // FV_SDN bit ABT
  localparam integer WP_LSB = CH_W + FTAG_W;  // FV_SDN field WPTR

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_stab: DATA_W must be 64 or 128");
    end
    if (SDN_W != CH_W + FTAG_W + PTR_W + 2) begin : g_bad_sdn_w
      $error("fv_nal_stab: SDN_W must be CH_W + FTAG_W + PTR_W + 2");
    end
  endgenerate

  localparam [2:0] T_IDLE = 3'd0;  // waiting for a report
  localparam [2:0] T_AW = 3'd1;  // record write request
  localparam [2:0] T_W = 3'd2;  // record beats
  localparam [2:0] T_B = 3'd3;  // record write response
  localparam [2:0] T_SDN = 3'd4;  // slice-done record offered

  reg  [  2:0] st;
  reg  [127:0] rec;  // the slice-table record
  reg          beat;  // beat of the record being sent
  reg          from_ring;  // the report is the ring writer's
  wire         rec_on = !rs_drop && (sl_k < sl_stabn);
  wire         rec_bad = (st == T_B) && st_b_valid && !st_b_ok;  // record not written

  assign rs_ready    = (st == T_IDLE);
  assign dr_ready    = (st == T_IDLE) && !rs_valid;
  assign st_own      = (st == T_AW) || (st == T_W) || (st == T_B);
  assign st_aw_valid = (st == T_AW);
  assign st_w_valid  = (st == T_W);
  assign st_w_last   = (beat == NB_LAST);
  generate
    if (NB > 1) begin : g_two
      assign st_w_data = beat ? rec[127:64] : rec[63:0];
    end else begin : g_one
      assign st_w_data = rec[DATA_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st                <= T_IDLE;
      nal_sch_sdn_valid <= 1'b0;
      sd_done_valid     <= 1'b0;
      st_undo           <= 1'b0;
    end else begin
      sd_done_valid <= 1'b0;
      st_undo       <= rec_bad;
      case (st)
        T_IDLE: begin
          if (rs_valid) begin
            st                <= rec_on ? T_AW : T_SDN;
            nal_sch_sdn_valid <= !rec_on;
          end else if (dr_valid) begin
            st                <= T_SDN;
            nal_sch_sdn_valid <= 1'b1;
          end
        end
        T_AW:    if (st_aw_ready) st <= T_W;
        T_W:     if (st_w_ready && st_w_last) st <= T_B;
        T_B: begin
          if (st_b_valid) begin
            st                <= T_SDN;
            nal_sch_sdn_valid <= 1'b1;
          end
        end
        T_SDN: begin
          if (nal_sch_sdn_ready) begin
            st                <= T_IDLE;
            nal_sch_sdn_valid <= 1'b0;
            sd_done_valid     <= from_ring;
          end
        end
        default: st <= T_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((st == T_IDLE) && rs_valid) begin
      from_ring        <= 1'b1;
      nal_sch_sdn_data <= {rs_drop, sl_rlast, rs_wptr, sl_tag, sl_ch};
      sd_done_wptr     <= rs_wptr;
      sd_done_drop     <= rs_drop;
      st_aw_addr       <= sl_stab + {{(ADDR_W - 20) {1'b0}}, sl_k, 4'd0};
      rec[31:0]        <= {{(32 - PTR_W) {1'b0}}, sl_ofs};
      rec[63:32]       <= sl_len;
      rec[95:64]       <= {sl_mbs, sl_fmb};
      rec[127:96]      <= {sl_didx, 6'd0, sl_last, sl_sps, 2'd0, sl_qp};
    end else if ((st == T_IDLE) && dr_valid) begin
      from_ring        <= 1'b0;
      nal_sch_sdn_data <= {1'b1, 1'b1, dr_wptr, dr_tag, dr_ch};
    end else if (rec_bad) begin
      // the slice is dropped after the ring report: its first offset, ABT = 1
      nal_sch_sdn_data[ABT_B]         <= 1'b1;
      nal_sch_sdn_data[WP_LSB+:PTR_W] <= sl_ofs;
      sd_done_wptr                    <= sl_ofs;
      sd_done_drop                    <= 1'b1;
    end
    if (st == T_AW) beat <= 1'b0;
    else if ((st == T_W) && st_w_ready) beat <= beat + 1'b1;
  end

endmodule
