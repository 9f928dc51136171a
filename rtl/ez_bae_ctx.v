// Context read, update and write back of the two regular bins of a bundle.
module ez_bae_ctx (
    clk,
    aresetn,
    adv,
    in_valid,
    in_bnd,
    enc_state,
    enc_wr_en,
    enc_wr_addr0,
    enc_wr_addr1,
    enc_wr_data0,
    enc_wr_data1,
    mb_written,
    mb_written_addr,
    out_valid,
    out_bnd,
    out_state0,
    out_state1,
    out_lps0,
    out_lps1
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire adv;
  input wire in_valid;
  input wire [EZ_BND_W-1:0] in_bnd;
  input wire [EZ_CTX_BANK_W-1:0] enc_state;
  output reg [1:0] enc_wr_en;
  output reg [EZ_CTX_IDX_W-1:0] enc_wr_addr0;
  output reg [EZ_CTX_IDX_W-1:0] enc_wr_addr1;
  output reg [EZ_CTX_STATE_W-1:0] enc_wr_data0;
  output reg [EZ_CTX_STATE_W-1:0] enc_wr_data1;
  output reg mb_written;  // an MB_END bundle was written back last cycle
  output reg [EZ_MB_ADDR_W-1:0] mb_written_addr;
  output wire out_valid;
  output wire [EZ_BND_W-1:0] out_bnd;
  output wire [5:0] out_state0;  // pStateIdx before the update
  output wire [5:0] out_state1;
  output wire out_lps0;
  output wire out_lps1;

  localparam integer SW = EZ_CTX_STATE_W;
  localparam integer BANK_PAD_W = (1 << EZ_CTX_IDX_W) * SW;

  // STATE TRANSITIONS
  function automatic [5:0] trans_lps;
    input [5:0] state;
    begin
      case (state)
        6'd0: trans_lps = 6'd0;
        6'd1: trans_lps = 6'd0;
        6'd2: trans_lps = 6'd1;
        6'd3: trans_lps = 6'd2;
        6'd4: trans_lps = 6'd2;
        6'd5: trans_lps = 6'd4;
        6'd6: trans_lps = 6'd4;
        6'd7: trans_lps = 6'd5;
        6'd8: trans_lps = 6'd6;
        6'd9: trans_lps = 6'd7;
        6'd10: trans_lps = 6'd8;
        6'd11: trans_lps = 6'd9;
        6'd12: trans_lps = 6'd9;
        6'd13: trans_lps = 6'd11;
        6'd14: trans_lps = 6'd11;
        6'd15: trans_lps = 6'd12;
        6'd16: trans_lps = 6'd13;
        6'd17: trans_lps = 6'd13;
        6'd18: trans_lps = 6'd15;
        6'd19: trans_lps = 6'd15;
        6'd20: trans_lps = 6'd16;
        6'd21: trans_lps = 6'd16;
        6'd22: trans_lps = 6'd18;
        6'd23: trans_lps = 6'd18;
        6'd24: trans_lps = 6'd19;
        6'd25: trans_lps = 6'd19;
        6'd26: trans_lps = 6'd21;
        6'd27: trans_lps = 6'd21;
        6'd28: trans_lps = 6'd22;
        6'd29: trans_lps = 6'd22;
        6'd30: trans_lps = 6'd23;
        6'd31: trans_lps = 6'd24;
        6'd32: trans_lps = 6'd24;
        6'd33: trans_lps = 6'd25;
        6'd34: trans_lps = 6'd26;
        6'd35: trans_lps = 6'd26;
        6'd36: trans_lps = 6'd27;
        6'd37: trans_lps = 6'd27;
        6'd38: trans_lps = 6'd28;
        6'd39: trans_lps = 6'd29;
        6'd40: trans_lps = 6'd29;
        6'd41: trans_lps = 6'd30;
        6'd42: trans_lps = 6'd30;
        6'd43: trans_lps = 6'd30;
        6'd44: trans_lps = 6'd31;
        6'd45: trans_lps = 6'd32;
        6'd46: trans_lps = 6'd32;
        6'd47: trans_lps = 6'd33;
        6'd48: trans_lps = 6'd33;
        6'd49: trans_lps = 6'd33;
        6'd50: trans_lps = 6'd34;
        6'd51: trans_lps = 6'd34;
        6'd52: trans_lps = 6'd35;
        6'd53: trans_lps = 6'd35;
        6'd54: trans_lps = 6'd35;
        6'd55: trans_lps = 6'd36;
        6'd56: trans_lps = 6'd36;
        6'd57: trans_lps = 6'd36;
        6'd58: trans_lps = 6'd37;
        6'd59: trans_lps = 6'd37;
        6'd60: trans_lps = 6'd37;
        6'd61: trans_lps = 6'd38;
        6'd62: trans_lps = 6'd38;
        default: trans_lps = 6'd63;
      endcase
    end
  endfunction

  function automatic [SW-1:0] next_state;
    input [SW-1:0] state;
    input bin;
    reg [5:0] index;
    begin
      index = state[SW-1:1];
      if (bin == state[0]) next_state = {(index < 6'd62) ? index + 6'd1 : index, state[0]};
      else next_state = {trans_lps(index), (index == 6'd0) ? ~state[0] : state[0]};
    end
  endfunction

  // FORWARDING FROM THE WRITES NOT YET IN THE BANK
  function automatic [SW-1:0] forward;
    input [EZ_CTX_IDX_W-1:0] ctx;
    input [SW-1:0] value;
    input [1:0] wr_en;
    input [EZ_CTX_IDX_W-1:0] wr_addr0;
    input [EZ_CTX_IDX_W-1:0] wr_addr1;
    input [SW-1:0] wr_data0;
    input [SW-1:0] wr_data1;
    begin
      if (wr_en[1] && wr_addr1 == ctx) forward = wr_data1;
      else if (wr_en[0] && wr_addr0 == ctx) forward = wr_data0;
      else forward = value;
    end
  endfunction

  // READ
  wire [EZ_CTX_IDX_W-1:0] in_ctx0 = in_bnd[EZ_B_REG0_CTX+:EZ_CTX_IDX_W];
  wire [EZ_CTX_IDX_W-1:0] in_ctx1 = in_bnd[EZ_B_REG1_CTX+:EZ_CTX_IDX_W];
  // Pad the bank to a power of two so a stray index reads zero.
  wire [BANK_PAD_W-1:0] bank = {{(BANK_PAD_W - EZ_CTX_BANK_W) {1'b0}}, enc_state};
  wire [SW-1:0] read0 = forward(
      in_ctx0,
      bank[in_ctx0*SW+:SW],
      enc_wr_en,
      enc_wr_addr0,
      enc_wr_addr1,
      enc_wr_data0,
      enc_wr_data1
  );
  wire [SW-1:0] read1 = forward(
      in_ctx1,
      bank[in_ctx1*SW+:SW],
      enc_wr_en,
      enc_wr_addr0,
      enc_wr_addr1,
      enc_wr_data0,
      enc_wr_data1
  );

  reg s1_valid_reg;
  reg [EZ_BND_W-1:0] s1_bnd_reg;
  reg [SW-1:0] s1_state0_reg;
  reg [SW-1:0] s1_state1_reg;

  wire [EZ_CTX_IDX_W-1:0] ctx0 = s1_bnd_reg[EZ_B_REG0_CTX+:EZ_CTX_IDX_W];
  wire [EZ_CTX_IDX_W-1:0] ctx1 = s1_bnd_reg[EZ_B_REG1_CTX+:EZ_CTX_IDX_W];
  wire [SW-1:0] held0 = forward(
      ctx0, s1_state0_reg, enc_wr_en, enc_wr_addr0, enc_wr_addr1, enc_wr_data0, enc_wr_data1
  );
  wire [SW-1:0] held1 = forward(
      ctx1, s1_state1_reg, enc_wr_en, enc_wr_addr0, enc_wr_addr1, enc_wr_data0, enc_wr_data1
  );

  always @(posedge clk) begin
    if (!aresetn) s1_valid_reg <= 1'b0;
    else if (adv) s1_valid_reg <= in_valid;
  end

  // A held bundle keeps taking in the writes that land while it waits.
  always @(posedge clk) begin
    if (adv) begin
      s1_bnd_reg    <= in_bnd;
      s1_state0_reg <= read0;
      s1_state1_reg <= read1;
    end else begin
      s1_state0_reg <= held0;
      s1_state1_reg <= held1;
    end
  end

  // UPDATE
  wire is_bins = s1_bnd_reg[EZ_BND_KIND+:2] == EZ_BND_BINS;
  wire [1:0] reg_count = s1_bnd_reg[EZ_B_REG_COUNT+:2];
  wire bin0 = s1_bnd_reg[EZ_B_REG0_BIN];
  wire bin1 = s1_bnd_reg[EZ_B_REG1_BIN];
  wire ctx_bin0 = is_bins && reg_count != 2'd0 && !s1_bnd_reg[EZ_B_REG0_TERM];
  wire ctx_bin1 = is_bins && reg_count == 2'd2 && !s1_bnd_reg[EZ_B_REG1_TERM];
  wire chain = ctx_bin0 && ctx1 == ctx0;
  wire [SW-1:0] new0 = next_state(held0, bin0);
  wire [SW-1:0] state1 = chain ? new0 : held1;
  wire [SW-1:0] new1 = next_state(state1, bin1);

  // WRITE BACK
  always @(posedge clk) begin
    if (!aresetn) begin
      enc_wr_en  <= 2'b00;
      mb_written <= 1'b0;
    end else begin
      enc_wr_en  <= (adv && s1_valid_reg) ? {ctx_bin1, ctx_bin0} : 2'b00;
      mb_written <= adv && s1_valid_reg && is_bins && s1_bnd_reg[EZ_B_MB_END];
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      mb_written_addr <= s1_bnd_reg[EZ_B_MB_ADDR+:EZ_MB_ADDR_W];
      enc_wr_addr0 <= ctx0;
      enc_wr_addr1 <= ctx1;
      enc_wr_data0 <= new0;
      enc_wr_data1 <= new1;
    end
  end

  assign out_valid  = s1_valid_reg;
  assign out_bnd    = s1_bnd_reg;
  assign out_state0 = held0[SW-1:1];
  assign out_state1 = state1[SW-1:1];
  assign out_lps0   = bin0 != held0[0];
  assign out_lps1   = bin1 != state1[0];

endmodule
