// fv_nal_ep: start codes and emulation prevention of the NAL packer (Annex B, clause 7.4.1).
// Function: byte stream in, byte stream out. Before a byte marked ep_in_first (the NAL unit
//   header byte) it emits the start code 00 00 00 01 and restarts the zero count; inside a NAL
//   unit it emits 0x03 before any byte <= 0x03 that follows two zero bytes
//   (doc/algorithms-coding.rst, Emulation prevention). The count carries over everything the
//   unit passes (row joins, the ring wrap), since it works before any addressing.
// Latency: one cycle through the holding register, one through the output register.
// Throughput: one output byte per cycle; an inserted byte holds the input for one cycle.
// Handshakes: valid/ready on both sides; ep_in_ready depends only on this unit's registers and
//   ep_out_ready; ep_out_valid comes from a register.
module fv_nal_ep (
  // Clock and reset
  input  wire       clk,           // core clock
  input  wire       rst_n,         // reset, active low, asynchronous
  // Input bytes (NAL unit bytes before emulation prevention)
  input  wire       ep_in_valid,   // byte offered
  output wire       ep_in_ready,   // byte taken
  input  wire [7:0] ep_in_byte,    // byte
  input  wire       ep_in_first,   // first byte of a NAL unit (start code before it)
  input  wire       ep_in_last,    // last byte of a NAL unit
  // Output bytes (Annex B byte stream)
  output reg        ep_out_valid,  // byte offered
  input  wire       ep_out_ready,  // byte taken
  output reg  [7:0] ep_out_byte,   // byte
  output reg        ep_out_last    // last byte of a NAL unit
);

  reg        h_valid;  // holding register full
  reg  [7:0] h_byte;
  reg        h_first;
  reg        h_last;
  reg  [2:0] sc_cnt;  // start-code bytes emitted for the held byte (0..4)
  reg  [1:0] zeros;  // consecutive zero bytes emitted inside the NAL unit (0..2)
  wire       out_free;
  wire       need_sc;  // a start-code byte goes out this cycle
  wire       need_ep;  // an emulation-prevention byte goes out this cycle
  wire       h_take;  // the held byte goes out this cycle

  assign out_free    = !ep_out_valid || ep_out_ready;
  assign need_sc     = h_valid && h_first && (sc_cnt != 3'd4);
  assign need_ep     = h_valid && !need_sc && (zeros == 2'd2) && (h_byte <= 8'h03);
  assign h_take      = h_valid && out_free && !need_sc && !need_ep;
  assign ep_in_ready = !h_valid || h_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) h_valid <= 1'b0;
    else if (ep_in_ready) h_valid <= ep_in_valid;
  end

  always @(posedge clk) begin
    if (ep_in_valid && ep_in_ready) begin
      h_byte  <= ep_in_byte;
      h_first <= ep_in_first;
      h_last  <= ep_in_last;
    end
  end

  // Start-code progress and the zero count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_cnt <= 3'd0;
      zeros  <= 2'd0;
    end else if (out_free && h_valid) begin
      if (need_sc) begin
        sc_cnt <= sc_cnt + 3'd1;
        zeros  <= 2'd0;
      end else if (need_ep) begin
        zeros <= 2'd0;
      end else begin
        sc_cnt <= 3'd0;
        zeros  <= (h_byte == 8'h00) ? zeros + 2'd1 : 2'd0;
      end
    end
  end

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ep_out_valid <= 1'b0;
    else if (out_free) ep_out_valid <= h_valid;
  end

  always @(posedge clk) begin
    if (out_free && h_valid) begin
      ep_out_byte <= need_sc ? ((sc_cnt == 3'd3) ? 8'h01 : 8'h00) : need_ep ? 8'h03 : h_byte;
      ep_out_last <= h_take && h_last;
    end
  end

endmodule
