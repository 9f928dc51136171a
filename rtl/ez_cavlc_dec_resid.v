// CAVLC residual of a macroblock, its blocks in order with their block and level beats.
module ez_cavlc_dec_resid (
    clk,
    aresetn,
    kill,
    mb_start,
    go,
    active,
    chroma,
    chroma_422,
    chroma_444,
    depth_luma,
    depth_chroma,
    wide,
    i16,
    t8x8,
    cbp_luma,
    cbp_chroma,
    nc,
    chroma_ac,
    plane,
    block,
    total_luma,
    total_chroma,
    window,
    window_ok,
    take_len,
    busy,
    emitting,
    emitted,
    error,
    error_len,
    finished,
    beat_valid,
    beat_ready,
    beat_data
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire kill;
  input wire mb_start;  // the MB's neighbors arrive
  input wire go;  // the residual starts
  input wire active;
  input wire chroma;
  input wire chroma_422;  // eight chroma 4x4 blocks a component
  input wire chroma_444;  // Cb and Cr coded as luma
  input wire [EZ_DEPTH_W-1:0] depth_luma;  // bit_depth_luma_minus8
  input wire [EZ_DEPTH_W-1:0] depth_chroma;
  input wire wide;  // wide record format
  input wire i16;
  input wire t8x8;
  input wire [3:0] cbp_luma;
  input wire [1:0] cbp_chroma;
  input wire [4:0] nc;  // 0 to 16
  output wire chroma_ac;
  output wire [1:0] plane;  // luma, Cb or Cr of a luma-style block
  output wire [3:0] block;
  output wire [239:0] total_luma;  // TotalCoeff of raster 4x4 block i of plane p at 80p + 5i
  output wire [79:0] total_chroma;  // Cb then Cr, 8 each in raster order of rows of 2
  input wire [63:0] window;
  input wire window_ok;
  output reg [6:0] take_len;
  output wire busy;
  output wire emitting;
  output wire emitted;
  output wire error;
  output reg [6:0] error_len;
  output reg finished;  // the MB's last block is done
  output wire beat_valid;
  input wire beat_ready;
  output wire [EZ_DATA_W-1:0] beat_data;

  localparam [2:0] B_LUMA_DC = 3'd0;
  localparam [2:0] B_LUMA = 3'd1;
  localparam [2:0] B_CHROMA_DC = 3'd2;
  localparam [2:0] B_CHROMA_AC = 3'd3;
  localparam [2:0] B_WAIT = 3'd4;

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_TOKEN = 3'd1;
  localparam [2:0] R_LEVEL = 3'd2;
  localparam [2:0] R_ZEROS = 3'd3;
  localparam [2:0] R_PLACE = 3'd4;
  localparam [2:0] R_HAND = 3'd5;  // waits to hand the block to the beat stage

  localparam integer CODE_W = EZ_LEVEL_W + 1;  // levelCode of the widest legal level
  localparam [CODE_W-1:0] CODE_ONE = 1;
  localparam [EZ_LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [EZ_LEVEL_W-1:0] LEVEL_MINUS_ONE = {EZ_LEVEL_W{1'b1}};

  // BLOCK ORDER
  reg [2:0] stage_reg;
  reg [2:0] kind_reg;  // stage of the block in the residual decoder
  reg [3:0] block_reg;
  reg [1:0] plane_reg;
  reg [4:0] total_luma_reg[0:47];  // {plane, raster 4x4 block}
  reg [4:0] total_chroma_reg[0:15];  // Cb then Cr, 8 each in raster order of rows of 2

  wire [3:0] luma_raster = {block_reg[3], block_reg[1], block_reg[2], block_reg[0]};

  genvar g;
  generate
    for (g = 0; g < 48; g = g + 1) begin : g_total_luma
      assign total_luma[5*g+:5] = total_luma_reg[g];
    end
    for (g = 0; g < 16; g = g + 1) begin : g_total_chroma
      assign total_chroma[5*g+:5] = total_chroma_reg[g];
    end
  endgenerate

  // A 4:2:0 block index is {iCbCr, blk[1:0]}, and its totals sit in the
  // first four slots of the component's eight.
  wire [3:0] chroma_slot = chroma_422 ? block_reg : {block_reg[2], 1'b0, block_reg[1:0]};
  wire [3:0] chroma_last = chroma_422 ? 4'd15 : 4'd7;

  assign chroma_ac = stage_reg == B_CHROMA_AC;
  assign plane = plane_reg;
  assign block = block_reg;

  // BLOCK SELECTION
  wire luma_coded = cbp_luma[block_reg[3:2]];
  wire chroma_coded = chroma && cbp_chroma != 2'd0;
  // Category of a luma-style block in the current plane
  function [3:0] plane_cat;
    input [1:0] component;
    input [3:0] luma_cat;
    begin
      case ({
        component, luma_cat
      })
        {2'd1, EZ_CAT_LUMA_DC} : plane_cat = EZ_CAT_CB_DC;
        {2'd1, EZ_CAT_LUMA_AC} : plane_cat = EZ_CAT_CB_AC;
        {2'd1, EZ_CAT_LUMA_4X4} : plane_cat = EZ_CAT_CB_4X4;
        {2'd1, EZ_CAT_LUMA_8X8} : plane_cat = EZ_CAT_CB_8X8;
        {2'd2, EZ_CAT_LUMA_DC} : plane_cat = EZ_CAT_CR_DC;
        {2'd2, EZ_CAT_LUMA_AC} : plane_cat = EZ_CAT_CR_AC;
        {2'd2, EZ_CAT_LUMA_4X4} : plane_cat = EZ_CAT_CR_4X4;
        {2'd2, EZ_CAT_LUMA_8X8} : plane_cat = EZ_CAT_CR_8X8;
        default: plane_cat = luma_cat;
      endcase
    end
  endfunction

  // In 4:4:4 the Cb and then the Cr plane follow luma, each from its DC.
  wire plane_next = chroma_444 && plane_reg != 2'd2;
  wire [2:0] plane_stage = i16 ? B_LUMA_DC : B_LUMA;

  reg start;
  reg [3:0] cat;
  reg [3:0] index;
  reg [4:0] max_coeff;  // 4, 15 or 16
  always @(*) begin
    start = 1'b0;
    cat = EZ_CAT_LUMA_4X4;
    index = block_reg;
    max_coeff = 5'd16;
    if (active) begin
      case (stage_reg)
        B_LUMA_DC: begin
          start = 1'b1;
          cat   = plane_cat(plane_reg, EZ_CAT_LUMA_DC);
        end
        B_LUMA: begin
          start = luma_coded;
          cat   = plane_cat(plane_reg, EZ_CAT_LUMA_4X4);
          if (t8x8) begin
            cat   = plane_cat(plane_reg, EZ_CAT_LUMA_8X8);
            index = {2'b00, block_reg[3:2]};
          end else if (i16) begin
            cat = plane_cat(plane_reg, EZ_CAT_LUMA_AC);
            max_coeff = 5'd15;
          end
        end
        B_CHROMA_DC: begin
          start = 1'b1;
          cat = EZ_CAT_CHROMA_DC;
          max_coeff = chroma_422 ? 5'd8 : 5'd4;
        end
        B_CHROMA_AC: begin
          start = 1'b1;
          cat = EZ_CAT_CHROMA_AC;
          max_coeff = 5'd15;
        end
        default: ;
      endcase
    end
  end

  wire block_chroma = stage_reg == B_CHROMA_DC || stage_reg == B_CHROMA_AC || plane_reg != 2'd0;
  wire nc_dc = stage_reg == B_CHROMA_DC;  // nC of -1, or -2 in 4:2:2
  wire [1:0] sub = block_reg[1:0];  // 4x4 block of an 8x8 block
  wire eight = t8x8 && stage_reg == B_LUMA;
  wire flush = !t8x8 || stage_reg != B_LUMA || block_reg[1:0] == 2'd3;  // emit the beats after it

  // BLOCK STATE
  reg [2:0] state_reg;
  reg [3:0] cat_reg;
  reg [3:0] index_reg;
  reg [4:0] max_reg;
  reg [1:0] sub_reg;
  reg eight_reg;
  reg flush_reg;
  reg [EZ_DEPTH_W-1:0] depth_reg;  // depth of the block's component
  reg [4:0] total_reg;
  reg [1:0] ones_reg;
  reg [4:0] count_reg;  // level or placement index
  reg [2:0] suffix_reg;  // suffixLength
  reg [4:0] zeros_left_reg;
  reg [4:0] place_reg;  // scan position of the next level to place
  reg error_reg;
  reg [4:0] sub_total_reg[0:3];

  // LEVEL STORE
  // Each 4x4 block keeps its levels in a shift register that a new level
  // enters at entry 0. Levels are decoded from the highest scan position
  // down, so entry j ends up holding level j of ascending scan order and the
  // beats read fixed entries. A 4x4 block uses block 0 alone.
  reg [EZ_LEVEL_W-1:0] level_reg[0:63];  // {block, entry}
  reg [15:0] mask_reg[0:3];

  // CODE TABLES
  reg [4:0] nc_reg;
  reg nc_dc_reg;
  wire [2:0] token_class = nc_dc_reg ? (max_reg == 5'd8 ? 3'd5 : 3'd4) : nc_reg < 5'd2 ? 3'd0 : nc_reg < 5'd4 ? 3'd1 :
      nc_reg < 5'd8 ? 3'd2 : 3'd3;
  wire token_hit;
  wire [4:0] token_len;
  wire [4:0] token_total;
  wire [1:0] token_ones;
  wire [4:0] token_miss_len;  // bits that refuse a code matching no entry
  wire zeros_hit;
  wire [3:0] zeros_len;
  wire [3:0] zeros_value;
  wire [3:0] zeros_miss_len;
  wire run_hit;
  wire [3:0] run_len;
  wire [3:0] run_value;
  wire [3:0] run_miss_len;
  wire [2:0] run_table = zeros_left_reg > 5'd6 ? 3'd6 : zeros_left_reg[2:0] - 3'd1;

  ez_cavlc_dec_vlc u_vlc (
      .token_class   (token_class),
      .token_bits    (window[63:48]),
      .token_hit     (token_hit),
      .token_len     (token_len),
      .token_total   (token_total),
      .token_ones    (token_ones),
      .token_miss_len(token_miss_len),
      .zeros_index   (total_reg[3:0]),
      .zeros_dc      (max_reg == 5'd4),
      .zeros_dc422   (max_reg == 5'd8),
      .zeros_bits    (window[63:55]),
      .zeros_hit     (zeros_hit),
      .zeros_len     (zeros_len),
      .zeros_value   (zeros_value),
      .zeros_miss_len(zeros_miss_len),
      .run_table     (run_table),
      .run_bits      (window[63:53]),
      .run_hit       (run_hit),
      .run_len       (run_len),
      .run_value     (run_value),
      .run_miss_len  (run_miss_len)
  );

  // Leading zeros of a word, 32 when it is zero. Each count bit comes from
  // zero tests of halves, so the count is a shallow tree and not the chain
  // of a priority loop.
  function [5:0] leading_zeros;
    input [31:0] bits;
    reg [15:0] half;
    reg [ 7:0] quarter;
    // The far bit of the last group never decides the result.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ 3:0] eighth;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      leading_zeros[5] = bits == 32'd0;
      leading_zeros[4] = bits[31:16] == 16'd0;
      half = leading_zeros[4] ? bits[15:0] : bits[31:16];
      leading_zeros[3] = half[15:8] == 8'd0;
      quarter = leading_zeros[3] ? half[7:0] : half[15:8];
      leading_zeros[2] = quarter[7:4] == 4'd0;
      eighth = leading_zeros[2] ? quarter[3:0] : quarter[7:4];
      leading_zeros[1] = eighth[3:2] == 2'd0;
      leading_zeros[0] = !(leading_zeros[1] ? eighth[1] : eighth[3]);
      if (leading_zeros[5]) leading_zeros[4:0] = 5'd0;
    end
  endfunction

  // LEVEL
  wire [5:0] prefix = leading_zeros(window[63:32]);
  integer i;

  // A prefix above 19 + depth leaves the range whatever its suffix, so it
  // is refused at its 20 + depth zero bits, before the suffix is read.
  wire [5:0] prefix_top = 6'd19 + {3'd0, depth_reg};
  wire prefix_fail = prefix > prefix_top;
  wire [4:0] suffix_size = (prefix == 6'd14 && suffix_reg == 3'd0) ? 5'd4 :
      (prefix >= 6'd15) ? prefix[4:0] - 5'd3 : {2'b00, suffix_reg};
  // The suffix ends 63 - prefix - size bits above the window's bottom, so
  // one shift reads it. A level in range has a levelCode below 2^(16 +
  // depth), at most 48 bits of code at 14 bits, which the window holds, and
  // the range check reads the window, so the level is summed in CODE_W bits.
  wire [5:0] suffix_shift = 6'd63 - prefix - {1'b0, suffix_size};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] suffix_field = window >> suffix_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CODE_W-1:0] suffix_value = suffix_field[CODE_W-1:0] &
      ((CODE_ONE << suffix_size) - CODE_ONE);
  wire [CODE_W-1:0] prefix_part = {{(CODE_W - 4) {1'b0}}, prefix >= 6'd15 ? 4'd15 : prefix[3:0]} <<
      suffix_reg;
  wire [CODE_W-1:0] escape_base = (prefix >= 6'd15 && suffix_reg == 3'd0) ? 15 : 0;
  wire [CODE_W-1:0] escape_high = (prefix >= 6'd16) ? (CODE_ONE << (prefix - 6'd3)) - 4096 : 0;
  wire bump = count_reg == {3'd0, ones_reg} && ones_reg != 2'd3;
  wire [CODE_W-1:0] level_code = prefix_part + suffix_value + escape_base + escape_high +
      (bump ? 2 : 0);
  wire [EZ_LEVEL_W-1:0] level_mag = level_code[CODE_W-1:1] + 1'b1;
  wire level_neg = level_code[0];

  // RANGE
  // Below the refused prefixes only a prefix of 19 + depth can leave the
  // range. With that prefix the suffix lies at fixed bits of the window and
  // levelCode is 2^(16 + depth) - 4096 + suffix + base, so the check skips
  // the level's adders. Each depth has its own check on its own window bits.
  wire [9:0] code_base = ({6'd0, 4'd15} << suffix_reg) + (suffix_reg == 3'd0 ? 10'd15 : 10'd0) +
      (bump ? 10'd2 : 10'd0);
  // Depth codes above 6 never run, and their entries are zero.
  wire [(1<<EZ_DEPTH_W)-1:0] range_top;
  assign range_top[(1<<EZ_DEPTH_W)-1:EZ_DEPTH_MAX_MINUS8+1] = {((1 << EZ_DEPTH_W) - 1 - EZ_DEPTH_MAX_MINUS8) {1'b0}};
  generate
    for (g = 0; g <= EZ_DEPTH_MAX_MINUS8; g = g + 1) begin : g_range
      wire [12:0] code_low = {1'b0, window[39-2*g-:12]} + {3'd0, code_base};
      assign range_top[g] = window[43-g:40-2*g] == 0 && !code_low[12] && code_low[11:0] != 12'hffe;
    end
  endgenerate
  wire level_range = prefix < prefix_top || (prefix == prefix_top && range_top[depth_reg]);
  // A negative level is -(levelCode / 2 + 1), the complement of levelCode / 2.
  wire [EZ_LEVEL_W-1:0] level_value = level_neg ? ~level_code[CODE_W-1:1] : level_mag;
  wire [6:0] level_len = {1'b0, prefix} + 7'd1 + {2'b00, suffix_size};

  // SUFFIXLENGTH STEP
  // |level| > 3 << (suffixLength - 1) is levelCode >= 3 << suffixLength, so
  // the step follows from the prefix and the suffix's upper bits, and the
  // level's adders stay off it. A prefix of 2 needs the bump and a suffix of
  // at least 2^suffixLength - 2.
  wire [2:0] suffix_first = suffix_reg == 3'd0 ? 3'd1 : suffix_reg;
  wire [4:0] suffix_upper_mask = 5'b11111 >> (suffix_reg - 3'd1);
  wire suffix_upper_ones = (window[60:56] | suffix_upper_mask) == 5'b11111;
  reg level_large;
  always @(*) begin
    if (prefix >= 6'd15 || (prefix == 6'd14 && suffix_reg == 3'd0)) level_large = 1'b1;
    else if (suffix_reg == 3'd0) level_large = prefix + (bump ? 6'd2 : 6'd0) >= 6'd6;
    else level_large = prefix >= 6'd3 || (prefix == 6'd2 && bump && suffix_upper_ones);
  end
  wire [2:0] suffix_next = (level_large && suffix_first < 3'd6) ? suffix_first + 3'd1 :
      suffix_first;

  wire [4:0] last_level = total_reg - 5'd1;
  wire ones_phase = count_reg == 5'd0 && ones_reg != 2'd0;
  wire [4:0] zeros_room = max_reg - total_reg;
  wire [15:0] fill_mask = (16'd2 << place_reg[3:0]) - 16'd1;

  // SECOND RUN_BEFORE
  // A second run_before behind the first is decoded in the same cycle when
  // it is valid. One that is not is left to the next cycle, which reports it.
  wire [4:0] zeros_after = zeros_left_reg - {1'b0, run_value};
  wire [4:0] place_after = place_reg - 5'd1 - {1'b0, run_value};
  wire [10:0] run_bits2 = window[7'd63-{3'd0, run_len}-:11];
  wire [2:0] run_table2 = zeros_after > 5'd6 ? 3'd6 : zeros_after[2:0] - 3'd1;
  wire run_hit2;
  wire [3:0] run_len2;
  wire [3:0] run_value2;

  /* verilator lint_off PINCONNECTEMPTY */
  ez_cavlc_dec_vlc u_vlc2 (
      .token_class   (3'd0),
      .token_bits    (16'd0),
      .token_hit     (),
      .token_len     (),
      .token_total   (),
      .token_ones    (),
      .token_miss_len(),
      .zeros_index   (4'd0),
      .zeros_dc      (1'b0),
      .zeros_dc422   (1'b0),
      .zeros_bits    (9'd0),
      .zeros_hit     (),
      .zeros_len     (),
      .zeros_value   (),
      .zeros_miss_len(),
      .run_table     (run_table2),
      .run_bits      (run_bits2),
      .run_hit       (run_hit2),
      .run_len       (run_len2),
      .run_value     (run_value2),
      .run_miss_len  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The pair's length is summed beside the checks and picked by them.
  wire [6:0] run_pair_len = {3'd0, run_len} + {3'd0, run_len2};
  wire run_first = count_reg != last_level && zeros_left_reg != 5'd0 && run_hit &&
      {1'b0, run_value} <= zeros_left_reg;
  wire run_second = run_first && count_reg + 5'd1 != last_level && zeros_after != 5'd0 &&
      run_hit2 && {1'b0, run_value2} <= zeros_after;

  // ELEMENT LENGTHS
  always @(*) begin
    take_len = 7'd0;
    if (window_ok && !kill && !error_reg) begin
      case (state_reg)
        R_TOKEN: if (token_hit && token_total <= max_reg) take_len = {2'b00, token_len};
        R_LEVEL: begin
          if (ones_phase) take_len = {5'd0, ones_reg};
          else if (!prefix_fail) take_len = level_len;
        end
        R_ZEROS: if (zeros_hit && {1'b0, zeros_value} <= zeros_room) take_len = {3'd0, zeros_len};
        R_PLACE: begin
          if (run_first) take_len = run_second ? run_pair_len : {3'd0, run_len};
        end
        default: ;
      endcase
    end
  end

  wire emit_busy;
  wire load;
  wire any_mask = mask_reg[0] != 16'd0 || mask_reg[1] != 16'd0 || mask_reg[2] != 16'd0 ||
      mask_reg[3] != 16'd0;

  // END OF A BLOCK
  // A block ends on a coeff_token of no coefficients or on its last level's
  // position. Done is given in that cycle, so the next block can start in the
  // cycle after it. A block with beats is handed to the beat stage at once
  // when that stage is free, with the positions marked in this cycle.
  wire token_end = state_reg == R_TOKEN && window_ok && !kill && !error_reg && token_hit &&
      token_total == 5'd0;
  wire place_end = state_reg == R_PLACE && window_ok && !kill && !error_reg &&
      (zeros_left_reg == 5'd0 || count_reg == last_level);
  wire wants_hand = flush_reg && (place_end || (token_end && any_mask));
  wire [15:0] place_mask = zeros_left_reg == 5'd0 ? mask_reg[sub_reg] | fill_mask :
      mask_reg[sub_reg] | (16'd1 << place_reg[3:0]);
  assign load = (wants_hand || (state_reg == R_HAND && !kill)) && !emit_busy;
  wire done = ((token_end || place_end) && !wants_hand) || load;
  wire [4:0] total = state_reg == R_TOKEN ? 5'd0 : total_reg;

  // BEAT STAGE
  wire [64*EZ_LEVEL_W-1:0] levels_flat;
  wire [63:0] masks_flat;
  wire [19:0] totals_flat;
  generate
    for (g = 0; g < 64; g = g + 1) begin : g_levels
      assign levels_flat[EZ_LEVEL_W*g+:EZ_LEVEL_W] = level_reg[g];
    end
    for (g = 0; g < 4; g = g + 1) begin : g_masks
      assign masks_flat[16*g+:16] = (state_reg == R_PLACE && g == sub_reg) ? place_mask : mask_reg[g];
      assign totals_flat[5*g+:5] = sub_total_reg[g];
    end
  endgenerate

  ez_cavlc_dec_emit u_emit (
      .clk        (clk),
      .aresetn    (aresetn),
      .kill       (kill),
      .wide       (wide),
      .load       (load),
      .load_cat   (cat_reg),
      .load_index (index_reg),
      .load_eight (eight_reg),
      .load_levels(levels_flat),
      .load_masks (masks_flat),
      .load_totals(totals_flat),
      .busy       (emit_busy),
      .emitted    (emitted),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data)
  );

  assign busy = state_reg != R_IDLE || emit_busy;
  assign emitting = emit_busy;

  // LEVEL SHIFT
  // Entry j of the trailing ones takes the one decoded last but j. A level
  // that fails its checks is shifted in all the same, because the block is
  // dropped with the error, and the checks stay off the enables.
  wire ones_write = state_reg == R_LEVEL && window_ok && !kill && ones_phase;
  wire level_write = state_reg == R_LEVEL && window_ok && !kill && !ones_phase;
  wire [2:0] ones_signs = window[63:61] >> (2'd3 - ones_reg);
  integer part;
  integer entry;

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      if (part[1:0] == sub_reg) begin
        if (ones_write) begin
          for (entry = 0; entry < 3; entry = entry + 1)
          if (entry < ones_reg)
            level_reg[16*part+entry] <= ones_signs[entry] ? LEVEL_MINUS_ONE : LEVEL_ONE;
        end else if (level_write) begin
          level_reg[16*part] <= level_value;
          for (entry = 1; entry < 16; entry = entry + 1)
          level_reg[16*part+entry] <= level_reg[16*part+entry-1];
        end
      end
    end
  end

  assign error = active && stage_reg == B_WAIT && error_reg;

  // SEQUENCE
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= R_IDLE;
      cat_reg <= 4'd0;
      index_reg <= 4'd0;
      max_reg <= 5'd0;
      sub_reg <= 2'd0;
      eight_reg <= 1'b0;
      flush_reg <= 1'b0;
      depth_reg <= {EZ_DEPTH_W{1'b0}};
      nc_reg <= 5'd0;
      nc_dc_reg <= 1'b0;
      total_reg <= 5'd0;
      ones_reg <= 2'd0;
      count_reg <= 5'd0;
      suffix_reg <= 3'd0;
      zeros_left_reg <= 5'd0;
      place_reg <= 5'd0;
      for (i = 0; i < 4; i = i + 1) begin
        mask_reg[i] <= 16'd0;
        sub_total_reg[i] <= 5'd0;
      end
      error_reg <= 1'b0;
      error_len <= 7'd0;
    end else begin
      error_reg <= 1'b0;
      if (kill) begin
        state_reg <= R_IDLE;
        for (i = 0; i < 4; i = i + 1) mask_reg[i] <= 16'd0;
      end else if (error_reg) begin
        state_reg <= R_IDLE;
      end else begin
        case (state_reg)
          R_IDLE: begin
            if (start) begin
              cat_reg <= cat;
              index_reg <= index;
              max_reg <= max_coeff;
              sub_reg <= eight ? sub : 2'd0;
              eight_reg <= eight;
              flush_reg <= flush;
              depth_reg <= block_chroma ? depth_chroma : depth_luma;
              nc_reg <= nc;
              nc_dc_reg <= nc_dc;
              state_reg <= R_TOKEN;
            end
          end

          // COEFF_TOKEN
          R_TOKEN: begin
            if (window_ok) begin
              total_reg <= token_total;
              ones_reg <= token_ones;
              count_reg <= 5'd0;
              suffix_reg <= (token_total > 5'd10 && token_ones != 2'd3) ? 3'd1 : 3'd0;
              sub_total_reg[sub_reg] <= token_total;
              if (!token_hit) begin
                error_reg <= 1'b1;
                error_len <= {2'b00, token_miss_len};
                state_reg <= R_IDLE;
              end else if (token_total > max_reg) begin
                error_reg <= 1'b1;
                error_len <= {2'b00, token_len};
                state_reg <= R_IDLE;
              end else if (token_total == 5'd0) begin
                state_reg <= wants_hand && !load ? R_HAND : R_IDLE;
                if (load) for (i = 0; i < 4; i = i + 1) mask_reg[i] <= 16'd0;
              end else begin
                state_reg <= R_LEVEL;
              end
            end
          end

          // TRAILING ONES AND LEVELS
          R_LEVEL: begin
            if (window_ok) begin
              if (ones_phase) begin
                count_reg <= {3'd0, ones_reg};
              end else if (prefix_fail) begin
                error_reg <= 1'b1;
                error_len <= {1'b0, prefix_top} + 7'd1;
                state_reg <= R_IDLE;
              end else begin
                // A level out of range has its bits taken and is reported
                // here, and the block stops in the next cycle, to keep the
                // range check off the sequence. The read ends where the
                // position already is.
                if (!level_range) begin
                  error_reg <= 1'b1;
                  error_len <= 7'd0;
                end
                suffix_reg <= suffix_next;
                count_reg  <= count_reg + 5'd1;
              end
              if (ones_phase ? {3'd0, ones_reg} == total_reg :
                  !prefix_fail && count_reg == last_level) begin
                count_reg <= 5'd0;
                if (total_reg < max_reg) begin
                  state_reg <= R_ZEROS;
                end else begin
                  zeros_left_reg <= 5'd0;
                  place_reg <= last_level;
                  state_reg <= R_PLACE;
                end
              end
            end
          end

          // TOTAL_ZEROS
          R_ZEROS: begin
            if (window_ok) begin
              if (!zeros_hit) begin
                error_reg <= 1'b1;
                error_len <= {3'd0, zeros_miss_len};
                state_reg <= R_IDLE;
              end else if ({1'b0, zeros_value} > zeros_room) begin
                error_reg <= 1'b1;
                error_len <= {3'd0, zeros_len};
                state_reg <= R_IDLE;
              end else begin
                zeros_left_reg <= {1'b0, zeros_value};
                place_reg <= last_level + {1'b0, zeros_value};
                state_reg <= R_PLACE;
              end
            end
          end

          // RUN_BEFORE AND PLACEMENT
          // Once no zeros are left, the levels still to place sit at scan
          // positions place_reg down to 0, which are marked at once.
          R_PLACE: begin
            if (window_ok) begin
              if (zeros_left_reg == 5'd0 || count_reg == last_level) begin
                mask_reg[sub_reg] <= place_mask;
                state_reg <= wants_hand && !load ? R_HAND : R_IDLE;
                if (load) for (i = 0; i < 4; i = i + 1) mask_reg[i] <= 16'd0;
              end else if (!run_hit) begin
                error_reg <= 1'b1;
                error_len <= {3'd0, run_miss_len};
                state_reg <= R_IDLE;
              end else if ({1'b0, run_value} > zeros_left_reg) begin
                error_reg <= 1'b1;
                error_len <= {3'd0, run_len};
                state_reg <= R_IDLE;
              end else begin
                mask_reg[sub_reg] <= mask_reg[sub_reg] | (16'd1 << place_reg[3:0]) |
                    (run_second ? 16'd1 << place_after[3:0] : 16'd0);
                if (run_second) begin
                  place_reg <= place_after - 5'd1 - {1'b0, run_value2};
                  zeros_left_reg <= zeros_after - {1'b0, run_value2};
                  count_reg <= count_reg + 5'd2;
                end else begin
                  place_reg <= place_after;
                  zeros_left_reg <= zeros_after;
                  count_reg <= count_reg + 5'd1;
                end
              end
            end
          end

          // HAND-OVER
          R_HAND: begin
            if (load) begin
              for (i = 0; i < 4; i = i + 1) mask_reg[i] <= 16'd0;
              state_reg <= R_IDLE;
            end
          end

          default: state_reg <= R_IDLE;
        endcase
      end
    end
  end

  // BLOCK SEQUENCE
  integer k;
  always @(posedge clk) begin
    if (!aresetn) begin
      stage_reg <= B_LUMA_DC;
      kind_reg  <= B_LUMA_DC;
      block_reg <= 4'd0;
      plane_reg <= 2'd0;
      for (k = 0; k < 48; k = k + 1) total_luma_reg[k] <= 5'd0;
      for (k = 0; k < 16; k = k + 1) total_chroma_reg[k] <= 5'd0;
    end else if (!kill) begin
      if (mb_start) begin
        for (k = 0; k < 48; k = k + 1) total_luma_reg[k] <= 5'd0;
        for (k = 0; k < 16; k = k + 1) total_chroma_reg[k] <= 5'd0;
        stage_reg <= B_LUMA_DC;
        block_reg <= 4'd0;
        plane_reg <= 2'd0;
      end
      if (go) begin
        stage_reg <= plane_stage;
        block_reg <= 4'd0;
        plane_reg <= 2'd0;
      end
      if (active) begin
        case (stage_reg)
          B_WAIT: begin
            if (done) begin
              block_reg <= block_reg + 4'd1;
              stage_reg <= kind_reg;
              case (kind_reg)
                B_LUMA_DC: begin
                  block_reg <= 4'd0;
                  stage_reg <= B_LUMA;
                end
                B_LUMA: begin
                  total_luma_reg[{plane_reg, luma_raster}] <= total;
                  if (block_reg == 4'd15) begin
                    block_reg <= 4'd0;
                    stage_reg <= plane_next ? plane_stage : B_CHROMA_DC;
                    if (plane_next) plane_reg <= plane_reg + 2'd1;
                  end
                end
                B_CHROMA_DC: begin
                  if (block_reg[0]) begin
                    block_reg <= 4'd0;
                    stage_reg <= B_CHROMA_AC;
                  end
                end
                default: total_chroma_reg[chroma_slot] <= total;
              endcase
            end
          end
          B_LUMA: begin
            if (luma_coded) begin
              kind_reg  <= B_LUMA;
              stage_reg <= B_WAIT;
            end else if (block_reg[3:2] == 2'd3) begin
              block_reg <= 4'd0;
              stage_reg <= plane_next ? plane_stage : B_CHROMA_DC;
              if (plane_next) plane_reg <= plane_reg + 2'd1;
            end else begin
              block_reg <= block_reg + 4'd4;
            end
          end
          default: begin
            kind_reg  <= stage_reg;
            stage_reg <= B_WAIT;
          end
        endcase
      end
    end
  end

  // LAST BLOCK
  always @(*) begin
    finished = 1'b0;
    if (active) begin
      case (stage_reg)
        B_WAIT: begin
          if (done) begin
            case (kind_reg)
              B_LUMA_DC: ;
              B_LUMA: finished = block_reg == 4'd15 && !chroma_coded && !plane_next;
              B_CHROMA_DC: finished = block_reg[0] && cbp_chroma != 2'd2;
              default: finished = block_reg == chroma_last;
            endcase
          end
        end
        B_LUMA:  finished = !luma_coded && block_reg[3:2] == 2'd3 && !chroma_coded && !plane_next;
        default: ;
      endcase
    end
  end

endmodule
