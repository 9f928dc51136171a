// Low register of the encoder: one shift and one addend per bundle, with carry out.
module ez_bae_low (
    clk,
    aresetn,
    adv,
    job_start,
    in_valid,
    in_bnd,
    in_add0,
    in_shift0,
    in_add1,
    in_shift1,
    in_byp_range,
    in_flush,
    out_valid,
    out_bnd,
    out_flush,
    out_carry,
    out_bits,
    out_count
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
  input wire [8:0] in_add0;
  input wire [2:0] in_shift0;
  input wire [8:0] in_add1;
  input wire [2:0] in_shift1;
  input wire [8:0] in_byp_range;
  input wire in_flush;
  output wire out_valid;
  output wire [EZ_BND_W-1:0] out_bnd;
  output wire out_flush;
  output wire out_carry;  // carry into the bits already out
  output reg [31:0] out_bits;  // new bits, right-aligned, first bit most significant
  output wire [5:0] out_count;

  localparam integer HALF_PRODUCT_W = 17;
  localparam integer TERM_W = 16;
  localparam integer ADD_W = 40;
  localparam integer PREFIX_LEVELS = 6;  // 2 ** 6 covers the addend
  localparam integer SUM_W = ADD_W + 1;
  localparam integer LOW_W = 10;

  // STAGE 4, ADDENDS
  reg                 s4_valid_reg;
  reg  [EZ_BND_W-1:0] s4_bnd_reg;
  reg  [         8:0] s4_add0_reg;
  reg  [         2:0] s4_shift0_reg;
  reg  [         8:0] s4_add1_reg;
  reg  [         2:0] s4_shift1_reg;
  reg  [         8:0] s4_byp_range_reg;
  reg                 s4_flush_reg;
  reg  [        15:0] s4_value_reg;  // bypass bins, masked to their count

  // The bypass bins are masked on the way in, which keeps the mask off the
  // path into the product.
  wire                in_bins = in_bnd[EZ_BND_KIND+:2] == EZ_BND_BINS;
  wire [         4:0] in_count = in_bins ? in_bnd[EZ_B_BYP_COUNT+:5] : 5'd0;
  wire [        15:0] in_mask = ~(16'hffff << in_count[3:0]) | {16{in_count[4]}};
  wire [        15:0] in_value = in_bnd[EZ_B_BYP_BITS+:16] & in_mask;

  always @(posedge clk) begin
    if (!aresetn) s4_valid_reg <= 1'b0;
    else if (adv) s4_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (adv) begin
      s4_bnd_reg       <= in_bnd;
      s4_add0_reg      <= in_add0;
      s4_shift0_reg    <= in_shift0;
      s4_add1_reg      <= in_add1;
      s4_shift1_reg    <= in_shift1;
      s4_byp_range_reg <= in_byp_range;
      s4_flush_reg     <= in_flush;
      s4_value_reg     <= in_value;
    end
  end

  wire        s4_bins = s4_bnd_reg[EZ_BND_KIND+:2] == EZ_BND_BINS;
  wire [ 1:0] s4_byp_pos = s4_bnd_reg[EZ_B_BYP_POS+:2];
  wire [ 4:0] s4_count = s4_bins ? s4_bnd_reg[EZ_B_BYP_COUNT+:5] : 5'd0;
  wire [15:0] s4_value = s4_value_reg;
  wire [ 3:0] s4_shift_regular = {1'b0, s4_shift0_reg} + {1'b0, s4_shift1_reg};
  wire [ 4:0] s4_shift_after0 = s4_count + {2'd0, s4_shift1_reg};

  // A regular bin adds and then shifts, the bypass group shifts and then adds value times range.
  reg  [ 3:0] s4_product_shift;
  reg  [ 4:0] s4_term0_shift;
  reg  [ 4:0] s4_term1_shift;

  always @(*) begin
    case (s4_byp_pos)
      2'd0: begin
        s4_product_shift = s4_shift_regular;
        s4_term0_shift   = {2'd0, s4_shift1_reg};
        s4_term1_shift   = 5'd0;
      end
      2'd1: begin
        s4_product_shift = {1'b0, s4_shift1_reg};
        s4_term0_shift   = s4_shift_after0;
        s4_term1_shift   = 5'd0;
      end
      default: begin
        s4_product_shift = 4'd0;
        s4_term0_shift   = s4_shift_after0;
        s4_term1_shift   = s4_count;
      end
    endcase
  end

  // STAGE 5, BYPASS PRODUCT IN TWO HALVES, SHIFTED REGULAR ADDENDS
  reg                      s5_valid_reg;
  reg [      EZ_BND_W-1:0] s5_bnd_reg;
  reg [HALF_PRODUCT_W-1:0] s5_product_low_reg;
  reg [HALF_PRODUCT_W-1:0] s5_product_high_reg;  // weight 256
  reg [        TERM_W-1:0] s5_term0_reg;
  reg [        TERM_W-1:0] s5_term1_reg;
  reg [               3:0] s5_product_shift_reg;
  reg [               4:0] s5_term0_shift_reg;
  reg [               4:0] s5_term1_shift_reg;
  reg [               5:0] s5_shift_total_reg;
  reg                      s5_flush_reg;

  always @(posedge clk) begin
    if (!aresetn) s5_valid_reg <= 1'b0;
    else if (adv) s5_valid_reg <= s4_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      s5_bnd_reg           <= s4_bnd_reg;
      s5_product_low_reg   <= s4_value[7:0] * s4_byp_range_reg;
      s5_product_high_reg  <= s4_value[15:8] * s4_byp_range_reg;
      s5_term0_reg         <= {7'd0, s4_add0_reg} << s4_shift0_reg;
      s5_term1_reg         <= {7'd0, s4_add1_reg} << s4_shift1_reg;
      s5_product_shift_reg <= s4_product_shift;
      s5_term0_shift_reg   <= s4_term0_shift;
      s5_term1_shift_reg   <= s4_term1_shift;
      s5_shift_total_reg   <= {3'd0, s4_shift0_reg} + {3'd0, s4_shift1_reg} + {1'b0, s4_count};
      s5_flush_reg         <= s4_flush_reg;
    end
  end

  // COMPOSE THE BUNDLE
  wire [ADD_W-1:0] product_low = {{(ADD_W - HALF_PRODUCT_W) {1'b0}}, s5_product_low_reg};
  wire [ADD_W-1:0] product_high = {
    {(ADD_W - HALF_PRODUCT_W - 8) {1'b0}}, s5_product_high_reg, 8'd0
  };
  wire [ADD_W-1:0] term0 = {{(ADD_W - TERM_W) {1'b0}}, s5_term0_reg};
  wire [ADD_W-1:0] term1 = {{(ADD_W - TERM_W) {1'b0}}, s5_term1_reg};
  wire [ADD_W-1:0] part_a = product_low << s5_product_shift_reg;
  wire [ADD_W-1:0] part_b = product_high << s5_product_shift_reg;
  wire [ADD_W-1:0] part_c = term0 << s5_term0_shift_reg;
  wire [ADD_W-1:0] part_d = term1 << s5_term1_shift_reg;

  // Four parts are reduced to a sum and a carry word, so the next stage holds one adder.
  wire [ADD_W-1:0] first_sum = part_a ^ part_b ^ part_c;
  wire [ADD_W-1:0] first_carry = {
    (part_a[ADD_W-2:0] & part_b[ADD_W-2:0]) | (part_a[ADD_W-2:0] & part_c[ADD_W-2:0]) |
        (part_b[ADD_W-2:0] & part_c[ADD_W-2:0]),
    1'b0
  };
  wire [ADD_W-1:0] save_sum = first_sum ^ first_carry ^ part_d;
  wire [ADD_W-1:0] save_carry = {
    (first_sum[ADD_W-2:0] & first_carry[ADD_W-2:0]) | (first_sum[ADD_W-2:0] & part_d[ADD_W-2:0]) |
        (first_carry[ADD_W-2:0] & part_d[ADD_W-2:0]),
    1'b0
  };

  // STAGE 6, CARRY-SAVE ADDEND
  reg s6_valid_reg;
  reg [EZ_BND_W-1:0] s6_bnd_reg;
  reg [ADD_W-1:0] s6_sum_reg;
  reg [ADD_W-1:0] s6_carry_reg;
  reg [5:0] s6_shift_reg;
  reg s6_flush_reg;

  always @(posedge clk) begin
    if (!aresetn) s6_valid_reg <= 1'b0;
    else if (adv) s6_valid_reg <= s5_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      s6_bnd_reg   <= s5_bnd_reg;
      s6_sum_reg   <= save_sum;
      s6_carry_reg <= save_carry;
      s6_shift_reg <= s5_shift_total_reg;
      s6_flush_reg <= s5_flush_reg;
    end
  end

  // ADDEND
  // The adder is written as a parallel prefix, because a plain add of this
  // width is built as a ripple chain that does not fit the cycle.
  wire [ADD_W-1:0] add_generate = s6_sum_reg & s6_carry_reg;
  wire [ADD_W-1:0] add_propagate = s6_sum_reg ^ s6_carry_reg;
  reg [ADD_W-1:0] prefix_generate[0:PREFIX_LEVELS];
  reg [ADD_W-1:0] prefix_propagate[0:PREFIX_LEVELS];
  integer level;
  integer position;

  always @(*) begin
    prefix_generate[0]  = add_generate;
    prefix_propagate[0] = add_propagate;
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin
      for (position = 0; position < ADD_W; position = position + 1) begin
        if (position >= (1 << level)) begin
          prefix_generate[level+1][position] = prefix_generate[level][position] |
              (prefix_propagate[level][position] & prefix_generate[level][position-(1<<level)]);
          prefix_propagate[level+1][position] = prefix_propagate[level][position] &
              prefix_propagate[level][position-(1<<level)];
        end else begin
          prefix_generate[level+1][position]  = prefix_generate[level][position];
          prefix_propagate[level+1][position] = prefix_propagate[level][position];
        end
      end
    end
  end

  wire [ADD_W-1:0] addend = add_propagate ^ {prefix_generate[PREFIX_LEVELS][ADD_W-2:0], 1'b0};

  // STAGE 7, ADDEND
  reg s7_valid_reg;
  reg [EZ_BND_W-1:0] s7_bnd_reg;
  reg [ADD_W-1:0] s7_addend_reg;
  reg [5:0] s7_shift_reg;
  reg s7_flush_reg;

  always @(posedge clk) begin
    if (!aresetn) s7_valid_reg <= 1'b0;
    else if (adv) s7_valid_reg <= s6_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      s7_bnd_reg    <= s6_bnd_reg;
      s7_addend_reg <= addend;
      s7_shift_reg  <= s6_shift_reg;
      s7_flush_reg  <= s6_flush_reg;
    end
  end

  // SPLIT AT THE SHIFT
  // The shifted low has zeros below the shift, so only the addend's bits above
  // it are added to low. Bits of the sum above the carry position are not used,
  // which keeps the loop to an 11-bit add and a shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ADD_W-1:0] addend_above = s7_addend_reg >> s7_shift_reg;  // bits above 10 are not used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   ADD_W-1:0] addend_below = s7_addend_reg & ~({ADD_W{1'b1}} << s7_shift_reg);

  // STAGE 8
  reg                 s8_valid_reg;
  reg  [EZ_BND_W-1:0] s8_bnd_reg;
  reg  [     LOW_W:0] s8_above_reg;
  reg  [   ADD_W-1:0] s8_below_reg;
  reg  [         5:0] s8_shift_reg;
  reg  [        31:0] s8_high_mask_reg;
  reg  [         5:0] s8_count_reg;
  reg                 s8_flush_reg;

  always @(posedge clk) begin
    if (!aresetn) s8_valid_reg <= 1'b0;
    else if (adv) s8_valid_reg <= s7_valid_reg;
  end

  always @(posedge clk) begin
    if (adv) begin
      s8_bnd_reg       <= s7_bnd_reg;
      s8_above_reg     <= addend_above[LOW_W:0];
      s8_below_reg     <= addend_below;
      s8_shift_reg     <= s7_shift_reg;
      s8_high_mask_reg <= ~(32'hffff_ffff << s7_shift_reg[4:0]);
      s8_count_reg     <= s7_flush_reg ? s7_shift_reg + 6'd3 : s7_shift_reg;
      s8_flush_reg     <= s7_flush_reg;
    end
  end

  // LOW LOOP
  reg [LOW_W-1:0] low_reg;

  wire [LOW_W:0] low_plus = {1'b0, low_reg} + s8_above_reg;
  wire [SUM_W-1:0] sum = ({{(SUM_W - LOW_W - 1) {1'b0}}, low_plus} << s8_shift_reg) |
      {1'b0, s8_below_reg};
  wire [SUM_W-LOW_W-1:0] high = sum[SUM_W-1:LOW_W];
  wire [LOW_W-1:0] low_next = sum[LOW_W-1:0];
  wire [31:0] high_padded = {1'b0, high};

  // The carry sits just above the new bits, which is the top bit of low plus
  // the addend, for the shifts of up to 30 that a legal bundle makes.
  assign out_carry = low_plus[LOW_W];
  assign out_count = s8_count_reg;

  // The flush writes two more bits of low and the final one bit.
  always @(*) begin
    if (s8_flush_reg) begin
      out_bits = {high[28:0] & s8_high_mask_reg[28:0], low_next[LOW_W-1:LOW_W-2], 1'b1};
    end else begin
      out_bits = high_padded & s8_high_mask_reg;
    end
  end

  always @(posedge clk) begin
    if (!aresetn || job_start) low_reg <= {LOW_W{1'b0}};
    else if (adv && s8_valid_reg) low_reg <= s8_flush_reg ? {LOW_W{1'b0}} : low_next;
  end

  assign out_valid = s8_valid_reg;
  assign out_bnd   = s8_bnd_reg;
  assign out_flush = s8_flush_reg;

endmodule
