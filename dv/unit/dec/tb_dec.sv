module tb_dec;

  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "dv/model/ez_model_dpi.svh"

  import "DPI-C" function int dec_gen(
    input int seed,
    input int width,
    input int pic_size,
    input int first_mb,
    input int nmb,
    input int chroma,
    input int t8x8,
    input int queue_id,
    input int slot_index
  );
  import "DPI-C" function void dec_knobs(
    input int pcm_pct,
    input int i16_pct,
    input int level_max,
    input int limit_pct,
    input int heavy
  );
  import "DPI-C" function int dec_ctx_init(input int idx);
  import "DPI-C" function void dec_depths(
    input int luma,
    input int chroma
  );
  import "DPI-C" function void dec_inject(
    input int kind,
    input int mb_index
  );
  import "DPI-C" function int dec_encode();
  import "DPI-C" function int dec_byte(input int i);
  import "DPI-C" function int dec_beat_count();
  import "DPI-C" function int dec_beat_word(
    input int i,
    input int w
  );
  import "DPI-C" function int dec_bins();
  import "DPI-C" function void dec_setup(
    input int width,
    input int pic_size,
    input int first_mb,
    input int chroma,
    input int t8x8
  );
  import "DPI-C" function void dec_set_init(
    input int idx,
    input int state
  );
  import "DPI-C" function void dec_put_beat(
    input int w0,
    input int w1,
    input int w2,
    input int w3
  );
  import "DPI-C" function void dec_put_byte(input int v);
  import "DPI-C" function int dec_reencode();

  // SETTINGS
  int   stall_pct = 20;
  int   gap_pct = 10;
  int   failures = 0;
  int   passes = 0;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic job_valid = 1'b0;
  logic job_ready;
  logic [EZ_JOB_W-1:0] job = '0;
  logic abort = 1'b0;
  logic done_valid;
  logic [7:0] done_status;
  logic [EZ_MB_ADDR_W-1:0] done_mb_count;
  logic [EZ_MB_ADDR_W-1:0] done_err_mb;
  logic [31:0] done_out_bytes;
  logic [31:0] done_bins;
  logic [31:0] done_cycles;
  logic fe_job_start;
  logic [EZ_JOB_W-1:0] fe_job;
  logic rbsp_valid;
  logic rbsp_ready;
  logic [31:0] rbsp_data;
  logic rbsp_last;
  logic [5:0] rbsp_bits;
  logic fe_drain;
  logic fe_err_valid = 1'b0;
  logic [7:0] fe_err_code = 8'd0;
  logic fe_done = 1'b0;
  logic dec_init_start;
  logic dec_init_islice;
  logic [1:0] dec_init_idc;
  logic [5:0] dec_init_qp;
  logic dec_init_busy;
  logic [EZ_CTX_BANK_W-1:0] dec_state;
  logic [1:0] dec_wr_en;
  logic [EZ_CTX_IDX_W-1:0] dec_wr_addr0;
  logic [6:0] dec_wr_data0;
  logic [EZ_CTX_IDX_W-1:0] dec_wr_addr1;
  logic [6:0] dec_wr_data1;
  logic nbr_slice_start;
  logic [17:0] nbr_slice_first_mb;
  logic [9:0] nbr_slice_width_mbs;
  logic nbr_req_valid;
  logic nbr_req_ready;
  logic [17:0] nbr_req_mb_addr;
  logic nbr_rsp_valid;
  logic nbr_rsp_ready;
  logic nbr_rsp_left_avail;
  logic nbr_rsp_top_avail;
  logic [EZ_NBR_W-1:0] nbr_rsp_left;
  logic [EZ_NBR_W-1:0] nbr_rsp_top;
  logic nbr_upd_valid;
  logic nbr_upd_ready;
  logic [17:0] nbr_upd_mb_addr;
  logic [EZ_NBR_W-1:0] nbr_upd_right;
  logic [EZ_NBR_W-1:0] nbr_upd_bottom;
  logic nbr_slice_mbaff;
  logic nbr_req_field;
  logic nbr_req_infer;
  logic nbr_rsp_field;
  logic nbr_rsp_left_pair_field;
  logic nbr_rsp_top_pair_field;
  logic nbr_rsp_inferred_field;
  logic nbr_upd_field;
  logic rec_start;
  logic rec_stream;
  logic [31:0] rec_out_cap;
  logic [3:0] rec_queue;
  logic rec_valid;
  logic rec_ready;
  logic [127:0] rec_data;
  logic [1:0] rec_kind;
  logic rec_overflow;
  logic [17:0] rec_overflow_mb;
  logic rec_done_valid;
  logic [31:0] rec_done_bytes;
  logic [17:0] rec_done_mb_count;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic [127:0] m_axis_tdata;
  logic [3:0] m_axis_tid;
  logic m_axis_tlast;
  logic wr_valid;
  logic wr_ready = 1'b0;
  logic [127:0] wr_data;
  logic wr_last;
  logic [4:0] wr_bytes;

  ez_dec_cabac u_dec (
      .clk                    (clk),
      .aresetn                (aresetn),
      .job_valid              (job_valid),
      .job_ready              (job_ready),
      .job                    (job),
      .abort                  (abort),
      .done_valid             (done_valid),
      .done_status            (done_status),
      .done_mb_count          (done_mb_count),
      .done_err_mb            (done_err_mb),
      .done_out_bytes         (done_out_bytes),
      .done_bins              (done_bins),
      .done_cycles            (done_cycles),
      .fe_job_start           (fe_job_start),
      .fe_job                 (fe_job),
      .rbsp_valid             (rbsp_valid),
      .rbsp_ready             (rbsp_ready),
      .rbsp_data              (rbsp_data),
      .rbsp_last              (rbsp_last),
      .rbsp_bits              (rbsp_bits),
      .fe_drain               (fe_drain),
      .fe_err_valid           (fe_err_valid),
      .fe_err_code            (fe_err_code),
      .fe_done                (fe_done),
      .dec_init_start         (dec_init_start),
      .dec_init_islice        (dec_init_islice),
      .dec_init_idc           (dec_init_idc),
      .dec_init_qp            (dec_init_qp),
      .dec_init_busy          (dec_init_busy),
      .dec_state              (dec_state),
      .dec_wr_en              (dec_wr_en),
      .dec_wr_addr0           (dec_wr_addr0),
      .dec_wr_data0           (dec_wr_data0),
      .dec_wr_addr1           (dec_wr_addr1),
      .dec_wr_data1           (dec_wr_data1),
      .nbr_slice_start        (nbr_slice_start),
      .nbr_slice_first_mb     (nbr_slice_first_mb),
      .nbr_slice_width_mbs    (nbr_slice_width_mbs),
      .nbr_req_valid          (nbr_req_valid),
      .nbr_req_ready          (nbr_req_ready),
      .nbr_req_mb_addr        (nbr_req_mb_addr),
      .nbr_rsp_valid          (nbr_rsp_valid),
      .nbr_rsp_ready          (nbr_rsp_ready),
      .nbr_rsp_left_avail     (nbr_rsp_left_avail),
      .nbr_rsp_top_avail      (nbr_rsp_top_avail),
      .nbr_rsp_left           (nbr_rsp_left),
      .nbr_rsp_top            (nbr_rsp_top),
      .nbr_upd_valid          (nbr_upd_valid),
      .nbr_upd_ready          (nbr_upd_ready),
      .nbr_upd_mb_addr        (nbr_upd_mb_addr),
      .nbr_upd_right          (nbr_upd_right),
      .nbr_upd_bottom         (nbr_upd_bottom),
      .nbr_slice_mbaff        (nbr_slice_mbaff),
      .nbr_req_field          (nbr_req_field),
      .nbr_req_infer          (nbr_req_infer),
      .nbr_rsp_field          (nbr_rsp_field),
      .nbr_rsp_left_pair_field(nbr_rsp_left_pair_field),
      .nbr_rsp_top_pair_field (nbr_rsp_top_pair_field),
      .nbr_rsp_inferred_field (nbr_rsp_inferred_field),
      .nbr_upd_field          (nbr_upd_field),
      .rec_start              (rec_start),
      .rec_stream             (rec_stream),
      .rec_out_cap            (rec_out_cap),
      .rec_queue              (rec_queue),
      .rec_valid              (rec_valid),
      .rec_ready              (rec_ready),
      .rec_data               (rec_data),
      .rec_kind               (rec_kind),
      .rec_overflow           (rec_overflow),
      .rec_overflow_mb        (rec_overflow_mb),
      .rec_done_valid         (rec_done_valid),
      .rec_done_bytes         (rec_done_bytes),
      .rec_done_mb_count      (rec_done_mb_count)
  );

  ez_dec_rec u_rec (
      .clk          (clk),
      .aresetn      (aresetn),
      .start        (rec_start),
      .stream       (rec_stream),
      .out_cap      (rec_out_cap),
      .job_queue    (rec_queue),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_data     (rec_data),
      .rec_kind     (rec_kind),
      .overflow     (rec_overflow),
      .overflow_mb  (rec_overflow_mb),
      .done_valid   (rec_done_valid),
      .done_bytes   (rec_done_bytes),
      .done_mb_count(rec_done_mb_count),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tlast (m_axis_tlast),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_bytes     (wr_bytes)
  );

  ez_nbr_store u_nbr (
      .clk                (clk),
      .aresetn            (aresetn),
      .slice_start        (nbr_slice_start),
      .slice_first_mb     (nbr_slice_first_mb),
      .slice_width_mbs    (nbr_slice_width_mbs),
      .req_valid          (nbr_req_valid),
      .req_ready          (nbr_req_ready),
      .req_mb_addr        (nbr_req_mb_addr),
      .rsp_valid          (nbr_rsp_valid),
      .rsp_ready          (nbr_rsp_ready),
      .rsp_left_avail     (nbr_rsp_left_avail),
      .rsp_top_avail      (nbr_rsp_top_avail),
      .rsp_left           (nbr_rsp_left),
      .rsp_top            (nbr_rsp_top),
      .upd_valid          (nbr_upd_valid),
      .upd_ready          (nbr_upd_ready),
      .upd_mb_addr        (nbr_upd_mb_addr),
      .upd_right          (nbr_upd_right),
      .upd_bottom         (nbr_upd_bottom),
      .slice_mbaff        (nbr_slice_mbaff),
      .slice_chroma       (fe_job[EZ_J_DESC+EZ_D_CHROMA+:2]),
      .req_field          (nbr_req_field),
      .req_infer          (nbr_req_infer),
      .rsp_field          (nbr_rsp_field),
      .rsp_left_pair_field(nbr_rsp_left_pair_field),
      .rsp_top_pair_field (nbr_rsp_top_pair_field),
      .rsp_inferred_field (nbr_rsp_inferred_field),
      .upd_field          (nbr_upd_field)
  );

  // CONTEXT BANK MODEL
  // Initial states come from the generator, so every pStateIdx is exercised.
  // Streams from other encoders use the real bank and its init tables.
  logic [EZ_CTX_BANK_W-1:0] bank;
  logic [EZ_CTX_BANK_W-1:0] real_state;
  logic real_busy;
  logic real_ctx = 1'b0;
  int init_count = 0;
  assign dec_state = real_ctx ? real_state : bank;
  assign dec_init_busy = real_ctx ? real_busy : init_count != 0;

  ez_ctx_mem u_ctx (
      .clk            (clk),
      .aresetn        (aresetn),
      .enc_init_start (1'b0),
      .enc_init_islice(1'b0),
      .enc_init_idc   (2'd0),
      .enc_init_qp    (6'd0),
      .enc_init_busy  (),
      .dec_init_start (dec_init_start && real_ctx),
      .dec_init_islice(dec_init_islice),
      .dec_init_idc   (dec_init_idc),
      .dec_init_qp    (dec_init_qp),
      .dec_init_busy  (real_busy),
      .enc_state      (),
      .enc_wr_en      (2'b00),
      .enc_wr_addr0   ({EZ_CTX_IDX_W{1'b0}}),
      .enc_wr_addr1   ({EZ_CTX_IDX_W{1'b0}}),
      .enc_wr_data0   (7'd0),
      .enc_wr_data1   (7'd0),
      .snap_take      (1'b0),
      .snap_hold      (1'b0),
      .snap_load      (1'b0),
      .snap_state     (),
      .dec_state      (real_state),
      .dec_wr_en      (dec_wr_en & {2{real_ctx}}),
      .dec_wr_addr0   (dec_wr_addr0),
      .dec_wr_addr1   (dec_wr_addr1),
      .dec_wr_data0   (dec_wr_data0),
      .dec_wr_data1   (dec_wr_data1)
  );

  // The states at the end of init feed the re-encoding check.
  logic [EZ_CTX_BANK_W-1:0] init_snapshot;
  logic busy_seen = 1'b0;
  always @(posedge clk) begin
    if (dec_init_start) busy_seen <= 1'b1;
    else if (busy_seen && !dec_init_busy) begin
      busy_seen <= 1'b0;
      init_snapshot <= dec_state;
    end
  end

  // Back-to-back jobs take the states saved with their slices, in order.
  logic [EZ_CTX_STATE_W-1:0] pair_ctx[2][EZ_CTX_COUNT];
  int pair_init_next = -1;

  always @(posedge clk) begin
    if (dec_init_start) init_count <= 29;
    else if (init_count != 0) begin
      init_count <= init_count - 1;
      if (init_count == 1 && pair_init_next >= 0) begin
        for (int c = 0; c < EZ_CTX_COUNT; c++)
        bank[c*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] <= pair_ctx[pair_init_next][c];
        pair_init_next = pair_init_next == 0 ? 1 : -1;
      end else if (init_count == 1) begin
        for (int c = 0; c < EZ_CTX_COUNT; c++)
        bank[c*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] <= 7'(dec_ctx_init(c));
      end
    end
    if (dec_wr_en[0]) bank[dec_wr_addr0*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] <= dec_wr_data0;
    if (dec_wr_en[1]) bank[dec_wr_addr1*EZ_CTX_STATE_W+:EZ_CTX_STATE_W] <= dec_wr_data1;
  end

  // FRONT END MODEL
  byte unsigned stream_bytes[$];
  int stream_bits = 0;
  int word_index = 0;
  int word_count = 0;
  logic fe_active = 1'b0;
  logic offer = 1'b0;
  int drain_delay = 0;

  // The word is rebuilt whenever the bytes or the index change.
  logic [31:0] word_data;
  always_comb begin
    word_data = '0;
    for (int i = 0; i < 4; i++)
    if (4 * word_index + i < stream_bytes.size())
      word_data[31-8*i-:8] = stream_bytes[4*word_index+i];
  end

  assign rbsp_valid = fe_active && offer;
  assign rbsp_data  = word_data;
  assign rbsp_last  = word_index == word_count - 1;
  assign rbsp_bits  = rbsp_last ? 6'(stream_bits - 32 * (word_count - 1)) : 6'd32;

  // A back-to-back job brings its own input, taken at its start. The job
  // before it starts first and keeps the current input.
  byte unsigned next_stream[$];
  logic next_stream_valid = 1'b0;
  logic next_stream_skip = 1'b0;

  always @(posedge clk) begin
    fe_done <= 1'b0;
    if (fe_active && !offer) offer <= $urandom_range(99) >= gap_pct;
    if (fe_job_start) begin
      if (next_stream_valid && next_stream_skip) begin
        next_stream_skip = 1'b0;
      end else if (next_stream_valid) begin
        stream_bytes = next_stream;
        stream_bits = stream_bytes.size() * 8;
        word_count = (stream_bytes.size() + 3) / 4;
        next_stream_valid = 1'b0;
      end
      fe_active  <= word_count > 0;
      word_index <= 0;
      if (word_count == 0) fe_done <= 1'b1;
    end else if (fe_drain) begin
      fe_active   <= 1'b0;
      drain_delay <= 3;
    end else if (rbsp_valid && rbsp_ready) begin
      offer <= $urandom_range(99) >= gap_pct;
      word_index <= word_index + 1;
      if (rbsp_last) begin
        fe_active <= 1'b0;
        fe_done   <= 1'b1;
      end
    end
    if (drain_delay != 0) begin
      drain_delay <= drain_delay - 1;
      if (drain_delay == 1) fe_done <= 1'b1;
    end
  end

  // OUTPUT SINK
  logic [127:0] got[$];
  logic got_last_seen = 1'b0;
  logic got_bad_framing = 1'b0;
  logic out_stream = 1'b0;
  logic [3:0] out_queue = 4'd0;

  // With a second job pending, the first last beat ends the first job and
  // switches the port and queue that the beats must come on.
  logic pair_pending = 1'b0;
  int pair_split = 0;
  logic next_out_stream = 1'b0;
  logic [3:0] next_out_queue = 4'd0;
  wire sink_last = (m_axis_tvalid && m_axis_tready && m_axis_tlast) || (wr_valid && wr_ready && wr_last);

  always @(posedge clk) begin
    m_axis_tready <= $urandom_range(99) >= stall_pct;
    wr_ready <= $urandom_range(99) >= stall_pct;
    if (m_axis_tvalid && m_axis_tready) begin
      got.push_back(m_axis_tdata);
      if (!out_stream || m_axis_tid != out_queue || got_last_seen) got_bad_framing <= 1'b1;
    end
    if (wr_valid && wr_ready) begin
      got.push_back(wr_data);
      if (out_stream || got_last_seen) got_bad_framing <= 1'b1;
      if (!wr_last && wr_bytes != 5'd16) got_bad_framing <= 1'b1;
    end
    if (sink_last) begin
      if (pair_pending) begin
        pair_pending <= 1'b0;
        pair_split = got.size();
        out_stream <= next_out_stream;
        out_queue  <= next_out_queue;
      end else begin
        got_last_seen <= 1'b1;
      end
    end
  end

  // DONE LOG
  typedef struct {
    logic [7:0] status;
    logic [17:0] mb_count;
    logic [17:0] err_mb;
    logic [31:0] out_bytes;
    logic [31:0] bin_count;
    longint cycle;
  } done_t;
  done_t done_log[$];
  longint cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (done_valid)
      done_log.push_back('{done_status, done_mb_count, done_err_mb, done_out_bytes, done_bins,
                         cycle_count});
  end

  `include "ez_cycle_watchdog.svh"
  initial watchdog_verdict = "0 passed, 1 failed";

  // The limit of one job is several times what it needs with the slowest
  // input and output the testbench gives, counted from its bins, input
  // bytes, output beats and MBs.
  function automatic longint job_limit(input int bin_count, input int byte_count, input int beats,
                                       input int mbs);
    return 20000 + 8 * longint'(bin_count) + 32 * longint'(byte_count) + 16 * longint'(beats) + 400 * longint'(mbs);
  endfunction

  ez_hs_chk #(
      .WIDTH(133)
  ) u_maxis_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (m_axis_tvalid),
      .ready  (m_axis_tready),
      .data   ({m_axis_tid, m_axis_tlast, m_axis_tdata})
  );

  ez_hs_chk #(
      .WIDTH(134)
  ) u_wr_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .data   ({wr_bytes, wr_last, wr_data})
  );

  // BIN LOOP COVERAGE
  // Counted at the engine's request port from the testbench's own view of
  // the handshakes. Every counter must be reached by the default and P and B
  // runs.
  wire loop_fire = u_dec.u_bad.req_valid && u_dec.u_bad.req_ready;
  wire loop_paired = loop_fire && u_dec.u_bad.pair_done;
  wire loop_b_regular = !u_dec.u_bad.pair_bypass[u_dec.u_bad.bin];
  wire [EZ_CTX_IDX_W-1:0] loop_b_ctx = u_dec.u_bad.bin ? u_dec.u_bad.pair_ctx1 : u_dec.u_bad.pair_ctx0;
  wire [3:0] loop_resid_state = u_dec.u_parse.u_mb_resid.u_resid.state_reg;
  wire [5:0] loop_parse_state = 6'(u_dec.u_parse.state_reg);
  logic loop_paired_q = 1'b0;
  logic loop_b_written_q = 1'b0;
  logic [EZ_CTX_IDX_W-1:0] loop_b_ctx_q = '0;
  logic [6:0] loop_used_q = '0;
  logic [3:0] loop_resid_state_q = '0;
  logic [5:0] loop_parse_state_q = '0;
  int cover_boundary = 0;  // a pair, then at once a request of another element
  int cover_forward = 0;  // a context written by a pair, read by the next request
  int cover_full_pairs = 0;  // pairs in consecutive cycles using 14 bits or more together
  int cover_tight_pair = 0;  // a pair taken with 14 to 20 bits in the buffer
  int cover_end_phase[8] = '{default: 0};  // end_of_slice_flag by bit phase
  int cover_end_in_pair = 0;  // input ending under a pair request

  always @(posedge clk) begin
    if (loop_fire) begin
      if (loop_paired_q && (loop_resid_state_q != loop_resid_state || loop_parse_state_q != loop_parse_state))
        cover_boundary++;
      if (loop_b_written_q && (u_dec.u_bad.req_ctx == loop_b_ctx_q ||
          (u_dec.u_bad.pair_valid != 2'b00 && (u_dec.u_bad.pair_ctx0 == loop_b_ctx_q ||
          u_dec.u_bad.pair_ctx1 == loop_b_ctx_q))))
        cover_forward++;
      if (loop_paired && loop_paired_q && loop_used_q + u_dec.u_bad.used >= 7'd14)
        cover_full_pairs++;
      if (loop_paired && u_dec.u_bad.avail <= 7'd20) cover_tight_pair++;
      if (u_dec.u_bad.req_kind == 3'd2 && u_dec.u_bad.term_bin)
        cover_end_phase[u_dec.u_bad.bit_phase]++;
    end
    if (u_dec.u_bad.req_valid && u_dec.u_bad.in_end_reg && u_dec.u_bad.pair_valid != 2'b00 &&
        u_dec.u_bad.avail < 7'd14)
      cover_end_in_pair++;
    loop_paired_q <= loop_paired;
    loop_b_written_q <= loop_paired && loop_b_regular;
    loop_b_ctx_q <= loop_b_ctx;
    loop_used_q <= loop_fire ? u_dec.u_bad.used : 7'd0;
    loop_resid_state_q <= loop_resid_state;
    loop_parse_state_q <= loop_parse_state;
  end

  task automatic check_loop_cover(input string name);
    $display(
        "bin loop: %0d pairs at an element boundary, %0d pair writes read at once, %0d full pair runs, %0d pairs on 14 to 20 bits, %0d pair requests at the input end",
        cover_boundary, cover_forward, cover_full_pairs, cover_tight_pair, cover_end_in_pair);
    $display("end_of_slice_flag by bit phase: %0d %0d %0d %0d %0d %0d %0d %0d", cover_end_phase[0],
             cover_end_phase[1], cover_end_phase[2], cover_end_phase[3], cover_end_phase[4],
             cover_end_phase[5], cover_end_phase[6], cover_end_phase[7]);
    check(cover_boundary > 0, name, "no pair was followed at once by another element");
    check(cover_forward > 0, name, "no context written by a pair was read by the next request");
    check(cover_full_pairs > 0, name, "no pairs used 14 bits in consecutive cycles");
    check(cover_tight_pair > 0, name, "no pair was taken with 14 to 20 bits in the buffer");
    check(cover_end_in_pair > 0, name, "no input ended under a pair request");
    for (int p = 0; p < 8; p++)
      check(cover_end_phase[p] > 0, name, $sformatf("no slice ended at bit phase %0d", p));
  endtask

  // JOB HELPERS
  typedef struct {
    string name;
    int seed;
    int width;
    int first_mb;
    int nmb;
    int pic_size;
    int chroma;
    int t8x8;
    int stream;
    int out_cap;
    int cut_bytes;
    int job_abort;
    int slice_type;
    int expect_status;
    int expect_err_mb;
    int expect_mb_count;
    int abort_at;  // cycles after the job is taken, 0 for none
    int fe_error_at;
    int bad_offset;  // first nine bits set, an offset of 511
    int cavlc;
    int mbaff;
    string bits;  // CAVLC slice data bits in place of the generated slice, stop bit included
  } job_t;

  logic [127:0] expected[$];
  int expected_bins;
  longint total_bins = 0;
  longint total_cycles = 0;

  task automatic check(input bit ok, input string name, input string what);
    if (!ok) begin
      $error("%s: %s", name, what);
      failures++;
    end
  endtask

  task automatic run_job(input job_t j);
    int nbits;
    int queue_id;
    int slot_index;
    int record_beats;
    logic [127:0] trailer;
    longint limit;
    queue_id   = j.seed % 16;
    slot_index = j.seed % 65536;
    void'(dec_gen(
        j.seed, j.width, j.pic_size, j.first_mb, j.nmb, j.chroma, j.t8x8, queue_id, slot_index
    ));
    nbits = dec_encode();
    expected.delete();
    record_beats = j.bits != "" ? 0 : dec_beat_count();
    for (int i = 0; i < record_beats; i++) begin
      logic [127:0] b;
      for (int w = 0; w < 4; w++) b[32*w+:32] = 32'(dec_beat_word(i, w));
      expected.push_back(b);
    end
    expected_bins = dec_bins();
    stream_bytes.delete();
    for (int i = 0; i < nbits / 8 - j.cut_bytes; i++) stream_bytes.push_back(8'(dec_byte(i)));
    if (j.bits != "") begin
      int k = 0;
      stream_bytes.delete();
      for (int i = 0; i < j.bits.len(); i++) begin
        if (j.bits[i] == "_") continue;
        if (k % 8 == 0) stream_bytes.push_back(8'd0);
        if (j.bits[i] == "1") stream_bytes[k/8][7-k%8] = 1'b1;
        k++;
      end
      expected_bins = 0;
    end
    if (j.bad_offset != 0) begin
      stream_bytes[0] = 8'hff;
      stream_bytes[1] = stream_bytes[1] | 8'h80;
    end
    stream_bits = stream_bytes.size() * 8;
    word_count  = (stream_bytes.size() + 3) / 4;
    got.delete();
    got_last_seen = 1'b0;
    got_bad_framing = 1'b0;
    out_stream = j.stream != 0;
    out_queue = 4'(queue_id);

    job = '0;
    job[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = 2'(j.slice_type);
    job[EZ_J_DESC+EZ_D_ENTROPY] = j.cavlc != 0;
    job[EZ_J_DESC+EZ_D_MBAFF] = j.mbaff != 0;
    job[EZ_J_DESC+EZ_D_SLICE_QP+:6] = 6'd26;
    job[EZ_J_DESC+EZ_D_CHROMA+:2] = 2'(j.chroma);
    job[EZ_J_DESC+EZ_D_DEPTH_LUMA+:EZ_DEPTH_W] = EZ_DEPTH_W'(depth_luma);
    job[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W] = EZ_DEPTH_W'(depth_chroma);
    job[EZ_J_DESC+EZ_D_T8X8] = j.t8x8 != 0;
    job[EZ_J_DESC+EZ_D_WIDTH+:10] = 10'(j.width);
    job[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'(j.pic_size);
    job[EZ_J_DESC+EZ_D_FIRST_MB+:18] = 18'(j.first_mb);
    job[EZ_J_DESC+EZ_D_IN_LEN+:32] = 32'(stream_bytes.size());
    job[EZ_J_DESC+EZ_D_OUT_CAP+:32] = 32'(j.out_cap);
    job[EZ_J_QUEUE+:4] = 4'(queue_id);
    job[EZ_J_INDEX+:16] = 16'(slot_index);
    job[EZ_J_STREAM] = j.stream != 0;
    job[EZ_J_ABORT] = j.job_abort != 0;
    limit = job_limit(expected_bins, stream_bytes.size(), expected.size() + 1, j.nmb);
    arm({j.name, " job taken"}, limit);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    arm({j.name, " done"}, limit);
    if (j.abort_at > 0) begin
      repeat (j.abort_at) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    if (j.fe_error_at > 0) begin
      repeat (j.fe_error_at) @(posedge clk);
      fe_err_valid <= 1'b1;
      fe_err_code  <= EZ_ST_BUS_ERR;
      @(posedge clk);
      fe_err_valid <= 1'b0;
    end

    do @(posedge clk); while (!done_valid);
    disarm();
    repeat (2) @(posedge clk);

    // RESULTS
    check(done_status == 8'(j.expect_status), j.name, $sformatf(
          "status %h, expected %h", done_status, 8'(j.expect_status)));
    if (j.expect_status == EZ_ST_OK) begin
      check(done_mb_count == 18'(j.nmb), j.name, $sformatf("mb_count %0d", done_mb_count));
      check(done_err_mb == 0, j.name, "err_mb not zero");
      check(done_bins == 32'(expected_bins), j.name, $sformatf(
            "bins %0d, expected %0d", done_bins, expected_bins));
      check(got.size() == expected.size() + 1, j.name, $sformatf(
            "%0d beats, expected %0d", got.size(), expected.size() + 1));
      total_bins += done_bins;
      total_cycles += done_cycles;
    end else begin
      if (j.expect_err_mb >= 0)
        check(done_err_mb == 18'(j.expect_err_mb), j.name, $sformatf(
              "err_mb %0d, expected %0d", done_err_mb, j.expect_err_mb));
      if (j.expect_mb_count >= 0)
        check(done_mb_count == 18'(j.expect_mb_count), j.name, $sformatf(
              "mb_count %0d, expected %0d", done_mb_count, j.expect_mb_count));
      check(got.size() >= 1, j.name, "no trailer");
      // A failing job names the first MB it did not output.
      check(done_err_mb == 18'(j.first_mb) + done_mb_count, j.name,
            "err_mb is not the first MB left out");
    end
    for (int i = 0; i + 1 < got.size() && i < expected.size(); i++)
      if (got[i] !== expected[i]) begin
        check(1'b0, j.name, $sformatf("beat %0d is %h, expected %h", i, got[i], expected[i]));
        break;
      end
    check(!got_bad_framing && got_last_seen, j.name, "output framing");
    if (got.size() >= 1) begin
      trailer = got[got.size()-1];
      check(trailer[EZ_R_TAG+:4] == EZ_TAG_TRAILER, j.name, "trailer tag");
      check(trailer[EZ_R_T_STATUS+:8] == done_status, j.name, "trailer status");
      check(trailer[EZ_R_T_MB_COUNT+:18] == done_mb_count, j.name, "trailer mb_count");
      check(trailer[EZ_R_T_ERR_MB+:18] == done_err_mb, j.name, "trailer err_mb");
      check(trailer[EZ_R_T_QUEUE+:4] == 4'(queue_id), j.name, "trailer queue_id");
      check(trailer[EZ_R_T_INDEX+:16] == 16'(slot_index), j.name, "trailer slot_index");
    end
    if (j.stream != 0 || j.out_cap >= 16)
      check(done_out_bytes == 32'(16 * got.size()), j.name, "out_bytes");
    if (j.stream == 0) check(done_out_bytes <= 32'(j.out_cap), j.name, "out_bytes above out_cap");
    $display("%s: status %h, %0d MBs, %0d beats, %0d bins in %0d cycles", j.name, done_status,
             done_mb_count, got.size(), done_bins, done_cycles);
  endtask

  function automatic job_t ok_job(string name, int seed, int width, int first_mb, int nmb,
                                  int chroma, int t8x8, int stream);
    job_t j;
    j.name = name;
    j.seed = seed;
    j.width = width;
    j.first_mb = first_mb;
    j.nmb = nmb;
    j.pic_size = first_mb + nmb + (seed % 3);
    j.chroma = chroma;
    j.t8x8 = t8x8;
    j.stream = stream;
    j.out_cap = 32'h7fff_ffff;
    j.cut_bytes = 0;
    j.job_abort = 0;
    j.slice_type = 2;
    j.expect_status = 0;
    j.expect_err_mb = 0;
    j.expect_mb_count = -1;
    j.abort_at = 0;
    j.fe_error_at = 0;
    j.bad_offset = 0;
    j.cavlc = 0;
    j.mbaff = 0;
    j.bits = "";
    return j;
  endfunction

  // BACK-TO-BACK JOBS
  // The second job is offered while the first one runs, as the scheduler
  // does, so the decoder takes it while the first one's records drain.
  localparam int PAIR_PLAIN = 0;
  localparam int PAIR_ABORT_AFTER_TAKE = 1;  // abort pulse in the cycle after the second job is taken
  localparam int PAIR_ABORT_IN_DRAIN = 2;  // abort pulse while the first job drains, second offered after
  localparam int PAIR_MARKED = 3;  // second job carries the abort flag

  byte unsigned pair_bytes[2][$];
  logic [127:0] pair_expected[2][$];
  int pair_bins[2];
  logic [EZ_JOB_W-1:0] pair_job[2];

  task automatic pair_slice(input int k, input job_t j);
    int nbits;
    int queue_id = j.seed % 16;
    int slot_index = j.seed % 65536;
    void'(dec_gen(
        j.seed, j.width, j.pic_size, j.first_mb, j.nmb, j.chroma, j.t8x8, queue_id, slot_index
    ));
    nbits = dec_encode();
    pair_expected[k].delete();
    for (int i = 0; i < dec_beat_count(); i++) begin
      logic [127:0] b;
      for (int w = 0; w < 4; w++) b[32*w+:32] = 32'(dec_beat_word(i, w));
      pair_expected[k].push_back(b);
    end
    pair_bins[k] = dec_bins();
    for (int c = 0; c < EZ_CTX_COUNT; c++) pair_ctx[k][c] = 7'(dec_ctx_init(c));
    pair_bytes[k].delete();
    for (int i = 0; i < nbits / 8; i++) pair_bytes[k].push_back(8'(dec_byte(i)));
    pair_job[k] = '0;
    pair_job[k][EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = 2'(j.slice_type);
    pair_job[k][EZ_J_DESC+EZ_D_SLICE_QP+:6] = 6'd26;
    pair_job[k][EZ_J_DESC+EZ_D_CHROMA+:2] = 2'(j.chroma);
    pair_job[k][EZ_J_DESC+EZ_D_T8X8] = j.t8x8 != 0;
    pair_job[k][EZ_J_DESC+EZ_D_WIDTH+:10] = 10'(j.width);
    pair_job[k][EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'(j.pic_size);
    pair_job[k][EZ_J_DESC+EZ_D_FIRST_MB+:18] = 18'(j.first_mb);
    pair_job[k][EZ_J_DESC+EZ_D_IN_LEN+:32] = 32'(nbits / 8);
    pair_job[k][EZ_J_DESC+EZ_D_OUT_CAP+:32] = 32'(j.out_cap);
    pair_job[k][EZ_J_QUEUE+:4] = 4'(queue_id);
    pair_job[k][EZ_J_INDEX+:16] = 16'(slot_index);
    pair_job[k][EZ_J_STREAM] = j.stream != 0;
    pair_job[k][EZ_J_ABORT] = j.job_abort != 0;
  endtask

  task automatic check_pair_job(input job_t j, input int k, input done_t d, input int first_beat,
                                input int beat_count);
    logic [127:0] trailer;
    string name = j.name;
    check(d.status == 8'(j.expect_status), name, $sformatf(
          "status %h, expected %h", d.status, 8'(j.expect_status)));
    if (j.expect_status == EZ_ST_OK) begin
      check(d.mb_count == 18'(j.nmb), name, $sformatf("mb_count %0d", d.mb_count));
      check(d.err_mb == 0, name, "err_mb not zero");
      check(d.bin_count == 32'(pair_bins[k]), name, $sformatf(
            "bins %0d, expected %0d", d.bin_count, pair_bins[k]));
      check(beat_count == pair_expected[k].size() + 1, name, $sformatf(
            "%0d beats, expected %0d", beat_count, pair_expected[k].size() + 1));
    end else begin
      if (j.expect_err_mb >= 0)
        check(d.err_mb == 18'(j.expect_err_mb), name, $sformatf(
              "err_mb %0d, expected %0d", d.err_mb, j.expect_err_mb));
      if (j.expect_mb_count >= 0)
        check(d.mb_count == 18'(j.expect_mb_count), name, $sformatf(
              "mb_count %0d, expected %0d", d.mb_count, j.expect_mb_count));
    end
    for (int i = 0; i + 1 < beat_count && i < pair_expected[k].size(); i++)
      if (got[first_beat+i] !== pair_expected[k][i]) begin
        check(1'b0, name, $sformatf(
              "beat %0d is %h, expected %h", i, got[first_beat+i], pair_expected[k][i]));
        break;
      end
    check(beat_count >= 1, name, "no trailer");
    if (beat_count >= 1) begin
      trailer = got[first_beat+beat_count-1];
      check(trailer[EZ_R_TAG+:4] == EZ_TAG_TRAILER, name, "trailer tag");
      check(trailer[EZ_R_T_STATUS+:8] == d.status, name, "trailer status");
      check(trailer[EZ_R_T_MB_COUNT+:18] == d.mb_count, name, "trailer mb_count");
      check(trailer[EZ_R_T_ERR_MB+:18] == d.err_mb, name, "trailer err_mb");
      check(trailer[EZ_R_T_QUEUE+:4] == 4'(j.seed % 16), name, "trailer queue_id");
      check(trailer[EZ_R_T_INDEX+:16] == 16'(j.seed % 65536), name, "trailer slot_index");
    end
    if (j.stream != 0 || j.out_cap >= 16)
      check(d.out_bytes == 32'(16 * beat_count), name, "out_bytes");
    if (j.stream == 0) check(d.out_bytes <= 32'(j.out_cap), name, "out_bytes above out_cap");
    $display("%s: status %h, %0d MBs, %0d beats, %0d bins", name, d.status, d.mb_count, beat_count,
             d.bin_count);
  endtask

  task automatic run_pair(input job_t a, input job_t b, input int mode);
    longint first_taken;
    longint second_taken;
    longint first_limit;
    longint second_limit;
    pair_slice(0, a);
    pair_slice(1, b);
    first_limit = job_limit(pair_bins[0], pair_bytes[0].size(), pair_expected[0].size() + 1, a.nmb);
    second_limit =
        job_limit(pair_bins[1], pair_bytes[1].size(), pair_expected[1].size() + 1, b.nmb);
    if (mode == PAIR_MARKED) pair_job[1][EZ_J_ABORT] = 1'b1;
    stream_bytes = pair_bytes[0];
    stream_bits = stream_bytes.size() * 8;
    word_count = (stream_bytes.size() + 3) / 4;
    next_stream = pair_bytes[1];
    next_stream_valid = 1'b1;
    next_stream_skip = 1'b1;
    got.delete();
    got_last_seen = 1'b0;
    got_bad_framing = 1'b0;
    out_stream = a.stream != 0;
    out_queue = 4'(a.seed % 16);
    next_out_stream = b.stream != 0;
    next_out_queue = 4'(b.seed % 16);
    pair_pending = 1'b1;
    pair_split = 0;
    pair_init_next = 0;
    done_log.delete();

    job = pair_job[0];
    arm({a.name, " job taken"}, first_limit);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    first_taken = cycle_count;
    if (mode == PAIR_ABORT_IN_DRAIN) begin
      // The first job has handed over its trailer once the decoder is ready again.
      arm({a.name, " handover"}, first_limit);
      do @(posedge clk); while (!job_ready);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    job <= pair_job[1];
    arm({b.name, " job taken"}, first_limit);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    second_taken = cycle_count;
    if (mode == PAIR_ABORT_AFTER_TAKE) begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end

    arm({b.name, " done of both jobs"}, first_limit + second_limit);
    while (done_log.size() < 2) @(posedge clk);
    disarm();
    repeat (2) @(posedge clk);
    pair_init_next = -1;

    check(!got_bad_framing && got_last_seen && !pair_pending, a.name, "output framing of the pair");
    check(second_taken > first_taken, b.name, "taken before the first job");
    if (mode != PAIR_ABORT_IN_DRAIN)
      check(done_log[0].cycle > second_taken, b.name, "not taken while the first job drained");
    check_pair_job(a, 0, done_log[0], 0, pair_split);
    check_pair_job(b, 1, done_log[1], pair_split, got.size() - pair_split);
  endtask

  // SLICES FROM ANOTHER ENCODER
  // Each slice must decode without error, and its records encoded again
  // from the same initial states must give back the slice data bit for bit.
  task automatic run_file(input string path);
    int fd;
    int width, pic_size, first_mb, qp, chroma, t8x8, slice_type, nbytes, nmb;
    int slice_count = 0;
    longint limit;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      failures++;
      return;
    end
    real_ctx = 1'b1;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        width,
        pic_size,
        first_mb,
        qp,
        chroma,
        t8x8,
        slice_type,
        nbytes,
        nmb
    ) == 9) begin
      string name = $sformatf("%s slice %0d", path, slice_count);
      int mismatch;
      stream_bytes.delete();
      for (int i = 0; i < nbytes; i++) begin
        int b;
        void'($fscanf(fd, "%h", b));
        stream_bytes.push_back(8'(b));
      end
      stream_bits = nbytes * 8;
      word_count  = (nbytes + 3) / 4;
      got.delete();
      got_last_seen = 1'b0;
      got_bad_framing = 1'b0;
      out_stream = 1'b1;
      out_queue = 4'(slice_count % 16);
      job = '0;
      job[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = 2'(slice_type);
      job[EZ_J_DESC+EZ_D_SLICE_QP+:6] = 6'(qp);
      job[EZ_J_DESC+EZ_D_CHROMA+:2] = 2'(chroma);
      job[EZ_J_DESC+EZ_D_T8X8] = t8x8 != 0;
      job[EZ_J_DESC+EZ_D_WIDTH+:10] = 10'(width);
      job[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'(pic_size);
      job[EZ_J_DESC+EZ_D_FIRST_MB+:18] = 18'(first_mb);
      job[EZ_J_DESC+EZ_D_IN_LEN+:32] = 32'(nbytes);
      job[EZ_J_QUEUE+:4] = out_queue;
      job[EZ_J_STREAM] = 1'b1;
      // No model decodes these slices, so their bins are bounded by the
      // standard's limit of 32/3 per byte and RawMbBits/32 per MB.
      limit = job_limit(11 * nbytes + 128 * nmb, nbytes, 0, nmb);
      arm({name, " job taken"}, limit);
      job_valid <= 1'b1;
      do @(posedge clk); while (!job_ready);
      job_valid <= 1'b0;
      arm({name, " done"}, limit);
      do @(posedge clk); while (!done_valid);
      disarm();
      repeat (2) @(posedge clk);
      check(done_status == EZ_ST_OK, name, $sformatf("status %h at MB %0d", done_status, done_err_mb
            ));
      check(done_mb_count == 18'(nmb), name, $sformatf(
            "mb_count %0d, expected %0d", done_mb_count, nmb));
      dec_setup(width, pic_size, first_mb, chroma, t8x8);
      for (int c = 0; c < EZ_CTX_COUNT; c++)
      dec_set_init(c, int'(init_snapshot[c*EZ_CTX_STATE_W+:EZ_CTX_STATE_W]));
      for (int i = 0; i + 1 < got.size(); i++)
      dec_put_beat(got[i][31:0], got[i][63:32], got[i][95:64], got[i][127:96]);
      for (int i = 0; i < nbytes; i++) dec_put_byte(int'(stream_bytes[i]));
      mismatch = dec_reencode();
      check(mismatch < 0, name, $sformatf("re-encoded slice differs at bit %0d", mismatch));
      total_bins += done_bins;
      total_cycles += done_cycles;
      $display("%s: status %h, %0d MBs, %0d beats, %0d bins in %0d cycles", name, done_status,
               done_mb_count, got.size(), done_bins, done_cycles);
      slice_count++;
    end
    $fclose(fd);
    real_ctx = 1'b0;
  endtask

  // MBAFF PAIR COVERAGE
  // Held skipped tops, second requests of an MB and pairs whose field flag
  // was inferred must all be seen by the interlaced runs.
  int held_tops = 0;
  int held_drops = 0;
  int second_requests = 0;
  int skipped_pairs = 0;
  logic [17:0] last_req_addr = '1;
  always @(posedge clk) begin
    if (rec_valid && rec_ready && rec_kind == 2'd1 && rec_data[120]) held_tops++;
    if (u_rec.drop_held) held_drops++;
    if (rec_valid && rec_ready && rec_kind == 2'd1 && rec_data[24] && rec_data[0] &&
        u_dec.u_parse.pair_reg[2])
      skipped_pairs++;
    if (nbr_req_valid && nbr_req_ready) begin
      if (nbr_req_mb_addr == last_req_addr) second_requests++;
      last_req_addr <= nbr_req_mb_addr;
    end
    if (nbr_slice_start) last_req_addr <= '1;
  end

  // CONTEXT BANK AFTER EVERY MB
  // The bank in the cycle after an MB's neighbor update must equal the
  // model's states after that MB.
  string ctx_job_name;
  bit ctx_watch = 1'b0;
  bit ctx_islice = 1'b0;  // contexts 11 to 59 have no I-slice initialization
  int ctx_mb = 0;
  int ctx_compared = 0;
  logic upd_taken_q = 1'b0;
  always @(posedge clk) upd_taken_q <= ctx_watch && nbr_upd_valid && nbr_upd_ready;
  always @(posedge clk) begin
    if (upd_taken_q) begin
      bit [EZ_MODEL_CTX_COUNT*EZ_CTX_STATE_W-1:0] expected_bank;
      if (ctx_mb < ez_model_ctx_snapshots(EZ_PATH_DEC)) begin
        ez_model_ctx_bank(EZ_PATH_DEC, ctx_mb, expected_bank);
        ctx_compared++;
        if (dec_state[EZ_MODEL_CTX_COUNT*EZ_CTX_STATE_W-1:0] !== expected_bank) begin
          for (int c = 0; c < EZ_MODEL_CTX_COUNT; c++)
          if (dec_state[7*c+:7] !== expected_bank[7*c+:7] && !(ctx_islice && c >= 11 && c <= 59)) begin
            check(1'b0, ctx_job_name, $sformatf(
                  "after MB %0d context %0d is %h, model %h",
                  ctx_mb,
                  c,
                  dec_state[7*c+:7],
                  expected_bank[7*c+:7]
                  ));
            break;
          end
        end
      end
      ctx_mb++;
    end
  end

  // SLICES FROM THE REFERENCE MODEL
  // The model generates and encodes a slice, and its own decode gives the
  // records and trailer that must come out, beat for beat.
  int depth_luma = 0;  // bit depths minus 8 of the generator's slices
  int depth_chroma = 0;
  int skip_pct = -1;  // the model's own rate when negative
  task automatic run_model(
      input int seed, input int width, input int pic_size, input int first_mb, input int nmb,
      input int chroma, input int t8x8, input int qp, input int heavy, input int pcm_pct,
      input int cut_pct, input int slice_type = 2, input int nref0 = 0, input int nref1 = 0,
      input int direct8x8 = 1, input int init_idc = 0, input int dec_nref0 = -1,
      input int dec_pic_size = -1, input int field_pic = 0, input int mbaff = 0);
    string name = $sformatf("model_%0d", seed);
    byte unsigned nal[$];
    byte unsigned rbsp[$];
    int zeros = 0;
    int pos;
    int hdr_bits;
    int nexp;
    longint limit;
    logic [127:0] expected_beat;
    ez_model_init();
    void'(ez_model_set(EZ_P_SLICE_TYPE, slice_type));
    void'(ez_model_set(EZ_P_NREF0, nref0));
    void'(ez_model_set(EZ_P_NREF1, nref1));
    void'(ez_model_set(EZ_P_DIRECT8X8, direct8x8));
    void'(ez_model_set(EZ_P_INIT_IDC, init_idc));
    void'(ez_model_set(EZ_P_SLICE_QP, qp));
    void'(ez_model_set(EZ_P_CHROMA, chroma));
    void'(ez_model_set(EZ_P_DEPTH_LUMA, depth_luma));
    void'(ez_model_set(EZ_P_DEPTH_CHROMA, depth_chroma));
    void'(ez_model_set(EZ_P_T8X8, t8x8));
    void'(ez_model_set(EZ_P_WIDTH, width));
    void'(ez_model_set(EZ_P_PIC_SIZE, pic_size));
    void'(ez_model_set(EZ_P_FIRST_MB, first_mb));
    void'(ez_model_set(EZ_P_FIELD_PIC, field_pic));
    void'(ez_model_set(EZ_P_MBAFF, mbaff));
    void'(ez_model_set(EZ_P_BOTTOM_FIELD, field_pic && seed % 2));
    void'(ez_model_set(EZ_P_STREAM, 1));
    void'(ez_model_set(EZ_P_QUEUE, seed % 16));
    void'(ez_model_set(EZ_P_INDEX, seed % 65536));
    void'(ez_model_set(EZ_G_MB_COUNT, nmb));
    void'(ez_model_set(EZ_G_PCM_PCT, pcm_pct));
    void'(ez_model_set(EZ_G_HEAVY, heavy));
    void'(ez_model_set(EZ_G_PCM_ALIGN_RANDOM, 1));
    if (mbaff) void'(ez_model_set(EZ_G_PAIR_ALT, seed % 3 == 0));
    if (skip_pct >= 0) void'(ez_model_set(EZ_G_SKIP_PCT, skip_pct));
    void'(ez_model_gen_slice(seed));
    void'(ez_model_write_header());
    check(ez_model_encode() == EZ_ST_OK, name, "model encode failed");
    hdr_bits = ez_model_get(EZ_P_HDR_BITS);

    // A cut NAL unit ends inside the slice data, on a nonzero byte.
    if (cut_pct > 0) begin
      int keep = ez_model_buf_len(EZ_BUF_NAL) * (100 - cut_pct) / 100;
      if (keep < hdr_bits / 8 + 8) keep = hdr_bits / 8 + 8;
      while (keep > 1 && ez_model_buf_byte(EZ_BUF_NAL, keep - 1) == 0) keep--;
      ez_model_buf_truncate(EZ_BUF_NAL, keep);
    end
    // The decode may see fewer references or a smaller picture than the
    // encode, which makes a ref_idx or the MB count out of range.
    if (dec_nref0 >= 0) begin
      nref0 = dec_nref0;
      void'(ez_model_set(EZ_P_NREF0, nref0));
    end
    if (dec_pic_size >= 0) begin
      pic_size = dec_pic_size;
      void'(ez_model_set(EZ_P_PIC_SIZE, pic_size));
    end
    void'(ez_model_decode());

    // Start code, NAL header, emulation prevention, header bits and alignment.
    for (int i = 0; i < ez_model_buf_len(EZ_BUF_NAL); i++)
      nal.push_back(8'(ez_model_buf_byte(EZ_BUF_NAL, i)));
    pos = 0;
    while (pos + 2 < nal.size() && !(nal[pos] == 0 && nal[pos+1] == 0 && nal[pos+2] == 1)) pos++;
    for (int i = pos + 4; i < nal.size(); i++) begin
      if (zeros >= 2 && nal[i] == 8'h03) begin
        zeros = 0;
        continue;
      end
      rbsp.push_back(nal[i]);
      zeros = (nal[i] == 0) ? zeros + 1 : 0;
    end
    pos = (hdr_bits + 7) / 8;
    stream_bytes.delete();
    for (int i = pos; i < rbsp.size(); i++) stream_bytes.push_back(rbsp[i]);
    stream_bits = stream_bytes.size() * 8;
    word_count  = (stream_bytes.size() + 3) / 4;

    got.delete();
    got_last_seen = 1'b0;
    got_bad_framing = 1'b0;
    out_stream = 1'b1;
    out_queue = 4'(seed % 16);
    real_ctx = 1'b1;
    job = '0;
    job[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = 2'(slice_type);
    job[EZ_J_DESC+EZ_D_INIT_IDC+:2] = 2'(init_idc);
    job[EZ_J_DESC+EZ_D_SLICE_QP+:6] = 6'(qp);
    job[EZ_J_DESC+EZ_D_CHROMA+:2] = 2'(chroma);
    job[EZ_J_DESC+EZ_D_SLICE_QP_SIGN] = qp < 0;
    job[EZ_J_DESC+EZ_D_DEPTH_LUMA+:EZ_DEPTH_W] = EZ_DEPTH_W'(depth_luma);
    job[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W] = EZ_DEPTH_W'(depth_chroma);
    job[EZ_J_DESC+EZ_D_T8X8] = t8x8 != 0;
    job[EZ_J_DESC+EZ_D_DIRECT8X8] = direct8x8 != 0;
    job[EZ_J_DESC+EZ_D_NREF0+:5] = 5'(nref0);
    job[EZ_J_DESC+EZ_D_NREF1+:5] = 5'(nref1);
    job[EZ_J_DESC+EZ_D_WIDTH+:10] = 10'(width);
    job[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'(pic_size);
    job[EZ_J_DESC+EZ_D_FIRST_MB+:18] = 18'(first_mb);
    job[EZ_J_DESC+EZ_D_FIELD_PIC] = field_pic != 0;
    job[EZ_J_DESC+EZ_D_MBAFF] = mbaff != 0;
    job[EZ_J_QUEUE+:4] = out_queue;
    job[EZ_J_INDEX+:16] = 16'(seed % 65536);
    job[EZ_J_STREAM] = 1'b1;
    ctx_job_name = name;
    ctx_islice = slice_type == 2;
    ctx_mb = 0;
    ctx_watch = 1'b1;
    limit = job_limit(ez_model_get(EZ_RES_BINS), stream_bytes.size(), ez_model_buf_len(EZ_BUF_DEC),
                      nmb);
    arm({name, " job taken"}, limit);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    arm({name, " done"}, limit);
    do @(posedge clk); while (!done_valid);
    disarm();
    repeat (2) @(posedge clk);
    ctx_watch = 1'b0;
    real_ctx = 1'b0;

    nexp = ez_model_buf_len(EZ_BUF_DEC);
    check(done_status == 8'(ez_model_get(EZ_RES_STATUS)), name, $sformatf(
          "status %h, model %h", done_status, ez_model_get(EZ_RES_STATUS)));
    check(done_mb_count == 18'(ez_model_get(EZ_RES_MB_COUNT)), name,
          "mb_count differs from the model");
    check(done_bins == 32'(ez_model_get(EZ_RES_BINS)), name, $sformatf(
          "bins %0d, model %0d", done_bins, ez_model_get(EZ_RES_BINS)));
    check(got.size() == nexp, name, $sformatf("%0d beats, model %0d", got.size(), nexp));
    for (int i = 0; i < nexp && i < got.size(); i++) begin
      ez_model_buf_beat(EZ_BUF_DEC, i, expected_beat);
      if (got[i] !== expected_beat) begin
        check(1'b0, name, $sformatf("beat %0d is %h, model %h", i, got[i], expected_beat));
        break;
      end
    end
    total_bins += done_bins;
    total_cycles += done_cycles;
    $display("%s: status %h, %0d MBs, %0d beats, %0d bins in %0d cycles", name, done_status,
             done_mb_count, got.size(), done_bins, done_cycles);
  endtask

  // TESTS
  initial begin
    job_t j;
    int base_seed;
    string slice_file;
    int model_runs;
    int chroma_format;
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1 + $urandom % 100000;
    $display("base seed %0d", base_seed);
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;
    repeat (2) @(posedge clk);

    if ($value$plusargs("model=%d", model_runs)) begin
      for (int t = 0; t < model_runs; t++) begin
        automatic int w = 1 + (base_seed + t) % 6;
        run_model(base_seed * 100 + t, w, w * (2 + t % 3), (t % 3) * w / 2, 4 + t % 9, t % 2,
                  (t / 2) % 2, 10 + (t * 7) % 30, (t % 5) == 4, (t % 4) == 3 ? 30 : 5,
                  (t % 7) == 6 ? 1 + t % 60 : 0);
      end
      if (total_cycles > 0)
        $display(
            "throughput: %0d bins in %0d cycles, %0.3f bins per cycle",
            total_bins,
            total_cycles,
            real'(total_bins) / real'(total_cycles)
        );
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    // P and B slices from the model: every MB type, 1 to 16 references per
    // list, both transform sizes and both chroma formats.
    if ($value$plusargs("model_pb=%d", model_runs)) begin
      for (int t = 0; t < model_runs; t++) begin
        automatic int s = base_seed * 100 + t;
        automatic int w = 1 + s % 6;
        automatic int st = t % 2;
        automatic int n0 = (t % 5 == 0) ? 0 : (s * 7) % 16;
        automatic int n1 = (t % 7 == 0) ? 0 : (s * 11) % 16;
        // Every tenth slice has a starved input.
        gap_pct = (t % 10 == 9) ? 80 : 10;
        run_model(s, w, w * (2 + t % 3), (t % 3) * w / 2, 6 + t % 11, (t / 2) % 2, (t / 4) % 2,
                  10 + (t * 7) % 30, (t % 5) == 4, (t % 4) == 3 ? 20 : 3,
                  (t % 9) == 8 ? 1 + t % 60 : 0, st, n0, n1, (t / 3) % 2, t % 3);
      end
      if (total_cycles > 0)
        $display(
            "throughput: %0d bins in %0d cycles, %0.3f bins per cycle",
            total_bins,
            total_cycles,
            real'(total_bins) / real'(total_cycles)
        );
      $display("context banks compared after %0d MBs", ctx_compared);
      check(ctx_compared > 0, "model_pb", "no context bank was compared");
      check_loop_cover("model_pb");
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    // 4:2:2 and 4:4:4 slices from the model at depths 8 to 14, in I, P and
    // B slices, with SliceQPY down to -QpBdOffsetY.
    if ($value$plusargs("model_high=%d", model_runs)) begin
      for (int t = 0; t < model_runs; t++) begin
        automatic int s = base_seed * 100 + t;
        automatic int w = 1 + s % 5;
        automatic int st = t % 3;
        automatic int n0 = (t % 5 == 0) ? 0 : (s * 7) % 16;
        automatic int n1 = (t % 7 == 0) ? 0 : (s * 11) % 16;
        automatic int format = 2 + t % 2;
        automatic int qp;
        depth_luma = (t / 2) % 7;
        depth_chroma = (t / 3) % 7;
        qp = (t % 6 == 5) ? -6 * depth_luma : 10 + (t * 7) % 30;
        gap_pct = 10;
        run_model(s, w, w * (2 + t % 3), (t % 3) * w / 2, 4 + t % 9, format, (t / 4) % 2, qp,
                  (t % 5) == 4, (t % 4) == 3 ? 20 : 3, 0, st, n0, n1, (t / 3) % 2, t % 3);
      end
      depth_luma   = 0;
      depth_chroma = 0;
      $display("context banks compared after %0d MBs", ctx_compared);
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    // Field pictures and MBAFF frames from the model, in I, P and B slices,
    // with pair flags and skips mixed and up to 32 references in a field.
    // Every thirteenth slice is decoded with fewer list 0 references, and
    // every tenth is a whole picture up to 63 MBs wide with more I_PCM MBs.
    if ($value$plusargs("model_il=%d", model_runs)) begin
      int field_seen = 0;
      int mbaff_seen = 0;
      int syntax_seen = 0;
      for (int t = 0; t < model_runs; t++) begin
        automatic int s = base_seed * 100 + t;
        automatic int wide = t % 10 == 7;
        automatic int w = wide ? 24 + s % 40 : 1 + s % 5;
        automatic int rows = wide ? 2 : 2 * (1 + t % 3);
        automatic int il_mbaff = t % 3 != 0;
        automatic int st = (t / 3) % 3;
        automatic int n0 = (t % 4 == 0) ? 0 : il_mbaff ? (s * 7) % 16 : (s * 7) % 32;
        automatic int n1 = (t % 5 == 0) ? 0 : il_mbaff ? (s * 11) % 16 : (s * 11) % 32;
        automatic int first = wide ? 0 : il_mbaff ? (t % 2) * w / 2 : (t % 3) * w / 2;
        automatic int count = wide ? w * rows : il_mbaff ? 2 * (3 + t % 7) : 5 + t % 9;
        gap_pct = (t % 10 == 9) ? 80 : 10;
        run_model(s, w, w * rows, first, count, (t / 2) % 2, (t / 4) % 2, 10 + (t * 7) % 30,
                  (t % 5) == 4, wide ? 15 : (t % 4) == 3 ? 10 : 2, (t % 11) == 10 ? 1 + t % 60 : 0,
                  st, n0, n1, 1, st == 2 ? 0 : t % 3, (t % 13 == 12) ? n0 / 2 : -1, -1, !il_mbaff,
                  il_mbaff);
        if (done_status == EZ_ST_DEC_SYNTAX) syntax_seen++;
        if (il_mbaff) mbaff_seen++;
        else field_seen++;
      end

      // MBAFF P slices cut at many points with most MBs skipped. A cut in the
      // bottom MB after a skipped top drops the held top record, which must
      // then leave the slice's MB count.
      skip_pct = 70;
      for (int t = 0; t < 16; t++) begin
        automatic int s = base_seed * 1000 + 900 + t;
        automatic int w = 1 + t % 3;
        run_model(s, w, 4 * w, 0, 4 * w, 1, t % 2, 26, 0, 0, 8 + 5 * t, 0, 1 + t % 3, 0, 1, t % 3,
                  -1, -1, 0, 1);
      end
      skip_pct = -1;

      $display(
          "%0d field and %0d MBAFF slices, %0d held top MBs, %0d skipped pairs, %0d second requests",
          field_seen, mbaff_seen, held_tops, skipped_pairs, second_requests);
      $display("%0d slices ended with DEC_SYNTAX, %0d held top MBs dropped", syntax_seen,
               held_drops);
      check(held_tops > 0 && skipped_pairs > 0 && second_requests > 0 && syntax_seen > 0,
            "model_il", "a pair case was not reached");
      check(held_drops > 0, "model_il", "no held top MB was dropped");
      if (total_cycles > 0)
        $display(
            "throughput: %0d bins in %0d cycles, %0.3f bins per cycle",
            total_bins,
            total_cycles,
            real'(total_bins) / real'(total_cycles)
        );
      $display("context banks compared after %0d MBs", ctx_compared);
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    // P and B slices decoded with fewer references or a smaller picture than
    // they were coded for.
    if ($value$plusargs("model_pb_errors=%d", model_runs)) begin
      int syntax_seen = 0;
      int overrun_seen = 0;
      for (int t = 0; t < model_runs; t++) begin
        automatic int s = base_seed * 100 + t;
        automatic int w = 2 + s % 4;
        automatic int n = w * 3;
        if (t % 2 == 0)
          run_model(s, w, n, 0, n, 1, t % 3 == 0, 20, 0, 3, 0, t % 4 == 0, 3 + t % 5, 2, 1, t % 3,
                    1 + t % 2);
        else
          run_model(s, w, n, 0, n, t % 4 == 1, 1, 24, 0, 3, 0, t % 4 == 3, 1, 1, 1, t % 3, -1,
                    n - 1 - t % w);
        if (done_status == EZ_ST_DEC_SYNTAX) syntax_seen++;
        if (done_status == EZ_ST_DEC_OVERRUN) overrun_seen++;
      end
      $display("%0d slices ended with DEC_SYNTAX, %0d with DEC_OVERRUN", syntax_seen, overrun_seen);
      check(syntax_seen > 0 && overrun_seen > 0, "model_pb_errors",
            "an error kind was not reached");
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    // Slices of one chroma format from the generator: random MBs, I_PCM MBs
    // and full blocks, with both transform sizes and both output streams.
    if ($value$plusargs("chroma_format=%d", chroma_format)) begin
      automatic int pcm_pct = 5;
      void'($value$plusargs("depth_luma=%d", depth_luma));
      void'($value$plusargs("depth_chroma=%d", depth_chroma));
      dec_depths(depth_luma, depth_chroma);
      dec_knobs(pcm_pct, 30, 40, 2, 0);
      for (int t = 0; t < 16; t++) begin
        automatic int s = base_seed * 1000 + 500 + t;
        automatic int w = 1 + t % 5;
        j = ok_job(
            $sformatf(
                "format%0d_random_%0d", chroma_format, t
            ),
            s,
            w,
            (t % 4) * w,
            2 + t % 9,
            chroma_format,
            (t / 2) % 2,
            (t / 4) % 2
        );
        run_job(j);
      end
      dec_knobs(pcm_pct * 6, 30, 40, 10, 0);
      for (int t = 0; t < 4; t++) begin
        j = ok_job(
            $sformatf(
                "format%0d_pcm_%0d", chroma_format, t
            ),
            base_seed * 2000 + 500 + t,
            3,
            0,
            8,
            chroma_format,
            1,
            t % 2
        );
        run_job(j);
      end
      dec_knobs(0, 20, 20, 0, 1);
      for (int t = 0; t < 3; t++) begin
        j = ok_job(
            $sformatf(
                "format%0d_heavy_%0d", chroma_format, t
            ),
            base_seed * 3000 + 500 + t,
            4,
            0,
            8,
            chroma_format,
            t % 2,
            1
        );
        run_job(j);
      end

      // mb_qp_delta and a DC level just outside the ranges of the depth
      dec_knobs(pcm_pct, 30, 40, 2, 0);
      j = ok_job("format_bad_qp_delta", base_seed * 4000 + 509, 4, 4, 8, chroma_format, 0, 0);
      dec_inject(1, 3);
      j.expect_status   = EZ_ST_DEC_SYNTAX;
      j.expect_err_mb   = 7;
      j.expect_mb_count = 3;
      run_job(j);
      j = ok_job("format_bad_level", base_seed * 4000 + 510, 4, 0, 8, chroma_format, 0, 1);
      dec_inject(2, 5);
      j.expect_status   = EZ_ST_DEC_SYNTAX;
      j.expect_err_mb   = 5;
      j.expect_mb_count = 5;
      run_job(j);
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    if ($value$plusargs("slices=%s", slice_file)) begin
      run_file(slice_file);
      if (total_cycles > 0)
        $display(
            "throughput: %0d bins in %0d cycles, %0.3f bins per cycle",
            total_bins,
            total_cycles,
            real'(total_bins) / real'(total_cycles)
        );
      $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
      if (failures != 0) $error("%0d checks failed", failures);
      $finish;
    end

    dec_knobs(5, 30, 40, 2, 0);
    for (int t = 0; t < 24; t++) begin
      automatic int s = base_seed * 1000 + t;
      automatic int w = 1 + t % 5;
      j = ok_job($sformatf("random_%0d", t), s, w, (t % 4) * w, 2 + t % 9, t % 2, (t / 2) % 2,
                 (t / 4) % 2);
      run_job(j);
    end

    dec_knobs(30, 30, 40, 10, 0);
    for (int t = 0; t < 6; t++) begin
      j = ok_job($sformatf("pcm_%0d", t), base_seed * 2000 + t, 3, 0, 8, t % 2, 1, t % 2);
      run_job(j);
    end

    dec_knobs(0, 20, 20, 0, 1);
    for (int t = 0; t < 4; t++) begin
      j = ok_job($sformatf("heavy_%0d", t), base_seed * 3000 + t, 4, 0, 8, 1, t % 2, 1);
      run_job(j);
    end

    // A starved input leaves the bit buffer near the 14 bits a pair needs.
    gap_pct = 80;
    for (int t = 0; t < 3; t++) begin
      j = ok_job($sformatf("starved_%0d", t), base_seed * 3000 + 10 + t, 3, 0, 4, 1, t % 2, 1);
      run_job(j);
    end
    gap_pct = 10;

    // ERROR CASES
    dec_knobs(5, 30, 40, 2, 0);
    j = ok_job("truncated", base_seed * 4000 + 1, 4, 0, 8, 1, 1, 0);
    j.cut_bytes = 40;
    j.expect_status = EZ_ST_DEC_TRUNC;
    j.expect_err_mb = -1;
    run_job(j);

    j = ok_job("aborted_job", base_seed * 4000 + 2, 4, 0, 4, 1, 0, 1);
    j.job_abort = 1;
    j.expect_status = EZ_ST_ABORTED;
    j.expect_mb_count = 0;
    run_job(j);

    j = ok_job("overrun", base_seed * 4000 + 3, 4, 0, 8, 1, 0, 0);
    j.pic_size = 5;
    j.expect_status = EZ_ST_DEC_OVERRUN;
    j.expect_err_mb = 5;
    j.expect_mb_count = 5;
    run_job(j);

    j = ok_job("out_overflow", base_seed * 4000 + 4, 4, 0, 8, 1, 0, 0);
    j.out_cap = 1200;
    j.expect_status = EZ_ST_DEC_OUT_OVERFLOW;
    j.expect_err_mb = -1;
    run_job(j);

    j = ok_job("no_room_for_trailer", base_seed * 4000 + 12, 4, 0, 4, 1, 0, 0);
    j.out_cap = 8;
    j.expect_status = EZ_ST_DEC_OUT_OVERFLOW;
    j.expect_err_mb = 0;
    j.expect_mb_count = 0;
    run_job(j);
    check(done_out_bytes == 0, "no_room_for_trailer", "bytes written past out_cap");

    j = ok_job("bad_initial_offset", base_seed * 4000 + 13, 4, 2, 4, 1, 0, 1);
    j.bad_offset = 1;
    j.expect_status = EZ_ST_DEC_SYNTAX;
    j.expect_err_mb = 2;
    j.expect_mb_count = 0;
    run_job(j);

    j = ok_job("cavlc_job", base_seed * 4000 + 14, 4, 0, 4, 1, 0, 1);
    j.cavlc = 1;
    j.expect_status = EZ_ST_DEC_SYNTAX;
    j.expect_err_mb = 0;
    j.expect_mb_count = 0;
    run_job(j);

    j = ok_job("bad_qp_delta", base_seed * 4000 + 9, 4, 4, 8, 1, 0, 0);
    dec_inject(1, 3);
    j.expect_status   = EZ_ST_DEC_SYNTAX;
    j.expect_err_mb   = 7;
    j.expect_mb_count = 3;
    run_job(j);

    j = ok_job("bad_level", base_seed * 4000 + 10, 4, 0, 8, 1, 0, 1);
    dec_inject(2, 5);
    j.expect_status   = EZ_ST_DEC_SYNTAX;
    j.expect_err_mb   = 5;
    j.expect_mb_count = 5;
    run_job(j);

    // An mvd of +32768 ends the slice at its sign, and a UEG3 suffix with
    // twelve prefix ones at the twelfth.
    for (int kind = 3; kind <= 4; kind++) begin
      j = ok_job($sformatf("bad_mvd_%0d", kind), base_seed * 4000 + 20 + kind, 4, 2, 8, 1, 0,
                 kind == 3);
      j.slice_type = 0;
      dec_inject(kind, 3);
      j.expect_status   = EZ_ST_DEC_SYNTAX;
      j.expect_err_mb   = 5;
      j.expect_mb_count = 3;
      run_job(j);
    end

    // HELD TOP MB AND OUT_CAP
    // A skipped top MB whose bottom MB fails reports the bottom MB's status at
    // the top MB with no record, whatever out_cap is. Only the trailer fits in
    // 16 bytes. The CAVLC slices are MBAFF P slices two MBs wide: a skip run
    // of one, then a bottom MB with mb_type 31, and a skip run of eight, whose
    // first pair does not fit in 32 bytes.
    for (int cap = 0; cap < 3; cap++) begin
      automatic int out_cap = cap == 0 ? 16 : cap == 1 ? 40 : 1200;
      j = ok_job($sformatf("held_bad_mvd_cap_%0d", out_cap), base_seed * 4000 + 30 + cap, 2, 0, 2,
                 1, 0, 0);
      j.slice_type = 0;
      j.mbaff = 1;
      j.pic_size = 4;
      j.out_cap = out_cap;
      dec_inject(5, 1);
      j.expect_status   = EZ_ST_DEC_SYNTAX;
      j.expect_err_mb   = 0;
      j.expect_mb_count = 0;
      run_job(j);

      j = ok_job($sformatf("held_cavlc_type_cap_%0d", out_cap), base_seed * 4000 + 33 + cap, 2, 0,
                 2, 1, 0, 0);
      j.slice_type = 0;
      j.mbaff = 1;
      j.cavlc = 1;
      j.pic_size = 4;
      j.out_cap = out_cap;
      j.bits = "010_0_00000100000_1";
      j.expect_status   = EZ_ST_DEC_SYNTAX;
      j.expect_err_mb   = 0;
      j.expect_mb_count = 0;
      run_job(j);
    end

    for (int cap = 32; cap <= 48; cap += 8) begin
      j = ok_job($sformatf("skipped_pair_cap_%0d", cap), base_seed * 4000 + 36 + cap, 2, 0, 8, 1, 0,
                 0);
      j.slice_type = 0;
      j.mbaff = 1;
      j.cavlc = 1;
      j.pic_size = 8;
      j.out_cap = cap;
      j.bits = "0001001_1";
      j.expect_status   = EZ_ST_DEC_OUT_OVERFLOW;
      j.expect_err_mb   = cap < 48 ? 0 : 2;
      j.expect_mb_count = cap < 48 ? 0 : 2;
      run_job(j);
    end

    j = ok_job("abort_running", base_seed * 4000 + 7, 4, 0, 8, 1, 1, 1);
    j.abort_at = 900;
    j.expect_status = EZ_ST_ABORTED;
    j.expect_err_mb = -1;
    run_job(j);

    j = ok_job("abort_in_init", base_seed * 4000 + 11, 4, 0, 8, 1, 1, 0);
    j.abort_at = 2;
    j.expect_status = EZ_ST_ABORTED;
    j.expect_err_mb = 0;
    j.expect_mb_count = 0;
    run_job(j);

    j = ok_job("bus_error", base_seed * 4000 + 8, 4, 0, 8, 1, 0, 0);
    j.fe_error_at = 700;
    j.expect_status = EZ_ST_BUS_ERR;
    j.expect_err_mb = -1;
    run_job(j);

    j = ok_job("after_errors", base_seed * 4000 + 6, 2, 2, 6, 1, 1, 0);
    run_job(j);

    // BACK-TO-BACK JOBS
    dec_knobs(0, 20, 20, 0, 1);
    for (int t = 0; t < 8; t++) begin
      job_t a;
      job_t b;
      a = ok_job(
          $sformatf(
              "pair_%0d_first", t
          ),
          base_seed * 5000 + 2 * t,
          4,
          0,
          4 + t % 5,
          1,
          t % 2,
          (t / 2) % 2 == 0
      );
      b = ok_job(
          $sformatf(
              "pair_%0d_second", t
          ),
          base_seed * 5000 + 2 * t + 1,
          3,
          3,
          2 + t % 4,
          t % 2,
          1,
          t % 3 != 1
      );
      run_pair(a, b, PAIR_PLAIN);
    end

    j = ok_job("pair_abort_first", base_seed * 5000 + 100, 4, 0, 6, 1, 0, 1);
    begin
      job_t b;
      b = ok_job("pair_abort_second", base_seed * 5000 + 101, 4, 0, 6, 1, 0, 0);
      b.expect_status = EZ_ST_ABORTED;
      b.expect_err_mb = 0;
      b.expect_mb_count = 0;
      run_pair(j, b, PAIR_ABORT_AFTER_TAKE);

      j = ok_job("pair_marked_first", base_seed * 5000 + 102, 4, 0, 6, 1, 1, 0);
      b = ok_job("pair_marked_second", base_seed * 5000 + 103, 4, 4, 4, 1, 0, 1);
      b.expect_status = EZ_ST_ABORTED;
      b.expect_err_mb = 4;
      b.expect_mb_count = 0;
      run_pair(j, b, PAIR_MARKED);

      // An abort after the first job's last bin leaves both jobs whole.
      j = ok_job("pair_late_abort_first", base_seed * 5000 + 104, 4, 0, 6, 1, 0, 1);
      b = ok_job("pair_late_abort_second", base_seed * 5000 + 105, 4, 0, 5, 1, 1, 1);
      run_pair(j, b, PAIR_ABORT_IN_DRAIN);

      j = ok_job("pair_no_room_first", base_seed * 5000 + 106, 4, 0, 6, 1, 0, 1);
      b = ok_job("pair_no_room_second", base_seed * 5000 + 107, 4, 0, 4, 1, 0, 0);
      b.out_cap = 8;
      b.expect_status = EZ_ST_DEC_OUT_OVERFLOW;
      b.expect_err_mb = 0;
      b.expect_mb_count = 0;
      run_pair(j, b, PAIR_PLAIN);
    end

    check_loop_cover("bin_loop");
    if (total_cycles > 0)
      $display(
          "throughput: %0d bins in %0d cycles, %0.3f bins per cycle",
          total_bins,
          total_cycles,
          real'(total_bins) / real'(total_cycles)
      );
    $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
    if (failures != 0) $error("%0d checks failed", failures);
    $finish;
  end

endmodule
