// Record reader and binarizer against the team's reference model on frame, field and MBAFF slices.
module tb_encbin_model;

  `include "ez_defs.vh"
  `include "ez_model_dpi.svh"

  import "DPI-C" function void encbin_ctx_reset(
    input int slice_type,
    input int init_idc,
    input int slice_qp
  );
  import "DPI-C" function void encbin_ctx_bin(
    input int ctx,
    input int bin
  );
  import "DPI-C" function int encbin_ctx_get(input int ctx);
  import "DPI-C" function void encbin_coder_start(
    input int slice_type,
    input int init_idc,
    input int slice_qp
  );
  import "DPI-C" function void encbin_coder_bin(
    input int ctx,
    input int bin
  );
  import "DPI-C" function void encbin_coder_bypass(input int bin);
  import "DPI-C" function void encbin_coder_terminate(input int bin);
  import "DPI-C" function void encbin_coder_align(input int bits);
  import "DPI-C" function void encbin_coder_raw(input int value);
  import "DPI-C" function void encbin_coder_restart();
  import "DPI-C" function int encbin_coder_compare();

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  int                      errors = 0;

  // DUT
  logic                    job_valid = 1'b0;
  logic                    job_ready;
  logic [    EZ_JOB_W-1:0] job = '0;
  logic                    done_valid;
  logic [             7:0] done_status;
  logic [EZ_MB_ADDR_W-1:0] done_mb_count;
  logic                    sx_valid = 1'b0;
  logic                    sx_ready;
  logic [           127:0] sx_data = '0;
  logic                    sx_last = 1'b0;
  logic                    ej_start;
  logic [    EZ_JOB_W-1:0] ej_job;
  logic                    pk_done_valid = 1'b0;
  logic                    rb_valid;
  logic                    rb_ready;
  logic [           127:0] rb_data;
  logic [             2:0] rb_kind;
  logic                    rb_mb_last;
  logic                    rb_slice_last;
  logic                    bnd_valid;
  logic                    bnd_ready = 1'b0;
  logic [    EZ_BND_W-1:0] bnd;

  ez_enc_rec u_rec (
      .clk               (clk),
      .aresetn           (aresetn),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .look_valid        (1'b0),
      .abort             (1'b0),
      .done_valid        (done_valid),
      .done_status       (done_status),
      .done_mb_count     (done_mb_count),
      .done_err_mb       (),
      .done_out_bytes    (),
      .done_est          (),
      .done_bins         (),
      .done_cycles       (),
      .sx_valid          (sx_valid),
      .sx_ready          (sx_ready),
      .sx_data           (sx_data),
      .sx_last           (sx_last),
      .sx_cut            (1'b0),
      .sx_active         (),
      .rd_valid          (1'b0),
      .rd_ready          (),
      .rd_data           (128'd0),
      .rd_last           (1'b0),
      .rd_bytes          (5'd16),
      .rd_err            (1'b0),
      .rd_flush          (),
      .ej_start          (ej_start),
      .ej_job            (ej_job),
      .ej_ctx_init_start (),
      .ej_ctx_init_islice(),
      .ej_ctx_init_idc   (),
      .ej_ctx_init_qp    (),
      .ej_ctx_init_busy  (1'b0),
      .ej_ctx_free       (1'b0),
      .ej_snap_hold      (),
      .ej_snap_load      (),
      .pk_done_valid     (pk_done_valid),
      .pk_done_bytes     (32'd100),
      .pk_done_overflow  (1'b0),
      .bae_done_valid    (1'b0),
      .bae_done_bins     (32'd0),
      .bae_done_cycles   (32'd0),
      .est_done_valid    (pk_done_valid),
      .est_done_bits     (32'd0),
      .cv_done_valid     (1'b0),
      .cv_done_bits      (32'd0),
      .cv_done_cycles    (32'd0),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_data           (rb_data),
      .rb_kind           (rb_kind),
      .rb_mb_last        (rb_mb_last),
      .rb_slice_last     (rb_slice_last)
  );

  ez_enc_bin u_bin (
      .clk          (clk),
      .aresetn      (aresetn),
      .ej_start     (ej_start),
      .ej_job       (ej_job),
      .rb_valid     (rb_valid),
      .rb_ready     (rb_ready),
      .rb_data      (rb_data),
      .rb_kind      (rb_kind),
      .rb_mb_last   (rb_mb_last),
      .rb_slice_last(rb_slice_last),
      .bnd_valid    (bnd_valid),
      .bnd_ready    (bnd_ready),
      .bnd          (bnd)
  );

  // BINS INTO CONTEXT STATES
  // Each MB's bins drive the contexts, which must then equal the model's
  // snapshot after the same MB.
  int mb_index;
  int mb_bins;
  int final_seen;
  int states_checked;

  task automatic check_mb();
    int seen;
    int want;
    int bad = 0;
    want = ez_model_mb_bins(0, mb_index);
    if (mb_bins != want) begin
      errors++;
      $error("MB %0d: %0d bins, the model codes %0d", mb_index, mb_bins, want);
    end
    for (int ctx = 0; ctx < EZ_MODEL_CTX_COUNT; ctx++) begin
      seen = encbin_ctx_get(ctx);
      want = ez_model_ctx_state(0, mb_index, ctx);
      if (seen != want && bad < 3) begin
        bad++;
        errors++;
        $error("MB %0d: context %0d state %0d, the model has %0d", mb_index, ctx, seen, want);
      end
    end
    states_checked++;
    mb_index++;
    mb_bins = 0;
  endtask

  logic after_raw = 1'b0;

  task automatic code_regular(logic [EZ_BND_W-1:0] word, int slot);
    int ctx;
    int bin;
    ctx = word[(slot==0?EZ_B_REG0_CTX : EZ_B_REG1_CTX)+:EZ_CTX_IDX_W];
    bin = word[slot==0?EZ_B_REG0_BIN : EZ_B_REG1_BIN];
    if (word[slot==0?EZ_B_REG0_TERM : EZ_B_REG1_TERM]) begin
      encbin_coder_terminate(bin);
    end else begin
      encbin_ctx_bin(ctx, bin);
      encbin_coder_bin(ctx, bin);
    end
  endtask

  task automatic take_bundle(logic [EZ_BND_W-1:0] word);
    int regs;
    int pos;
    int count;
    if (word[EZ_BND_KIND+:2] == EZ_BND_END) begin
      final_seen++;
      return;
    end
    if (word[EZ_BND_KIND+:2] == EZ_BND_ALIGN) begin
      encbin_coder_align(word[6:0]);
      return;
    end
    if (word[EZ_BND_KIND+:2] == EZ_BND_RAW) begin
      for (int i = 0; i < 16; i++) encbin_coder_raw(word[8*i+:8]);
      after_raw = 1'b1;
      return;
    end
    if (after_raw) begin
      encbin_coder_restart();
      after_raw = 1'b0;
    end
    regs  = word[EZ_B_REG_COUNT+:2];
    pos   = word[EZ_B_BYP_POS+:2];
    count = word[EZ_B_BYP_COUNT+:5];
    mb_bins += regs + count;
    for (int r = 0; r <= regs; r++) begin
      if (r == pos) begin
        for (int k = count - 1; k >= 0; k--) encbin_coder_bypass(word[EZ_B_BYP_BITS+k]);
      end
      if (r < regs) code_regular(word, r);
    end
    if (word[EZ_B_MB_END]) check_mb();
    if (word[EZ_B_SLICE_END]) final_seen++;
  endtask

  logic sx_take = 1'b0;
  logic job_take = 1'b0;

  always @(negedge clk) begin
    sx_take  <= sx_valid && sx_ready;
    job_take <= job_valid && job_ready;
    if (bnd_valid && bnd_ready) take_bundle(bnd);
  end

  always @(posedge clk) bnd_ready <= ($urandom_range(99, 0) >= 15);

  // ONE SLICE
  task automatic run_slice(int slice_type, int chroma, int t8x8, int direct8, int nref0, int nref1,
                           int width, int height, int first, int count, int idc, int qp, int seed,
                           int field_pic = 0, int mbaff = 0);
    int beats;
    int mbs;
    int status;
    int first_bad;
    logic [127:0] beat;
    logic [511:0] desc;

    ez_model_init();
    void'(ez_model_set(EZ_P_SLICE_TYPE, slice_type));
    void'(ez_model_set(EZ_P_CHROMA, chroma));
    void'(ez_model_set(EZ_P_T8X8, t8x8));
    void'(ez_model_set(EZ_P_DIRECT8X8, direct8));
    void'(ez_model_set(EZ_P_NREF0, nref0));
    void'(ez_model_set(EZ_P_NREF1, nref1));
    void'(ez_model_set(EZ_P_INIT_IDC, idc));
    void'(ez_model_set(EZ_P_SLICE_QP, qp));
    void'(ez_model_set(EZ_P_WIDTH, width));
    void'(ez_model_set(EZ_P_PIC_SIZE, width * height));
    void'(ez_model_set(EZ_P_FIRST_MB, first));
    void'(ez_model_set(EZ_G_MB_COUNT, count));
    void'(ez_model_set(EZ_P_FIELD_PIC, field_pic));
    void'(ez_model_set(EZ_P_MBAFF, mbaff));
    void'(ez_model_set(EZ_P_BOTTOM_FIELD, field_pic && seed % 2));
    void'(ez_model_set(EZ_G_PCM_PCT, 10));
    void'(ez_model_set(EZ_G_LEVEL_LIMIT_PCT, 5));
    void'(ez_model_set(EZ_G_MVD_LIMIT_PCT, 10));
    void'(ez_model_set(EZ_G_ANY_MODES, 1));
    mbs = ez_model_gen_slice(seed);
    void'(ez_model_write_header());
    status = ez_model_encode();
    if (status != EZ_ST_OK) begin
      errors++;
      $error("the model does not encode slice %0d: status %h", seed, status);
      return;
    end
    encbin_ctx_reset(slice_type, idc, qp);
    encbin_coder_start(slice_type, idc, qp);
    mb_index = 0;
    mb_bins = 0;
    final_seen = 0;

    ez_model_get_desc(desc);
    job = '0;
    job[EZ_J_DESC+:EZ_DESC_W] = desc;
    job[EZ_J_STREAM] = 1'b1;
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_take);
    job_valid <= 1'b0;

    beats = ez_model_buf_len(EZ_BUF_REC);
    for (int i = 0; i < beats; i++) begin
      while ($urandom_range(
          99, 0
      ) < 10) begin
        sx_valid <= 1'b0;
        @(posedge clk);
      end
      ez_model_buf_beat(EZ_BUF_REC, i, beat);
      sx_valid <= 1'b1;
      sx_data  <= beat;
      sx_last  <= (i == beats - 1);
      do @(posedge clk); while (!sx_take);
    end
    sx_valid <= 1'b0;

    while (final_seen == 0) @(posedge clk);
    repeat (2) @(posedge clk);
    pk_done_valid <= 1'b1;
    @(posedge clk);
    pk_done_valid <= 1'b0;
    while (!done_valid) @(posedge clk);
    first_bad = encbin_coder_compare();
    if (first_bad >= 0) begin
      errors++;
      $error("slice %0d: slice data differs from the model's from bit %0d", seed, first_bad);
    end
    if (done_status != EZ_ST_OK || done_mb_count != mbs || mb_index != mbs) begin
      errors++;
      $error("slice %0d: status %h, %0d MBs reported, %0d checked, the model has %0d", seed,
             done_status, done_mb_count, mb_index, mbs);
    end
    repeat (3) @(posedge clk);
  endtask

  initial begin
    int slices;
    int base;
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;
    @(posedge clk);
    if (!$value$plusargs("SLICES=%d", slices)) slices = 36;
    base = $urandom_range(10000, 0);
    for (int s = 0; s < slices; s++) begin
      case (s % 12)
        0: run_slice(2, 1, 1, 1, 0, 0, 5, 4, $urandom_range(3, 0), 16, 0, 26, base + s);
        1: run_slice(2, 0, 1, 1, 0, 0, 3, 6, 0, 18, 0, 40, base + s);
        2: run_slice(0, 1, 1, 1, 0, 0, 4, 4, 1, 15, 1, 30, base + s);
        3: run_slice(0, 1, 0, 1, 3, 0, 2, 8, 0, 16, 2, 22, base + s);
        4: run_slice(1, 1, 1, 1, 2, 1, 4, 4, 0, 16, 0, 28, base + s);
        5: run_slice(1, s % 4 == 1, 1, 0, 1, 3, 3, 5, 2, 13, 1, 34, base + s);
        // field pictures, one with a single reference and one with 32
        6: run_slice(2, 1, 1, 1, 0, 0, 4, 3, 1, 10, 0, 30, base + s, 1, 0);
        7: run_slice(0, 1, 1, 1, 0, 0, 3, 4, 0, 12, 1, 26, base + s, 1, 0);
        8: run_slice(1, 1, 1, 1, 31, 2, 2, 5, 1, 9, 2, 32, base + s, 1, 0);
        // MBAFF frames
        9: run_slice(2, 1, 1, 1, 0, 0, 4, 4, 1, 16, 0, 28, base + s, 0, 1);
        10: run_slice(0, 1, 1, 1, 0, 0, 3, 6, 0, 18, 1, 24, base + s, 0, 1);
        default: run_slice(1, 1, 1, 1, 2, 1, 2, 8, 3, 10, 2, 34, base + s, 0, 1);
      endcase
    end
    $display("METRIC encbin_model_mbs %0d", states_checked);
    if (errors == 0 && states_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #40000000;
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
