// Engine request of the residual block parser for one set of its registers.
module ez_dec_resid_request (
    state,
    prefix,
    sig_pair,
    more,
    block_cbf_ctx,
    sig_ctx0,
    sig_ctx1,
    last_ctx0,
    first_ctx,
    later_ctx,
    after_ctx,
    sig_slot0,
    sig_slot1,
    last_slot0,
    first_slot,
    later_slot,
    after_slot,
    valid,
    kind,
    ctx,
    pairs,
    bypass,
    ctx0,
    ctx1,
    slot_first,
    slot_zero,
    slot_one
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] EZ_BAD_REGULAR = 3'd0;
  localparam [2:0] EZ_BAD_BYPASS = 3'd1;

  localparam [3:0] R_CBF = 4'd1;
  localparam [3:0] R_SIG = 4'd2;
  localparam [3:0] R_LAST = 4'd3;
  localparam [3:0] R_PREFIX = 4'd4;
  localparam [3:0] R_EG_PREFIX = 4'd5;
  localparam [3:0] R_EG_SUFFIX = 4'd6;
  localparam [3:0] R_SIGN = 4'd7;

  localparam [5:0] CBF_SLOT = 6'd40;

  input wire [3:0] state;
  input wire [3:0] prefix;
  input wire sig_pair;  // the map has a position after the next
  input wire more;  // a level follows the one being signed
  input wire [EZ_CTX_IDX_W-1:0] block_cbf_ctx;
  input wire [EZ_CTX_IDX_W-1:0] sig_ctx0;
  input wire [EZ_CTX_IDX_W-1:0] sig_ctx1;
  input wire [EZ_CTX_IDX_W-1:0] last_ctx0;
  input wire [EZ_CTX_IDX_W-1:0] first_ctx;
  input wire [EZ_CTX_IDX_W-1:0] later_ctx;
  input wire [EZ_CTX_IDX_W-1:0] after_ctx;
  input wire [5:0] sig_slot0;
  input wire [5:0] sig_slot1;
  input wire [5:0] last_slot0;
  input wire [5:0] first_slot;
  input wire [5:0] later_slot;
  input wire [5:0] after_slot;
  output reg valid;
  output reg [2:0] kind;
  output reg [EZ_CTX_IDX_W-1:0] ctx;
  output reg [1:0] pairs;
  output reg [1:0] bypass;
  output reg [EZ_CTX_IDX_W-1:0] ctx0;
  output reg [EZ_CTX_IDX_W-1:0] ctx1;
  output reg [5:0] slot_first;  // window slot of the first bin
  output reg [5:0] slot_zero;  // of a second bin after a first bin of 0
  output reg [5:0] slot_one;  // of a second bin after a first bin of 1

  always @(*) begin
    valid = 1'b0;
    kind = EZ_BAD_REGULAR;
    ctx = block_cbf_ctx;
    pairs = 2'b00;
    bypass = 2'b00;
    ctx0 = sig_ctx1;
    ctx1 = sig_ctx0;
    slot_first = sig_slot0;
    slot_zero = sig_slot1;
    slot_one = sig_slot0;
    case (state)
      R_CBF: begin
        valid = 1'b1;
        slot_first = CBF_SLOT;
        pairs = 2'b10;
      end
      R_SIG: begin
        valid = 1'b1;
        ctx = sig_ctx0;
        ctx1 = last_ctx0;
        slot_one = last_slot0;
        pairs = {1'b1, sig_pair};
      end
      R_LAST: begin
        valid = 1'b1;
        ctx = last_ctx0;
        slot_first = last_slot0;
        pairs = {1'b0, sig_pair};
      end
      R_PREFIX: begin
        valid = 1'b1;
        ctx = (prefix == 4'd0) ? first_ctx : later_ctx;
        slot_first = (prefix == 4'd0) ? first_slot : later_slot;
        ctx1 = later_ctx;
        slot_one = later_slot;
        bypass = 2'b01;
        pairs = {prefix != 4'd13, 1'b1};
      end
      R_SIGN: begin
        valid = 1'b1;
        kind = EZ_BAD_BYPASS;
        ctx0 = after_ctx;
        ctx1 = after_ctx;
        slot_zero = after_slot;
        slot_one = after_slot;
        pairs = {2{more}};
      end
      R_EG_PREFIX, R_EG_SUFFIX: begin
        valid = 1'b1;
        kind  = EZ_BAD_BYPASS;
      end
      default: ;
    endcase
  end

endmodule
