// Semantics of mb_type and sub_mb_type for the CAVLC decoder.
module ez_cavlc_dec_types (
    slice_type,
    direct8x8,
    mb_type,
    sub_types,
    part,
    intra,
    itype,
    i16_chroma,
    b_pred0,
    b_pred1,
    sub_direct,
    sub_pred,
    sub_parts,
    subs_whole
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [1:0] slice_type;
  input wire direct8x8;
  input wire [5:0] mb_type;
  input wire [15:0] sub_types;  // sub_mb_type of 8x8 block i at 4i
  input wire [1:0] part;
  output wire intra;
  output wire [5:0] itype;  // I slice mb_type of an intra MB
  output wire [1:0] i16_chroma;
  output reg [1:0] b_pred0;  // prediction of the two B_*_16x8 or B_*_8x16 partitions
  output reg [1:0] b_pred1;
  output wire sub_direct;  // B_Direct_8x8
  output reg [1:0] sub_pred;  // of 8x8 block part
  output reg [2:0] sub_parts;
  output reg subs_whole;  // every 8x8 block is one partition or direct with 8x8 inference

  localparam [1:0] PRED_L0 = 2'd1;
  localparam [1:0] PRED_L1 = 2'd2;
  localparam [1:0] PRED_BI = 2'd3;

  wire slice_i = slice_type == EZ_SLICE_I;
  wire slice_b = slice_type == EZ_SLICE_B;

  // MB TYPE
  wire [5:0] intra_base = slice_i ? 6'd0 : slice_b ? 6'd23 : 6'd5;
  assign intra = mb_type >= intra_base;
  assign itype = mb_type - intra_base;
  wire [3:0] i16_group = itype[5:2] - {3'd0, itype[1:0] == 2'd0};  // (itype - 1) / 4
  assign i16_chroma = i16_group >= 4'd3 ? i16_group[1:0] - 2'd3 : i16_group[1:0];

  always @(*) begin
    case (mb_type[4:1] - 4'd2)  // (mb_type - 4) / 2
      4'd0: {b_pred0, b_pred1} = {PRED_L0, PRED_L0};
      4'd1: {b_pred0, b_pred1} = {PRED_L1, PRED_L1};
      4'd2: {b_pred0, b_pred1} = {PRED_L0, PRED_L1};
      4'd3: {b_pred0, b_pred1} = {PRED_L1, PRED_L0};
      4'd4: {b_pred0, b_pred1} = {PRED_L0, PRED_BI};
      4'd5: {b_pred0, b_pred1} = {PRED_L1, PRED_BI};
      4'd6: {b_pred0, b_pred1} = {PRED_BI, PRED_L0};
      4'd7: {b_pred0, b_pred1} = {PRED_BI, PRED_L1};
      default: {b_pred0, b_pred1} = {PRED_BI, PRED_BI};
    endcase
  end

  // SUB-MB TYPE
  wire [3:0] part_sub = sub_types[4*part+:4];
  assign sub_direct = slice_b && part_sub == 4'd0;

  always @(*) begin
    if (!slice_b) begin
      sub_pred  = PRED_L0;
      sub_parts = part_sub == 4'd0 ? 3'd1 : part_sub == 4'd3 ? 3'd4 : 3'd2;
    end else begin
      case (part_sub)
        4'd0: sub_pred = 2'd0;
        4'd1, 4'd4, 4'd5, 4'd10: sub_pred = PRED_L0;
        4'd2, 4'd6, 4'd7, 4'd11: sub_pred = PRED_L1;
        default: sub_pred = PRED_BI;
      endcase
      sub_parts = part_sub <= 4'd3 ? 3'd1 : part_sub <= 4'd9 ? 3'd2 : 3'd4;
    end
  end

  integer s;
  always @(*) begin
    subs_whole = 1'b1;
    for (s = 0; s < 4; s = s + 1) begin
      if (slice_b && sub_types[4*s+:4] == 4'd0) begin
        if (!direct8x8) subs_whole = 1'b0;
      end else if (slice_b ? sub_types[4*s+:4] > 4'd3 : sub_types[4*s+:4] != 4'd0) begin
        subs_whole = 1'b0;
      end
    end
  end

endmodule
