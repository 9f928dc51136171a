// Next engine request of the inter prediction parser for every outcome of its bins.
module ez_dec_inter_next (
    state,
    start,
    slice_b,
    mb_type,
    part,
    code_length,
    code,
    count,
    prefix,
    tail,
    order,
    ones_order,
    suffix,
    small_abs,
    comp,
    first_ctx,
    context_ctx,
    ref_first_ctx,
    ref_context_ctx,
    ref_limit,
    ref_any,
    ref_more,
    mvd_any,
    mvd_more,
    beat_free,
    end_valid,
    range_bad,
    request_of
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  `include "ez_dec_inter_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [3:0] state;
  input wire start;
  input wire slice_b;
  input wire [5:0] mb_type;
  input wire [1:0] part;
  input wire [2:0] code_length;
  input wire [4:0] code;
  input wire [5:0] count;
  input wire [3:0] prefix;
  input wire [1:0] tail;
  input wire [4:0] order;
  input wire [4:0] ones_order;
  input wire [15:0] suffix;
  input wire [3:0] small_abs;
  input wire comp;
  input wire [EZ_CTX_IDX_W-1:0] first_ctx;
  input wire [EZ_CTX_IDX_W-1:0] context_ctx;
  input wire [EZ_CTX_IDX_W-1:0] ref_first_ctx;
  input wire [EZ_CTX_IDX_W-1:0] ref_context_ctx;
  input wire [4:0] ref_limit;
  input wire ref_any;
  input wire ref_more;
  input wire mvd_any;
  input wire mvd_more;
  input wire beat_free;
  input wire end_valid;
  input wire range_bad;
  output wire [7*INTER_REQ_W-1:0] request_of;  // by outcome

  // Outcome 0 is no bin, 1 and 2 a first bin of 0 or 1 alone, 3 to 6 a pair
  // with the bins {first, second} = 0 to 3.
  genvar outcome;
  generate
    for (outcome = 0; outcome < 7; outcome = outcome + 1) begin : g_outcome
      localparam [0:0] OUTCOME_FIRE = outcome != 0;
      localparam [0:0] OUTCOME_PAIRED = outcome >= 3;
      localparam [0:0] OUTCOME_BIN_A = (outcome == 2) || (outcome >= 5);
      localparam [0:0] OUTCOME_BIN_B = (outcome == 4) || (outcome == 6);
      /* verilator lint_off PINCONNECTEMPTY */
      ez_dec_inter_step u_step (
          .state             (state),
          .start             (start),
          .slice_b           (slice_b),
          .mb_type           (mb_type),
          .part              (part),
          .code_length       (code_length),
          .code              (code),
          .count             (count),
          .prefix            (prefix),
          .tail              (tail),
          .order             (order),
          .ones_order        (ones_order),
          .suffix            (suffix),
          .small_abs         (small_abs),
          .comp              (comp),
          .first_ctx         (first_ctx),
          .context_ctx       (context_ctx),
          .ref_first_ctx     (ref_first_ctx),
          .ref_context_ctx   (ref_context_ctx),
          .ref_limit         (ref_limit),
          .ref_any           (ref_any),
          .ref_more          (ref_more),
          .mvd_any           (mvd_any),
          .mvd_more          (mvd_more),
          .beat_free         (beat_free),
          .end_valid         (end_valid),
          .range_bad         (range_bad),
          .fire              (OUTCOME_FIRE),
          .bin_a             (OUTCOME_BIN_A),
          .paired            (OUTCOME_PAIRED),
          .bin_b             (OUTCOME_BIN_B),
          .state_next        (),
          .part_next         (),
          .code_length_next  (),
          .code_next         (),
          .count_next        (),
          .prefix_next       (),
          .tail_next         (),
          .order_next        (),
          .ones_order_next   (),
          .suffix_next       (),
          .small_abs_next    (),
          .first_ctx_next    (),
          .ref_first_ctx_next(),
          .sub_done          (),
          .sub_value         (),
          .ref_done          (),
          .ref_value         (),
          .comp_done         (),
          .comp_long         (),
          .comp_negative     (),
          .comp_small        (),
          .tail_ones         (),
          .tail_suffix       (),
          .error             (),
          .request           (request_of[INTER_REQ_W*outcome+:INTER_REQ_W])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

endmodule
