// =============================================================================
// slv_setup_seed.sv : reciprocal seed table, written by gen/slv_setup_program.py
// =============================================================================

module slv_setup_seed
  import slv_pkg::*;
(
    input  logic [SETUP_SEED_INDEX_W-1:0]    seed_index,
    output logic [SETUP_SEED_FRACTION_W-1:0] seed_fraction
);

  always_comb begin
    case (seed_index)
      6'd0: seed_fraction = 10'd1008;
      6'd1: seed_fraction = 10'd977;
      6'd2: seed_fraction = 10'd947;
      6'd3: seed_fraction = 10'd918;
      6'd4: seed_fraction = 10'd889;
      6'd5: seed_fraction = 10'd862;
      6'd6: seed_fraction = 10'd835;
      6'd7: seed_fraction = 10'd809;
      6'd8: seed_fraction = 10'd784;
      6'd9: seed_fraction = 10'd759;
      6'd10: seed_fraction = 10'd735;
      6'd11: seed_fraction = 10'd712;
      6'd12: seed_fraction = 10'd689;
      6'd13: seed_fraction = 10'd667;
      6'd14: seed_fraction = 10'd646;
      6'd15: seed_fraction = 10'd625;
      6'd16: seed_fraction = 10'd604;
      6'd17: seed_fraction = 10'd584;
      6'd18: seed_fraction = 10'd565;
      6'd19: seed_fraction = 10'd546;
      6'd20: seed_fraction = 10'd527;
      6'd21: seed_fraction = 10'd509;
      6'd22: seed_fraction = 10'd491;
      6'd23: seed_fraction = 10'd474;
      6'd24: seed_fraction = 10'd457;
      6'd25: seed_fraction = 10'd440;
      6'd26: seed_fraction = 10'd424;
      6'd27: seed_fraction = 10'd408;
      6'd28: seed_fraction = 10'd393;
      6'd29: seed_fraction = 10'd378;
      6'd30: seed_fraction = 10'd363;
      6'd31: seed_fraction = 10'd348;
      6'd32: seed_fraction = 10'd334;
      6'd33: seed_fraction = 10'd320;
      6'd34: seed_fraction = 10'd307;
      6'd35: seed_fraction = 10'd293;
      6'd36: seed_fraction = 10'd280;
      6'd37: seed_fraction = 10'd267;
      6'd38: seed_fraction = 10'd255;
      6'd39: seed_fraction = 10'd242;
      6'd40: seed_fraction = 10'd230;
      6'd41: seed_fraction = 10'd218;
      6'd42: seed_fraction = 10'd207;
      6'd43: seed_fraction = 10'd195;
      6'd44: seed_fraction = 10'd184;
      6'd45: seed_fraction = 10'd173;
      6'd46: seed_fraction = 10'd162;
      6'd47: seed_fraction = 10'd152;
      6'd48: seed_fraction = 10'd141;
      6'd49: seed_fraction = 10'd131;
      6'd50: seed_fraction = 10'd121;
      6'd51: seed_fraction = 10'd111;
      6'd52: seed_fraction = 10'd101;
      6'd53: seed_fraction = 10'd92;
      6'd54: seed_fraction = 10'd82;
      6'd55: seed_fraction = 10'd73;
      6'd56: seed_fraction = 10'd64;
      6'd57: seed_fraction = 10'd55;
      6'd58: seed_fraction = 10'd46;
      6'd59: seed_fraction = 10'd37;
      6'd60: seed_fraction = 10'd29;
      6'd61: seed_fraction = 10'd20;
      6'd62: seed_fraction = 10'd12;
      6'd63: seed_fraction = 10'd4;
      default: seed_fraction = '0;
    endcase
  end

endmodule
