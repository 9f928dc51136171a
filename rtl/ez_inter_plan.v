// Partitions of an inter macroblock, shared by the CABAC binarizer and decoder: shapes, list use and the ref_idx and mvd elements it codes.
module ez_inter_plan (
    slice_b,
    direct_8x8,
    mb_type,
    sub_types,
    ref0_coded,
    ref1_coded,
    ref0,
    ref1,
    mb_shape,
    sub_shape,
    sub_direct,
    no_small,
    b8_part,
    b8_uses0,
    b8_uses1,
    ref_gt0_0,
    ref_gt0_1,
    ref_plan,
    mvd_plan
);

  input wire slice_b;
  input wire direct_8x8;  // direct_8x8_inference_flag
  input wire [5:0] mb_type;
  input wire [15:0] sub_types;  // sub_mb_type of each 8x8 block
  input wire ref0_coded;  // num_ref_idx_l0_active_minus1 above 0
  input wire ref1_coded;
  input wire [19:0] ref0;  // ref_idx_l0 of each partition
  input wire [19:0] ref1;
  output reg [1:0] mb_shape;
  output reg [7:0] sub_shape;
  output reg [3:0] sub_direct;  // B_Direct_8x8 sub-macroblocks
  output wire no_small;  // no sub-macroblock partition below 8x8
  output reg [7:0] b8_part;  // partition of each 8x8 block
  output reg [3:0] b8_uses0;  // list 0 use of each 8x8 block
  output reg [3:0] b8_uses1;
  output reg [3:0] ref_gt0_0;  // ref_idx_l0 above 0 in each 8x8 block
  output reg [3:0] ref_gt0_1;
  output reg [7:0] ref_plan;  // {list, partition} coded
  output reg [31:0] mvd_plan;  // {list, partition, sub-partition} coded

  localparam [1:0] SHAPE_16X16 = 2'd0;  // also 8x8 inside a sub-macroblock
  localparam [1:0] SHAPE_16X8 = 2'd1;  // also 8x4
  localparam [1:0] SHAPE_8X16 = 2'd2;  // also 4x8
  localparam [1:0] SHAPE_8X8 = 2'd3;  // also 4x4

  // PARTITIONS OF THE MB TYPE
  reg [1:0] part_uses0;
  reg [1:0] part_uses1;
  reg [3:0] pair_kind;  // (mb_type - 4) / 2

  always @(*) begin
    pair_kind = mb_type[4:1] - 4'd2;
    if (!slice_b) begin
      mb_shape   = (mb_type == 6'd0) ? SHAPE_16X16 : (mb_type == 6'd1) ? SHAPE_16X8 :
          (mb_type == 6'd2) ? SHAPE_8X16 : SHAPE_8X8;
      part_uses0 = 2'b11;
      part_uses1 = 2'b00;
    end else if (mb_type <= 6'd3) begin
      mb_shape   = SHAPE_16X16;
      part_uses0 = {2{mb_type != 6'd2}};
      part_uses1 = {2{mb_type != 6'd1}};
    end else if (mb_type == 6'd22) begin
      mb_shape   = SHAPE_8X8;
      part_uses0 = 2'b00;
      part_uses1 = 2'b00;
    end else begin
      mb_shape = mb_type[0] ? SHAPE_8X16 : SHAPE_16X8;
      // Table 7-14 pairs (L0 L0) (L1 L1) (L0 L1) (L1 L0) (L0 Bi) (L1 Bi)
      // (Bi L0) (Bi L1) (Bi Bi), one per two types from 4
      case (pair_kind)
        4'd0: {part_uses1, part_uses0} = 4'b0011;
        4'd1: {part_uses1, part_uses0} = 4'b1100;
        4'd2: {part_uses1, part_uses0} = 4'b1001;
        4'd3: {part_uses1, part_uses0} = 4'b0110;
        4'd4: {part_uses1, part_uses0} = 4'b1011;
        4'd5: {part_uses1, part_uses0} = 4'b1110;
        4'd6: {part_uses1, part_uses0} = 4'b0111;
        4'd7: {part_uses1, part_uses0} = 4'b1101;
        default: {part_uses1, part_uses0} = 4'b1111;
      endcase
    end
  end

  // SUB-MACROBLOCKS
  reg [3:0] sub_uses0;
  reg [3:0] sub_uses1;
  reg [3:0] sub_value_of;
  integer sub_index;

  always @(*) begin
    for (sub_index = 0; sub_index < 4; sub_index = sub_index + 1) begin
      sub_value_of = sub_types[4*sub_index+:4];
      if (!slice_b) begin
        sub_shape[2*sub_index+:2] = sub_value_of[1:0];
        sub_uses0[sub_index] = 1'b1;
        sub_uses1[sub_index] = 1'b0;
        sub_direct[sub_index] = 1'b0;
      end else begin
        sub_direct[sub_index] = (sub_value_of == 4'd0);
        if (sub_value_of <= 4'd3) sub_shape[2*sub_index+:2] = SHAPE_16X16;
        else if (sub_value_of >= 4'd10) sub_shape[2*sub_index+:2] = SHAPE_8X8;
        else sub_shape[2*sub_index+:2] = sub_value_of[0] ? SHAPE_8X16 : SHAPE_16X8;
        case (sub_value_of)
          4'd1, 4'd4, 4'd5, 4'd10: {sub_uses1[sub_index], sub_uses0[sub_index]} = 2'b01;
          4'd2, 4'd6, 4'd7, 4'd11: {sub_uses1[sub_index], sub_uses0[sub_index]} = 2'b10;
          4'd0: {sub_uses1[sub_index], sub_uses0[sub_index]} = 2'b00;
          default: {sub_uses1[sub_index], sub_uses0[sub_index]} = 2'b11;
        endcase
      end
    end
  end

  assign no_small = (mb_shape != SHAPE_8X8) ||
      ((sub_shape == 8'd0) && (sub_direct == 4'd0 || direct_8x8));

  // USE OF EACH 8X8 BLOCK
  integer b8;

  always @(*) begin
    for (b8 = 0; b8 < 4; b8 = b8 + 1) begin
      case (mb_shape)
        SHAPE_16X16: b8_part[2*b8+:2] = 2'd0;
        SHAPE_16X8: b8_part[2*b8+:2] = {1'b0, b8[1]};
        SHAPE_8X16: b8_part[2*b8+:2] = {1'b0, b8[0]};
        default: b8_part[2*b8+:2] = b8[1:0];
      endcase
      if (mb_shape == SHAPE_8X8) begin
        b8_uses0[b8] = sub_uses0[b8];
        b8_uses1[b8] = sub_uses1[b8];
      end else begin
        b8_uses0[b8] = part_uses0[b8_part[2*b8]];
        b8_uses1[b8] = part_uses1[b8_part[2*b8]];
      end
      ref_gt0_0[b8] = b8_uses0[b8] && (ref0[5*b8_part[2*b8+:2]+:5] != 5'd0);
      ref_gt0_1[b8] = b8_uses1[b8] && (ref1[5*b8_part[2*b8+:2]+:5] != 5'd0);
    end
  end

  // ELEMENTS OF THE MB
  wire [1:0] part_count = (mb_shape == SHAPE_16X16) ? 2'd0 : (mb_shape == SHAPE_8X8) ? 2'd3 : 2'd1;
  reg [1:0] plan_shape;
  reg [1:0] plan_subparts;
  reg plan_uses;
  integer plan_list;
  integer plan_part;
  integer plan_sub;

  always @(*) begin
    ref_plan = 8'd0;
    mvd_plan = 32'd0;
    for (plan_list = 0; plan_list < 2; plan_list = plan_list + 1) begin
      for (plan_part = 0; plan_part < 4; plan_part = plan_part + 1) begin
        plan_shape = sub_shape[2*plan_part+:2];
        plan_subparts = (mb_shape != SHAPE_8X8) ? 2'd0 : (plan_shape == SHAPE_16X16) ? 2'd0 :
            (plan_shape == SHAPE_8X8) ? 2'd3 : 2'd1;
        if (mb_shape == SHAPE_8X8)
          plan_uses = (plan_list == 1) ? sub_uses1[plan_part] : sub_uses0[plan_part];
        else plan_uses = (plan_list == 1) ? part_uses1[plan_part%2] : part_uses0[plan_part%2];
        if (plan_part[1:0] > part_count) plan_uses = 1'b0;
        ref_plan[4*plan_list+plan_part] = plan_uses && ((plan_list == 1) ? ref1_coded : ref0_coded);
        for (plan_sub = 0; plan_sub < 4; plan_sub = plan_sub + 1)
        mvd_plan[16*plan_list+4*plan_part+plan_sub] = plan_uses && plan_sub[1:0] <= plan_subparts;
      end
    end
  end

endmodule
