// fv_ime_tree: pipelined comparator tree over the NPE candidate keys of a cycle, and the running
//   best two of each list (doc/algorithms-me.rst, best two).
// Function: level 1 orders the keys in pairs, each further level merges two ordered pairs
//   (fv_ime_b2m), one level per pipeline stage, log2(NPE) levels; the final pair of the cycle is
//   merged into the running pair of its list. The first evaluation cycle of a window (ev_first)
//   replaces the running pair of its list instead, so no clear is needed between windows or MBs.
//   A list's BEST2 is the all-ones key only for a window of one candidate.
// Latency: side-band (ev, ev_list, ev_first, ev_last) is delayed by PE_LAT to meet the PE keys,
//   then log2(NPE) tree stages and one running-merge stage: best includes a cycle's candidates
//   PE_LAT + log2(NPE) + 1 cycles after its evaluation cycle, and fin pulses in the cycle they
//   become visible for the last evaluation cycle of a window.
// Handshakes: none. Reset: rst_n clears the side-band valids and fin; key registers load with
//   enables.
module fv_ime_tree #(
  parameter integer NPE    = 16,  // candidates per cycle, a power of two
  parameter integer LNPE   = 4,   // log2(NPE)
  parameter integer KW     = 57,  // key width
  parameter integer PE_LAT = 6    // PE pipeline latency
) (
  // Clock and reset
  input  wire              clk,       // clock
  input  wire              rst_n,     // reset, active low, asynchronous
  // Control from the scan controller (evaluation cycle)
  input  wire              ev,        // an evaluation cycle
  input  wire              ev_list,   // list of the evaluated line
  input  wire              ev_first,  // first evaluation cycle of the list's window
  input  wire              ev_last,   // last evaluation cycle of the list's window
  // Keys from the PEs, PE_LAT cycles after the evaluation cycle
  input  wire [NPE*KW-1:0] keys,      // key of PE p at [p KW +: KW]
  // Results
  output wire [  4*KW-1:0] best,      // element 2l + k: best (k = 0) and second (k = 1) of list l
  output wire              fin,       // pulse: the running pair of fin_list is final
  output wire              fin_list   // list whose window is complete
);

  localparam [KW-1:0] KEY_NONE = {KW{1'b1}};
  localparam integer SBN = PE_LAT + LNPE;  // side-band stages up to the running merge

  generate
    if ((1 << LNPE) != NPE || LNPE < 1 || PE_LAT < 1) begin : g_bad_par
      $error("fv_ime_tree: NPE must be 2^LNPE, LNPE and PE_LAT at least 1");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  // Side-band pipeline (control): stage s holds the values of the evaluation s + 1 cycles ago.
  reg [SBN-1:0] tr_sbv_q;  // valid
  reg [SBN-1:0] tr_sbl_q;  // list
  reg [SBN-1:0] tr_sbf_q;  // first of window
  reg [SBN-1:0] tr_sbe_q;  // last of window

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_sbv_q <= {SBN{1'b0}};
      tr_sbl_q <= {SBN{1'b0}};
      tr_sbf_q <= {SBN{1'b0}};
      tr_sbe_q <= {SBN{1'b0}};
    end else begin
      tr_sbv_q <= {tr_sbv_q[SBN-2:0], ev};
      tr_sbl_q <= {tr_sbl_q[SBN-2:0], ev_list};
      tr_sbf_q <= {tr_sbf_q[SBN-2:0], ev && ev_first};
      tr_sbe_q <= {tr_sbe_q[SBN-2:0], ev && ev_last};
    end
  end

  // Tree levels: level 0 is the PE keys as pairs (key, none); level lv holds NPE >> lv pairs.
  wire [NPE*KW-1:0] tr_p1[0:LNPE];  // first of each pair, pair i at [i KW +: KW]
  wire [NPE*KW-1:0] tr_p2[0:LNPE];  // second of each pair

  assign tr_p1[0] = keys;
  assign tr_p2[0] = {NPE{KEY_NONE}};

  genvar lv, i;
  generate
    for (lv = 1; lv <= LNPE; lv = lv + 1) begin : g_lv
      localparam integer NN = NPE >> lv;  // pairs at this level
      wire [NN*KW-1:0] m1;
      wire [NN*KW-1:0] m2;
      reg  [NN*KW-1:0] p1_q;
      reg  [NN*KW-1:0] p2_q;
      for (i = 0; i < NN; i = i + 1) begin : g_node
        fv_ime_b2m #(
          .KW(KW)
        ) u_merge (
          .a1(tr_p1[lv-1][(2*i)*KW+:KW]),
          .a2(tr_p2[lv-1][(2*i)*KW+:KW]),
          .b1(tr_p1[lv-1][(2*i+1)*KW+:KW]),
          .b2(tr_p2[lv-1][(2*i+1)*KW+:KW]),
          .m1(m1[i*KW+:KW]),
          .m2(m2[i*KW+:KW])
        );
      end
      // The stage loads when the level below holds a cycle's candidates.
      always @(posedge clk) begin
        if (tr_sbv_q[PE_LAT+lv-2]) begin
          p1_q <= m1;
          p2_q <= m2;
        end
      end
      if (NN < NPE) begin : g_pad
        assign tr_p1[lv] = {{(NPE - NN) {KEY_NONE}}, p1_q};
        assign tr_p2[lv] = {{(NPE - NN) {KEY_NONE}}, p2_q};
      end else begin : g_nopad
        assign tr_p1[lv] = p1_q;
        assign tr_p2[lv] = p2_q;
      end
    end
  endgenerate

  // Running best two per list: merged with the cycle's pair when the last tree level is valid;
  // the first cycle of a window merges with the empty pair.
  wire          tr_run_v = tr_sbv_q[SBN-1];
  wire          tr_run_l = tr_sbl_q[SBN-1];
  wire          tr_run_f = tr_sbf_q[SBN-1];
  reg  [KW-1:0] tr_r1_q                                         [0:1];  // running best per list
  reg  [KW-1:0] tr_r2_q                                         [0:1];  // running second per list
  wire [KW-1:0] tr_a1 = tr_run_f ? KEY_NONE : tr_r1_q[tr_run_l];
  wire [KW-1:0] tr_a2 = tr_run_f ? KEY_NONE : tr_r2_q[tr_run_l];
  wire [KW-1:0] tr_m1;
  wire [KW-1:0] tr_m2;

  fv_ime_b2m #(
    .KW(KW)
  ) u_run (
    .a1(tr_a1),
    .a2(tr_a2),
    .b1(tr_p1[LNPE][0+:KW]),
    .b2(tr_p2[LNPE][0+:KW]),
    .m1(tr_m1),
    .m2(tr_m2)
  );

  always @(posedge clk) begin
    if (tr_run_v) begin
      tr_r1_q[tr_run_l] <= tr_m1;
      tr_r2_q[tr_run_l] <= tr_m2;
    end
  end

  // Window complete: the list's last cycle has been merged.
  reg tr_fin_q;
  reg tr_finl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_fin_q  <= 1'b0;
      tr_finl_q <= 1'b0;
    end else begin
      tr_fin_q  <= tr_run_v && tr_sbe_q[SBN-1];
      tr_finl_q <= tr_run_l;
    end
  end

  assign fin      = tr_fin_q;
  assign fin_list = tr_finl_q;
  assign best     = {tr_r2_q[1], tr_r1_q[1], tr_r2_q[0], tr_r1_q[0]};

  // Level-0 pads of the top level are constant.
  wire tr_unused = &{1'b0, tr_p1[LNPE][NPE*KW-1:KW], tr_p2[LNPE][NPE*KW-1:KW]};

endmodule
