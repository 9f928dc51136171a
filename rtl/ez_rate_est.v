// Rate estimator: 16-lane bit-cost queries over the snapshot bank and the slice estimate.
module ez_rate_est (
    clk,
    aresetn,
    query_valid,
    query_ctx,
    query_bin,
    resp_valid,
    resp_cost,
    resp_queue,
    resp_mb_addr,
    snap_state,
    snap_queue,
    snap_mb_addr,
    job_start,
    job_header_phase,
    tap_valid,
    tap_bins,
    tap_state0,
    tap_lps0,
    tap_state1,
    tap_lps1,
    tap_flushes,
    tap_bypass,
    tap_raw_bytes,
    tap_align_valid,
    tap_align_bits,
    tap_end,
    done_valid,
    done_est
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = EZ_RATE_LANES;
  localparam integer COST_W = EZ_RATE_COST_W;
  localparam integer IDX_W = EZ_CTX_IDX_W;
  localparam integer SW = EZ_CTX_STATE_W;
  localparam integer ENTRY_SEL_W = 6;  // 64 contexts a block
  localparam integer BLOCK_SEL_W = IDX_W - ENTRY_SEL_W;
  localparam integer BLOCKS = 1 << BLOCK_SEL_W;
  localparam integer EST_W = EZ_EST_W;
  localparam integer INC_W = 17;  // 16 raw bytes add 32,768
  localparam integer RAW_BYTES_W = 5;
  localparam [COST_W-1:0] TERM_ZERO_COST = 12'd2;  // 1.4 to 2.9 by the range

  input wire clk;
  input wire aresetn;
  input wire query_valid;
  input wire [LANES*IDX_W-1:0] query_ctx;
  input wire [LANES-1:0] query_bin;
  output wire resp_valid;
  output wire [LANES*COST_W-1:0] resp_cost;
  output wire [EZ_QUEUE_W-1:0] resp_queue;
  output wire [EZ_MB_ADDR_W-1:0] resp_mb_addr;
  input wire [EZ_CTX_BANK_W-1:0] snap_state;
  input wire [EZ_QUEUE_W-1:0] snap_queue;
  input wire [EZ_MB_ADDR_W-1:0] snap_mb_addr;
  input wire job_start;
  input wire [2:0] job_header_phase;  // header_bits modulo 8
  input wire tap_valid;  // a bundle left the encoder's context stage
  input wire [1:0] tap_bins;  // regular and terminate bins of the bundle
  input wire [5:0] tap_state0;
  input wire tap_lps0;
  input wire [5:0] tap_state1;
  input wire tap_lps1;
  input wire [1:0] tap_flushes;
  input wire [4:0] tap_bypass;
  input wire [RAW_BYTES_W-1:0] tap_raw_bytes;  // PCM sample bytes, 0 to 16
  input wire tap_align_valid;
  input wire [2:0] tap_align_bits;
  input wire tap_end;
  output reg done_valid;
  output reg [EST_W-1:0] done_est;

  // QUERY STAGE 1, INPUT REGISTERS
  reg q1_valid_reg;
  reg [LANES*IDX_W-1:0] q1_ctx_reg;
  reg [LANES-1:0] q1_bin_reg;

  always @(posedge clk) begin
    if (!aresetn) q1_valid_reg <= 1'b0;
    else q1_valid_reg <= query_valid;
  end

  always @(posedge clk) begin
    q1_ctx_reg <= query_ctx;
    q1_bin_reg <= query_bin;
  end

  // QUERY STAGE 2, SNAPSHOT READ WITHIN EACH BLOCK
  // The snapshot bank and its tag are read together, so a snapshot taken in
  // the query's own cycle prices it. Each lane picks its entry from every
  // block of 64 contexts here and the block in stage 3.
  reg q2_valid_reg;
  reg [LANES*BLOCKS*SW-1:0] q2_pick_reg;
  reg [LANES*BLOCK_SEL_W-1:0] q2_block_reg;
  reg [LANES-1:0] q2_bin_reg;
  reg [LANES-1:0] q2_free_reg;  // lane costs 0
  reg [EZ_QUEUE_W-1:0] q2_queue_reg;
  reg [EZ_MB_ADDR_W-1:0] q2_mb_addr_reg;

  always @(posedge clk) begin
    if (!aresetn) q2_valid_reg <= 1'b0;
    else q2_valid_reg <= q1_valid_reg;
  end

  genvar lane;
  genvar block;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read
      wire [IDX_W-1:0] ctx = q1_ctx_reg[lane*IDX_W+:IDX_W];
      wire [ENTRY_SEL_W-1:0] entry = ctx[ENTRY_SEL_W-1:0];

      for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
        localparam [BLOCK_SEL_W-1:0] BLOCK_INDEX = block;

        always @(posedge clk) begin
          q2_pick_reg[(lane*BLOCKS+block)*SW+:SW] <= snap_state[{BLOCK_INDEX, entry}*SW+:SW];
        end
      end

      always @(posedge clk) begin
        q2_block_reg[lane*BLOCK_SEL_W+:BLOCK_SEL_W] <= ctx[IDX_W-1:ENTRY_SEL_W];
        q2_bin_reg[lane] <= q1_bin_reg[lane];
        q2_free_reg[lane] <= ctx == EZ_CTX_TERMINATE;
      end
    end
  endgenerate

  always @(posedge clk) begin
    q2_queue_reg   <= snap_queue;
    q2_mb_addr_reg <= snap_mb_addr;
  end

  // QUERY STAGE 3, BLOCK PICK AND COST TABLE
  reg q3_valid_reg;
  reg [LANES*COST_W-1:0] q3_cost_reg;
  reg [EZ_QUEUE_W-1:0] q3_queue_reg;
  reg [EZ_MB_ADDR_W-1:0] q3_mb_addr_reg;

  always @(posedge clk) begin
    if (!aresetn) q3_valid_reg <= 1'b0;
    else q3_valid_reg <= q2_valid_reg;
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cost
      wire [BLOCKS*SW-1:0] picks = q2_pick_reg[lane*BLOCKS*SW+:BLOCKS*SW];
      wire [BLOCK_SEL_W-1:0] block_sel = q2_block_reg[lane*BLOCK_SEL_W+:BLOCK_SEL_W];
      wire [SW-1:0] state = picks[block_sel*SW+:SW];
      wire [COST_W-1:0] cost;

      ez_rate_cost_rom u_rom (
          .state(state[SW-1:1]),
          .lps  (q2_bin_reg[lane] != state[0]),
          .cost (cost)
      );

      always @(posedge clk) begin
        q3_cost_reg[lane*COST_W+:COST_W] <= q2_free_reg[lane] ? {COST_W{1'b0}} : cost;
      end
    end
  endgenerate

  always @(posedge clk) begin
    q3_queue_reg   <= q2_queue_reg;
    q3_mb_addr_reg <= q2_mb_addr_reg;
  end

  assign resp_valid   = q3_valid_reg;
  assign resp_cost    = q3_cost_reg;
  assign resp_queue   = q3_queue_reg;
  assign resp_mb_addr = q3_mb_addr_reg;

  // ESTIMATE STAGE 1, TAP REGISTERS
  reg e1_valid_reg;
  reg [1:0] e1_bins_reg;
  reg [5:0] e1_state0_reg;
  reg e1_lps0_reg;
  reg [5:0] e1_state1_reg;
  reg e1_lps1_reg;
  reg [1:0] e1_flushes_reg;
  reg [4:0] e1_bypass_reg;
  reg [RAW_BYTES_W-1:0] e1_raw_bytes_reg;
  reg e1_align_valid_reg;
  reg [2:0] e1_align_bits_reg;

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      e1_valid_reg       <= 1'b0;
      e1_align_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg       <= tap_valid;
      e1_align_valid_reg <= tap_align_valid;
    end
  end

  always @(posedge clk) begin
    e1_bins_reg       <= tap_bins;
    e1_state0_reg     <= tap_state0;
    e1_lps0_reg       <= tap_lps0;
    e1_state1_reg     <= tap_state1;
    e1_lps1_reg       <= tap_lps1;
    e1_flushes_reg    <= tap_flushes;
    e1_bypass_reg     <= tap_bypass;
    e1_raw_bytes_reg  <= tap_raw_bytes;
    e1_align_bits_reg <= tap_align_bits;
  end

  // ESTIMATE STAGE 2, BIN COSTS AND BIT COUNTS
  wire [COST_W-1:0] bin_cost0;
  wire [COST_W-1:0] bin_cost1;

  ez_rate_cost_rom u_bin_rom0 (
      .state(e1_state0_reg),
      .lps  (e1_lps0_reg),
      .cost (bin_cost0)
  );

  ez_rate_cost_rom u_bin_rom1 (
      .state(e1_state1_reg),
      .lps  (e1_lps1_reg),
      .cost (bin_cost1)
  );

  // A terminate bin (the only state 63) costs 2 for a 0 and nothing for a 1,
  // whose cost is its ten flush bits below.
  wire term0 = e1_state0_reg == 6'd63;
  wire term1 = e1_state1_reg == 6'd63;
  wire [COST_W-1:0] term_cost0 = e1_lps0_reg ? {COST_W{1'b0}} : TERM_ZERO_COST;
  wire [COST_W-1:0] term_cost1 = e1_lps1_reg ? {COST_W{1'b0}} : TERM_ZERO_COST;

  // Bits at 256 each, ten per flush and eight per raw byte
  wire [7:0] flush_bits = {3'd0, e1_flushes_reg, 3'd0} + {5'd0, e1_flushes_reg, 1'b0};
  wire [7:0] raw_bits = {e1_raw_bytes_reg, 3'd0};
  wire [7:0] plain_bits = {3'd0, e1_bypass_reg} + flush_bits + raw_bits;

  reg e2_valid_reg;
  reg [COST_W-1:0] e2_cost0_reg;
  reg [COST_W-1:0] e2_cost1_reg;
  reg [8:0] e2_plain_reg;

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg || e1_align_valid_reg;
    end
  end

  always @(posedge clk) begin
    e2_cost0_reg <= !(e1_valid_reg && e1_bins_reg != 2'd0) ? {COST_W{1'b0}} :
        term0 ? term_cost0 : bin_cost0;
    e2_cost1_reg <= !(e1_valid_reg && e1_bins_reg == 2'd2) ? {COST_W{1'b0}} :
        term1 ? term_cost1 : bin_cost1;
    e2_plain_reg <= (e1_valid_reg ? {1'b0, plain_bits} : 9'd0) +
        (e1_align_valid_reg ? {6'd0, e1_align_bits_reg} : 9'd0);
  end

  // ESTIMATE STAGE 3, INCREMENT
  reg e3_valid_reg;
  reg [INC_W-1:0] e3_inc_reg;

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
  end

  always @(posedge clk) begin
    e3_inc_reg <= {5'd0, e2_cost0_reg} + {5'd0, e2_cost1_reg} + {e2_plain_reg, 8'd0};
  end

  // ESTIMATE STAGE 4, SUM
  // The sum is kept in two parts, and the carry out of the low part is added
  // to the high part one cycle later, to keep 46 bits of carry out of one
  // cycle. The estimate read at the done adds a carry still pending.
  localparam integer LOW_W = 24;
  localparam integer HIGH_W = EST_W - LOW_W;

  reg [LOW_W-1:0] sum_low_reg;
  reg [HIGH_W-1:0] sum_high_reg;
  reg carry_reg;

  wire [2:0] header_align = 3'd0 - job_header_phase;
  wire [LOW_W:0] low_next = {1'b0, sum_low_reg} + {{(LOW_W + 1 - INC_W) {1'b0}}, e3_inc_reg};
  wire [EST_W-1:0] estimate = {sum_high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, sum_low_reg};

  // The sum starts from the cabac_alignment_one_bits after the slice header.
  always @(posedge clk) begin
    if (!aresetn) begin
      sum_low_reg  <= {LOW_W{1'b0}};
      sum_high_reg <= {HIGH_W{1'b0}};
      carry_reg    <= 1'b0;
    end else if (job_start) begin
      sum_low_reg  <= {{(LOW_W - 11) {1'b0}}, header_align, 8'd0};
      sum_high_reg <= {HIGH_W{1'b0}};
      carry_reg    <= 1'b0;
    end else begin
      if (e3_valid_reg) sum_low_reg <= low_next[LOW_W-1:0];
      carry_reg <= e3_valid_reg && low_next[LOW_W];
      if (carry_reg) sum_high_reg <= sum_high_reg + 1'b1;
    end
  end

  // The done of a slice coded to its end comes at least five cycles after
  // the last bundle was tapped, so the sum is complete. A job that fails
  // can end sooner, and its estimate is then partial.
  always @(posedge clk) begin
    if (!aresetn) begin
      done_valid <= 1'b0;
      done_est   <= {EST_W{1'b0}};
    end else begin
      done_valid <= tap_end;
      if (tap_end) done_est <= estimate;
    end
  end

endmodule
