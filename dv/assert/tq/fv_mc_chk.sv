// fv_mc_chk: bound checker of fv_mc: the observed md header capture, the belt read port, the
// CFETCH client, the lease release, and the mc to tq handoff with buffer ownership per half
// and md's chroma reads (doc/interfaces.rst, Stage handoff, Belt read ports, Memory-port client
// interface; doc/mc.rst).
module fv_mc_chk #(
  parameter int               MBH_W    = 8,
  parameter int               BRQ_W    = 8,
  parameter int               MRQ_W    = 8,
  parameter int               ADDR_W   = 40,
  parameter int               LEN_W    = 5,
  parameter int               BEAT_B   = 16,
  parameter int               CLI_LSB  = 0,
  parameter int               CLI_W    = 4,
  parameter logic [CLI_W-1:0] CLI      = 3,
  parameter int               TAGV_LSB = 0,
  parameter int               REFS_W   = 16,
  parameter int               CRQ_W    = 8
) (
  input logic              clk,
  input logic              rst_n,
  // md header capture (internal signals of fv_mc)
  input logic              md_tq_hdr_valid,
  input logic              md_tq_hdr_ready,
  input logic              cp_take,
  input logic              cp_inter,
  input logic [REFS_W-1:0] cp_ref,
  input logic              lq_in_ready,
  input logic              fq_in_ready,
  input logic              hq_in_ready,
  input logic              lr_start,
  input logic              oh_in_ready,
  // belt block reads and lease release
  input logic              brd_valid,
  input logic              brd_ready,
  input logic [ BRQ_W-1:0] brd_data,
  input logic              brd_rvalid,
  input logic [       3:0] brd_out,
  input logic              rel_valid,
  // CFETCH client
  input logic              ar_valid,
  input logic              ar_ready,
  input logic [ MRQ_W-1:0] ar_data,
  input logic              r_valid,
  input logic              r_ready,
  input logic              r_route,
  // mc to tq handoff
  input logic              mc_tq_wr_en,
  input logic              mc_tq_wr_half,
  input logic              mc_tq_hdr_valid,
  input logic              mc_tq_hdr_ready,
  input logic [ MBH_W-1:0] mc_tq_hdr_data,
  input logic              mc_tq_rel,
  // md's chroma reads
  input logic              crd_valid,
  input logic              crd_ready,
  input logic [ CRQ_W-1:0] crd_data,
  input logic              crd_rvalid
);

  // Producer-side ownership model of the mc to tq handoff: write half wh (toggles at each
  // header transfer), consumer's oldest half rh (toggles at each release), own[h]
  logic       wh_q;
  logic       rh_q;
  logic [1:0] own_q;
  wire        hfire = mc_tq_hdr_valid && mc_tq_hdr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wh_q  <= 1'b0;
      rh_q  <= 1'b0;
      own_q <= '0;
    end else begin
      if (hfire) wh_q <= !wh_q;
      if (mc_tq_rel) rh_q <= !rh_q;
      for (int h = 0; h < 2; h++) begin
        if (hfire && (wh_q == h[0])) own_q[h] <= 1'b1;
        else if (mc_tq_rel && (rh_q == h[0])) own_q[h] <= 1'b0;
      end
    end
  end

  // Response beats owed to md: nine per accepted chroma read
  logic [7:0] crd_owed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_owed_q <= '0;
    end else begin
      crd_owed_q <= crd_owed_q + ((crd_valid && crd_ready) ? 8'd9 : 8'd0) - {7'd0, crd_rvalid};
    end
  end

  wire [ADDR_W-1:0] ar_addr = ar_data[ADDR_W-1:0];
  wire [ LEN_W-1:0] ar_len = ar_data[ADDR_W+:LEN_W];
  localparam int LB = $clog2(BEAT_B);
  // The request carries the client's ID and a frame tag
  wire  ar_cli_ok = (ar_data[CLI_LSB+:CLI_W] == CLI) && ar_data[TAGV_LSB];

  // Every quadrant of an inter MB predicts from at least one list
  logic quad_ok;
  always_comb begin
    quad_ok = 1'b1;
    for (int q = 0; q < 4; q++) begin
      if ((cp_ref[4*q+:2] == 2'b11) && (cp_ref[4*q+2+:2] == 2'b11)) quad_ok = 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
    {
      md_tq_hdr_valid,
      md_tq_hdr_ready,
      brd_valid,
      brd_ready,
      brd_rvalid,
      rel_valid,
      ar_valid,
      ar_ready,
      r_valid,
      r_ready,
      mc_tq_wr_en,
      mc_tq_hdr_valid,
      mc_tq_hdr_ready,
      mc_tq_rel,
      crd_valid,
      crd_ready,
      crd_rvalid
    }
  ));

  // Streams: valid and data held until the transfer
  a_brd_hold :
  assert property (brd_valid && !brd_ready |=> brd_valid && $stable(brd_data));
  a_ar_hold :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_data));
  a_hdr_hold :
  assert property (mc_tq_hdr_valid && !mc_tq_hdr_ready |=> mc_tq_hdr_valid && $stable(
    mc_tq_hdr_data
  ));

  // Header capture: the queues always have room for an observed header, and the header queue
  // for a started MB; inter MBs have a list in every quadrant
  a_cap_room :
  assert property (cp_take |-> lq_in_ready && (!cp_inter || (fq_in_ready && hq_in_ready)));
  a_oh_room :
  assert property (lr_start |-> oh_in_ready);
  a_cap_quad :
  assert property (cp_take && cp_inter |-> quad_ok);

  // Belt reads: a response only for an outstanding request; the release only after every
  // response of the MB's reads
  a_brd_resp :
  assert property (brd_rvalid |-> (brd_out != 4'd0));
  a_rel_drained :
  assert property (rel_valid |-> (brd_out == 4'd0) && !brd_valid);

  // CFETCH: beat aligned, within 4 KB, the client's ID, frame-tagged; every beat has a route
  a_ar_align :
  assert property (ar_valid |-> (ar_addr[LB-1:0] == '0));
  a_ar_4k :
  assert property (ar_valid |-> (13'(ar_addr[11:0]) + ((13'(ar_len) + 13'd1) << LB) <= 13'd4096));
  a_ar_cli :
  assert property (ar_valid |-> ar_cli_ok);
  a_r_ready :
  assert property (r_ready);
  a_r_route :
  assert property (r_valid |-> r_route);

  // mc to tq: writes only the write half while tq does not own it, never while that half's
  // header is offered; releases only of owned halves
  a_wr_half :
  assert property (mc_tq_wr_en |-> (mc_tq_wr_half == wh_q) && !own_q[mc_tq_wr_half]);
  a_no_wr_hdr :
  assert property (mc_tq_hdr_valid |-> !(mc_tq_wr_en && (mc_tq_wr_half == wh_q)));
  a_hdr_free :
  assert property (mc_tq_hdr_valid |-> !own_q[wh_q]);
  a_crd_hold :
  assert property (crd_valid && !crd_ready |=> crd_valid && $stable(crd_data));
  a_crd_resp :
  assert property (crd_rvalid |-> (crd_owed_q != 8'd0));
  a_rel_owned :
  assert property (mc_tq_rel |-> own_q[rh_q]);

endmodule
