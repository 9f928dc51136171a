// Block and level beats of one decoded CAVLC block, sent while the next block decodes.
module ez_cavlc_dec_emit (
    clk,
    aresetn,
    kill,
    load,
    load_cat,
    load_index,
    load_eight,
    load_levels,
    load_masks,
    load_totals,
    busy,
    emitted,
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
  input wire load;
  input wire [3:0] load_cat;
  input wire [3:0] load_index;
  input wire load_eight;
  input wire [1023:0] load_levels;  // 4x4 block b, level i at 16 * (16b + i)
  input wire [63:0] load_masks;  // scan positions of 4x4 block b at 16b
  input wire [19:0] load_totals;  // TotalCoeff of 4x4 block b at 5b
  output wire busy;
  output reg emitted;
  output reg beat_valid;
  input wire beat_ready;
  output reg [EZ_DATA_W-1:0] beat_data;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_BLOCK = 2'd1;
  localparam [1:0] E_CHUNKS = 2'd2;
  localparam [1:0] E_PUSH = 2'd3;

  reg [1:0] state_reg;
  reg [3:0] cat_reg;
  reg [3:0] index_reg;
  reg eight_reg;
  reg [15:0] level_reg[0:63];  // {block, entry}, ascending scan order
  reg [15:0] mask_reg[0:3];
  reg [4:0] total_reg[0:3];
  reg [3:0] chunk_reg;  // 8x8 output, scan positions 4 chunk to 4 chunk + 3
  reg [2:0] lane_reg;  // lanes of lanes_reg filled
  reg [127:0] lanes_reg;
  reg second_reg;  // the second level beat of a 4x4 block

  assign busy = state_reg != E_IDLE;

  // LEVEL BEATS OF A 4x4 BLOCK
  reg [127:0] direct_lanes;
  reg [4:0] lane_level;
  integer i;
  integer j;
  always @(*) begin
    direct_lanes = 128'd0;
    for (i = 0; i < 8; i = i + 1) begin
      lane_level = {1'b0, second_reg, i[2:0]};
      if (lane_level < total_reg[0])
        direct_lanes[16*i+:16] = second_reg ? level_reg[8+i] : level_reg[i];
    end
  end

  // LEVEL BEATS OF AN 8x8 BLOCK
  // Scan positions 4k to 4k + 3 hold coefficient k of the four 4x4 blocks.
  // One such chunk is packed behind the lanes already filled each cycle, a
  // block whose level is taken shifts its next one into entry 0, and the
  // masks shift so that bit 0 flags the chunk.
  reg [191:0] chunk_lanes;
  reg [  3:0] chunk_count;
  reg [  3:0] chunk_flags;
  always @(*) begin
    chunk_lanes = {64'd0, lanes_reg};
    chunk_count = {1'b0, lane_reg};
    for (i = 0; i < 4; i = i + 1) begin
      chunk_flags[i] = mask_reg[i][0];
      if (chunk_flags[i]) begin
        chunk_lanes[16*chunk_count+:16] = level_reg[16*i];
        chunk_count = chunk_count + 4'd1;
      end
    end
  end
  wire chunk_push = chunk_count[3];
  wire chunk_last = chunk_reg == 4'd15;

  wire [63:0] sig_map;
  genvar g;
  generate
    for (g = 0; g < 64; g = g + 1) begin : g_sig
      assign sig_map[g] = eight_reg ? mask_reg[g%4][g/4] : (g < 16 && mask_reg[0][g%16]);
    end
  endgenerate

  // BEATS
  always @(*) begin
    beat_valid = 1'b0;
    beat_data  = {EZ_DATA_W{1'b0}};
    case (state_reg)
      E_BLOCK: begin
        beat_valid = 1'b1;
        beat_data[EZ_R_SIGMAP+:64] = sig_map;
        beat_data[EZ_R_CAT+:4] = cat_reg;
        beat_data[EZ_R_BLK_IDX+:4] = index_reg;
        beat_data[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
      end
      E_CHUNKS: begin
        beat_valid = chunk_push;
        beat_data  = chunk_lanes[127:0];
      end
      E_PUSH: begin
        beat_valid = 1'b1;
        beat_data  = eight_reg ? lanes_reg : direct_lanes;
      end
      default: ;
    endcase
  end

  // SEQUENCE
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= E_IDLE;
      cat_reg   <= 4'd0;
      index_reg <= 4'd0;
      eight_reg <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        mask_reg[i]  <= 16'd0;
        total_reg[i] <= 5'd0;
      end
      chunk_reg <= 4'd0;
      lane_reg <= 3'd0;
      lanes_reg <= 128'd0;
      second_reg <= 1'b0;
      emitted <= 1'b0;
    end else begin
      emitted <= 1'b0;
      if (kill) begin
        state_reg <= E_IDLE;
      end else begin
        case (state_reg)
          E_IDLE: begin
            if (load) begin
              cat_reg   <= load_cat;
              index_reg <= load_index;
              eight_reg <= load_eight;
              for (i = 0; i < 64; i = i + 1) level_reg[i] <= load_levels[16*i+:16];
              for (i = 0; i < 4; i = i + 1) begin
                mask_reg[i]  <= load_masks[16*i+:16];
                total_reg[i] <= load_totals[5*i+:5];
              end
              state_reg <= E_BLOCK;
            end
          end

          E_BLOCK: begin
            if (beat_ready) begin
              emitted <= 1'b1;
              chunk_reg <= 4'd0;
              lane_reg <= 3'd0;
              lanes_reg <= 128'd0;
              second_reg <= 1'b0;
              state_reg <= eight_reg ? E_CHUNKS : E_PUSH;
            end
          end

          E_CHUNKS: begin
            if (!chunk_push || beat_ready) begin
              for (i = 0; i < 4; i = i + 1) begin
                if (chunk_flags[i]) begin
                  for (j = 0; j < 15; j = j + 1) level_reg[16*i+j] <= level_reg[16*i+j+1];
                end
              end
              for (i = 0; i < 4; i = i + 1) mask_reg[i] <= mask_reg[i] >> 1;
              chunk_reg <= chunk_reg + 4'd1;
              lane_reg  <= chunk_count[2:0];
              lanes_reg <= chunk_push ? {64'd0, chunk_lanes[191:128]} : chunk_lanes[127:0];
              if (chunk_last) state_reg <= chunk_count[2:0] != 3'd0 ? E_PUSH : E_IDLE;
            end
          end

          E_PUSH: begin
            if (beat_ready) begin
              second_reg <= 1'b1;
              if (eight_reg || second_reg || total_reg[0] <= 5'd8) state_reg <= E_IDLE;
            end
          end

          default: state_reg <= E_IDLE;
        endcase
      end
    end
  end

endmodule
