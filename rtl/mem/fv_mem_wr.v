// fv_mem_wr: write arbitration, write slots and write-data path of the memory port (core).
// Function: round-robin (fv_arb_rr) over the clients' oldest write requests while no burst
//   is in its data phase. A local request (aborted frame) needs only order-queue room; an AXI
//   request also needs a write slot, the channel's regulator and room in the AW register.
//   Slots: REC clients (RECW) use their reserved pool (RSV_REC) first, BS clients (STGW, BSW)
//   theirs (RSV_BS), then the shared pool; other clients use the shared pool only
//   (MAX_WR_OUT - RSV_REC - RSV_BS), so RECW, STGW and BSW always find a slot once their own
//   bursts complete. The granted client then owns the data path for exactly LEN + 1 beats:
//   its beats go to the W register (AXI) or are consumed (local); WLAST comes from the beat
//   count. At the last beat the burst is pushed into the client's order queue. While drain is
//   1 (soft reset) every beat enters the W register with WSTRB all zero, so a burst in its data
//   phase completes on AXI and writes nothing (the clients' requests then complete locally).
// Latency: grant to aw_valid one cycle; beat to w_valid one cycle; chg_* one cycle after grant.
// Throughput: one beat per cycle; one idle cycle between bursts (the grant cycle).
// Handshakes: take/push per client; cli_w valid/ready (ready from registers only); aw_* and
//   w_* valid/ready to the crossing FIFOs.
module fv_mem_wr #(
  parameter integer            NCLI       = 11,       // client numbers (AXI IDs)
  parameter         [NCLI-1:0] REC_MASK   = 11'h040,  // clients of the reconstruction pool
  parameter         [NCLI-1:0] BS_MASK    = 11'h500,  // clients of the bitstream pool
  parameter integer            ADDR_W     = 40,       // byte address
  parameter integer            LEN_W      = 5,        // burst length minus one
  parameter integer            CH_W       = 3,        // channel index
  parameter integer            TAG_W      = 2,        // frame tag width
  parameter integer            NUM_CH     = 8,        // channels
  parameter integer            DATA_W     = 128,      // data bus
  parameter integer            QOS_W      = 4,        // AxQOS
  parameter integer            ID_W       = 4,        // AXI ID
  parameter integer            MAX_WR_OUT = 16,       // writes outstanding
  parameter integer            RSV_REC    = 4,        // slots reserved for REC_MASK clients
  parameter integer            RSV_BS     = 4,        // slots reserved for BS_MASK clients
  parameter integer            CNT_W      = 5         // slot count width; holds MAX_WR_OUT
) (
  // Clock and reset
  input  wire                               clk,           // core clock
  input  wire                               rst_n,         // core reset, active low, asynchronous
  // Clients' oldest requests, element i at [i * W +: W]
  input  wire [                   NCLI-1:0] hd_valid,      // request present
  input  wire [                   NCLI-1:0] hd_drop,       // it completes locally
  input  wire [            NCLI*ADDR_W-1:0] hd_addr,
  input  wire [             NCLI*LEN_W-1:0] hd_len,
  input  wire [              NCLI*CH_W-1:0] hd_ch,
  input  wire [             NCLI*TAG_W-1:0] hd_tag,
  input  wire [                   NCLI-1:0] hd_tagv,
  input  wire [                   NCLI-1:0] oq_ready,      // client's order queue has room
  input  wire                               drain,         // soft-reset drain: WSTRB zero
  output wire [                   NCLI-1:0] take,          // request granted at this edge
  // Order-queue push at the burst's last beat (shared entry, one-hot push)
  output wire [                   NCLI-1:0] push,
  output reg                                push_drop,
  output reg                                push_own,
  output reg  [                 ADDR_W-1:0] push_addr,
  output reg  [                   CH_W-1:0] push_ch,
  output reg  [                  TAG_W-1:0] push_tag,
  output reg                                push_tagv,
  // Client write data
  input  wire [                   NCLI-1:0] cli_w_valid,
  output wire [                   NCLI-1:0] cli_w_ready,
  input  wire [            NCLI*DATA_W-1:0] cli_w_data,
  input  wire [          NCLI*DATA_W/8-1:0] cli_w_strb,
  // Regulator and QoS
  input  wire [                 NUM_CH-1:0] reg_ok,        // channel may issue
  input  wire [           NUM_CH*QOS_W-1:0] sch_reg_qos,   // AxQOS per channel
  // Slot returns (one client per cycle)
  input  wire [                   NCLI-1:0] ret_valid,     // client's oldest AXI burst answered
  input  wire [                   NCLI-1:0] ret_own,       // its slot was from the reserved pool
  // AW record {qos, id, len, addr} and W beat {last, strb, data} to the crossing FIFOs
  output wire                               aw_valid,
  input  wire                               aw_ready,
  output wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] aw_data,
  output wire                               w_valid,
  input  wire                               w_ready,
  output wire [      1+DATA_W/8+DATA_W-1:0] w_data,
  // Status
  output wire [                  CNT_W-1:0] slots_shared,  // free slots per pool
  output wire [                  CNT_W-1:0] slots_rec,
  output wire [                  CNT_W-1:0] slots_bs,
  output wire                               busy,          // a burst is in its data phase
  // Regulator charge (registered)
  output reg                                chg_valid_q,
  output reg  [                   CH_W-1:0] chg_ch_q,
  output reg  [                  LEN_W-1:0] chg_len_q
);

  localparam integer STRB_W = DATA_W / 8;
  localparam integer AW_W = QOS_W + ID_W + LEN_W + ADDR_W;
  localparam integer W_W = 1 + STRB_W + DATA_W;
  localparam integer RSV_SH = MAX_WR_OUT - RSV_REC - RSV_BS;

  // Elaboration-time parameter checks
  generate
    if ((RSV_REC < 1) || (RSV_BS < 1) || (RSV_SH < 1)) begin : g_bad_rsv
      $error("fv_mem_wr: each slot pool needs at least one slot");
      fv_mem_illegal_parameter u_stop ();
    end
    if ((REC_MASK & BS_MASK) != {NCLI{1'b0}}) begin : g_bad_masks
      $error("fv_mem_wr: a client belongs to at most one reserved pool");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- burst state
  reg                      wr_busy_q;  // a burst is in its data phase
  reg     [      NCLI-1:0] wr_owner_q;  // its client, one-hot
  reg     [     LEN_W-1:0] wr_len_q;  // its length minus one
  reg     [     LEN_W-1:0] wr_cnt_q;  // beats taken so far

  // ---------------------------------------------------------------- slot pools
  wire                     sh_avail;  // shared pool has a slot
  wire                     rec_avail;  // reconstruction pool has a slot
  wire                     bs_avail;  // bitstream pool has a slot
  wire                     ret_sh;  // a slot returns to each pool
  wire                     ret_rec;
  wire                     ret_bs;

  // ---------------------------------------------------------------- arbitration
  wire                     aw_in_ready;  // AW skid register free
  reg     [      NCLI-1:0] own_ok;  // client's reserved pool has a slot
  reg     [      NCLI-1:0] elig;  // request may be granted
  wire    [      NCLI-1:0] gnt;  // grant, one-hot or zero
  wire                     grant;  // a request is granted at this edge
  reg                      sel_drop;  // granted request's fields
  reg                      sel_own;
  reg     [    ADDR_W-1:0] sel_addr;
  reg     [     LEN_W-1:0] sel_len;
  reg     [      CH_W-1:0] sel_ch;
  reg     [     TAG_W-1:0] sel_tag;
  reg                      sel_tagv;
  reg     [     QOS_W-1:0] sel_qos;
  reg     [      ID_W-1:0] sel_id;
  wire                     sel_sh_take;  // the grant takes a shared slot
  integer                  i;  // client loop, arbitration request
  integer                  m;  // client loop, granted fields
  reg     [NCLI*QOS_W-1:0] cli_qos;  // AxQOS per client
  integer                  q;  // client loop, QoS
  integer                  j;  // channel loop, QoS
  integer                  n;  // client loop, write data

  always @(*) begin
    for (i = 0; i < NCLI; i = i + 1) begin
      own_ok[i] = (REC_MASK[i] && rec_avail) || (BS_MASK[i] && bs_avail);
      elig[i]   = hd_valid[i] && oq_ready[i] && !wr_busy_q &&
                  (hd_drop[i] || (aw_in_ready && (own_ok[i] || sh_avail) &&
                                  reg_ok[hd_ch[i*CH_W+:CH_W]]));
    end
  end

  fv_arb_rr #(
    .N(NCLI)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (elig),
    .arb_gnt (gnt),
    .arb_take(grant),
    .arb_lock(1'b0)
  );

  assign grant = (gnt != {NCLI{1'b0}});
  assign busy  = wr_busy_q;
  assign take  = gnt;

  // AxQOS of each client's request: its channel's CH_QOS (runs in parallel with the arbiter).
  always @(*) begin
    for (q = 0; q < NCLI; q = q + 1) begin
      cli_qos[q*QOS_W+:QOS_W] = {QOS_W{1'b0}};
      for (j = 0; j < NUM_CH; j = j + 1) begin
        if (hd_ch[q*CH_W+:CH_W] == j[CH_W-1:0]) begin
          cli_qos[q*QOS_W+:QOS_W] = sch_reg_qos[j*QOS_W+:QOS_W];
        end
      end
    end
  end

  always @(*) begin
    sel_drop = 1'b0;
    sel_own  = 1'b0;
    sel_addr = {ADDR_W{1'b0}};
    sel_len  = {LEN_W{1'b0}};
    sel_ch   = {CH_W{1'b0}};
    sel_tag  = {TAG_W{1'b0}};
    sel_tagv = 1'b0;
    sel_qos  = {QOS_W{1'b0}};
    sel_id   = {ID_W{1'b0}};
    for (m = 0; m < NCLI; m = m + 1) begin
      if (gnt[m]) begin
        sel_drop = sel_drop | hd_drop[m];
        sel_own  = sel_own | own_ok[m];
        sel_addr = sel_addr | hd_addr[m*ADDR_W+:ADDR_W];
        sel_len  = sel_len | hd_len[m*LEN_W+:LEN_W];
        sel_ch   = sel_ch | hd_ch[m*CH_W+:CH_W];
        sel_tag  = sel_tag | hd_tag[m*TAG_W+:TAG_W];
        sel_tagv = sel_tagv | hd_tagv[m];
        sel_id   = sel_id | m[ID_W-1:0];
        sel_qos  = sel_qos | cli_qos[m*QOS_W+:QOS_W];
      end
    end
  end

  assign sel_sh_take = grant && !sel_drop && !sel_own;

  fv_skid #(
    .WIDTH(AW_W)
  ) u_aw_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (grant && !sel_drop),
    .in_ready (aw_in_ready),
    .in_data  ({sel_qos, sel_id, sel_len, sel_addr}),
    .out_valid(aw_valid),
    .out_ready(aw_ready),
    .out_data (aw_data)
  );

  // ---------------------------------------------------------------- slot pools
  assign ret_sh  = |(ret_valid & ~ret_own);
  assign ret_rec = |(ret_valid & ret_own & REC_MASK);
  assign ret_bs  = |(ret_valid & ret_own & BS_MASK);

  fv_credit #(
    .MAX    (RSV_SH),
    .COUNT_W(CNT_W)
  ) u_slots_shared (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (sel_sh_take),
    .cr_return(ret_sh),
    .cr_avail (sh_avail),
    .cr_count (slots_shared)
  );

  fv_credit #(
    .MAX    (RSV_REC),
    .COUNT_W(CNT_W)
  ) u_slots_rec (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (grant && !sel_drop && sel_own && ((gnt & REC_MASK) != {NCLI{1'b0}})),
    .cr_return(ret_rec),
    .cr_avail (rec_avail),
    .cr_count (slots_rec)
  );

  fv_credit #(
    .MAX    (RSV_BS),
    .COUNT_W(CNT_W)
  ) u_slots_bs (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (grant && !sel_drop && sel_own && ((gnt & BS_MASK) != {NCLI{1'b0}})),
    .cr_return(ret_bs),
    .cr_avail (bs_avail),
    .cr_count (slots_bs)
  );

  // ---------------------------------------------------------------- data phase
  wire              w_in_ready;  // W skid register free
  reg               sel_w_valid;  // owner's beat (one-hot multiplexer)
  reg  [DATA_W-1:0] sel_w_data;
  reg  [STRB_W-1:0] sel_w_strb;
  wire              beat;  // the owner's beat is taken at this edge
  wire              beat_last;  // it is the burst's final beat

  always @(*) begin
    sel_w_valid = 1'b0;
    sel_w_data  = {DATA_W{1'b0}};
    sel_w_strb  = {STRB_W{1'b0}};
    for (n = 0; n < NCLI; n = n + 1) begin
      if (wr_owner_q[n]) begin
        sel_w_valid = sel_w_valid | cli_w_valid[n];
        sel_w_data  = sel_w_data | cli_w_data[n*DATA_W+:DATA_W];
        sel_w_strb  = sel_w_strb | cli_w_strb[n*STRB_W+:STRB_W];
      end
    end
  end

  // Ready depends on registers only: the owner, the burst kind and the W register.
  assign cli_w_ready = wr_owner_q & {NCLI{wr_busy_q && (push_drop || w_in_ready)}};
  assign beat        = wr_busy_q && sel_w_valid && (push_drop || w_in_ready);
  assign beat_last   = (wr_cnt_q == wr_len_q);
  assign push        = wr_owner_q & {NCLI{beat && beat_last}};

  fv_skid #(
    .WIDTH(W_W)
  ) u_w_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat && !push_drop),
    .in_ready (w_in_ready),
    .in_data  ({beat_last, sel_w_strb & {STRB_W{!drain}}, sel_w_data}),
    .out_valid(w_valid),
    .out_ready(w_ready),
    .out_data (w_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q  <= 1'b0;
      wr_owner_q <= {NCLI{1'b0}};
    end else if (grant) begin
      wr_busy_q  <= 1'b1;
      wr_owner_q <= gnt;
    end else if (beat && beat_last) begin
      wr_busy_q  <= 1'b0;
      wr_owner_q <= {NCLI{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cnt_q <= {LEN_W{1'b0}};
    end else if (grant) begin
      wr_cnt_q <= {LEN_W{1'b0}};
    end else if (beat) begin
      wr_cnt_q <= wr_cnt_q + 1'b1;
    end
  end

  // Burst kind and slot pool: control state, reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_drop <= 1'b0;
      push_own  <= 1'b0;
    end else if (grant) begin
      push_drop <= sel_drop;
      push_own  <= sel_own;
    end
  end

  // Burst description, held for the order-queue push (datapath, loaded at the grant).
  always @(posedge clk) begin
    if (grant) begin
      wr_len_q  <= sel_len;
      push_addr <= sel_addr;
      push_ch   <= sel_ch;
      push_tag  <= sel_tag;
      push_tagv <= sel_tagv;
    end
  end

  // Regulator charge of the issued (AXI) request, one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_valid_q <= 1'b0;
    end else begin
      chg_valid_q <= grant && !sel_drop;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      chg_ch_q  <= sel_ch;
      chg_len_q <= sel_len;
    end
  end

endmodule
