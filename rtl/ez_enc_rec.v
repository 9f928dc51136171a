// Encode job control and record reader with the record checks.
module ez_enc_rec (
    clk,
    aresetn,
    job_valid,
    job_ready,
    job,
    look_valid,
    abort,
    done_valid,
    done_status,
    done_mb_count,
    done_err_mb,
    done_out_bytes,
    done_est,
    done_bins,
    done_cycles,
    sx_valid,
    sx_ready,
    sx_data,
    sx_last,
    sx_cut,
    sx_active,
    rd_valid,
    rd_ready,
    rd_data,
    rd_last,
    rd_bytes,
    rd_err,
    rd_flush,
    ej_start,
    ej_job,
    ej_first_mb,
    ej_ctx_init_start,
    ej_ctx_init_islice,
    ej_ctx_init_idc,
    ej_ctx_init_qp,
    ej_ctx_init_busy,
    ej_ctx_free,
    ej_snap_hold,
    ej_snap_load,
    pk_done_valid,
    pk_done_bytes,
    pk_done_overflow,
    bae_done_valid,
    bae_done_bins,
    bae_done_cycles,
    est_done_valid,
    est_done_bits,
    cv_done_valid,
    cv_done_bits,
    cv_done_cycles,
    rb_valid,
    rb_ready,
    rb_data,
    rb_kind,
    rb_mb_last,
    rb_slice_last
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  `include "ez_enc_bin_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire job_valid;
  output wire job_ready;
  input wire [EZ_JOB_W-1:0] job;
  input wire look_valid;  // job holds the next job before it is offered
  // The port name is fixed by the architecture note.
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  output reg done_valid;
  output reg [7:0] done_status;
  output reg [EZ_MB_ADDR_W-1:0] done_mb_count;
  output reg [EZ_MB_ADDR_W-1:0] done_err_mb;
  output reg [31:0] done_out_bytes;
  output reg [31:0] done_est;
  output reg [31:0] done_bins;
  output reg [31:0] done_cycles;
  input wire sx_valid;
  output wire sx_ready;
  input wire [EZ_DATA_W-1:0] sx_data;
  input wire sx_last;
  input wire sx_cut;
  output wire sx_active;
  input wire rd_valid;
  output wire rd_ready;
  input wire [EZ_DATA_W-1:0] rd_data;
  input wire rd_last;
  input wire [EZ_BYTES_W-1:0] rd_bytes;
  input wire rd_err;
  output wire rd_flush;
  output reg ej_start;
  output reg [EZ_JOB_W-1:0] ej_job;
  output wire [EZ_MB_ADDR_W-1:0] ej_first_mb;  // address of the slice's first MB
  output reg ej_ctx_init_start;
  output reg ej_ctx_init_islice;
  output reg [1:0] ej_ctx_init_idc;
  output reg [5:0] ej_ctx_init_qp;
  input wire ej_ctx_init_busy;
  input wire ej_ctx_free;  // the arithmetic encoder has written back the job's last contexts
  output wire ej_snap_hold;  // the encode bank is loaded for a job not yet taken
  output reg ej_snap_load;  // the taken job found its contexts loaded
  input wire pk_done_valid;
  input wire [31:0] pk_done_bytes;
  input wire pk_done_overflow;
  input wire bae_done_valid;
  input wire [31:0] bae_done_bins;
  input wire [31:0] bae_done_cycles;
  input wire est_done_valid;
  input wire [31:0] est_done_bits;
  input wire cv_done_valid;
  input wire [31:0] cv_done_bits;
  input wire [31:0] cv_done_cycles;
  output wire rb_valid;
  input wire rb_ready;
  output wire [EZ_DATA_W-1:0] rb_data;
  output reg [2:0] rb_kind;
  output reg rb_mb_last;
  output wire rb_slice_last;

  localparam [2:0] J_IDLE = 3'd0;
  localparam [2:0] J_RUN = 3'd1;  // records pass to the binarizer
  localparam [2:0] J_FAIL = 3'd2;  // the binarizer is told to end the job
  localparam [2:0] J_DRAIN = 3'd3;  // the rest of the input is dropped
  localparam [2:0] J_WAIT = 3'd4;  // waiting for the packer
  localparam [2:0] J_DONE = 3'd5;

  localparam integer LEVEL_BEATS_W = 5;  // up to 16 wide level beats
  localparam integer ORDER_W = 6;  // syntax position of a block, 0 to 50

  localparam [2:0] P_HDR = 3'd0;
  localparam [2:0] P_INTRA = 3'd1;
  localparam [2:0] P_PCM = 3'd2;
  localparam [2:0] P_BLOCK = 3'd3;
  localparam [2:0] P_LEVEL = 3'd4;
  localparam [2:0] P_INTER = 3'd5;
  localparam [2:0] P_MVD = 3'd6;

  // JOB FIELDS
  wire [1:0] chroma_type = ej_job[EZ_J_DESC+EZ_D_CHROMA+:2];
  wire [EZ_DEPTH_W-1:0] depth_luma = ej_job[EZ_J_DESC+EZ_D_DEPTH_LUMA+:EZ_DEPTH_W];
  wire [EZ_DEPTH_W-1:0] depth_chroma = ej_job[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W];
  wire format_444 = (chroma_type == EZ_CHROMA_444);
  wire chroma = (chroma_type == EZ_CHROMA_420) || (chroma_type == EZ_CHROMA_422);
  wire wide = ez_wide_records(chroma_type, depth_luma, depth_chroma);
  wire cavlc = ej_job[EZ_J_DESC+EZ_D_ENTROPY];
  wire stream = ej_job[EZ_J_STREAM];
  wire mbaff = ej_job[EZ_J_DESC+EZ_D_MBAFF];
  wire [9:0] pic_width = ej_job[EZ_J_DESC+EZ_D_WIDTH+:10];

  // PCM BEATS OF THE FORMAT
  // Worked out from the job offered and held with it, which keeps the format
  // decode off the PCM checks.
  wire [1:0] job_chroma_type = job[EZ_J_DESC+EZ_D_CHROMA+:2];
  wire job_wide = ez_wide_records(
      job_chroma_type,
      job[EZ_J_DESC+EZ_D_DEPTH_LUMA+:EZ_DEPTH_W],
      job[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W]
  );
  wire [6:0] job_pcm_beats = ez_pcm_beats(job_chroma_type, job_wide);
  wire [6:0] job_pcm_luma_beats = ez_pcm_beats(EZ_CHROMA_400, job_wide);
  reg [6:0] pcm_beats_reg;
  reg [6:0] pcm_chroma_beats_reg;  // PCM beats after the luma samples

  // level lanes of a beat
  wire [6:0] lanes_per_beat = wide ? EZ_R_WIDE_LEVELS_PER_BEAT[6:0] : EZ_R_LEVELS_PER_BEAT[6:0];

  reg [2:0] job_state_reg;
  reg [2:0] parse_reg;
  reg [7:0] status_reg;
  reg [EZ_MB_ADDR_W-1:0] mb_count_reg;
  reg [EZ_MB_ADDR_W-1:0] err_mb_reg;
  reg pk_seen_reg;
  reg pk_overflow_reg;
  reg [31:0] pk_bytes_reg;
  reg [31:0] bins_reg;
  reg [31:0] cycles_reg;
  reg coder_seen_reg;  // the estimate or the CAVLC encoder's done has arrived
  reg [31:0] est_reg;
  reg input_done_reg;  // the job's last input beat has been taken

  assign job_ready = (job_state_reg == J_IDLE);
  wire job_take = job_valid && job_ready;

  // INPUT BEAT REGISTER
  reg hold_valid_reg;
  reg [EZ_DATA_W-1:0] hold_data_reg;
  reg hold_last_reg;
  reg hold_cut_reg;
  reg hold_err_reg;
  reg hold_short_reg;

  // A skid buffer keeps the binarizer's ready off the input ports.
  localparam integer IN_W = EZ_DATA_W + 4;

  wire reading = (job_state_reg == J_RUN || job_state_reg == J_DRAIN) && !input_done_reg;
  wire src_valid = stream ? sx_valid : rd_valid;
  wire hold_free;
  wire skid_ready;
  wire skid_valid;
  wire [IN_W-1:0] skid_data;
  wire src_take = reading && src_valid && skid_ready;
  wire src_last = stream ? (sx_last || sx_cut) : rd_last;
  wire [IN_W-1:0] src_word = {
    src_last,
    stream && sx_cut,
    !stream && rd_last && rd_err,
    !stream && rd_last && (rd_bytes != 5'd16),
    stream ? sx_data : rd_data
  };
  wire skid_take = skid_valid && hold_free;

  ez_skid #(
      .WIDTH(IN_W)
  ) u_in_skid (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (reading && src_valid),
      .in_ready (skid_ready),
      .in_data  (src_word),
      .out_valid(skid_valid),
      .out_ready(hold_free),
      .out_data (skid_data)
  );

  assign sx_ready  = reading && stream && skid_ready;
  assign rd_ready  = reading && !stream && skid_ready;
  assign sx_active = stream && reading;
  assign rd_flush  = 1'b0;

  // RECORD STATE
  reg [5:0] mb_type_reg;
  reg [5:0] cbp_reg;
  reg t8x8_reg;
  reg [5:0] blocks_left_reg;
  reg [6:0] pcm_left_reg;
  reg [LEVEL_BEATS_W-1:0] levels_left_reg;  // level beats of the current block
  reg [6:0] level_count_reg;  // levels of the current block not yet seen
  reg level_chroma_reg;  // the current block's levels take the chroma depth
  reg [ORDER_W-1:0] order_reg;  // syntax position after the last block
  reg [3:0] seen_8x8_reg;
  reg m_intra_reg;  // mb_type_reg holds the intra type
  reg m_8x8_reg;
  reg m_field_reg;  // the MB's mb_field_decoding_flag
  reg [3:0] mvd_left_reg;  // MVD beats of the record not yet seen

  wire [3:0] tag = hold_data_reg[EZ_R_TAG+:4];

  // BEAT PREDECODE
  // Checks that need only the beat and the job fields are worked out as the
  // beat enters the hold register, which keeps them off the pass decision.
  wire [EZ_DATA_W-1:0] next_data = skid_data[EZ_DATA_W-1:0];

  // header beat fields
  wire [EZ_MB_ADDR_W-1:0] h_addr = hold_data_reg[EZ_R_MB_ADDR+:EZ_MB_ADDR_W];
  wire h_t8x8 = hold_data_reg[EZ_R_T8X8];
  wire [5:0] h_blocks = hold_data_reg[EZ_R_BLOCKS+:6];
  reg [EZ_MB_ADDR_W-1:0] expect_addr;  // first_mb_in_slice plus the MBs passed

  // The MB type and field flag of an inter beat come from the header in the
  // hold register when that header passes in the cycle the inter beat enters.
  wire hdr_held = hold_valid_reg && (parse_reg == P_HDR);
  wire [5:0] pre_mb_type = hdr_held ? hold_data_reg[EZ_R_MB_TYPE+:6] : mb_type_reg;
  wire pre_mb_field = hdr_held ? hold_data_reg[EZ_R_FIELD] : m_field_reg;

  wire h_intra_reg;
  wire [5:0] h_mb_type_reg;
  wire h_nxn_reg;
  wire h_pcm_reg;
  wire h_inter_reg;
  wire h_direct16_reg;
  wire h_8x8_reg;
  wire [3:0] h_pairs_reg;
  wire h_bad_reg;
  wire h_ends_reg;
  wire [6:0] b_levels_reg;
  wire [LEVEL_BEATS_W-1:0] b_level_beats_reg;
  wire b_empty_reg;
  wire b_bad_reg;
  wire [ORDER_W-1:0] b_order;
  wire b_dc16_reg;
  wire b_ac16_reg;
  wire b_4x4_reg;
  wire b_8x8_reg;
  wire b_chroma_dc_reg;
  wire b_chroma_ac_reg;
  wire [1:0] b_group_reg;
  wire b_luma_8x8_reg;
  wire b_chroma_reg;
  wire [EZ_R_LEVELS_PER_BEAT-1:0] l_zero_reg;
  wire [EZ_R_LEVELS_PER_BEAT-1:0] l_fit_luma_reg;
  wire [EZ_R_LEVELS_PER_BEAT-1:0] l_fit_chroma_reg;
  wire p_fit_luma_reg;
  wire p_fit_chroma_reg;
  wire [5:0] i_pairs_reg;
  wire i_sub_bad_reg;
  wire i_sub_t8x8_bad_reg;
  wire i_ref_bad_reg;

  ez_enc_rec_pre u_pre (
      .clk               (clk),
      .load              (skid_take),
      .beat              (next_data),
      .job               (ej_job),
      .mb_type           (pre_mb_type),
      .mb_field          (pre_mb_field),
      .h_intra_reg       (h_intra_reg),
      .h_mb_type_reg     (h_mb_type_reg),
      .h_nxn_reg         (h_nxn_reg),
      .h_pcm_reg         (h_pcm_reg),
      .h_inter_reg       (h_inter_reg),
      .h_direct16_reg    (h_direct16_reg),
      .h_8x8_reg         (h_8x8_reg),
      .h_pairs_reg       (h_pairs_reg),
      .h_bad_reg         (h_bad_reg),
      .h_ends_reg        (h_ends_reg),
      .b_levels_reg      (b_levels_reg),
      .b_level_beats_reg (b_level_beats_reg),
      .b_empty_reg       (b_empty_reg),
      .b_bad_reg         (b_bad_reg),
      .b_order_reg       (b_order),
      .b_dc16_reg        (b_dc16_reg),
      .b_ac16_reg        (b_ac16_reg),
      .b_4x4_reg         (b_4x4_reg),
      .b_8x8_reg         (b_8x8_reg),
      .b_chroma_dc_reg   (b_chroma_dc_reg),
      .b_chroma_ac_reg   (b_chroma_ac_reg),
      .b_group_reg       (b_group_reg),
      .b_luma_8x8_reg    (b_luma_8x8_reg),
      .b_chroma_reg      (b_chroma_reg),
      .l_zero_reg        (l_zero_reg),
      .l_fit_luma_reg    (l_fit_luma_reg),
      .l_fit_chroma_reg  (l_fit_chroma_reg),
      .p_fit_luma_reg    (p_fit_luma_reg),
      .p_fit_chroma_reg  (p_fit_chroma_reg),
      .i_pairs_reg       (i_pairs_reg),
      .i_sub_bad_reg     (i_sub_bad_reg),
      .i_sub_t8x8_bad_reg(i_sub_t8x8_bad_reg),
      .i_ref_bad_reg     (i_ref_bad_reg)
  );

  // MBAFF PAIRS
  wire h_field = hold_data_reg[EZ_R_FIELD];
  wire h_skip = hold_data_reg[EZ_R_SKIP];
  wire h_bottom = mbaff && expect_addr[0];
  wire column_busy_reg;  // the first pair's column is being worked out
  wire pair_bad;

  wire h_bad = h_bad_reg || (h_addr != expect_addr) || pair_bad;

  // MB type of the current record
  wire m_nxn = !m_intra_reg || (mb_type_reg == 6'd0);  // 4x4 or 8x8 luma blocks
  wire m_i16 = !m_nxn && (mb_type_reg != 6'd25);
  wire [5:0] i16_index = mb_type_reg - 1'b1;
  wire i16_luma = (i16_index >= 6'd12);
  wire [1:0] i16_chroma = i16_luma ? i16_index[3:2] - 2'd3 : i16_index[3:2];
  wire [3:0] cbp_luma = m_i16 ? {4{i16_luma}} : cbp_reg[3:0];
  wire [1:0] cbp_chroma = !chroma ? 2'd0 : m_i16 ? i16_chroma : cbp_reg[5:4];

  // block beat: the kind of block its category and index name, against the MB
  wire b_allowed = (b_dc16_reg && m_i16) || (b_ac16_reg && m_i16 && i16_luma) ||
      (b_4x4_reg && m_nxn && !t8x8_reg && cbp_luma[b_group_reg]) ||
      (b_8x8_reg && m_nxn && t8x8_reg && cbp_luma[b_group_reg]) ||
      (b_chroma_dc_reg && (cbp_chroma != 2'd0)) || (b_chroma_ac_reg && (cbp_chroma == 2'd2));

  wire [3:0] b_seen_8x8 = seen_8x8_reg | (b_luma_8x8_reg ? 4'd1 << b_group_reg : 4'd0);
  wire b_bad = b_bad_reg || !b_allowed || (b_order < order_reg);
  wire b_ends = (blocks_left_reg == 6'd1) && b_empty_reg;

  // level beat: lanes below the remaining count must be nonzero and within
  // the range of the block's component
  wire [EZ_R_LEVELS_PER_BEAT-1:0] l_fit = level_chroma_reg ? l_fit_chroma_reg : l_fit_luma_reg;
  reg l_bad;
  integer lane;
  always @(*) begin
    l_bad = 1'b0;
    for (lane = 0; lane < EZ_R_LEVELS_PER_BEAT; lane = lane + 1) begin
      if (lane < level_count_reg && (l_zero_reg[lane] || !l_fit[lane])) l_bad = 1'b1;
    end
  end
  wire l_ends = (levels_left_reg == 5'd1) && (blocks_left_reg == 6'd1);

  // PCM beat: samples below 2^BitDepth, luma beats first
  wire p_luma = (pcm_left_reg > pcm_chroma_beats_reg);
  wire p_bad = p_luma ? !p_fit_luma_reg : !p_fit_chroma_reg;

  // inter beat: sub-macroblock types and their MVD pairs
  wire i_bad = (tag != EZ_TAG_INTER) || i_ref_bad_reg ||
      (m_8x8_reg && (i_sub_bad_reg || (t8x8_reg && i_sub_t8x8_bad_reg)));
  wire [5:0] i_pairs = m_8x8_reg ? i_pairs_reg : {2'd0, mvd_left_reg};
  wire [3:0] i_mvd_beats = i_pairs[5:2] + {3'd0, i_pairs[1:0] != 2'd0};

  // CURRENT BEAT
  reg beat_bad;
  reg beat_ends;  // last beat of the record
  reg [2:0] beat_kind;
  reg [3:0] seen_after;

  always @(*) begin
    beat_bad   = 1'b0;
    beat_ends  = 1'b0;
    beat_kind  = EZ_RB_HDR;
    seen_after = seen_8x8_reg;
    case (parse_reg)
      P_HDR: begin
        beat_bad   = h_bad;
        beat_ends  = h_ends_reg;
        beat_kind  = EZ_RB_HDR;
        seen_after = 4'd0;
      end
      P_INTRA: begin
        beat_bad  = (tag != EZ_TAG_INTRA);
        beat_ends = (blocks_left_reg == 6'd0);
        beat_kind = EZ_RB_INTRA;
      end
      P_PCM: begin
        beat_bad  = p_bad;
        beat_ends = (pcm_left_reg == 7'd1);
        beat_kind = EZ_RB_PCM;
      end
      P_INTER: begin
        beat_bad  = i_bad;
        beat_ends = (i_mvd_beats == 4'd0) && (blocks_left_reg == 6'd0);
        beat_kind = EZ_RB_INTER;
      end
      P_MVD: begin
        beat_ends = (mvd_left_reg == 4'd1) && (blocks_left_reg == 6'd0);
        beat_kind = EZ_RB_MVD;
      end
      P_BLOCK: begin
        beat_bad   = b_bad;
        beat_ends  = b_ends;
        beat_kind  = EZ_RB_BLOCK;
        seen_after = b_seen_8x8;
      end
      default: begin
        beat_bad  = l_bad;
        beat_ends = l_ends;
        beat_kind = EZ_RB_LEVEL;
      end
    endcase
  end

  // A CABAC 8x8 block whose CBP bit is set always holds a coefficient. CAVLC
  // codes it as four 4x4 blocks, which may all be zero, and 4:4:4 CABAC codes
  // its coded_block_flag.
  // A block beat past the slot of a missing 8x8 block fails the record at
  // once, because the binarizer starts that slot as soon as a later beat is
  // offered and has no bins for an absent 8x8 block outside 4:4:4.
  wire header_t8x8 = (parse_reg == P_HDR) ? h_t8x8 && !h_bad : t8x8_reg;
  wire [3:0] header_cbp = (parse_reg == P_HDR) ? hold_data_reg[EZ_R_CBP+:4] : cbp_reg[3:0];
  wire [3:0] groups_before = {b_order > 6'd13, b_order > 6'd9, b_order > 6'd5, b_order > 6'd1};
  wire [3:0] groups_due = beat_ends ? 4'hf : (parse_reg == P_BLOCK) ? groups_before : 4'h0;
  wire missing_8x8 = header_t8x8 && !cavlc && !format_444 &&
      ((header_cbp & ~seen_after & groups_due) != 4'd0);

  // The input ends inside a record, on a cut, short or with a bus error.
  wire end_error = hold_last_reg && (!beat_ends || hold_cut_reg || hold_short_reg || hold_err_reg);
  // An MBAFF slice that ends cleanly after a top MB fails at that top MB.
  wire end_top = mbaff && !expect_addr[0] && hold_last_reg && beat_ends && !hold_cut_reg &&
      !hold_short_reg && !hold_err_reg;
  wire record_error = beat_bad || missing_8x8 || end_top;
  wire [7:0] beat_status = hold_cut_reg ? EZ_ST_ENC_SHORT : record_error ? EZ_ST_ENC_RECORD :
      hold_err_reg ? EZ_ST_BUS_ERR : EZ_ST_ENC_SHORT;
  wire beat_fail = hold_valid_reg && (job_state_reg == J_RUN) && !column_busy_reg &&
      (record_error || end_error);

  // FAIL ITEM TO THE BINARIZER
  // In J_FAIL the output carries one item of kind EZ_RB_FAIL in place of the
  // record beats.
  wire fail_valid = (job_state_reg == J_FAIL);
  wire beat_valid = hold_valid_reg && (job_state_reg == J_RUN) && !column_busy_reg && !beat_fail;

  assign rb_valid = beat_valid || fail_valid;
  assign rb_data = hold_data_reg;
  assign rb_slice_last = hold_last_reg && !fail_valid;
  always @(*) begin
    rb_kind = fail_valid ? EZ_RB_FAIL : beat_kind;
    rb_mb_last = beat_ends && !fail_valid;
  end

  wire pass = beat_valid && rb_ready;
  wire drop = hold_valid_reg && (job_state_reg != J_RUN);
  assign hold_free = !hold_valid_reg || pass || drop;

  // MBAFF PAIR FLAGS
  wire pair_top_pass = pass && (parse_reg == P_HDR) && mbaff && !expect_addr[0];
  wire pair_end_pass = pass && (parse_reg == P_HDR) && h_bottom;
  ez_enc_rec_pairs u_pairs (
      .clk      (clk),
      .aresetn  (aresetn),
      .job_take (job_take),
      .job      (job),
      .pic_width(pic_width),
      .top_pass (pair_top_pass),
      .end_pass (pair_end_pass),
      .bottom   (h_bottom),
      .field    (h_field),
      .skip     (h_skip),
      .busy     (column_busy_reg),
      .pair_bad (pair_bad)
  );

  always @(posedge clk) begin
    if (!aresetn) begin
      hold_valid_reg <= 1'b0;
      hold_last_reg  <= 1'b0;
      hold_cut_reg   <= 1'b0;
      hold_err_reg   <= 1'b0;
      hold_short_reg <= 1'b0;
    end else begin
      if (skid_take) begin
        hold_valid_reg <= 1'b1;
        {hold_last_reg, hold_cut_reg, hold_err_reg, hold_short_reg} <= skid_data[IN_W-1-:4];
      end else if (pass || drop || beat_fail) begin
        hold_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (skid_take) hold_data_reg <= skid_data[EZ_DATA_W-1:0];
  end

  // RECORD PARSER
  always @(posedge clk) begin
    if (!aresetn) begin
      parse_reg <= P_HDR;
      mb_type_reg <= 6'd0;
      cbp_reg <= 6'd0;
      t8x8_reg <= 1'b0;
      blocks_left_reg <= 6'd0;
      pcm_left_reg <= 7'd0;
      levels_left_reg <= {LEVEL_BEATS_W{1'b0}};
      level_count_reg <= 7'd0;
      level_chroma_reg <= 1'b0;
      order_reg <= {ORDER_W{1'b0}};
      seen_8x8_reg <= 4'd0;
      m_intra_reg <= 1'b0;
      m_8x8_reg <= 1'b0;
      m_field_reg <= 1'b0;
      mvd_left_reg <= 4'd0;
    end else if (job_take) begin
      parse_reg <= P_HDR;
    end else if (pass) begin
      seen_8x8_reg <= seen_after;
      case (parse_reg)
        P_HDR: begin
          mb_type_reg <= h_mb_type_reg;
          m_intra_reg <= h_intra_reg;
          m_8x8_reg <= h_8x8_reg;
          m_field_reg <= h_field;
          mvd_left_reg <= h_pairs_reg;  // pairs until the inter beat, then beats
          cbp_reg <= hold_data_reg[EZ_R_CBP+:6];
          t8x8_reg <= h_t8x8;
          blocks_left_reg <= h_blocks;
          pcm_left_reg <= pcm_beats_reg;
          order_reg <= {ORDER_W{1'b0}};
          if (h_nxn_reg) parse_reg <= P_INTRA;
          else if (h_pcm_reg) parse_reg <= P_PCM;
          else if (h_inter_reg && !h_direct16_reg) parse_reg <= P_INTER;
          else if (h_blocks != 6'd0) parse_reg <= P_BLOCK;
        end
        P_INTRA:
        if (blocks_left_reg != 6'd0) parse_reg <= P_BLOCK;
        else parse_reg <= P_HDR;
        P_PCM: begin
          pcm_left_reg <= pcm_left_reg - 1'b1;
          if (pcm_left_reg == 7'd1) parse_reg <= P_HDR;
        end
        P_INTER: begin
          mvd_left_reg <= i_mvd_beats;
          if (i_mvd_beats != 4'd0) parse_reg <= P_MVD;
          else parse_reg <= (blocks_left_reg != 6'd0) ? P_BLOCK : P_HDR;
        end
        P_MVD: begin
          mvd_left_reg <= mvd_left_reg - 1'b1;
          if (mvd_left_reg == 4'd1) parse_reg <= (blocks_left_reg != 6'd0) ? P_BLOCK : P_HDR;
        end
        P_BLOCK: begin
          order_reg <= b_order + 1'b1;
          levels_left_reg <= b_level_beats_reg;
          level_count_reg <= b_levels_reg;
          level_chroma_reg <= b_chroma_reg;
          parse_reg <= P_LEVEL;
        end
        default: begin
          levels_left_reg <= levels_left_reg - 1'b1;
          level_count_reg <= level_count_reg - lanes_per_beat;
          if (levels_left_reg == 5'd1) begin
            blocks_left_reg <= blocks_left_reg - 1'b1;
            parse_reg <= (blocks_left_reg == 6'd1) ? P_HDR : P_BLOCK;
          end
        end
      endcase
    end
  end

  // JOB CONTROL
  wire input_end_taken = src_take && src_last;
  wire job_mbaff = job[EZ_J_DESC+EZ_D_MBAFF];
  wire [EZ_MB_ADDR_W-1:0] job_first = job[EZ_J_DESC+EZ_D_FIRST_MB+:EZ_MB_ADDR_W];
  // first_mb_in_slice counts pairs in MBAFF
  wire [EZ_MB_ADDR_W-1:0] job_first_mb = job_mbaff ? {job_first[EZ_MB_ADDR_W-2:0], 1'b0} :
      job_first;

  // EARLY CONTEXT INIT
  // Once the arithmetic encoder has written back the running job's last
  // contexts, the encode bank is loaded for the job picked next, while the
  // running job's tail still drains through the packer. The job taken later
  // reuses the bank only when its init inputs are the same. A CAVLC job or one
  // handed over aborted leaves the bank and the snapshot to the job after it.
  reg early_reg;  // the bank is loaded, or loading, for a job not yet taken
  reg early_tried_reg;  // an early init was started during the running job
  wire job_islice = job[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] == EZ_SLICE_I;
  wire [1:0] job_idc = job[EZ_J_DESC+EZ_D_INIT_IDC+:2];
  // Context init takes Clip3(0, 51, SliceQPY).
  wire [EZ_SLICE_QP_W-1:0] job_slice_qp = {
    job[EZ_J_DESC+EZ_D_SLICE_QP_SIGN], job[EZ_J_DESC+EZ_D_SLICE_QP+:6]
  };
  wire [5:0] job_qp = job_slice_qp[EZ_SLICE_QP_W-1] ? 6'd0 :
      (job_slice_qp > 7'd51) ? 6'd51 : job_slice_qp[5:0];
  wire job_cabac = !job[EZ_J_DESC+EZ_D_ENTROPY] && !job[EZ_J_ABORT];
  wire init_same = (job_islice == ej_ctx_init_islice) && (job_idc == ej_ctx_init_idc) &&
      (job_qp == ej_ctx_init_qp);
  wire reuse = early_reg && init_same;
  wire early_start = (job_state_reg == J_WAIT) && !cavlc && ej_ctx_free && look_valid &&
      job_cabac && !early_tried_reg && !reuse;

  assign ej_snap_hold = early_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      early_reg <= 1'b0;
      ej_ctx_init_islice <= 1'b0;
      ej_ctx_init_idc <= 2'd0;
      ej_ctx_init_qp <= 6'd0;
    end else begin
      if (job_take) early_reg <= early_reg && !job_cabac;
      else if (early_start) early_reg <= 1'b1;
      if ((job_take && job_cabac) || early_start) begin
        ej_ctx_init_islice <= job_islice;
        ej_ctx_init_idc <= job_idc;
        ej_ctx_init_qp <= job_qp;
      end
    end
  end

  // CODER RESULTS
  // A CAVLC job reports its coded bits times 256 as its estimate.
  wire [31:0] cv_est = (cv_done_bits[31:24] != 8'd0) ? 32'hffff_ffff : {cv_done_bits[23:0], 8'd0};
  wire coder_done = cavlc ? cv_done_valid : est_done_valid;

  always @(posedge clk) begin
    if (!aresetn) begin
      job_state_reg <= J_IDLE;
      status_reg <= EZ_ST_OK;
      mb_count_reg <= {EZ_MB_ADDR_W{1'b0}};
      expect_addr <= {EZ_MB_ADDR_W{1'b0}};
      err_mb_reg <= {EZ_MB_ADDR_W{1'b0}};
      pk_seen_reg <= 1'b0;
      pk_overflow_reg <= 1'b0;
      pk_bytes_reg <= 32'd0;
      bins_reg <= 32'd0;
      cycles_reg <= 32'd0;
      coder_seen_reg <= 1'b0;
      est_reg <= 32'd0;
      input_done_reg <= 1'b0;
      ej_start <= 1'b0;
      ej_ctx_init_start <= 1'b0;
      ej_snap_load <= 1'b0;
      done_valid <= 1'b0;
      done_status <= 8'd0;
      done_mb_count <= {EZ_MB_ADDR_W{1'b0}};
      done_err_mb <= {EZ_MB_ADDR_W{1'b0}};
      done_out_bytes <= 32'd0;
      done_est <= 32'd0;
      done_bins <= 32'd0;
      done_cycles <= 32'd0;
    end else begin
      ej_start <= job_take;
      ej_ctx_init_start <= (job_take && job_cabac && !reuse) || early_start;
      ej_snap_load <= job_take && job_cabac && reuse && !ej_ctx_init_start && !ej_ctx_init_busy;
      done_valid <= 1'b0;

      if (pk_done_valid && job_state_reg != J_IDLE) begin
        pk_seen_reg <= 1'b1;
        pk_overflow_reg <= pk_done_overflow;
        pk_bytes_reg <= pk_done_bytes;
      end
      if (bae_done_valid && job_state_reg != J_IDLE && !cavlc) begin
        bins_reg   <= bae_done_bins;
        cycles_reg <= bae_done_cycles;
      end
      if (cv_done_valid && job_state_reg != J_IDLE && cavlc) cycles_reg <= cv_done_cycles;
      if (coder_done && job_state_reg != J_IDLE) begin
        coder_seen_reg <= 1'b1;
        est_reg <= cavlc ? cv_est : est_done_bits;
      end
      if (input_end_taken) input_done_reg <= 1'b1;
      if (pass && rb_mb_last) begin
        mb_count_reg <= mb_count_reg + 1'b1;
        expect_addr  <= expect_addr + 1'b1;
      end

      case (job_state_reg)
        J_IDLE: begin
          if (job_take) begin
            job_state_reg <= job[EZ_J_ABORT] ? J_FAIL : J_RUN;
            status_reg <= job[EZ_J_ABORT] ? EZ_ST_ABORTED : EZ_ST_OK;
            err_mb_reg <= job_first_mb;
            mb_count_reg <= {EZ_MB_ADDR_W{1'b0}};
            expect_addr <= job_first_mb;
            pk_seen_reg <= 1'b0;
            pk_overflow_reg <= 1'b0;
            pk_bytes_reg <= 32'd0;
            bins_reg <= 32'd0;
            cycles_reg <= 32'd0;
            coder_seen_reg <= 1'b0;
            est_reg <= 32'd0;
            input_done_reg <= 1'b0;
          end
        end
        J_RUN: begin
          // An abort in the cycle that the last beat passes is taken as in
          // J_WAIT. The binarizer already has the whole slice and would leave
          // a fail item unread, which the next job would then take as its own.
          if (beat_fail) begin
            job_state_reg <= J_FAIL;
            status_reg <= beat_status;
            err_mb_reg <= expect_addr;
          end else if (pass && hold_last_reg) begin
            job_state_reg <= J_WAIT;
            if (abort) begin
              status_reg <= EZ_ST_ABORTED;
              err_mb_reg <= expect_addr;
            end
          end else if (abort) begin
            job_state_reg <= J_FAIL;
            status_reg <= EZ_ST_ABORTED;
            err_mb_reg <= expect_addr;
          end
        end
        J_FAIL: begin
          if (rb_ready) job_state_reg <= J_DRAIN;
        end
        J_DRAIN: begin
          // The next job starts only after this one's beats have left both
          // registers.
          if (input_done_reg && !skid_valid && !hold_valid_reg) job_state_reg <= J_WAIT;
        end
        J_WAIT: begin
          if (abort && status_reg == EZ_ST_OK) begin
            status_reg <= EZ_ST_ABORTED;
            err_mb_reg <= expect_addr - 1'b1;
          end
          if (pk_seen_reg && coder_seen_reg) job_state_reg <= J_DONE;
        end
        default: begin
          job_state_reg <= J_IDLE;
          done_valid <= 1'b1;
          done_mb_count <= mb_count_reg;
          done_out_bytes <= pk_bytes_reg;
          done_est <= est_reg;
          done_bins <= bins_reg;
          done_cycles <= cycles_reg;
          if (status_reg == EZ_ST_OK && pk_overflow_reg) begin
            done_status <= EZ_ST_ENC_OVERFLOW;
            done_err_mb <= expect_addr - 1'b1;
          end else begin
            done_status <= status_reg;
            done_err_mb <= (status_reg == EZ_ST_OK) ? {EZ_MB_ADDR_W{1'b0}} : err_mb_reg;
          end
        end
      endcase
    end
  end

  // JOB REGISTER
  always @(posedge clk) begin
    if (job_take) ej_job <= job;
  end

  wire [EZ_MB_ADDR_W-1:0] first_mb_in_slice = ej_job[EZ_J_DESC+EZ_D_FIRST_MB+:EZ_MB_ADDR_W];
  assign ej_first_mb = mbaff ? {first_mb_in_slice[EZ_MB_ADDR_W-2:0], 1'b0} : first_mb_in_slice;

  always @(posedge clk) begin
    if (!aresetn) begin
      pcm_beats_reg <= 7'd0;
      pcm_chroma_beats_reg <= 7'd0;
    end else if (job_take) begin
      pcm_beats_reg <= job_pcm_beats;
      pcm_chroma_beats_reg <= job_pcm_beats - job_pcm_luma_beats;
    end
  end

  // ONE EARLY INIT A JOB
  always @(posedge clk) begin
    if (!aresetn) early_tried_reg <= 1'b0;
    else if (job_take) early_tried_reg <= 1'b0;
    else if (early_start) early_tried_reg <= 1'b1;
  end

endmodule
