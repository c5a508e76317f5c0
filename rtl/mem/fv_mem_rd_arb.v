// fv_mem_rd_arb: read-request arbitration of the memory port (core domain).
// Function: round-robin (fv_arb_rr) over the eligible read requests of the clients, enabled
//   while a read slot is free (fv_credit of MAX_RD_OUT) and the AR register has room. The
//   granted request gets its channel's AxQOS and its client number as AXI ID and enters an
//   fv_skid in front of the AR crossing FIFO. A slot is taken at issue and returned when the
//   burst's last beat has arrived in the core domain (rd_done). The issued request's channel
//   and length are registered for the token-bucket regulator (chg_*).
// Latency: grant to ar_valid one cycle; chg_* one cycle after the issue edge.
// Throughput: one read request per cycle.
// Handshakes: req/gnt with the clients (gnt is the issue edge); ar_* valid/ready to the FIFO.
module fv_mem_rd_arb #(
  parameter integer NCLI       = 11,  // client numbers (AXI IDs 0 .. NCLI-1)
  parameter integer ADDR_W     = 40,  // byte address
  parameter integer LEN_W      = 5,   // burst length minus one
  parameter integer CH_W       = 3,   // channel index
  parameter integer NUM_CH     = 8,   // channels
  parameter integer QOS_W      = 4,   // AxQOS
  parameter integer ID_W       = 4,   // AXI ID
  parameter integer MAX_RD_OUT = 32,  // reads outstanding
  parameter integer CNT_W      = 6    // width of the slot count; holds MAX_RD_OUT
) (
  // Clock and reset
  input  wire                               clk,          // core clock
  input  wire                               rst_n,        // core reset, active low, asynchronous
  // Client requests, element i at [i * W +: W]
  input  wire [                   NCLI-1:0] req,          // eligible request per client
  input  wire [            NCLI*ADDR_W-1:0] req_addr,     // address
  input  wire [             NCLI*LEN_W-1:0] req_len,      // length minus one
  input  wire [              NCLI*CH_W-1:0] req_ch,       // channel
  output wire [                   NCLI-1:0] gnt,          // issued at this edge, one-hot or zero
  // Channel QoS (register outputs of sch)
  input  wire [           NUM_CH*QOS_W-1:0] sch_reg_qos,  // AxQOS per channel
  // AR record to the crossing FIFO: {qos, id, len, addr}
  output wire                               ar_valid,     // record offered
  input  wire                               ar_ready,     // FIFO accepts
  output wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] ar_data,      // record
  // Completion and status
  input  wire                               rd_done,      // a burst's last beat arrived
  output wire [                  CNT_W-1:0] rd_slots,     // read slots free
  // Regulator charge (registered)
  output reg                                chg_valid_q,  // a read was issued at the last edge
  output reg  [                   CH_W-1:0] chg_ch_q,     // its channel
  output reg  [                  LEN_W-1:0] chg_len_q     // its length minus one
);

  localparam integer AR_W = QOS_W + ID_W + LEN_W + ADDR_W;

  // Elaboration-time parameter checks
  generate
    if ((NCLI < 2) || (NCLI > (1 << ID_W))) begin : g_bad_ncli
      $error("fv_mem_rd_arb: NCLI must lie in 2 .. 2^ID_W");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  wire                     ar_in_ready;  // AR skid register free
  wire                     slot_avail;  // a read slot is free
  wire                     issue_ok;  // a request may be issued this cycle
  wire    [      NCLI-1:0] arb_req;  // requests presented to the arbiter
  wire                     issue;  // a request is issued at this edge
  reg     [    ADDR_W-1:0] sel_addr;  // granted request's fields (one-hot multiplexer)
  reg     [     LEN_W-1:0] sel_len;
  reg     [      CH_W-1:0] sel_ch;
  reg     [     QOS_W-1:0] sel_qos;
  reg     [      ID_W-1:0] sel_id;
  integer                  i;
  reg     [NCLI*QOS_W-1:0] cli_qos;  // AxQOS per client
  integer                  q;  // client loop, QoS
  integer                  j;

  assign issue_ok = ar_in_ready && slot_avail;
  assign arb_req  = req & {NCLI{issue_ok}};
  assign issue    = (gnt != {NCLI{1'b0}});

  fv_arb_rr #(
    .N(NCLI)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (arb_req),
    .arb_gnt (gnt),
    .arb_take(issue),
    .arb_lock(1'b0)
  );

  // One-hot multiplexer of the granted request; the QoS is looked up per client first so
  // that the channel decode runs in parallel with the arbiter.
  // AxQOS of each client's request: its channel's CH_QOS (runs in parallel with the arbiter).
  always @(*) begin
    for (q = 0; q < NCLI; q = q + 1) begin
      cli_qos[q*QOS_W+:QOS_W] = {QOS_W{1'b0}};
      for (j = 0; j < NUM_CH; j = j + 1) begin
        if (req_ch[q*CH_W+:CH_W] == j[CH_W-1:0]) begin
          cli_qos[q*QOS_W+:QOS_W] = sch_reg_qos[j*QOS_W+:QOS_W];
        end
      end
    end
  end

  always @(*) begin
    sel_addr = {ADDR_W{1'b0}};
    sel_len  = {LEN_W{1'b0}};
    sel_ch   = {CH_W{1'b0}};
    sel_qos  = {QOS_W{1'b0}};
    sel_id   = {ID_W{1'b0}};
    for (i = 0; i < NCLI; i = i + 1) begin
      if (gnt[i]) begin
        sel_addr = sel_addr | req_addr[i*ADDR_W+:ADDR_W];
        sel_len  = sel_len | req_len[i*LEN_W+:LEN_W];
        sel_ch   = sel_ch | req_ch[i*CH_W+:CH_W];
        sel_id   = sel_id | i[ID_W-1:0];
        sel_qos  = sel_qos | cli_qos[i*QOS_W+:QOS_W];
      end
    end
  end

  fv_skid #(
    .WIDTH(AR_W)
  ) u_ar_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue),
    .in_ready (ar_in_ready),
    .in_data  ({sel_qos, sel_id, sel_len, sel_addr}),
    .out_valid(ar_valid),
    .out_ready(ar_ready),
    .out_data (ar_data)
  );

  fv_credit #(
    .MAX    (MAX_RD_OUT),
    .COUNT_W(CNT_W)
  ) u_rd_slots (
    .clk      (clk),
    .rst_n    (rst_n),
    .cr_take  (issue),
    .cr_return(rd_done),
    .cr_avail (slot_avail),
    .cr_count (rd_slots)
  );

  // Regulator charge of the issued request, one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_valid_q <= 1'b0;
    end else begin
      chg_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      chg_ch_q  <= sel_ch;
      chg_len_q <= sel_len;
    end
  end

endmodule
