// fv_mem_err: bus-error reports of the memory port to the command processor (core domain).
// Function: error state per frame tag for tagged events (TAGV = 1): ERR[t] with the record of
//   the tag's first event; the report of tag t is pending from the edge that sets ERR[t] until
//   the stream takes it, and ERR[t] stays set until the report is taken and tag_vld[t] is 0,
//   so a frame reports once whatever the number of its errors. Untagged events have a pending
//   report per channel. Events of one cycle are taken in client order (client i's read event,
//   then its write event, then client i + 1's); the others, and every event that finds its
//   state set, are merged and counted in err_merged (saturating). Pending reports go out
//   round-robin (fv_arb_rr over TAG_N + NUM_CH) through a registered stream in the FV_MERR
//   field order.
// Latency: event to err_valid two cycles (capture, output register) when the output is free;
//   event to err_merged two cycles (count register, accumulation).
// Handshakes: r_err_valid, w_err_valid are events; err_valid/err_ready is a stream (valid and
//   data from registers, stable until ready).
module fv_mem_err #(
  parameter integer NCLI   = 11,  // clients
  parameter integer CLI_W  = 4,   // client number
  parameter integer ADDR_W = 40,  // byte address
  parameter integer NUM_CH = 8,   // channels
  parameter integer CH_W   = 3,   // channel index
  parameter integer TAG_N  = 4,   // frame tags
  parameter integer TAG_W  = 2,   // frame tag
  parameter integer RSP_W  = 2,   // response code
  parameter integer LOST_W = 8    // merged-event counter
) (
  // Clock and reset
  input  wire                   clk,          // core clock
  input  wire                   rst_n,        // core reset, active low, asynchronous
  // Frame-parameter table entries in use (the tag's error state is released while 0)
  input  wire [      TAG_N-1:0] tag_vld,
  // Read error events per client, element i at [i * W +: W]
  input  wire [       NCLI-1:0] r_err_valid,
  input  wire [ NCLI*RSP_W-1:0] r_err_resp,
  input  wire [NCLI*ADDR_W-1:0] r_err_addr,
  input  wire [  NCLI*CH_W-1:0] r_err_ch,
  input  wire [ NCLI*TAG_W-1:0] r_err_tag,
  input  wire [       NCLI-1:0] r_err_tagv,
  // Write error events per client
  input  wire [       NCLI-1:0] w_err_valid,
  input  wire [ NCLI*RSP_W-1:0] w_err_resp,
  input  wire [NCLI*ADDR_W-1:0] w_err_addr,
  input  wire [  NCLI*CH_W-1:0] w_err_ch,
  input  wire [ NCLI*TAG_W-1:0] w_err_tag,
  input  wire [       NCLI-1:0] w_err_tagv,
  // Report stream to sch
  output reg                    err_valid,    // report offered
  input  wire                   err_ready,    // sch takes it
  output reg  [      CLI_W-1:0] err_cli,      // client (AXI ID)
  output reg  [       CH_W-1:0] err_ch,       // channel
  output reg  [      TAG_W-1:0] err_tag,      // frame tag
  output reg                    err_tagv,     // tag valid
  output reg                    err_wr,       // 1: write response, 0: read data
  output reg  [      RSP_W-1:0] err_resp,     // SLVERR or DECERR
  output reg  [     ADDR_W-1:0] err_addr,     // burst start address
  // Events merged into an error state already set
  output reg  [     LOST_W-1:0] err_merged    // saturating count
);

  localparam integer NEV = 2 * NCLI;  // events: read of client i at 2i, write at 2i + 1
  localparam integer NST = TAG_N + NUM_CH;  // error states: tags, then channels
  localparam integer REC_W = CLI_W + 1 + RSP_W + ADDR_W + CH_W + TAG_W + 1;
  localparam integer CNT_W = 6;  // events merged in one cycle, up to NEV

  generate
    if (NEV > 63 || (1 << CLI_W) < NCLI || (1 << TAG_W) < TAG_N || (1 << CH_W) < NUM_CH) begin
      : g_bad_par
      $error("fv_mem_err: NCLI, TAG_N or NUM_CH do not fit their widths");
      fv_mem_err_illegal_parameter u_stop ();
    end
  endgenerate

  // Events in client order, with their records {cli, wr, resp, addr, ch, tag, tagv}
  reg     [  NEV-1:0] ev_v;
  reg     [  NEV-1:0] ev_tagv;
  reg     [TAG_W-1:0] ev_tag  [0:NEV-1];
  reg     [ CH_W-1:0] ev_ch   [0:NEV-1];
  reg     [REC_W-1:0] ev_rec  [0:NEV-1];
  integer             e;

  always @(*) begin
    for (e = 0; e < NCLI; e = e + 1) begin
      ev_v[2*e] = r_err_valid[e];
      ev_tagv[2*e] = r_err_tagv[e];
      ev_tag[2*e] = r_err_tag[e*TAG_W+:TAG_W];
      ev_ch[2*e] = r_err_ch[e*CH_W+:CH_W];
      ev_rec[2*e] = {
        e[CLI_W-1:0],
        1'b0,
        r_err_resp[e*RSP_W+:RSP_W],
        r_err_addr[e*ADDR_W+:ADDR_W],
        r_err_ch[e*CH_W+:CH_W],
        r_err_tag[e*TAG_W+:TAG_W],
        r_err_tagv[e]
      };
      ev_v[2*e+1] = w_err_valid[e];
      ev_tagv[2*e+1] = w_err_tagv[e];
      ev_tag[2*e+1] = w_err_tag[e*TAG_W+:TAG_W];
      ev_ch[2*e+1] = w_err_ch[e*CH_W+:CH_W];
      ev_rec[2*e+1] = {
        e[CLI_W-1:0],
        1'b1,
        w_err_resp[e*RSP_W+:RSP_W],
        w_err_addr[e*ADDR_W+:ADDR_W],
        w_err_ch[e*CH_W+:CH_W],
        w_err_tag[e*TAG_W+:TAG_W],
        w_err_tagv[e]
      };
    end
  end

  // Events of each error state: tagged events by tag, untagged events by channel
  wire [NEV-1:0] st_ev[0:NST-1];
  genvar gs;
  genvar gf;

  generate
    for (gs = 0; gs < NST; gs = gs + 1) begin : g_st
      for (gf = 0; gf < NEV; gf = gf + 1) begin : g_ev
        if (gs < TAG_N) begin : g_tag
          localparam [TAG_W-1:0] STAG = gs;
          assign st_ev[gs][gf] = ev_v[gf] && ev_tagv[gf] && (ev_tag[gf] == STAG);
        end else begin : g_ch
          localparam [31:0] SCH = gs - TAG_N;
          assign st_ev[gs][gf] = ev_v[gf] && !ev_tagv[gf] && (ev_ch[gf] == SCH[CH_W-1:0]);
        end
      end
    end
  endgenerate

  // First event of each state (lowest index) and its record (AND-OR over a one-hot select)
  reg     [  NEV-1:0] st_first                                     [0:NST-1];
  reg     [REC_W-1:0] st_rec                                       [0:NST-1];
  reg     [  NEV-1:0] st_seen;  // events of lower index, per state
  integer             s1;
  integer             f1;

  always @(*) begin
    for (s1 = 0; s1 < NST; s1 = s1 + 1) begin
      st_seen      = {NEV{1'b0}};
      st_first[s1] = {NEV{1'b0}};
      st_rec[s1]   = {REC_W{1'b0}};
      for (f1 = 0; f1 < NEV; f1 = f1 + 1) begin
        st_first[s1][f1] = st_ev[s1][f1] && (st_seen == {NEV{1'b0}});
        st_seen[f1]      = st_ev[s1][f1];
        if (st_first[s1][f1]) begin
          st_rec[s1] = st_rec[s1] | ev_rec[f1];
        end
      end
    end
  end

  // State bits: ERR (tags only: held after the report), PEND (report not yet taken)
  reg [NST-1:0] err_q;
  reg [NST-1:0] pend_q;
  reg [REC_W-1:0] rec_q[0:NST-1];  // first event's record (datapath)
  wire [NST-1:0] gnt;  // state whose report goes out
  wire load;  // the output register takes a report
  reg [NST-1:0] st_any;  // an event of the state this cycle
  reg [NST-1:0] st_take;  // the state records this cycle's first event
  reg [NST-1:0] err_nx;
  reg [NST-1:0] pend_nx;
  integer s2;

  assign load = (gnt != {NST{1'b0}});

  always @(*) begin
    for (s2 = 0; s2 < NST; s2 = s2 + 1) begin
      st_any[s2]  = (st_ev[s2] != {NEV{1'b0}});
      st_take[s2] = st_any[s2] && !err_q[s2];
      // The report is pending from the recording edge until the stream takes it.
      pend_nx[s2] = st_take[s2] || (pend_q[s2] && !gnt[s2]);
      // A tag keeps its state after the report until the tag is free; a channel state is
      // released with its report.
      if (s2 < TAG_N) begin
        err_nx[s2] = st_any[s2] || (err_q[s2] && (pend_q[s2] || tag_vld[s2]));
      end else begin
        err_nx[s2] = st_take[s2] || (pend_q[s2] && !gnt[s2]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q  <= {NST{1'b0}};
      pend_q <= {NST{1'b0}};
    end else begin
      err_q  <= err_nx;
      pend_q <= pend_nx;
    end
  end

  integer s3;

  always @(posedge clk) begin
    for (s3 = 0; s3 < NST; s3 = s3 + 1) begin
      if (st_take[s3]) begin
        rec_q[s3] <= st_rec[s3];
      end
    end
  end

  // Round-robin over pending reports, while the output register is free or drains.
  fv_arb_rr #(
    .N(NST)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (pend_q & {NST{!err_valid || err_ready}}),
    .arb_gnt (gnt),
    .arb_take(load),
    .arb_lock(1'b0)
  );

  reg     [REC_W-1:0] sel_rec;  // granted report
  integer             m;

  always @(*) begin
    sel_rec = {REC_W{1'b0}};
    for (m = 0; m < NST; m = m + 1) begin
      if (gnt[m]) begin
        sel_rec = sel_rec | rec_q[m];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else if (load) begin
      err_valid <= 1'b1;
    end else if (err_ready) begin
      err_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      {err_cli, err_wr, err_resp, err_addr, err_ch, err_tag, err_tagv} <= sel_rec;
    end
  end

  // Merged events: every event except the one its state records. Counted in two steps (this
  // cycle's count registered, then accumulated) to keep the adder tree in one stage.
  reg     [  NEV-1:0] ev_rec_taken;  // the event is recorded by its state
  reg     [CNT_W-1:0] mrg_n;
  integer             s4;
  integer             f4;

  always @(*) begin
    ev_rec_taken = {NEV{1'b0}};
    for (s4 = 0; s4 < NST; s4 = s4 + 1) begin
      ev_rec_taken = ev_rec_taken | (st_first[s4] & {NEV{st_take[s4]}});
    end
    mrg_n = {CNT_W{1'b0}};
    for (f4 = 0; f4 < NEV; f4 = f4 + 1) begin
      mrg_n = mrg_n + {{(CNT_W - 1) {1'b0}}, ev_v[f4] && !ev_rec_taken[f4]};
    end
  end

  reg  [CNT_W-1:0] mrg_n_q;
  wire [ LOST_W:0] mrg_sum = {1'b0, err_merged} + {{(LOST_W + 1 - CNT_W) {1'b0}}, mrg_n_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_n_q    <= {CNT_W{1'b0}};
      err_merged <= {LOST_W{1'b0}};
    end else begin
      mrg_n_q <= mrg_n;
      if (mrg_n_q != {CNT_W{1'b0}}) begin
        err_merged <= mrg_sum[LOST_W] ? {LOST_W{1'b1}} : mrg_sum[LOST_W-1:0];
      end
    end
  end

endmodule
