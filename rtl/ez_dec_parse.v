// Macroblock syntax parser of the CABAC decoder.
module ez_dec_parse (
    clk,
    aresetn,
    kill,
    start,
    first_mb,
    pic_size,
    chroma,
    t8x8_mode,
    slice_type,
    direct8x8,
    nref0,
    nref1,
    eng_valid,
    eng_ready,
    eng_kind,
    eng_ctx,
    eng_len,
    pair_valid,
    pair_bypass,
    pair_ctx0,
    pair_ctx1,
    pair_done,
    pair_bin,
    local_a,
    local_state_a,
    local_b,
    local_state_b0,
    local_state_b1,
    new_state_a,
    new_state_b,
    dec_state,
    wr_en,
    wr_addr0,
    wr_data0,
    wr_addr1,
    wr_data1,
    eng_bin,
    eng_bank_bin,
    eng_raw,
    bit_phase,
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
    beat_valid,
    beat_ready,
    beat_data,
    beat_kind,
    mb_addr,
    idle,
    slice_end,
    syntax_error,
    overrun
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire kill;
  input wire start;
  input wire [EZ_MB_ADDR_W-1:0] first_mb;
  input wire [EZ_MB_ADDR_W-1:0] pic_size;
  input wire chroma;
  input wire t8x8_mode;
  input wire [1:0] slice_type;
  input wire direct8x8;  // direct_8x8_inference_flag
  input wire [4:0] nref0;  // num_ref_idx_l0_active_minus1
  input wire [4:0] nref1;
  output reg eng_valid;
  input wire eng_ready;
  output reg [2:0] eng_kind;
  output reg [EZ_CTX_IDX_W-1:0] eng_ctx;
  output reg [5:0] eng_len;
  output reg [1:0] pair_valid;
  output reg [1:0] pair_bypass;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx0;
  output reg [EZ_CTX_IDX_W-1:0] pair_ctx1;
  input wire pair_done;
  input wire pair_bin;
  output reg local_a;
  output reg [EZ_CTX_STATE_W-1:0] local_state_a;
  output reg local_b;
  output reg [EZ_CTX_STATE_W-1:0] local_state_b0;
  output reg [EZ_CTX_STATE_W-1:0] local_state_b1;
  input wire [EZ_CTX_STATE_W-1:0] new_state_a;
  input wire [EZ_CTX_STATE_W-1:0] new_state_b;
  input wire [EZ_CTX_BANK_W-1:0] dec_state;
  input wire [1:0] wr_en;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr0;
  input wire [EZ_CTX_STATE_W-1:0] wr_data0;
  input wire [EZ_CTX_IDX_W-1:0] wr_addr1;
  input wire [EZ_CTX_STATE_W-1:0] wr_data1;
  input wire eng_bin;
  input wire eng_bank_bin;
  input wire [31:0] eng_raw;
  input wire [2:0] bit_phase;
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
  output reg beat_valid;
  input wire beat_ready;
  output reg [EZ_DATA_W-1:0] beat_data;
  output reg [1:0] beat_kind;
  output wire [EZ_MB_ADDR_W-1:0] mb_addr;
  output wire idle;
  output reg slice_end;
  output reg syntax_error;
  output reg overrun;

  localparam [2:0] EZ_BAD_REGULAR = 3'd0;
  localparam [2:0] EZ_BAD_TERMINATE = 3'd2;
  localparam [2:0] EZ_BAD_INIT = 3'd3;
  localparam [2:0] EZ_BAD_RAW = 3'd4;

  localparam [1:0] KIND_BODY = 2'd0;
  localparam [1:0] KIND_HEADER = 2'd1;

  localparam [4:0] P_IDLE = 5'd0;
  localparam [4:0] P_ENGINE_INIT = 5'd1;
  localparam [4:0] P_NBR_REQ = 5'd2;
  localparam [4:0] P_NBR_RSP = 5'd3;
  localparam [4:0] P_MB_TYPE = 5'd4;
  localparam [4:0] P_PCM_ALIGN = 5'd5;
  localparam [4:0] P_PCM_DATA = 5'd6;
  localparam [4:0] P_PCM_INIT = 5'd7;
  localparam [4:0] P_T8X8 = 5'd8;
  localparam [4:0] P_PRED_FLAG = 5'd9;
  localparam [4:0] P_PRED_REM = 5'd10;
  localparam [4:0] P_INTRA_BEAT = 5'd11;
  localparam [4:0] P_CHROMA_PRED = 5'd12;
  localparam [4:0] P_CBP_LUMA = 5'd13;
  localparam [4:0] P_CBP_CHROMA = 5'd14;
  localparam [4:0] P_QP_DELTA = 5'd15;
  localparam [4:0] P_RESID = 5'd16;
  localparam [4:0] P_MB_END = 5'd18;
  localparam [4:0] P_END_OF_SLICE = 5'd19;
  localparam [4:0] P_HALT = 5'd20;
  localparam [4:0] P_MB_COMMIT = 5'd21;
  localparam [4:0] P_SKIP = 5'd22;
  localparam [4:0] P_TYPE_PREFIX = 5'd23;
  localparam [4:0] P_INTER = 5'd24;

  localparam [5:0] MB_I_NXN = 6'd0;
  localparam [5:0] MB_I_PCM = 6'd25;
  localparam [6:0] QP_DELTA_MAX_BINS = 7'd52;
  localparam [6:0] QP_DELTA_PLUS_26 = 7'd51;
  localparam [5:0] MB_B_DIRECT = 6'd0;

  // SLICE STATE
  reg [4:0] state_reg;
  reg [EZ_MB_ADDR_W-1:0] mb_addr_reg;
  reg [EZ_MB_ADDR_W-1:0] pic_size_reg;
  reg chroma_reg;
  reg t8x8_mode_reg;
  reg prev_qp_nz_reg;
  reg [1:0] slice_type_reg;
  reg direct8x8_reg;
  reg [4:0] nref0_reg;
  reg [4:0] nref1_reg;

  // NEIGHBORS
  reg [EZ_NBR_W-1:0] left_reg;
  reg [EZ_NBR_W-1:0] top_reg;
  reg left_avail_reg;
  reg top_avail_reg;

  // MACROBLOCK FIELDS
  reg [5:0] mb_type_reg;  // the I type of an intra MB, else the inter type
  reg mb_intra_reg;
  reg mb_skip_reg;
  reg [3:0] type_code_reg;  // P and B mb_type prefix bins, the last in bit 0
  reg t8x8_reg;
  reg [3:0] cbp_luma_reg;
  reg [1:0] cbp_chroma_reg;
  reg [6:0] qp_delta_reg;
  reg [1:0] chroma_pred_reg;
  reg [6:0] pcm_align_reg;
  reg [63:0] pred_reg;

  // ELEMENT STATE
  reg [6:0] bin_index_reg;
  reg [4:0] block_reg;
  reg [1:0] rem_reg;
  reg [1:0] word_reg;
  reg [127:0] pcm_beat_reg;
  reg pcm_full_reg;
  reg [4:0] pcm_count_reg;
  reg end_of_slice_reg;

  wire slice_i = slice_type_reg == EZ_SLICE_I;
  wire slice_b = slice_type_reg == EZ_SLICE_B;
  wire is_i16 = mb_intra_reg && mb_type_reg != MB_I_NXN && mb_type_reg != MB_I_PCM;
  wire is_pcm = mb_intra_reg && mb_type_reg == MB_I_PCM;
  wire is_nxn = mb_intra_reg && mb_type_reg == MB_I_NXN;
  wire is_direct16 = !mb_intra_reg && !mb_skip_reg && slice_b && mb_type_reg == MB_B_DIRECT;
  wire inter_pred = !mb_intra_reg && !mb_skip_reg && !is_direct16;
  wire [5:0] intra_base = slice_i ? 6'd0 : slice_b ? 6'd23 : 6'd5;

  // RESIDUAL OF THE MB
  wire resid_start;
  wire resid_eng_valid;
  wire [2:0] resid_eng_kind;
  wire [EZ_CTX_IDX_W-1:0] resid_eng_ctx;
  wire [1:0] resid_pair_valid;
  wire [1:0] resid_pair_bypass;
  wire [EZ_CTX_IDX_W-1:0] resid_pair_ctx0;
  wire [EZ_CTX_IDX_W-1:0] resid_pair_ctx1;
  wire resid_local_a;
  wire resid_local_b;
  wire [EZ_CTX_STATE_W-1:0] resid_state_a;
  wire [EZ_CTX_STATE_W-1:0] resid_state_b0;
  wire [EZ_CTX_STATE_W-1:0] resid_state_b1;
  wire resid_beat_valid;
  wire [EZ_DATA_W-1:0] resid_beat_data;
  wire resid_busy;
  wire resid_emitting;
  wire resid_done;
  wire resid_error;
  wire [5:0] block_count;
  wire cbf_dc;
  wire [15:0] cbf_luma;
  wire [1:0] cbf_chroma_dc;
  wire [7:0] cbf_chroma_ac;
  wire [16*EZ_N_TC_W-1:0] total_luma;
  wire [8*EZ_N_TC_W-1:0] total_chroma;

  ez_dec_mb_resid u_mb_resid (
      .clk           (clk),
      .aresetn       (aresetn),
      .kill          (kill),
      .clear         (state_reg == P_NBR_RSP && rsp_valid),
      .start         (resid_start),
      .mb_intra      (mb_intra_reg),
      .is_i16        (is_i16),
      .t8x8          (t8x8_reg),
      .chroma        (chroma_reg),
      .cbp_luma      (cbp_luma_reg),
      .cbp_chroma    (cbp_chroma_reg),
      .left_avail    (left_avail_reg),
      .top_avail     (top_avail_reg),
      .left_edge     (left_reg),
      .top_edge      (top_reg),
      .eng_valid     (resid_eng_valid),
      .eng_ready     (eng_ready),
      .eng_kind      (resid_eng_kind),
      .eng_ctx       (resid_eng_ctx),
      .pair_valid    (resid_pair_valid),
      .pair_bypass   (resid_pair_bypass),
      .pair_ctx0     (resid_pair_ctx0),
      .pair_ctx1     (resid_pair_ctx1),
      .eng_bin       (eng_bin),
      .pair_done     (pair_done),
      .pair_bin      (pair_bin),
      .local_a       (resid_local_a),
      .local_state_a (resid_state_a),
      .local_b       (resid_local_b),
      .local_state_b0(resid_state_b0),
      .local_state_b1(resid_state_b1),
      .new_state_a   (new_state_a),
      .new_state_b   (new_state_b),
      .dec_state     (dec_state),
      .wr_en         (wr_en),
      .wr_addr0      (wr_addr0),
      .wr_data0      (wr_data0),
      .wr_addr1      (wr_addr1),
      .wr_data1      (wr_data1),
      .beat_valid    (resid_beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (resid_beat_data),
      .busy          (resid_busy),
      .emitting      (resid_emitting),
      .done          (resid_done),
      .error         (resid_error),
      .block_count   (block_count),
      .cbf_dc        (cbf_dc),
      .cbf_luma      (cbf_luma),
      .cbf_chroma_dc (cbf_chroma_dc),
      .cbf_chroma_ac (cbf_chroma_ac),
      .total_luma    (total_luma),
      .total_chroma  (total_chroma)
  );

  wire [                 4:0] luma_blocks = t8x8_reg ? 5'd4 : 5'd16;

  // INTER PREDICTION UNIT
  wire                        inter_start;
  reg                         inter_start_reg;
  reg  [                 5:0] inter_type_reg;
  wire [                 7:0] type_done;
  wire                        inter_eng_valid;
  wire [                 2:0] inter_eng_kind;
  wire [    EZ_CTX_IDX_W-1:0] inter_eng_ctx;
  wire [                 1:0] inter_pair_valid;
  wire [                 1:0] inter_pair_bypass;
  wire [    EZ_CTX_IDX_W-1:0] inter_pair_ctx0;
  wire [    EZ_CTX_IDX_W-1:0] inter_pair_ctx1;
  wire [  EZ_CTX_STATE_W-1:0] inter_state_a;
  wire [  EZ_CTX_STATE_W-1:0] inter_state_b0;
  wire [  EZ_CTX_STATE_W-1:0] inter_state_b1;
  wire                        inter_beat_valid;
  wire [       EZ_DATA_W-1:0] inter_beat_data;
  wire                        inter_busy;
  wire                        inter_error;
  wire                        inter_no_small;
  wire [                 3:0] inter_right_ref;
  wire [                 3:0] inter_bottom_ref;
  wire [4*2*2*EZ_N_MVD_W-1:0] inter_right_mvd;
  wire [4*2*2*EZ_N_MVD_W-1:0] inter_bottom_mvd;

  ez_dec_inter u_inter (
      .clk           (clk),
      .aresetn       (aresetn),
      .kill          (kill),
      .start         (inter_start_reg),
      .slice_b       (slice_b),
      .direct_8x8    (direct8x8_reg),
      .mb_type       (inter_type_reg),
      .nref0         (nref0_reg),
      .nref1         (nref1_reg),
      .eng_valid     (inter_eng_valid),
      .eng_ready     (eng_ready),
      .eng_kind      (inter_eng_kind),
      .eng_ctx       (inter_eng_ctx),
      .pair_valid    (inter_pair_valid),
      .pair_bypass   (inter_pair_bypass),
      .pair_ctx0     (inter_pair_ctx0),
      .pair_ctx1     (inter_pair_ctx1),
      .local_state_a (inter_state_a),
      .local_state_b0(inter_state_b0),
      .local_state_b1(inter_state_b1),
      .new_state_a   (new_state_a),
      .new_state_b   (new_state_b),
      .eng_bin       (eng_bin),
      .pair_done     (pair_done),
      .pair_bin      (pair_bin),
      .dec_state     (dec_state),
      .wr_en         (wr_en),
      .wr_addr0      (wr_addr0),
      .wr_data0      (wr_data0),
      .wr_addr1      (wr_addr1),
      .wr_data1      (wr_data1),
      .left_avail    (left_avail_reg),
      .top_avail     (top_avail_reg),
      .left_ref      (left_reg[EZ_N_REF_GT0_L0+:4]),
      .top_ref       (top_reg[EZ_N_REF_GT0_L0+:4]),
      .left_mvd      (left_reg[EZ_N_MVD+:4*2*2*EZ_N_MVD_W]),
      .top_mvd       (top_reg[EZ_N_MVD+:4*2*2*EZ_N_MVD_W]),
      .beat_valid    (inter_beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (inter_beat_data),
      .busy          (inter_busy),
      .error         (inter_error),
      .no_small      (inter_no_small),
      .right_ref     (inter_right_ref),
      .bottom_ref    (inter_bottom_ref),
      .right_mvd     (inter_right_mvd),
      .bottom_mvd    (inter_bottom_mvd)
  );

  // SKIP FLAG AND MB_TYPE PREFIX
  wire [EZ_CTX_IDX_W-1:0] skip_ctx;
  wire [EZ_CTX_STATE_W-1:0] skip_state;
  wire [EZ_CTX_IDX_W-1:0] type_first_ctx;
  wire [EZ_CTX_IDX_W-1:0] prefix_ctx;
  wire [1:0] type_pair_valid;
  wire [EZ_CTX_IDX_W-1:0] type_pair_ctx0;
  wire [EZ_CTX_IDX_W-1:0] type_pair_ctx1;
  wire [EZ_CTX_STATE_W-1:0] type_state_a;
  wire [EZ_CTX_STATE_W-1:0] type_state_b0;
  wire [EZ_CTX_STATE_W-1:0] type_state_b1;
  wire [7:0] prefix_step;
  wire [7:0] pair_step;
  wire [7:0] skip_step;
  wire type_local = state_reg == P_TYPE_PREFIX && bin_index_reg != 7'd0;
  wire type_fire;
  wire type_paired;

  ez_dec_mb_type u_mb_type (
      .clk        (clk),
      .load       (state_reg == P_NBR_RSP),
      .slice_b    (slice_b),
      .left_avail (left_avail_reg),
      .top_avail  (top_avail_reg),
      .left_edge  (left_reg),
      .top_edge   (top_reg),
      .bin_index  (bin_index_reg[2:0]),
      .code       (type_code_reg),
      .from_window(type_local),
      .fire       (type_fire),
      .paired     (type_paired),
      .eng_bin    (eng_bin),
      .pair_bin   (pair_bin),
      .new_state_a(new_state_a),
      .new_state_b(new_state_b),
      .dec_state  (dec_state),
      .wr_en      (wr_en),
      .wr_addr0   (wr_addr0),
      .wr_data0   (wr_data0),
      .wr_addr1   (wr_addr1),
      .wr_data1   (wr_data1),
      .skip_ctx   (skip_ctx),
      .skip_state (skip_state),
      .first_ctx  (type_first_ctx),
      .prefix_ctx (prefix_ctx),
      .pair_valid (type_pair_valid),
      .pair_ctx0  (type_pair_ctx0),
      .pair_ctx1  (type_pair_ctx1),
      .state_a    (type_state_a),
      .state_b0   (type_state_b0),
      .state_b1   (type_state_b1),
      .prefix_step(prefix_step),
      .pair_step  (pair_step),
      .skip_step  (skip_step)
  );

  // WINDOW STATES FOR THE ENGINE
  always @(*) begin
    local_a = 1'b0;
    local_b = 1'b0;
    local_state_a = resid_state_a;
    local_state_b0 = resid_state_b0;
    local_state_b1 = resid_state_b1;
    case (state_reg)
      P_RESID: begin
        local_a = resid_local_a;
        local_b = resid_local_b;
      end
      P_SKIP: begin
        local_a = 1'b1;
        local_state_a = skip_state;
      end
      P_TYPE_PREFIX: begin
        local_a = type_local;
        local_b = type_local;
        local_state_a = type_state_a;
        local_state_b0 = type_state_b0;
        local_state_b1 = type_state_b1;
      end
      P_INTER: begin
        local_a = 1'b1;
        local_b = 1'b1;
        local_state_a = inter_state_a;
        local_state_b0 = inter_state_b0;
        local_state_b1 = inter_state_b1;
      end
      default: ;
    endcase
  end
  // SYNTAX ELEMENT CONTEXTS
  wire [3:0] left_cbp = left_reg[EZ_N_CBP_LUMA+:4];
  wire [3:0] top_cbp = top_reg[EZ_N_CBP_LUMA+:4];
  wire mb_type_a = left_avail_reg && !left_reg[EZ_N_I_NXN];
  wire mb_type_b = top_avail_reg && !top_reg[EZ_N_I_NXN];
  wire t8x8_a = left_avail_reg && left_reg[EZ_N_T8X8];
  wire t8x8_b = top_avail_reg && top_reg[EZ_N_T8X8];
  wire cpm_a = left_avail_reg && left_reg[EZ_N_CHROMA_PRED_NZ];
  wire cpm_b = top_avail_reg && top_reg[EZ_N_CHROMA_PRED_NZ];
  wire [1:0] b8 = bin_index_reg[1:0];
  wire       cbp_a = b8[0] ? !cbp_luma_reg[{b8[1], 1'b0}] :
      (left_avail_reg && !left_reg[EZ_N_PCM] && !left_cbp[{b8[1], 1'b1}]);
  wire       cbp_b = b8[1] ? !cbp_luma_reg[{1'b0, b8[0]}] :
      (top_avail_reg && !top_reg[EZ_N_PCM] && !top_cbp[{1'b1, b8[0]}]);
  wire [1:0] left_chroma = left_reg[EZ_N_CBP_CHROMA+:2];
  wire [1:0] top_chroma = top_reg[EZ_N_CBP_CHROMA+:2];
  wire chroma0_a = left_avail_reg && (left_reg[EZ_N_PCM] || left_chroma != 2'd0);
  wire chroma0_b = top_avail_reg && (top_reg[EZ_N_PCM] || top_chroma != 2'd0);
  wire chroma1_a = left_avail_reg && (left_reg[EZ_N_PCM] || left_chroma == 2'd2);
  wire chroma1_b = top_avail_reg && (top_reg[EZ_N_PCM] || top_chroma == 2'd2);
  wire [2:0] align_bits = 3'd0 - bit_phase;

  // MB_TYPE SUFFIX OF INTRA TYPES IN P AND B SLICES
  wire [8:0] suffix_base = slice_b ? 9'd32 : 9'd17;
  wire [3:0] type_code = {type_code_reg[2:0], eng_bin};



  // ENGINE REQUEST
  always @(*) begin
    eng_valid = 1'b0;
    eng_kind = EZ_BAD_REGULAR;
    eng_ctx = 9'd0;
    eng_len = 6'd32;
    pair_valid = 2'b00;
    pair_bypass = resid_pair_bypass;
    pair_ctx0 = resid_pair_ctx0;
    pair_ctx1 = resid_pair_ctx1;
    case (state_reg)
      P_ENGINE_INIT, P_PCM_INIT: begin
        eng_valid = 1'b1;
        eng_kind  = EZ_BAD_INIT;
      end
      P_MB_TYPE: begin
        eng_valid = 1'b1;
        case (bin_index_reg[2:0])
          3'd0: eng_ctx = slice_i ? 9'd3 + {7'd0, mb_type_a} + {7'd0, mb_type_b} : suffix_base;
          3'd1: eng_kind = EZ_BAD_TERMINATE;
          3'd2: eng_ctx = slice_i ? 9'd6 : suffix_base + 9'd1;
          3'd3: eng_ctx = slice_i ? 9'd7 : suffix_base + 9'd2;
          3'd4: eng_ctx = slice_i ? 9'd8 : suffix_base + 9'd2;
          3'd5: eng_ctx = slice_i ? 9'd9 : suffix_base + 9'd3;
          default: eng_ctx = slice_i ? 9'd10 : suffix_base + 9'd3;
        endcase
      end
      P_SKIP: begin
        eng_valid  = 1'b1;
        eng_ctx    = skip_ctx;
        pair_valid = 2'b01;
        pair_bypass = 2'b00;
        pair_ctx0  = type_first_ctx;
        pair_ctx1  = type_first_ctx;
      end
      P_TYPE_PREFIX: begin
        eng_valid   = 1'b1;
        eng_ctx     = prefix_ctx;
        pair_valid  = type_pair_valid;
        pair_bypass = 2'b00;
        pair_ctx0   = type_pair_ctx0;
        pair_ctx1   = type_pair_ctx1;
      end
      P_INTER: begin
        eng_valid = inter_eng_valid;
        eng_kind = inter_eng_kind;
        eng_ctx = inter_eng_ctx;
        pair_valid = inter_pair_valid;
        pair_bypass = inter_pair_bypass;
        pair_ctx0 = inter_pair_ctx0;
        pair_ctx1 = inter_pair_ctx1;
      end
      P_PCM_ALIGN: begin
        eng_valid = align_bits != 3'd0;
        eng_kind  = EZ_BAD_RAW;
        eng_len   = {3'd0, align_bits};
      end
      P_PCM_DATA: begin
        eng_valid = !pcm_full_reg;
        eng_kind  = EZ_BAD_RAW;
      end
      P_T8X8: begin
        eng_valid = 1'b1;
        eng_ctx   = 9'd399 + {8'd0, t8x8_a} + {8'd0, t8x8_b};
      end
      P_PRED_FLAG: begin
        eng_valid = 1'b1;
        eng_ctx   = 9'd68;
      end
      P_PRED_REM: begin
        eng_valid = 1'b1;
        eng_ctx   = 9'd69;
      end
      P_CHROMA_PRED: begin
        eng_valid = 1'b1;
        eng_ctx   = (bin_index_reg == 7'd0) ? 9'd64 + {8'd0, cpm_a} + {8'd0, cpm_b} : 9'd67;
      end
      P_CBP_LUMA: begin
        eng_valid = 1'b1;
        eng_ctx   = 9'd73 + {8'd0, cbp_a} + {7'd0, cbp_b, 1'b0};
      end
      P_CBP_CHROMA: begin
        eng_valid = 1'b1;
        eng_ctx = (bin_index_reg == 7'd0) ? 9'd77 + {8'd0, chroma0_a} + {7'd0, chroma0_b, 1'b0} :
            9'd81 + {8'd0, chroma1_a} + {7'd0, chroma1_b, 1'b0};
      end
      P_QP_DELTA: begin
        eng_valid = 1'b1;
        eng_ctx = (bin_index_reg == 7'd0) ? 9'd60 + {8'd0, prev_qp_nz_reg} :
            ((bin_index_reg == 7'd1) ? 9'd62 : 9'd63);
      end
      P_RESID: begin
        eng_valid = resid_eng_valid;
        pair_valid = resid_pair_valid;
        eng_kind = resid_eng_kind;
        eng_ctx = resid_eng_ctx;
      end
      P_END_OF_SLICE: begin
        eng_valid = 1'b1;
        eng_kind  = EZ_BAD_TERMINATE;
      end
      default: ;
    endcase
  end

  wire fire = eng_valid & eng_ready & ~kill;

  // An MB with a residual starts it as its mb_qp_delta ends.
  assign resid_start = state_reg == P_QP_DELTA && fire && !eng_bank_bin &&
      bin_index_reg != QP_DELTA_PLUS_26;

  wire paired = fire & pair_done;
  wire inter_t8x8 = !mb_intra_reg && t8x8_mode_reg && (is_direct16 ? direct8x8_reg : inter_no_small);

  // An inter MB with prediction syntax starts the inter unit as its mb_type ends.
  // A paired prefix bin ends the string only where the first did not.
  wire [7:0] prefix_final = (paired && !prefix_step[7]) ? pair_step : prefix_step;
  assign type_fire   = fire;
  assign type_paired = paired;
  assign type_done   = (state_reg == P_SKIP) ? skip_step : prefix_final;
  wire skip_direct = slice_b && !skip_step[6] && skip_step[5:0] == MB_B_DIRECT;
  wire prefix_direct = slice_b && !prefix_final[6] && prefix_final[5:0] == MB_B_DIRECT;
  wire done_direct = (state_reg == P_SKIP) ? skip_direct : prefix_direct;
  assign inter_start = fire && ((state_reg == P_SKIP && !eng_bin && paired) ||
      state_reg == P_TYPE_PREFIX) && type_done[7] && !type_done[6] && !done_direct;

  // The inter unit starts a cycle after the mb_type ends, which keeps the bin
  // off the load of its context window and the clear of its mvd store.
  always @(posedge clk) begin
    if (!aresetn || kill) inter_start_reg <= 1'b0;
    else inter_start_reg <= inter_start;
  end

  always @(posedge clk) begin
    if (!aresetn) inter_type_reg <= 6'd0;
    else if (inter_start) inter_type_reg <= type_done[5:0];
  end


  // NEIGHBOR EDGES OF THIS MB
  ez_dec_edge u_edge (
      .mb_skip         (mb_skip_reg),
      .mb_intra        (mb_intra_reg),
      .b_skip_direct   (slice_b && (mb_skip_reg || is_direct16)),
      .is_pcm          (is_pcm),
      .is_nxn          (is_nxn),
      .is_i16          (is_i16),
      .inter_pred      (inter_pred),
      .t8x8            (t8x8_reg),
      .chroma_pred_nz  (!is_pcm && chroma_pred_reg != 2'd0),
      .cbp_luma        (cbp_luma_reg),
      .cbp_chroma      (cbp_chroma_reg),
      .cbf_dc          (cbf_dc),
      .cbf_luma        (cbf_luma),
      .cbf_chroma_dc   (cbf_chroma_dc),
      .cbf_chroma_ac   (cbf_chroma_ac),
      .total_luma      (total_luma),
      .total_chroma    (total_chroma),
      .inter_right_ref (inter_right_ref),
      .inter_bottom_ref(inter_bottom_ref),
      .inter_right_mvd (inter_right_mvd),
      .inter_bottom_mvd(inter_bottom_mvd),
      .right_edge      (upd_right),
      .bottom_edge     (upd_bottom)
  );

  assign req_valid   = state_reg == P_NBR_REQ;
  assign req_mb_addr = mb_addr_reg;
  assign rsp_ready   = state_reg == P_NBR_RSP;
  assign upd_valid   = state_reg == P_MB_END;
  assign upd_mb_addr = mb_addr_reg;

  // RECORD BEATS
  always @(*) begin
    beat_valid = 1'b0;
    beat_kind  = KIND_BODY;
    beat_data  = {EZ_DATA_W{1'b0}};
    if (resid_emitting) begin
      beat_valid = resid_beat_valid;
      beat_data  = resid_beat_data;
    end else if (inter_beat_valid) begin
      beat_valid = 1'b1;
      beat_data  = inter_beat_data;
    end else begin
      case (state_reg)
        P_INTRA_BEAT: begin
          beat_valid = 1'b1;
          beat_data[63:0] = pred_reg;
          beat_data[EZ_R_TAG+:4] = EZ_TAG_INTRA;
        end
        P_PCM_DATA: begin
          beat_valid = pcm_full_reg;
          beat_data  = pcm_beat_reg;
        end
        P_MB_COMMIT: begin
          beat_valid = 1'b1;
          beat_kind = KIND_HEADER;
          beat_data[EZ_R_MB_ADDR+:EZ_MB_ADDR_W] = mb_addr_reg;
          beat_data[EZ_R_MB_TYPE+:6] = mb_intra_reg ? mb_type_reg + intra_base : mb_type_reg;
          beat_data[EZ_R_SKIP] = mb_skip_reg;
          beat_data[EZ_R_T8X8] = t8x8_reg;
          beat_data[EZ_R_CBP+:6] = is_i16 || is_pcm ? 6'd0 : {cbp_chroma_reg, cbp_luma_reg};
          beat_data[EZ_R_QP_DELTA+:7] = qp_delta_reg;
          beat_data[EZ_R_CHROMA_PRED+:2] = chroma_pred_reg;
          beat_data[EZ_R_PCM_ALIGN+:7] = pcm_align_reg;
          beat_data[EZ_R_BLOCKS+:6] = block_count;
          beat_data[EZ_R_TAG+:4] = EZ_TAG_MB;
        end
        default: ;
      endcase
    end
  end

  wire pending = (beat_valid && !beat_ready) || (req_valid && !req_ready) ||
      (upd_valid && !upd_ready);

  wire own_beat_taken = beat_ready && !resid_emitting && !inter_beat_valid;

  // The MB being released this cycle no longer counts as the current one.
  assign mb_addr = mb_addr_reg + {17'd0, state_reg == P_MB_COMMIT && own_beat_taken};
  assign idle = state_reg == P_IDLE && !resid_busy && !resid_emitting && !inter_busy &&
      !inter_beat_valid;

  // QP DELTA VALUE FROM ITS UNARY INDEX
  wire [ 6:0] qp_count = bin_index_reg;
  wire [ 6:0] qp_half = (qp_count + 7'd1) >> 1;
  wire [ 6:0] qp_value = qp_count[0] ? qp_half : 7'd0 - qp_half;

  wire [ 4:0] next_block = block_reg + 5'd1;
  wire [31:0] raw_swapped = {eng_raw[7:0], eng_raw[15:8], eng_raw[23:16], eng_raw[31:24]};
  wire [ 4:0] pcm_beats = chroma_reg ? EZ_PCM_BEATS_420[4:0] : EZ_PCM_BEATS_400[4:0];

  // SEQUENCE
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= P_IDLE;
      mb_addr_reg <= {EZ_MB_ADDR_W{1'b0}};
      pic_size_reg <= {EZ_MB_ADDR_W{1'b0}};
      chroma_reg <= 1'b0;
      t8x8_mode_reg <= 1'b0;
      slice_type_reg <= EZ_SLICE_I;
      direct8x8_reg <= 1'b0;
      nref0_reg <= 5'd0;
      nref1_reg <= 5'd0;
      prev_qp_nz_reg <= 1'b0;
      left_reg <= {EZ_NBR_W{1'b0}};
      top_reg <= {EZ_NBR_W{1'b0}};
      left_avail_reg <= 1'b0;
      top_avail_reg <= 1'b0;
      mb_type_reg <= 6'd0;
      mb_intra_reg <= 1'b1;
      mb_skip_reg <= 1'b0;
      type_code_reg <= 4'd0;
      t8x8_reg <= 1'b0;
      cbp_luma_reg <= 4'd0;
      cbp_chroma_reg <= 2'd0;
      qp_delta_reg <= 7'd0;
      chroma_pred_reg <= 2'd0;
      pcm_align_reg <= 7'd0;
      pred_reg <= 64'd0;
      bin_index_reg <= 7'd0;
      block_reg <= 5'd0;
      rem_reg <= 2'd0;
      word_reg <= 2'd0;
      pcm_beat_reg <= 128'd0;
      pcm_full_reg <= 1'b0;
      pcm_count_reg <= 5'd0;
      end_of_slice_reg <= 1'b0;
      slice_end <= 1'b0;
      syntax_error <= 1'b0;
      overrun <= 1'b0;
    end else begin
      slice_end    <= 1'b0;
      syntax_error <= 1'b0;
      overrun      <= 1'b0;
      if (kill) begin
        if (!pending) state_reg <= P_IDLE;
      end else begin
        case (state_reg)
          P_IDLE: begin
            if (start) begin
              mb_addr_reg <= first_mb;
              pic_size_reg <= pic_size;
              chroma_reg <= chroma;
              t8x8_mode_reg <= t8x8_mode;
              slice_type_reg <= slice_type;
              direct8x8_reg <= direct8x8;
              nref0_reg <= nref0;
              nref1_reg <= nref1;
              prev_qp_nz_reg <= 1'b0;
              state_reg <= P_ENGINE_INIT;
            end
          end

          P_ENGINE_INIT: begin
            if (fire) state_reg <= P_NBR_REQ;
          end

          P_NBR_REQ: begin
            if (req_ready) state_reg <= P_NBR_RSP;
          end

          P_NBR_RSP: begin
            if (rsp_valid) begin
              left_reg <= rsp_left;
              top_reg <= rsp_top;
              left_avail_reg <= rsp_left_avail;
              top_avail_reg <= rsp_top_avail;
              mb_type_reg <= 6'd0;
              t8x8_reg <= 1'b0;
              cbp_luma_reg <= 4'd0;
              cbp_chroma_reg <= 2'd0;
              qp_delta_reg <= 7'd0;
              chroma_pred_reg <= 2'd0;
              pcm_align_reg <= 7'd0;
              pred_reg <= 64'd0;
              bin_index_reg <= 7'd0;
              block_reg <= 5'd0;
              end_of_slice_reg <= 1'b0;
              mb_intra_reg <= slice_i;
              mb_skip_reg <= 1'b0;
              type_code_reg <= 4'd0;
              state_reg <= slice_i ? P_MB_TYPE : P_SKIP;
            end
          end

          // MB_SKIP_FLAG AND THE MB_TYPE PREFIX
          P_SKIP: begin
            if (fire) begin
              if (eng_bin) begin
                mb_skip_reg <= 1'b1;
                state_reg   <= P_MB_END;
              end else if (!paired) begin
                state_reg <= P_TYPE_PREFIX;
              end else begin
                type_code_reg <= {3'd0, pair_bin};
                bin_index_reg <= 7'd1;
                if (skip_step[7]) begin
                  bin_index_reg <= 7'd0;
                  mb_type_reg <= skip_step[5:0];
                  mb_intra_reg <= skip_step[6];
                  state_reg <= skip_step[6] ? P_MB_TYPE : (skip_direct ? P_CBP_LUMA : P_INTER);
                end else begin
                  state_reg <= P_TYPE_PREFIX;
                end
              end
            end
          end

          P_TYPE_PREFIX: begin
            if (fire) begin
              type_code_reg <= paired ? {type_code[2:0], pair_bin} : type_code;
              bin_index_reg <= bin_index_reg + (paired ? 7'd2 : 7'd1);
              if (prefix_final[7]) begin
                bin_index_reg <= 7'd0;
                mb_type_reg <= prefix_final[5:0];
                mb_intra_reg <= prefix_final[6];
                state_reg <= prefix_step[6] ? P_MB_TYPE : (prefix_direct ? P_CBP_LUMA : P_INTER);
              end
            end
          end

          P_INTER: begin
            if (inter_error) begin
              syntax_error <= 1'b1;
              state_reg <= P_HALT;
            end else if (!inter_busy && !inter_start_reg) begin
              bin_index_reg <= 7'd0;
              state_reg <= P_CBP_LUMA;
            end
          end

          // MB_TYPE
          P_MB_TYPE: begin
            if (fire) begin
              bin_index_reg <= bin_index_reg + 7'd1;
              case (bin_index_reg[2:0])
                3'd0: begin
                  if (!eng_bank_bin) state_reg <= t8x8_mode_reg ? P_T8X8 : P_PRED_FLAG;
                end
                3'd1: begin
                  if (eng_bank_bin) begin
                    mb_type_reg <= MB_I_PCM;
                    word_reg <= 2'd0;
                    pcm_full_reg <= 1'b0;
                    pcm_count_reg <= 5'd0;
                    state_reg <= P_PCM_ALIGN;
                  end else begin
                    mb_type_reg <= 6'd1;
                  end
                end
                3'd2: begin
                  if (eng_bank_bin) begin
                    mb_type_reg  <= mb_type_reg + 6'd12;
                    cbp_luma_reg <= 4'hf;
                  end
                end
                3'd3: begin
                  if (eng_bank_bin) begin
                    mb_type_reg <= mb_type_reg + 6'd4;
                    cbp_chroma_reg <= 2'd1;
                  end else begin
                    bin_index_reg <= 7'd5;
                  end
                end
                3'd4: begin
                  if (eng_bank_bin) begin
                    mb_type_reg <= mb_type_reg + 6'd4;
                    cbp_chroma_reg <= 2'd2;
                  end
                end
                3'd5: begin
                  if (eng_bank_bin) mb_type_reg <= mb_type_reg + 6'd2;
                end
                default: begin
                  if (eng_bank_bin) mb_type_reg <= mb_type_reg + 6'd1;
                  bin_index_reg <= 7'd0;
                  state_reg <= chroma_reg ? P_CHROMA_PRED : P_QP_DELTA;
                end
              endcase
            end
          end

          // I_PCM
          P_PCM_ALIGN: begin
            if (align_bits == 3'd0) begin
              state_reg <= P_PCM_DATA;
            end else if (fire) begin
              pcm_align_reg <= eng_raw[6:0] << (3'd7 - align_bits);
              state_reg <= P_PCM_DATA;
            end
          end

          P_PCM_DATA: begin
            if (pcm_full_reg) begin
              if (own_beat_taken) begin
                pcm_full_reg  <= 1'b0;
                pcm_count_reg <= pcm_count_reg + 5'd1;
                if (pcm_count_reg + 5'd1 == pcm_beats) state_reg <= P_PCM_INIT;
              end
            end else if (fire) begin
              pcm_beat_reg[word_reg*32+:32] <= raw_swapped;
              word_reg <= word_reg + 2'd1;
              if (word_reg == 2'd3) pcm_full_reg <= 1'b1;
            end
          end

          P_PCM_INIT: begin
            if (fire) state_reg <= P_MB_END;
          end

          // I_NXN PREDICTION MODES
          P_T8X8: begin
            if (fire) begin
              t8x8_reg  <= eng_bank_bin;
              state_reg <= mb_intra_reg ? P_PRED_FLAG : P_QP_DELTA;
            end
          end

          P_PRED_FLAG: begin
            if (fire) begin
              if (eng_bank_bin) begin
                pred_reg[block_reg[3:0]*4+:4] <= 4'b1000;
                block_reg <= next_block;
                if (next_block == luma_blocks) state_reg <= P_INTRA_BEAT;
              end else begin
                bin_index_reg <= 7'd0;
                state_reg <= P_PRED_REM;
              end
            end
          end

          P_PRED_REM: begin
            if (fire) begin
              rem_reg[bin_index_reg[0]] <= eng_bank_bin;
              bin_index_reg <= bin_index_reg + 7'd1;
              if (bin_index_reg == 7'd2) begin
                pred_reg[block_reg[3:0]*4+:4] <= {1'b0, eng_bank_bin, rem_reg[1:0]};
                block_reg <= next_block;
                state_reg <= (next_block == luma_blocks) ? P_INTRA_BEAT : P_PRED_FLAG;
              end
            end
          end

          P_INTRA_BEAT: begin
            if (own_beat_taken) begin
              bin_index_reg <= 7'd0;
              state_reg <= chroma_reg ? P_CHROMA_PRED : P_CBP_LUMA;
            end
          end

          // CHROMA PREDICTION, CBP AND QP DELTA
          P_CHROMA_PRED: begin
            if (fire) begin
              if (eng_bank_bin) begin
                chroma_pred_reg <= chroma_pred_reg + 2'd1;
                bin_index_reg   <= bin_index_reg + 7'd1;
              end
              if (!eng_bank_bin || bin_index_reg == 7'd2) begin
                bin_index_reg <= 7'd0;
                state_reg <= is_i16 ? P_QP_DELTA : P_CBP_LUMA;
              end
            end
          end

          P_CBP_LUMA: begin
            if (fire) begin
              cbp_luma_reg[b8] <= eng_bank_bin;
              bin_index_reg <= bin_index_reg + 7'd1;
              if (b8 == 2'd3) begin
                bin_index_reg <= 7'd0;
                if (chroma_reg) state_reg <= P_CBP_CHROMA;
                else if ({cbp_luma_reg[2:0], eng_bank_bin} != 4'd0)
                  state_reg <= inter_t8x8 ? P_T8X8 : P_QP_DELTA;
                else state_reg <= P_MB_END;
              end
            end
          end

          P_CBP_CHROMA: begin
            if (fire) begin
              bin_index_reg <= bin_index_reg + 7'd1;
              if (eng_bank_bin && bin_index_reg == 7'd0) begin
                cbp_chroma_reg <= 2'd1;
              end else begin
                if (eng_bank_bin) cbp_chroma_reg <= 2'd2;
                bin_index_reg <= 7'd0;
                if (cbp_luma_reg != 4'd0 && inter_t8x8) state_reg <= P_T8X8;
                else if (eng_bank_bin || bin_index_reg != 7'd0 || cbp_luma_reg != 4'd0)
                  state_reg <= P_QP_DELTA;
                else state_reg <= P_MB_END;
              end
            end
          end

          P_QP_DELTA: begin
            if (fire) begin
              if (eng_bank_bin) begin
                bin_index_reg <= bin_index_reg + 7'd1;
                if (bin_index_reg == QP_DELTA_MAX_BINS) begin
                  syntax_error <= 1'b1;
                  state_reg <= P_HALT;
                end
              end else if (bin_index_reg == QP_DELTA_PLUS_26) begin
                syntax_error <= 1'b1;
                state_reg <= P_HALT;
              end else begin
                qp_delta_reg <= qp_value;
                state_reg <= P_RESID;
              end
            end
          end

          // RESIDUAL
          P_RESID: begin
            if (resid_error) begin
              syntax_error <= 1'b1;
              state_reg <= P_HALT;
            end else if (resid_done) begin
              state_reg <= P_MB_END;
            end
          end

          // MB END
          // The record is released after end_of_slice_flag, so an MB whose
          // flag cannot be read is never output.
          P_MB_END: begin
            if (upd_ready) begin
              prev_qp_nz_reg <= qp_delta_reg != 7'd0;
              state_reg <= P_END_OF_SLICE;
            end
          end

          P_END_OF_SLICE: begin
            if (fire) begin
              end_of_slice_reg <= eng_bank_bin;
              state_reg <= P_MB_COMMIT;
            end
          end

          P_MB_COMMIT: begin
            if (own_beat_taken) begin
              mb_addr_reg <= mb_addr_reg + 18'd1;
              if (end_of_slice_reg) begin
                slice_end <= 1'b1;
                state_reg <= P_IDLE;
              end else if (mb_addr_reg + 18'd1 >= pic_size_reg) begin
                overrun   <= 1'b1;
                state_reg <= P_HALT;
              end else begin
                state_reg <= P_NBR_REQ;
              end
            end
          end

          P_HALT: ;

          default: state_reg <= P_IDLE;
        endcase
      end
    end
  end

endmodule
