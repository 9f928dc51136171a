// Next state and next engine request of the inter prediction parser.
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
    fire,
    bin_a,
    paired,
    bin_b,
    pair_done,
    state_next,
    part_next,
    code_length_next,
    code_next,
    count_next,
    prefix_next,
    tail_next,
    order_next,
    ones_order_next,
    suffix_next,
    small_abs_next,
    first_ctx_next,
    ref_first_ctx_next,
    sub_done,
    sub_value,
    ref_done,
    ref_value,
    comp_done,
    comp_long,
    comp_negative,
    comp_small,
    tail_ones,
    tail_suffix,
    error,
    request_next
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
  input wire fire;
  input wire bin_a;
  input wire paired;
  input wire bin_b;
  input wire pair_done;
  output wire [3:0] state_next;
  output wire [1:0] part_next;
  output wire [2:0] code_length_next;
  output wire [4:0] code_next;
  output wire [5:0] count_next;
  output wire [3:0] prefix_next;
  output wire [1:0] tail_next;
  output wire [4:0] order_next;
  output wire [4:0] ones_order_next;
  output wire [15:0] suffix_next;
  output wire [3:0] small_abs_next;
  output wire [EZ_CTX_IDX_W-1:0] first_ctx_next;
  output wire [EZ_CTX_IDX_W-1:0] ref_first_ctx_next;
  output wire sub_done;
  output wire [3:0] sub_value;
  output wire ref_done;
  output wire [4:0] ref_value;
  output wire comp_done;
  output wire comp_long;
  output wire comp_negative;
  output wire [3:0] comp_small;
  output wire [4:0] tail_ones;
  output wire [15:0] tail_suffix;
  output wire error;
  output wire [INTER_REQ_W-1:0] request_next;

  // STEPS
  // Copy SEEN takes the bins seen this cycle and gives the next state. The
  // others take each outcome of the current request as constants and give only
  // the request that follows it. Outcome 0 is no bin, 1 and 2 a first bin of 0
  // or 1 alone, 3 to 6 a pair with the bins {first, second} = 0 to 3.
  localparam integer SEEN = 7;

  wire [3:0] state_next_of[0:SEEN];
  wire [1:0] part_next_of[0:SEEN];
  wire [2:0] code_length_next_of[0:SEEN];
  wire [4:0] code_next_of[0:SEEN];
  wire [5:0] count_next_of[0:SEEN];
  wire [3:0] prefix_next_of[0:SEEN];
  wire [1:0] tail_next_of[0:SEEN];
  wire [4:0] order_next_of[0:SEEN];
  wire [4:0] ones_order_next_of[0:SEEN];
  wire [15:0] suffix_next_of[0:SEEN];
  wire [3:0] small_abs_next_of[0:SEEN];
  wire [EZ_CTX_IDX_W-1:0] first_ctx_next_of[0:SEEN];
  wire [EZ_CTX_IDX_W-1:0] ref_first_ctx_next_of[0:SEEN];
  wire sub_done_of[0:SEEN];
  wire [3:0] sub_value_of[0:SEEN];
  wire ref_done_of[0:SEEN];
  wire [4:0] ref_value_of[0:SEEN];
  wire comp_done_of[0:SEEN];
  wire comp_long_of[0:SEEN];
  wire comp_negative_of[0:SEEN];
  wire [3:0] comp_small_of[0:SEEN];
  wire [4:0] tail_ones_of[0:SEEN];
  wire [15:0] tail_suffix_of[0:SEEN];
  wire error_of[0:SEEN];
  wire [INTER_REQ_W-1:0] request_of[0:SEEN];

  genvar outcome;
  generate
    for (outcome = 0; outcome <= SEEN; outcome = outcome + 1) begin : g_outcome
      localparam [0:0] OUTCOME_SEEN = outcome == SEEN;
      localparam [0:0] OUTCOME_FIRE = outcome != 0;
      localparam [0:0] OUTCOME_PAIRED = outcome >= 3;
      localparam [0:0] OUTCOME_BIN_A = (outcome == 2) || (outcome >= 5);
      localparam [0:0] OUTCOME_BIN_B = (outcome == 4) || (outcome == 6);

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
          .fire              (OUTCOME_SEEN ? fire : OUTCOME_FIRE),
          .bin_a             (OUTCOME_SEEN ? bin_a : OUTCOME_BIN_A),
          .paired            (OUTCOME_SEEN ? paired : OUTCOME_PAIRED),
          .bin_b             (OUTCOME_SEEN ? bin_b : OUTCOME_BIN_B),
          .state_next        (state_next_of[outcome]),
          .part_next         (part_next_of[outcome]),
          .code_length_next  (code_length_next_of[outcome]),
          .code_next         (code_next_of[outcome]),
          .count_next        (count_next_of[outcome]),
          .prefix_next       (prefix_next_of[outcome]),
          .tail_next         (tail_next_of[outcome]),
          .order_next        (order_next_of[outcome]),
          .ones_order_next   (ones_order_next_of[outcome]),
          .suffix_next       (suffix_next_of[outcome]),
          .small_abs_next    (small_abs_next_of[outcome]),
          .first_ctx_next    (first_ctx_next_of[outcome]),
          .ref_first_ctx_next(ref_first_ctx_next_of[outcome]),
          .sub_done          (sub_done_of[outcome]),
          .sub_value         (sub_value_of[outcome]),
          .ref_done          (ref_done_of[outcome]),
          .ref_value         (ref_value_of[outcome]),
          .comp_done         (comp_done_of[outcome]),
          .comp_long         (comp_long_of[outcome]),
          .comp_negative     (comp_negative_of[outcome]),
          .comp_small        (comp_small_of[outcome]),
          .tail_ones         (tail_ones_of[outcome]),
          .tail_suffix       (tail_suffix_of[outcome]),
          .error             (error_of[outcome]),
          .request           (request_of[outcome])
      );
    end
  endgenerate

  assign state_next = state_next_of[SEEN];
  assign part_next = part_next_of[SEEN];
  assign code_length_next = code_length_next_of[SEEN];
  assign code_next = code_next_of[SEEN];
  assign count_next = count_next_of[SEEN];
  assign prefix_next = prefix_next_of[SEEN];
  assign tail_next = tail_next_of[SEEN];
  assign order_next = order_next_of[SEEN];
  assign ones_order_next = ones_order_next_of[SEEN];
  assign suffix_next = suffix_next_of[SEEN];
  assign small_abs_next = small_abs_next_of[SEEN];
  assign first_ctx_next = first_ctx_next_of[SEEN];
  assign ref_first_ctx_next = ref_first_ctx_next_of[SEEN];
  assign sub_done = sub_done_of[SEEN];
  assign sub_value = sub_value_of[SEEN];
  assign ref_done = ref_done_of[SEEN];
  assign ref_value = ref_value_of[SEEN];
  assign comp_done = comp_done_of[SEEN];
  assign comp_long = comp_long_of[SEEN];
  assign comp_negative = comp_negative_of[SEEN];
  assign comp_small = comp_small_of[SEEN];
  assign tail_ones = tail_ones_of[SEEN];
  assign tail_suffix = tail_suffix_of[SEEN];
  assign error = error_of[SEEN];

  // NEXT REQUEST
  wire [INTER_REQ_W-1:0] request_single = bin_a ? request_of[2] : request_of[1];
  wire [INTER_REQ_W-1:0] request_pair = request_of[{1'b0, bin_a, bin_b}+3'd3];
  assign request_next = !fire ? request_of[0] : pair_done ? request_pair : request_single;

endmodule
