// fv_fme_byp: bypass sequencer of the fractional search (doc/fme.rst, bypass).
// Function: for one MB, step k = 0 .. 23 reads source word k of the input half and, for k < 9,
//   result entry k of both list RAMs; the cycle after each read registers the fme-to-md writes:
//   FV_FMB word k = source word k, and FV_FMR entry k from the list entries (VLD 0: all zero;
//   P: L0; B: L0 when COST(L0) <= COST(L1), else L1; MV of the unused list zero), as
//   doc/algorithms-me.rst (Delivered results and the fractional-search enable) fixes.
// Latency: reads in the 24 cycles after the start cycle; each write is offered two cycles
//   after its read (RAM output, output register), the last one 26 cycles after the start.
//   rd_last is high in the cycle of the last read; wr_last with the last write.
// Handshakes: start is accepted only while busy is low; the caller guarantees that it owns the
//   input half and the output half for the whole MB. Reset: rst_n clears the sequencer and the
//   write strobes; datapath registers load with enables.
module fv_fme_byp #(
  parameter integer RFR_W        = 211,  // FV_RFR_W
  parameter integer RFR_VLD_LSB  = 0,    // FV_RFR_VLD_LSB
  parameter integer RFR_MV_LSB   = 3,    // FV_RFR_MV_LSB (28 bits)
  parameter integer RFR_COST_LSB = 31,   // FV_RFR_COST_LSB (20 bits)
  parameter integer FMR_W        = 79,   // FV_FMR_W
  parameter integer FMR_VLD_LSB  = 0,    // FV_FMR_VLD_LSB
  parameter integer FMR_PD_LSB   = 1,    // FV_FMR_PD_LSB (2 bits)
  parameter integer FMR_MV_LSB   = 3,    // FV_FMR_MV_LSB (2 x 28 bits, element l)
  parameter integer FMR_COST_LSB = 59    // FV_FMR_COST_LSB (20 bits)
) (
  // Clock and reset
  input  wire             clk,           // clock
  input  wire             rst_n,         // reset, active low, asynchronous
  // MB start
  input  wire             start,         // start an MB (only while busy is low)
  input  wire             st_b,          // B MB (LUSE bit 1): both lists
  input  wire             st_rh,         // input half to read
  input  wire             st_wh,         // output half to write
  output wire             busy,          // reading or writing an MB
  output wire             rd_last,       // cycle of the last read of the input half
  // Input RAM reads (address MSB = half)
  output wire             src_rd_en,     // source RAM read strobe
  output wire [      5:0] src_rd_addr,   // {half, word}
  input  wire [    127:0] src_rd_data,   // word, one cycle after the read
  output wire             res_rd_en,     // result RAM read strobe (both lists)
  output wire [      4:0] res_rd_addr,   // {half, pidx}
  input  wire [RFR_W-1:0] res0_rd_data,  // list 0 entry
  input  wire [RFR_W-1:0] res1_rd_data,  // list 1 entry (read for B MBs only)
  // fme-to-md writes
  output reg              md_wr_en,      // FMB write strobe
  output reg              md_wr_half,    // FMB half
  output reg  [      4:0] md_wr_addr,    // FMB word
  output reg  [    127:0] md_wr_data,    // FMB word data
  output reg              md_rw_en,      // FMR write strobe
  output reg              md_rw_half,    // FMR half
  output reg  [      3:0] md_rw_addr,    // FMR entry (pidx)
  output reg  [FMR_W-1:0] md_rw_data,    // FV_FMR record
  output reg              wr_last        // high with the MB's last write
);

  localparam integer MVW = 28;  // packed MV
  localparam integer CW = 20;  // cost
  localparam [4:0] BY_LAST = 5'd23;  // last source word
  localparam [4:0] BY_NRES = 5'd9;  // result entries per list
  localparam [1:0] BY_PD_L0 = 2'd0;  // FV_PD_L0
  localparam [1:0] BY_PD_L1 = 2'd1;  // FV_PD_L1

  // Elaboration check
  generate
    if (RFR_VLD_LSB >= RFR_W || RFR_MV_LSB + MVW > RFR_W || RFR_COST_LSB + CW > RFR_W ||
        FMR_VLD_LSB >= FMR_W || FMR_PD_LSB + 2 > FMR_W || FMR_MV_LSB + 2 * MVW > FMR_W ||
        FMR_COST_LSB + CW > FMR_W) begin : g_bad_layout
      initial $fatal(1, "fv_fme_byp: record layout does not fit");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Read sequencer
  // ---------------------------------------------------------------------------------------------
  reg       by_run;  // reading
  reg [4:0] by_k;  // step
  reg       by_b;  // B MB
  reg       by_rh;  // input half
  reg       by_wh;  // output half
  // Stage s1: the RAM outputs hold the words read at the previous edge
  reg       by_v_s1;  // a source word was read
  reg       by_res_s1;  // a result entry was read
  reg       by_last_s1;  // the last read
  reg [4:0] by_k_s1;  // its step

  assign rd_last     = by_run && (by_k == BY_LAST);
  assign busy        = by_run || by_v_s1;
  assign src_rd_en   = by_run;
  assign src_rd_addr = {by_rh, by_k};
  assign res_rd_en   = by_run && (by_k < BY_NRES);
  assign res_rd_addr = {by_rh, by_k[3:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      by_run <= 1'b0;
      by_k   <= 5'd0;
    end else if (start && !busy) begin
      by_run <= 1'b1;
      by_k   <= 5'd0;
    end else if (by_run) begin
      by_run <= !rd_last;
      by_k   <= by_k + 5'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      by_b  <= 1'b0;
      by_rh <= 1'b0;
      by_wh <= 1'b0;
    end else if (start && !busy) begin
      by_b  <= st_b;
      by_rh <= st_rh;
      by_wh <= st_wh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      by_v_s1    <= 1'b0;
      by_res_s1  <= 1'b0;
      by_last_s1 <= 1'b0;
      by_k_s1    <= 5'd0;
    end else begin
      by_v_s1    <= by_run;
      by_res_s1  <= res_rd_en;
      by_last_s1 <= rd_last;
      by_k_s1    <= by_k;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // s1: FV_FMR entry from the two list entries
  // ---------------------------------------------------------------------------------------------
  wire             e0_vld = res0_rd_data[RFR_VLD_LSB];
  wire [  MVW-1:0] e0_mv = res0_rd_data[RFR_MV_LSB+:MVW];
  wire [   CW-1:0] e0_cost = res0_rd_data[RFR_COST_LSB+:CW];
  wire [  MVW-1:0] e1_mv = res1_rd_data[RFR_MV_LSB+:MVW];
  wire [   CW-1:0] e1_cost = res1_rd_data[RFR_COST_LSB+:CW];
  // B: list 1 only when strictly cheaper (ties to L0)
  wire             by_use_l1 = by_b && (e1_cost < e0_cost);
  reg  [FMR_W-1:0] by_fmr;

  always @(*) begin
    by_fmr = {FMR_W{1'b0}};
    if (e0_vld) begin
      by_fmr[FMR_VLD_LSB] = 1'b1;
      if (by_use_l1) begin
        by_fmr[FMR_PD_LSB+:2]       = BY_PD_L1;
        by_fmr[FMR_MV_LSB+MVW+:MVW] = e1_mv;
        by_fmr[FMR_COST_LSB+:CW]    = e1_cost;
      end else begin
        by_fmr[FMR_PD_LSB+:2]    = BY_PD_L0;
        by_fmr[FMR_MV_LSB+:MVW]  = e0_mv;
        by_fmr[FMR_COST_LSB+:CW] = e0_cost;
      end
    end
  end

  // Fields of the entries the bypass does not deliver (REG, NC; list-1 VLD)
  wire by_unused = ^{res0_rd_data, res1_rd_data};

  // ---------------------------------------------------------------------------------------------
  // Output registers (the one register stage of the bypass)
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_wr_en <= 1'b0;
      md_rw_en <= 1'b0;
      wr_last  <= 1'b0;
    end else begin
      md_wr_en <= by_v_s1;
      md_rw_en <= by_res_s1;
      wr_last  <= by_last_s1;
    end
  end

  always @(posedge clk) begin
    if (by_v_s1) begin
      md_wr_half <= by_wh;
      md_wr_addr <= by_k_s1;
      md_wr_data <= src_rd_data;
    end
  end

  always @(posedge clk) begin
    if (by_res_s1) begin
      md_rw_half <= by_wh;
      md_rw_addr <= by_k_s1[3:0];
      md_rw_data <= by_fmr;
    end
  end

endmodule
