// pdm_rx FIR coefficient ROM: FIR1 (D = 1, 32 taps) and FIR2 (D = 2, 48 taps), 18-bit signed
// with 16 fraction bits, each summing to 65536. The tables and the method that made them are
// in doc/pdm_rx.rst, section 5.3; FIR1 reads 0 beyond its 32 taps.
module pdm_rx_coef (
    input  wire        d2,
    input  wire [ 5:0] tap,
    output wire [17:0] coef
);

  reg [17:0] fir1_coef;
  reg [17:0] fir2_coef;

  // Both tables are symmetric, h[t] = h[T-1-t]; every tap is written out.
  always @* begin
    case (tap)
      6'd0: fir1_coef = 18'sd179;
      6'd1: fir1_coef = -18'sd690;
      6'd2: fir1_coef = 18'sd1430;
      6'd3: fir1_coef = -18'sd2562;
      6'd4: fir1_coef = 18'sd3956;
      6'd5: fir1_coef = -18'sd5488;
      6'd6: fir1_coef = 18'sd6826;
      6'd7: fir1_coef = -18'sd7545;
      6'd8: fir1_coef = 18'sd7082;
      6'd9: fir1_coef = -18'sd4797;
      6'd10: fir1_coef = 18'sd1;
      6'd11: fir1_coef = 18'sd8021;
      6'd12: fir1_coef = -18'sd19993;
      6'd13: fir1_coef = 18'sd36510;
      6'd14: fir1_coef = -18'sd56635;
      6'd15: fir1_coef = 18'sd66473;
      6'd16: fir1_coef = 18'sd66473;
      6'd17: fir1_coef = -18'sd56635;
      6'd18: fir1_coef = 18'sd36510;
      6'd19: fir1_coef = -18'sd19993;
      6'd20: fir1_coef = 18'sd8021;
      6'd21: fir1_coef = 18'sd1;
      6'd22: fir1_coef = -18'sd4797;
      6'd23: fir1_coef = 18'sd7082;
      6'd24: fir1_coef = -18'sd7545;
      6'd25: fir1_coef = 18'sd6826;
      6'd26: fir1_coef = -18'sd5488;
      6'd27: fir1_coef = 18'sd3956;
      6'd28: fir1_coef = -18'sd2562;
      6'd29: fir1_coef = 18'sd1430;
      6'd30: fir1_coef = -18'sd690;
      6'd31: fir1_coef = 18'sd179;
      default: fir1_coef = 18'sd0;
    endcase
  end

  always @* begin
    case (tap)
      6'd0: fir2_coef = -18'sd5;
      6'd1: fir2_coef = 18'sd12;
      6'd2: fir2_coef = 18'sd43;
      6'd3: fir2_coef = -18'sd5;
      6'd4: fir2_coef = -18'sd107;
      6'd5: fir2_coef = -18'sd14;
      6'd6: fir2_coef = 18'sd223;
      6'd7: fir2_coef = 18'sd66;
      6'd8: fir2_coef = -18'sd412;
      6'd9: fir2_coef = -18'sd177;
      6'd10: fir2_coef = 18'sd695;
      6'd11: fir2_coef = 18'sd382;
      6'd12: fir2_coef = -18'sd1103;
      6'd13: fir2_coef = -18'sd735;
      6'd14: fir2_coef = 18'sd1675;
      6'd15: fir2_coef = 18'sd1328;
      6'd16: fir2_coef = -18'sd2484;
      6'd17: fir2_coef = -18'sd2351;
      6'd18: fir2_coef = 18'sd3686;
      6'd19: fir2_coef = 18'sd4318;
      6'd20: fir2_coef = -18'sd5686;
      6'd21: fir2_coef = -18'sd9339;
      6'd22: fir2_coef = 18'sd9158;
      6'd23: fir2_coef = 18'sd33600;
      6'd24: fir2_coef = 18'sd33600;
      6'd25: fir2_coef = 18'sd9158;
      6'd26: fir2_coef = -18'sd9339;
      6'd27: fir2_coef = -18'sd5686;
      6'd28: fir2_coef = 18'sd4318;
      6'd29: fir2_coef = 18'sd3686;
      6'd30: fir2_coef = -18'sd2351;
      6'd31: fir2_coef = -18'sd2484;
      6'd32: fir2_coef = 18'sd1328;
      6'd33: fir2_coef = 18'sd1675;
      6'd34: fir2_coef = -18'sd735;
      6'd35: fir2_coef = -18'sd1103;
      6'd36: fir2_coef = 18'sd382;
      6'd37: fir2_coef = 18'sd695;
      6'd38: fir2_coef = -18'sd177;
      6'd39: fir2_coef = -18'sd412;
      6'd40: fir2_coef = 18'sd66;
      6'd41: fir2_coef = 18'sd223;
      6'd42: fir2_coef = -18'sd14;
      6'd43: fir2_coef = -18'sd107;
      6'd44: fir2_coef = -18'sd5;
      6'd45: fir2_coef = 18'sd43;
      6'd46: fir2_coef = 18'sd12;
      6'd47: fir2_coef = -18'sd5;
      default: fir2_coef = 18'sd0;
    endcase
  end

  assign coef = d2 ? fir2_coef : fir1_coef;

endmodule
