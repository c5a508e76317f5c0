// fv_src_req: row request engine of the source fetch (doc/src.rst, row requests).
// Function: takes one MB job at a time and issues its rows, plane by plane (luma 16 rows, then
//   Cb or CbCr 8 rows, then Cr 8 rows for I420), one read request per cycle: cnt beats from the
//   beat-aligned row address, split in two at a 4 KB boundary. Rows below the picture repeat
//   the last valid row's address. The first request of each row pushes its row record.
// Latency: job_take at edge t; the first request is offered after edge t + 1. The next job is
//   taken at the edge that loads the last request of the current one (no gap).
// Handshakes: job_valid/job_take; ar valid/ready (registered valid and payload, held until
//   ready); rr_valid/rr_ready (the row-record FIFO; the engine waits while it is full).
module fv_src_req #(
  parameter integer ADDR_W = 40,  // byte address
  parameter integer BEAT_B = 16,  // bytes per beat (8 or 16)
  parameter integer LEN_W  = 5,   // burst length minus one
  parameter integer STR_W  = 16,  // stride
  parameter integer CH_W   = 3,   // channel
  parameter integer TAG_W  = 2,   // frame tag
  parameter integer SLOT_W = 3,   // source slot
  parameter integer RR_W   = 22   // row record width (fv_src.v layout)
) (
  // Clock and reset
  input  wire                clk,        // core clock
  input  wire                rst_n,      // core reset, active low, asynchronous
  // Job (fv_src_setup), with the MB's slot, channel and tag
  input  wire                job_valid,  // job offered
  output wire                job_take,   // job taken at this edge
  output wire                busy,       // a job is being issued (registered)
  input  wire                job_i420,   // three planes
  input  wire [3*ADDR_W-1:0] job_addr,   // per plane: address of row 0's first valid byte
  input  wire [     3*4-1:0] job_off,    // per plane: byte offset in the first beat
  input  wire [     3*5-1:0] job_nb,     // per plane: valid bytes per row
  input  wire [     3*2-1:0] job_cnt,    // per plane: beats per row
  input  wire [     3*5-1:0] job_rows,   // per plane: valid rows
  input  wire [ 3*STR_W-1:0] job_str,    // per plane: stride
  input  wire [  SLOT_W-1:0] job_slot,   // source slot of the MB
  input  wire [    CH_W-1:0] job_ch,     // channel
  input  wire [   TAG_W-1:0] job_tag,    // frame tag
  // Read requests (memory-port client src)
  output wire                ar_valid,   // request offered
  input  wire                ar_ready,   // request taken
  output wire [  ADDR_W-1:0] ar_addr,    // beat-aligned byte address
  output wire [   LEN_W-1:0] ar_len,     // beats minus one
  output wire [    CH_W-1:0] ar_ch,      // channel
  output wire [   TAG_W-1:0] ar_tag,     // frame tag
  // Row records
  output wire                rr_valid,   // push a row record
  input  wire                rr_ready,   // row-record FIFO has room
  output wire [    RR_W-1:0] rr_data     // row record
);

  localparam integer LB = (BEAT_B == 16) ? 4 : 3;  // log2 of the beat size
  localparam integer PGB_W = 12 - LB;  // beat index within a 4 KB page
  localparam [PGB_W:0] PAGE_BEATS = (1 << PGB_W);

  // Elaboration-time parameter checks
  generate
    if ((BEAT_B != 8) && (BEAT_B != 16)) begin : g_bad_beat
      $error("fv_src_req: BEAT_B must be 8 or 16");
      fv_src_illegal_parameter u_stop ();
    end
    if (RR_W != SLOT_W + 2 + 4 + 4 + 5 + 2 + 1 + 1) begin : g_bad_rr
      $error("fv_src_req: RR_W must match the row record layout");
      fv_src_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- job registers
  reg rq_busy;  // a job is being issued
  reg rq_i420;
  reg [ADDR_W-1:0] rq_paddr[0:2];  // plane start addresses
  reg [3:0] rq_poff[0:2];
  reg [4:0] rq_pnb[0:2];
  reg [1:0] rq_pcnt[0:2];
  reg [4:0] rq_prows[0:2];
  reg [STR_W-1:0] rq_pstr[0:2];
  reg [SLOT_W-1:0] rq_slot;
  reg [CH_W-1:0] rq_ch;
  reg [TAG_W-1:0] rq_tag;

  // Position in the job
  reg [1:0] rq_plane;  // 0 luma, 1 Cb or CbCr, 2 Cr
  reg [3:0] rq_row;  // row within the plane
  reg rq_part;  // 1: second request of a split row
  reg [ADDR_W-1:0] rq_acc;  // address of the current row's first valid byte
  reg [ADDR_W-1:0] rq_addr2;  // second request's address (next 4 KB page)
  reg [1:0] rq_rem;  // second request's beats

  // ---------------------------------------------------------------- current request
  wire [1:0] rq_cnt = rq_pcnt[rq_plane];
  wire [PGB_W-1:0] rq_pidx = rq_acc[11:LB];
  wire [PGB_W:0] rq_left = PAGE_BEATS - {1'b0, rq_pidx};  // beats to the page end
  wire rq_split = ({{(PGB_W - 1) {1'b0}}, rq_cnt} > rq_left);
  wire [1:0] rq_first = rq_split ? rq_left[1:0] : rq_cnt;
  wire [ADDR_W-1:0] rq_beat_addr = {rq_acc[ADDR_W-1:LB], {LB{1'b0}}};
  wire [3:0] rq_rlast = rq_plane[0] || rq_plane[1] ? 4'd7 : 4'd15;  // last row index
  wire rq_plast = rq_i420 ? (rq_plane == 2'd2) : (rq_plane == 2'd1);
  wire rq_row_end = rq_part || !rq_split;  // this request ends the row

  wire ar_free = !ar_valid || ar_ready;
  wire rq_issue = rq_busy && ar_free && (rq_part || rr_ready);
  wire rq_job_end = rq_issue && rq_row_end && rq_plast && (rq_row == rq_rlast);

  assign job_take = job_valid && (!rq_busy || rq_job_end);
  assign busy     = rq_busy;

  // ---------------------------------------------------------------- job load
  integer p;
  always @(posedge clk) begin
    if (job_take) begin
      for (p = 0; p < 3; p = p + 1) begin
        rq_paddr[p] <= job_addr[p*ADDR_W+:ADDR_W];
        rq_poff[p]  <= job_off[p*4+:4];
        rq_pnb[p]   <= job_nb[p*5+:5];
        rq_pcnt[p]  <= job_cnt[p*2+:2];
        rq_prows[p] <= job_rows[p*5+:5];
        rq_pstr[p]  <= job_str[p*STR_W+:STR_W];
      end
      rq_i420 <= job_i420;
      rq_slot <= job_slot;
      rq_ch   <= job_ch;
      rq_tag  <= job_tag;
    end
  end

  // ---------------------------------------------------------------- position update
  wire [4:0] rq_row_nxt = {1'b0, rq_row} + 5'd1;
  wire       rq_step = (rq_row_nxt < rq_prows[rq_plane]);  // next row is inside the picture
  wire [1:0] rq_pnext = (rq_plane == 2'd2) ? 2'd0 : rq_plane + 2'd1;  // next plane (no wrap used)

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_busy  <= 1'b0;
      rq_plane <= 2'd0;
      rq_row   <= 4'd0;
      rq_part  <= 1'b0;
    end else if (job_take) begin
      rq_busy  <= 1'b1;
      rq_plane <= 2'd0;
      rq_row   <= 4'd0;
      rq_part  <= 1'b0;
    end else if (rq_job_end) begin
      rq_busy <= 1'b0;
    end else if (rq_issue) begin
      if (!rq_row_end) begin
        rq_part <= 1'b1;
      end else begin
        rq_part <= 1'b0;
        if (rq_row == rq_rlast) begin
          rq_plane <= rq_plane + 2'd1;
          rq_row   <= 4'd0;
        end else begin
          rq_row <= rq_row + 4'd1;
        end
      end
    end
  end

  // Row address: the next plane's start, the next row, or the same row again below the picture
  always @(posedge clk) begin
    if (job_take) begin
      rq_acc <= job_addr[0+:ADDR_W];
    end else if (rq_issue && rq_row_end) begin
      if (rq_row == rq_rlast) rq_acc <= rq_paddr[rq_pnext];
      else if (rq_step) rq_acc <= rq_acc + {{(ADDR_W - STR_W) {1'b0}}, rq_pstr[rq_plane]};
    end
  end

  always @(posedge clk) begin
    if (rq_issue && !rq_part && rq_split) begin
      rq_addr2 <= {rq_acc[ADDR_W-1:12] + 1'b1, 12'd0};
      rq_rem   <= rq_cnt - rq_first;
    end
  end

  // ---------------------------------------------------------------- request register
  reg              ar_valid_q;
  reg [ADDR_W-1:0] ar_addr_q;
  reg [ LEN_W-1:0] ar_len_q;
  reg [  CH_W-1:0] ar_ch_q;
  reg [ TAG_W-1:0] ar_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_valid_q <= 1'b0;
    else if (ar_free) ar_valid_q <= rq_issue;
  end

  always @(posedge clk) begin
    if (rq_issue) begin
      ar_addr_q <= rq_part ? rq_addr2 : rq_beat_addr;
      ar_len_q  <= {{(LEN_W - 2) {1'b0}}, (rq_part ? rq_rem : rq_first) - 2'd1};
      ar_ch_q   <= rq_ch;
      ar_tag_q  <= rq_tag;
    end
  end

  assign ar_valid = ar_valid_q;
  assign ar_addr = ar_addr_q;
  assign ar_len = ar_len_q;
  assign ar_ch = ar_ch_q;
  assign ar_tag = ar_tag_q;

  // ---------------------------------------------------------------- row record
  // Layout (LSB first): slot, plane, row, off, nb, cnt, i420, last row of the MB
  assign rr_valid = rq_issue && !rq_part;
  assign rr_data = {
    rq_plast && (rq_row == rq_rlast),
    rq_i420,
    rq_cnt,
    rq_pnb[rq_plane],
    rq_poff[rq_plane],
    rq_row,
    rq_plane,
    rq_slot
  };

  wire rq_unused = &{1'b0, rq_left[PGB_W:2]};

endmodule
