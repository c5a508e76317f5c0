// fv_dbf_qpc: chroma QP of one side of an edge for deblocking (clause 8.7.2.2 with 8.5.8).
// Function: qPI = Clip3(0, 51, qP + chroma_qp_index_offset), QPc = Table 8-15 (qPI below 30
//   maps to itself). qP is the side's QPY, 0 for an I_PCM MB.
// Latency: combinational (one add, a clip and a constant table; callers register the output).
// Handshakes: none.
module fv_dbf_qpc (
  input  wire [5:0] dbq_qp,    // QPY of the side, 0..51
  input  wire [4:0] dbq_cqpo,  // chroma_qp_index_offset, two's complement, -12..12
  output reg  [5:0] dbq_qpc    // QPc, 0..39
);

  wire [6:0] dbq_sum = {1'b0, dbq_qp} + {{2{dbq_cqpo[4]}}, dbq_cqpo};  // -12..63
  wire [5:0] dbq_qpi = dbq_sum[6] ? 6'd0 : ((dbq_sum[5:0] > 6'd51) ? 6'd51 : dbq_sum[5:0]);

  always @(*) begin
    case (dbq_qpi)
      6'd30:   dbq_qpc = 6'd29;
      6'd31:   dbq_qpc = 6'd30;
      6'd32:   dbq_qpc = 6'd31;
      6'd33:   dbq_qpc = 6'd32;
      6'd34:   dbq_qpc = 6'd32;
      6'd35:   dbq_qpc = 6'd33;
      6'd36:   dbq_qpc = 6'd34;
      6'd37:   dbq_qpc = 6'd34;
      6'd38:   dbq_qpc = 6'd35;
      6'd39:   dbq_qpc = 6'd35;
      6'd40:   dbq_qpc = 6'd36;
      6'd41:   dbq_qpc = 6'd36;
      6'd42:   dbq_qpc = 6'd37;
      6'd43:   dbq_qpc = 6'd37;
      6'd44:   dbq_qpc = 6'd37;
      6'd45:   dbq_qpc = 6'd38;
      6'd46:   dbq_qpc = 6'd38;
      6'd47:   dbq_qpc = 6'd38;
      6'd48:   dbq_qpc = 6'd39;
      6'd49:   dbq_qpc = 6'd39;
      6'd50:   dbq_qpc = 6'd39;
      6'd51:   dbq_qpc = 6'd39;
      default: dbq_qpc = dbq_qpi;
    endcase
  end

endmodule
