// =============================================================================
// fu_jet_trig_table.v
// Octant cosine and sine table, written by rtl/gen/fu_jet_trig.py
// =============================================================================

module fu_jet_trig_table (
    input  wire [ 7:0] trig_index,
    output reg  [15:0] trig_cosine,
    output reg  [15:0] trig_sine
);

  always @(*) begin
    case (trig_index[7:5])
      3'd0: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd32768, 16'd0};
          5'd1: {trig_cosine, trig_sine} = {16'd32768, 16'd143};
          5'd2: {trig_cosine, trig_sine} = {16'd32767, 16'd286};
          5'd3: {trig_cosine, trig_sine} = {16'd32765, 16'd429};
          5'd4: {trig_cosine, trig_sine} = {16'd32763, 16'd572};
          5'd5: {trig_cosine, trig_sine} = {16'd32760, 16'd715};
          5'd6: {trig_cosine, trig_sine} = {16'd32757, 16'd858};
          5'd7: {trig_cosine, trig_sine} = {16'd32753, 16'd1001};
          5'd8: {trig_cosine, trig_sine} = {16'd32748, 16'd1144};
          5'd9: {trig_cosine, trig_sine} = {16'd32743, 16'd1286};
          5'd10: {trig_cosine, trig_sine} = {16'd32737, 16'd1429};
          5'd11: {trig_cosine, trig_sine} = {16'd32730, 16'd1572};
          5'd12: {trig_cosine, trig_sine} = {16'd32723, 16'd1715};
          5'd13: {trig_cosine, trig_sine} = {16'd32715, 16'd1858};
          5'd14: {trig_cosine, trig_sine} = {16'd32707, 16'd2000};
          5'd15: {trig_cosine, trig_sine} = {16'd32698, 16'd2143};
          5'd16: {trig_cosine, trig_sine} = {16'd32688, 16'd2286};
          5'd17: {trig_cosine, trig_sine} = {16'd32678, 16'd2428};
          5'd18: {trig_cosine, trig_sine} = {16'd32667, 16'd2571};
          5'd19: {trig_cosine, trig_sine} = {16'd32655, 16'd2713};
          5'd20: {trig_cosine, trig_sine} = {16'd32643, 16'd2856};
          5'd21: {trig_cosine, trig_sine} = {16'd32631, 16'd2998};
          5'd22: {trig_cosine, trig_sine} = {16'd32617, 16'd3141};
          5'd23: {trig_cosine, trig_sine} = {16'd32603, 16'd3283};
          5'd24: {trig_cosine, trig_sine} = {16'd32588, 16'd3425};
          5'd25: {trig_cosine, trig_sine} = {16'd32573, 16'd3567};
          5'd26: {trig_cosine, trig_sine} = {16'd32557, 16'd3709};
          5'd27: {trig_cosine, trig_sine} = {16'd32541, 16'd3851};
          5'd28: {trig_cosine, trig_sine} = {16'd32524, 16'd3993};
          5'd29: {trig_cosine, trig_sine} = {16'd32506, 16'd4135};
          5'd30: {trig_cosine, trig_sine} = {16'd32488, 16'd4277};
          5'd31: {trig_cosine, trig_sine} = {16'd32469, 16'd4419};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      3'd1: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd32449, 16'd4560};
          5'd1: {trig_cosine, trig_sine} = {16'd32429, 16'd4702};
          5'd2: {trig_cosine, trig_sine} = {16'd32408, 16'd4843};
          5'd3: {trig_cosine, trig_sine} = {16'd32387, 16'd4985};
          5'd4: {trig_cosine, trig_sine} = {16'd32365, 16'd5126};
          5'd5: {trig_cosine, trig_sine} = {16'd32342, 16'd5267};
          5'd6: {trig_cosine, trig_sine} = {16'd32319, 16'd5408};
          5'd7: {trig_cosine, trig_sine} = {16'd32295, 16'd5549};
          5'd8: {trig_cosine, trig_sine} = {16'd32270, 16'd5690};
          5'd9: {trig_cosine, trig_sine} = {16'd32245, 16'd5831};
          5'd10: {trig_cosine, trig_sine} = {16'd32219, 16'd5971};
          5'd11: {trig_cosine, trig_sine} = {16'd32193, 16'd6112};
          5'd12: {trig_cosine, trig_sine} = {16'd32166, 16'd6252};
          5'd13: {trig_cosine, trig_sine} = {16'd32138, 16'd6393};
          5'd14: {trig_cosine, trig_sine} = {16'd32110, 16'd6533};
          5'd15: {trig_cosine, trig_sine} = {16'd32081, 16'd6673};
          5'd16: {trig_cosine, trig_sine} = {16'd32052, 16'd6813};
          5'd17: {trig_cosine, trig_sine} = {16'd32022, 16'd6953};
          5'd18: {trig_cosine, trig_sine} = {16'd31991, 16'd7092};
          5'd19: {trig_cosine, trig_sine} = {16'd31960, 16'd7232};
          5'd20: {trig_cosine, trig_sine} = {16'd31928, 16'd7371};
          5'd21: {trig_cosine, trig_sine} = {16'd31896, 16'd7510};
          5'd22: {trig_cosine, trig_sine} = {16'd31863, 16'd7650};
          5'd23: {trig_cosine, trig_sine} = {16'd31829, 16'd7788};
          5'd24: {trig_cosine, trig_sine} = {16'd31795, 16'd7927};
          5'd25: {trig_cosine, trig_sine} = {16'd31760, 16'd8066};
          5'd26: {trig_cosine, trig_sine} = {16'd31724, 16'd8204};
          5'd27: {trig_cosine, trig_sine} = {16'd31688, 16'd8343};
          5'd28: {trig_cosine, trig_sine} = {16'd31651, 16'd8481};
          5'd29: {trig_cosine, trig_sine} = {16'd31614, 16'd8619};
          5'd30: {trig_cosine, trig_sine} = {16'd31576, 16'd8757};
          5'd31: {trig_cosine, trig_sine} = {16'd31538, 16'd8895};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      3'd2: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd31499, 16'd9032};
          5'd1: {trig_cosine, trig_sine} = {16'd31459, 16'd9169};
          5'd2: {trig_cosine, trig_sine} = {16'd31419, 16'd9307};
          5'd3: {trig_cosine, trig_sine} = {16'd31378, 16'd9444};
          5'd4: {trig_cosine, trig_sine} = {16'd31336, 16'd9580};
          5'd5: {trig_cosine, trig_sine} = {16'd31294, 16'd9717};
          5'd6: {trig_cosine, trig_sine} = {16'd31251, 16'd9854};
          5'd7: {trig_cosine, trig_sine} = {16'd31208, 16'd9990};
          5'd8: {trig_cosine, trig_sine} = {16'd31164, 16'd10126};
          5'd9: {trig_cosine, trig_sine} = {16'd31120, 16'd10262};
          5'd10: {trig_cosine, trig_sine} = {16'd31075, 16'd10397};
          5'd11: {trig_cosine, trig_sine} = {16'd31029, 16'd10533};
          5'd12: {trig_cosine, trig_sine} = {16'd30983, 16'd10668};
          5'd13: {trig_cosine, trig_sine} = {16'd30936, 16'd10803};
          5'd14: {trig_cosine, trig_sine} = {16'd30888, 16'd10938};
          5'd15: {trig_cosine, trig_sine} = {16'd30840, 16'd11073};
          5'd16: {trig_cosine, trig_sine} = {16'd30792, 16'd11207};
          5'd17: {trig_cosine, trig_sine} = {16'd30743, 16'd11342};
          5'd18: {trig_cosine, trig_sine} = {16'd30693, 16'd11476};
          5'd19: {trig_cosine, trig_sine} = {16'd30643, 16'd11609};
          5'd20: {trig_cosine, trig_sine} = {16'd30592, 16'd11743};
          5'd21: {trig_cosine, trig_sine} = {16'd30540, 16'd11876};
          5'd22: {trig_cosine, trig_sine} = {16'd30488, 16'd12010};
          5'd23: {trig_cosine, trig_sine} = {16'd30435, 16'd12142};
          5'd24: {trig_cosine, trig_sine} = {16'd30382, 16'd12275};
          5'd25: {trig_cosine, trig_sine} = {16'd30328, 16'd12408};
          5'd26: {trig_cosine, trig_sine} = {16'd30274, 16'd12540};
          5'd27: {trig_cosine, trig_sine} = {16'd30219, 16'd12672};
          5'd28: {trig_cosine, trig_sine} = {16'd30163, 16'd12803};
          5'd29: {trig_cosine, trig_sine} = {16'd30107, 16'd12935};
          5'd30: {trig_cosine, trig_sine} = {16'd30050, 16'd13066};
          5'd31: {trig_cosine, trig_sine} = {16'd29993, 16'd13197};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      3'd3: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd29935, 16'd13328};
          5'd1: {trig_cosine, trig_sine} = {16'd29877, 16'd13458};
          5'd2: {trig_cosine, trig_sine} = {16'd29818, 16'd13589};
          5'd3: {trig_cosine, trig_sine} = {16'd29758, 16'd13719};
          5'd4: {trig_cosine, trig_sine} = {16'd29698, 16'd13848};
          5'd5: {trig_cosine, trig_sine} = {16'd29637, 16'd13978};
          5'd6: {trig_cosine, trig_sine} = {16'd29576, 16'd14107};
          5'd7: {trig_cosine, trig_sine} = {16'd29514, 16'd14236};
          5'd8: {trig_cosine, trig_sine} = {16'd29452, 16'd14365};
          5'd9: {trig_cosine, trig_sine} = {16'd29389, 16'd14493};
          5'd10: {trig_cosine, trig_sine} = {16'd29325, 16'd14621};
          5'd11: {trig_cosine, trig_sine} = {16'd29261, 16'd14749};
          5'd12: {trig_cosine, trig_sine} = {16'd29197, 16'd14876};
          5'd13: {trig_cosine, trig_sine} = {16'd29131, 16'd15004};
          5'd14: {trig_cosine, trig_sine} = {16'd29066, 16'd15131};
          5'd15: {trig_cosine, trig_sine} = {16'd28999, 16'd15257};
          5'd16: {trig_cosine, trig_sine} = {16'd28932, 16'd15384};
          5'd17: {trig_cosine, trig_sine} = {16'd28865, 16'd15510};
          5'd18: {trig_cosine, trig_sine} = {16'd28797, 16'd15636};
          5'd19: {trig_cosine, trig_sine} = {16'd28729, 16'd15761};
          5'd20: {trig_cosine, trig_sine} = {16'd28660, 16'd15886};
          5'd21: {trig_cosine, trig_sine} = {16'd28590, 16'd16011};
          5'd22: {trig_cosine, trig_sine} = {16'd28520, 16'd16136};
          5'd23: {trig_cosine, trig_sine} = {16'd28449, 16'd16260};
          5'd24: {trig_cosine, trig_sine} = {16'd28378, 16'd16384};
          5'd25: {trig_cosine, trig_sine} = {16'd28306, 16'd16508};
          5'd26: {trig_cosine, trig_sine} = {16'd28234, 16'd16631};
          5'd27: {trig_cosine, trig_sine} = {16'd28161, 16'd16754};
          5'd28: {trig_cosine, trig_sine} = {16'd28088, 16'd16877};
          5'd29: {trig_cosine, trig_sine} = {16'd28014, 16'd16999};
          5'd30: {trig_cosine, trig_sine} = {16'd27939, 16'd17121};
          5'd31: {trig_cosine, trig_sine} = {16'd27864, 16'd17243};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      3'd4: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd27789, 16'd17364};
          5'd1: {trig_cosine, trig_sine} = {16'd27713, 16'd17485};
          5'd2: {trig_cosine, trig_sine} = {16'd27636, 16'd17606};
          5'd3: {trig_cosine, trig_sine} = {16'd27559, 16'd17727};
          5'd4: {trig_cosine, trig_sine} = {16'd27482, 16'd17847};
          5'd5: {trig_cosine, trig_sine} = {16'd27403, 16'd17966};
          5'd6: {trig_cosine, trig_sine} = {16'd27325, 16'd18086};
          5'd7: {trig_cosine, trig_sine} = {16'd27246, 16'd18205};
          5'd8: {trig_cosine, trig_sine} = {16'd27166, 16'd18324};
          5'd9: {trig_cosine, trig_sine} = {16'd27086, 16'd18442};
          5'd10: {trig_cosine, trig_sine} = {16'd27005, 16'd18560};
          5'd11: {trig_cosine, trig_sine} = {16'd26924, 16'd18678};
          5'd12: {trig_cosine, trig_sine} = {16'd26842, 16'd18795};
          5'd13: {trig_cosine, trig_sine} = {16'd26760, 16'd18912};
          5'd14: {trig_cosine, trig_sine} = {16'd26677, 16'd19028};
          5'd15: {trig_cosine, trig_sine} = {16'd26594, 16'd19145};
          5'd16: {trig_cosine, trig_sine} = {16'd26510, 16'd19261};
          5'd17: {trig_cosine, trig_sine} = {16'd26426, 16'd19376};
          5'd18: {trig_cosine, trig_sine} = {16'd26341, 16'd19491};
          5'd19: {trig_cosine, trig_sine} = {16'd26255, 16'd19606};
          5'd20: {trig_cosine, trig_sine} = {16'd26170, 16'd19720};
          5'd21: {trig_cosine, trig_sine} = {16'd26083, 16'd19834};
          5'd22: {trig_cosine, trig_sine} = {16'd25997, 16'd19948};
          5'd23: {trig_cosine, trig_sine} = {16'd25909, 16'd20061};
          5'd24: {trig_cosine, trig_sine} = {16'd25822, 16'd20174};
          5'd25: {trig_cosine, trig_sine} = {16'd25733, 16'd20286};
          5'd26: {trig_cosine, trig_sine} = {16'd25645, 16'd20399};
          5'd27: {trig_cosine, trig_sine} = {16'd25555, 16'd20510};
          5'd28: {trig_cosine, trig_sine} = {16'd25466, 16'd20622};
          5'd29: {trig_cosine, trig_sine} = {16'd25375, 16'd20732};
          5'd30: {trig_cosine, trig_sine} = {16'd25285, 16'd20843};
          5'd31: {trig_cosine, trig_sine} = {16'd25193, 16'd20953};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      3'd5: begin
        case (trig_index[4:0])
          5'd0: {trig_cosine, trig_sine} = {16'd25102, 16'd21063};
          5'd1: {trig_cosine, trig_sine} = {16'd25010, 16'd21172};
          5'd2: {trig_cosine, trig_sine} = {16'd24917, 16'd21281};
          5'd3: {trig_cosine, trig_sine} = {16'd24824, 16'd21390};
          5'd4: {trig_cosine, trig_sine} = {16'd24730, 16'd21498};
          5'd5: {trig_cosine, trig_sine} = {16'd24636, 16'd21605};
          5'd6: {trig_cosine, trig_sine} = {16'd24542, 16'd21713};
          5'd7: {trig_cosine, trig_sine} = {16'd24447, 16'd21820};
          5'd8: {trig_cosine, trig_sine} = {16'd24351, 16'd21926};
          5'd9: {trig_cosine, trig_sine} = {16'd24255, 16'd22032};
          5'd10: {trig_cosine, trig_sine} = {16'd24159, 16'd22138};
          5'd11: {trig_cosine, trig_sine} = {16'd24062, 16'd22243};
          5'd12: {trig_cosine, trig_sine} = {16'd23965, 16'd22348};
          5'd13: {trig_cosine, trig_sine} = {16'd23867, 16'd22452};
          5'd14: {trig_cosine, trig_sine} = {16'd23769, 16'd22556};
          5'd15: {trig_cosine, trig_sine} = {16'd23670, 16'd22659};
          5'd16: {trig_cosine, trig_sine} = {16'd23571, 16'd22763};
          5'd17: {trig_cosine, trig_sine} = {16'd23472, 16'd22865};
          5'd18: {trig_cosine, trig_sine} = {16'd23372, 16'd22967};
          5'd19: {trig_cosine, trig_sine} = {16'd23271, 16'd23069};
          5'd20: {trig_cosine, trig_sine} = {16'd23170, 16'd23170};
          default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
        endcase
      end
      default: {trig_cosine, trig_sine} = {16'd0, 16'd0};
    endcase
  end

endmodule
