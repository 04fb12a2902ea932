// pdm_rx FIR coefficient ROM: FIR1 (D = 1, 32 taps) and FIR2 (D = 2, 56 taps), 18-bit signed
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
      6'd0: fir1_coef = 18'sd36;
      6'd1: fir1_coef = -18'sd449;
      6'd2: fir1_coef = 18'sd1119;
      6'd3: fir1_coef = -18'sd2107;
      6'd4: fir1_coef = 18'sd3426;
      6'd5: fir1_coef = -18'sd4892;
      6'd6: fir1_coef = 18'sd6267;
      6'd7: fir1_coef = -18'sd7100;
      6'd8: fir1_coef = 18'sd6893;
      6'd9: fir1_coef = -18'sd4986;
      6'd10: fir1_coef = 18'sd726;
      6'd11: fir1_coef = 18'sd6648;
      6'd12: fir1_coef = -18'sd17896;
      6'd13: fir1_coef = 18'sd33846;
      6'd14: fir1_coef = -18'sd54076;
      6'd15: fir1_coef = 18'sd65313;
      6'd16: fir1_coef = 18'sd65313;
      6'd17: fir1_coef = -18'sd54076;
      6'd18: fir1_coef = 18'sd33846;
      6'd19: fir1_coef = -18'sd17896;
      6'd20: fir1_coef = 18'sd6648;
      6'd21: fir1_coef = 18'sd726;
      6'd22: fir1_coef = -18'sd4986;
      6'd23: fir1_coef = 18'sd6893;
      6'd24: fir1_coef = -18'sd7100;
      6'd25: fir1_coef = 18'sd6267;
      6'd26: fir1_coef = -18'sd4892;
      6'd27: fir1_coef = 18'sd3426;
      6'd28: fir1_coef = -18'sd2107;
      6'd29: fir1_coef = 18'sd1119;
      6'd30: fir1_coef = -18'sd449;
      6'd31: fir1_coef = 18'sd36;
      default: fir1_coef = 18'sd0;
    endcase
  end

  always @* begin
    case (tap)
      6'd0: fir2_coef = 18'sd115;
      6'd1: fir2_coef = -18'sd235;
      6'd2: fir2_coef = -18'sd481;
      6'd3: fir2_coef = 18'sd64;
      6'd4: fir2_coef = 18'sd849;
      6'd5: fir2_coef = 18'sd78;
      6'd6: fir2_coef = -18'sd1264;
      6'd7: fir2_coef = -18'sd381;
      6'd8: fir2_coef = 18'sd1758;
      6'd9: fir2_coef = 18'sd908;
      6'd10: fir2_coef = -18'sd2100;
      6'd11: fir2_coef = -18'sd1594;
      6'd12: fir2_coef = 18'sd2268;
      6'd13: fir2_coef = 18'sd2453;
      6'd14: fir2_coef = -18'sd2022;
      6'd15: fir2_coef = -18'sd3296;
      6'd16: fir2_coef = 18'sd1329;
      6'd17: fir2_coef = 18'sd4013;
      6'd18: fir2_coef = -18'sd7;
      6'd19: fir2_coef = -18'sd4276;
      6'd20: fir2_coef = -18'sd1914;
      6'd21: fir2_coef = 18'sd3794;
      6'd22: fir2_coef = 18'sd4568;
      6'd23: fir2_coef = -18'sd1825;
      6'd24: fir2_coef = -18'sd8058;
      6'd25: fir2_coef = -18'sd3689;
      6'd26: fir2_coef = 18'sd12877;
      6'd27: fir2_coef = 18'sd28836;
      6'd28: fir2_coef = 18'sd28836;
      6'd29: fir2_coef = 18'sd12877;
      6'd30: fir2_coef = -18'sd3689;
      6'd31: fir2_coef = -18'sd8058;
      6'd32: fir2_coef = -18'sd1825;
      6'd33: fir2_coef = 18'sd4568;
      6'd34: fir2_coef = 18'sd3794;
      6'd35: fir2_coef = -18'sd1914;
      6'd36: fir2_coef = -18'sd4276;
      6'd37: fir2_coef = -18'sd7;
      6'd38: fir2_coef = 18'sd4013;
      6'd39: fir2_coef = 18'sd1329;
      6'd40: fir2_coef = -18'sd3296;
      6'd41: fir2_coef = -18'sd2022;
      6'd42: fir2_coef = 18'sd2453;
      6'd43: fir2_coef = 18'sd2268;
      6'd44: fir2_coef = -18'sd1594;
      6'd45: fir2_coef = -18'sd2100;
      6'd46: fir2_coef = 18'sd908;
      6'd47: fir2_coef = 18'sd1758;
      6'd48: fir2_coef = -18'sd381;
      6'd49: fir2_coef = -18'sd1264;
      6'd50: fir2_coef = 18'sd78;
      6'd51: fir2_coef = 18'sd849;
      6'd52: fir2_coef = 18'sd64;
      6'd53: fir2_coef = -18'sd481;
      6'd54: fir2_coef = -18'sd235;
      6'd55: fir2_coef = 18'sd115;
      default: fir2_coef = 18'sd0;
    endcase
  end

  assign coef = d2 ? fir2_coef : fir1_coef;

endmodule
