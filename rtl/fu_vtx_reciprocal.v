// =============================================================================
// fu_vtx_reciprocal.v
// Centroid reciprocal table, written by rtl/gen/fu_vtx_reciprocal.py
// =============================================================================

module fu_vtx_reciprocal (
    input  wire [ 7:0] reciprocal_index,
    output reg  [14:0] reciprocal_value
);

  always @(*) begin
    case (reciprocal_index[7:5])
      3'd0: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd32704;
          5'd1: reciprocal_value = 15'd32577;
          5'd2: reciprocal_value = 15'd32451;
          5'd3: reciprocal_value = 15'd32326;
          5'd4: reciprocal_value = 15'd32202;
          5'd5: reciprocal_value = 15'd32079;
          5'd6: reciprocal_value = 15'd31957;
          5'd7: reciprocal_value = 15'd31835;
          5'd8: reciprocal_value = 15'd31715;
          5'd9: reciprocal_value = 15'd31596;
          5'd10: reciprocal_value = 15'd31477;
          5'd11: reciprocal_value = 15'd31359;
          5'd12: reciprocal_value = 15'd31242;
          5'd13: reciprocal_value = 15'd31127;
          5'd14: reciprocal_value = 15'd31011;
          5'd15: reciprocal_value = 15'd30897;
          5'd16: reciprocal_value = 15'd30784;
          5'd17: reciprocal_value = 15'd30671;
          5'd18: reciprocal_value = 15'd30560;
          5'd19: reciprocal_value = 15'd30449;
          5'd20: reciprocal_value = 15'd30339;
          5'd21: reciprocal_value = 15'd30229;
          5'd22: reciprocal_value = 15'd30121;
          5'd23: reciprocal_value = 15'd30013;
          5'd24: reciprocal_value = 15'd29906;
          5'd25: reciprocal_value = 15'd29800;
          5'd26: reciprocal_value = 15'd29694;
          5'd27: reciprocal_value = 15'd29589;
          5'd28: reciprocal_value = 15'd29485;
          5'd29: reciprocal_value = 15'd29382;
          5'd30: reciprocal_value = 15'd29280;
          5'd31: reciprocal_value = 15'd29178;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd1: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd29077;
          5'd1: reciprocal_value = 15'd28976;
          5'd2: reciprocal_value = 15'd28876;
          5'd3: reciprocal_value = 15'd28777;
          5'd4: reciprocal_value = 15'd28679;
          5'd5: reciprocal_value = 15'd28581;
          5'd6: reciprocal_value = 15'd28484;
          5'd7: reciprocal_value = 15'd28388;
          5'd8: reciprocal_value = 15'd28292;
          5'd9: reciprocal_value = 15'd28197;
          5'd10: reciprocal_value = 15'd28103;
          5'd11: reciprocal_value = 15'd28009;
          5'd12: reciprocal_value = 15'd27916;
          5'd13: reciprocal_value = 15'd27823;
          5'd14: reciprocal_value = 15'd27731;
          5'd15: reciprocal_value = 15'd27640;
          5'd16: reciprocal_value = 15'd27549;
          5'd17: reciprocal_value = 15'd27459;
          5'd18: reciprocal_value = 15'd27369;
          5'd19: reciprocal_value = 15'd27280;
          5'd20: reciprocal_value = 15'd27192;
          5'd21: reciprocal_value = 15'd27104;
          5'd22: reciprocal_value = 15'd27016;
          5'd23: reciprocal_value = 15'd26930;
          5'd24: reciprocal_value = 15'd26844;
          5'd25: reciprocal_value = 15'd26758;
          5'd26: reciprocal_value = 15'd26673;
          5'd27: reciprocal_value = 15'd26588;
          5'd28: reciprocal_value = 15'd26504;
          5'd29: reciprocal_value = 15'd26421;
          5'd30: reciprocal_value = 15'd26338;
          5'd31: reciprocal_value = 15'd26255;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd2: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd26174;
          5'd1: reciprocal_value = 15'd26092;
          5'd2: reciprocal_value = 15'd26011;
          5'd3: reciprocal_value = 15'd25931;
          5'd4: reciprocal_value = 15'd25851;
          5'd5: reciprocal_value = 15'd25771;
          5'd6: reciprocal_value = 15'd25693;
          5'd7: reciprocal_value = 15'd25614;
          5'd8: reciprocal_value = 15'd25536;
          5'd9: reciprocal_value = 15'd25459;
          5'd10: reciprocal_value = 15'd25382;
          5'd11: reciprocal_value = 15'd25305;
          5'd12: reciprocal_value = 15'd25229;
          5'd13: reciprocal_value = 15'd25153;
          5'd14: reciprocal_value = 15'd25078;
          5'd15: reciprocal_value = 15'd25003;
          5'd16: reciprocal_value = 15'd24929;
          5'd17: reciprocal_value = 15'd24855;
          5'd18: reciprocal_value = 15'd24782;
          5'd19: reciprocal_value = 15'd24709;
          5'd20: reciprocal_value = 15'd24636;
          5'd21: reciprocal_value = 15'd24564;
          5'd22: reciprocal_value = 15'd24492;
          5'd23: reciprocal_value = 15'd24421;
          5'd24: reciprocal_value = 15'd24350;
          5'd25: reciprocal_value = 15'd24280;
          5'd26: reciprocal_value = 15'd24210;
          5'd27: reciprocal_value = 15'd24140;
          5'd28: reciprocal_value = 15'd24071;
          5'd29: reciprocal_value = 15'd24002;
          5'd30: reciprocal_value = 15'd23933;
          5'd31: reciprocal_value = 15'd23865;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd3: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd23797;
          5'd1: reciprocal_value = 15'd23730;
          5'd2: reciprocal_value = 15'd23663;
          5'd3: reciprocal_value = 15'd23597;
          5'd4: reciprocal_value = 15'd23530;
          5'd5: reciprocal_value = 15'd23465;
          5'd6: reciprocal_value = 15'd23399;
          5'd7: reciprocal_value = 15'd23334;
          5'd8: reciprocal_value = 15'd23269;
          5'd9: reciprocal_value = 15'd23205;
          5'd10: reciprocal_value = 15'd23141;
          5'd11: reciprocal_value = 15'd23077;
          5'd12: reciprocal_value = 15'd23014;
          5'd13: reciprocal_value = 15'd22951;
          5'd14: reciprocal_value = 15'd22888;
          5'd15: reciprocal_value = 15'd22826;
          5'd16: reciprocal_value = 15'd22764;
          5'd17: reciprocal_value = 15'd22703;
          5'd18: reciprocal_value = 15'd22641;
          5'd19: reciprocal_value = 15'd22580;
          5'd20: reciprocal_value = 15'd22520;
          5'd21: reciprocal_value = 15'd22459;
          5'd22: reciprocal_value = 15'd22399;
          5'd23: reciprocal_value = 15'd22340;
          5'd24: reciprocal_value = 15'd22280;
          5'd25: reciprocal_value = 15'd22221;
          5'd26: reciprocal_value = 15'd22163;
          5'd27: reciprocal_value = 15'd22104;
          5'd28: reciprocal_value = 15'd22046;
          5'd29: reciprocal_value = 15'd21988;
          5'd30: reciprocal_value = 15'd21931;
          5'd31: reciprocal_value = 15'd21874;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd4: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd21817;
          5'd1: reciprocal_value = 15'd21760;
          5'd2: reciprocal_value = 15'd21704;
          5'd3: reciprocal_value = 15'd21648;
          5'd4: reciprocal_value = 15'd21592;
          5'd5: reciprocal_value = 15'd21537;
          5'd6: reciprocal_value = 15'd21482;
          5'd7: reciprocal_value = 15'd21427;
          5'd8: reciprocal_value = 15'd21372;
          5'd9: reciprocal_value = 15'd21318;
          5'd10: reciprocal_value = 15'd21264;
          5'd11: reciprocal_value = 15'd21210;
          5'd12: reciprocal_value = 15'd21157;
          5'd13: reciprocal_value = 15'd21103;
          5'd14: reciprocal_value = 15'd21050;
          5'd15: reciprocal_value = 15'd20998;
          5'd16: reciprocal_value = 15'd20945;
          5'd17: reciprocal_value = 15'd20893;
          5'd18: reciprocal_value = 15'd20841;
          5'd19: reciprocal_value = 15'd20790;
          5'd20: reciprocal_value = 15'd20738;
          5'd21: reciprocal_value = 15'd20687;
          5'd22: reciprocal_value = 15'd20636;
          5'd23: reciprocal_value = 15'd20586;
          5'd24: reciprocal_value = 15'd20535;
          5'd25: reciprocal_value = 15'd20485;
          5'd26: reciprocal_value = 15'd20435;
          5'd27: reciprocal_value = 15'd20385;
          5'd28: reciprocal_value = 15'd20336;
          5'd29: reciprocal_value = 15'd20287;
          5'd30: reciprocal_value = 15'd20238;
          5'd31: reciprocal_value = 15'd20189;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd5: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd20141;
          5'd1: reciprocal_value = 15'd20092;
          5'd2: reciprocal_value = 15'd20044;
          5'd3: reciprocal_value = 15'd19997;
          5'd4: reciprocal_value = 15'd19949;
          5'd5: reciprocal_value = 15'd19902;
          5'd6: reciprocal_value = 15'd19855;
          5'd7: reciprocal_value = 15'd19808;
          5'd8: reciprocal_value = 15'd19761;
          5'd9: reciprocal_value = 15'd19715;
          5'd10: reciprocal_value = 15'd19668;
          5'd11: reciprocal_value = 15'd19622;
          5'd12: reciprocal_value = 15'd19577;
          5'd13: reciprocal_value = 15'd19531;
          5'd14: reciprocal_value = 15'd19486;
          5'd15: reciprocal_value = 15'd19441;
          5'd16: reciprocal_value = 15'd19396;
          5'd17: reciprocal_value = 15'd19351;
          5'd18: reciprocal_value = 15'd19306;
          5'd19: reciprocal_value = 15'd19262;
          5'd20: reciprocal_value = 15'd19218;
          5'd21: reciprocal_value = 15'd19174;
          5'd22: reciprocal_value = 15'd19130;
          5'd23: reciprocal_value = 15'd19087;
          5'd24: reciprocal_value = 15'd19043;
          5'd25: reciprocal_value = 15'd19000;
          5'd26: reciprocal_value = 15'd18957;
          5'd27: reciprocal_value = 15'd18915;
          5'd28: reciprocal_value = 15'd18872;
          5'd29: reciprocal_value = 15'd18830;
          5'd30: reciprocal_value = 15'd18787;
          5'd31: reciprocal_value = 15'd18745;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd6: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd18704;
          5'd1: reciprocal_value = 15'd18662;
          5'd2: reciprocal_value = 15'd18621;
          5'd3: reciprocal_value = 15'd18579;
          5'd4: reciprocal_value = 15'd18538;
          5'd5: reciprocal_value = 15'd18497;
          5'd6: reciprocal_value = 15'd18457;
          5'd7: reciprocal_value = 15'd18416;
          5'd8: reciprocal_value = 15'd18376;
          5'd9: reciprocal_value = 15'd18336;
          5'd10: reciprocal_value = 15'd18296;
          5'd11: reciprocal_value = 15'd18256;
          5'd12: reciprocal_value = 15'd18216;
          5'd13: reciprocal_value = 15'd18177;
          5'd14: reciprocal_value = 15'd18138;
          5'd15: reciprocal_value = 15'd18098;
          5'd16: reciprocal_value = 15'd18059;
          5'd17: reciprocal_value = 15'd18021;
          5'd18: reciprocal_value = 15'd17982;
          5'd19: reciprocal_value = 15'd17944;
          5'd20: reciprocal_value = 15'd17905;
          5'd21: reciprocal_value = 15'd17867;
          5'd22: reciprocal_value = 15'd17829;
          5'd23: reciprocal_value = 15'd17791;
          5'd24: reciprocal_value = 15'd17754;
          5'd25: reciprocal_value = 15'd17716;
          5'd26: reciprocal_value = 15'd17679;
          5'd27: reciprocal_value = 15'd17642;
          5'd28: reciprocal_value = 15'd17605;
          5'd29: reciprocal_value = 15'd17568;
          5'd30: reciprocal_value = 15'd17531;
          5'd31: reciprocal_value = 15'd17494;
          default: reciprocal_value = 15'd0;
        endcase
      end
      3'd7: begin
        case (reciprocal_index[4:0])
          5'd0: reciprocal_value = 15'd17458;
          5'd1: reciprocal_value = 15'd17422;
          5'd2: reciprocal_value = 15'd17386;
          5'd3: reciprocal_value = 15'd17350;
          5'd4: reciprocal_value = 15'd17314;
          5'd5: reciprocal_value = 15'd17278;
          5'd6: reciprocal_value = 15'd17243;
          5'd7: reciprocal_value = 15'd17207;
          5'd8: reciprocal_value = 15'd17172;
          5'd9: reciprocal_value = 15'd17137;
          5'd10: reciprocal_value = 15'd17102;
          5'd11: reciprocal_value = 15'd17067;
          5'd12: reciprocal_value = 15'd17033;
          5'd13: reciprocal_value = 15'd16998;
          5'd14: reciprocal_value = 15'd16964;
          5'd15: reciprocal_value = 15'd16930;
          5'd16: reciprocal_value = 15'd16895;
          5'd17: reciprocal_value = 15'd16862;
          5'd18: reciprocal_value = 15'd16828;
          5'd19: reciprocal_value = 15'd16794;
          5'd20: reciprocal_value = 15'd16760;
          5'd21: reciprocal_value = 15'd16727;
          5'd22: reciprocal_value = 15'd16694;
          5'd23: reciprocal_value = 15'd16661;
          5'd24: reciprocal_value = 15'd16628;
          5'd25: reciprocal_value = 15'd16595;
          5'd26: reciprocal_value = 15'd16562;
          5'd27: reciprocal_value = 15'd16529;
          5'd28: reciprocal_value = 15'd16497;
          5'd29: reciprocal_value = 15'd16464;
          5'd30: reciprocal_value = 15'd16432;
          5'd31: reciprocal_value = 15'd16400;
          default: reciprocal_value = 15'd0;
        endcase
      end
      default: reciprocal_value = 15'd0;
    endcase
  end

endmodule
