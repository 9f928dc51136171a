// LPS ranges of the regular bins and the range loop, two bins per cycle.
module ez_bae_range (
    clk,
    aresetn,
    adv,
    job_start,
    in_valid,
    in_bnd,
    in_state0,
    in_state1,
    in_lps0,
    in_lps1,
    out_valid,
    out_bnd,
    out_add0,
    out_shift0,
    out_add1,
    out_shift1,
    out_byp_range,
    out_flush,
    out_range_mid,
    out_range
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire adv;
  input wire job_start;
  input wire in_valid;
  input wire [EZ_BND_W-1:0] in_bnd;
  input wire [5:0] in_state0;
  input wire [5:0] in_state1;
  input wire in_lps0;
  input wire in_lps1;
  output wire out_valid;
  output wire [EZ_BND_W-1:0] out_bnd;
  output reg [8:0] out_add0;  // low addend of bin 0, before its shift
  output reg [2:0] out_shift0;
  output reg [8:0] out_add1;
  output reg [2:0] out_shift1;
  output reg [8:0] out_byp_range;
  output wire out_flush;
  output wire [8:0] out_range_mid;  // range after bin 0, for the checker
  output wire [8:0] out_range;  // range after the bundle, for the checker

  localparam [8:0] RANGE_INIT = 9'd510;
  localparam [7:0] TERM_LPS = 8'd2;
  localparam [2:0] TERM_SHIFT = 3'd7;

  // STAGE 2, BIN FLAGS AND STATES
  reg                s2_valid_reg;
  reg [EZ_BND_W-1:0] s2_bnd_reg;
  reg [         5:0] s2_state0_reg;
  reg [         5:0] s2_state1_reg;
  reg                s2_lps0_reg;
  reg                s2_lps1_reg;

  always @(posedge clk) begin
    if (!aresetn) s2_valid_reg <= 1'b0;
    else if (adv) s2_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (adv) begin
      s2_bnd_reg    <= in_bnd;
      s2_state0_reg <= in_state0;
      s2_state1_reg <= in_state1;
      s2_lps0_reg   <= in_lps0;
      s2_lps1_reg   <= in_lps1;
    end
  end

  // LPS RANGE OF ALL FOUR QUADRANTS
  wire [31:0] rom0;
  wire [31:0] rom1;

  ez_rlps_rom u_rom0 (
      .state(s2_state0_reg),
      .rlps (rom0)
  );

  ez_rlps_rom u_rom1 (
      .state(s2_state1_reg),
      .rlps (rom1)
  );

  // Renormalized LPS range and its shift count.
  function automatic [11:0] normalize;
    input [7:0] rlps;
    begin
      if (rlps[7]) normalize = {rlps, 1'b0, 3'd1};
      else if (rlps[6]) normalize = {rlps[6:0], 2'b0, 3'd2};
      else if (rlps[5]) normalize = {rlps[5:0], 3'b0, 3'd3};
      else if (rlps[4]) normalize = {rlps[4:0], 4'b0, 3'd4};
      else if (rlps[3]) normalize = {rlps[3:0], 5'b0, 3'd5};
      else normalize = {rlps[2:0], 6'b0, 3'd6};
    end
  endfunction

  // Range and shift after an MPS, from the range less rLPS.
  function automatic [11:0] mps_step;
    input [8:0] diff;
    begin
      if (diff[8]) mps_step = {diff, 3'd0};
      else mps_step = {diff[7:0], 1'b0, 3'd1};
    end
  endfunction

  wire term0 = s2_bnd_reg[EZ_B_REG0_TERM];
  wire term1 = s2_bnd_reg[EZ_B_REG1_TERM];

  reg [7:0] rlps0[0:3];
  reg [7:0] rlps1[0:3];
  reg [8:0] norm0[0:3];  // renormalized LPS range of each quadrant
  reg [8:0] norm1[0:3];
  reg [2:0] shift0[0:3];
  reg [2:0] shift1[0:3];
  reg [11:0] packed_norm;

  integer q;
  integer j;

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      rlps0[q] = term0 ? TERM_LPS : rom0[q*8+:8];
      rlps1[q] = term1 ? TERM_LPS : rom1[q*8+:8];
      packed_norm = normalize(rlps0[q]);
      norm0[q] = term0 ? 9'd256 : packed_norm[11:3];
      shift0[q] = term0 ? TERM_SHIFT : packed_norm[2:0];
      packed_norm = normalize(rlps1[q]);
      norm1[q] = term1 ? 9'd256 : packed_norm[11:3];
      shift1[q] = term1 ? TERM_SHIFT : packed_norm[2:0];
    end
  end

  // TABLE STAGE
  reg                tab_valid_reg;
  reg [EZ_BND_W-1:0] tab_bnd_reg;
  reg [         7:0] tab_rlps0_reg [0:3];
  reg [         7:0] tab_rlps1_reg [0:3];
  reg [         8:0] tab_norm0_reg [0:3];
  reg [         8:0] tab_norm1_reg [0:3];
  reg [         2:0] tab_shift0_reg[0:3];
  reg [         2:0] tab_shift1_reg[0:3];
  reg                tab_lps0_reg;
  reg                tab_lps1_reg;

  always @(posedge clk) begin
    if (!aresetn) tab_valid_reg <= 1'b0;
    else if (adv) tab_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      tab_bnd_reg  <= s2_bnd_reg;
      tab_lps0_reg <= term0 ? s2_bnd_reg[EZ_B_REG0_BIN] : s2_lps0_reg;
      tab_lps1_reg <= term1 ? s2_bnd_reg[EZ_B_REG1_BIN] : s2_lps1_reg;
      for (q = 0; q < 4; q = q + 1) begin
        tab_rlps0_reg[q]  <= rlps0[q];
        tab_rlps1_reg[q]  <= rlps1[q];
        tab_norm0_reg[q]  <= norm0[q];
        tab_norm1_reg[q]  <= norm1[q];
        tab_shift0_reg[q] <= shift0[q];
        tab_shift1_reg[q] <= shift1[q];
      end
    end
  end

  // BIN 1 AHEAD OF BIN 0
  // The range is 256 + 64 q0 + r in quadrant q0, so after an MPS on bin 0 it
  // is base + r, with base = 256 + 64 q0 - rLPS. That sum lies in one of
  // three 32-wide blocks above base, and each block fixes bin 1's quadrant
  // and whether bin 0 shifts. Bin 1 then needs only r added to a constant
  // (2r after a shift). After an LPS on bin 0 the range is a table value, so
  // bin 1 is coded here in full.
  reg [ 8:0] base       [ 0:3];
  reg [ 3:0] block;
  reg [ 1:0] quad;
  reg [ 8:0] lps_diff;
  reg [11:0] lps_step;
  reg [ 8:0] lps_end    [ 0:3];  // range after bin 1
  reg [ 8:0] lps_add    [ 0:3];
  reg [ 2:0] lps_shift  [ 0:3];
  reg        cand_wide  [0:11];  // bin 0 leaves a range of 256 and over
  reg [ 8:0] cand_const [0:11];  // block j of quadrant q0 at 3q0+j
  reg [ 8:0] cand_norm1 [0:11];
  reg [ 2:0] cand_shift1[0:11];

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      base[q] = {1'b1, q[1:0], 6'd0} - {1'b0, tab_rlps0_reg[q]};

      quad = tab_norm0_reg[q][7:6];
      lps_diff = tab_norm0_reg[q] - {1'b0, tab_rlps1_reg[quad]};
      lps_step = mps_step(lps_diff);
      if (tab_lps1_reg) begin
        lps_end[q]   = tab_norm1_reg[quad];
        lps_add[q]   = lps_diff;
        lps_shift[q] = tab_shift1_reg[quad];
      end else begin
        lps_end[q]   = lps_step[11:3];
        lps_add[q]   = 9'd0;
        lps_shift[q] = lps_step[2:0];
      end

      for (j = 0; j < 3; j = j + 1) begin
        block = base[q][8:5] + j[3:0];
        quad = block[3] ? block[2:1] : block[1:0];
        cand_wide[q*3+j] = block[3];
        cand_const[q*3+j] = block[3] ? base[q] - {1'b0, tab_rlps1_reg[quad]} :
            {base[q][7:0], 1'b0} - {1'b0, tab_rlps1_reg[quad]};
        cand_norm1[q*3+j] = tab_norm1_reg[quad];
        cand_shift1[q*3+j] = tab_shift1_reg[quad];
      end
    end
  end

  // STAGE 3
  reg                s3_valid_reg;
  reg [EZ_BND_W-1:0] s3_bnd_reg;
  reg [         8:0] s3_base_reg       [ 0:3];
  reg [         8:0] s3_norm0_reg      [ 0:3];
  reg [         2:0] s3_shift0_reg     [ 0:3];
  reg [         8:0] s3_lps_end_reg    [ 0:3];
  reg [         8:0] s3_lps_add_reg    [ 0:3];
  reg [         2:0] s3_lps_shift_reg  [ 0:3];
  reg                s3_cand_wide_reg  [0:11];
  reg [         8:0] s3_cand_const_reg [0:11];
  reg [         8:0] s3_cand_norm1_reg [0:11];
  reg [         2:0] s3_cand_shift1_reg[0:11];
  reg                s3_lps0_reg;
  reg                s3_lps1_reg;

  always @(posedge clk) begin
    if (!aresetn) s3_valid_reg <= 1'b0;
    else if (adv) s3_valid_reg <= tab_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      s3_bnd_reg  <= tab_bnd_reg;
      s3_lps0_reg <= tab_lps0_reg;
      s3_lps1_reg <= tab_lps1_reg;
      for (q = 0; q < 4; q = q + 1) begin
        s3_base_reg[q]      <= base[q];
        s3_norm0_reg[q]     <= tab_norm0_reg[q];
        s3_shift0_reg[q]    <= tab_shift0_reg[q];
        s3_lps_end_reg[q]   <= lps_end[q];
        s3_lps_add_reg[q]   <= lps_add[q];
        s3_lps_shift_reg[q] <= lps_shift[q];
      end
      for (j = 0; j < 12; j = j + 1) begin
        s3_cand_wide_reg[j]   <= cand_wide[j];
        s3_cand_const_reg[j]  <= cand_const[j];
        s3_cand_norm1_reg[j]  <= cand_norm1[j];
        s3_cand_shift1_reg[j] <= cand_shift1[j];
      end
    end
  end

  // RANGE LOOP
  // Each quadrant codes both bins from the low six bits of range_reg, and the
  // quadrant is chosen last. The range never leaves [256, 510], so bit 8 is
  // always set.
  reg [8:0] range_reg;

  wire is_bins = s3_bnd_reg[EZ_BND_KIND+:2] == EZ_BND_BINS;
  wire [1:0] reg_count = s3_bnd_reg[EZ_B_REG_COUNT+:2];
  wire [1:0] byp_pos = s3_bnd_reg[EZ_B_BYP_POS+:2];
  wire use0 = is_bins && reg_count != 2'd0;
  wire use1 = is_bins && reg_count == 2'd2;
  wire [5:0] low_range = range_reg[5:0];

  reg [8:0] mps0;
  // Only the carries into bits 5 and 6 of the offset are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [6:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] hit;  // block of bin 0's MPS range, one-hot
  reg [8:0] diff1;
  reg [11:0] step1;
  reg [8:0] cand_end[0:2];  // bin 1 after an MPS on bin 0, in each block
  reg [8:0] cand_add[0:2];
  reg [2:0] cand_shift[0:2];
  reg mps_wide;
  reg [8:0] mps_end;
  reg [8:0] mps_add;
  reg [2:0] mps_shift;
  reg [8:0] quad_add0[0:3];
  reg [2:0] quad_shift0[0:3];
  reg [8:0] quad_mid[0:3];
  reg [8:0] quad_add1[0:3];
  reg [2:0] quad_shift1[0:3];
  reg [8:0] quad_end[0:3];
  reg [8:0] range_mid;
  reg [8:0] range_end;

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      mps0 = s3_base_reg[q] + {3'd0, low_range};
      offset = {2'd0, s3_base_reg[q][4:0]} + {1'b0, low_range};
      hit = {offset[6], offset[6:5] == 2'd1, offset[6:5] == 2'd0};

      // Each block codes bin 1 in full before the block is known, so the
      // choice below is between results and not between sums.
      for (j = 0; j < 3; j = j + 1) begin
        diff1 = s3_cand_const_reg[q*3+j] + (s3_cand_wide_reg[q*3+j] ? {3'd0, low_range} :
            {2'd0, low_range, 1'b0});
        step1 = mps_step(diff1);
        cand_end[j] = s3_lps1_reg ? s3_cand_norm1_reg[q*3+j] : step1[11:3];
        cand_add[j] = s3_lps1_reg ? diff1 : 9'd0;
        cand_shift[j] = s3_lps1_reg ? s3_cand_shift1_reg[q*3+j] : step1[2:0];
      end

      mps_wide = (hit[0] && s3_cand_wide_reg[q*3]) || (hit[1] && s3_cand_wide_reg[q*3+1]) ||
          (hit[2] && s3_cand_wide_reg[q*3+2]);
      mps_end = ({9{hit[0]}} & cand_end[0]) | ({9{hit[1]}} & cand_end[1]) |
          ({9{hit[2]}} & cand_end[2]);
      mps_add = ({9{hit[0]}} & cand_add[0]) | ({9{hit[1]}} & cand_add[1]) |
          ({9{hit[2]}} & cand_add[2]);
      mps_shift = ({3{hit[0]}} & cand_shift[0]) | ({3{hit[1]}} & cand_shift[1]) |
          ({3{hit[2]}} & cand_shift[2]);

      // Bin 0
      if (s3_lps0_reg) begin
        quad_add0[q]   = mps0;
        quad_shift0[q] = s3_shift0_reg[q];
        quad_mid[q]    = s3_norm0_reg[q];
      end else begin
        quad_add0[q]   = 9'd0;
        quad_shift0[q] = mps_wide ? 3'd0 : 3'd1;
        quad_mid[q]    = mps_wide ? mps0 : {mps0[7:0], 1'b0};
      end

      // Bin 1
      if (s3_lps0_reg) begin
        quad_add1[q]   = s3_lps_add_reg[q];
        quad_shift1[q] = s3_lps_shift_reg[q];
        quad_end[q]    = s3_lps_end_reg[q];
      end else begin
        quad_add1[q]   = mps_add;
        quad_shift1[q] = mps_shift;
        quad_end[q]    = mps_end;
      end
    end

    out_add0   = 9'd0;
    out_shift0 = 3'd0;
    out_add1   = 9'd0;
    out_shift1 = 3'd0;
    range_mid  = range_reg;
    range_end  = range_reg;
    if (use0) begin
      out_add0   = quad_add0[range_reg[7:6]];
      out_shift0 = quad_shift0[range_reg[7:6]];
      range_mid  = quad_mid[range_reg[7:6]];
      range_end  = range_mid;
    end
    if (use1) begin
      out_add1   = quad_add1[range_reg[7:6]];
      out_shift1 = quad_shift1[range_reg[7:6]];
      range_end  = quad_end[range_reg[7:6]];
    end

    case (byp_pos)
      2'd0: out_byp_range = range_reg;
      2'd1: out_byp_range = range_mid;
      default: out_byp_range = range_end;
    endcase
  end

  // A terminate bin of value 1 flushes and restarts the engine.
  wire flush0 = use0 && s3_bnd_reg[EZ_B_REG0_TERM] && s3_lps0_reg;
  wire flush1 = use1 && s3_bnd_reg[EZ_B_REG1_TERM] && s3_lps1_reg;
  wire flush = flush0 || flush1;

  always @(posedge clk) begin
    if (!aresetn || job_start) range_reg <= RANGE_INIT;
    else if (adv && s3_valid_reg) range_reg <= flush ? RANGE_INIT : range_end;
  end

  assign out_valid = s3_valid_reg;
  assign out_bnd = s3_bnd_reg;
  assign out_flush = flush;
  assign out_range_mid = range_mid;
  assign out_range = range_end;

endmodule
