// fv_ime_lambda: motion lambda table LAMBDA[QP] of doc/algorithms-me.rst (Lambda table and rate
//   function): round(16 * sqrt(0.85 * 2^((QP - 12) / 3))), 4 fractional bits, QP 0..51.
// Function: constant table (a case statement, synthesized as logic). QP values above 51 return
//   the QP 51 entry; they do not occur (the row QP is at most 51).
// Latency: combinational. Handshakes: none.
module fv_ime_lambda (
  input  wire [ 5:0] qp,     // row QP of the MB
  output reg  [10:0] lambda  // LAMBDA[qp]
);

  always @(*) begin
    case (qp)
      6'd0:    lambda = 11'd4;
      6'd1:    lambda = 11'd4;
      6'd2:    lambda = 11'd5;
      6'd3:    lambda = 11'd5;
      6'd4:    lambda = 11'd6;
      6'd5:    lambda = 11'd7;
      6'd6:    lambda = 11'd7;
      6'd7:    lambda = 11'd8;
      6'd8:    lambda = 11'd9;
      6'd9:    lambda = 11'd10;
      6'd10:   lambda = 11'd12;
      6'd11:   lambda = 11'd13;
      6'd12:   lambda = 11'd15;
      6'd13:   lambda = 11'd17;
      6'd14:   lambda = 11'd19;
      6'd15:   lambda = 11'd21;
      6'd16:   lambda = 11'd23;
      6'd17:   lambda = 11'd26;
      6'd18:   lambda = 11'd30;
      6'd19:   lambda = 11'd33;
      6'd20:   lambda = 11'd37;
      6'd21:   lambda = 11'd42;
      6'd22:   lambda = 11'd47;
      6'd23:   lambda = 11'd53;
      6'd24:   lambda = 11'd59;
      6'd25:   lambda = 11'd66;
      6'd26:   lambda = 11'd74;
      6'd27:   lambda = 11'd83;
      6'd28:   lambda = 11'd94;
      6'd29:   lambda = 11'd105;
      6'd30:   lambda = 11'd118;
      6'd31:   lambda = 11'd132;
      6'd32:   lambda = 11'd149;
      6'd33:   lambda = 11'd167;
      6'd34:   lambda = 11'd187;
      6'd35:   lambda = 11'd210;
      6'd36:   lambda = 11'd236;
      6'd37:   lambda = 11'd265;
      6'd38:   lambda = 11'd297;
      6'd39:   lambda = 11'd334;
      6'd40:   lambda = 11'd375;
      6'd41:   lambda = 11'd421;
      6'd42:   lambda = 11'd472;
      6'd43:   lambda = 11'd530;
      6'd44:   lambda = 11'd595;
      6'd45:   lambda = 11'd668;
      6'd46:   lambda = 11'd749;
      6'd47:   lambda = 11'd841;
      6'd48:   lambda = 11'd944;
      6'd49:   lambda = 11'd1060;
      6'd50:   lambda = 11'd1189;
      default: lambda = 11'd1335;
    endcase
  end

endmodule
