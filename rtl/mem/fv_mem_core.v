// fv_mem_core: core-domain side of the memory port.
// Function: one fv_mem_rd_cli per read client and one fv_mem_wr_cli per write client (client
//   number = AXI ID, RD_MASK and WR_MASK select them), the read arbiter fv_mem_rd_arb, the
//   write arbiter and data path fv_mem_wr, the token buckets fv_mem_regul and the error
//   reports fv_mem_err. Read data from the R crossing FIFO is taken every cycle (return
//   buffers are reserved at issue) and written into the buffer of its ID; write responses
//   from the B crossing FIFO are taken while their client's oldest burst waits for one.
// Latency: client AR/AW transfer to the crossing FIFO write 2 edges (client skid, AR/AW
//   register); R FIFO beat visible to client r_valid 3 edges; B FIFO response to b_valid 1.
// Handshakes: packed client streams as in fv_mem_port; FIFO sides valid/ready.
module fv_mem_core #(
  parameter integer            NCLI       = 11,       // client numbers
  parameter         [NCLI-1:0] RD_MASK    = 11'h29F,  // clients with a read port
  parameter         [NCLI-1:0] WR_MASK    = 11'h5E1,  // clients with a write port
  parameter         [NCLI-1:0] REC_MASK   = 11'h040,  // reconstruction write pool
  parameter         [NCLI-1:0] BS_MASK    = 11'h500,  // bitstream write pool
  parameter integer            RBUF_BEATS = 32,       // return buffer per read client
  parameter integer            RBUF_SRC   = 64,       // return buffer of client SRC_ID
  parameter integer            RBUF_FILL  = 64,       // return buffer of client FILL_ID
  parameter integer            RBUF_CF    = 128,      // return buffer of client CF_ID
  parameter integer            SRC_ID     = 1,        // source-fetch client number
  parameter integer            FILL_ID    = 2,        // belt-fill client number
  parameter integer            CF_ID      = 3,        // chroma-fetch client number
  parameter integer            ORD_DEPTH  = 8,        // bursts in flight per client
  parameter integer            ADDR_W     = 40,
  parameter integer            DATA_W     = 128,
  parameter integer            LEN_W      = 5,
  parameter integer            CH_W       = 3,
  parameter integer            NUM_CH     = 8,
  parameter integer            TAG_N      = 4,
  parameter integer            TAG_W      = 2,
  parameter integer            ID_W       = 4,
  parameter integer            CLI_W      = 4,
  parameter integer            RSP_W      = 2,
  parameter integer            QOS_W      = 4,
  parameter integer            MAX_RD_OUT = 32,
  parameter integer            MAX_WR_OUT = 16,
  parameter integer            RSV_REC    = 4,
  parameter integer            RSV_BS     = 4,
  parameter integer            RATE_W     = 16,
  parameter integer            DEPTH_W    = 24,
  parameter integer            LOST_W     = 8
) (
  // Clock and reset
  input wire clk,  // core clock
  input wire rst_n,  // core reset, active low, asynchronous
  // Abort and channel registers (sch)
  input wire [TAG_N-1:0] sch_abort,
  input wire [TAG_N-1:0] sch_tag_vld,  // frame-parameter table entry in use
  input wire sch_drain,  // soft-reset drain
  input wire [NUM_CH*QOS_W-1:0] sch_reg_qos,
  input wire [NUM_CH*RATE_W-1:0] sch_reg_rate,
  input wire [NUM_CH*DEPTH_W-1:0] sch_reg_depth,
  input wire [NUM_CH-1:0] sch_reg_depth_wr,
  // Client read requests, element i at [i * W +: W]
  input wire [NCLI-1:0] ar_valid,
  output wire [NCLI-1:0] ar_ready,
  input wire [NCLI*ADDR_W-1:0] ar_addr,
  input wire [NCLI*LEN_W-1:0] ar_len,
  input wire [NCLI*CH_W-1:0] ar_ch,
  input wire [NCLI*TAG_W-1:0] ar_tag,
  input wire [NCLI-1:0] ar_tagv,
  // Client read data
  output wire [NCLI-1:0] r_valid,
  input wire [NCLI-1:0] r_ready,
  output wire [NCLI*DATA_W-1:0] r_data,
  output wire [NCLI-1:0] r_last,
  output wire [NCLI*RSP_W-1:0] r_resp,
  // Client write requests
  input wire [NCLI-1:0] aw_valid,
  output wire [NCLI-1:0] aw_ready,
  input wire [NCLI*ADDR_W-1:0] aw_addr,
  input wire [NCLI*LEN_W-1:0] aw_len,
  input wire [NCLI*CH_W-1:0] aw_ch,
  input wire [NCLI*TAG_W-1:0] aw_tag,
  input wire [NCLI-1:0] aw_tagv,
  // Client write data
  input wire [NCLI-1:0] w_valid,
  output wire [NCLI-1:0] w_ready,
  input wire [NCLI*DATA_W-1:0] w_data,
  input wire [NCLI*DATA_W/8-1:0] w_strb,
  // Client write responses
  output wire [NCLI-1:0] b_valid,
  output wire [NCLI*RSP_W-1:0] b_resp,
  // Error reports
  output wire err_valid,
  input wire err_ready,
  output wire [CLI_W-1:0] err_cli,
  output wire [CH_W-1:0] err_ch,
  output wire [TAG_W-1:0] err_tag,
  output wire err_tagv,
  output wire err_wr,
  output wire [RSP_W-1:0] err_resp,
  output wire [ADDR_W-1:0] err_addr,
  output wire [LOST_W-1:0] err_merged,
  // Status
  output reg idle,  // nothing queued or outstanding
  // Crossing FIFOs, core sides
  output wire arq_valid,  // AR: {qos, id, len, addr}
  input wire arq_ready,
  output wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] arq_data,
  output wire awq_valid,  // AW: {qos, id, len, addr}
  input wire awq_ready,
  output wire [QOS_W+ID_W+LEN_W+ADDR_W-1:0] awq_data,
  output wire wq_valid,  // W: {last, strb, data}
  input wire wq_ready,
  output wire [1+DATA_W/8+DATA_W-1:0] wq_data,
  input wire rq_valid,  // R: {id, resp, last, data}
  output wire rq_ready,
  input wire [ID_W+RSP_W+1+DATA_W-1:0] rq_data,
  input wire bq_valid,  // B: {id, resp}
  output wire bq_ready,
  input wire [ID_W+RSP_W-1:0] bq_data
);

  localparam integer RD_CNT_W = $clog2(MAX_RD_OUT + 1);
  localparam integer WR_CNT_W = $clog2(MAX_WR_OUT + 1);
  localparam integer BEAT_LG = $clog2(DATA_W / 8);
  localparam [31:0] NCLI_U32 = NCLI;
  localparam [ID_W:0] NCLI_ID = NCLI_U32[ID_W:0];  // first number that is not a client

  // ---------------------------------------------------------------- shared nets
  wire [     NUM_CH-1:0] reg_ok_rd;  // channel may issue a read
  wire [     NUM_CH-1:0] reg_ok_wr;  // channel may issue a write
  wire [       NCLI-1:0] rd_req;  // eligible read per client
  wire [NCLI*ADDR_W-1:0] rd_req_addr;
  wire [ NCLI*LEN_W-1:0] rd_req_len;
  wire [  NCLI*CH_W-1:0] rd_req_ch;
  wire [       NCLI-1:0] rd_gnt;
  wire [       NCLI-1:0] rin_valid;  // read beat for client i
  wire [     DATA_W-1:0] rin_data;
  wire [      RSP_W-1:0] rin_resp;
  wire                   rin_last;
  wire [       ID_W-1:0] rin_id;
  wire                   rd_done;  // a read burst's last beat arrived
  wire [   RD_CNT_W-1:0] rd_slots;
  wire                   rd_chg_valid;
  wire [       CH_W-1:0] rd_chg_ch;
  wire [      LEN_W-1:0] rd_chg_len;
  wire [       NCLI-1:0] r_err_valid;
  wire [ NCLI*RSP_W-1:0] r_err_resp;
  wire [NCLI*ADDR_W-1:0] r_err_addr;
  wire [  NCLI*CH_W-1:0] r_err_ch;
  wire [ NCLI*TAG_W-1:0] r_err_tag;
  wire [       NCLI-1:0] r_err_tagv;
  wire [       NCLI-1:0] wh_valid;  // oldest write request per client
  wire [       NCLI-1:0] wh_drop;
  wire [NCLI*ADDR_W-1:0] wh_addr;
  wire [ NCLI*LEN_W-1:0] wh_len;
  wire [  NCLI*CH_W-1:0] wh_ch;
  wire [ NCLI*TAG_W-1:0] wh_tag;
  wire [       NCLI-1:0] wh_tagv;
  wire [       NCLI-1:0] wh_oq_ready;
  wire [       NCLI-1:0] wr_take;
  wire [       NCLI-1:0] wr_push;
  wire                   push_drop;
  wire                   push_own;
  wire [     ADDR_W-1:0] push_addr;
  wire [       CH_W-1:0] push_ch;
  wire [      TAG_W-1:0] push_tag;
  wire                   push_tagv;
  wire [       NCLI-1:0] head_axi;  // client's oldest write waits for a response
  wire [       NCLI-1:0] bin_valid;  // response for client i
  wire [      RSP_W-1:0] bin_resp;
  wire [       ID_W-1:0] bin_id;
  wire [       NCLI-1:0] ret_valid;
  wire [       NCLI-1:0] ret_own;
  wire [   WR_CNT_W-1:0] slots_shared;
  wire [   WR_CNT_W-1:0] slots_rec;
  wire [   WR_CNT_W-1:0] slots_bs;
  wire                   wr_chg_valid;
  wire [       CH_W-1:0] wr_chg_ch;
  wire [      LEN_W-1:0] wr_chg_len;
  wire [       NCLI-1:0] w_err_valid;
  wire [ NCLI*RSP_W-1:0] w_err_resp;
  wire [NCLI*ADDR_W-1:0] w_err_addr;
  wire [  NCLI*CH_W-1:0] w_err_ch;
  wire [ NCLI*TAG_W-1:0] w_err_tag;
  wire [       NCLI-1:0] w_err_tagv;
  wire [       NCLI-1:0] rd_idle;  // client's read side holds nothing
  wire [       NCLI-1:0] wr_idle;  // client's write side holds nothing
  wire                   wr_busy;  // a write burst is in its data phase


  // ---------------------------------------------------------------- read and write routing
  // R: every beat is taken; its ID selects the client. B: taken when its client's oldest
  // burst waits for an AXI response (a local response at the head goes first, one cycle).
  assign {rin_id, rin_resp, rin_last, rin_data} = rq_data;
  assign rq_ready = 1'b1;
  assign rd_done = rq_valid && rin_last;
  assign {bin_id, bin_resp} = bq_data;
  assign bq_ready = ({1'b0, bin_id} < NCLI_ID) ? (head_axi[bin_id] || !WR_MASK[bin_id]) : 1'b1;

  // ---------------------------------------------------------------- per-client logic
  genvar k;
  generate
    for (k = 0; k < NCLI; k = k + 1) begin : g_cli
      assign rin_valid[k] = rq_valid && (rin_id == k[ID_W-1:0]);
      assign bin_valid[k] = bq_valid && (bin_id == k[ID_W-1:0]) && head_axi[k];

      if (RD_MASK[k]) begin : g_rd
        localparam integer RBUF_K = (k == SRC_ID) ? RBUF_SRC : (k == FILL_ID) ? RBUF_FILL :
            (k == CF_ID) ? RBUF_CF : RBUF_BEATS;
        fv_mem_rd_cli #(
          .ADDR_W    (ADDR_W),
          .LEN_W     (LEN_W),
          .CH_W      (CH_W),
          .NUM_CH    (NUM_CH),
          .TAG_N     (TAG_N),
          .TAG_W     (TAG_W),
          .DATA_W    (DATA_W),
          .RSP_W     (RSP_W),
          .RBUF_BEATS(RBUF_K),
          .ORD_DEPTH (ORD_DEPTH)
        ) u_rd_cli (
          .clk         (clk),
          .rst_n       (rst_n),
          .cli_ar_valid(ar_valid[k]),
          .cli_ar_ready(ar_ready[k]),
          .cli_ar_addr (ar_addr[k*ADDR_W+:ADDR_W]),
          .cli_ar_len  (ar_len[k*LEN_W+:LEN_W]),
          .cli_ar_ch   (ar_ch[k*CH_W+:CH_W]),
          .cli_ar_tag  (ar_tag[k*TAG_W+:TAG_W]),
          .cli_ar_tagv (ar_tagv[k]),
          .sch_abort   (sch_abort),
          .drain       (sch_drain),
          .reg_ok      (reg_ok_rd),
          .arb_req     (rd_req[k]),
          .arb_addr    (rd_req_addr[k*ADDR_W+:ADDR_W]),
          .arb_len     (rd_req_len[k*LEN_W+:LEN_W]),
          .arb_ch      (rd_req_ch[k*CH_W+:CH_W]),
          .arb_gnt     (rd_gnt[k]),
          .rin_valid   (rin_valid[k]),
          .rin_data    (rin_data),
          .rin_resp    (rin_resp),
          .rin_last    (rin_last),
          .err_valid   (r_err_valid[k]),
          .err_resp    (r_err_resp[k*RSP_W+:RSP_W]),
          .err_addr    (r_err_addr[k*ADDR_W+:ADDR_W]),
          .err_ch      (r_err_ch[k*CH_W+:CH_W]),
          .err_tag     (r_err_tag[k*TAG_W+:TAG_W]),
          .err_tagv    (r_err_tagv[k]),
          .cli_r_valid (r_valid[k]),
          .cli_r_ready (r_ready[k]),
          .cli_r_data  (r_data[k*DATA_W+:DATA_W]),
          .cli_r_last  (r_last[k]),
          .cli_r_resp  (r_resp[k*RSP_W+:RSP_W]),
          .idle        (rd_idle[k])
        );
      end else begin : g_no_rd
        assign ar_ready[k]                   = 1'b0;
        assign rd_req[k]                     = 1'b0;
        assign rd_req_addr[k*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign rd_req_len[k*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
        assign rd_req_ch[k*CH_W+:CH_W]       = {CH_W{1'b0}};
        assign r_err_valid[k]                = 1'b0;
        assign r_err_resp[k*RSP_W+:RSP_W]    = {RSP_W{1'b0}};
        assign r_err_addr[k*ADDR_W+:ADDR_W]  = {ADDR_W{1'b0}};
        assign r_err_ch[k*CH_W+:CH_W]        = {CH_W{1'b0}};
        assign r_err_tag[k*TAG_W+:TAG_W]     = {TAG_W{1'b0}};
        assign r_err_tagv[k]                 = 1'b0;
        assign r_valid[k]                    = 1'b0;
        assign r_data[k*DATA_W+:DATA_W]      = {DATA_W{1'b0}};
        assign r_last[k]                     = 1'b0;
        assign r_resp[k*RSP_W+:RSP_W]        = {RSP_W{1'b0}};
        assign rd_idle[k]                    = 1'b1;
        // Inputs of a client number without a read port (tied off in fv_mem_port).
        wire no_rd_unused = &{1'b0, ar_valid[k], ar_addr[k*ADDR_W+:ADDR_W],
                              ar_len[k*LEN_W+:LEN_W], ar_ch[k*CH_W+:CH_W],
                              ar_tag[k*TAG_W+:TAG_W], ar_tagv[k], r_ready[k], rd_gnt[k],
                              rin_valid[k], 1'b0};
      end

      if (WR_MASK[k]) begin : g_wr
        fv_mem_wr_cli #(
          .ADDR_W   (ADDR_W),
          .LEN_W    (LEN_W),
          .CH_W     (CH_W),
          .TAG_N    (TAG_N),
          .TAG_W    (TAG_W),
          .RSP_W    (RSP_W),
          .ORD_DEPTH(ORD_DEPTH)
        ) u_wr_cli (
          .clk         (clk),
          .rst_n       (rst_n),
          .cli_aw_valid(aw_valid[k]),
          .cli_aw_ready(aw_ready[k]),
          .cli_aw_addr (aw_addr[k*ADDR_W+:ADDR_W]),
          .cli_aw_len  (aw_len[k*LEN_W+:LEN_W]),
          .cli_aw_ch   (aw_ch[k*CH_W+:CH_W]),
          .cli_aw_tag  (aw_tag[k*TAG_W+:TAG_W]),
          .cli_aw_tagv (aw_tagv[k]),
          .sch_abort   (sch_abort),
          .drain       (sch_drain),
          .hd_valid    (wh_valid[k]),
          .hd_drop     (wh_drop[k]),
          .hd_addr     (wh_addr[k*ADDR_W+:ADDR_W]),
          .hd_len      (wh_len[k*LEN_W+:LEN_W]),
          .hd_ch       (wh_ch[k*CH_W+:CH_W]),
          .hd_tag      (wh_tag[k*TAG_W+:TAG_W]),
          .hd_tagv     (wh_tagv[k]),
          .oq_ready    (wh_oq_ready[k]),
          .take        (wr_take[k]),
          .push        (wr_push[k]),
          .push_drop   (push_drop),
          .push_own    (push_own),
          .push_addr   (push_addr),
          .push_ch     (push_ch),
          .push_tag    (push_tag),
          .push_tagv   (push_tagv),
          .head_axi    (head_axi[k]),
          .bin_valid   (bin_valid[k]),
          .bin_resp    (bin_resp),
          .ret_valid   (ret_valid[k]),
          .ret_own     (ret_own[k]),
          .err_valid   (w_err_valid[k]),
          .err_resp    (w_err_resp[k*RSP_W+:RSP_W]),
          .err_addr    (w_err_addr[k*ADDR_W+:ADDR_W]),
          .err_ch      (w_err_ch[k*CH_W+:CH_W]),
          .err_tag     (w_err_tag[k*TAG_W+:TAG_W]),
          .err_tagv    (w_err_tagv[k]),
          .cli_b_valid (b_valid[k]),
          .cli_b_resp  (b_resp[k*RSP_W+:RSP_W]),
          .idle        (wr_idle[k])
        );
      end else begin : g_no_wr
        assign aw_ready[k]                  = 1'b0;
        assign wh_valid[k]                  = 1'b0;
        assign wh_drop[k]                   = 1'b0;
        assign wh_addr[k*ADDR_W+:ADDR_W]    = {ADDR_W{1'b0}};
        assign wh_len[k*LEN_W+:LEN_W]       = {LEN_W{1'b0}};
        assign wh_ch[k*CH_W+:CH_W]          = {CH_W{1'b0}};
        assign wh_tag[k*TAG_W+:TAG_W]       = {TAG_W{1'b0}};
        assign wh_tagv[k]                   = 1'b0;
        assign wh_oq_ready[k]               = 1'b0;
        assign head_axi[k]                  = 1'b0;
        assign ret_valid[k]                 = 1'b0;
        assign ret_own[k]                   = 1'b0;
        assign w_err_valid[k]               = 1'b0;
        assign w_err_resp[k*RSP_W+:RSP_W]   = {RSP_W{1'b0}};
        assign w_err_addr[k*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
        assign w_err_ch[k*CH_W+:CH_W]       = {CH_W{1'b0}};
        assign w_err_tag[k*TAG_W+:TAG_W]    = {TAG_W{1'b0}};
        assign w_err_tagv[k]                = 1'b0;
        assign b_valid[k]                   = 1'b0;
        assign b_resp[k*RSP_W+:RSP_W]       = {RSP_W{1'b0}};
        assign wr_idle[k]                   = 1'b1;
        // Inputs of a client number without a write port (tied off in fv_mem_port).
        wire no_wr_unused = &{1'b0, aw_valid[k], aw_addr[k*ADDR_W+:ADDR_W],
                              aw_len[k*LEN_W+:LEN_W], aw_ch[k*CH_W+:CH_W],
                              aw_tag[k*TAG_W+:TAG_W], aw_tagv[k], wr_take[k], wr_push[k],
                              bin_valid[k], 1'b0};
      end
    end
  endgenerate

  // ---------------------------------------------------------------- arbiters
  fv_mem_rd_arb #(
    .NCLI      (NCLI),
    .ADDR_W    (ADDR_W),
    .LEN_W     (LEN_W),
    .CH_W      (CH_W),
    .NUM_CH    (NUM_CH),
    .QOS_W     (QOS_W),
    .ID_W      (ID_W),
    .MAX_RD_OUT(MAX_RD_OUT),
    .CNT_W     (RD_CNT_W)
  ) u_rd_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (rd_req),
    .req_addr   (rd_req_addr),
    .req_len    (rd_req_len),
    .req_ch     (rd_req_ch),
    .gnt        (rd_gnt),
    .sch_reg_qos(sch_reg_qos),
    .ar_valid   (arq_valid),
    .ar_ready   (arq_ready),
    .ar_data    (arq_data),
    .rd_done    (rd_done),
    .rd_slots   (rd_slots),
    .chg_valid_q(rd_chg_valid),
    .chg_ch_q   (rd_chg_ch),
    .chg_len_q  (rd_chg_len)
  );

  fv_mem_wr #(
    .NCLI      (NCLI),
    .REC_MASK  (REC_MASK),
    .BS_MASK   (BS_MASK),
    .ADDR_W    (ADDR_W),
    .LEN_W     (LEN_W),
    .CH_W      (CH_W),
    .TAG_W     (TAG_W),
    .NUM_CH    (NUM_CH),
    .DATA_W    (DATA_W),
    .QOS_W     (QOS_W),
    .ID_W      (ID_W),
    .MAX_WR_OUT(MAX_WR_OUT),
    .RSV_REC   (RSV_REC),
    .RSV_BS    (RSV_BS),
    .CNT_W     (WR_CNT_W)
  ) u_wr (
    .clk         (clk),
    .rst_n       (rst_n),
    .hd_valid    (wh_valid),
    .hd_drop     (wh_drop),
    .hd_addr     (wh_addr),
    .hd_len      (wh_len),
    .hd_ch       (wh_ch),
    .hd_tag      (wh_tag),
    .hd_tagv     (wh_tagv),
    .oq_ready    (wh_oq_ready),
    .drain       (sch_drain),
    .take        (wr_take),
    .push        (wr_push),
    .push_drop   (push_drop),
    .push_own    (push_own),
    .push_addr   (push_addr),
    .push_ch     (push_ch),
    .push_tag    (push_tag),
    .push_tagv   (push_tagv),
    .cli_w_valid (w_valid & WR_MASK),
    .cli_w_ready (w_ready),
    .cli_w_data  (w_data),
    .cli_w_strb  (w_strb),
    .reg_ok      (reg_ok_wr),
    .sch_reg_qos (sch_reg_qos),
    .ret_valid   (ret_valid),
    .ret_own     (ret_own),
    .aw_valid    (awq_valid),
    .aw_ready    (awq_ready),
    .aw_data     (awq_data),
    .w_valid     (wq_valid),
    .w_ready     (wq_ready),
    .w_data      (wq_data),
    .slots_shared(slots_shared),
    .slots_rec   (slots_rec),
    .slots_bs    (slots_bs),
    .busy        (wr_busy),
    .chg_valid_q (wr_chg_valid),
    .chg_ch_q    (wr_chg_ch),
    .chg_len_q   (wr_chg_len)
  );

  // ---------------------------------------------------------------- regulators, errors
  fv_mem_regul #(
    .NUM_CH (NUM_CH),
    .CH_W   (CH_W),
    .LEN_W  (LEN_W),
    .BEAT_LG(BEAT_LG),
    .RATE_W (RATE_W),
    .DEPTH_W(DEPTH_W)
  ) u_regul (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_reg_rate    (sch_reg_rate),
    .sch_reg_depth   (sch_reg_depth),
    .sch_reg_depth_wr(sch_reg_depth_wr),
    .rd_chg_valid    (rd_chg_valid),
    .rd_chg_ch       (rd_chg_ch),
    .rd_chg_len      (rd_chg_len),
    .wr_chg_valid    (wr_chg_valid),
    .wr_chg_ch       (wr_chg_ch),
    .wr_chg_len      (wr_chg_len),
    .reg_ok_rd       (reg_ok_rd),
    .reg_ok_wr       (reg_ok_wr)
  );

  fv_mem_err #(
    .NCLI  (NCLI),
    .CLI_W (CLI_W),
    .ADDR_W(ADDR_W),
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .TAG_N (TAG_N),
    .TAG_W (TAG_W),
    .RSP_W (RSP_W),
    .LOST_W(LOST_W)
  ) u_err (
    .clk        (clk),
    .rst_n      (rst_n),
    .tag_vld    (sch_tag_vld),
    .r_err_valid(r_err_valid),
    .r_err_resp (r_err_resp),
    .r_err_addr (r_err_addr),
    .r_err_ch   (r_err_ch),
    .r_err_tag  (r_err_tag),
    .r_err_tagv (r_err_tagv),
    .w_err_valid(w_err_valid),
    .w_err_resp (w_err_resp),
    .w_err_addr (w_err_addr),
    .w_err_ch   (w_err_ch),
    .w_err_tag  (w_err_tag),
    .w_err_tagv (w_err_tagv),
    .err_valid  (err_valid),
    .err_ready  (err_ready),
    .err_cli    (err_cli),
    .err_ch     (err_ch),
    .err_tag    (err_tag),
    .err_tagv   (err_tagv),
    .err_wr     (err_wr),
    .err_resp   (err_resp),
    .err_addr   (err_addr),
    .err_merged (err_merged)
  );

  // Idle: every client queue is empty, no write burst is in its data phase and every read and
  // write slot has returned (so no AXI transaction is outstanding and the crossing FIFOs hold
  // no request, data or response). Registered, for the soft-reset sequence of sch.
  localparam [31:0] RD_ALL_U32 = MAX_RD_OUT;
  localparam [31:0] SH_ALL_U32 = MAX_WR_OUT - RSV_REC - RSV_BS;
  localparam [31:0] REC_ALL_U32 = RSV_REC;
  localparam [31:0] BS_ALL_U32 = RSV_BS;
  localparam [RD_CNT_W-1:0] RD_SLOTS_ALL = RD_ALL_U32[RD_CNT_W-1:0];
  localparam [WR_CNT_W-1:0] SH_SLOTS_ALL = SH_ALL_U32[WR_CNT_W-1:0];
  localparam [WR_CNT_W-1:0] REC_SLOTS_ALL = REC_ALL_U32[WR_CNT_W-1:0];
  localparam [WR_CNT_W-1:0] BS_SLOTS_ALL = BS_ALL_U32[WR_CNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (&rd_idle) && (&wr_idle) && !wr_busy && !rq_valid && !bq_valid &&
              (rd_slots == RD_SLOTS_ALL) && (slots_shared == SH_SLOTS_ALL) &&
              (slots_rec == REC_SLOTS_ALL) && (slots_bs == BS_SLOTS_ALL);
    end
  end

  // Status counts are read by the bound checker only.

endmodule
