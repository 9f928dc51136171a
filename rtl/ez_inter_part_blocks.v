// First 4x4 block and block mask of an inter partition or sub-macroblock partition.
module ez_inter_part_blocks (
    mb_shape,
    sub_shape,
    part,
    sub_part,
    first_blk,
    blk_mask
);

  localparam [1:0] SHAPE_16X16 = 2'd0;  // also 8x8 inside a sub-macroblock
  localparam [1:0] SHAPE_16X8 = 2'd1;  // also 8x4
  localparam [1:0] SHAPE_8X16 = 2'd2;  // also 4x8

  input wire [1:0] mb_shape;
  input wire [1:0] sub_shape;  // of the partition's 8x8 block
  input wire [1:0] part;
  input wire [1:0] sub_part;
  output reg [3:0] first_blk;  // top-left 4x4 block
  output reg [15:0] blk_mask;

  always @(*) begin
    case (mb_shape)
      SHAPE_16X16: begin
        first_blk = 4'd0;
        blk_mask  = 16'hffff;
      end
      SHAPE_16X8: begin
        first_blk = {part[0], 3'd0};
        blk_mask  = part[0] ? 16'hff00 : 16'h00ff;
      end
      SHAPE_8X16: begin
        first_blk = {1'b0, part[0], 2'd0};
        blk_mask  = part[0] ? 16'hf0f0 : 16'h0f0f;
      end
      default: begin
        case (sub_shape)
          SHAPE_16X16: begin
            first_blk = {part, 2'd0};
            blk_mask  = 16'h000f << {part, 2'd0};
          end
          SHAPE_16X8: begin
            first_blk = {part, sub_part[0], 1'b0};
            blk_mask  = 16'h0003 << {part, sub_part[0], 1'b0};
          end
          SHAPE_8X16: begin
            first_blk = {part, 1'b0, sub_part[0]};
            blk_mask  = 16'h0005 << {part, 1'b0, sub_part[0]};
          end
          default: begin
            first_blk = {part, sub_part};
            blk_mask  = 16'h0001 << {part, sub_part};
          end
        endcase
      end
    endcase
  end

endmodule
