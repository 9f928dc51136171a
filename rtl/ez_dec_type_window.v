// Context states of mb_skip_flag and the later mb_type prefix bins, read with the neighbors of each MB.
module ez_dec_type_window (
    clk,
    load,
    slice_b,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    slot_a,
    slot_b0,
    slot_b1,
    update,
    paired,
    eng_bin,
    new_state_a,
    new_state_b,
    state_a,
    state_b0,
    state_b1
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire load;  // the neighbors of the next MB arrive
  input wire slice_b;
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  input wire [1:0] wr_en;  // context writes not yet in the bank
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  input wire [2:0] slot_a;  // {later bin, index}
  input wire [1:0] slot_b0;  // later bin slots of the pair
  input wire [1:0] slot_b1;
  input wire update;  // a later prefix bin fires
  input wire paired;
  input wire eng_bin;
  input wire [EZ_CTX_STATE_W-1:0] new_state_a;
  input wire [EZ_CTX_STATE_W-1:0] new_state_b;
  output wire [EZ_CTX_STATE_W-1:0] state_a;
  output wire [EZ_CTX_STATE_W-1:0] state_b0;
  output wire [EZ_CTX_STATE_W-1:0] state_b1;

  localparam [8:0] CTX_SKIP_P = 9'd11;
  localparam [8:0] CTX_SKIP_B = 9'd24;
  localparam [8:0] CTX_LATER_P = 9'd15;
  localparam [8:0] CTX_LATER_B = 9'd30;
  localparam integer PADDED_W = (1 << EZ_CTX_IDX_W) * EZ_CTX_STATE_W;

  // Group read of three consecutive contexts with the writes still pending.
  function [3*EZ_CTX_STATE_W-1:0] group_state;
    input [EZ_CTX_BANK_W-1:0] bank;
    input [1:0] pending;
    input [8:0] addr0;
    input [6:0] data0;
    input [8:0] addr1;
    input [6:0] data1;
    input [8:0] base;
    reg [PADDED_W-1:0] padded;
    reg [8:0] ctx;
    integer index;
    begin
      padded = {{(PADDED_W - EZ_CTX_BANK_W) {1'b0}}, bank};
      for (index = 0; index < 3; index = index + 1) begin
        ctx = base + index[8:0];
        if (pending[1] && addr1 == ctx) group_state[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W] = data1;
        else if (pending[0] && addr0 == ctx)
          group_state[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W] = data0;
        else
          group_state[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W] = padded[ctx*EZ_CTX_STATE_W+:EZ_CTX_STATE_W];
      end
    end
  endfunction

  wire [3*EZ_CTX_STATE_W-1:0] skip_p = group_state(
      dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, CTX_SKIP_P
  );
  wire [3*EZ_CTX_STATE_W-1:0] skip_b = group_state(
      dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, CTX_SKIP_B
  );
  wire [3*EZ_CTX_STATE_W-1:0] later_p = group_state(
      dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, CTX_LATER_P
  );
  wire [3*EZ_CTX_STATE_W-1:0] later_b = group_state(
      dec_state, wr_en, wr_addr0, wr_data0, wr_addr1, wr_data1, CTX_LATER_B
  );

  // WINDOW
  reg [EZ_CTX_STATE_W-1:0] skip_state_reg[0:2];
  reg [EZ_CTX_STATE_W-1:0] later_state_reg[0:2];

  function [EZ_CTX_STATE_W-1:0] pick;
    input [1:0] slot;
    input [EZ_CTX_STATE_W-1:0] state0;
    input [EZ_CTX_STATE_W-1:0] state1;
    input [EZ_CTX_STATE_W-1:0] state2;
    begin
      pick = slot[1] ? state2 : slot[0] ? state1 : state0;
    end
  endfunction

  wire [EZ_CTX_STATE_W-1:0] skip_pick = pick(
      slot_a[1:0], skip_state_reg[0], skip_state_reg[1], skip_state_reg[2]
  );
  wire [EZ_CTX_STATE_W-1:0] later_pick = pick(
      slot_a[1:0], later_state_reg[0], later_state_reg[1], later_state_reg[2]
  );
  assign state_a  = slot_a[2] ? later_pick : skip_pick;
  assign state_b0 = pick(slot_b0, later_state_reg[0], later_state_reg[1], later_state_reg[2]);
  assign state_b1 = pick(slot_b1, later_state_reg[0], later_state_reg[1], later_state_reg[2]);

  // The second bin follows the first, so its update is applied last.
  integer index;
  always @(posedge clk) begin
    if (load) begin
      for (index = 0; index < 3; index = index + 1) begin
        skip_state_reg[index]  <= slice_b ? skip_b[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W] : skip_p[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W];
        later_state_reg[index] <= slice_b ? later_b[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W] : later_p[EZ_CTX_STATE_W*index+:EZ_CTX_STATE_W];
      end
    end else if (update) begin
      for (index = 0; index < 3; index = index + 1) begin
        if (slot_a[1:0] == index[1:0]) later_state_reg[index] <= new_state_a;
        if (paired && (eng_bin ? slot_b1 : slot_b0) == index[1:0])
          later_state_reg[index] <= new_state_b;
      end
    end
  end

endmodule
