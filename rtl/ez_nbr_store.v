// Left and top neighbor state of the macroblock being coded.

// NEIGHBOR FIELDS
// The encoder and the decoder fill both edges from the MB's own syntax, the
// same way. Edge bit k is row k of the right edge (upd_right) or column k of
// the bottom edge (upd_bottom), in 4x4 blocks for luma and chroma AC and in
// 8x8 partitions for EZ_N_REF_GT0_*. Bits 165 to 167 are zero. A response
// field is all zero when its neighbor is not available.
//   EZ_N_SKIP           mb_skip_flag (P_Skip or B_Skip)
//   EZ_N_INTRA          any intra mb_type, I_PCM included
//   EZ_N_PCM            I_PCM
//   EZ_N_I_NXN          I_NxN, with either transform size
//   EZ_N_I16X16         one of the I_16x16 types
//   EZ_N_B_SKIP_DIRECT  B_Skip or B_Direct_16x16
//   EZ_N_T8X8           transform_size_8x8_flag, 0 when not coded
//   EZ_N_CHROMA_PRED_NZ intra, not I_PCM, intra_chroma_pred_mode not 0
//   EZ_N_CBP_LUMA       CodedBlockPatternLuma, 0 for skip, 15 for I_PCM
//   EZ_N_CBP_CHROMA     CodedBlockPatternChroma, 0 for skip, 2 for I_PCM
//   EZ_N_CBF_LUMA_DC    I_16x16 DC coded_block_flag, 1 for I_PCM, else 0
//   EZ_N_CBF_LUMA       coded_block_flag of the edge 4x4 blocks (right edge
//                       blocks 5 7 13 15, bottom edge 10 11 14 15). With the
//                       8x8 transform a 4x4 block takes the flag of its 8x8
//                       block, which is its CBP bit in 4:2:0 and 4:0:0. 1 for
//                       I_PCM, 0 for skip and for every block whose 8x8 CBP
//                       bit is 0 (an I_16x16 type without AC has all zero)
//   EZ_N_CBF_CB_DC      chroma DC coded_block_flag, 1 for I_PCM, 0 when
//   EZ_N_CBF_CR_DC      CodedBlockPatternChroma is 0
//   EZ_N_CBF_CB_AC      chroma AC coded_block_flag of the edge blocks (right
//   EZ_N_CBF_CR_AC      blocks 1 3, bottom blocks 2 3), 1 for I_PCM, 0 when
//                       CodedBlockPatternChroma is below 2
//   EZ_N_REF_GT0_L0     ref_idx_lX above 0 for an edge 8x8 partition that
//   EZ_N_REF_GT0_L1     uses list X and is neither skipped nor direct
//                       (B_Direct_8x8 included), 0 for intra
//   EZ_N_MVD            absMvdComp of the edge 4x4 block, saturated at 63,
//                       at ((block * 2 + list) * 2 + comp) * 6 with comp 0
//                       for x. 0 for skip, direct, intra and unused lists
//   EZ_N_TOTAL_COEFF    CAVLC TotalCoeff of the edge 4x4 blocks, luma at
//                       0, Cb AC at 20, Cr AC at 30, 5 bits each. I_16x16
//                       counts its AC block only, a chroma block its AC
//                       block only, an 8x8 block gives 4x4 block i the
//                       nonzero coefficients at 8x8 scan positions 4k + i.
//                       16 for every block of I_PCM, 0 for skip
module ez_nbr_store (
    clk,
    aresetn,
    slice_start,
    slice_first_mb,
    slice_width_mbs,
    slice_mbaff,
    req_valid,
    req_ready,
    req_mb_addr,
    req_field,
    req_infer,
    rsp_valid,
    rsp_ready,
    rsp_left_avail,
    rsp_top_avail,
    rsp_left,
    rsp_top,
    rsp_field,
    rsp_left_pair_field,
    rsp_top_pair_field,
    rsp_inferred_field,
    upd_valid,
    upd_ready,
    upd_mb_addr,
    upd_right,
    upd_bottom,
    upd_field
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire slice_start;
  input wire [17:0] slice_first_mb;
  input wire [9:0] slice_width_mbs;
  input wire slice_mbaff;
  input wire req_valid;
  output wire req_ready;
  input wire [17:0] req_mb_addr;
  input wire req_field;
  input wire req_infer;
  output wire rsp_valid;
  input wire rsp_ready;
  output wire rsp_left_avail;
  output wire rsp_top_avail;
  output wire [EZ_NBR_W-1:0] rsp_left;
  output wire [EZ_NBR_W-1:0] rsp_top;
  output wire rsp_field;
  output wire rsp_left_pair_field;
  output wire rsp_top_pair_field;
  output wire rsp_inferred_field;
  input wire upd_valid;
  output wire upd_ready;
  input wire [17:0] upd_mb_addr;
  input wire [EZ_NBR_W-1:0] upd_right;
  input wire [EZ_NBR_W-1:0] upd_bottom;
  input wire upd_field;

  localparam integer LINE_DEPTH = EZ_MAX_WIDTH_MBS;
  localparam integer LINE_A = $clog2(LINE_DEPTH);
  localparam integer ADDR_W = EZ_MB_ADDR_W;
  localparam integer COL_W = EZ_WIDTH_MBS_W;
  localparam integer MOD_STEPS = ADDR_W / 2;  // two quotient bits a cycle
  localparam integer STEP_W = $clog2(MOD_STEPS + 1);
  localparam [STEP_W-1:0] STEP_LAST = MOD_STEPS[STEP_W-1:0] - 1'b1;

  function [COL_W-1:0] mod_step;
    input [COL_W-1:0] remainder;
    input dividend_bit;
    input [COL_W-1:0] divisor;
    reg [COL_W:0] shifted;
    begin
      shifted = {remainder, dividend_bit};
      if (shifted >= {1'b0, divisor}) shifted = shifted - {1'b0, divisor};
      mod_step = shifted[COL_W-1:0];
    end
  endfunction

  // SLICE GEOMETRY
  // The first MB's column needs first_mb_in_slice modulo the width, which is
  // found by long division over nine cycles at slice start.
  reg  [ADDR_W-1:0] first_reg;
  reg  [ COL_W-1:0] width_reg;
  reg  [  ADDR_W:0] first_plus_width_reg;
  reg               init_busy_reg;
  reg  [STEP_W-1:0] init_step_reg;
  reg  [ADDR_W-1:0] dividend_reg;
  reg  [ COL_W-1:0] remainder_reg;
  reg  [ COL_W-1:0] col_reg;  // column of the next request
  reg  [ADDR_W-1:0] left_next_reg;  // left neighbor of the next request
  reg  [ADDR_W-1:0] top_next_reg;  // top neighbor of the next request

  wire [ COL_W-1:0] remainder_half = mod_step(remainder_reg, dividend_reg[ADDR_W-1], width_reg);
  wire [ COL_W-1:0] remainder_step = mod_step(remainder_half, dividend_reg[ADDR_W-2], width_reg);

  wire              req_fire = req_valid && req_ready;
  wire              rsp_fire = rsp_valid && rsp_ready;
  wire              upd_fire = upd_valid && upd_ready;
  wire              col_last = (col_reg == width_reg - 1'b1);

  always @(posedge clk) begin
    if (!aresetn) begin
      first_reg <= {ADDR_W{1'b0}};
      width_reg <= {COL_W{1'b0}};
      first_plus_width_reg <= {(ADDR_W + 1) {1'b0}};
      init_busy_reg <= 1'b0;
      init_step_reg <= {STEP_W{1'b0}};
      dividend_reg <= {ADDR_W{1'b0}};
      remainder_reg <= {COL_W{1'b0}};
      col_reg <= {COL_W{1'b0}};
      left_next_reg <= {ADDR_W{1'b0}};
      top_next_reg <= {ADDR_W{1'b0}};
    end else if (slice_start) begin
      first_reg <= slice_first_mb;
      width_reg <= slice_width_mbs;
      first_plus_width_reg <= {1'b0, slice_first_mb} + {{(ADDR_W + 1 - COL_W) {1'b0}}, slice_width_mbs};
      init_busy_reg <= 1'b1;
      init_step_reg <= {STEP_W{1'b0}};
      dividend_reg <= slice_first_mb;
      remainder_reg <= {COL_W{1'b0}};
    end else if (init_busy_reg) begin
      dividend_reg  <= {dividend_reg[ADDR_W-3:0], 2'b00};
      remainder_reg <= remainder_step;
      init_step_reg <= init_step_reg + 1'b1;
      left_next_reg <= first_reg - 1'b1;
      top_next_reg  <= first_reg - {{(ADDR_W - COL_W) {1'b0}}, width_reg};
      if (init_step_reg == STEP_LAST) begin
        init_busy_reg <= 1'b0;
        col_reg <= remainder_step;
      end
    end else if (req_fire) begin
      col_reg <= col_last ? {COL_W{1'b0}} : col_reg + 1'b1;
      left_next_reg <= left_next_reg + 1'b1;
      top_next_reg <= top_next_reg + 1'b1;
    end
  end

  // REQUEST ACCEPT
  // Neighbor addresses come from counters rather than from req_mb_addr, which
  // keeps the subtraction off the path into the 168-bit response registers.
  // Requests arrive in MB order from the slice's first MB, as the checker
  // asserts.
  wire [ADDR_W-1:0] req_top_addr = top_next_reg;
  wire              req_left_avail = (col_reg != {COL_W{1'b0}}) && (req_mb_addr > first_reg);
  wire              req_top_avail = ({1'b0, req_mb_addr} >= first_plus_width_reg);

  // PENDING RESPONSE
  reg               pend_reg;
  reg               read_reg;  // line buffer data arrives this cycle
  reg               top_override_reg;
  reg  [ADDR_W-1:0] rsp_addr_reg;
  reg  [ADDR_W-1:0] rsp_left_addr_reg;
  reg  [ADDR_W-1:0] rsp_top_addr_reg;
  reg               rsp_left_avail_reg;
  reg               rsp_top_avail_reg;
  reg  [ADDR_W-1:0] upd_next_reg;  // every update below it has been taken

  // The neighbor updates are matched at the request cycle against the
  // incoming address and later against the held one.
  wire [ADDR_W-1:0] left_addr = req_fire ? left_next_reg : rsp_left_addr_reg;
  wire [ADDR_W-1:0] top_addr = req_fire ? req_top_addr : rsp_top_addr_reg;
  wire              tracking = req_fire || pend_reg;
  wire              left_hit = tracking && upd_fire && (upd_mb_addr == left_addr);
  wire              top_hit = tracking && upd_fire && (upd_mb_addr == top_addr);

  always @(posedge clk) begin
    if (!aresetn) begin
      pend_reg <= 1'b0;
      read_reg <= 1'b0;
      top_override_reg <= 1'b0;
      rsp_addr_reg <= {ADDR_W{1'b0}};
      rsp_left_addr_reg <= {ADDR_W{1'b0}};
      rsp_top_addr_reg <= {ADDR_W{1'b0}};
      rsp_left_avail_reg <= 1'b0;
      rsp_top_avail_reg <= 1'b0;
      upd_next_reg <= {ADDR_W{1'b0}};
    end else if (slice_start) begin
      pend_reg <= 1'b0;
      read_reg <= 1'b0;
      top_override_reg <= 1'b0;
      upd_next_reg <= slice_first_mb;
    end else begin
      read_reg <= req_fire;
      if (upd_fire) upd_next_reg <= upd_mb_addr + 1'b1;

      if (req_fire) begin
        pend_reg <= 1'b1;
        rsp_addr_reg <= req_mb_addr;
        rsp_left_addr_reg <= left_next_reg;
        rsp_top_addr_reg <= req_top_addr;
        rsp_left_avail_reg <= req_left_avail;
        rsp_top_avail_reg <= req_top_avail;
        top_override_reg <= top_hit;
      end else begin
        if (rsp_fire) pend_reg <= 1'b0;
        if (top_hit) top_override_reg <= 1'b1;
      end
    end
  end

  // NEIGHBOR DATA
  reg  [EZ_NBR_W-1:0] last_right_reg;
  reg  [EZ_NBR_W-1:0] rsp_left_reg;
  reg  [EZ_NBR_W-1:0] rsp_top_reg;
  wire [EZ_NBR_W-1:0] line_rd_data;

  always @(posedge clk) begin
    if (upd_fire) last_right_reg <= upd_right;

    if (left_hit) rsp_left_reg <= upd_right;
    else if (req_fire) rsp_left_reg <= last_right_reg;

    if (top_hit) rsp_top_reg <= upd_bottom;
    else if (read_reg && !top_override_reg) rsp_top_reg <= line_rd_data;
  end

  // TOP-ROW LINE BUFFER
  // Entries are indexed by MB address modulo 512. The MBs between the top
  // neighbor and the current MB are fewer than 512, so none overwrites it.
  ez_ram_1r1w #(
      .WIDTH(EZ_NBR_W),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (upd_fire),
      .wr_addr(upd_mb_addr[LINE_A-1:0]),
      .wr_data(upd_bottom),
      .rd_en  (req_fire),
      .rd_addr(req_top_addr[LINE_A-1:0]),
      .rd_data(line_rd_data)
  );

  // RESPONSE
  assign req_ready = !slice_start && !init_busy_reg && !pend_reg;
  assign upd_ready = !slice_start && !init_busy_reg;
  assign rsp_valid = pend_reg && !read_reg && (upd_next_reg == rsp_addr_reg);
  assign rsp_left_avail = rsp_left_avail_reg;
  assign rsp_top_avail = rsp_top_avail_reg;
  assign rsp_left = rsp_left_avail_reg ? rsp_left_reg : {EZ_NBR_W{1'b0}};
  assign rsp_top = rsp_top_avail_reg ? rsp_top_reg : {EZ_NBR_W{1'b0}};
  assign rsp_field = 1'b0;
  assign rsp_left_pair_field = 1'b0;
  assign rsp_top_pair_field = 1'b0;
  assign rsp_inferred_field = 1'b0;

  wire unused_mbaff = &{1'b0, slice_mbaff, req_field, req_infer, upd_field};

endmodule
