// Context window of the residual block parser, loaded from the decode bank by residual category.
module ez_dec_resid_window (
    clk,
    aresetn,
    load,
    load_cat,
    load_field,
    load_cbf_ctx,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    write_a,
    slot_a,
    state_a,
    write_b,
    b_second,
    slot_b0,
    slot_b1,
    state_b,
    window,
    loaded
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 64;
  localparam integer USED_SLOTS = 41;
  localparam integer GROUPS = 12;  // six categories, frame and field
  localparam integer SIG_SLOT = 0;
  localparam integer LAST_SLOT = 15;
  localparam integer LEVEL_SLOT = 30;
  localparam integer CBF_SLOT = 40;

  // coded_block_flag contexts of frame 4:2:0 coding
  localparam integer CBF_FIRST = 85;
  localparam integer CBF_COUNT = 20;
  localparam integer CBF_PADDED = 32;

  input wire clk;
  input wire aresetn;
  input wire load;  // a block starts
  input wire [3:0] load_cat;
  input wire load_field;
  input wire [EZ_CTX_IDX_W-1:0] load_cbf_ctx;
  // Only the residual and coded_block_flag contexts are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] wr_en;  // context writes not yet in the bank
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  input wire write_a;
  input wire [5:0] slot_a;
  input wire [EZ_CTX_STATE_W-1:0] state_a;
  input wire write_b;
  input wire b_second;  // the second bin followed a first bin of 1
  input wire [5:0] slot_b0;
  input wire [5:0] slot_b1;
  input wire [EZ_CTX_STATE_W-1:0] state_b;
  output wire [SLOTS*EZ_CTX_STATE_W-1:0] window;
  output wire [SLOTS*EZ_CTX_STATE_W-1:0] loaded;  // the slots as a load sets them

  // GROUP MAP
  // Slot s of group g always holds the same context, so a load is a choice
  // among twelve constant bank fields. Groups 6 to 11 are the field
  // significance and last contexts of groups 0 to 5. Slots 0 to 14 hold significance,
  // 15 to 29 last and 30 to 39 level contexts. A slot past the category's
  // own contexts holds whatever context follows and is never written.
  function integer group_ctx;
    input integer category;
    input integer slot;
    integer sig_base;
    integer last_base;
    integer level_base;
    begin
      case (category % 6)
        0: begin
          sig_base   = (category < 6) ? 105 : 277;
          last_base  = (category < 6) ? 166 : 338;
          level_base = 227;
        end
        1: begin
          sig_base   = (category < 6) ? 120 : 292;
          last_base  = (category < 6) ? 181 : 353;
          level_base = 237;
        end
        2: begin
          sig_base   = (category < 6) ? 134 : 306;
          last_base  = (category < 6) ? 195 : 367;
          level_base = 247;
        end
        3: begin
          sig_base   = (category < 6) ? 149 : 321;
          last_base  = (category < 6) ? 210 : 382;
          level_base = 257;
        end
        4: begin
          sig_base   = (category < 6) ? 152 : 324;
          last_base  = (category < 6) ? 213 : 385;
          level_base = 266;
        end
        default: begin
          sig_base   = (category < 6) ? 402 : 436;
          last_base  = (category < 6) ? 417 : 451;
          level_base = 426;
        end
      endcase
      if (slot < LAST_SLOT) group_ctx = sig_base + slot - SIG_SLOT;
      else if (slot < LEVEL_SLOT) group_ctx = last_base + slot - LAST_SLOT;
      else group_ctx = level_base + slot - LEVEL_SLOT;
    end
  endfunction

  // Categories past 8x8 luma decode with the 8x8 group, as the parser does.
  reg [2:0] category_group;
  always @(*) begin
    case (load_cat)
      EZ_CAT_LUMA_DC:   category_group = 3'd0;
      EZ_CAT_LUMA_AC:   category_group = 3'd1;
      EZ_CAT_LUMA_4X4:  category_group = 3'd2;
      EZ_CAT_CHROMA_DC: category_group = 3'd3;
      EZ_CAT_CHROMA_AC: category_group = 3'd4;
      default:          category_group = 3'd5;
    endcase
  end
  wire [3:0] group = {1'b0, category_group} + (load_field ? 4'd6 : 4'd0);

  // CODED_BLOCK_FLAG READ
  // Only the twenty flag contexts are read, from a field padded to a power
  // of two so the offset never runs past its end.
  wire [EZ_CTX_IDX_W-1:0] cbf_offset = load_cbf_ctx - CBF_FIRST[EZ_CTX_IDX_W-1:0];
  wire [CBF_PADDED*EZ_CTX_STATE_W-1:0] cbf_field = {
    {((CBF_PADDED - CBF_COUNT) * EZ_CTX_STATE_W) {1'b0}},
    dec_state[CBF_FIRST*EZ_CTX_STATE_W+:CBF_COUNT*EZ_CTX_STATE_W]
  };
  wire cbf_in_group = cbf_offset < CBF_COUNT[EZ_CTX_IDX_W-1:0];
  wire [EZ_CTX_STATE_W-1:0] cbf_bank =
      cbf_in_group ? cbf_field[cbf_offset[4:0]*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] : {EZ_CTX_STATE_W{1'b0}};

  // WINDOW VALID
  // The slots hold no state until the first block loads them, and the
  // engine decodes from the parser's request states even while no request
  // is valid. The window reads as zero until then, so those states are
  // never unknown after reset.
  reg valid_reg;

  always @(posedge clk) begin
    if (!aresetn) valid_reg <= 1'b0;
    else if (load) valid_reg <= 1'b1;
  end

  // SLOTS
  genvar slot;
  genvar candidate;
  generate
    for (slot = 0; slot < USED_SLOTS; slot = slot + 1) begin : g_slot
      localparam [5:0] INDEX = slot;
      reg     [       EZ_CTX_STATE_W-1:0] state_reg;
      reg     [         EZ_CTX_IDX_W-1:0] load_ctx;
      reg     [       EZ_CTX_STATE_W-1:0] bank_value;
      reg     [       EZ_CTX_STATE_W-1:0] load_value;
      wire    [  GROUPS*EZ_CTX_IDX_W-1:0] group_ctxs;
      wire    [GROUPS*EZ_CTX_STATE_W-1:0] group_states;
      integer                             pick;

      if (slot == CBF_SLOT) begin : g_cbf
        assign group_ctxs   = {GROUPS{load_cbf_ctx}};
        assign group_states = {GROUPS{cbf_bank}};
      end else begin : g_group
        for (candidate = 0; candidate < GROUPS; candidate = candidate + 1) begin : g_candidate
          // The last slots of the field 8x8 group run past the bank and are
          // never used, so they read the group's first context instead.
          localparam integer WANTED = group_ctx(candidate, slot);
          localparam integer CTX = (WANTED < EZ_CTX_COUNT) ? WANTED : group_ctx(candidate, 0);
          assign group_ctxs[candidate*EZ_CTX_IDX_W+:EZ_CTX_IDX_W] = CTX[EZ_CTX_IDX_W-1:0];
          assign group_states[candidate*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] =
              dec_state[CTX*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
        end
      end

      always @(*) begin
        load_ctx   = group_ctxs[0+:EZ_CTX_IDX_W];
        bank_value = group_states[0+:EZ_CTX_STATE_W];
        for (pick = 1; pick < GROUPS; pick = pick + 1) begin
          if (group == pick[3:0]) begin
            load_ctx   = group_ctxs[pick*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
            bank_value = group_states[pick*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
          end
        end

        // writes that have not reached the bank
        if (wr_en[1] && wr_addr1 == load_ctx) load_value = wr_data1;
        else if (wr_en[0] && wr_addr0 == load_ctx) load_value = wr_data0;
        else load_value = bank_value;
      end

      // The slot compares come from registers, so only the enables and the
      // second bin's choice of slot arrive late.
      wire hit_a = slot_a == INDEX;
      wire hit_b = b_second ? slot_b1 == INDEX : slot_b0 == INDEX;

      // The second bin follows the first, so its update wins.
      always @(posedge clk) begin
        if (load) state_reg <= load_value;
        else if (write_b && hit_b) state_reg <= state_b;
        else if (write_a && hit_a) state_reg <= state_a;
      end

      assign window[slot*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] =
          valid_reg ? state_reg : {EZ_CTX_STATE_W{1'b0}};
      assign loaded[slot*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] = load_value;
    end

    if (SLOTS > USED_SLOTS) begin : g_spare
      assign window[SLOTS*EZ_CTX_STATE_W-1:USED_SLOTS*EZ_CTX_STATE_W] =
          {((SLOTS - USED_SLOTS) * EZ_CTX_STATE_W) {1'b0}};
      assign loaded[SLOTS*EZ_CTX_STATE_W-1:USED_SLOTS*EZ_CTX_STATE_W] =
          {((SLOTS - USED_SLOTS) * EZ_CTX_STATE_W) {1'b0}};
    end
  endgenerate

endmodule
