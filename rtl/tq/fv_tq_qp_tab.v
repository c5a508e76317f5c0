// fv_tq_qp_tab: quantizer parameter tables (combinational).
// Function: QP_DIV6 and QP_MOD6 of the luma QP and of the chroma QP QPc, where
//   QPc = Table 8-15 of the standard applied to qPI = Clip3(0, 51, QP + chroma_qp_index_offset)
//   (doc/algorithms-coding.rst, Chroma QP). The divisions by 6 are constant tables written as
//   comparison chains; no divide or modulo operator is used on signals.
// Latency: combinational (small tables; callers register the outputs).
// Handshakes: none.
module fv_tq_qp_tab (
  // QP inputs
  input  wire [5:0] tq_qp,    // luma QP, 0..51
  input  wire [4:0] tq_cqpo,  // chroma_qp_index_offset, two's complement, -12..12
  // Luma parameters
  output wire [3:0] tq_q6_y,  // QP / 6, 0..8
  output wire [2:0] tq_r6_y,  // QP % 6
  // Chroma parameters
  output wire [5:0] tq_qpc,   // QPc, 0..39
  output wire [3:0] tq_q6_c,  // QPc / 6
  output wire [2:0] tq_r6_c   // QPc % 6
);

  // QP_DIV6 table as a comparison chain over the 52 legal values
  function automatic [3:0] qp_div6;
    input [5:0] q;
    begin
      if (q >= 6'd48) qp_div6 = 4'd8;
      else if (q >= 6'd42) qp_div6 = 4'd7;
      else if (q >= 6'd36) qp_div6 = 4'd6;
      else if (q >= 6'd30) qp_div6 = 4'd5;
      else if (q >= 6'd24) qp_div6 = 4'd4;
      else if (q >= 6'd18) qp_div6 = 4'd3;
      else if (q >= 6'd12) qp_div6 = 4'd2;
      else if (q >= 6'd6) qp_div6 = 4'd1;
      else qp_div6 = 4'd0;
    end
  endfunction

  // QP_MOD6 from the QP_DIV6 entry: q - 6 * div (constant multiply of a 4-bit value); the
  // result is below 6, so only its three low bits are kept by the callers
  function automatic [5:0] qp_mod6;
    input [5:0] q;
    input [3:0] d;
    begin
      qp_mod6 = q - ({2'd0, d} * 6'd6);
    end
  endfunction

  // Table 8-15: QPc as a function of qPI (identity below 30)
  function automatic [5:0] qpc_tab;
    input [5:0] qpi;
    begin
      case (qpi)
        6'd30:   qpc_tab = 6'd29;
        6'd31:   qpc_tab = 6'd30;
        6'd32:   qpc_tab = 6'd31;
        6'd33:   qpc_tab = 6'd32;
        6'd34:   qpc_tab = 6'd32;
        6'd35:   qpc_tab = 6'd33;
        6'd36:   qpc_tab = 6'd34;
        6'd37:   qpc_tab = 6'd34;
        6'd38:   qpc_tab = 6'd35;
        6'd39:   qpc_tab = 6'd35;
        6'd40:   qpc_tab = 6'd36;
        6'd41:   qpc_tab = 6'd36;
        6'd42:   qpc_tab = 6'd37;
        6'd43:   qpc_tab = 6'd37;
        6'd44:   qpc_tab = 6'd37;
        6'd45:   qpc_tab = 6'd38;
        6'd46:   qpc_tab = 6'd38;
        6'd47:   qpc_tab = 6'd38;
        6'd48:   qpc_tab = 6'd39;
        6'd49:   qpc_tab = 6'd39;
        6'd50:   qpc_tab = 6'd39;
        6'd51:   qpc_tab = 6'd39;
        default: qpc_tab = qpi;
      endcase
    end
  endfunction

  wire signed [7:0] tq_qpi_sum;  // QP + offset, -12..63
  wire        [5:0] tq_qpi;  // Clip3(0, 51, QP + offset)
  wire        [5:0] tq_r6y_full;  // QP_MOD6 of QP, 0..5
  wire        [5:0] tq_r6c_full;  // QP_MOD6 of QPc, 0..5

  assign tq_qpi_sum = $signed({2'b00, tq_qp}) + $signed({{3{tq_cqpo[4]}}, tq_cqpo});
  assign tq_qpi = (tq_qpi_sum < 8'sd0) ? 6'd0 : (tq_qpi_sum > 8'sd51) ? 6'd51 : tq_qpi_sum[5:0];
  assign tq_q6_y = qp_div6(tq_qp);
  assign tq_r6y_full = qp_mod6(tq_qp, tq_q6_y);
  assign tq_r6_y = tq_r6y_full[2:0];
  assign tq_qpc = qpc_tab(tq_qpi);
  assign tq_q6_c = qp_div6(tq_qpc);
  assign tq_r6c_full = qp_mod6(tq_qpc, tq_q6_c);
  assign tq_r6_c = tq_r6c_full[2:0];
  wire tq_mod_unused = &{1'b0, tq_r6y_full[5:3], tq_r6c_full[5:3]};

endmodule
