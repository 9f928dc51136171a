// transIdxLPS of the arithmetic coder, the pStateIdx that follows an LPS.
module ez_trans_lps_rom (
    input  wire [5:0] state,
    output reg  [5:0] next_state
);

  always @(*) begin
    case (state)
      6'd0: next_state = 6'd0;
      6'd1: next_state = 6'd0;
      6'd2: next_state = 6'd1;
      6'd3: next_state = 6'd2;
      6'd4: next_state = 6'd2;
      6'd5: next_state = 6'd4;
      6'd6: next_state = 6'd4;
      6'd7: next_state = 6'd5;
      6'd8: next_state = 6'd6;
      6'd9: next_state = 6'd7;
      6'd10: next_state = 6'd8;
      6'd11: next_state = 6'd9;
      6'd12: next_state = 6'd9;
      6'd13: next_state = 6'd11;
      6'd14: next_state = 6'd11;
      6'd15: next_state = 6'd12;
      6'd16: next_state = 6'd13;
      6'd17: next_state = 6'd13;
      6'd18: next_state = 6'd15;
      6'd19: next_state = 6'd15;
      6'd20: next_state = 6'd16;
      6'd21: next_state = 6'd16;
      6'd22: next_state = 6'd18;
      6'd23: next_state = 6'd18;
      6'd24: next_state = 6'd19;
      6'd25: next_state = 6'd19;
      6'd26: next_state = 6'd21;
      6'd27: next_state = 6'd21;
      6'd28: next_state = 6'd22;
      6'd29: next_state = 6'd22;
      6'd30: next_state = 6'd23;
      6'd31: next_state = 6'd24;
      6'd32: next_state = 6'd24;
      6'd33: next_state = 6'd25;
      6'd34: next_state = 6'd26;
      6'd35: next_state = 6'd26;
      6'd36: next_state = 6'd27;
      6'd37: next_state = 6'd27;
      6'd38: next_state = 6'd28;
      6'd39: next_state = 6'd29;
      6'd40: next_state = 6'd29;
      6'd41: next_state = 6'd30;
      6'd42: next_state = 6'd30;
      6'd43: next_state = 6'd30;
      6'd44: next_state = 6'd31;
      6'd45: next_state = 6'd32;
      6'd46: next_state = 6'd32;
      6'd47: next_state = 6'd33;
      6'd48: next_state = 6'd33;
      6'd49: next_state = 6'd33;
      6'd50: next_state = 6'd34;
      6'd51: next_state = 6'd34;
      6'd52: next_state = 6'd35;
      6'd53: next_state = 6'd35;
      6'd54: next_state = 6'd35;
      6'd55: next_state = 6'd36;
      6'd56: next_state = 6'd36;
      6'd57: next_state = 6'd36;
      6'd58: next_state = 6'd37;
      6'd59: next_state = 6'd37;
      6'd60: next_state = 6'd37;
      6'd61: next_state = 6'd38;
      6'd62: next_state = 6'd38;
      default: next_state = 6'd63;
    endcase
  end

endmodule
