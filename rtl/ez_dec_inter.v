// Inter prediction parser of the CABAC decoder: sub_mb_type, ref_idx and mvd of one macroblock.
module ez_dec_inter (
    clk,
    aresetn,
    kill,
    start,
    slice_b,
    direct_8x8,
    mb_type,
    nref0,
    nref1,
    eng_valid,
    eng_ready,
    eng_kind,
    eng_ctx,
    pair_valid,
    pair_bypass,
    pair_ctx0,
    pair_ctx1,
    local_state_a,
    local_state_b0,
    local_state_b1,
    new_state_a,
    new_state_b,
    eng_bin,
    pair_done,
    pair_bin,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    left_avail,
    top_avail,
    left_ref,
    top_ref,
    left_mvd,
    top_mvd,
    beat_valid,
    beat_ready,
    beat_data,
    busy,
    error,
    no_small,
    right_ref,
    bottom_ref,
    right_mvd,
    bottom_mvd
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MVD_EDGE_W = 4 * 2 * 2 * EZ_N_MVD_W;

  input wire clk;
  input wire aresetn;
  input wire kill;
  input wire start;  // inter MB with prediction syntax, after its mb_type
  input wire slice_b;
  input wire direct_8x8;  // direct_8x8_inference_flag
  input wire [5:0] mb_type;
  input wire [4:0] nref0;  // num_ref_idx_l0_active_minus1
  input wire [4:0] nref1;
  output reg eng_valid;
  input wire eng_ready;
  output reg [2:0] eng_kind;
  output reg [EZ_CTX_IDX_W-1:0] eng_ctx;
  output reg [1:0] pair_valid;
  output reg [1:0] pair_bypass;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx0;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx1;
  output wire [EZ_CTX_STATE_W-1:0] local_state_a;
  output wire [EZ_CTX_STATE_W-1:0] local_state_b0;
  output wire [EZ_CTX_STATE_W-1:0] local_state_b1;
  input wire [EZ_CTX_STATE_W-1:0] new_state_a;
  input wire [EZ_CTX_STATE_W-1:0] new_state_b;
  input wire eng_bin;
  input wire pair_done;
  input wire pair_bin;
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  input wire [1:0] wr_en;  // context writes not yet in the bank
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  input wire left_avail;
  input wire top_avail;
  input wire [3:0] left_ref;  // {list 1 rows, list 0 rows} of ref_idx above 0
  input wire [3:0] top_ref;
  input wire [MVD_EDGE_W-1:0] left_mvd;
  input wire [MVD_EDGE_W-1:0] top_mvd;
  output wire beat_valid;
  input wire beat_ready;
  output wire [EZ_DATA_W-1:0] beat_data;
  output wire busy;
  output wire error;
  output wire no_small;  // no sub-macroblock partition below 8x8
  output wire [3:0] right_ref;
  output wire [3:0] bottom_ref;
  output wire [MVD_EDGE_W-1:0] right_mvd;
  output wire [MVD_EDGE_W-1:0] bottom_mvd;

  localparam [2:0] EZ_BAD_REGULAR = 3'd0;
  localparam [2:0] EZ_BAD_BYPASS = 3'd1;

  localparam [3:0] I_IDLE = 4'd0;
  localparam [3:0] I_SUB = 4'd1;
  localparam [3:0] I_PLAN = 4'd2;
  localparam [3:0] I_REF = 4'd3;
  localparam [3:0] I_BEAT = 4'd4;
  localparam [3:0] I_PREFIX = 4'd5;
  localparam [3:0] I_TAIL = 4'd6;
  localparam [3:0] I_END = 4'd7;
  localparam [3:0] I_CONTEXT = 4'd8;
  localparam [3:0] I_REF_CONTEXT = 4'd9;

  localparam [1:0] TAIL_ONES = 2'd0;
  localparam [1:0] TAIL_SUFFIX = 2'd1;
  localparam [1:0] TAIL_SIGN = 2'd2;

  localparam [1:0] SHAPE_16X16 = 2'd0;  // also 8x8 inside a sub-macroblock
  localparam [1:0] SHAPE_16X8 = 2'd1;  // also 8x4
  localparam [1:0] SHAPE_8X16 = 2'd2;  // also 4x8

  localparam [8:0] CTX_SUB_P = 9'd21;
  localparam [8:0] CTX_SUB_B = 9'd36;
  localparam [8:0] CTX_MVD_X = 9'd40;
  localparam [8:0] CTX_MVD_Y = 9'd47;
  localparam [8:0] CTX_REF = 9'd54;

  localparam integer WINDOW = 32;  // 27 contexts, the rest read only past them
  localparam integer PADDED_W = (1 << EZ_CTX_IDX_W) * EZ_CTX_STATE_W;

  localparam [4:0] EG_ORDER = 5'd3;
  localparam [4:0] EG_ORDER_LIMIT = 5'd15;  // twelve prefix ones
  localparam [16:0] MVD_ABS_MAX = 17'd32768;

  // luma4x4BlkIdx of a 4x4 column and row
  function [3:0] blk_at;
    input [1:0] x;
    input [1:0] y;
    begin
      blk_at = {y[1], x[1], y[0], x[0]};
    end
  endfunction

  // CONTEXT WINDOW
  // Slots 0 to 2 hold the P sub_mb_type contexts, 3 to 26 the B sub_mb_type,
  // mvd and ref_idx contexts (36 to 59).
  function [4:0] slot_of;
    input [8:0] ctx;
    begin
      slot_of = (ctx < 9'd36) ? ctx[4:0] - 5'd21 : ctx[4:0] - 5'd1;
    end
  endfunction

  function [8:0] ctx_of_slot;
    input integer slot;
    begin
      ctx_of_slot = (slot < 3) ? CTX_SUB_P + slot[8:0] : 9'd33 + slot[8:0];
    end
  endfunction

  function [EZ_CTX_STATE_W-1:0] bank_state;
    input [EZ_CTX_BANK_W-1:0] bank;
    input [1:0] pending;
    input [8:0] addr0;
    input [6:0] data0;
    input [8:0] addr1;
    input [6:0] data1;
    input [8:0] ctx;
    reg [PADDED_W-1:0] padded;
    begin
      padded = {{(PADDED_W - EZ_CTX_BANK_W) {1'b0}}, bank};
      if (pending[1] && addr1 == ctx) bank_state = data1;
      else if (pending[0] && addr0 == ctx) bank_state = data0;
      else bank_state = padded[ctx*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
    end
  endfunction

  reg [EZ_CTX_STATE_W-1:0] window_reg[0:WINDOW-1];

  // SUB_MB_TYPE BIN STRINGS
  function [8:0] sub_ctx;
    input is_b;
    input [2:0] length;
    input last_bin;
    begin
      if (!is_b) sub_ctx = CTX_SUB_P + {6'd0, length};
      else if (length <= 3'd1) sub_ctx = CTX_SUB_B + {6'd0, length};
      else if (length == 3'd2) sub_ctx = last_bin ? CTX_SUB_B + 9'd2 : CTX_SUB_B + 9'd3;
      else sub_ctx = CTX_SUB_B + 9'd3;
    end
  endfunction

  // {complete, value} of a bin string, the first bin in the MSB of its length
  function [4:0] sub_value;
    input is_b;
    input [2:0] length;
    input [5:0] code;
    begin
      sub_value = 5'd0;
      if (!is_b) begin
        case ({
          length, code[2:0]
        })
          {3'd1, 3'b001} : sub_value = {1'b1, 4'd0};
          {3'd2, 3'b000} : sub_value = {1'b1, 4'd1};
          {3'd3, 3'b011} : sub_value = {1'b1, 4'd2};
          {3'd3, 3'b010} : sub_value = {1'b1, 4'd3};
          default: sub_value = 5'd0;
        endcase
      end else begin
        case (length)
          3'd1: if (code[0] == 1'b0) sub_value = {1'b1, 4'd0};
          3'd3: if (code[2:1] == 2'b10) sub_value = {1'b1, 3'd0, code[0]} + 5'd1;
          3'd5: begin
            if (code[4:2] == 3'b110) sub_value = {1'b1, 2'd0, code[1:0]} + 5'd3;
            else if (code[4:1] == 4'b1111) sub_value = {1'b1, 3'd0, code[0]} + 5'd11;
          end
          3'd6: if (code[5:2] == 4'b1110) sub_value = {1'b1, 2'd0, code[1:0]} + 5'd7;
          default: sub_value = 5'd0;
        endcase
      end
    end
  endfunction

  // MVD PREFIX CONTEXT
  function [8:0] mvd_ctx;
    input [8:0] base;
    input [1:0] inc;
    input [3:0] bin;
    begin
      if (bin == 4'd0) mvd_ctx = base + {7'd0, inc};
      else if (bin >= 4'd4) mvd_ctx = base + 9'd6;
      else mvd_ctx = base + 9'd2 + {5'd0, bin};
    end
  endfunction

  function [8:0] ref_ctx;
    input [8:0] first;
    input [5:0] bin;
    begin
      if (bin == 6'd0) ref_ctx = first;
      else if (bin == 6'd1) ref_ctx = CTX_REF + 9'd4;
      else ref_ctx = CTX_REF + 9'd5;
    end
  endfunction

  // JOB AND MB STATE
  reg [3:0] state_reg;
  reg [5:0] mb_type_reg;
  reg [15:0] sub_reg;
  reg [19:0] ref0_reg;
  reg [19:0] ref1_reg;
  reg [7:0] ref_mask_reg;  // {list, partition} still to decode
  reg [31:0] mvd_mask_reg;  // {list, partition, sub-partition}
  reg [2:0] ref_unit_reg;
  reg [4:0] mvd_unit_reg;
  reg comp_reg;
  reg [1:0] part_reg;  // sub_mb_type being decoded

  // ELEMENT STATE
  reg [2:0] code_length_reg;
  reg [4:0] code_reg;
  reg [5:0] count_reg;  // ref_idx ones so far
  reg [3:0] prefix_reg;  // mvd prefix ones so far
  reg [1:0] tail_reg;
  reg [4:0] order_reg;
  reg [4:0] ones_order_reg;
  reg [15:0] suffix_reg;
  reg [3:0] small_abs_reg;
  reg [EZ_CTX_IDX_W-1:0] first_ctx_reg;  // first prefix bin of the mvd component
  reg [EZ_CTX_IDX_W-1:0] ref_first_ctx_reg;  // first bin of the ref_idx

  // FINISHED COMPONENT
  // A component is finished in the cycle of its last bin and its value is
  // formed in the next, off the path of the bins.
  reg end_valid_reg;
  reg end_long_reg;
  reg end_negative_reg;
  reg [3:0] end_small_reg;
  reg [4:0] end_ones_reg;
  reg [15:0] end_suffix_reg;
  reg [15:0] end_mask_reg;
  reg end_list_reg;
  reg end_comp_reg;
  reg end_flush_reg;
  reg [1:0] end_slot_reg;
  reg [15:0] mvd_x_reg;
  reg [1:0] pair_slot_reg;

  // OUTPUT BEAT
  reg beat_full_reg;
  reg [EZ_DATA_W-1:0] beat_reg;
  reg [EZ_DATA_W-1:0] mvd_data_reg;

  // PARTITIONS AND ELEMENTS OF THE MB
  wire [1:0] mb_shape;
  wire [7:0] sub_shape;
  wire [3:0] ref_gt0_0;
  wire [3:0] ref_gt0_1;
  wire [7:0] ref_plan;
  wire [31:0] mvd_plan;

  ez_dec_inter_plan u_plan (
      .slice_b   (slice_b),
      .direct_8x8(direct_8x8),
      .mb_type   (mb_type_reg),
      .sub_types (sub_reg),
      .ref0_coded(nref0 != 5'd0),
      .ref1_coded(nref1 != 5'd0),
      .ref0      (ref0_reg),
      .ref1      (ref1_reg),
      .mb_shape  (mb_shape),
      .sub_shape (sub_shape),
      .no_small  (no_small),
      .ref_gt0_0 (ref_gt0_0),
      .ref_gt0_1 (ref_gt0_1),
      .ref_plan  (ref_plan),
      .mvd_plan  (mvd_plan)
  );

  // First element of the plan, and the lowest pending one after the current one.
  reg [2:0] ref_first;
  reg [4:0] mvd_first;
  integer first_scan;

  always @(*) begin
    ref_first = 3'd0;
    mvd_first = 5'd0;
    for (first_scan = 7; first_scan >= 0; first_scan = first_scan - 1)
    if (ref_plan[first_scan]) ref_first = first_scan[2:0];
    for (first_scan = 31; first_scan >= 0; first_scan = first_scan - 1)
    if (mvd_plan[first_scan]) mvd_first = first_scan[4:0];
  end

  reg     [2:0] ref_next;
  reg           ref_more;
  reg     [4:0] mvd_next;
  reg           mvd_more;
  integer       scan;

  always @(*) begin
    ref_next = 3'd0;
    ref_more = 1'b0;
    for (scan = 7; scan >= 0; scan = scan - 1) begin
      if (ref_mask_reg[scan] && scan[2:0] != ref_unit_reg) begin
        ref_next = scan[2:0];
        ref_more = 1'b1;
      end
    end
    mvd_next = 5'd0;
    mvd_more = 1'b0;
    for (scan = 31; scan >= 0; scan = scan - 1) begin
      if (mvd_mask_reg[scan] && scan[4:0] != mvd_unit_reg) begin
        mvd_next = scan[4:0];
        mvd_more = 1'b1;
      end
    end
  end

  // REF_IDX CONTEXT
  wire ref_list = ref_unit_reg[2];
  wire [1:0] ref_part = ref_unit_reg[1:0];
  wire [1:0] ref_b8 = (mb_shape == SHAPE_16X8) ? {ref_part[0], 1'b0} : ref_part;
  wire [3:0] cur_ref_gt0 = ref_list ? ref_gt0_1 : ref_gt0_0;
  wire ref_a = ref_b8[0] ? cur_ref_gt0[ref_b8-2'd1] : left_avail && left_ref[{ref_list, ref_b8[1]}];
  wire ref_b = ref_b8[1] ? cur_ref_gt0[ref_b8-2'd2] : top_avail && top_ref[{ref_list, ref_b8[0]}];
  wire [8:0] ref_first_ctx = CTX_REF + {8'd0, ref_a} + {7'd0, ref_b, 1'b0};
  wire [4:0] ref_limit = ref_list ? nref1 : nref0;

  // MVD POSITION
  wire mvd_list = mvd_unit_reg[4];
  wire [1:0] mvd_part = mvd_unit_reg[3:2];
  wire [1:0] mvd_sub = mvd_unit_reg[1:0];
  wire [1:0] cur_shape = sub_shape[2*mvd_part+:2];
  reg [3:0] unit_blk;
  reg [15:0] unit_mask;

  always @(*) begin
    case (mb_shape)
      SHAPE_16X16: begin
        unit_blk  = 4'd0;
        unit_mask = 16'hffff;
      end
      SHAPE_16X8: begin
        unit_blk  = {mvd_part[0], 3'd0};
        unit_mask = mvd_part[0] ? 16'hff00 : 16'h00ff;
      end
      SHAPE_8X16: begin
        unit_blk  = {1'b0, mvd_part[0], 2'd0};
        unit_mask = mvd_part[0] ? 16'hf0f0 : 16'h0f0f;
      end
      default: begin
        case (cur_shape)
          SHAPE_16X16: begin
            unit_blk  = {mvd_part, 2'd0};
            unit_mask = 16'h000f << {mvd_part, 2'd0};
          end
          SHAPE_16X8: begin
            unit_blk  = {mvd_part, mvd_sub[0], 1'b0};
            unit_mask = 16'h0003 << {mvd_part, mvd_sub[0], 1'b0};
          end
          SHAPE_8X16: begin
            unit_blk  = {mvd_part, 1'b0, mvd_sub[0]};
            unit_mask = 16'h0005 << {mvd_part, 1'b0, mvd_sub[0]};
          end
          default: begin
            unit_blk  = {mvd_part, mvd_sub};
            unit_mask = 16'h0001 << {mvd_part, mvd_sub};
          end
        endcase
      end
    endcase
  end

  // MVD CONTEXT
  reg [EZ_N_MVD_W-1:0] mvd_abs_reg[0:63];  // [list][comp][4x4 block]
  wire [1:0] unit_x = {unit_blk[2], unit_blk[0]};
  wire [1:0] unit_y = {unit_blk[3], unit_blk[1]};
  wire [EZ_N_MVD_W-1:0] mvd_a = (unit_x != 2'd0) ? mvd_abs_reg[{mvd_list, comp_reg, blk_at(
      unit_x-2'd1, unit_y
  )}] : left_avail ? left_mvd[EZ_N_MVD_W*{unit_y, mvd_list, comp_reg}+:EZ_N_MVD_W] : 6'd0;
  wire [EZ_N_MVD_W-1:0] mvd_b = (unit_y != 2'd0) ? mvd_abs_reg[{mvd_list, comp_reg, blk_at(
      unit_x, unit_y-2'd1
  )}] : top_avail ? top_mvd[EZ_N_MVD_W*{unit_x, mvd_list, comp_reg}+:EZ_N_MVD_W] : 6'd0;
  wire [6:0] mvd_sum = {1'b0, mvd_a} + {1'b0, mvd_b};
  wire [1:0] mvd_inc = (mvd_sum < 7'd3) ? 2'd0 : (mvd_sum > 7'd32) ? 2'd2 : 2'd1;
  wire [8:0] mvd_base = comp_reg ? CTX_MVD_Y : CTX_MVD_X;

  // SUB_MB_TYPE CANDIDATES
  wire [5:0] code0 = {code_reg, 1'b0};
  wire [5:0] code1 = {code_reg, 1'b1};
  wire [2:0] length1 = code_length_reg + 3'd1;
  wire [4:0] sub_after0 = sub_value(slice_b, length1, code0);
  wire [4:0] sub_after1 = sub_value(slice_b, length1, code1);
  wire [4:0] sub_pair00 = sub_value(slice_b, length1 + 3'd1, {code0[4:0], 1'b0});
  wire [4:0] sub_pair01 = sub_value(slice_b, length1 + 3'd1, {code0[4:0], 1'b1});
  wire [4:0] sub_pair10 = sub_value(slice_b, length1 + 3'd1, {code1[4:0], 1'b0});
  wire [4:0] sub_pair11 = sub_value(slice_b, length1 + 3'd1, {code1[4:0], 1'b1});

  // A mvd beat about to be full waits for the beat buffer, and no bin fires
  // while a finished component that may be out of range is checked.
  wire beat_busy = beat_full_reg || (end_valid_reg && end_flush_reg);
  wire mvd_hold = (beat_busy && comp_reg && (pair_slot_reg == 2'd3 || !mvd_more)) ||
      (end_valid_reg && end_long_reg && end_ones_reg == EG_ORDER_LIMIT - 5'd1);

  // ENGINE REQUEST
  wire tail_last = tail_reg == TAIL_SIGN;
  always @(*) begin
    eng_valid = 1'b0;
    eng_kind = EZ_BAD_REGULAR;
    eng_ctx = CTX_REF;
    pair_valid = 2'b00;
    pair_bypass = 2'b00;
    pair_ctx0 = CTX_REF;
    pair_ctx1 = CTX_REF;
    case (state_reg)
      I_SUB: begin
        eng_valid  = 1'b1;
        eng_ctx    = sub_ctx(slice_b, code_length_reg, code_reg[0]);
        pair_ctx0  = sub_ctx(slice_b, length1, 1'b0);
        pair_ctx1  = sub_ctx(slice_b, length1, 1'b1);
        pair_valid = {!sub_after1[4], !sub_after0[4]};
      end
      I_REF: begin
        eng_valid  = 1'b1;
        eng_ctx    = ref_ctx(ref_first_ctx_reg, count_reg);
        pair_ctx1  = ref_ctx(ref_first_ctx_reg, count_reg + 6'd1);
        pair_valid = {count_reg < {1'b0, ref_limit}, 1'b0};
      end
      I_PREFIX: begin
        eng_valid = !mvd_hold;
        eng_ctx = (prefix_reg == 4'd0) ? first_ctx_reg : mvd_ctx(mvd_base, 2'd0, prefix_reg);
        pair_ctx0 = eng_ctx;
        pair_ctx1 = mvd_ctx(mvd_base, 2'd0, prefix_reg + 4'd1);
        pair_valid = {1'b1, prefix_reg != 4'd0};
        pair_bypass = {prefix_reg == 4'd8, 1'b1};
      end
      I_TAIL: begin
        eng_valid = !mvd_hold;
        eng_kind = EZ_BAD_BYPASS;
        pair_valid = {2{!tail_last}};
        pair_bypass = 2'b11;
        // A pair stops short of the prefix one that would be out of range.
        if (tail_reg == TAIL_ONES && order_reg >= EG_ORDER_LIMIT - 5'd2) pair_valid[1] = 1'b0;
      end
      default: ;
    endcase
  end

  assign local_state_a  = window_reg[slot_of(eng_ctx)];
  assign local_state_b0 = window_reg[slot_of(pair_ctx0)];
  assign local_state_b1 = window_reg[slot_of(pair_ctx1)];

  wire fire = eng_valid & eng_ready & ~kill;
  wire paired = fire & pair_done;

  // EXP-GOLOMB TAIL OF A MVD
  // Each step takes one bypass bin: prefix ones, suffix bits, then the sign.
  // The ones only raise the order, since their sum is 2^k - 8.
  function [29:0] tail_step;  // {sign seen, negative, tail, order, ones order, suffix}
    input [1:0] tail;
    input [4:0] order;
    input [4:0] ones_order;
    input [15:0] suffix;
    input bin;
    reg [1:0] tail_next;
    reg [4:0] order_next;
    reg [4:0] ones_next;
    reg [15:0] suffix_next;
    reg sign_seen;
    reg negative;
    begin
      tail_next = tail;
      order_next = order;
      ones_next = ones_order;
      suffix_next = suffix;
      sign_seen = 1'b0;
      negative = 1'b0;
      case (tail)
        TAIL_ONES: begin
          if (bin) order_next = order + 5'd1;
          else begin
            ones_next = order;
            tail_next = TAIL_SUFFIX;
          end
        end
        TAIL_SUFFIX: begin
          suffix_next = suffix | ({15'd0, bin} << (order - 5'd1));
          order_next  = order - 5'd1;
          if (order == 5'd1) tail_next = TAIL_SIGN;
        end
        default: begin
          sign_seen = 1'b1;
          negative  = bin;
        end
      endcase
      tail_step = {sign_seen, negative, tail_next, order_next, ones_next, suffix_next};
    end
  endfunction

  wire [29:0] tail_first = tail_step(tail_reg, order_reg, ones_order_reg, suffix_reg, eng_bin);
  wire [29:0] tail_second = tail_step(
      tail_first[27:26], tail_first[25:21], tail_first[20:16], tail_first[15:0], pair_bin
  );
  wire [29:0] tail_taken = paired ? tail_second : tail_first;
  wire tail_ones_error = tail_reg == TAIL_ONES && eng_bin && order_reg == EG_ORDER_LIMIT - 5'd1;

  // From the last prefix bin the pair's second bin is the first of the suffix.
  wire [1:0] entry_tail = pair_bin ? TAIL_ONES : TAIL_SUFFIX;
  wire [4:0] entry_order = pair_bin ? EG_ORDER + 5'd1 : EG_ORDER;
  wire [4:0] entry_ones = pair_bin ? 5'd0 : EG_ORDER;

  // COMPONENT END
  reg comp_done;
  reg comp_long;
  reg comp_negative;
  always @(*) begin
    comp_done = 1'b0;
    comp_long = 1'b0;
    comp_negative = 1'b0;
    if (state_reg == I_PREFIX && fire) begin
      if (!eng_bin && prefix_reg == 4'd0) begin
        comp_done = 1'b1;
      end else if (!eng_bin && paired) begin
        comp_done = 1'b1;
        comp_negative = pair_bin;
      end
    end else if (state_reg == I_TAIL && fire && tail_taken[29]) begin
      comp_done = 1'b1;
      comp_negative = tail_taken[28];
      comp_long = !(ones_order_reg == 5'd0 && tail_reg == TAIL_SIGN);
    end
  end
  wire [3:0] comp_small = (state_reg == I_PREFIX) ? prefix_reg : small_abs_reg;

  // COMPONENT VALUE
  wire [16:0] end_abs = end_long_reg ?
      17'd1 + (17'd1 << end_ones_reg) + {1'b0, end_suffix_reg} : {13'd0, end_small_reg};
  wire end_range_bad = end_valid_reg && (end_abs > MVD_ABS_MAX ||
      (end_abs == MVD_ABS_MAX && !end_negative_reg));
  wire [15:0] end_value = end_negative_reg ? 16'd0 - end_abs[15:0] : end_abs[15:0];
  wire ref_error = state_reg == I_REF && fire && eng_bin &&
      (count_reg >= {1'b0, ref_limit} || (paired && pair_bin && count_reg + 6'd1 >= {1'b0, ref_limit}));
  assign error = ref_error || end_range_bad || (state_reg == I_TAIL && fire && tail_ones_error);

  wire beat_free = !beat_full_reg || beat_ready;
  wire pair_end = comp_done && comp_reg;
  wire end_pair = end_valid_reg && end_comp_reg;
  wire [EZ_DATA_W-1:0] mvd_merged = mvd_data_reg |
      ({{(EZ_DATA_W - 32) {1'b0}}, end_value, mvd_x_reg} << {end_slot_reg, 5'd0});

  // INTER BEAT
  reg [EZ_DATA_W-1:0] inter_beat;
  always @(*) begin
    inter_beat = {EZ_DATA_W{1'b0}};
    inter_beat[EZ_R_SUB_TYPE+:16] = sub_reg;
    inter_beat[EZ_R_REF_L0+:20] = ref0_reg;
    inter_beat[EZ_R_REF_L1+:20] = ref1_reg;
    inter_beat[EZ_R_TAG+:4] = EZ_TAG_INTER;
  end

  assign beat_valid = beat_full_reg;
  assign beat_data = beat_reg;
  assign busy = state_reg != I_IDLE;

  // SEQUENCE
  wire [5:0] ref_value_a = count_reg + 6'd1;
  always @(posedge clk) begin
    if (!aresetn || kill) begin
      state_reg <= I_IDLE;
    end else if (error) begin
      state_reg <= I_IDLE;
    end else begin
      case (state_reg)
        I_IDLE: begin
          if (start)
            state_reg <= (!slice_b && mb_type >= 6'd3) || (slice_b && mb_type == 6'd22) ?
              I_SUB : I_PLAN;
        end

        I_SUB: begin
          if (fire && (paired ? (eng_bin ? (pair_bin ? sub_pair11[4] : sub_pair10[4]) :
                                 (pair_bin ? sub_pair01[4] : sub_pair00[4])) :
                                (eng_bin ? sub_after1[4] : sub_after0[4])) && part_reg == 2'd3)
            state_reg <= I_PLAN;
        end

        I_PLAN: begin
          state_reg <= (ref_plan != 8'd0) ? I_REF_CONTEXT : I_BEAT;
        end

        I_REF_CONTEXT: begin
          state_reg <= I_REF;
        end

        I_REF: begin
          if (fire && (!eng_bin || (paired && !pair_bin)))
            state_reg <= ref_more ? I_REF_CONTEXT : I_BEAT;
        end

        I_BEAT: begin
          if (beat_free) state_reg <= (mvd_mask_reg != 32'd0) ? I_CONTEXT : I_END;
        end

        I_CONTEXT: begin
          state_reg <= I_PREFIX;
        end

        I_PREFIX: begin
          if (comp_done) begin
            state_reg <= (pair_end && !mvd_more) ? I_END : I_CONTEXT;
          end else if (fire) begin
            if (!eng_bin) state_reg <= I_TAIL;
            else if (prefix_reg == 4'd8) state_reg <= I_TAIL;
            else if (paired && !pair_bin) state_reg <= I_TAIL;
            else if (paired && prefix_reg == 4'd7) state_reg <= I_TAIL;
          end
        end

        I_TAIL: begin
          if (comp_done) state_reg <= (pair_end && !mvd_more) ? I_END : I_CONTEXT;
        end

        default: begin
          if (!end_valid_reg && beat_free) state_reg <= I_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      mb_type_reg <= 6'd0;
      sub_reg <= 16'd0;
      ref0_reg <= 20'd0;
      ref1_reg <= 20'd0;
      ref_mask_reg <= 8'd0;
      mvd_mask_reg <= 32'd0;
      ref_unit_reg <= 3'd0;
      mvd_unit_reg <= 5'd0;
      comp_reg <= 1'b0;
      part_reg <= 2'd0;
      code_length_reg <= 3'd0;
      code_reg <= 5'd0;
      count_reg <= 6'd0;
      prefix_reg <= 4'd0;
      tail_reg <= TAIL_SIGN;
      order_reg <= 5'd0;
      ones_order_reg <= 5'd0;
      suffix_reg <= 16'd0;
      small_abs_reg <= 4'd0;
      first_ctx_reg <= CTX_MVD_X;
      ref_first_ctx_reg <= CTX_REF;
      end_valid_reg <= 1'b0;
      end_long_reg <= 1'b0;
      end_negative_reg <= 1'b0;
      end_small_reg <= 4'd0;
      end_ones_reg <= 5'd0;
      end_suffix_reg <= 16'd0;
      end_mask_reg <= 16'd0;
      end_list_reg <= 1'b0;
      end_comp_reg <= 1'b0;
      end_flush_reg <= 1'b0;
      end_slot_reg <= 2'd0;
      mvd_x_reg <= 16'd0;
      pair_slot_reg <= 2'd0;
      mvd_data_reg <= {EZ_DATA_W{1'b0}};
    end else begin
      if (state_reg == I_IDLE && start) begin
        mb_type_reg <= mb_type;
        sub_reg <= 16'd0;
        ref0_reg <= 20'd0;
        ref1_reg <= 20'd0;
        comp_reg <= 1'b0;
        part_reg <= 2'd0;
        code_length_reg <= 3'd0;
        code_reg <= 5'd0;
        count_reg <= 6'd0;
        prefix_reg <= 4'd0;
        pair_slot_reg <= 2'd0;
        mvd_data_reg <= {EZ_DATA_W{1'b0}};
      end

      // SUB_MB_TYPE
      if (state_reg == I_SUB && fire) begin
        code_length_reg <= paired ? length1 + 3'd1 : length1;
        code_reg <= paired ? {code_reg[2:0], eng_bin, pair_bin} : {code_reg[3:0], eng_bin};
        if (paired ? (eng_bin ? (pair_bin ? sub_pair11[4] : sub_pair10[4]) :
                      (pair_bin ? sub_pair01[4] : sub_pair00[4])) :
                     (eng_bin ? sub_after1[4] : sub_after0[4])) begin
          sub_reg[4*part_reg+:4] <= paired ?
              (eng_bin ? (pair_bin ? sub_pair11[3:0] : sub_pair10[3:0]) :
                         (pair_bin ? sub_pair01[3:0] : sub_pair00[3:0])) :
              (eng_bin ? sub_after1[3:0] : sub_after0[3:0]);
          part_reg <= part_reg + 2'd1;
          code_length_reg <= 3'd0;
          code_reg <= 5'd0;
        end
      end

      // PLAN
      if (state_reg == I_PLAN) begin
        ref_mask_reg <= ref_plan;
        mvd_mask_reg <= mvd_plan;
        ref_unit_reg <= ref_first;
        mvd_unit_reg <= mvd_first;
        count_reg <= 6'd0;
      end

      // REF_IDX
      if (state_reg == I_REF && fire) begin
        if (!eng_bin || (paired && !pair_bin)) begin
          if (ref_list) ref1_reg[5*ref_part+:5] <= eng_bin ? ref_value_a[4:0] : count_reg[4:0];
          else ref0_reg[5*ref_part+:5] <= eng_bin ? ref_value_a[4:0] : count_reg[4:0];
          ref_mask_reg[ref_unit_reg] <= 1'b0;
          ref_unit_reg <= ref_next;
          count_reg <= 6'd0;
        end else begin
          count_reg <= paired ? count_reg + 6'd2 : ref_value_a;
        end
      end

      // MVD PREFIX
      if (state_reg == I_PREFIX && fire && !comp_done) begin
        if (!eng_bin) begin
          small_abs_reg <= prefix_reg;
          tail_reg <= TAIL_SIGN;
          ones_order_reg <= 5'd0;
        end else if (prefix_reg == 4'd8) begin
          tail_reg <= paired ? entry_tail : TAIL_ONES;
          order_reg <= paired ? entry_order : EG_ORDER;
          ones_order_reg <= paired ? entry_ones : 5'd0;
          suffix_reg <= 16'd0;
        end else if (paired && !pair_bin) begin
          small_abs_reg <= prefix_reg + 4'd1;
          tail_reg <= TAIL_SIGN;
          ones_order_reg <= 5'd0;
        end else if (paired && prefix_reg == 4'd7) begin
          tail_reg <= TAIL_ONES;
          order_reg <= EG_ORDER;
          ones_order_reg <= 5'd0;
          suffix_reg <= 16'd0;
        end else begin
          prefix_reg <= paired ? prefix_reg + 4'd2 : prefix_reg + 4'd1;
        end
      end

      // MVD TAIL
      if (state_reg == I_TAIL && fire && !comp_done) begin
        tail_reg <= tail_taken[27:26];
        order_reg <= tail_taken[25:21];
        ones_order_reg <= tail_taken[20:16];
        suffix_reg <= tail_taken[15:0];
      end

      // CONTEXT OF THE NEXT REF_IDX
      if (state_reg == I_REF_CONTEXT) ref_first_ctx_reg <= ref_first_ctx;

      // MVD CONTEXT OF THE NEXT COMPONENT
      if (state_reg == I_CONTEXT) first_ctx_reg <= mvd_ctx(mvd_base, mvd_inc, 4'd0);

      // MVD COMPONENT END
      end_valid_reg <= comp_done && !kill;
      if (comp_done) begin
        end_long_reg <= comp_long;
        end_negative_reg <= comp_negative;
        end_small_reg <= comp_small;
        end_ones_reg <= tail_taken[20:16];
        end_suffix_reg <= tail_taken[15:0];
        end_mask_reg <= unit_mask;
        end_list_reg <= mvd_list;
        end_comp_reg <= comp_reg;
        end_flush_reg <= comp_reg && (pair_slot_reg == 2'd3 || !mvd_more);
        end_slot_reg <= pair_slot_reg;
        prefix_reg <= 4'd0;
        comp_reg <= !comp_reg;
        if (comp_reg) begin
          mvd_mask_reg[mvd_unit_reg] <= 1'b0;
          mvd_unit_reg <= mvd_next;
          pair_slot_reg <= pair_slot_reg + 2'd1;
        end
      end

      // MVD VALUE
      if (end_valid_reg) begin
        if (!end_comp_reg) mvd_x_reg <= end_value;
        else mvd_data_reg <= end_flush_reg ? {EZ_DATA_W{1'b0}} : mvd_merged;
      end
    end
  end

  // BEAT BUFFER
  always @(posedge clk) begin
    if (!aresetn || (kill && !(beat_valid && !beat_ready))) begin
      beat_full_reg <= 1'b0;
      beat_reg <= {EZ_DATA_W{1'b0}};
    end else begin
      if (beat_full_reg && beat_ready) beat_full_reg <= 1'b0;
      if (state_reg == I_BEAT && beat_free) begin
        beat_full_reg <= 1'b1;
        beat_reg <= inter_beat;
      end else if (end_pair && end_flush_reg && !kill && !end_range_bad) begin
        beat_full_reg <= 1'b1;
        beat_reg <= mvd_merged;
      end
    end
  end

  // WINDOW LOAD AND UPDATE
  // The second bin follows the first, so its update is applied last.
  integer slot;
  always @(posedge clk) begin
    if (state_reg == I_IDLE && start) begin
      for (slot = 0; slot < WINDOW; slot = slot + 1)
      window_reg[slot] <= bank_state(
          dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, ctx_of_slot(slot)
      );
    end else begin
      if (fire && eng_kind == EZ_BAD_REGULAR) window_reg[slot_of(eng_ctx)] <= new_state_a;
      if (paired && !pair_bypass[eng_bin])
        window_reg[slot_of(eng_bin?pair_ctx1 : pair_ctx0)] <= new_state_b;
    end
  end

  // ABSOLUTE MVD OF EVERY 4X4 BLOCK
  wire [EZ_N_MVD_W-1:0] end_saturated = (end_abs > 17'd63) ? 6'd63 : end_abs[EZ_N_MVD_W-1:0];
  integer blk;
  always @(posedge clk) begin
    for (blk = 0; blk < 16; blk = blk + 1) begin
      if (state_reg == I_IDLE && start) begin
        mvd_abs_reg[blk] <= 6'd0;
        mvd_abs_reg[16+blk] <= 6'd0;
        mvd_abs_reg[32+blk] <= 6'd0;
        mvd_abs_reg[48+blk] <= 6'd0;
      end else if (end_valid_reg && end_mask_reg[blk]) begin
        mvd_abs_reg[{end_list_reg, end_comp_reg, blk[3:0]}] <= end_saturated;
      end
    end
  end

  // OUTGOING EDGES
  reg [MVD_EDGE_W-1:0] right_word;
  reg [MVD_EDGE_W-1:0] bottom_word;
  integer edge_index;
  integer edge_list;
  integer edge_comp;

  always @(*) begin
    for (edge_index = 0; edge_index < 4; edge_index = edge_index + 1) begin
      for (edge_list = 0; edge_list < 2; edge_list = edge_list + 1) begin
        for (edge_comp = 0; edge_comp < 2; edge_comp = edge_comp + 1) begin
          right_word[EZ_N_MVD_W*(4*edge_index+2*edge_list+edge_comp)+:EZ_N_MVD_W] = mvd_abs_reg[{
            edge_list[0], edge_comp[0], blk_at(2'd3, edge_index[1:0])
          }];
          bottom_word[EZ_N_MVD_W*(4*edge_index+2*edge_list+edge_comp)+:EZ_N_MVD_W] = mvd_abs_reg[{
            edge_list[0], edge_comp[0], blk_at(edge_index[1:0], 2'd3)
          }];
        end
      end
    end
  end

  assign right_mvd  = right_word;
  assign bottom_mvd = bottom_word;
  assign right_ref  = {ref_gt0_1[3], ref_gt0_1[1], ref_gt0_0[3], ref_gt0_0[1]};
  assign bottom_ref = {ref_gt0_1[3], ref_gt0_1[2], ref_gt0_0[3], ref_gt0_0[2]};

endmodule
