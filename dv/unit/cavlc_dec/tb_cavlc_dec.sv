module tb_cavlc_dec;

  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  import "DPI-C" function int cv_gen(
    input int seed,
    input int slice_type,
    input int width,
    input int pic_size,
    input int first_mb,
    input int mb_count,
    input int chroma,
    input int t8x8,
    input int direct8x8,
    input int nref0,
    input int nref1,
    input int field_pic,
    input int mbaff
  );
  import "DPI-C" function void cv_depth(
    input int depth_luma,
    input int depth_chroma
  );
  import "DPI-C" function int cv_knob(
    input int id,
    input int value
  );
  import "DPI-C" function int cv_coeffs(input int buf_id);
  import "DPI-C" function int cv_load(
    input string params,
    input string nal
  );
  import "DPI-C" function int cv_param(input int id);
  import "DPI-C" function int cv_phase();
  import "DPI-C" function int cv_bits();
  import "DPI-C" function int cv_word(input int i);
  import "DPI-C" function void cv_flip(input int bit_index);
  import "DPI-C" function void cv_cut(input int bits);
  import "DPI-C" function int cv_end_after_top();
  import "DPI-C" function void cv_insert_zeros(
    input int bit_index,
    input int count
  );
  import "DPI-C" function void cv_pad(
    input int bytes,
    input int one_after
  );
  import "DPI-C" function void cv_data(input string bits);
  import "DPI-C" function int cv_decode(input int pic_size);
  import "DPI-C" function int cv_err_mb();
  import "DPI-C" function int cv_mb_count();
  import "DPI-C" function int cv_beats();
  import "DPI-C" function int cv_beat_word(
    input int i,
    input int w
  );

  // MODEL IDS
  localparam int P_SLICE_TYPE = 1;
  localparam int P_CHROMA = 4;
  localparam int P_T8X8 = 5;
  localparam int P_DIRECT8X8 = 6;
  localparam int P_NREF0 = 7;
  localparam int P_NREF1 = 8;
  localparam int P_WIDTH = 12;
  localparam int P_PIC_SIZE = 13;
  localparam int P_FIRST_MB = 14;
  localparam int P_FIELD_PIC = 20;
  localparam int P_DEPTH_LUMA = 22;
  localparam int P_DEPTH_CHROMA = 23;
  localparam int P_MBAFF = 21;
  localparam int RES_ERR_MB = 98;
  localparam int BUF_REC = 0;
  localparam int BUF_DEC = 3;
  localparam int G_PCM_PCT = 65;
  localparam int G_I16_PCT = 66;
  localparam int G_T8X8_PCT = 67;
  localparam int G_CBP_PCT = 68;
  localparam int G_CBF_PCT = 69;
  localparam int G_DENSITY = 70;
  localparam int G_LEVEL_MAX = 71;
  localparam int G_LEVEL_LIMIT_PCT = 72;
  localparam int G_QPD_PCT = 73;
  localparam int G_SKIP_PCT = 74;
  localparam int G_INTRA_PCT = 75;
  localparam int G_MVD_MAX = 76;
  localparam int G_MVD_LIMIT_PCT = 77;
  localparam int G_ANY_MODES = 78;
  localparam int G_PCM_ALIGN_RANDOM = 79;
  localparam int G_HEAVY = 80;
  localparam int G_FIELD_PCT = 83;
  localparam int G_PAIR_ALT = 84;

  // SETTINGS
  int   stall_pct = 10;
  int   gap_pct = 10;
  int   failures = 0;
  int   slices = 0;
  int   base_seed = 1;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic kill = 1'b0;
  logic start = 1'b0;
  logic [1:0] slice_type = 2'd0;
  logic [17:0] first_mb = '0;
  logic [17:0] pic_size = '0;
  logic [9:0] width_mbs = '0;
  logic [1:0] chroma = 2'd0;
  logic [2:0] depth_luma = 3'd0;
  logic [2:0] depth_chroma = 3'd0;
  logic t8x8_mode = 1'b0;
  logic direct8x8 = 1'b0;
  logic [4:0] nref0 = '0;
  logic [4:0] nref1 = '0;
  logic field_pic = 1'b0;
  logic mbaff = 1'b0;
  logic [2:0] bit_phase = '0;
  logic rbsp_valid;
  logic rbsp_ready;
  logic [31:0] rbsp_data;
  logic rbsp_last;
  logic [5:0] rbsp_bits;
  logic req_valid;
  logic req_ready;
  logic [17:0] req_mb_addr;
  logic rsp_valid;
  logic rsp_ready;
  logic rsp_left_avail;
  logic rsp_top_avail;
  logic [EZ_NBR_W-1:0] rsp_left;
  logic [EZ_NBR_W-1:0] rsp_top;
  logic upd_valid;
  logic upd_ready;
  logic [17:0] upd_mb_addr;
  logic [EZ_NBR_W-1:0] upd_right;
  logic [EZ_NBR_W-1:0] upd_bottom;
  logic req_field;
  logic req_infer;
  logic rsp_field;
  logic rsp_left_pair_field;
  logic rsp_top_pair_field;
  logic rsp_inferred_field;
  logic upd_field;
  logic beat_valid;
  logic beat_ready = 1'b0;
  logic [127:0] beat_data;
  logic [1:0] beat_kind;
  logic [17:0] mb_addr;
  logic idle;
  logic slice_end;
  logic syntax_error;
  logic overrun;
  logic trunc;
  logic nbr_start = 1'b0;

  ez_cavlc_dec u_dut (
      .clk                (clk),
      .aresetn            (aresetn),
      .kill               (kill),
      .start              (start),
      .slice_type         (slice_type),
      .first_mb           (first_mb),
      .pic_size           (pic_size),
      .chroma             (chroma),
      .depth_luma         (depth_luma),
      .depth_chroma       (depth_chroma),
      .t8x8_mode          (t8x8_mode),
      .direct8x8          (direct8x8),
      .nref0              (nref0),
      .nref1              (nref1),
      .field_pic          (field_pic),
      .mbaff              (mbaff),
      .bit_phase          (bit_phase),
      .rbsp_valid         (rbsp_valid),
      .rbsp_ready         (rbsp_ready),
      .rbsp_data          (rbsp_data),
      .rbsp_last          (rbsp_last),
      .rbsp_bits          (rbsp_bits),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req_mb_addr        (req_mb_addr),
      .rsp_valid          (rsp_valid),
      .rsp_ready          (rsp_ready),
      .rsp_left_avail     (rsp_left_avail),
      .rsp_top_avail      (rsp_top_avail),
      .rsp_left           (rsp_left),
      .rsp_top            (rsp_top),
      .upd_valid          (upd_valid),
      .upd_ready          (upd_ready),
      .upd_mb_addr        (upd_mb_addr),
      .upd_right          (upd_right),
      .upd_bottom         (upd_bottom),
      .req_field          (req_field),
      .req_infer          (req_infer),
      .rsp_field          (rsp_field),
      .rsp_left_pair_field(rsp_left_pair_field),
      .rsp_top_pair_field (rsp_top_pair_field),
      .rsp_inferred_field (rsp_inferred_field),
      .upd_field          (upd_field),
      .beat_valid         (beat_valid),
      .beat_ready         (beat_ready),
      .beat_data          (beat_data),
      .beat_kind          (beat_kind),
      .mb_addr            (mb_addr),
      .idle               (idle),
      .slice_end          (slice_end),
      .syntax_error       (syntax_error),
      .overrun            (overrun),
      .trunc              (trunc)
  );

  ez_nbr_store u_nbr (
      .*,
      .slice_start     (nbr_start),
      .slice_first_mb  (first_mb),
      .slice_width_mbs (width_mbs),
      .slice_mbaff     (mbaff),
      .slice_chroma    (chroma)
  );

  // RBSP WORDS
  // Words come from the model with random gaps, as the front end gives them.
  int   word_index = 0;
  int   word_count = 0;
  int   data_bits = 0;
  logic feeding = 1'b0;
  logic offer = 1'b0;

  assign rbsp_valid = feeding && offer;
  logic [31:0] words[$];
  always_comb rbsp_data = word_index < words.size() ? words[word_index] : 32'd0;
  assign rbsp_last = word_index == word_count - 1;
  assign rbsp_bits = rbsp_last ? 6'(data_bits - 32 * (word_count - 1)) : 6'd32;

  always @(posedge clk) begin
    offer <= $urandom_range(99) >= gap_pct;
    if (rbsp_valid && rbsp_ready) begin
      word_index <= word_index + 1;
      if (rbsp_last) feeding <= 1'b0;
    end
  end

  // RECORD SINK
  // Beats of an MB are held until its header beat commits them, as the
  // record emitter does. A header with the hold bit (a skipped top MB) waits
  // for the next header, and is lost with it if the job fails.
  localparam int HOLD_BIT = 120;
  logic [127:0] held[$];
  logic [127:0] got[$];
  logic [127:0] hold_header;
  logic hold_valid = 1'b0;
  int headers = 0;
  int hold_bad = 0;  // held headers with beats or behind another
  longint cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    beat_ready  <= $urandom_range(99) >= stall_pct;
    // A beat offered while reset is low belongs to the job the reset ended.
    if (aresetn && beat_valid && beat_ready) begin
      if (beat_kind == 2'd1 && beat_data[HOLD_BIT]) begin
        if (hold_valid || held.size() != 0) hold_bad++;
        hold_header = beat_data;
        hold_header[HOLD_BIT] = 1'b0;
        hold_valid = 1'b1;
      end else if (beat_kind == 2'd1) begin
        if (hold_valid) begin
          got.push_back(hold_header);
          headers++;
        end
        hold_valid = 1'b0;
        got.push_back(beat_data);
        foreach (held[i]) got.push_back(held[i]);
        held.delete();
        headers++;
      end else begin
        held.push_back(beat_data);
      end
    end
  end

  // FLAGS
  // The flags are held until kill, so the first cycle of each is logged.
  int flag_status = -1;
  int flag_mb = -1;
  int end_pulses = 0;

  always @(posedge clk) begin
    if (slice_end) end_pulses <= end_pulses + 1;
    if (flag_status < 0) begin
      if (syntax_error) flag_status <= EZ_ST_DEC_SYNTAX;
      if (trunc) flag_status <= EZ_ST_DEC_TRUNC;
      if (overrun) flag_status <= EZ_ST_DEC_OVERRUN;
      if (syntax_error || trunc || overrun) flag_mb <= int'(mb_addr);
    end
  end

  // CORNERS REACHED
  // Probes count the corners that the random slices must reach.
  int gap_slices = 0;  // words scanned past a full buffer
  int deep_escapes = 0;  // level_prefix of 16 and above
  int full_ones = 0;  // 16 coefficients with three trailing ones
  int high_nc = 0;  // coeff_token with nC of 8 and above
  int pcm_neighbors = 0;
  int row_skips = 0;  // a skip run crossing a row
  int last_skip_addr = -2;
  int status_seen[3];  // syntax error, trunc, overrun
  int held_tops = 0;  // skipped top MBs sent ahead of a decoded bottom MB
  int held_errors = 0;  // failures while a top MB is held
  int inferred_field = 0;  // skipped pairs with an inferred flag of 1
  int field_refs = 0;  // ref_idx read over the range of a field MB
  int trimmed = 0;  // slices ending after a top MB
  logic [127:0] last_header = '0;
  always @(posedge clk) begin
    if (u_dut.state_reg == 6'd33 && u_dut.out_free) held_tops++;
    if ((syntax_error || trunc) && !$past(syntax_error || trunc) && u_dut.held_reg) held_errors++;
    if (u_dut.state_reg == 6'd18 && u_dut.mb_take != 0 && u_dut.mbaff_reg && u_dut.field_reg)
      field_refs++;
    if (beat_valid && beat_ready && beat_kind == 2'd1) begin
      if (mbaff && beat_data[0] && beat_data[EZ_R_SKIP] && beat_data[EZ_R_FIELD] && last_header[EZ_R_SKIP] &&
          last_header[17:0] == beat_data[17:0] - 1)
        inferred_field++;
      last_header <= beat_data;
    end
    if (u_dut.u_bits.gap_reg && !$past(u_dut.u_bits.gap_reg)) gap_slices++;
    if (u_dut.u_resid.state_reg == 3'd2 && u_dut.u_resid.take_len != 0 && !u_dut.u_resid.ones_phase &&
        u_dut.u_resid.prefix >= 16)
      deep_escapes++;
    if (u_dut.u_resid.state_reg == 3'd1 && u_dut.u_resid.take_len != 0 && u_dut.u_resid.token_total == 16 &&
        u_dut.u_resid.token_ones == 3)
      full_ones++;
    if (u_dut.u_resid.state_reg == 3'd1 && u_dut.u_resid.take_len != 0 && u_dut.u_resid.token_class == 3)
      high_nc++;
    if (rsp_valid && rsp_ready && (rsp_left[EZ_N_PCM] || rsp_top[EZ_N_PCM])) pcm_neighbors++;
    if (beat_valid && beat_ready && beat_kind == 2'd1 && beat_data[EZ_R_SKIP]) begin
      if (int'(beat_data[17:0]) == last_skip_addr + 1 && beat_data[17:0] % width_mbs == 0)
        row_skips++;
      last_skip_addr <= int'(beat_data[17:0]);
    end
    if (syntax_error) status_seen[0]++;
    if (trunc) status_seen[1]++;
    if (overrun) status_seen[2]++;
  end

  // 4:2:2 corners
  int dc422_tokens = 0;  // coeff_token with nC of -2
  int dc422_full = 0;  // chroma DC blocks of more than 4 coefficients
  int low_rows = 0;  // chroma AC blocks of rows 2 and 3 with a left neighbor MB
  always @(posedge clk) begin
    if (u_dut.u_resid.state_reg == 3'd1 && u_dut.u_resid.take_len != 0 && u_dut.u_resid.token_class == 5) begin
      dc422_tokens++;
      if (u_dut.u_resid.token_total > 4) dc422_full++;
    end
    if (u_dut.u_resid.state_reg == 3'd0 && u_dut.u_resid.start && u_dut.chroma_422 &&
        u_dut.u_resid.stage_reg == 3'd3 && u_dut.u_resid.block_reg[2] && !u_dut.u_resid.block_reg[0] &&
        u_dut.left_avail_reg)
      low_rows++;
  end

  task automatic check_corners_422();
    check(dc422_tokens > 0, "corners", "no coeff_token with nC of -2");
    check(dc422_full > 0, "corners", "no 4:2:2 chroma DC block of more than 4 coefficients");
    check(low_rows > 0, "corners", "no 4:2:2 chroma AC block of row 2 or 3 beside a left MB");
    $display(
        "4:2:2 corners: %0d nC -2 tokens, %0d DC blocks above 4, %0d low rows beside a left MB",
        dc422_tokens, dc422_full, low_rows);
  endtask

  // 4:4:4 corners
  int plane_left = 0;  // Cb and Cr blocks with nC from the left MB
  int plane_top = 0;  // Cb and Cr blocks with nC from the MB above
  int plane_cats = 0;  // block beats of categories 6 to 13
  always @(posedge clk) begin
    if (u_dut.u_resid.state_reg == 3'd0 && u_dut.u_resid.start && u_dut.chroma_444 &&
        u_dut.u_resid.plane_reg != 0 && !u_dut.u_resid.chroma_ac) begin
      if (u_dut.u_nbr.luma_x == 0 && u_dut.left_avail_reg && u_dut.u_nbr.count_a != 0) plane_left++;
      if (u_dut.u_nbr.luma_y == 0 && u_dut.top_avail_reg && u_dut.u_nbr.count_b != 0) plane_top++;
    end
    if (beat_valid && beat_ready && beat_kind == 2'd0 && beat_data[EZ_R_TAG+:4] == EZ_TAG_BLOCK &&
        beat_data[EZ_R_CAT+:4] >= EZ_CAT_CB_DC)
      plane_cats++;
  end

  task automatic check_corners_444();
    check(plane_left > 0, "corners", "no 4:4:4 Cb or Cr block with a coded left neighbor");
    check(plane_top > 0, "corners", "no 4:4:4 Cb or Cr block with a coded neighbor above");
    check(plane_cats > 0, "corners", "no block of category 6 to 13");
    $display("4:4:4 corners: %0d left, %0d above, %0d blocks of categories 6 to 13", plane_left,
             plane_top, plane_cats);
  endtask

  // Depth corners
  int wide_levels = 0;  // levels beyond the 16-bit range
  int long_prefix = 0;  // level_prefix above 19
  int wide_pcm = 0;  // wide PCM beats
  int wide_qp = 0;  // mb_qp_delta beyond -26 to 25
  always @(posedge clk) begin
    if (u_dut.u_resid.state_reg == 3'd2 && u_dut.u_resid.take_len != 0 && !u_dut.u_resid.ones_phase) begin
      if (u_dut.u_resid.prefix > 19) long_prefix++;
      if ($signed(u_dut.u_resid.level_value) > 32767 || $signed(u_dut.u_resid.level_value) < -32768)
        wide_levels++;
    end
    if (u_dut.state_reg == 6'd12 && u_dut.wide_reg && u_dut.own_valid && u_dut.out_free) wide_pcm++;
    if (u_dut.state_reg == 6'd25 && u_dut.mb_take != 0 && u_dut.se_qp_range && ($signed(
            u_dut.se_value
        ) > 25 || $signed(
            u_dut.se_value
        ) < -26))
      wide_qp++;
  end

  task automatic check_corners_deep();
    check(wide_levels > 0, "corners", "no level beyond the 16-bit range");
    check(long_prefix > 0, "corners", "no level_prefix above 19");
    check(wide_pcm > 0, "corners", "no wide PCM beat");
    check(wide_qp > 0, "corners", "no mb_qp_delta beyond the 8-bit range");
    $display(
        "depth corners: %0d wide levels, %0d prefixes above 19, %0d wide PCM beats, %0d wide qp deltas",
        wide_levels, long_prefix, wide_pcm, wide_qp);
  endtask

  task automatic check_corners();
    check(deep_escapes > 0, "corners", "no level_prefix of 16 or above");
    check(full_ones > 0, "corners", "no block of 16 coefficients with three trailing ones");
    check(high_nc > 0, "corners", "no coeff_token with nC of 8 or above");
    check(pcm_neighbors > 0, "corners", "no I_PCM neighbor");
    check(row_skips > 0, "corners", "no skip run across a row");
    check(gap_slices > 0, "corners", "no words scanned past a full buffer");
    check(status_seen[0] > 0 && status_seen[1] > 0 && status_seen[2] > 0, "corners",
          "not every error flag was raised");
    check(held_tops > 0, "corners", "no skipped top MB held through a decoded bottom MB");
    check(held_errors > 0, "corners", "no failure while a top MB was held");
    check(inferred_field > 0, "corners", "no skipped pair with an inferred field flag");
    check(field_refs > 0, "corners", "no ref_idx of a field MB in an MBAFF frame");
    check(trimmed > 0, "corners", "no MBAFF slice ending after a top MB");
    $display(
        "interlaced corners: %0d held tops, %0d failures with a held top, %0d inferred field pairs",
        held_tops, held_errors, inferred_field);
    $display("interlaced corners: %0d field MB ref_idx, %0d slices ending after a top MB",
             field_refs, trimmed);
    $display(
        "corners: %0d deep escapes, %0d full trailing ones, %0d high nC, %0d I_PCM neighbors, %0d row skips",
        deep_escapes, full_ones, high_nc, pcm_neighbors, row_skips);
  endtask

  // TRACE
  logic trace = 1'b0;
  logic trace_all = 1'b0;
  initial trace = $test$plusargs("trace");
  initial trace_all = $test$plusargs("trace_all");
  always @(posedge clk)
    if (trace && (u_dut.u_bits.take_len != 0 || trace_all))
      $display(
          "%0d state %0d stage %0d resid %0d pos %0d take %0d window %h ok %0d fill %0d",
          cycle_count,
          u_dut.state_reg,
          u_dut.u_resid.stage_reg,
          u_dut.u_resid.state_reg,
          u_dut.pos,
          u_dut.u_bits.take_len,
          u_dut.window,
          u_dut.window_ok,
          u_dut.u_bits.fill_reg
      );

  task automatic check(input bit ok, input string name, input string what);
    if (!ok) begin
      $error("%s: %s", name, what);
      failures++;
    end
  endtask

  // A stalled decoder ends the run at once, since every later slice would
  // wait on it too.
  `include "ez_cycle_watchdog.svh"
  initial watchdog_verdict = "0 passed, 1 failed";

  task automatic wait_idle(input string name, input longint limit);
    arm({name, " idle after the kill"}, limit);
    do @(posedge clk); while (!idle);
    disarm();
  endtask

  typedef struct {
    string name;
    int seed;
    int slice_type;
    int width;
    int pic_size;
    int first_mb;
    int mb_count;
    int chroma;
    int t8x8;
    int direct8x8;
    int nref0;
    int nref1;
    int field_pic;
    int mbaff;  // first_mb in MB pairs when set
    int depth_luma;  // bit_depth_luma_minus8
    int depth_chroma;
    int end_after_top;  // the last skip run shortened to end after a top MB
    int flips;  // bits flipped at random
    int cut;  // slice data bits kept, 0 for all
    int pad;  // zero bytes appended to the RBSP
    int pad_one;  // a one bit after them
    int zeros;  // zero bits inserted at a random place
    int decode_pic_size;  // 0 for the encoded size
    int metric;  // counts towards the throughput figure
    int loaded;  // taken from files by cv_load
    int kill_at;  // cycles from start to a kill, 0 for none
    int reset_at;  // cycles from start to a reset, 0 for none
    string data;  // slice data bits in place of the coded ones, the stop bit left out
    int expect_status;  // status from the interface specification, -1 for none
    int expect_err_mb;
  } slice_t;

  longint metric_coeffs = 0;
  longint metric_cycles = 0;
  real metric_lowest = 1.0e9;
  string metric_name = "cavlc_dec_coeffs_per_cycle";
  longint interlaced_coeffs = 0;
  longint interlaced_cycles = 0;
  real interlaced_lowest = 1.0e9;

  // The generator's status is EZ_ST_OK when it has coded the slice.
  function automatic int generate_slice(input slice_t s);
    cv_depth(s.depth_luma, s.depth_chroma);
    return cv_gen(
        s.seed,
        s.slice_type,
        s.width,
        s.pic_size,
        s.first_mb,
        s.mb_count,
        s.chroma,
        s.t8x8,
        s.direct8x8,
        s.nref0,
        s.nref1,
        s.field_pic,
        s.mbaff
    );
  endfunction

  function automatic void show_beats(input int from, input int to, ref logic [127:0] expected[$]);
    for (int k = from; k < to; k++)
    $display(
        "  beat %0d: got %h expected %h",
        k,
        k < got.size() ? got[k] : 'x,
        k < expected.size() ? expected[k] : 'x
    );
  endfunction

  task automatic run_slice(input slice_t s);
    int status;
    int expected_status;
    int expected_mbs;
    int expected_err;
    int beats;
    int coeffs;
    int pic;
    longint started;
    longint limit;
    logic [127:0] expected[$];
    int flags;

    if (!s.loaded) begin
      status = generate_slice(s);
      // A slice whose records do not end in a skip run is left out.
      if (status == EZ_ST_OK && s.end_after_top) begin
        if (cv_end_after_top() != 0) return;
        trimmed++;
      end
      if (status != EZ_ST_OK) begin
        $error(
            "%s: the model did not encode the slice (%0h) at MB %0d: seed %0d, type %0d, format %0d, depths %0d and %0d",
            s.name, status, cv_param(RES_ERR_MB), s.seed, s.slice_type, s.chroma, s.depth_luma,
            s.depth_chroma);
        failures++;
        return;
      end
      coeffs = cv_coeffs(BUF_REC);
    end
    for (int f = 0; f < s.flips; f++) cv_flip($urandom_range(cv_bits() - 1));
    if (s.cut > 0) cv_cut(s.cut);
    if (s.pad > 0) cv_pad(s.pad, s.pad_one);
    if (s.zeros > 0) cv_insert_zeros($urandom_range(cv_bits() - 1), s.zeros);
    if (s.data != "") cv_data(s.data);
    pic = s.decode_pic_size > 0 ? s.decode_pic_size : s.pic_size;
    expected_status = cv_decode(pic);
    expected_mbs = cv_mb_count();
    expected_err = cv_err_mb();
    beats = cv_beats();
    if (s.loaded) coeffs = cv_coeffs(BUF_DEC);
    for (int i = 0; i < beats; i++) begin
      logic [127:0] b;
      for (int w = 0; w < 4; w++) b[32*w+:32] = 32'(cv_beat_word(i, w));
      expected.push_back(b);
    end

    // START
    // Throughput slices see 10% output stall and input gaps, the others a
    // random share up to 60%.
    stall_pct = s.metric ? 10 : $urandom_range(60);
    gap_pct   = s.metric ? 10 : $urandom_range(60);
    held.delete();
    got.delete();
    hold_valid = 1'b0;
    hold_bad = 0;
    headers = 0;
    flag_status = -1;
    flag_mb = -1;
    end_pulses = 0;
    data_bits = cv_bits();
    word_count = (data_bits + 31) / 32;
    word_index = 0;
    words.delete();
    for (int i = 0; i < word_count; i++) words.push_back(32'(cv_word(i)));
    slice_type <= 2'(s.slice_type);
    first_mb <= 18'(s.mbaff ? 2 * s.first_mb : s.first_mb);
    field_pic <= s.field_pic != 0;
    mbaff <= s.mbaff != 0;
    pic_size <= 18'(pic);
    width_mbs <= 10'(s.width);
    chroma <= 2'(s.chroma);
    depth_luma <= 3'(s.depth_luma);
    depth_chroma <= 3'(s.depth_chroma);
    t8x8_mode <= s.t8x8 != 0;
    direct8x8 <= s.direct8x8 != 0;
    nref0 <= 5'(s.nref0);
    nref1 <= 5'(s.nref1);
    bit_phase <= 3'(cv_phase());
    @(posedge clk);
    nbr_start <= 1'b1;
    start <= 1'b1;
    feeding <= word_count > 0;
    @(posedge clk);
    nbr_start <= 1'b0;
    start <= 1'b0;
    started = cycle_count;
    limit   = 200000 + 4 * longint'(data_bits);

    arm({s.name, " end or error flag"}, limit);
    fork
      begin
        do @(posedge clk); while (!(end_pulses > 0 || flag_status >= 0));
      end
      begin
        if (s.kill_at > 0) repeat (s.kill_at) @(posedge clk);
        else if (s.reset_at > 0) repeat (s.reset_at) @(posedge clk);
        else wait (0);
      end
    join_any
    disable fork;
    disarm();

    if (s.reset_at > 0 && end_pulses == 0 && flag_status < 0) begin
      // A reset in mid-slice: the decoder and the neighbor store restart
      // from it, and the first cycle after it is a start.
      aresetn <= 1'b0;
      feeding <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      aresetn <= 1'b1;
      slices++;
      $display("%s: reset after %0d cycles, %0d MBs out", s.name, s.reset_at, headers);
      return;
    end else if (s.kill_at > 0 && end_pulses == 0 && flag_status < 0) begin
      // A job ended by kill leaves nothing to compare, but the decoder must
      // go idle and decode the next slice.
      kill <= 1'b1;
      wait_idle(s.name, limit);
      kill <= 1'b0;
      feeding <= 1'b0;
      repeat (4) @(posedge clk);
      slices++;
      $display("%s: killed after %0d cycles, %0d MBs out", s.name, s.kill_at, headers);
      return;
    end else if (flag_status >= 0) begin
      repeat ($urandom_range(5)) @(posedge clk);
      kill <= 1'b1;
      wait_idle(s.name, limit);
      kill <= 1'b0;
    end else if (s.metric && (s.field_pic || s.mbaff)) begin
      real rate;
      rate = real'(coeffs) / real'(cycle_count - started);
      interlaced_coeffs += coeffs;
      interlaced_cycles += cycle_count - started;
      if (rate < interlaced_lowest) interlaced_lowest = rate;
    end else if (s.metric) begin
      real rate;
      rate = real'(coeffs) / real'(cycle_count - started);
      metric_coeffs += coeffs;
      metric_cycles += cycle_count - started;
      if (rate < metric_lowest) metric_lowest = rate;
    end
    feeding <= 1'b0;
    repeat (4) @(posedge clk);

    // RESULTS
    flags = flag_status >= 0 ? flag_status : EZ_ST_OK;
    check(flags == expected_status, s.name, $sformatf(
          "status %0h, expected %0h", flags, expected_status));
    check(end_pulses == (expected_status == EZ_ST_OK), s.name, $sformatf(
          "%0d slice_end pulses", end_pulses));
    if (expected_status != EZ_ST_OK && flag_status >= 0)
      check(flag_mb == expected_err, s.name, $sformatf(
            "failing MB %0d, expected %0d", flag_mb, expected_err));
    if (s.expect_status >= 0) begin
      check(flags == s.expect_status, s.name, $sformatf(
            "status %0h, the specification gives %0h", flags, s.expect_status));
      check(flag_mb == s.expect_err_mb, s.name, $sformatf(
            "failing MB %0d, the specification gives %0d", flag_mb, s.expect_err_mb));
    end
    check(hold_bad == 0, s.name, "held header with beats before it, or behind another held header");
    check(expected_status != EZ_ST_OK || !hold_valid, s.name, "held header left at the slice end");
    check(headers == expected_mbs, s.name, $sformatf("%0d MBs, expected %0d", headers, expected_mbs
          ));
    if (got.size() != expected.size()) show_beats(0, got.size() + 1, expected);
    check(got.size() == expected.size(), s.name, $sformatf(
          "%0d beats, expected %0d", got.size(), expected.size()));
    for (int i = 0; i < got.size() && i < expected.size(); i++)
      if (got[i] !== expected[i]) begin
        check(1'b0, s.name, $sformatf("beat %0d is %h, expected %h", i, got[i], expected[i]));
        show_beats(i < 3 ? 0 : i - 3, i + 3, expected);
        break;
      end
    slices++;
    $display("%s: type %0d, %0d MBs, %0d bits, status %0h at MB %0d, %0d cycles", s.name,
             s.slice_type, headers, data_bits, flags, flag_mb, cycle_count - started);
  endtask

  // RANDOM SLICES
  function automatic slice_t random_slice(input string name, input int seed);
    slice_t s;
    int height;
    s.name = name;
    s.seed = seed;
    s.slice_type = $urandom_range(2);
    case ($urandom_range(
        9
    ))
      0: s.width = 1;
      1: s.width = 2;
      default: s.width = $urandom_range(3, 12);
    endcase
    height = $urandom_range(1, 5);
    s.pic_size = s.width * height;
    s.first_mb = $urandom_range(1) ? 0 : $urandom_range(s.pic_size - 1);
    s.mb_count = $urandom_range(1) ? 0 : $urandom_range(1, s.pic_size - s.first_mb);
    s.chroma = $urandom_range(3) != 0;
    s.t8x8 = $urandom_range(1);
    s.direct8x8 = $urandom_range(1);
    s.nref0 = $urandom_range(3) == 0 ? 0 : $urandom_range(3) == 0 ? 1 : $urandom_range(2, 15);
    s.nref1 = $urandom_range(3) == 0 ? 0 : $urandom_range(3) == 0 ? 1 : $urandom_range(2, 15);
    s.field_pic = 0;
    s.mbaff = 0;
    s.depth_luma = 0;
    s.depth_chroma = 0;
    s.end_after_top = 0;
    s.flips = 0;
    s.cut = 0;
    s.pad = 0;
    s.pad_one = 0;
    s.zeros = 0;
    s.decode_pic_size = 0;
    s.metric = 0;
    s.loaded = 0;
    s.kill_at = 0;
    s.reset_at = 0;
    s.data = "";
    s.expect_status = -1;
    s.expect_err_mb = -1;
    return s;
  endfunction

  // A slice over the whole of a small picture
  function automatic void whole_picture(inout slice_t s, input int width, input int pic_size);
    s.width = width;
    s.pic_size = pic_size;
    s.first_mb = 0;
    s.mb_count = 0;
  endfunction

  // One to three MBs from the picture's start, with a flipped bit or a run of zero bytes
  function automatic void short_flipped(inout slice_t s, input bit zeros);
    s.first_mb = 0;
    s.mb_count = $urandom_range(1, 3);
    if (zeros) s.zeros = $urandom_range(32, 40);
    else s.flips = 1;
  endfunction

  function automatic void heavy_knobs(input int pcm_pct, input int level_max);
    void'(cv_knob(G_HEAVY, 1));
    void'(cv_knob(G_PCM_PCT, pcm_pct));
    void'(cv_knob(G_SKIP_PCT, 0));
    void'(cv_knob(G_LEVEL_MAX, level_max));
  endfunction

  // LIBX264 SLICES
  // Each line of the list names a slice's parameter file and NAL file.
  task automatic run_fixtures(input string list);
    int fd;
    int n = 0;
    string params;
    string nal;
    slice_t s;
    fd = $fopen(list, "r");
    if (fd == 0) begin
      $error("cannot open %s", list);
      failures++;
      return;
    end
    while ($fscanf(
        fd, "%s %s", params, nal
    ) == 2) begin
      if (cv_load(params, nal) != 0) begin
        $error("cannot load %s", nal);
        failures++;
        continue;
      end
      s = random_slice(nal, 0);
      s.slice_type = cv_param(P_SLICE_TYPE);
      s.width = cv_param(P_WIDTH);
      s.pic_size = cv_param(P_PIC_SIZE);
      s.first_mb = cv_param(P_FIRST_MB);
      s.chroma = cv_param(P_CHROMA);
      s.depth_luma = cv_param(P_DEPTH_LUMA);
      s.depth_chroma = cv_param(P_DEPTH_CHROMA);
      s.t8x8 = cv_param(P_T8X8);
      s.direct8x8 = cv_param(P_DIRECT8X8);
      s.nref0 = cv_param(P_NREF0);
      s.nref1 = cv_param(P_NREF1);
      s.field_pic = cv_param(P_FIELD_PIC);
      s.mbaff = cv_param(P_MBAFF);
      s.loaded = 1;
      s.metric = s.slice_type == EZ_SLICE_I;
      run_slice(s);
      n++;
    end
    $fclose(fd);
    if (n == 0) begin
      $error("no slices in %s", list);
      failures++;
    end
  endtask

  task automatic random_knobs();
    void'(cv_knob(G_PCM_PCT, $urandom_range(3) == 0 ? 30 : 5));
    void'(cv_knob(G_I16_PCT, $urandom_range(10, 50)));
    void'(cv_knob(G_T8X8_PCT, 50));
    void'(cv_knob(G_CBP_PCT, $urandom_range(20, 90)));
    void'(cv_knob(G_CBF_PCT, $urandom_range(30, 100)));
    void'(cv_knob(G_DENSITY, $urandom_range(5, 100)));
    void'(cv_knob(G_LEVEL_MAX, $urandom_range(3) == 0 ? 1 : $urandom_range(2, 3000)));
    void'(cv_knob(G_LEVEL_LIMIT_PCT, $urandom_range(3) == 0 ? 20 : 2));
    void'(cv_knob(G_QPD_PCT, 30));
    void'(cv_knob(G_SKIP_PCT, $urandom_range(3) == 0 ? 70 : 20));
    void'(cv_knob(G_INTRA_PCT, 15));
    void'(cv_knob(G_MVD_MAX, $urandom_range(1) ? 64 : 2000));
    void'(cv_knob(G_MVD_LIMIT_PCT, $urandom_range(3) == 0 ? 20 : 2));
    void'(cv_knob(G_ANY_MODES, 1));
    void'(cv_knob(G_PCM_ALIGN_RANDOM, 1));
    void'(cv_knob(G_HEAVY, 0));
  endtask

  task automatic interlaced_knobs();
    random_knobs();
    void'(cv_knob(G_FIELD_PCT, $urandom_range(2) * 50));
    void'(cv_knob(G_PAIR_ALT, $urandom_range(3) == 0));
  endtask

  task automatic random_slices();
    slice_t s;
    // LEGAL SLICES
    for (int n = 0; n < 40; n++) begin
      random_knobs();
      s = random_slice($sformatf("legal_%0d", n), base_seed * 1000 + n);
      run_slice(s);
    end

    // CORNERS
    random_knobs();
    void'(cv_knob(G_LEVEL_LIMIT_PCT, 60));
    s = random_slice("deep_escapes", base_seed * 1000 + 100);
    s.slice_type = EZ_SLICE_I;
    run_slice(s);

    random_knobs();
    void'(cv_knob(G_LEVEL_MAX, 1));
    void'(cv_knob(G_DENSITY, 100));
    void'(cv_knob(G_CBF_PCT, 100));
    void'(cv_knob(G_CBP_PCT, 100));
    s = random_slice("full_trailing_ones", base_seed * 1000 + 101);
    run_slice(s);

    random_knobs();
    void'(cv_knob(G_SKIP_PCT, 90));
    s = random_slice("skip_runs", base_seed * 1000 + 102);
    s.slice_type = EZ_SLICE_P;
    s.width = 3;
    s.pic_size = 15;
    s.first_mb = 1;
    s.mb_count = 0;
    run_slice(s);

    random_knobs();
    void'(cv_knob(G_PCM_PCT, 60));
    void'(cv_knob(G_INTRA_PCT, 60));
    for (int w = 1; w <= 2; w++) begin
      s = random_slice($sformatf("pcm_width_%0d", w), base_seed * 1000 + 103 + w);
      whole_picture(s, w, 6 * w);
      run_slice(s);
    end

    // CORRUPTED AND TRUNCATED SLICES
    // Zero bytes after the stop bit are legal. With a one bit after them the
    // stop bit becomes data, which makes the decoder wait on a buffer full of
    // zero bits.
    for (int n = 0; n < 40; n++) begin
      random_knobs();
      s = random_slice($sformatf("corrupt_%0d", n), base_seed * 1000 + 200 + n);
      case (n % 4)
        0: s.flips = $urandom_range(1, 3);
        1: s.cut = -1;
        2: begin
          s.pad = $urandom_range(1) ? $urandom_range(1, 8) : $urandom_range(16, 80);
          s.pad_one = $urandom_range(1);
        end
        default: begin
          s.mb_count = 0;
          s.decode_pic_size = s.first_mb + 1 + $urandom_range(s.pic_size - s.first_mb - 1);
        end
      endcase
      if (s.cut < 0) begin
        void'(generate_slice(s));
        s.cut = $urandom_range(1, cv_bits());
      end
      run_slice(s);
    end

    // ONE BIT FLIPPED IN A SHORT SLICE
    // Short slices put the flip in every kind of element, so each error
    // branch of the syntax is reached.
    for (int n = 0; n < 150; n++) begin
      random_knobs();
      s = random_slice($sformatf("flip_%0d", n), base_seed * 1000 + 600 + n);
      short_flipped(s, n % 3 == 2);
      run_slice(s);
    end

    // KILLS IN MID-SLICE, EACH FOLLOWED BY A WHOLE SLICE
    for (int n = 0; n < 8; n++) begin
      random_knobs();
      s = random_slice($sformatf("killed_%0d", n), base_seed * 1000 + 400 + n);
      s.kill_at = $urandom_range(1, 1500);
      run_slice(s);
      s = random_slice($sformatf("after_kill_%0d", n), base_seed * 1000 + 450 + n);
      run_slice(s);
    end

    // RESETS IN MID-SLICE, EACH FOLLOWED BY A WHOLE SLICE
    for (int n = 0; n < 4; n++) begin
      random_knobs();
      s = random_slice($sformatf("reset_%0d", n), base_seed * 1000 + 500 + n);
      s.reset_at = $urandom_range(1, 1500);
      run_slice(s);
      s = random_slice($sformatf("after_reset_%0d", n), base_seed * 1000 + 550 + n);
      run_slice(s);
    end

    // COEFFICIENT-HEAVY SLICES
    for (int n = 0; n < 6; n++) begin
      random_knobs();
      heavy_knobs(0, 40);
      void'(cv_knob(G_LEVEL_LIMIT_PCT, 2));
      s = random_slice($sformatf("heavy_%0d", n), base_seed * 1000 + 300 + n);
      s.slice_type = n % 2 == 0 ? EZ_SLICE_I : EZ_SLICE_P;
      whole_picture(s, 8, 16);
      s.metric = 1;
      run_slice(s);
    end

    // FIELD PICTURES
    // A field slice decodes as a progressive frame over its own MB grid, with
    // up to 32 references.
    for (int n = 0; n < 30; n++) begin
      interlaced_knobs();
      s = random_slice($sformatf("field_%0d", n), base_seed * 1000 + 700 + n);
      s.field_pic = 1;
      s.direct8x8 = 1;
      if ($urandom_range(2) == 0) s.nref0 = $urandom_range(16, 31);
      if ($urandom_range(2) == 0) s.nref1 = $urandom_range(16, 31);
      if (n % 5 == 4) s.flips = $urandom_range(1, 3);
      run_slice(s);
    end

    // MBAFF FRAMES
    for (int n = 0; n < 80; n++) begin
      interlaced_knobs();
      if (n % 3 == 0) void'(cv_knob(G_SKIP_PCT, 60));
      s = random_mbaff($sformatf("mbaff_%0d", n), base_seed * 1000 + 800 + n);
      case (n % 8)
        5: s.flips = $urandom_range(1, 3);
        6: s.cut = -1;
        7: begin
          s.mb_count = 0;
          s.decode_pic_size = 2 * s.width *
              $urandom_range(s.first_mb / s.width + 1, s.pic_size / (2 * s.width));
        end
        default: ;
      endcase
      if (s.cut < 0) begin
        void'(generate_slice(s));
        s.cut = $urandom_range(1, cv_bits());
      end
      run_slice(s);
    end

    // A short MBAFF slice puts a flipped bit in the pair syntax more often.
    for (int n = 0; n < 60; n++) begin
      interlaced_knobs();
      void'(cv_knob(G_SKIP_PCT, 50));
      s = random_mbaff($sformatf("mbaff_flip_%0d", n), base_seed * 1000 + 1000 + n);
      s.first_mb = 0;
      s.mb_count = 2 * $urandom_range(1, 3);
      s.flips = 1;
      run_slice(s);
    end

    // MBAFF slices whose data ends after a top MB, skipped or not
    for (int n = 0; n < 40 && trimmed < 12; n++) begin
      interlaced_knobs();
      void'(cv_knob(G_SKIP_PCT, 60));
      s = random_mbaff($sformatf("mbaff_top_end_%0d", n), base_seed * 1000 + 1100 + n);
      s.slice_type = n % 2 == 0 ? EZ_SLICE_P : EZ_SLICE_B;
      s.end_after_top = 1;
      run_slice(s);
    end

    // KILLS AND RESETS IN MBAFF SLICES, EACH FOLLOWED BY A WHOLE SLICE
    for (int n = 0; n < 8; n++) begin
      interlaced_knobs();
      void'(cv_knob(G_SKIP_PCT, 50));
      s = random_mbaff($sformatf("mbaff_stopped_%0d", n), base_seed * 1000 + 1300 + n);
      if (n % 2 == 0) s.kill_at = $urandom_range(1, 1500);
      else s.reset_at = $urandom_range(1, 1500);
      run_slice(s);
      s = random_mbaff($sformatf("mbaff_after_%0d", n), base_seed * 1000 + 1350 + n);
      run_slice(s);
    end

    // COEFFICIENT-HEAVY INTERLACED SLICES
    for (int n = 0; n < 6; n++) begin
      interlaced_knobs();
      heavy_knobs(0, 40);
      void'(cv_knob(G_LEVEL_LIMIT_PCT, 2));
      s = n < 2 ? random_slice($sformatf("heavy_field_%0d", n), base_seed * 1000 + 1200 + n) :
          random_mbaff($sformatf("heavy_mbaff_%0d", n), base_seed * 1000 + 1200 + n);
      s.field_pic = n < 2;
      s.direct8x8 = 1;
      s.slice_type = n % 2 == 0 ? EZ_SLICE_I : EZ_SLICE_P;
      whole_picture(s, 8, 16);
      s.metric = 1;
      run_slice(s);
    end
  endtask

  // REFUSED CODES AT THE STOP BIT
  // A one-MB 4:0:0 I slice of I_16x16_0_0_0 (mb_type 1) with mb_qp_delta 0,
  // whose DC block ends in a code that no table entry starts with, followed
  // at once by the stop bit. Every bit of such a code lies before the stop
  // bit, so it is DEC_SYNTAX. A code that reads the stop bit is DEC_TRUNC.
  task automatic refused_codes();
    slice_t s;
    string  names [5] = '{"token_15", "token_16", "total_zeros_16", "run_before_11", "level_prefix_20"};
    string  tails [5] = '{
        "000000000000000",
        "0000000000000000",
        "010_0000000000000000",
        "00100_0011_00000000000",
        "000101_00000000000000000000"
    };
    for (int n = 0; n < 6; n++) begin
      s = random_slice(n < 5 ? {"refused_", names[n]} : "token_past_stop", base_seed * 1000 + 1900 + n);
      s.slice_type = EZ_SLICE_I;
      whole_picture(s, 1, 1);
      s.chroma = EZ_CHROMA_400;
      // Fourteen zeros start a coeff_token of nC 0 that takes the stop bit.
      s.data = {"0101", n < 5 ? tails[n] : "00000000000000"};
      s.expect_status = n < 5 ? EZ_ST_DEC_SYNTAX : EZ_ST_DEC_TRUNC;
      s.expect_err_mb = 0;
      run_slice(s);
    end
  endtask

  // 4:2:2 AND 4:4:4 SLICES
  // They follow the 4:2:0 and 4:0:0 slices, so those keep their stimulus.
  task automatic slices_high(input int format, input int seed);
    slice_t s;
    string  tag = format == EZ_CHROMA_422 ? "422" : "444";
    for (int n = 0; n < 40; n++) begin
      random_knobs();
      s = random_slice($sformatf("s%s_%0d", tag, n), seed + n);
      s.chroma = format;
      run_slice(s);
    end

    for (int n = 0; n < 6; n++) begin
      random_knobs();
      heavy_knobs(n % 3 == 0 ? 30 : 0, n % 2 == 0 ? 1 : 40);
      s = random_slice($sformatf("heavy_%s_%0d", tag, n), seed + 50 + n);
      s.chroma = format;
      s.slice_type = n % 2 == 0 ? EZ_SLICE_I : EZ_SLICE_P;
      whole_picture(s, 4, 12);
      run_slice(s);
    end

    for (int n = 0; n < 40; n++) begin
      random_knobs();
      s = random_slice($sformatf("flip_%s_%0d", tag, n), seed + 100 + n);
      s.chroma = format;
      short_flipped(s, 1'b0);
      run_slice(s);
    end

    for (int n = 0; n < 20; n++) begin
      interlaced_knobs();
      s = n % 2 == 0 ? random_mbaff($sformatf("mbaff_%s_%0d", tag, n), seed + 150 + n) :
          random_slice($sformatf("field_%s_%0d", tag, n), seed + 150 + n);
      s.field_pic = n % 2;
      s.direct8x8 = 1;
      s.chroma = format;
      run_slice(s);
    end
  endtask

  // DEEP SLICES
  // Every format at depths 9 to 14, luma and chroma equal in two cases of three.
  function automatic slice_t random_deep(input string name, input int seed);
    slice_t s;
    s = random_slice(name, seed);
    s.chroma = $urandom_range(3);
    s.depth_luma = $urandom_range(6);
    s.depth_chroma = $urandom_range(2) != 0 ? s.depth_luma : $urandom_range(6);
    if (s.depth_luma == 0 && s.depth_chroma == 0) s.depth_luma = $urandom_range(1, 6);
    return s;
  endfunction

  // The knob of ordinary levels stays at 32767. At the depth's limit the
  // generator can pick +2^(7 + BitDepth), which no component holds, and the
  // levels at the limits come from the limit knob instead.
  task automatic slices_deep(input int seed);
    slice_t s;
    for (int n = 0; n < 60; n++) begin
      random_knobs();
      if (n % 3 == 0) begin
        void'(cv_knob(G_LEVEL_MAX, 32767));
        void'(cv_knob(G_LEVEL_LIMIT_PCT, 40));
      end
      s = random_deep($sformatf("deep_%0d", n), seed + n);
      run_slice(s);
    end

    for (int n = 0; n < 8; n++) begin
      random_knobs();
      heavy_knobs(n % 2 == 0 ? 30 : 0, 32767);
      void'(cv_knob(G_LEVEL_LIMIT_PCT, 30));
      s = random_deep($sformatf("heavy_deep_%0d", n), seed + 100 + n);
      s.slice_type = n % 2 == 0 ? EZ_SLICE_I : EZ_SLICE_P;
      whole_picture(s, 4, 8);
      run_slice(s);
    end

    for (int n = 0; n < 60; n++) begin
      random_knobs();
      void'(cv_knob(G_LEVEL_MAX, 32767));
      void'(cv_knob(G_LEVEL_LIMIT_PCT, 40));
      s = random_deep($sformatf("flip_deep_%0d", n), seed + 200 + n);
      short_flipped(s, n % 3 == 2);
      run_slice(s);
    end

    for (int n = 0; n < 16; n++) begin
      interlaced_knobs();
      s = random_deep($sformatf("il_deep_%0d", n), seed + 300 + n);
      if (n % 2 == 0) begin
        s.mbaff = 1;
        s.pic_size = 2 * s.width * $urandom_range(1, 3);
        s.first_mb = 0;
        s.mb_count = 0;
      end else s.field_pic = 1;
      s.direct8x8 = 1;
      run_slice(s);
    end
  endtask

  // MBAFF SLICES
  // first_mb counts MB pairs, and the picture has whole pair rows.
  function automatic slice_t random_mbaff(input string name, input int seed);
    slice_t s;
    s = random_slice(name, seed);
    s.mbaff = 1;
    s.direct8x8 = 1;
    s.pic_size = 2 * s.width * $urandom_range(1, 3);
    s.first_mb = $urandom_range(1) ? 0 : $urandom_range(s.pic_size / 2 - 1);
    s.mb_count = $urandom_range(1) ? 0 : 2 * $urandom_range(1, s.pic_size / 2 - s.first_mb);
    return s;
  endfunction

  initial begin
    string fixture_list;
    string metric_set;
    if ($value$plusargs("seed=%d", base_seed)) void'($urandom(base_seed));
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;
    repeat (2) @(posedge clk);

    if ($value$plusargs("slices=%s", fixture_list)) begin
      metric_name = "cavlc_dec_x264_coeffs_per_cycle";
      if ($value$plusargs("metric_set=%s", metric_set) && metric_set != "cavlc")
        metric_name = {"cavlc_dec_x264_", metric_set, "_coeffs_per_cycle"};
      run_fixtures(fixture_list);
    end else begin
      random_slices();
      check_corners();
      refused_codes();
      slices_high(EZ_CHROMA_422, base_seed * 1000 + 1400);
      check_corners_422();
      slices_high(EZ_CHROMA_444, base_seed * 1000 + 1600);
      check_corners_444();
      if ($test$plusargs("deep")) begin
        slices_deep(base_seed * 1000 + 1800);
        check_corners_deep();
      end
    end

    if (metric_cycles > 0) begin
      $display("METRIC %s %0.3f", metric_name, real'(metric_coeffs) / real'(metric_cycles));
      $display("METRIC %s_lowest %0.3f", metric_name, metric_lowest);
    end
    if (interlaced_cycles > 0) begin
      $display("METRIC %s_interlaced %0.3f", metric_name,
               real'(interlaced_coeffs) / real'(interlaced_cycles));
      $display("METRIC %s_interlaced_lowest %0.3f", metric_name, interlaced_lowest);
    end
    $display("%0d slices, %0d with words scanned past a full buffer", slices, gap_slices);
    $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
    if (failures != 0) $error("%0d checks failed", failures);
    $finish;
  end

endmodule
