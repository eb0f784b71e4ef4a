module dsc_adapt_sincos (
    input  [7:0] s_angle,
    output [9:0] m_cos,
    output [9:0] m_sin
);

  // round(511 * sin(2 pi i / 256)) for i = 0 to 64
  function [8:0] quarter;
    input [6:0] index;
    begin
      case (index)
        7'd0: quarter = 9'd0;
        7'd1: quarter = 9'd13;
        7'd2: quarter = 9'd25;
        7'd3: quarter = 9'd38;
        7'd4: quarter = 9'd50;
        7'd5: quarter = 9'd63;
        7'd6: quarter = 9'd75;
        7'd7: quarter = 9'd87;
        7'd8: quarter = 9'd100;
        7'd9: quarter = 9'd112;
        7'd10: quarter = 9'd124;
        7'd11: quarter = 9'd136;
        7'd12: quarter = 9'd148;
        7'd13: quarter = 9'd160;
        7'd14: quarter = 9'd172;
        7'd15: quarter = 9'd184;
        7'd16: quarter = 9'd196;
        7'd17: quarter = 9'd207;
        7'd18: quarter = 9'd218;
        7'd19: quarter = 9'd230;
        7'd20: quarter = 9'd241;
        7'd21: quarter = 9'd252;
        7'd22: quarter = 9'd263;
        7'd23: quarter = 9'd273;
        7'd24: quarter = 9'd284;
        7'd25: quarter = 9'd294;
        7'd26: quarter = 9'd304;
        7'd27: quarter = 9'd314;
        7'd28: quarter = 9'd324;
        7'd29: quarter = 9'd334;
        7'd30: quarter = 9'd343;
        7'd31: quarter = 9'd352;
        7'd32: quarter = 9'd361;
        7'd33: quarter = 9'd370;
        7'd34: quarter = 9'd379;
        7'd35: quarter = 9'd387;
        7'd36: quarter = 9'd395;
        7'd37: quarter = 9'd403;
        7'd38: quarter = 9'd410;
        7'd39: quarter = 9'd418;
        7'd40: quarter = 9'd425;
        7'd41: quarter = 9'd432;
        7'd42: quarter = 9'd438;
        7'd43: quarter = 9'd445;
        7'd44: quarter = 9'd451;
        7'd45: quarter = 9'd456;
        7'd46: quarter = 9'd462;
        7'd47: quarter = 9'd467;
        7'd48: quarter = 9'd472;
        7'd49: quarter = 9'd477;
        7'd50: quarter = 9'd481;
        7'd51: quarter = 9'd485;
        7'd52: quarter = 9'd489;
        7'd53: quarter = 9'd492;
        7'd54: quarter = 9'd496;
        7'd55: quarter = 9'd499;
        7'd56: quarter = 9'd501;
        7'd57: quarter = 9'd503;
        7'd58: quarter = 9'd505;
        7'd59: quarter = 9'd507;
        7'd60: quarter = 9'd509;
        7'd61: quarter = 9'd510;
        7'd62: quarter = 9'd510;
        7'd63: quarter = 9'd511;
        7'd64: quarter = 9'd511;
        default: quarter = 9'd0;
      endcase
    end
  endfunction

  wire [1:0] quadrant = s_angle[7:6];
  wire [6:0] rise = {1'b0, s_angle[5:0]};
  wire [6:0] fall = 7'd64 - rise;
  wire [9:0] near = {1'b0, quarter(rise)};
  wire [9:0] far = {1'b0, quarter(fall)};

  reg  [9:0] cos_value;
  reg  [9:0] sin_value;

  always @* begin
    case (quadrant)
      2'd0: begin
        cos_value = far;
        sin_value = near;
      end
      2'd1: begin
        cos_value = -near;
        sin_value = far;
      end
      2'd2: begin
        cos_value = -far;
        sin_value = -near;
      end
      default: begin
        cos_value = near;
        sin_value = -far;
      end
    endcase
  end

  assign m_cos = cos_value;
  assign m_sin = sin_value;

endmodule
