// fv_nal_join: row joiner of the NAL packer (doc/formats.rst, row staging slots: joining rows).
// Function: per row job, reads the slot's I_PCM point table and body through client STGR and
//   emits the row's part of slice_data() as left-aligned fields of up to DATA_W bits:
//   ue(lead) when asked, the body bits in chunks of up to a beat (never across a beat of the
//   slot nor a segment end), at QPD_POS se(dqp), at each PCM_POS an align field; a slice-end
//   job emits ue(lead) when asked and rbsp_slice_trailing_bits (stop bit with align and last).
// Events: jn_free when every beat of the row has been received (the slot may be reused),
//   jn_err when a beat returned an error response.
// Latency: a job starts 3 cycles after it is taken; each segment end costs 4 cycles; body
//   chunks go out at one per cycle, a beat per cycle on a stretch without segment ends. Reads: table then body, bursts of at most 32 beats, never
//   across 4 KB; all bursts are requested at once (mem holds them until its return buffer has
//   room), beats are taken when the chunk logic needs them.
// Handshakes: valid/ready on jb_* (taken when idle), STGR ar and r, jp_*; outputs from
//   registers; mem_r_ready depends only on registers.
module fv_nal_join #(
  parameter integer DATA_W  = 128,  // memory-port data width, 64 or 128
  parameter integer ADDR_W  = 40,   // byte address width
  parameter integer CH_W    = 3,    // channel index width
  parameter integer FTAG_W  = 2,    // frame tag width
  parameter integer BITS_W  = 23,   // body bit offsets and counts
  parameter integer PCMN_W  = 9,    // I_PCM point count
  parameter integer PCM_CAP = 256   // I_PCM point table entries (4 ceil(max W_mb / 4))
) (
  // Clock and reset
  input  wire              clk,            // core clock
  input  wire              rst_n,          // reset, active low, asynchronous
  // Row or slice-end job
  input  wire              jb_valid,       // job offered
  output wire              jb_ready,       // job taken (joiner idle)
  input  wire              jb_end,         // 1: slice end (no reads), 0: row
  input  wire [ADDR_W-1:0] jb_addr,        // slot base address (256-byte aligned)
  input  wire [      11:0] jb_body,        // body offset in the slot, bytes
  input  wire [BITS_W-1:0] jb_nbits,       // body bits
  input  wire              jb_carr,        // insert se(dqp) at jb_qpdp
  input  wire [BITS_W-1:0] jb_qpdp,        // body bit offset of mb_qp_delta
  input  wire [PCMN_W-1:0] jb_pcmn,        // entries of the I_PCM point table
  input  wire              jb_lead_on,     // emit ue(jb_lead_v) first
  input  wire [      14:0] jb_lead_v,      // mb_skip_run value
  input  wire [       5:0] jb_dqp,         // mb_qp_delta, two's complement (-26..25)
  input  wire [  CH_W-1:0] jb_ch,          // channel (read requests)
  input  wire [FTAG_W-1:0] jb_tag,         // frame tag (read requests)
  // Events
  output reg               jn_free_valid,  // event: all beats of the row received
  output reg               jn_err_valid,   // event: a beat returned an error response
  // Memory-port client STGR
  output reg               ar_valid,       // read request offered
  input  wire              ar_ready,       // request taken
  output reg  [ADDR_W-1:0] ar_addr,        // beat-aligned address
  output reg  [       4:0] ar_len,         // beats - 1
  output reg  [  CH_W-1:0] ar_ch,          // channel
  output reg  [FTAG_W-1:0] ar_tag,         // frame tag
  input  wire              r_valid,        // read beat offered
  output wire              r_ready,        // beat taken
  input  wire [DATA_W-1:0] r_data,         // beat, little-endian
  input  wire [       1:0] r_resp,         // response code (FV_MRSP_*, OKAY = 0)
  // Pairs
  output reg               jp_valid,       // pair offered
  input  wire              jp_ready,       // pair taken
  output reg  [DATA_W-1:0] jp_code,        // field, left aligned (bit DATA_W-1 first)
  output reg  [       7:0] jp_len,         // length 0..DATA_W
  output reg               jp_align,       // pad to the byte boundary after the code
  output reg               jp_last         // last pair of the NAL unit
);

  localparam integer BEAT_B = DATA_W / 8;  // bytes per beat
  localparam integer BSH = $clog2(BEAT_B);
  localparam integer EPB = BEAT_B / 4;  // I_PCM point table entries per beat
  localparam integer EPB_W = (EPB > 1) ? $clog2(EPB) : 1;
  localparam integer TBL_D = (PCM_CAP + EPB - 1) / EPB;  // table beats
  localparam integer TBL_AW = (TBL_D > 2) ? $clog2(TBL_D) : 1;
  localparam integer BEATS_W = BITS_W - 3 - BSH + 2;  // beat counts of a row
  localparam integer K4_W = 13 - BSH;  // beats up to a 4 KB boundary, 1..4096 / BEAT_B
  localparam integer BODY_RND = 8 * BEAT_B - 1;  // rounds body bits up to beats
  localparam integer TBL_RND = BEAT_B - 1;  // rounds table bytes up to beats

  generate
    if ((DATA_W != 128) && (DATA_W != 64)) begin : g_bad_data_w
      $error("fv_nal_join: DATA_W must be 64 or 128");
    end
    if ((BITS_W < 12) || (BITS_W > 28) || (PCMN_W < 4) || (PCM_CAP < 4) ||
        (TBL_AW + EPB_W > PCMN_W)) begin : g_bad_w
      $error("fv_nal_join: BITS_W, PCMN_W or PCM_CAP out of range");
    end
  endgenerate

  // Job states
  localparam [3:0] J_IDLE = 4'd0;  // waiting for a job
  localparam [3:0] J_PREP = 4'd1;  // ue/se values plus one
  localparam [3:0] J_PREP2 = 4'd2;  // ue/se lengths, read plan
  localparam [3:0] J_LEAD = 4'd3;  // ue(lead)
  localparam [3:0] J_EVQ = 4'd4;  // next segment end: table read
  localparam [3:0] J_EV1 = 4'd5;  // candidates
  localparam [3:0] J_EV2 = 4'd6;  // minimum
  localparam [3:0] J_EV3 = 4'd7;  // bits to the segment end
  localparam [3:0] J_BODY = 4'd8;  // body chunks, segment-end actions
  localparam [3:0] J_TRAIL = 4'd9;  // rbsp_slice_trailing_bits
  // Segment-end kinds
  localparam [1:0] EV_END = 2'd0;
  localparam [1:0] EV_QPD = 2'd1;
  localparam [1:0] EV_PCM = 2'd2;

  // Read request states
  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_CALC = 2'd1;  // burst length
  localparam [1:0] A_REQ = 2'd2;  // request offered
  localparam [1:0] A_NEXT = 2'd3;  // address and count update

  reg  [        3:0] st;
  reg  [        1:0] ast;
  // Job fields
  reg                j_end;
  reg  [ ADDR_W-1:0] j_addr;
  reg  [       11:0] j_body;
  reg  [ BITS_W-1:0] j_nbits;
  reg                j_carr;
  reg  [ BITS_W-1:0] j_qpdp;
  reg  [ PCMN_W-1:0] j_pcmn;
  reg                j_lead_on;
  reg  [       14:0] j_lead_v;
  reg  [        5:0] j_dqp;
  reg  [ FTAG_W-1:0] j_tag;
  reg  [   CH_W-1:0] j_ch;
  // Codes
  reg  [       15:0] lead_v1;  // lead + 1
  reg  [       15:0] qpd_v1;  // se codeNum + 1
  reg  [ DATA_W-1:0] lead_code;  // left aligned
  reg  [        5:0] lead_len;
  reg  [ DATA_W-1:0] qpd_code;  // left aligned
  reg  [        5:0] qpd_len;
  // Segment walk
  reg  [ BITS_W-1:0] pos;  // next body bit
  reg  [ BITS_W-1:0] rem;  // bits to the segment end
  reg  [ BITS_W-1:0] ev_a;  // candidate: next I_PCM point or the end
  reg  [ BITS_W-1:0] ev_b;  // candidate: mb_qp_delta point or the end
  reg                ev_a_pcm;
  reg                ev_b_qpd;
  reg  [ BITS_W-1:0] ev_pos;
  reg  [        1:0] ev_kind;
  reg  [ PCMN_W-1:0] pcmi;  // next I_PCM point
  reg                qpd_done;
  // Beats
  reg  [BEATS_W-1:0] tbl_beats;
  reg  [BEATS_W-1:0] tot_beats;
  reg  [BEATS_W-1:0] rcv_n;  // beats received
  reg                rcv_on;  // the job's beats are being received
  reg  [ DATA_W-1:0] bbuf;  // body beat
  reg                bvalid;
  wire               tbl_done = (rcv_n >= tbl_beats);
  wire               out_free = !jp_valid || jp_ready;

  // I_PCM point table RAM (one beat per word)
  wire               tw_en;
  wire [ TBL_AW-1:0] tw_addr;
  wire               tr_en;
  wire [ TBL_AW-1:0] tr_addr;
  wire [ DATA_W-1:0] tr_data;

  assign jb_ready = (st == J_IDLE) && !rcv_on && (ast == A_IDLE);

  // ---------------------------------------------------------------------------------------
  // Job sequencing
  // ---------------------------------------------------------------------------------------
  wire jb_take = jb_valid && jb_ready;
  wire ev_hit = (st == J_BODY) && (rem == {BITS_W{1'b0}});
  wire ev_go = ev_hit && out_free;  // segment-end action this cycle
  // A chunk: the bits from pos to the end of its beat or to the segment end, left aligned
  localparam [8:0] BEAT_BITS = DATA_W[8:0];
  wire [BSH+2:0] off = pos[BSH+2:0];  // bit offset in the beat
  wire [8:0] avail = BEAT_BITS - {{(6 - BSH) {1'b0}}, off};  // 1..DATA_W
  wire rem_small = (rem[BITS_W-1:8] == {(BITS_W - 8) {1'b0}}) && ({1'b0, rem[7:0]} < avail);
  wire [8:0] lenc = rem_small ? {1'b0, rem[7:0]} : avail;
  wire chunk = (st == J_BODY) && !ev_hit && bvalid && out_free;
  reg [DATA_W-1:0] sbeat;  // the body beat in stream order (slot byte 0 first)
  integer sb;
  always @(*) begin
    for (sb = 0; sb < BEAT_B; sb = sb + 1) sbeat[DATA_W-1-8*sb-:8] = bbuf[8*sb+:8];
  end
  wire [DATA_W-1:0] ccode = sbeat << off;
  wire              beat_end = !rem_small;
  wire              pop = (chunk && beat_end) || (ev_go && (ev_kind == EV_END) && bvalid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st <= J_IDLE;
    end else begin
      case (st)
        J_IDLE:  if (jb_take) st <= J_PREP;
        J_PREP:  st <= J_PREP2;
        J_PREP2: st <= J_LEAD;
        J_LEAD:  if (!j_lead_on || out_free) st <= j_end ? J_TRAIL : J_EVQ;
        J_EVQ:   if (tbl_done) st <= J_EV1;
        J_EV1:   st <= J_EV2;
        J_EV2:   st <= J_EV3;
        J_EV3:   st <= J_BODY;
        J_BODY:  if (ev_go) st <= (ev_kind == EV_END) ? J_IDLE : J_EVQ;
        J_TRAIL: if (out_free) st <= J_IDLE;
        default: st <= J_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (jb_take) begin
      j_end     <= jb_end;
      j_addr    <= jb_addr;
      j_body    <= jb_body;
      j_nbits   <= jb_nbits;
      j_carr    <= jb_carr;
      j_qpdp    <= jb_qpdp;
      j_pcmn    <= jb_pcmn;
      j_lead_on <= jb_lead_on;
      j_lead_v  <= jb_lead_v;
      j_dqp     <= jb_dqp;
      j_ch      <= jb_ch;
      j_tag     <= jb_tag;
    end
  end

  // ue(v) and se(v): codeNum k is coded as k + 1 in 2 floor(log2(k + 1)) + 1 bits
  wire    [5:0] dqp_neg = 6'd0 - j_dqp;
  wire    [6:0] se_k = j_dqp[5] ? {dqp_neg, 1'b0} : (j_dqp == 6'd0) ? 7'd0 : {j_dqp, 1'b0} - 7'd1;
  reg     [3:0] lead_n;
  reg     [3:0] qpd_n;
  integer       li;
  always @(*) begin
    lead_n = 4'd0;
    qpd_n  = 4'd0;
    for (li = 1; li < 16; li = li + 1) begin
      if (lead_v1[li]) lead_n = li[3:0];
      if (qpd_v1[li]) qpd_n = li[3:0];
    end
  end

  // Left alignment of a (2 n + 1)-bit code: shift by 31 - 2 n
  wire [31:0] lead_l32 = {16'd0, lead_v1} << (5'd31 - {lead_n, 1'b0});
  wire [31:0] qpd_l32 = {16'd0, qpd_v1} << (5'd31 - {qpd_n, 1'b0});

  always @(posedge clk) begin
    if (st == J_PREP) begin
      lead_v1 <= {1'b0, j_lead_v} + 16'd1;
      qpd_v1  <= {9'd0, se_k} + 16'd1;
    end
    if (st == J_PREP2) begin
      lead_code <= {lead_l32, {(DATA_W - 32) {1'b0}}};
      lead_len  <= {1'b0, lead_n, 1'b1};
      qpd_code  <= {qpd_l32, {(DATA_W - 32) {1'b0}}};
      qpd_len   <= {1'b0, qpd_n, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Segment ends: the next I_PCM point, the mb_qp_delta point or the body end
  // ---------------------------------------------------------------------------------------
  wire              pcm_pend = (pcmi < j_pcmn);
  wire              qpd_pend = j_carr && !qpd_done;
  wire [ EPB_W-1:0] pcm_lane;
  wire [BITS_W-1:0] pcm_val;
  reg  [ EPB_W-1:0] pcm_lane_q;

  generate
    if (EPB > 1) begin : g_lane
      assign pcm_lane = pcmi[EPB_W-1:0];
      assign tr_addr  = pcmi[TBL_AW+EPB_W-1:EPB_W];
    end else begin : g_lane1
      assign pcm_lane = 1'b0;
      assign tr_addr  = pcmi[TBL_AW-1:0];
    end
  endgenerate
  assign tr_en   = (st == J_EVQ) && tbl_done && pcm_pend;
  assign pcm_val = tr_data[{pcm_lane_q, 5'd0}+:BITS_W];

  always @(posedge clk) begin
    if (tr_en) pcm_lane_q <= pcm_lane;
    if (st == J_EV1) begin
      ev_a     <= pcm_pend ? pcm_val : j_nbits;
      ev_a_pcm <= pcm_pend;
      ev_b     <= qpd_pend ? j_qpdp : j_nbits;
      ev_b_qpd <= qpd_pend;
    end
    if (st == J_EV2) begin
      if (ev_a_pcm && (ev_a < ev_b)) begin
        ev_pos  <= ev_a;
        ev_kind <= EV_PCM;
      end else if (ev_b_qpd) begin
        ev_pos  <= ev_b;
        ev_kind <= EV_QPD;
      end else begin
        ev_pos  <= j_nbits;
        ev_kind <= EV_END;
      end
    end
  end

  // Walk position, bits left in the segment, segment-end bookkeeping
  always @(posedge clk) begin
    if (st == J_PREP) begin
      pos      <= {BITS_W{1'b0}};
      pcmi     <= {PCMN_W{1'b0}};
      qpd_done <= 1'b0;
    end
    if (st == J_EV3) rem <= ev_pos - pos;
    if (chunk) begin
      pos <= pos + {{(BITS_W - 9) {1'b0}}, lenc};
      rem <= rem - {{(BITS_W - 9) {1'b0}}, lenc};
    end
    if (ev_go && (ev_kind == EV_PCM)) pcmi <= pcmi + 1'b1;
    if (ev_go && (ev_kind == EV_QPD)) qpd_done <= 1'b1;
  end

  // Pair output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) jp_valid <= 1'b0;
    else if (out_free) begin
      jp_valid <= ((st == J_LEAD) && j_lead_on) || (st == J_TRAIL) || chunk ||
                  (ev_go && (ev_kind != EV_END));
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      jp_align <= 1'b0;
      jp_last  <= 1'b0;
      if (st == J_LEAD) begin
        jp_code <= lead_code;
        jp_len  <= {2'd0, lead_len};
      end else if (st == J_TRAIL) begin
        jp_code  <= {1'b1, {(DATA_W - 1) {1'b0}}};
        jp_len   <= 8'd1;
        jp_align <= 1'b1;
        jp_last  <= 1'b1;
      end else if (ev_hit && (ev_kind == EV_QPD)) begin
        jp_code <= qpd_code;
        jp_len  <= {2'd0, qpd_len};
      end else if (ev_hit) begin
        jp_code  <= {DATA_W{1'b0}};
        jp_len   <= 8'd0;
        jp_align <= 1'b1;
      end else begin
        jp_code <= ccode;
        jp_len  <= lenc[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read requests: table (slot + 32) then body (slot + body offset)
  // ---------------------------------------------------------------------------------------
  reg                a_seg;  // 0: table, 1: body
  reg  [ ADDR_W-1:0] a_addr;
  reg  [BEATS_W-1:0] a_left;  // beats still to request in the segment
  reg  [BEATS_W-1:0] a_body;  // body beats (second segment)
  wire [   K4_W-1:0] a_to4k = {1'b0, ~a_addr[11:BSH]} + 1'b1;
  wire [BEATS_W-1:0] a_n;  // beats of this burst
  wire [        5:0] a_step = {1'b0, ar_len} + 6'd1;  // beats of the burst just requested
  wire [ BITS_W+1:0] nb_round = {2'b0, j_nbits} + BODY_RND[BITS_W+1:0];
  wire [ PCMN_W+1:0] tb_round = {j_pcmn, 2'b00} + TBL_RND[PCMN_W+1:0];

  assign a_n = ((a_left <= 32) && (a_left <= {{(BEATS_W - K4_W) {1'b0}}, a_to4k})) ? a_left :
               ({{(BEATS_W - K4_W) {1'b0}}, a_to4k} < 32) ?
               {{(BEATS_W - K4_W) {1'b0}}, a_to4k} : 32;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ast      <= A_IDLE;
      ar_valid <= 1'b0;
    end else begin
      case (ast)
        A_IDLE:  if ((st == J_PREP2) && !j_end) ast <= A_CALC;
        A_CALC: begin
          if (a_left == {BEATS_W{1'b0}}) begin
            ast <= (a_seg || (a_body == {BEATS_W{1'b0}})) ? A_IDLE : A_CALC;
          end else begin
            ast      <= A_REQ;
            ar_valid <= 1'b1;
          end
        end
        A_REQ: begin
          if (ar_ready) begin
            ar_valid <= 1'b0;
            ast      <= A_NEXT;
          end
        end
        default: ast <= A_CALC;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((ast == A_IDLE) && (st == J_PREP2) && !j_end) begin
      a_seg <= 1'b0;
      a_addr <= j_addr + 'd32;
      a_left <= {{(BEATS_W - PCMN_W + BSH - 2) {1'b0}}, tb_round[PCMN_W+1:BSH]};
      a_body <= nb_round[BITS_W+1:3+BSH];
      tbl_beats <= {{(BEATS_W - PCMN_W + BSH - 2) {1'b0}}, tb_round[PCMN_W+1:BSH]};
      tot_beats <= {{(BEATS_W - PCMN_W + BSH - 2) {1'b0}}, tb_round[PCMN_W+1:BSH]} +
          nb_round[BITS_W+1:3+BSH];
    end
    if ((ast == A_CALC) && (a_left == {BEATS_W{1'b0}}) && !a_seg) begin
      a_seg  <= 1'b1;
      a_addr <= j_addr + {{(ADDR_W - 12) {1'b0}}, j_body};
      a_left <= a_body;
    end
    if ((ast == A_CALC) && (a_left != {BEATS_W{1'b0}})) begin
      ar_addr <= a_addr;
      ar_len  <= a_n[4:0] - 5'd1;
      ar_ch   <= j_ch;
      ar_tag  <= j_tag;
    end
    if (ast == A_NEXT) begin
      a_addr <= a_addr + {{(ADDR_W - 6 - BSH) {1'b0}}, a_step, {BSH{1'b0}}};
      a_left <= a_left - {{(BEATS_W - 6) {1'b0}}, a_step};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Returned beats: table beats into the RAM, body beats into the beat register
  // ---------------------------------------------------------------------------------------
  wire r_take = r_valid && r_ready;
  assign r_ready = rcv_on && (tbl_done ? (!bvalid || pop) : 1'b1);
  assign tw_en   = r_take && !tbl_done;
  assign tw_addr = rcv_n[TBL_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_on        <= 1'b0;
      bvalid        <= 1'b0;
      jn_free_valid <= 1'b0;
      jn_err_valid  <= 1'b0;
    end else begin
      jn_free_valid <= 1'b0;
      jn_err_valid  <= r_take && (r_resp != 2'd0);
      if ((st == J_PREP2) && !j_end) begin
        rcv_on <= 1'b1;
      end else if (rcv_on && (rcv_n == tot_beats)) begin
        rcv_on        <= 1'b0;
        jn_free_valid <= 1'b1;
      end
      if (r_take && tbl_done) bvalid <= 1'b1;
      else if (pop) bvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((st == J_PREP2) && !j_end) rcv_n <= {BEATS_W{1'b0}};
    else if (r_take) rcv_n <= rcv_n + 1'b1;
    if (r_take && tbl_done) bbuf <= r_data;
  end

  fv_ram_1r1w #(
    .WIDTH (DATA_W),
    .DEPTH (TBL_D),
    .ADDR_W(TBL_AW)
  ) u_tbl (
    .clk    (clk),
    .wr_en  (tw_en),
    .wr_addr(tw_addr),
    .wr_data(r_data),
    .rd_en  (tr_en),
    .rd_addr(tr_addr),
    .rd_data(tr_data)
  );

  // Deliberately unread: low bits of the rounded counts, burst beats above 32 (never chosen)
  wire unused_join = |{nb_round[2+BSH:0], tb_round[BSH-1:0], a_n[BEATS_W-1:5]};

endmodule
