// =============================================================================
// fu_puppi_reciprocal.v
// dR2 reciprocal table, written by rtl/gen/fu_puppi_reciprocal.py
// =============================================================================

module fu_puppi_reciprocal (
    input  wire [ 8:0] reciprocal_index,
    output reg  [15:0] reciprocal_value
);

  always @(*) begin
    case (reciprocal_index[8:5])
      4'd0: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd32768;
          5'd1: reciprocal_value = 16'd31775;
          5'd2: reciprocal_value = 16'd30840;
          5'd3: reciprocal_value = 16'd29959;
          5'd4: reciprocal_value = 16'd29127;
          5'd5: reciprocal_value = 16'd28340;
          5'd6: reciprocal_value = 16'd27594;
          5'd7: reciprocal_value = 16'd26887;
          5'd8: reciprocal_value = 16'd26214;
          5'd9: reciprocal_value = 16'd25575;
          5'd10: reciprocal_value = 16'd24966;
          5'd11: reciprocal_value = 16'd24385;
          5'd12: reciprocal_value = 16'd23831;
          5'd13: reciprocal_value = 16'd23302;
          5'd14: reciprocal_value = 16'd22795;
          5'd15: reciprocal_value = 16'd22310;
          5'd16: reciprocal_value = 16'd21845;
          5'd17: reciprocal_value = 16'd21400;
          5'd18: reciprocal_value = 16'd20972;
          5'd19: reciprocal_value = 16'd20560;
          5'd20: reciprocal_value = 16'd20165;
          5'd21: reciprocal_value = 16'd19784;
          5'd22: reciprocal_value = 16'd19418;
          5'd23: reciprocal_value = 16'd19065;
          5'd24: reciprocal_value = 16'd18725;
          5'd25: reciprocal_value = 16'd18396;
          5'd26: reciprocal_value = 16'd18079;
          5'd27: reciprocal_value = 16'd17772;
          5'd28: reciprocal_value = 16'd17476;
          5'd29: reciprocal_value = 16'd17190;
          5'd30: reciprocal_value = 16'd16913;
          5'd31: reciprocal_value = 16'd16644;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd1: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd16257;
          5'd1: reciprocal_value = 16'd15768;
          5'd2: reciprocal_value = 16'd15308;
          5'd3: reciprocal_value = 16'd14873;
          5'd4: reciprocal_value = 16'd14463;
          5'd5: reciprocal_value = 16'd14075;
          5'd6: reciprocal_value = 16'd13707;
          5'd7: reciprocal_value = 16'd13358;
          5'd8: reciprocal_value = 16'd13026;
          5'd9: reciprocal_value = 16'd12710;
          5'd10: reciprocal_value = 16'd12409;
          5'd11: reciprocal_value = 16'd12122;
          5'd12: reciprocal_value = 16'd11848;
          5'd13: reciprocal_value = 16'd11586;
          5'd14: reciprocal_value = 16'd11336;
          5'd15: reciprocal_value = 16'd11096;
          5'd16: reciprocal_value = 16'd10866;
          5'd17: reciprocal_value = 16'd10645;
          5'd18: reciprocal_value = 16'd10434;
          5'd19: reciprocal_value = 16'd10230;
          5'd20: reciprocal_value = 16'd10034;
          5'd21: reciprocal_value = 16'd9846;
          5'd22: reciprocal_value = 16'd9664;
          5'd23: reciprocal_value = 16'd9489;
          5'd24: reciprocal_value = 16'd9321;
          5'd25: reciprocal_value = 16'd9158;
          5'd26: reciprocal_value = 16'd9001;
          5'd27: reciprocal_value = 16'd8849;
          5'd28: reciprocal_value = 16'd8702;
          5'd29: reciprocal_value = 16'd8560;
          5'd30: reciprocal_value = 16'd8422;
          5'd31: reciprocal_value = 16'd8289;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd2: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd8097;
          5'd1: reciprocal_value = 16'd7855;
          5'd2: reciprocal_value = 16'd7626;
          5'd3: reciprocal_value = 16'd7410;
          5'd4: reciprocal_value = 16'd7207;
          5'd5: reciprocal_value = 16'd7014;
          5'd6: reciprocal_value = 16'd6831;
          5'd7: reciprocal_value = 16'd6658;
          5'd8: reciprocal_value = 16'd6493;
          5'd9: reciprocal_value = 16'd6336;
          5'd10: reciprocal_value = 16'd6186;
          5'd11: reciprocal_value = 16'd6044;
          5'd12: reciprocal_value = 16'd5907;
          5'd13: reciprocal_value = 16'd5777;
          5'd14: reciprocal_value = 16'd5653;
          5'd15: reciprocal_value = 16'd5533;
          5'd16: reciprocal_value = 16'd5419;
          5'd17: reciprocal_value = 16'd5309;
          5'd18: reciprocal_value = 16'd5204;
          5'd19: reciprocal_value = 16'd5103;
          5'd20: reciprocal_value = 16'd5005;
          5'd21: reciprocal_value = 16'd4911;
          5'd22: reciprocal_value = 16'd4821;
          5'd23: reciprocal_value = 16'd4734;
          5'd24: reciprocal_value = 16'd4650;
          5'd25: reciprocal_value = 16'd4569;
          5'd26: reciprocal_value = 16'd4491;
          5'd27: reciprocal_value = 16'd4415;
          5'd28: reciprocal_value = 16'd4342;
          5'd29: reciprocal_value = 16'd4271;
          5'd30: reciprocal_value = 16'd4203;
          5'd31: reciprocal_value = 16'd4136;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd3: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd4041;
          5'd1: reciprocal_value = 16'd3920;
          5'd2: reciprocal_value = 16'd3806;
          5'd3: reciprocal_value = 16'd3699;
          5'd4: reciprocal_value = 16'd3597;
          5'd5: reciprocal_value = 16'd3501;
          5'd6: reciprocal_value = 16'd3410;
          5'd7: reciprocal_value = 16'd3324;
          5'd8: reciprocal_value = 16'd3241;
          5'd9: reciprocal_value = 16'd3163;
          5'd10: reciprocal_value = 16'd3089;
          5'd11: reciprocal_value = 16'd3017;
          5'd12: reciprocal_value = 16'd2950;
          5'd13: reciprocal_value = 16'd2885;
          5'd14: reciprocal_value = 16'd2823;
          5'd15: reciprocal_value = 16'd2763;
          5'd16: reciprocal_value = 16'd2706;
          5'd17: reciprocal_value = 16'd2651;
          5'd18: reciprocal_value = 16'd2599;
          5'd19: reciprocal_value = 16'd2548;
          5'd20: reciprocal_value = 16'd2500;
          5'd21: reciprocal_value = 16'd2453;
          5'd22: reciprocal_value = 16'd2408;
          5'd23: reciprocal_value = 16'd2364;
          5'd24: reciprocal_value = 16'd2322;
          5'd25: reciprocal_value = 16'd2282;
          5'd26: reciprocal_value = 16'd2243;
          5'd27: reciprocal_value = 16'd2205;
          5'd28: reciprocal_value = 16'd2169;
          5'd29: reciprocal_value = 16'd2133;
          5'd30: reciprocal_value = 16'd2099;
          5'd31: reciprocal_value = 16'd2066;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd4: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd2018;
          5'd1: reciprocal_value = 16'd1958;
          5'd2: reciprocal_value = 16'd1901;
          5'd3: reciprocal_value = 16'd1848;
          5'd4: reciprocal_value = 16'd1797;
          5'd5: reciprocal_value = 16'd1749;
          5'd6: reciprocal_value = 16'd1704;
          5'd7: reciprocal_value = 16'd1660;
          5'd8: reciprocal_value = 16'd1619;
          5'd9: reciprocal_value = 16'd1580;
          5'd10: reciprocal_value = 16'd1543;
          5'd11: reciprocal_value = 16'd1508;
          5'd12: reciprocal_value = 16'd1474;
          5'd13: reciprocal_value = 16'd1441;
          5'd14: reciprocal_value = 16'd1410;
          5'd15: reciprocal_value = 16'd1381;
          5'd16: reciprocal_value = 16'd1352;
          5'd17: reciprocal_value = 16'd1325;
          5'd18: reciprocal_value = 16'd1299;
          5'd19: reciprocal_value = 16'd1273;
          5'd20: reciprocal_value = 16'd1249;
          5'd21: reciprocal_value = 16'd1226;
          5'd22: reciprocal_value = 16'd1203;
          5'd23: reciprocal_value = 16'd1181;
          5'd24: reciprocal_value = 16'd1161;
          5'd25: reciprocal_value = 16'd1140;
          5'd26: reciprocal_value = 16'd1121;
          5'd27: reciprocal_value = 16'd1102;
          5'd28: reciprocal_value = 16'd1084;
          5'd29: reciprocal_value = 16'd1066;
          5'd30: reciprocal_value = 16'd1049;
          5'd31: reciprocal_value = 16'd1033;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd5: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd1009;
          5'd1: reciprocal_value = 16'd979;
          5'd2: reciprocal_value = 16'd950;
          5'd3: reciprocal_value = 16'd923;
          5'd4: reciprocal_value = 16'd898;
          5'd5: reciprocal_value = 16'd874;
          5'd6: reciprocal_value = 16'd851;
          5'd7: reciprocal_value = 16'd830;
          5'd8: reciprocal_value = 16'd809;
          5'd9: reciprocal_value = 16'd790;
          5'd10: reciprocal_value = 16'd771;
          5'd11: reciprocal_value = 16'd754;
          5'd12: reciprocal_value = 16'd737;
          5'd13: reciprocal_value = 16'd720;
          5'd14: reciprocal_value = 16'd705;
          5'd15: reciprocal_value = 16'd690;
          5'd16: reciprocal_value = 16'd676;
          5'd17: reciprocal_value = 16'd662;
          5'd18: reciprocal_value = 16'd649;
          5'd19: reciprocal_value = 16'd636;
          5'd20: reciprocal_value = 16'd624;
          5'd21: reciprocal_value = 16'd613;
          5'd22: reciprocal_value = 16'd601;
          5'd23: reciprocal_value = 16'd591;
          5'd24: reciprocal_value = 16'd580;
          5'd25: reciprocal_value = 16'd570;
          5'd26: reciprocal_value = 16'd560;
          5'd27: reciprocal_value = 16'd551;
          5'd28: reciprocal_value = 16'd542;
          5'd29: reciprocal_value = 16'd533;
          5'd30: reciprocal_value = 16'd524;
          5'd31: reciprocal_value = 16'd516;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd6: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd504;
          5'd1: reciprocal_value = 16'd489;
          5'd2: reciprocal_value = 16'd475;
          5'd3: reciprocal_value = 16'd462;
          5'd4: reciprocal_value = 16'd449;
          5'd5: reciprocal_value = 16'd437;
          5'd6: reciprocal_value = 16'd426;
          5'd7: reciprocal_value = 16'd415;
          5'd8: reciprocal_value = 16'd405;
          5'd9: reciprocal_value = 16'd395;
          5'd10: reciprocal_value = 16'd386;
          5'd11: reciprocal_value = 16'd377;
          5'd12: reciprocal_value = 16'd368;
          5'd13: reciprocal_value = 16'd360;
          5'd14: reciprocal_value = 16'd352;
          5'd15: reciprocal_value = 16'd345;
          5'd16: reciprocal_value = 16'd338;
          5'd17: reciprocal_value = 16'd331;
          5'd18: reciprocal_value = 16'd324;
          5'd19: reciprocal_value = 16'd318;
          5'd20: reciprocal_value = 16'd312;
          5'd21: reciprocal_value = 16'd306;
          5'd22: reciprocal_value = 16'd301;
          5'd23: reciprocal_value = 16'd295;
          5'd24: reciprocal_value = 16'd290;
          5'd25: reciprocal_value = 16'd285;
          5'd26: reciprocal_value = 16'd280;
          5'd27: reciprocal_value = 16'd275;
          5'd28: reciprocal_value = 16'd271;
          5'd29: reciprocal_value = 16'd266;
          5'd30: reciprocal_value = 16'd262;
          5'd31: reciprocal_value = 16'd258;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd7: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd252;
          5'd1: reciprocal_value = 16'd245;
          5'd2: reciprocal_value = 16'd237;
          5'd3: reciprocal_value = 16'd231;
          5'd4: reciprocal_value = 16'd224;
          5'd5: reciprocal_value = 16'd218;
          5'd6: reciprocal_value = 16'd213;
          5'd7: reciprocal_value = 16'd207;
          5'd8: reciprocal_value = 16'd202;
          5'd9: reciprocal_value = 16'd197;
          5'd10: reciprocal_value = 16'd193;
          5'd11: reciprocal_value = 16'd188;
          5'd12: reciprocal_value = 16'd184;
          5'd13: reciprocal_value = 16'd180;
          5'd14: reciprocal_value = 16'd176;
          5'd15: reciprocal_value = 16'd172;
          5'd16: reciprocal_value = 16'd169;
          5'd17: reciprocal_value = 16'd166;
          5'd18: reciprocal_value = 16'd162;
          5'd19: reciprocal_value = 16'd159;
          5'd20: reciprocal_value = 16'd156;
          5'd21: reciprocal_value = 16'd153;
          5'd22: reciprocal_value = 16'd150;
          5'd23: reciprocal_value = 16'd148;
          5'd24: reciprocal_value = 16'd145;
          5'd25: reciprocal_value = 16'd142;
          5'd26: reciprocal_value = 16'd140;
          5'd27: reciprocal_value = 16'd138;
          5'd28: reciprocal_value = 16'd135;
          5'd29: reciprocal_value = 16'd133;
          5'd30: reciprocal_value = 16'd131;
          5'd31: reciprocal_value = 16'd129;
          default: reciprocal_value = 16'd0;
        endcase
      end
      4'd8: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 16'd126;
          5'd1: reciprocal_value = 16'd122;
          5'd2: reciprocal_value = 16'd119;
          5'd3: reciprocal_value = 16'd115;
          5'd4: reciprocal_value = 16'd112;
          5'd5: reciprocal_value = 16'd109;
          5'd6: reciprocal_value = 16'd106;
          5'd7: reciprocal_value = 16'd104;
          5'd8: reciprocal_value = 16'd101;
          5'd9: reciprocal_value = 16'd99;
          5'd10: reciprocal_value = 16'd96;
          5'd11: reciprocal_value = 16'd94;
          5'd12: reciprocal_value = 16'd92;
          5'd13: reciprocal_value = 16'd90;
          5'd14: reciprocal_value = 16'd88;
          5'd15: reciprocal_value = 16'd86;
          5'd16: reciprocal_value = 16'd84;
          5'd17: reciprocal_value = 16'd83;
          5'd18: reciprocal_value = 16'd81;
          5'd19: reciprocal_value = 16'd80;
          5'd20: reciprocal_value = 16'd78;
          5'd21: reciprocal_value = 16'd77;
          5'd22: reciprocal_value = 16'd75;
          5'd23: reciprocal_value = 16'd74;
          5'd24: reciprocal_value = 16'd72;
          5'd25: reciprocal_value = 16'd71;
          5'd26: reciprocal_value = 16'd70;
          5'd27: reciprocal_value = 16'd69;
          5'd28: reciprocal_value = 16'd68;
          5'd29: reciprocal_value = 16'd67;
          5'd30: reciprocal_value = 16'd66;
          5'd31: reciprocal_value = 16'd65;
          default: reciprocal_value = 16'd0;
        endcase
      end
      default: reciprocal_value = 16'd0;
    endcase
  end

endmodule
