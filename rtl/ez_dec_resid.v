// Residual block parser of the CABAC decoder: coded_block_flag, significance map and levels.
module ez_dec_resid (
    clk,
    aresetn,
    kill,
    start,
    cat,
    index,
    cbf_coded,
    cbf_ctx,
    eng_valid,
    eng_ready,
    eng_kind,
    eng_ctx,
    pair_valid,
    pair_bypass,
    pair_ctx0,
    pair_ctx1,
    eng_bin,
    local_a,
    local_state_a,
    local_b,
    local_state_b0,
    local_state_b1,
    new_state_a,
    new_state_b,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    pair_done,
    pair_bin,
    beat_valid,
    beat_ready,
    beat_data,
    busy,
    emitting,
    done,
    coded,
    coeff_count,
    sig_map,
    error
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire kill;
  input wire start;
  input wire [3:0] cat;
  input wire [3:0] index;
  input wire cbf_coded;
  input wire [EZ_CTX_IDX_W-1:0] cbf_ctx;
  output reg eng_valid;
  input wire eng_ready;
  output reg [2:0] eng_kind;
  output reg [EZ_CTX_IDX_W-1:0] eng_ctx;
  output reg [1:0] pair_valid;
  output reg [1:0] pair_bypass;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx0;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx1;
  input wire eng_bin;
  output reg local_a;
  output wire [EZ_CTX_STATE_W-1:0] local_state_a;
  output reg local_b;
  output wire [EZ_CTX_STATE_W-1:0] local_state_b0;
  output wire [EZ_CTX_STATE_W-1:0] local_state_b1;
  input wire [EZ_CTX_STATE_W-1:0] new_state_a;
  input wire [EZ_CTX_STATE_W-1:0] new_state_b;
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  input wire [1:0] wr_en;  // context writes not yet in the bank
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  input wire pair_done;
  input wire pair_bin;
  output wire beat_valid;
  input wire beat_ready;
  output wire [EZ_DATA_W-1:0] beat_data;
  output wire busy;
  output wire emitting;
  output wire done;
  output wire coded;
  output wire [6:0] coeff_count;
  output wire [63:0] sig_map;
  output wire error;

  localparam [2:0] EZ_BAD_REGULAR = 3'd0;
  localparam [2:0] EZ_BAD_BYPASS = 3'd1;

  localparam [3:0] R_IDLE = 4'd0;
  localparam [3:0] R_CBF = 4'd1;
  localparam [3:0] R_SIG = 4'd2;
  localparam [3:0] R_LAST = 4'd3;
  localparam [3:0] R_PREFIX = 4'd4;
  localparam [3:0] R_EG_PREFIX = 4'd5;
  localparam [3:0] R_EG_SUFFIX = 4'd6;
  localparam [3:0] R_SIGN = 4'd7;
  localparam [3:0] R_HANDOFF = 4'd8;

  localparam integer MAX_COEFF = 64;

  // WINDOW SLOTS AND BANK READS
  localparam [5:0] LAST_SLOT = 6'd15;
  localparam [5:0] LEVEL_SLOT = 6'd30;
  localparam [5:0] CBF_SLOT = 6'd40;
  // DECODE STATE
  reg [             3:0] state_reg;
  reg [             3:0] state_next;
  reg [             3:0] cat_reg;
  reg [             3:0] index_reg;
  reg [EZ_CTX_IDX_W-1:0] cbf_ctx_reg;
  reg [             5:0] pos_reg;
  reg [             5:0] pos_next;
  reg [             1:0] pos_step;  // positions the map moves on
  reg [   MAX_COEFF-1:0] sig_reg;
  reg [   MAX_COEFF-1:0] sig_next;
  reg [             6:0] count_reg;
  reg [             6:0] count_next;
  reg [             6:0] level_index_reg;
  reg [             6:0] level_index_next;
  reg [             2:0] eq1_reg;  // saturates at 4
  reg [             2:0] eq1_next;
  reg [             2:0] gt1_reg;  // saturates at 4
  reg [             2:0] gt1_next;
  reg [             3:0] prefix_reg;
  reg [             3:0] prefix_next;
  reg [             3:0] eg_order_reg;
  reg [             3:0] eg_order_next;
  reg [            16:0] abs_reg;  // coeff_abs_level_minus1
  reg [            16:0] abs_next;
  reg                    abs_zero_reg;  // abs_reg is zero
  reg                    abs_zero_next;
  reg                    bank_reg;  // level bank being decoded

  // CATEGORY CONSTANTS
  // They are taken when a block starts, so the bin loop sees registers only.
  reg [             5:0] start_last_pos;
  reg [EZ_CTX_IDX_W-1:0] start_sig_base;
  reg [EZ_CTX_IDX_W-1:0] start_last_base;
  reg [EZ_CTX_IDX_W-1:0] start_abs_base;
  always @(*) begin
    case (cat)
      EZ_CAT_LUMA_DC: begin
        start_last_pos  = 6'd15;
        start_sig_base  = 9'd105;
        start_last_base = 9'd166;
        start_abs_base  = 9'd227;
      end
      EZ_CAT_LUMA_AC: begin
        start_last_pos  = 6'd14;
        start_sig_base  = 9'd120;
        start_last_base = 9'd181;
        start_abs_base  = 9'd237;
      end
      EZ_CAT_LUMA_4X4: begin
        start_last_pos  = 6'd15;
        start_sig_base  = 9'd134;
        start_last_base = 9'd195;
        start_abs_base  = 9'd247;
      end
      EZ_CAT_CHROMA_DC: begin
        start_last_pos  = 6'd3;
        start_sig_base  = 9'd149;
        start_last_base = 9'd210;
        start_abs_base  = 9'd257;
      end
      EZ_CAT_CHROMA_AC: begin
        start_last_pos  = 6'd14;
        start_sig_base  = 9'd152;
        start_last_base = 9'd213;
        start_abs_base  = 9'd266;
      end
      default: begin
        start_last_pos  = 6'd63;
        start_sig_base  = 9'd402;
        start_last_base = 9'd417;
        start_abs_base  = 9'd426;
      end
    endcase
  end

  reg [5:0] last_pos_reg;
  reg [EZ_CTX_IDX_W-1:0] sig_base_reg;
  reg [EZ_CTX_IDX_W-1:0] last_base_reg;

  // Increment of the first prefix bin of a level, from the levels before it.
  function [3:0] first_prefix_inc;
    input [2:0] eq1;
    input [2:0] gt1;
    begin
      if (gt1 != 3'd0) first_prefix_inc = 4'd0;
      else first_prefix_inc = (eq1 >= 3'd3) ? 4'd4 : {1'b0, eq1} + 4'd1;
    end
  endfunction

  // The level contexts of the block, taken when it starts.
  reg [EZ_CTX_IDX_W-1:0] abs_ctx_reg[0:15];
  wire [2:0] gt1_cap = (cat_reg == EZ_CAT_CHROMA_DC) ? 3'd3 : 3'd4;

  // LEVEL CONTEXTS OF THE NEXT CYCLE
  // A cycle leaves the level counts as they were, counts one level of 1 or
  // one above 1, or clears them for a new block. The prefix contexts of all
  // four outcomes are formed from registers, and the bins pick one.
  reg [EZ_CTX_IDX_W-1:0] first_ctx_reg;  // first prefix bin of the next level
  reg [EZ_CTX_IDX_W-1:0] later_ctx_reg;  // later prefix bins
  reg [EZ_CTX_IDX_W-1:0] after_ctx_reg;  // first bin of the level after the one in abs_reg
  reg [2:0] eq1_option[0:3];
  reg [2:0] gt1_option[0:3];
  reg [3:0] first_inc_option[0:3];
  reg [3:0] later_inc_option[0:3];
  reg [3:0] after_inc_option[0:7];
  reg [1:0] count_choice;  // 0 same, 1 one more level of 1, 2 one more above 1, 3 cleared
  reg [5:0] first_slot_reg;
  reg [5:0] later_slot_reg;
  reg [5:0] after_slot_reg;
  reg [EZ_CTX_IDX_W-1:0] first_ctx_option[0:3];
  reg [EZ_CTX_IDX_W-1:0] later_ctx_option[0:3];
  reg [EZ_CTX_IDX_W-1:0] after_ctx_option[0:7];
  reg [5:0] first_slot_option[0:3];
  reg [5:0] later_slot_option[0:3];
  reg [5:0] after_slot_option[0:7];
  integer option;
  always @(*) begin
    eq1_option[0] = eq1_reg;
    gt1_option[0] = gt1_reg;
    eq1_option[1] = (eq1_reg != 3'd4) ? eq1_reg + 3'd1 : eq1_reg;
    gt1_option[1] = gt1_reg;
    eq1_option[2] = eq1_reg;
    gt1_option[2] = (gt1_reg != 3'd4) ? gt1_reg + 3'd1 : gt1_reg;
    eq1_option[3] = 3'd0;
    gt1_option[3] = 3'd0;
    for (option = 0; option < 4; option = option + 1) begin
      first_inc_option[option] = first_prefix_inc(eq1_option[option], gt1_option[option]);
      later_inc_option[option] = 4'd5 + {1'b0, (gt1_option[option] > gt1_cap) ?
          gt1_cap : gt1_option[option]};
      after_inc_option[2*option] = first_prefix_inc(
        eq1_option[option],
        (gt1_option[option] != 3'd4) ? gt1_option[option] + 3'd1 : gt1_option[option]
      );
      after_inc_option[2*option+1] = first_prefix_inc(
        (eq1_option[option] != 3'd4) ? eq1_option[option] + 3'd1 : eq1_option[option],
        gt1_option[option]
      );
    end
    for (option = 0; option < 4; option = option + 1) begin
      first_ctx_option[option]  = abs_ctx_reg[first_inc_option[option]];
      later_ctx_option[option]  = abs_ctx_reg[later_inc_option[option]];
      first_slot_option[option] = LEVEL_SLOT + {2'd0, first_inc_option[option]};
      later_slot_option[option] = LEVEL_SLOT + {2'd0, later_inc_option[option]};
    end
    for (option = 0; option < 8; option = option + 1) begin
      after_ctx_option[option]  = abs_ctx_reg[after_inc_option[option]];
      after_slot_option[option] = LEVEL_SLOT + {2'd0, after_inc_option[option]};
    end
  end

  wire [EZ_CTX_IDX_W-1:0] prefix_ctx = (prefix_reg == 4'd0) ? first_ctx_reg : later_ctx_reg;

  wire [5:0] pos_plus1 = pos_reg + 6'd1;

  // CONTEXT WINDOW
  // The significance, last and level contexts of the block are copied into
  // a window when it starts and updated there, so the bin loop never reads
  // the bank. Every update is written back to the bank as well.
  localparam integer WINDOW_SLOTS = 64;

  wire [WINDOW_SLOTS*EZ_CTX_STATE_W-1:0] window;

  // SIGNIFICANCE CONTEXTS OF THE NEXT POSITIONS
  // The contexts of every position the map can move to are formed from
  // registers while the bins decode, and the bins only pick one.
  reg [EZ_CTX_IDX_W-1:0] sig_ctx0_reg;  // position pos_reg
  reg [EZ_CTX_IDX_W-1:0] sig_ctx1_reg;  // position pos_reg + 1
  reg [EZ_CTX_IDX_W-1:0] last_ctx0_reg;  // position pos_reg
  reg [5:0] sig_slot0_reg;
  reg [5:0] sig_slot1_reg;
  reg [5:0] last_slot0_reg;
  wire [3*EZ_CTX_IDX_W-1:0] sig_ahead;  // positions pos_reg + 1 to pos_reg + 3
  wire [3*6-1:0] sig_slot_ahead;
  wire [2*EZ_CTX_IDX_W-1:0] last_ahead;  // positions pos_reg + 1 to pos_reg + 2
  wire [2*6-1:0] last_slot_ahead;
  integer ahead;

  ez_dec_resid_sig u_sig (
      .block_cat      (cat_reg),
      .sig_base       (sig_base_reg),
      .last_base      (last_base_reg),
      .block_pos      (pos_reg),
      .sig_ctx_ahead  (sig_ahead),
      .sig_slot_ahead (sig_slot_ahead),
      .last_ctx_ahead (last_ahead),
      .last_slot_ahead(last_slot_ahead)
  );

  wire more_levels = level_index_reg + 7'd1 != count_reg;

  // ENGINE REQUEST
  reg [5:0] slot_a;
  reg [5:0] slot_b0;
  reg [5:0] slot_b1;
  always @(*) begin
    eng_valid   = 1'b0;
    eng_kind    = EZ_BAD_REGULAR;
    eng_ctx     = cbf_ctx_reg;
    pair_valid  = 2'b00;
    pair_bypass = 2'b00;
    pair_ctx0   = sig_ctx1_reg;
    pair_ctx1   = sig_ctx0_reg;
    local_a     = 1'b1;
    local_b     = 1'b1;
    slot_a      = sig_slot0_reg;
    slot_b0     = sig_slot1_reg;
    slot_b1     = sig_slot0_reg;
    case (state_reg)
      R_CBF: begin
        eng_valid  = 1'b1;
        slot_a     = CBF_SLOT;
        pair_valid = 2'b10;
      end
      R_SIG: begin
        eng_valid  = 1'b1;
        eng_ctx    = sig_ctx0_reg;
        pair_ctx1  = last_ctx0_reg;
        slot_b1    = last_slot0_reg;
        pair_valid = {1'b1, pos_plus1 != last_pos_reg};
      end
      R_LAST: begin
        eng_valid  = 1'b1;
        eng_ctx    = last_ctx0_reg;
        slot_a     = last_slot0_reg;
        pair_valid = {1'b0, pos_plus1 != last_pos_reg};
      end
      R_PREFIX: begin
        eng_valid   = 1'b1;
        eng_ctx     = prefix_ctx;
        slot_a      = (prefix_reg == 4'd0) ? first_slot_reg : later_slot_reg;
        pair_ctx1   = later_ctx_reg;
        slot_b1     = later_slot_reg;
        pair_bypass = 2'b01;
        pair_valid  = {prefix_reg != 4'd13, 1'b1};
      end
      R_SIGN: begin
        eng_valid  = 1'b1;
        eng_kind   = EZ_BAD_BYPASS;
        pair_ctx0  = after_ctx_reg;
        pair_ctx1  = pair_ctx0;
        slot_b0    = after_slot_reg;
        slot_b1    = after_slot_reg;
        pair_valid = {2{more_levels}};
      end
      R_EG_PREFIX, R_EG_SUFFIX: begin
        eng_valid = 1'b1;
        eng_kind  = EZ_BAD_BYPASS;
      end
      default: ;
    endcase
  end

  // The window is read at every candidate slot straight from registers, and
  // the state only picks among the reads.
  wire [EZ_CTX_STATE_W-1:0] sig0_state = window[sig_slot0_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] sig1_state = window[sig_slot1_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] last0_state = window[last_slot0_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] first_state = window[first_slot_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] later_state = window[later_slot_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] after_state = window[after_slot_reg*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  wire [EZ_CTX_STATE_W-1:0] cbf_state = window[CBF_SLOT*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
  reg  [EZ_CTX_STATE_W-1:0] read_a;
  reg  [EZ_CTX_STATE_W-1:0] read_b0;
  reg  [EZ_CTX_STATE_W-1:0] read_b1;
  always @(*) begin
    read_a  = sig0_state;
    read_b0 = sig1_state;
    read_b1 = sig0_state;
    case (state_reg)
      R_CBF:   read_a = cbf_state;
      R_SIG:   read_b1 = last0_state;
      R_LAST:  read_a = last0_state;
      R_PREFIX: begin
        read_a  = (prefix_reg == 4'd0) ? first_state : later_state;
        read_b1 = later_state;
      end
      R_SIGN: begin
        read_b0 = after_state;
        read_b1 = after_state;
      end
      default: ;
    endcase
  end
  assign local_state_a  = read_a;
  assign local_state_b0 = read_b0;
  assign local_state_b1 = read_b1;

  wire        fire = eng_valid & eng_ready & ~kill;
  wire        paired = fire & pair_done;

  // LEVEL VALUE OF A FINISHED LEVEL
  reg  [16:0] level_abs;  // coeff_abs_level_minus1 of the level finished this cycle
  reg         level_sign;
  reg         level_store;
  wire [16:0] abs_plus = level_abs + 17'd1;
  wire        level_bad = (abs_plus > 17'd32768) || (abs_plus == 17'd32768 && !level_sign);
  wire [15:0] level_value = level_sign ? 16'd0 - abs_plus[15:0] : abs_plus[15:0];
  wire [ 5:0] level_slot = count_reg[5:0] - 6'd1 - level_index_reg[5:0];
  wire        last_level = level_index_reg + 7'd1 == count_reg;
  wire        emit_free;
  wire        emit_busy;
  reg         block_end;

  // NEXT STATE
  always @(*) begin
    state_next = state_reg;
    pos_next = pos_reg;
    pos_step = 2'd0;
    sig_next = sig_reg;
    count_next = count_reg;
    level_index_next = level_index_reg;
    eq1_next = eq1_reg;
    gt1_next = gt1_reg;
    prefix_next = prefix_reg;
    eg_order_next = eg_order_reg;
    abs_next = abs_reg;
    abs_zero_next = abs_zero_reg;
    count_choice = 2'd0;
    level_abs = abs_reg;
    level_sign = eng_bin;
    level_store = 1'b0;
    block_end = 1'b0;
    case (state_reg)
      R_IDLE: begin
        if (start) begin
          pos_next   = 6'd0;
          sig_next   = {MAX_COEFF{1'b0}};
          count_next = 7'd0;
          state_next = cbf_coded ? R_CBF : R_SIG;
        end
      end

      R_CBF: begin
        if (fire) begin
          if (!eng_bin) state_next = R_IDLE;
          else if (!paired) state_next = R_SIG;
          else if (pair_bin) begin
            sig_next[0] = 1'b1;
            count_next  = 7'd1;
            state_next  = R_LAST;
          end else begin
            pos_step   = 2'd1;
            state_next = R_SIG;
          end
        end
      end

      // SIGNIFICANCE MAP
      R_SIG: begin
        if (fire) begin
          if (eng_bin) begin
            sig_next[pos_reg] = 1'b1;
            count_next = count_reg + 7'd1;
            if (!paired) state_next = R_LAST;
            else if (pair_bin) state_next = R_PREFIX;
            else if (pos_plus1 == last_pos_reg) begin
              sig_next[last_pos_reg] = 1'b1;
              count_next = count_reg + 7'd2;
              state_next = R_PREFIX;
            end else pos_step = 2'd1;
          end else if (paired) begin
            if (pair_bin) begin
              sig_next[pos_plus1] = 1'b1;
              count_next = count_reg + 7'd1;
              pos_step = 2'd1;
              state_next = R_LAST;
            end else if (pos_reg + 6'd2 == last_pos_reg) begin
              sig_next[last_pos_reg] = 1'b1;
              count_next = count_reg + 7'd1;
              state_next = R_PREFIX;
            end else pos_step = 2'd2;
          end else if (pos_plus1 == last_pos_reg) begin
            sig_next[last_pos_reg] = 1'b1;
            count_next = count_reg + 7'd1;
            state_next = R_PREFIX;
          end else pos_step = 2'd1;
        end
      end

      R_LAST: begin
        if (fire) begin
          if (eng_bin) state_next = R_PREFIX;
          else if (paired) begin
            if (pair_bin) begin
              sig_next[pos_plus1] = 1'b1;
              count_next = count_reg + 7'd1;
              pos_step = 2'd1;
            end else if (pos_reg + 6'd2 == last_pos_reg) begin
              sig_next[last_pos_reg] = 1'b1;
              count_next = count_reg + 7'd1;
              state_next = R_PREFIX;
            end else begin
              pos_step   = 2'd2;
              state_next = R_SIG;
            end
          end else if (pos_plus1 == last_pos_reg) begin
            sig_next[last_pos_reg] = 1'b1;
            count_next = count_reg + 7'd1;
            state_next = R_PREFIX;
          end else begin
            pos_step   = 2'd1;
            state_next = R_SIG;
          end
        end
      end

      // LEVELS
      R_PREFIX: begin
        if (fire) begin
          if (!eng_bin) begin
            abs_next = {13'd0, prefix_reg};
            abs_zero_next = prefix_reg == 4'd0;
            if (paired) begin
              level_abs   = {13'd0, prefix_reg};
              level_sign  = pair_bin;
              level_store = 1'b1;
            end else state_next = R_SIGN;
          end else if (prefix_reg == 4'd13) begin
            abs_next = 17'd14;
            abs_zero_next = 1'b0;
            eg_order_next = 4'd0;
            state_next = R_EG_PREFIX;
          end else if (paired) begin
            if (!pair_bin) begin
              abs_next = {13'd0, prefix_reg} + 17'd1;
              abs_zero_next = 1'b0;
              state_next = R_SIGN;
            end else if (prefix_reg == 4'd12) begin
              abs_next = 17'd14;
              abs_zero_next = 1'b0;
              eg_order_next = 4'd0;
              state_next = R_EG_PREFIX;
            end else prefix_next = prefix_reg + 4'd2;
          end else prefix_next = prefix_reg + 4'd1;
        end
      end

      R_EG_PREFIX: begin
        if (fire) begin
          if (eng_bin) begin
            abs_next = abs_reg + (17'd1 << eg_order_reg);
            eg_order_next = eg_order_reg + 4'd1;
            if (eg_order_reg == 4'd15) state_next = R_IDLE;
          end else if (eg_order_reg == 4'd0) state_next = R_SIGN;
          else state_next = R_EG_SUFFIX;
        end
      end

      R_EG_SUFFIX: begin
        if (fire) begin
          if (eng_bin) abs_next = abs_reg + (17'd1 << (eg_order_reg - 4'd1));
          eg_order_next = eg_order_reg - 4'd1;
          if (eg_order_reg == 4'd1) state_next = R_SIGN;
        end
      end

      R_SIGN: begin
        if (fire) begin
          level_store = 1'b1;
          if (paired) begin
            abs_next = 17'd0;
            abs_zero_next = 1'b1;
            prefix_next = 4'd1;
            if (pair_bin) state_next = R_PREFIX;
          end
        end
      end

      R_HANDOFF: begin
        if (emit_free) begin
          block_end  = 1'b1;
          state_next = R_IDLE;
        end
      end

      default: state_next = R_IDLE;
    endcase

    if (pos_step != 2'd0) pos_next = pos_reg + {4'd0, pos_step};

    // A stored level moves the block on to its next level or to its end.
    if (level_store) begin
      if (state_reg == R_PREFIX ? prefix_reg == 4'd0 : abs_zero_reg) begin
        count_choice = 2'd1;
        eq1_next = eq1_option[1];
      end else begin
        count_choice = 2'd2;
        gt1_next = gt1_option[2];
      end
      level_index_next = level_index_reg + 7'd1;
      if (last_level) begin
        if (emit_free) begin
          block_end  = 1'b1;
          state_next = R_IDLE;
        end else state_next = R_HANDOFF;
      end else if (state_reg == R_PREFIX) begin
        prefix_next = 4'd0;
      end else if (!paired) begin
        prefix_next = 4'd0;
        state_next  = R_PREFIX;
      end else if (!pair_bin) begin
        state_next = R_SIGN;
      end
    end
    if (state_reg != R_PREFIX && state_next == R_PREFIX && state_reg != R_SIGN) begin
      prefix_next = 4'd0;
      level_index_next = 7'd0;
      eq1_next = 3'd0;
      gt1_next = 3'd0;
      count_choice = 2'd3;
    end
    // A level out of range ends the block without releasing it.
    if (level_store && level_bad) block_end = 1'b0;
  end

  // EMITTER
  ez_dec_resid_emit u_emit (
      .clk        (clk),
      .aresetn    (aresetn),
      .kill       (kill),
      .level_store(level_store),
      .level_bank (bank_reg),
      .level_slot (level_slot),
      .level_value(level_value),
      .block_end  (block_end),
      .block_sig  (sig_reg),
      .block_cat  (cat_reg),
      .block_index(index_reg),
      .block_count(count_reg),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .busy       (emit_busy),
      .free       (emit_free)
  );

  assign busy = state_reg != R_IDLE;
  assign done = (state_reg == R_CBF && fire && !eng_bin) || block_end;
  assign coded = block_end;
  assign coeff_count = count_reg;
  assign sig_map = sig_reg;
  assign emitting = emit_busy;
  assign error = (level_store && level_bad) ||
      (state_reg == R_EG_PREFIX && fire && eng_bin && eg_order_reg == 4'd15);

  // REGISTERS
  always @(posedge clk) begin
    if (!aresetn || kill) begin
      state_reg <= R_IDLE;
    end else begin
      state_reg <= error ? R_IDLE : state_next;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      cat_reg <= 4'd0;
      last_pos_reg <= 6'd0;
      sig_base_reg <= {EZ_CTX_IDX_W{1'b0}};
      last_base_reg <= {EZ_CTX_IDX_W{1'b0}};
      sig_ctx0_reg <= {EZ_CTX_IDX_W{1'b0}};
      sig_ctx1_reg <= {EZ_CTX_IDX_W{1'b0}};
      last_ctx0_reg <= {EZ_CTX_IDX_W{1'b0}};
      cbf_ctx_reg <= {EZ_CTX_IDX_W{1'b0}};
      index_reg <= 4'd0;
      pos_reg <= 6'd0;
      sig_reg <= {MAX_COEFF{1'b0}};
      count_reg <= 7'd0;
      level_index_reg <= 7'd0;
      eq1_reg <= 3'd0;
      gt1_reg <= 3'd0;
      prefix_reg <= 4'd0;
      eg_order_reg <= 4'd0;
      abs_reg <= 17'd0;
      abs_zero_reg <= 1'b1;
      first_ctx_reg <= {EZ_CTX_IDX_W{1'b0}};
      later_ctx_reg <= {EZ_CTX_IDX_W{1'b0}};
      after_ctx_reg <= {EZ_CTX_IDX_W{1'b0}};
      first_slot_reg <= 6'd0;
      later_slot_reg <= 6'd0;
      after_slot_reg <= 6'd0;
      sig_slot0_reg <= 6'd0;
      sig_slot1_reg <= 6'd0;
      last_slot0_reg <= 6'd0;
      bank_reg <= 1'b0;
    end else begin
      if (state_reg == R_IDLE && start) begin
        cat_reg <= cat;
        last_pos_reg <= start_last_pos;
        sig_base_reg <= start_sig_base;
        last_base_reg <= start_last_base;
        for (ahead = 0; ahead < 16; ahead = ahead + 1)
        abs_ctx_reg[ahead] <= start_abs_base + ahead[8:0];
        cbf_ctx_reg <= cbf_ctx;
        index_reg   <= index;
      end
      pos_reg <= pos_next;
      if (state_reg == R_IDLE && start) begin
        sig_ctx0_reg   <= start_sig_base;
        sig_ctx1_reg   <= start_sig_base + 9'd1;
        last_ctx0_reg  <= start_last_base;
        sig_slot0_reg  <= 6'd0;
        sig_slot1_reg  <= 6'd1;
        last_slot0_reg <= LAST_SLOT;
      end else if (pos_step == 2'd2) begin
        sig_ctx0_reg   <= sig_ahead[1*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        sig_ctx1_reg   <= sig_ahead[2*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        last_ctx0_reg  <= last_ahead[1*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        sig_slot0_reg  <= sig_slot_ahead[1*6+:6];
        sig_slot1_reg  <= sig_slot_ahead[2*6+:6];
        last_slot0_reg <= last_slot_ahead[1*6+:6];
      end else if (pos_step == 2'd1) begin
        sig_ctx0_reg   <= sig_ahead[0*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        sig_ctx1_reg   <= sig_ahead[1*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        last_ctx0_reg  <= last_ahead[0*EZ_CTX_IDX_W+:EZ_CTX_IDX_W];
        sig_slot0_reg  <= sig_slot_ahead[0*6+:6];
        sig_slot1_reg  <= sig_slot_ahead[1*6+:6];
        last_slot0_reg <= last_slot_ahead[0*6+:6];
      end
      sig_reg <= sig_next;
      count_reg <= count_next;
      level_index_reg <= level_index_next;
      eq1_reg <= eq1_next;
      gt1_reg <= gt1_next;
      prefix_reg <= prefix_next;
      eg_order_reg <= eg_order_next;
      abs_reg <= abs_next;
      abs_zero_reg <= abs_zero_next;
      first_ctx_reg <= first_ctx_option[count_choice];
      later_ctx_reg <= later_ctx_option[count_choice];
      after_ctx_reg <= after_ctx_option[{count_choice, abs_zero_next}];
      first_slot_reg <= first_slot_option[count_choice];
      later_slot_reg <= later_slot_option[count_choice];
      after_slot_reg <= after_slot_option[{count_choice, abs_zero_next}];
      if (block_end) bank_reg <= !bank_reg;
    end
  end

  // WINDOW LOAD AND UPDATE
  wire window_load = state_reg == R_IDLE && start;
  wire window_write_a = fire && local_a && eng_kind == EZ_BAD_REGULAR;
  wire window_write_b = paired && !pair_bypass[eng_bin];

  ez_dec_resid_window u_window (
      .clk         (clk),
      .load        (window_load),
      .load_cat    (cat),
      .load_cbf_ctx(cbf_ctx),
      .dec_state   (dec_state),
      .wr_en       (wr_en),
      .wr_addr0    (wr_addr0),
      .wr_data0    (wr_data0),
      .wr_addr1    (wr_addr1),
      .wr_data1    (wr_data1),
      .write_a     (window_write_a),
      .slot_a      (slot_a),
      .state_a     (new_state_a),
      .write_b     (window_write_b),
      .b_second    (eng_bin),
      .slot_b0     (slot_b0),
      .slot_b1     (slot_b1),
      .state_b     (new_state_b),
      .window      (window)
  );

endmodule
