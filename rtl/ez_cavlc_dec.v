// CAVLC slice data parser of the decode engine.
module ez_cavlc_dec (
    clk,
    aresetn,
    kill,
    start,
    slice_type,
    first_mb,
    pic_size,
    chroma,
    depth_luma,
    depth_chroma,
    t8x8_mode,
    direct8x8,
    nref0,
    nref1,
    field_pic,
    mbaff,
    bit_phase,
    rbsp_valid,
    rbsp_ready,
    rbsp_data,
    rbsp_last,
    rbsp_bits,
    req_valid,
    req_ready,
    req_mb_addr,
    rsp_valid,
    rsp_ready,
    rsp_left_avail,
    rsp_top_avail,
    rsp_left,
    rsp_top,
    upd_valid,
    upd_ready,
    upd_mb_addr,
    upd_right,
    upd_bottom,
    req_field,
    req_infer,
    rsp_field,
    rsp_left_pair_field,
    rsp_top_pair_field,
    rsp_inferred_field,
    upd_field,
    beat_valid,
    beat_ready,
    beat_data,
    beat_kind,
    mb_addr,
    idle,
    slice_end,
    syntax_error,
    overrun,
    trunc
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire kill;
  input wire start;
  input wire [1:0] slice_type;
  input wire [EZ_MB_ADDR_W-1:0] first_mb;
  input wire [EZ_MB_ADDR_W-1:0] pic_size;
  input wire [1:0] chroma;  // ChromaArrayType
  input wire [EZ_DEPTH_W-1:0] depth_luma;  // bit_depth_luma_minus8
  input wire [EZ_DEPTH_W-1:0] depth_chroma;  // bit_depth_chroma_minus8
  input wire t8x8_mode;
  input wire direct8x8;
  input wire [4:0] nref0;
  input wire [4:0] nref1;
  input wire field_pic;
  input wire mbaff;
  input wire [2:0] bit_phase;  // RBSP bit position of slice_data() modulo 8
  input wire rbsp_valid;
  output wire rbsp_ready;
  input wire [31:0] rbsp_data;
  input wire rbsp_last;
  input wire [5:0] rbsp_bits;
  output wire req_valid;
  input wire req_ready;
  output wire [EZ_MB_ADDR_W-1:0] req_mb_addr;
  input wire rsp_valid;
  output wire rsp_ready;
  input wire rsp_left_avail;
  input wire rsp_top_avail;
  input wire [EZ_NBR_W-1:0] rsp_left;
  input wire [EZ_NBR_W-1:0] rsp_top;
  output wire upd_valid;
  input wire upd_ready;
  output wire [EZ_MB_ADDR_W-1:0] upd_mb_addr;
  output wire [EZ_NBR_W-1:0] upd_right;
  output wire [EZ_NBR_W-1:0] upd_bottom;
  output wire req_field;
  output wire req_infer;
  input wire rsp_field;
  input wire rsp_left_pair_field;
  input wire rsp_top_pair_field;
  input wire rsp_inferred_field;
  output wire upd_field;
  output wire beat_valid;
  input wire beat_ready;
  output wire [EZ_DATA_W-1:0] beat_data;
  output wire [1:0] beat_kind;
  output wire [EZ_MB_ADDR_W-1:0] mb_addr;
  output wire idle;
  output reg slice_end;
  output reg syntax_error;
  output reg overrun;
  output reg trunc;

  localparam [1:0] KIND_BODY = 2'd0;
  localparam [1:0] KIND_HEADER = 2'd1;

  localparam [5:0] M_IDLE = 6'd0;
  localparam [5:0] M_RUN = 6'd1;
  localparam [5:0] M_RUN_CHECK = 6'd2;
  localparam [5:0] M_SKIP_REQ = 6'd3;
  localparam [5:0] M_SKIP_RSP = 6'd4;
  localparam [5:0] M_SKIP_UPD = 6'd5;
  localparam [5:0] M_SKIP_HDR = 6'd6;
  localparam [5:0] M_MORE = 6'd7;
  localparam [5:0] M_MB_REQ = 6'd8;
  localparam [5:0] M_MB_RSP = 6'd9;
  localparam [5:0] M_MB_TYPE = 6'd10;
  localparam [5:0] M_PCM_ALIGN = 6'd11;
  localparam [5:0] M_PCM_DATA = 6'd12;
  localparam [5:0] M_T8X8_INTRA = 6'd13;
  localparam [5:0] M_PRED = 6'd14;
  localparam [5:0] M_INTRA_BEAT = 6'd15;
  localparam [5:0] M_CHROMA_PRED = 6'd16;
  localparam [5:0] M_SUB = 6'd17;
  localparam [5:0] M_REF = 6'd18;
  localparam [5:0] M_INTER_BEAT = 6'd19;
  localparam [5:0] M_MVD = 6'd20;
  localparam [5:0] M_MVD_BEAT = 6'd21;
  localparam [5:0] M_CBP = 6'd22;
  localparam [5:0] M_CBP_NEXT = 6'd23;
  localparam [5:0] M_T8X8 = 6'd24;
  localparam [5:0] M_QP_DELTA = 6'd25;
  localparam [5:0] M_BLOCK = 6'd26;
  localparam [5:0] M_MB_UPD = 6'd27;
  localparam [5:0] M_COMMIT = 6'd28;
  localparam [5:0] M_END = 6'd29;
  localparam [5:0] M_ERROR_WAIT = 6'd30;
  localparam [5:0] M_HALT = 6'd31;
  localparam [5:0] M_FIELD = 6'd32;
  localparam [5:0] M_HELD = 6'd33;

  localparam [1:0] PRED_L0 = 2'd1;
  localparam [1:0] PRED_L1 = 2'd2;

  localparam integer PCM_COUNT_W = 7;  // up to the 96 beats of wide 4:4:4
  localparam [PCM_COUNT_W-1:0] LUMA_WIDE_BEATS = 7'd32;
  localparam [6:0] UE_FAIL_LEN = 7'd32;  // bits read before 32 leading zeros fail

  // SLICE STATE
  reg [5:0] state_reg;
  reg [1:0] slice_type_reg;
  reg [EZ_MB_ADDR_W-1:0] mb_addr_reg;
  reg [EZ_MB_ADDR_W-1:0] pic_size_reg;
  reg [1:0] chroma_reg;
  reg [EZ_DEPTH_W-1:0] depth_luma_reg;
  reg [EZ_DEPTH_W-1:0] depth_chroma_reg;
  reg wide_reg;  // wide record format
  reg [4:0] qp_half_reg;  // QpBdOffsetY / 2
  reg t8x8_mode_reg;
  reg direct8x8_reg;
  reg [4:0] nref0_reg;
  reg [4:0] nref1_reg;
  reg mbaff_reg;
  reg [2:0] phase_reg;
  reg [31:0] run_reg;  // mb_skip_run + 1, which needs no decrement
  reg [6:0] error_len_reg;  // bits of the failing read
  reg [31:0] error_pos_reg;
  reg [31:0] error_end_reg;
  reg error_settled_reg;

  wire slice_i = slice_type_reg == EZ_SLICE_I;
  wire slice_b = slice_type_reg == EZ_SLICE_B;
  wire chroma_coded = chroma_reg == EZ_CHROMA_420 || chroma_reg == EZ_CHROMA_422;
  wire chroma_422 = chroma_reg == EZ_CHROMA_422;
  wire chroma_444 = chroma_reg == EZ_CHROMA_444;

  // MB PAIR
  reg field_reg;  // mb_field_decoding_flag of the current pair
  reg held_reg;  // skipped top MB that fails with its bottom MB
  wire pair_top = mbaff_reg && !mb_addr_reg[0];

  // NEIGHBORS
  reg [EZ_NBR_W-1:0] left_reg;
  reg [EZ_NBR_W-1:0] top_reg;
  reg left_avail_reg;
  reg top_avail_reg;

  // MACROBLOCK FIELDS
  reg [5:0] mb_type_reg;
  reg intra_reg;
  reg i_nxn_reg;
  reg i16_reg;
  reg pcm_reg;
  reg direct16_reg;
  reg p8x8_reg;
  reg ref0_reg;
  reg [2:0] parts_reg;
  reg [1:0] part_pred0_reg;
  reg [1:0] part_pred1_reg;
  reg t8x8_reg;
  reg [3:0] cbp_luma_reg;
  reg [1:0] cbp_chroma_reg;
  reg [6:0] qp_delta_reg;
  reg [1:0] chroma_pred_reg;
  reg [6:0] pcm_align_reg;
  reg [5:0] block_count_reg;
  reg [63:0] pred_reg;
  reg [15:0] sub_type_reg;
  reg [19:0] ref_l0_reg;
  reg [19:0] ref_l1_reg;

  // ELEMENT COUNTERS
  reg [4:0] count_reg;
  reg [1:0] list_reg;
  reg [1:0] part_reg;
  reg [1:0] subpart_reg;
  reg comp_reg;
  reg mvd_bad_reg;
  reg [1:0] pair_reg;
  reg [127:0] work_beat_reg;  // PCM or MVD beat being filled
  reg [PCM_COUNT_W-1:0] pcm_beats_reg;

  // OUTPUT REGISTER
  reg out_valid_reg;
  reg [EZ_DATA_W-1:0] out_data_reg;
  reg [1:0] out_kind_reg;
  wire out_free = !out_valid_reg || beat_ready;

  assign beat_valid = out_valid_reg;
  assign beat_data  = out_data_reg;
  assign beat_kind  = out_kind_reg;

  // BIT WINDOW
  wire [6:0] mb_take;
  wire [6:0] resid_take;
  wire [63:0] window;
  wire window_ok;
  wire [31:0] pos;
  wire one_valid;
  wire [31:0] one_pos;
  wire stop_known;
  wire one_after_pos;
  wire one_at_pos;
  wire waiting = (state_reg == M_RUN_CHECK && !one_at_pos) ||
      ((state_reg == M_MORE || state_reg == M_COMMIT) && !one_after_pos) ||
      state_reg == M_ERROR_WAIT;

  ez_cavlc_dec_bits u_bits (
      .clk       (clk),
      .aresetn   (aresetn),
      .clear     (start && state_reg == M_IDLE && !kill),
      .halt      (kill || (state_reg == M_IDLE && !start) || state_reg == M_HALT),
      .scan      (waiting),
      .rbsp_valid(rbsp_valid),
      .rbsp_ready(rbsp_ready),
      .rbsp_data (rbsp_data),
      .rbsp_last (rbsp_last),
      .rbsp_bits (rbsp_bits),
      .take_len  (mb_take | resid_take),
      .window    (window),
      .window_ok (window_ok),
      .pos       (pos),
      .one_valid (one_valid),
      .one_pos   (one_pos),
      .stop_known(stop_known)
  );

  // Positions against the last one bit seen. A read ending at or before it
  // is complete, and past it the stop bit decides once it is known.
  assign one_after_pos = one_valid && one_pos > pos;
  assign one_at_pos = one_valid && one_pos >= pos;
  wire one_at_error = one_valid && one_pos >= error_end_reg;

  // ERROR END
  // The end of a failing read is summed in the first cycle of the wait, to
  // keep the 32-bit add off the decode. The wait decides from its second cycle.
  always @(posedge clk) begin
    if (!aresetn) begin
      error_pos_reg <= 32'd0;
      error_end_reg <= 32'd0;
      error_settled_reg <= 1'b0;
    end else begin
      if (state_reg != M_ERROR_WAIT) error_pos_reg <= pos;
      error_end_reg <= error_pos_reg + {25'd0, error_len_reg};
      error_settled_reg <= state_reg == M_ERROR_WAIT;
    end
  end

  // EXP-GOLOMB
  wire ue_fail;
  wire [6:0] ue_len;
  wire [31:0] ue_code;
  wire [5:0] ue_short;
  wire ue_long;
  wire [15:0] se_value;
  wire se_mvd_range;
  wire se_qp_range;

  ez_cavlc_dec_golomb u_golomb (
      .window      (window),
      .ue_fail     (ue_fail),
      .ue_len      (ue_len),
      .ue_code     (ue_code),
      .ue_short    (ue_short),
      .ue_long     (ue_long),
      .se_value    (se_value),
      .se_mvd_range(se_mvd_range),
      .qp_half     (qp_half_reg),
      .se_qp_range (se_qp_range)
  );

  // MB AND SUB-MB TYPES
  wire [5:0] type_max = slice_i ? 6'd25 : slice_b ? 6'd48 : 6'd30;
  wire [5:0] type_value = ue_short;
  wire type_intra;
  wire [5:0] itype;
  wire [1:0] i16_chroma;
  wire [1:0] b_pred0;
  wire [1:0] b_pred1;
  wire sub_direct;
  wire [1:0] sub_pred;
  wire [2:0] sub_parts;
  wire subs_whole;

  ez_cavlc_dec_types u_types (
      .slice_type(slice_type_reg),
      .direct8x8 (direct8x8_reg),
      .mb_type   (type_value),
      .sub_types (sub_type_reg),
      .part      (part_reg),
      .intra     (type_intra),
      .itype     (itype),
      .i16_chroma(i16_chroma),
      .b_pred0   (b_pred0),
      .b_pred1   (b_pred1),
      .sub_direct(sub_direct),
      .sub_pred  (sub_pred),
      .sub_parts (sub_parts),
      .subs_whole(subs_whole)
  );

  wire part_direct = p8x8_reg && sub_direct;
  wire [1:0] part_pred = p8x8_reg ? sub_pred : part_reg == 2'd0 ? part_pred0_reg : part_pred1_reg;
  wire [2:0] part_count = p8x8_reg ? 3'd4 : parts_reg;
  wire part_last = {1'b0, part_reg} == part_count - 3'd1;
  wire part_uses_list = (part_pred & (list_reg[0] ? PRED_L1 : PRED_L0)) != 2'd0 && !part_direct;
  wire [4:0] nref_list = list_reg[0] ? nref1_reg : nref0_reg;
  wire [5:0] ref_max = mbaff_reg && field_reg ? {nref_list, 1'b1} : {1'b0, nref_list};
  wire ref_coded = part_uses_list && !ref0_reg && ref_max != 6'd0;
  wire ref_by_bit = ref_max == 6'd1;
  wire [5:0] ref_value = ref_by_bit ? {5'd0, !window[63]} : ue_short;
  wire ref_long = !ref_by_bit && ue_long;
  wire [6:0] ref_len = ref_by_bit ? 7'd1 : ue_len;

  // 8x8 TRANSFORM FLAG OF INTER MBS
  wire t8x8_coded = !i_nxn_reg && t8x8_mode_reg && cbp_luma_reg != 4'd0 &&
      (direct16_reg ? direct8x8_reg : !p8x8_reg || subs_whole);

  // CODED BLOCK PATTERN
  wire [5:0] cbp_value;
  ez_cavlc_dec_cbp u_cbp (
      .code   (ue_short),
      .intra  (intra_reg),
      .mono   (!chroma_coded),
      .pattern(cbp_value)
  );
  wire [5:0] cbp_limit = chroma_coded ? 6'd48 : 6'd16;

  // PCM
  wire [2:0] pcm_bits = 3'd0 - (phase_reg + pos[2:0]);
  wire [6:0] pcm_mask = ~(7'h7f >> pcm_bits);
  wire [31:0] pcm_word = {window[39:32], window[47:40], window[55:48], window[63:56]};
  wire [PCM_COUNT_W-1:0] pcm_total = ez_pcm_beats(chroma_reg, wide_reg);

  // WIDE PCM
  // Four samples of BitDepth bits are taken a cycle into 16-bit containers,
  // so a beat of eight takes two cycles. The 256 luma samples fill the first
  // 32 beats.
  wire pcm_luma = pcm_beats_reg < LUMA_WIDE_BEATS;
  wire [EZ_DEPTH_W-1:0] pcm_depth = pcm_luma ? depth_luma_reg : depth_chroma_reg;
  wire [6:0] pcm_wide_take = 7'd32 + {2'b00, pcm_depth, 2'b00};
  wire [63:0] pcm_samples[0:(1<<EZ_DEPTH_W)-1];
  genvar depth_index;
  genvar sample;
  generate
    for (
        depth_index = 0; depth_index <= EZ_DEPTH_MAX_MINUS8; depth_index = depth_index + 1
    ) begin : g_pcm_depth
      for (sample = 0; sample < 4; sample = sample + 1) begin : g_pcm_sample
        assign pcm_samples[depth_index][16*sample+:16] = {
          {(8 - depth_index) {1'b0}}, window[63-sample*(8+depth_index)-:8+depth_index]
        };
      end
    end
  endgenerate
  assign pcm_samples[(1<<EZ_DEPTH_W)-1] = 64'd0;  // depth code 7 never runs
  wire [63:0] pcm_wide_word = pcm_samples[pcm_depth];

  // RESIDUAL BLOCKS
  wire [4:0] block_nc;
  wire blocks_chroma_ac;
  wire [3:0] blocks_block;
  wire [239:0] total_luma_flat;
  wire [1:0] blocks_plane;
  wire [79:0] total_chroma_flat;
  wire resid_busy;
  wire resid_emitting;
  wire resid_emitted;
  wire blocks_error;
  wire [6:0] blocks_error_len;
  wire blocks_finished;
  wire resid_beat_valid;
  wire [EZ_DATA_W-1:0] resid_beat_data;

  ez_cavlc_dec_nbr u_nbr (
      .chroma_422  (chroma_422),
      .chroma_444  (chroma_444),
      .chroma_ac   (blocks_chroma_ac),
      .plane       (blocks_plane),
      .block       (blocks_block),
      .total_luma  (total_luma_flat),
      .total_chroma(total_chroma_flat),
      .left        (left_reg),
      .top         (top_reg),
      .left_avail  (left_avail_reg),
      .top_avail   (top_avail_reg),
      .skip        (state_reg == M_SKIP_UPD),
      .slice_b     (slice_b),
      .intra       (intra_reg),
      .pcm         (pcm_reg),
      .i_nxn       (i_nxn_reg),
      .i16         (i16_reg),
      .direct16    (direct16_reg),
      .t8x8        (t8x8_reg),
      .chroma_pred (chroma_pred_reg),
      .cbp_luma    (cbp_luma_reg),
      .cbp_chroma  (cbp_chroma_reg),
      .nc          (block_nc),
      .right_edge  (upd_right),
      .bottom_edge (upd_bottom)
  );

  ez_cavlc_dec_resid u_resid (
      .clk         (clk),
      .aresetn     (aresetn),
      .kill        (kill),
      .mb_start    (state_reg == M_MB_RSP && rsp_valid),
      .go          (state_reg == M_QP_DELTA && window_ok && !ue_fail && se_qp_range),
      .active      (state_reg == M_BLOCK),
      .chroma      (chroma_coded),
      .chroma_422  (chroma_422),
      .chroma_444  (chroma_444),
      .depth_luma  (depth_luma_reg),
      .depth_chroma(depth_chroma_reg),
      .wide        (wide_reg),
      .i16         (i16_reg),
      .t8x8        (t8x8_reg),
      .cbp_luma    (cbp_luma_reg),
      .cbp_chroma  (cbp_chroma_reg),
      .nc          (block_nc),
      .chroma_ac   (blocks_chroma_ac),
      .plane       (blocks_plane),
      .block       (blocks_block),
      .total_luma  (total_luma_flat),
      .total_chroma(total_chroma_flat),
      .window      (window),
      .window_ok   (window_ok),
      .take_len    (resid_take),
      .busy        (resid_busy),
      .emitting    (resid_emitting),
      .emitted     (resid_emitted),
      .error       (blocks_error),
      .error_len   (blocks_error_len),
      .finished    (blocks_finished),
      .beat_valid  (resid_beat_valid),
      .beat_ready  (out_free),
      .beat_data   (resid_beat_data)
  );

  // ELEMENT LENGTHS
  reg [6:0] take;
  always @(*) begin
    take = 7'd0;
    if (window_ok && !kill) begin
      case (state_reg)
        M_RUN, M_MB_TYPE, M_CHROMA_PRED, M_SUB, M_CBP: if (!ue_fail) take = ue_len;
        M_PCM_ALIGN: take = {4'd0, pcm_bits};
        M_PCM_DATA: begin
          if (wide_reg) begin
            if (!count_reg[0] || out_free) take = pcm_wide_take;
          end else if (count_reg[1:0] != 2'd3 || out_free) take = 7'd32;
        end
        M_T8X8_INTRA, M_T8X8, M_FIELD: take = 7'd1;
        M_PRED: take = window[63] ? 7'd1 : 7'd4;
        M_REF: if (ref_coded && (ref_by_bit || !ue_fail)) take = ref_len;
        M_MVD: begin
          if (part_uses_list && !ue_fail && (!comp_reg || pair_reg != 2'd3 || out_free))
            take = ue_len;
        end
        M_QP_DELTA: if (!ue_fail) take = ue_len;
        default: ;
      endcase
    end
  end
  assign mb_take = take;

  assign req_valid = state_reg == M_SKIP_REQ && mb_addr_reg < pic_size_reg ||
      state_reg == M_MB_REQ && mb_addr_reg < pic_size_reg;
  assign req_mb_addr = mb_addr_reg;
  assign rsp_ready = state_reg == M_SKIP_RSP || state_reg == M_MB_RSP;
  assign upd_valid = state_reg == M_SKIP_UPD || state_reg == M_MB_UPD;
  assign upd_mb_addr = mb_addr_reg;
  assign req_field = field_reg;
  assign req_infer = state_reg == M_SKIP_REQ && (pair_top || held_reg);
  assign upd_field = field_reg;

  // OWN BEATS
  reg own_valid;
  reg [EZ_DATA_W-1:0] own_data;
  reg own_header;
  always @(*) begin
    own_valid  = 1'b0;
    own_data   = {EZ_DATA_W{1'b0}};
    own_header = 1'b0;
    case (state_reg)
      M_SKIP_HDR, M_HELD: begin
        own_valid = !pair_top;
        own_header = 1'b1;
        own_data[EZ_R_MB_ADDR+:EZ_MB_ADDR_W] = {
          mb_addr_reg[EZ_MB_ADDR_W-1:1], mb_addr_reg[0] && !held_reg
        };
        own_data[EZ_R_SKIP] = 1'b1;
        own_data[EZ_R_FIELD] = field_reg;
        own_data[EZ_R_TAG+:4] = EZ_TAG_MB;
        own_data[EZ_DEC_HOLD] = held_reg;
      end
      M_COMMIT: begin
        own_valid = !resid_emitting && (one_after_pos || (stop_known && one_at_pos));
        own_header = 1'b1;
        own_data[EZ_R_MB_ADDR+:EZ_MB_ADDR_W] = mb_addr_reg;
        own_data[EZ_R_MB_TYPE+:6] = mb_type_reg;
        own_data[EZ_R_T8X8] = t8x8_reg;
        own_data[EZ_R_CBP+:6] = {cbp_chroma_reg, cbp_luma_reg} & {6{!i16_reg && !pcm_reg}};
        own_data[EZ_R_QP_DELTA+:7] = qp_delta_reg;
        own_data[EZ_R_CHROMA_PRED+:2] = chroma_pred_reg;
        own_data[EZ_R_PCM_ALIGN+:7] = pcm_align_reg;
        own_data[EZ_R_BLOCKS+:6] = block_count_reg;
        own_data[EZ_R_FIELD] = field_reg;
        own_data[EZ_R_TAG+:4] = EZ_TAG_MB;
      end
      M_INTRA_BEAT: begin
        own_valid = 1'b1;
        own_data[63:0] = pred_reg;
        own_data[EZ_R_TAG+:4] = EZ_TAG_INTRA;
      end
      M_INTER_BEAT: begin
        own_valid = 1'b1;
        own_data[EZ_R_SUB_TYPE+:16] = sub_type_reg;
        own_data[EZ_R_REF_L0+:20] = ref_l0_reg;
        own_data[EZ_R_REF_L1+:20] = ref_l1_reg;
        own_data[EZ_R_TAG+:4] = EZ_TAG_INTER;
      end
      M_MVD_BEAT: begin
        own_valid = 1'b1;
        own_data  = work_beat_reg;
      end
      M_MVD: begin
        own_valid = window_ok && part_uses_list && comp_reg && pair_reg == 2'd3 && !ue_fail;
        own_data = work_beat_reg;
        own_data[112+:16] = se_value;
      end
      M_PCM_DATA: begin
        own_valid = window_ok && (wide_reg ? count_reg[0] : count_reg[1:0] == 2'd3);
        own_data  = wide_reg ? {pcm_wide_word, work_beat_reg[63:0]} : {pcm_word, work_beat_reg[95:0]};
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {EZ_DATA_W{1'b0}};
      out_kind_reg  <= KIND_BODY;
    end else if (out_free) begin
      out_valid_reg <= 1'b0;
      if (resid_beat_valid) begin
        out_valid_reg <= 1'b1;
        out_data_reg  <= resid_beat_data;
        out_kind_reg  <= KIND_BODY;
      end else if (own_valid && !kill) begin
        out_valid_reg <= 1'b1;
        out_data_reg  <= own_data;
        out_kind_reg  <= own_header ? KIND_HEADER : KIND_BODY;
      end
    end
  end

  wire pending = (req_valid && !req_ready) || (upd_valid && !upd_ready);
  // A failure while a top MB is held is reported at the top MB.
  assign mb_addr = {mb_addr_reg[EZ_MB_ADDR_W-1:1], mb_addr_reg[0] && !held_reg};
  assign idle = (state_reg == M_IDLE || state_reg == M_HALT) && !out_valid_reg && !resid_busy;

  // SEQUENCE
  // A failing read waits for the stop bit to tell a syntax error from a
  // truncated slice.
  task automatic fail;
    input [6:0] length;
    begin
      error_len_reg <= length;
      state_reg <= M_ERROR_WAIT;
    end
  endtask

  // Fields and counters of an MB, cleared as its neighbors arrive
  task automatic clear_mb;
    begin
      t8x8_reg <= 1'b0;
      cbp_luma_reg <= 4'd0;
      cbp_chroma_reg <= 2'd0;
      qp_delta_reg <= 7'd0;
      chroma_pred_reg <= 2'd0;
      pcm_align_reg <= 7'd0;
      block_count_reg <= 6'd0;
      pred_reg <= 64'd0;
      sub_type_reg <= 16'd0;
      ref_l0_reg <= 20'd0;
      ref_l1_reg <= 20'd0;
      count_reg <= 5'd0;
      list_reg <= 2'd0;
      part_reg <= 2'd0;
      subpart_reg <= 2'd0;
      comp_reg <= 1'b0;
      mvd_bad_reg <= 1'b0;
      pair_reg <= 2'd0;
      work_beat_reg <= 128'd0;
      pcm_beats_reg <= {PCM_COUNT_W{1'b0}};
    end
  endtask

  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= M_IDLE;
      slice_type_reg <= EZ_SLICE_I;
      mb_addr_reg <= {EZ_MB_ADDR_W{1'b0}};
      pic_size_reg <= {EZ_MB_ADDR_W{1'b0}};
      chroma_reg <= EZ_CHROMA_400;
      depth_luma_reg <= {EZ_DEPTH_W{1'b0}};
      depth_chroma_reg <= {EZ_DEPTH_W{1'b0}};
      wide_reg <= 1'b0;
      qp_half_reg <= 5'd0;
      t8x8_mode_reg <= 1'b0;
      direct8x8_reg <= 1'b0;
      nref0_reg <= 5'd0;
      nref1_reg <= 5'd0;
      mbaff_reg <= 1'b0;
      field_reg <= 1'b0;
      held_reg <= 1'b0;
      phase_reg <= 3'd0;
      run_reg <= 32'd0;
      error_len_reg <= 7'd0;
      left_reg <= {EZ_NBR_W{1'b0}};
      top_reg <= {EZ_NBR_W{1'b0}};
      left_avail_reg <= 1'b0;
      top_avail_reg <= 1'b0;
      mb_type_reg <= 6'd0;
      intra_reg <= 1'b0;
      i_nxn_reg <= 1'b0;
      i16_reg <= 1'b0;
      pcm_reg <= 1'b0;
      direct16_reg <= 1'b0;
      p8x8_reg <= 1'b0;
      ref0_reg <= 1'b0;
      parts_reg <= 3'd1;
      part_pred0_reg <= 2'd0;
      part_pred1_reg <= 2'd0;
      clear_mb;
      slice_end <= 1'b0;
      syntax_error <= 1'b0;
      overrun <= 1'b0;
      trunc <= 1'b0;
    end else begin
      slice_end <= 1'b0;
      if (resid_emitted) block_count_reg <= block_count_reg + 6'd1;
      if (kill) begin
        syntax_error <= 1'b0;
        overrun <= 1'b0;
        trunc <= 1'b0;
        held_reg <= 1'b0;
        if (!pending) state_reg <= M_IDLE;
      end else begin
        case (state_reg)
          M_IDLE: begin
            if (start) begin
              slice_type_reg <= slice_type;
              mb_addr_reg <= first_mb;
              pic_size_reg <= pic_size;
              chroma_reg <= chroma;
              depth_luma_reg <= depth_luma;
              depth_chroma_reg <= depth_chroma;
              wide_reg <= ez_wide_records(chroma, depth_luma, depth_chroma);
              qp_half_reg <= {1'b0, depth_luma, 1'b0} + {2'b00, depth_luma};
              t8x8_mode_reg <= t8x8_mode;
              direct8x8_reg <= direct8x8;
              nref0_reg <= nref0;
              nref1_reg <= nref1;
              mbaff_reg <= mbaff;
              field_reg <= 1'b0;
              held_reg <= 1'b0;
              phase_reg <= bit_phase;
              state_reg <= slice_type != EZ_SLICE_I ? M_RUN : mbaff ? M_FIELD : M_MB_REQ;
            end
          end

          // SKIP RUN
          M_RUN: begin
            if (window_ok) begin
              run_reg <= ue_code;
              if (ue_fail) fail(UE_FAIL_LEN);
              else begin
                state_reg <= M_RUN_CHECK;
              end
            end
          end

          M_RUN_CHECK: begin
            if (one_at_pos) begin
              state_reg <= run_reg != 32'd1 ? M_SKIP_REQ : pair_top ? M_FIELD : M_MB_REQ;
            end else if (stop_known) begin
              trunc <= 1'b1;
              state_reg <= M_HALT;
            end
          end

          M_SKIP_REQ: begin
            if (mb_addr_reg >= pic_size_reg) begin
              overrun   <= 1'b1;
              state_reg <= M_HALT;
            end else if (req_ready) begin
              state_reg <= M_SKIP_RSP;
            end
          end

          M_SKIP_RSP: begin
            if (rsp_valid) begin
              if (pair_top) field_reg <= rsp_inferred_field;
              state_reg <= M_SKIP_UPD;
            end
          end

          M_SKIP_UPD: if (upd_ready) state_reg <= M_SKIP_HDR;

          // The header of a skipped top MB waits for the pair's flag.
          M_SKIP_HDR: begin
            if (held_reg) begin
              if (out_free) held_reg <= 1'b0;
            end else if (pair_top || out_free) begin
              held_reg <= pair_top;
              mb_addr_reg <= mb_addr_reg + 18'd1;
              run_reg <= run_reg - 32'd1;
              state_reg <= run_reg == 32'd2 ? M_MORE : M_SKIP_REQ;
            end
          end

          // In MBAFF the next coded MB starts a pair or follows a skipped
          // top, so it reads mb_field_decoding_flag.
          M_MORE: begin
            if (one_after_pos) state_reg <= mbaff_reg ? M_FIELD : M_MB_REQ;
            else if (stop_known && mbaff_reg && mb_addr_reg[0]) begin
              syntax_error <= 1'b1;
              state_reg <= M_HALT;
            end else if (stop_known) state_reg <= M_END;
          end

          // FIELD DECODING FLAG
          M_FIELD: begin
            if (window_ok) begin
              field_reg <= window[63];
              state_reg <= held_reg ? M_HELD : M_MB_REQ;
            end
          end

          // The record emitter keeps the top MB's header until the bottom
          // MB's header releases it, or drops it if the bottom MB fails.
          M_HELD: if (out_free) state_reg <= M_MB_REQ;

          // MB START
          M_MB_REQ: begin
            if (mb_addr_reg >= pic_size_reg) begin
              overrun   <= 1'b1;
              state_reg <= M_HALT;
            end else if (req_ready) begin
              state_reg <= M_MB_RSP;
            end
          end

          M_MB_RSP: begin
            if (rsp_valid) begin
              left_reg <= rsp_left;
              top_reg <= rsp_top;
              left_avail_reg <= rsp_left_avail;
              top_avail_reg <= rsp_top_avail;
              clear_mb;
              state_reg <= M_MB_TYPE;
            end
          end

          // MB TYPE
          M_MB_TYPE: begin
            if (window_ok) begin
              mb_type_reg <= type_value;
              intra_reg <= type_intra;
              i_nxn_reg <= type_intra && itype == 6'd0;
              i16_reg <= type_intra && itype != 6'd0 && itype != 6'd25;
              pcm_reg <= type_intra && itype == 6'd25;
              direct16_reg <= slice_b && type_value == 6'd0;
              p8x8_reg <= !type_intra && (slice_b ? type_value == 6'd22 : type_value >= 6'd3);
              ref0_reg <= !slice_b && !type_intra && type_value == 6'd4;
              parts_reg <= slice_b ? (type_value <= 6'd3 ? 3'd1 : 3'd2) :
                  (type_value == 6'd0 ? 3'd1 : 3'd2);
              part_pred0_reg <= !slice_b ? PRED_L0 : type_value <= 6'd3 ? type_value[1:0] : b_pred0;
              part_pred1_reg <= !slice_b ? PRED_L0 : b_pred1;
              if (type_intra && itype != 6'd0 && itype != 6'd25) begin
                cbp_luma_reg   <= itype >= 6'd13 ? 4'hf : 4'h0;
                cbp_chroma_reg <= i16_chroma;
              end
              if (ue_fail) fail(UE_FAIL_LEN);
              else if (ue_long || ue_short > type_max) fail(ue_len);
              else if (type_intra && itype == 6'd25) begin
                state_reg <= M_PCM_ALIGN;
              end else if (type_intra && itype == 6'd0) begin
                state_reg <= t8x8_mode_reg ? M_T8X8_INTRA : M_PRED;
              end else if (type_intra) begin
                state_reg <= chroma_coded ? M_CHROMA_PRED : M_QP_DELTA;
              end else if (slice_b && type_value == 6'd0) begin
                state_reg <= M_CBP;
              end else if (slice_b ? type_value == 6'd22 : type_value >= 6'd3) begin
                state_reg <= M_SUB;
              end else begin
                state_reg <= M_REF;
              end
            end
          end

          // I_PCM
          M_PCM_ALIGN: begin
            if (window_ok) begin
              pcm_align_reg <= window[63:57] & pcm_mask;
              state_reg <= M_PCM_DATA;
            end
          end

          M_PCM_DATA: begin
            if (take != 7'd0) begin
              work_beat_reg[32*count_reg[1:0]+:32] <= pcm_word;
              if (wide_reg) work_beat_reg[63:0] <= pcm_wide_word;
              count_reg <= count_reg + 5'd1;
              if (wide_reg ? count_reg[0] : count_reg[1:0] == 2'd3) begin
                pcm_beats_reg <= pcm_beats_reg + 1'b1;
                if (pcm_beats_reg == pcm_total - 1'b1) state_reg <= M_MB_UPD;
              end
            end
          end

          // INTRA PREDICTION
          M_T8X8_INTRA: begin
            if (window_ok) begin
              t8x8_reg  <= window[63];
              state_reg <= M_PRED;
            end
          end

          M_PRED: begin
            if (window_ok) begin
              pred_reg[4*count_reg[3:0]+:4] <= window[63] ? 4'b1000 : {1'b0, window[62:60]};
              count_reg <= count_reg + 5'd1;
              if (count_reg == (t8x8_reg ? 5'd3 : 5'd15)) state_reg <= M_INTRA_BEAT;
            end
          end

          M_INTRA_BEAT: if (out_free) state_reg <= chroma_coded ? M_CHROMA_PRED : M_CBP;

          M_CHROMA_PRED: begin
            if (window_ok) begin
              chroma_pred_reg <= ue_short[1:0];
              if (ue_fail) fail(UE_FAIL_LEN);
              else if (ue_long || ue_short > 6'd3) fail(ue_len);
              else begin
                state_reg <= i16_reg ? M_QP_DELTA : M_CBP;
              end
            end
          end

          // INTER PREDICTION
          M_SUB: begin
            if (window_ok) begin
              sub_type_reg[4*count_reg[1:0]+:4] <= ue_short[3:0];
              count_reg <= count_reg + 5'd1;
              if (ue_fail) fail(UE_FAIL_LEN);
              else if (ue_long || ue_short > (slice_b ? 6'd12 : 6'd3)) fail(ue_len);
              else if (count_reg[1:0] == 2'd3) begin
                state_reg <= M_REF;
              end
            end
          end

          M_REF: begin
            if (window_ok) begin
              if (ref_coded && !ref_by_bit && ue_fail) fail(UE_FAIL_LEN);
              else if (ref_coded && (ref_long || ref_value > ref_max)) fail(ref_len);
              else begin
                if (ref_coded && list_reg[0]) ref_l1_reg[5*part_reg+:5] <= ref_value[4:0];
                if (ref_coded && !list_reg[0]) ref_l0_reg[5*part_reg+:5] <= ref_value[4:0];
                part_reg <= part_reg + 2'd1;
                if (part_last) begin
                  part_reg <= 2'd0;
                  list_reg <= list_reg + 2'd1;
                  if (list_reg[0]) state_reg <= M_INTER_BEAT;
                end
              end
            end
          end

          M_INTER_BEAT: begin
            if (out_free) begin
              list_reg  <= 2'd0;
              part_reg  <= 2'd0;
              state_reg <= M_MVD;
            end
          end

          M_MVD: begin
            if (window_ok) begin
              if (!part_uses_list) begin
                part_reg <= part_reg + 2'd1;
                if (part_last) begin
                  part_reg <= 2'd0;
                  list_reg <= list_reg + 2'd1;
                  if (list_reg[0]) begin
                    state_reg <= pair_reg != 2'd0 ? M_MVD_BEAT : M_CBP;
                  end
                end
              end else if (ue_fail) fail(UE_FAIL_LEN);
              else if (comp_reg && (mvd_bad_reg || !se_mvd_range)) fail(ue_len);
              else if (take != 7'd0) begin
                work_beat_reg[32*pair_reg+16*comp_reg+:16] <= se_value;
                comp_reg <= !comp_reg;
                if (!comp_reg) mvd_bad_reg <= !se_mvd_range;
                if (comp_reg) begin
                  pair_reg <= pair_reg + 2'd1;
                  if (pair_reg == 2'd3) work_beat_reg <= 128'd0;
                  subpart_reg <= subpart_reg + 2'd1;
                  if ({1'b0, subpart_reg} == (p8x8_reg ? sub_parts : 3'd1) - 3'd1) begin
                    subpart_reg <= 2'd0;
                    part_reg <= part_reg + 2'd1;
                    if (part_last) begin
                      part_reg <= 2'd0;
                      list_reg <= list_reg + 2'd1;
                      if (list_reg[0]) begin
                        state_reg <= pair_reg != 2'd3 ? M_MVD_BEAT : M_CBP;
                      end
                    end
                  end
                end
              end
            end
          end

          M_MVD_BEAT: begin
            if (out_free) begin
              work_beat_reg <= 128'd0;
              pair_reg <= 2'd0;
              state_reg <= M_CBP;
            end
          end

          // CODED BLOCK PATTERN AND TRANSFORM SIZE
          M_CBP: begin
            if (window_ok) begin
              cbp_luma_reg   <= cbp_value[3:0];
              cbp_chroma_reg <= cbp_value[5:4];
              if (ue_fail) fail(UE_FAIL_LEN);
              else if (ue_long || ue_short >= cbp_limit) fail(ue_len);
              else begin
                state_reg <= M_CBP_NEXT;
              end
            end
          end

          M_CBP_NEXT: begin
            if (t8x8_coded) state_reg <= M_T8X8;
            else if (cbp_luma_reg != 4'd0 || cbp_chroma_reg != 2'd0) state_reg <= M_QP_DELTA;
            else state_reg <= M_MB_UPD;
          end

          M_T8X8: begin
            if (window_ok) begin
              t8x8_reg  <= window[63];
              state_reg <= M_QP_DELTA;
            end
          end

          M_QP_DELTA: begin
            if (window_ok) begin
              qp_delta_reg <= se_value[6:0];
              if (ue_fail) fail(UE_FAIL_LEN);
              else if (!se_qp_range) fail(ue_len);
              else begin
                state_reg <= M_BLOCK;
              end
            end
          end

          // RESIDUAL
          M_BLOCK: begin
            if (blocks_error) fail(blocks_error_len);
            if (blocks_finished) state_reg <= M_MB_UPD;
          end

          // MB END
          M_MB_UPD: if (upd_ready) state_reg <= M_COMMIT;

          // The header waits for the beats of the MB's last block.
          M_COMMIT: begin
            if (!resid_emitting && (one_after_pos || stop_known)) begin
              if (!one_at_pos) begin
                trunc <= 1'b1;
                state_reg <= M_HALT;
              end else if (out_free) begin
                mb_addr_reg <= mb_addr_reg + 18'd1;
                held_reg <= 1'b0;
                if (!one_after_pos && pair_top) begin
                  syntax_error <= 1'b1;
                  state_reg <= M_HALT;
                end else if (!one_after_pos) state_reg <= M_END;
                else if (!slice_i) state_reg <= M_RUN;
                else state_reg <= mbaff_reg && mb_addr_reg[0] ? M_FIELD : M_MB_REQ;
              end
            end
          end

          M_END: begin
            if (!out_valid_reg) begin
              slice_end <= 1'b1;
              state_reg <= M_IDLE;
            end
          end

          // ERRORS
          M_ERROR_WAIT: begin
            if (error_settled_reg && one_at_error) begin
              syntax_error <= 1'b1;
              state_reg <= M_HALT;
            end else if (error_settled_reg && stop_known) begin
              trunc <= 1'b1;
              state_reg <= M_HALT;
            end
          end

          M_HALT: ;

          default: state_reg <= M_IDLE;
        endcase
      end
    end
  end

  // A field picture decodes as a progressive frame over its own MB grid,
  // and nC needs neither the interpretation nor the neighbor pairs' flags.
  wire unused_pair = &{1'b0, field_pic, rsp_field, rsp_left_pair_field, rsp_top_pair_field};

endmodule
