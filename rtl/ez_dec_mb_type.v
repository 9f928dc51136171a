// mb_skip_flag and the mb_type prefix of P and B slices in the CABAC decoder: contexts and bin strings.
module ez_dec_mb_type (
    clk,
    load,
    slice_b,
    left_avail,
    top_avail,
    left_edge,
    top_edge,
    bin_index,
    code,
    from_window,
    fire,
    paired,
    eng_bin,
    pair_bin,
    new_state_a,
    new_state_b,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    skip_ctx,
    skip_state,
    first_ctx,
    prefix_ctx,
    pair_valid,
    pair_ctx0,
    pair_ctx1,
    state_a,
    state_b0,
    state_b1,
    prefix_step,
    pair_step,
    skip_step
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire load;  // the neighbors of the next MB arrive
  input wire slice_b;
  input wire left_avail;
  input wire top_avail;
  // Only the skip and direct flags of the edges are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EZ_NBR_W-1:0] left_edge;
  input wire [EZ_NBR_W-1:0] top_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2:0] bin_index;  // prefix bin being decoded
  input wire [3:0] code;  // earlier prefix bins, the last in bit 0
  input wire from_window;  // a prefix bin after the first, served from the window
  input wire fire;
  input wire paired;
  input wire eng_bin;
  input wire pair_bin;
  input wire [EZ_CTX_STATE_W-1:0] new_state_a;
  input wire [EZ_CTX_STATE_W-1:0] new_state_b;
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  input wire [1:0] wr_en;  // context writes not yet in the bank
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  output wire [EZ_CTX_IDX_W-1:0] skip_ctx;
  output wire [EZ_CTX_STATE_W-1:0] skip_state;
  output wire [EZ_CTX_IDX_W-1:0] first_ctx;  // first mb_type bin
  output reg [EZ_CTX_IDX_W-1:0] prefix_ctx;
  output wire [1:0] pair_valid;
  output wire [EZ_CTX_IDX_W-1:0] pair_ctx0;
  output wire [EZ_CTX_IDX_W-1:0] pair_ctx1;
  output wire [EZ_CTX_STATE_W-1:0] state_a;
  output wire [EZ_CTX_STATE_W-1:0] state_b0;
  output wire [EZ_CTX_STATE_W-1:0] state_b1;
  output wire [7:0] prefix_step;  // {string ended, intra escape, mb_type}
  output wire [7:0] pair_step;  // the same after a second bin of the pair
  output wire [7:0] skip_step;  // the same for a first bin paired with the skip flag

  localparam [8:0] CTX_SKIP_P = 9'd11;
  localparam [8:0] CTX_SKIP_B = 9'd24;
  localparam [8:0] CTX_TYPE_P = 9'd14;
  localparam [8:0] CTX_TYPE_B = 9'd27;
  localparam [5:0] MB_B_DIRECT = 6'd0;
  localparam [5:0] MB_B_8X8 = 6'd22;
  localparam integer PADDED_W = (1 << EZ_CTX_IDX_W) * EZ_CTX_STATE_W;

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

  // SKIP FLAG
  // The three mb_skip_flag contexts are read while the neighbors arrive, so
  // the flag decodes from a register and pairs with the first mb_type bin.
  reg [EZ_CTX_STATE_W-1:0] skip_state_reg[0:2];
  wire [8:0] skip_base = slice_b ? CTX_SKIP_B : CTX_SKIP_P;
  wire skip_a = left_avail && !left_edge[EZ_N_SKIP];
  wire skip_b = top_avail && !top_edge[EZ_N_SKIP];
  wire [1:0] skip_inc = {1'b0, skip_a} + {1'b0, skip_b};
  assign skip_ctx = skip_base + {7'd0, skip_inc};
  assign skip_state = skip_inc[1] ? skip_state_reg[2] : skip_inc[0] ? skip_state_reg[1] :
      skip_state_reg[0];

  integer skip_index;
  always @(posedge clk) begin
    if (load) begin
      for (skip_index = 0; skip_index < 3; skip_index = skip_index + 1)
      skip_state_reg[skip_index] <= bank_state(
          dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, skip_base + skip_index[8:0]
      );
    end
  end

  // PREFIX CONTEXTS
  wire direct_a = left_avail && !left_edge[EZ_N_B_SKIP_DIRECT];
  wire direct_b = top_avail && !top_edge[EZ_N_B_SKIP_DIRECT];
  assign first_ctx = slice_b ? CTX_TYPE_B + {8'd0, direct_a} + {8'd0, direct_b} : CTX_TYPE_P;

  // Context of a prefix bin after the first
  function [8:0] later_ctx;
    input is_b;
    input [2:0] index;
    input last_bin;
    begin
      if (!is_b)
        later_ctx = (index == 3'd1) ? CTX_TYPE_P + 9'd1 :
          last_bin ? CTX_TYPE_P + 9'd3 : CTX_TYPE_P + 9'd2;
      else if (index == 3'd1) later_ctx = CTX_TYPE_B + 9'd3;
      else if (index == 3'd2) later_ctx = last_bin ? CTX_TYPE_B + 9'd4 : CTX_TYPE_B + 9'd5;
      else later_ctx = CTX_TYPE_B + 9'd5;
    end
  endfunction

  always @(*) begin
    if (bin_index == 3'd0) prefix_ctx = first_ctx;
    else prefix_ctx = later_ctx(slice_b, bin_index, code[0]);
  end

  // PREFIX BIN STRINGS
  // In B slices the four bins after 1 1 form a code that ends the string or
  // takes one more bin.
  function [7:0] type_step;
    input is_b;
    input [2:0] index;
    input [3:0] earlier;
    input bin;
    reg [3:0] group;
    reg [4:0] long_code;
    begin
      type_step = 8'd0;
      group = {earlier[2:0], bin};
      long_code = {earlier[3:0], bin};
      if (!is_b) begin
        case (index)
          3'd0: if (bin) type_step = {2'b11, 6'd0};
          3'd2: type_step = {2'b10, earlier[0] ? (bin ? 6'd1 : 6'd2) : (bin ? 6'd3 : 6'd0)};
          default: type_step = 8'd0;
        endcase
      end else begin
        case (index)
          3'd0: if (!bin) type_step = {2'b10, MB_B_DIRECT};
          3'd2: if (!earlier[0]) type_step = {2'b10, 5'd0, bin} + 8'd1;
          3'd5: begin
            if (group < 4'd8) type_step = {2'b10, 2'd0, group} + 8'd3;
            else if (group == 4'd13) type_step = {2'b11, 6'd0};
            else if (group == 4'd14) type_step = {2'b10, 6'd11};
            else if (group == 4'd15) type_step = {2'b10, MB_B_8X8};
          end
          3'd6: type_step = {2'b10, 1'b0, long_code} - 8'd4;
          default: type_step = 8'd0;
        endcase
      end
    end
  endfunction

  assign prefix_step = type_step(slice_b, bin_index, code, eng_bin);
  assign pair_step   = type_step(slice_b, bin_index + 3'd1, {code[2:0], eng_bin}, pair_bin);
  assign skip_step   = type_step(slice_b, 3'd0, 4'd0, pair_bin);

  // PAIRED PREFIX BINS
  // The three contexts of the later prefix bins (15 to 17 in P slices, 30 to
  // 32 in B slices) are read with the skip states and updated here, so a
  // later bin pairs with the one after it.
  wire [8:0] later_base = slice_b ? CTX_TYPE_B + 9'd3 : CTX_TYPE_P + 9'd1;
  reg [EZ_CTX_STATE_W-1:0] later_state_reg[0:2];

  function [1:0] later_slot;
    input [8:0] ctx;
    input [8:0] base;
    begin
      later_slot = (ctx == base) ? 2'd0 : (ctx == base + 9'd1) ? 2'd1 : 2'd2;
    end
  endfunction

  function [EZ_CTX_STATE_W-1:0] later_read;
    input [1:0] slot;
    input [EZ_CTX_STATE_W-1:0] state0;
    input [EZ_CTX_STATE_W-1:0] state1;
    input [EZ_CTX_STATE_W-1:0] state2;
    begin
      later_read = slot[1] ? state2 : slot[0] ? state1 : state0;
    end
  endfunction

  wire [1:0] slot_a = later_slot(prefix_ctx, later_base);
  wire [1:0] slot_b0 = later_slot(pair_ctx0, later_base);
  wire [1:0] slot_b1 = later_slot(pair_ctx1, later_base);
  assign pair_ctx0 = later_ctx(slice_b, bin_index + 3'd1, 1'b0);
  assign pair_ctx1 = later_ctx(slice_b, bin_index + 3'd1, 1'b1);
  // Only the end flags of the two outcomes of the first bin are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] step_after0 = type_step(slice_b, bin_index, code, 1'b0);
  wire [7:0] step_after1 = type_step(slice_b, bin_index, code, 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */
  assign pair_valid = {from_window && !step_after1[7], from_window && !step_after0[7]};
  assign state_a = later_read(slot_a, later_state_reg[0], later_state_reg[1], later_state_reg[2]);
  assign state_b0 = later_read(slot_b0, later_state_reg[0], later_state_reg[1], later_state_reg[2]);
  assign state_b1 = later_read(slot_b1, later_state_reg[0], later_state_reg[1], later_state_reg[2]);

  // The second bin follows the first, so its update is applied last.
  integer later_index;
  always @(posedge clk) begin
    if (load) begin
      for (later_index = 0; later_index < 3; later_index = later_index + 1)
      later_state_reg[later_index] <= bank_state(
          dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, later_base + later_index[8:0]
      );
    end else if (from_window && fire) begin
      for (later_index = 0; later_index < 3; later_index = later_index + 1) begin
        if (slot_a == later_index[1:0]) later_state_reg[later_index] <= new_state_a;
        if (paired && (eng_bin ? slot_b1 : slot_b0) == later_index[1:0])
          later_state_reg[later_index] <= new_state_b;
      end
    end
  end

endmodule
