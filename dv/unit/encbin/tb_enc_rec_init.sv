// Record reader's early context init against a model of the encode bank and its snapshot, its
// interlaced record checks and the record format of every chroma format and bit depth.
module tb_enc_rec_init;

  `include "ez_defs.vh"
  `include "ez_enc_bin_defs.vh"
  `include "ez_model_dpi.svh"

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  int                  errors = 0;

  // DUT
  logic                job_valid = 1'b0;
  logic                job_ready;
  logic [EZ_JOB_W-1:0] job = '0;
  logic                look_valid = 1'b0;
  logic                done_valid;
  logic                sx_valid = 1'b0;
  logic                sx_ready;
  logic [       127:0] sx_data = '0;
  logic                rd_valid = 1'b0;
  logic                rd_last = 1'b1;
  logic [         7:0] done_status;
  logic [        17:0] done_mb_count;
  logic [        17:0] done_err_mb;
  logic                rb_valid;
  logic [         2:0] rb_kind;
  logic                rd_ready;
  logic [       127:0] rd_data = '0;
  logic                ej_start;
  logic [EZ_JOB_W-1:0] ej_job;
  logic [        17:0] ej_first_mb;
  logic                ej_ctx_init_start;
  logic                ej_ctx_init_islice;
  logic [         1:0] ej_ctx_init_idc;
  logic [         5:0] ej_ctx_init_qp;
  logic                ej_snap_hold;
  logic                ej_snap_load;
  logic                pk_done_valid = 1'b0;
  logic                est_done_valid = 1'b0;
  logic                cv_done_valid = 1'b0;
  logic                init_busy = 1'b0;

  ez_enc_rec u_rec (
      .clk               (clk),
      .aresetn           (aresetn),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .look_valid        (look_valid),
      .abort             (1'b0),
      .done_valid        (done_valid),
      .done_status       (done_status),
      .done_mb_count     (done_mb_count),
      .done_err_mb       (done_err_mb),
      .done_out_bytes    (),
      .done_est          (),
      .done_bins         (),
      .done_cycles       (),
      .sx_valid          (sx_valid),
      .sx_ready          (sx_ready),
      .sx_data           (sx_data),
      .sx_last           (1'b1),
      .sx_cut            (1'b0),
      .sx_active         (),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_data           (rd_data),
      .rd_last           (rd_last),
      .rd_bytes          (5'd16),
      .rd_err            (1'b0),
      .rd_flush          (),
      .ej_start          (ej_start),
      .ej_job            (ej_job),
      .ej_first_mb       (ej_first_mb),
      .ej_ctx_init_start (ej_ctx_init_start),
      .ej_ctx_init_islice(ej_ctx_init_islice),
      .ej_ctx_init_idc   (ej_ctx_init_idc),
      .ej_ctx_init_qp    (ej_ctx_init_qp),
      .ej_ctx_init_busy  (init_busy),
      .ej_ctx_free       (1'b1),
      .ej_snap_hold      (ej_snap_hold),
      .ej_snap_load      (ej_snap_load),
      .pk_done_valid     (pk_done_valid),
      .pk_done_bytes     (32'd64),
      .pk_done_overflow  (1'b0),
      .bae_done_valid    (1'b0),
      .bae_done_bins     (32'd0),
      .bae_done_cycles   (32'd0),
      .est_done_valid    (est_done_valid),
      .est_done_bits     (32'd256),
      .cv_done_valid     (cv_done_valid),
      .cv_done_bits      (32'd8),
      .cv_done_cycles    (32'd4),
      .rb_valid          (rb_valid),
      .rb_ready          (1'b1),
      .rb_data           (),
      .rb_kind           (rb_kind),
      .rb_mb_last        (),
      .rb_slice_last     ()
  );

  // CONTEXT MEMORY MODEL
  // Busy from the cycle after a request for the init's 34 cycles, restarted by a new request.
  // The bank holds the inputs of the last request once busy falls. The snapshot is copied in
  // the cycle after busy falls while the hold is low, and at the job-start load.
  localparam int INIT_CYCLES = 34;
  int         busy_left = 0;
  logic       busy_prev = 1'b0;
  logic [8:0] pending_inputs = '0;
  logic [8:0] bank_inputs = '1;
  logic [8:0] snap_inputs = '1;
  logic [3:0] snap_queue = '0;
  int         snap_count = 0;
  int         init_starts = 0;

  always @(negedge clk) if (ej_ctx_init_start) init_starts++;

  // Context init takes Clip3(0, 51, SliceQPY), SliceQPY in two's complement.
  function automatic logic [8:0] inputs_of(logic [EZ_JOB_W-1:0] word);
    int qp = word[EZ_J_DESC+EZ_D_SLICE_QP+:6];
    if (word[EZ_J_DESC+EZ_D_SLICE_QP_SIGN]) qp -= 64;
    qp = (qp < 0) ? 0 : (qp > 51) ? 51 : qp;
    return {
      word[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] == EZ_SLICE_I, word[EZ_J_DESC+EZ_D_INIT_IDC+:2], 6'(qp)
    };
  endfunction

  function automatic bit cabac_of(logic [EZ_JOB_W-1:0] word);
    return !word[EZ_J_DESC+EZ_D_ENTROPY] && !word[EZ_J_ABORT];
  endfunction

  always @(posedge clk) begin
    busy_prev <= init_busy;
    if (ej_ctx_init_start) begin
      init_busy <= 1'b1;
      busy_left <= INIT_CYCLES;
      pending_inputs <= {ej_ctx_init_islice, ej_ctx_init_idc, ej_ctx_init_qp};
    end else if (busy_left > 1) begin
      busy_left <= busy_left - 1;
    end else if (init_busy) begin
      init_busy   <= 1'b0;
      busy_left   <= 0;
      bank_inputs <= pending_inputs;
    end

    // Every snapshot copy must hold the running job's own initialized states.
    if ((busy_prev && !init_busy && !ej_snap_hold) || ej_snap_load) begin
      snap_inputs <= bank_inputs;
      snap_queue  <= ej_job[EZ_J_QUEUE+:4];
      snap_count  <= snap_count + 1;
      if (!cabac_of(ej_job)) begin
        errors++;
        $error("snapshot copied during the job of queue %0d, which uses no context init",
               ej_job[EZ_J_QUEUE+:4]);
      end else if (bank_inputs != inputs_of(ej_job)) begin
        errors++;
        $error("snapshot of queue %0d copied from a bank loaded for %h, the job needs %h",
               ej_job[EZ_J_QUEUE+:4], bank_inputs, inputs_of(ej_job));
      end
    end
  end

  // JOBS
  function automatic logic [EZ_JOB_W-1:0] make_job(int queue, bit cavlc, bit islice, int idc,
                                                   int qp, bit stream, bit aborted);
    logic [EZ_JOB_W-1:0] word = '0;
    word[EZ_J_DESC+EZ_D_ENTROPY] = cavlc;
    word[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = islice ? EZ_SLICE_I : 2'd0;
    word[EZ_J_DESC+EZ_D_INIT_IDC+:2] = idc[1:0];
    word[EZ_J_DESC+EZ_D_SLICE_QP+:6] = qp[5:0];
    word[EZ_J_DESC+EZ_D_CHROMA+:2] = 2'd1;
    word[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'd4;
    word[EZ_J_QUEUE+:4] = queue[3:0];
    word[EZ_J_STREAM] = stream;
    word[EZ_J_ABORT] = aborted;
    return word;
  endfunction

  // One I_16x16 MB with no residual, or for a P slice one skipped MB.
  function automatic logic [127:0] record_of(logic [EZ_JOB_W-1:0] word);
    logic [127:0] beat = '0;
    beat[EZ_R_TAG+:4] = EZ_TAG_MB;
    if (word[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] == EZ_SLICE_I) beat[EZ_R_MB_TYPE+:6] = 6'd1;
    else beat[EZ_R_SKIP] = 1'b1;
    return beat;
  endfunction

  // SNAPSHOT TAG
  // The initialized bank is tagged with the slice's first MB, which is 2 * first_mb_in_slice in
  // MBAFF.
  int tag_checks = 0;
  int tag_mbaff_checks = 0;

  always @(negedge clk) begin
    if (ej_start) begin
      logic [17:0] first;
      logic [17:0] expected;
      bit mbaff;
      first = ej_job[EZ_J_DESC+EZ_D_FIRST_MB+:18];
      mbaff = ej_job[EZ_J_DESC+EZ_D_MBAFF];
      expected = mbaff ? {first[16:0], 1'b0} : first;
      tag_checks++;
      if (mbaff && first != 18'd0) tag_mbaff_checks++;
      if (ej_first_mb !== expected) begin
        errors++;
        $error("%0s job from first_mb_in_slice %0d: first MB %0d, expected %0d",
               mbaff ? "MBAFF" : "non-MBAFF", first, ej_first_mb, expected);
      end
    end
  end

  logic [EZ_JOB_W-1:0] running = '0;
  logic sx_take = 1'b0;
  logic rd_take = 1'b0;
  logic job_take = 1'b0;

  always @(negedge clk) begin
    sx_take  <= sx_valid && sx_ready;
    rd_take  <= rd_valid && rd_ready;
    job_take <= job_valid && job_ready;
  end

  // Hands the job over, feeds its one record beat `lead` cycles later, offers `look` as the next
  // job and answers with the packer's and coder's dones `drain` cycles after the beat was taken.
  // Values are read at the falling edge.
  task automatic run_job(logic [EZ_JOB_W-1:0] word, logic [EZ_JOB_W-1:0] look, int lead, int drain,
                         bit reuse_expected);
    bit reload_seen;
    int starts_at_take;
    int snaps_at_take;
    @(posedge clk);
    look_valid <= 1'b0;
    job <= word;
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_take);
    job_valid <= 1'b0;
    running = word;
    @(negedge clk);
    starts_at_take = init_starts;
    snaps_at_take  = snap_count;

    // the bank must hold the job's inputs before its first bin
    @(negedge clk);
    while (init_busy || ej_ctx_init_start) @(negedge clk);
    reload_seen = init_starts != starts_at_take;
    if (cabac_of(word)) begin
      if (bank_inputs != inputs_of(word)) begin
        errors++;
        $error("queue %0d: bank loaded for %h, the job needs %h", word[EZ_J_QUEUE+:4], bank_inputs,
               inputs_of(word));
      end
      if (reuse_expected == reload_seen) begin
        errors++;
        $error(
            "queue %0d: %0s", word[EZ_J_QUEUE+:4],
            reload_seen ? "the bank was loaded again though the early init matched" : "the bank was not loaded at the take");
      end
    end else if (reload_seen) begin
      errors++;
      $error("queue %0d: context init for a job that uses none", word[EZ_J_QUEUE+:4]);
    end

    @(posedge clk);
    repeat (lead) @(posedge clk);
    if (word[EZ_J_STREAM]) begin
      sx_valid <= 1'b1;
      sx_data  <= record_of(word);
      do @(posedge clk); while (!sx_take);
      sx_valid <= 1'b0;
    end else begin
      rd_valid <= 1'b1;
      rd_data  <= record_of(word);
      do @(posedge clk); while (!rd_take);
      rd_valid <= 1'b0;
    end

    job <= look;
    look_valid <= 1'b1;
    repeat (drain) @(posedge clk);
    pk_done_valid <= 1'b1;
    if (word[EZ_J_DESC+EZ_D_ENTROPY]) cv_done_valid <= 1'b1;
    else est_done_valid <= 1'b1;
    @(posedge clk);
    pk_done_valid  <= 1'b0;
    cv_done_valid  <= 1'b0;
    est_done_valid <= 1'b0;
    while (!done_valid) @(posedge clk);
    @(negedge clk);
    if (cabac_of(word) && snap_count == snaps_at_take) begin
      errors++;
      $error("queue %0d: the snapshot was never copied for the job", word[EZ_J_QUEUE+:4]);
    end
  endtask

  // INTERLACED RECORD CHECKS
  // CAVLC P or B slice jobs fed from memory. Expected results follow the record rules of the
  // interface: the MBAFF first MB is 2 * first_mb_in_slice, the error of a pair is at its bottom
  // MB, and a slice that ends after a top MB fails at that top MB.
  function automatic logic [EZ_JOB_W-1:0] slice_job(bit bslice, bit field_pic, bit mbaff, int width,
                                                    int size, int first, int nref0, int nref1);
    logic [EZ_JOB_W-1:0] word = '0;
    word[EZ_J_DESC+EZ_D_ENTROPY] = 1'b1;
    word[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = bslice ? EZ_SLICE_B : EZ_SLICE_P;
    word[EZ_J_DESC+EZ_D_CHROMA+:2] = 2'd1;
    word[EZ_J_DESC+EZ_D_DIRECT8X8] = 1'b1;
    word[EZ_J_DESC+EZ_D_NREF0+:5] = nref0[4:0];
    word[EZ_J_DESC+EZ_D_NREF1+:5] = nref1[4:0];
    word[EZ_J_DESC+EZ_D_FIELD_PIC] = field_pic;
    word[EZ_J_DESC+EZ_D_MBAFF] = mbaff;
    word[EZ_J_DESC+EZ_D_WIDTH+:10] = width[9:0];
    word[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = size[17:0];
    word[EZ_J_DESC+EZ_D_FIRST_MB+:18] = first[17:0];
    return word;
  endfunction

  function automatic logic [127:0] header(int addr, int mb_type, bit skip, bit field);
    logic [127:0] beat = '0;
    beat[EZ_R_TAG+:4] = EZ_TAG_MB;
    beat[EZ_R_MB_ADDR+:18] = addr[17:0];
    beat[EZ_R_MB_TYPE+:6] = mb_type[5:0];
    beat[EZ_R_SKIP] = skip;
    beat[EZ_R_FIELD] = field;
    return beat;
  endfunction

  function automatic logic [127:0] inter(int sub_types, int ref0, int ref1);
    logic [127:0] beat = '0;
    beat[EZ_R_TAG+:4] = EZ_TAG_INTER;
    beat[EZ_R_SUB_TYPE+:16] = sub_types[15:0];
    beat[EZ_R_REF_L0+:20] = ref0[19:0];
    beat[EZ_R_REF_L1+:20] = ref1[19:0];
    return beat;
  endfunction

  logic [127:0] mvd_beat = '0;
  logic [127:0] beats[$];
  int rec_jobs = 0;

  // A skipped MB, or a 16x16 MB of list 0 (P) or of both lists (B) with one MVD beat.
  task automatic add_skip(int addr, bit field);
    beats.push_back(header(addr, 0, 1'b1, field));
  endtask

  task automatic add_16x16(bit bslice, int addr, bit field, int ref0, int ref1);
    beats.push_back(header(addr, bslice ? 3 : 0, 1'b0, field));
    beats.push_back(inter(0, ref0, ref1));
    beats.push_back(mvd_beat);
  endtask

  task automatic run_records(string name, logic [EZ_JOB_W-1:0] word, logic [7:0] status, int err_mb,
                             int mb_count);
    int headers = 0;
    @(posedge clk);
    look_valid <= 1'b0;
    job <= word;
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_take);
    job_valid <= 1'b0;
    running = word;
    for (int i = 0; i < beats.size(); i++) begin
      rd_valid <= 1'b1;
      rd_data  <= beats[i];
      rd_last  <= (i == beats.size() - 1);
      do @(posedge clk); while (!rd_take);
    end
    rd_valid <= 1'b0;
    rd_last  <= 1'b1;
    // a CABAC job ends only after its context init, as the coder waits for it
    repeat (4) @(posedge clk);
    while (init_busy || ej_ctx_init_start) @(posedge clk);
    pk_done_valid  <= 1'b1;
    cv_done_valid  <= 1'b1;
    est_done_valid <= 1'b1;
    @(posedge clk);
    pk_done_valid  <= 1'b0;
    cv_done_valid  <= 1'b0;
    est_done_valid <= 1'b0;
    while (!done_valid) @(posedge clk);
    @(negedge clk);
    rec_jobs++;
    if (done_status != status || (status != EZ_ST_OK && done_err_mb != err_mb[17:0]) ||
        done_mb_count != mb_count[17:0]) begin
      errors++;
      $error("%0s: status %h err_mb %0d mb_count %0d, expected %h %0d %0d", name, done_status,
             done_err_mb, done_mb_count, status, err_mb, mb_count);
    end
    beats.delete();
  endtask

  task automatic record_checks();
    logic [EZ_JOB_W-1:0] prog_p = slice_job(0, 0, 0, 4, 16, 2, 2, 0);
    logic [EZ_JOB_W-1:0] field_p = slice_job(0, 1, 0, 4, 8, 0, 0, 0);
    logic [EZ_JOB_W-1:0] field_b = slice_job(1, 1, 0, 4, 8, 0, 20, 1);

    // progressive ref_idx: range num_ref_idx_l0_active_minus1, and not coded with one reference
    add_16x16(0, 2, 0, 2, 0);
    add_16x16(0, 3, 0, 3, 0);
    run_records("frame ref_idx above the range", prog_p, EZ_ST_ENC_RECORD, 3, 1);
    add_16x16(0, 0, 0, 31, 0);
    run_records("frame ref_idx not coded", slice_job(0, 0, 0, 4, 16, 0, 0, 0), EZ_ST_OK, 0, 1);

    // field pictures: no ref_idx with one reference, up to 31 otherwise, never a field flag
    add_16x16(0, 0, 0, 5, 0);
    add_16x16(0, 1, 0, 0, 0);
    run_records("field ref_idx not coded", field_p, EZ_ST_OK, 0, 2);
    add_16x16(1, 0, 0, 20, 1);
    add_16x16(1, 1, 0, 21, 0);
    run_records("field B ref_idx above the range", field_b, EZ_ST_ENC_RECORD, 1, 1);
    add_16x16(1, 0, 0, 20, 2);
    run_records("field B ref_idx_l1 above the range", field_b, EZ_ST_ENC_RECORD, 0, 0);
    add_skip(0, 0);
    add_skip(1, 1);
    run_records("field flag outside MBAFF", field_p, EZ_ST_ENC_RECORD, 1, 1);

    // MBAFF: first MB at 2 * first_mb_in_slice, field MBs code ref_idx over 0 to 2n+1
    add_16x16(0, 2, 1, 1, 0);
    add_16x16(0, 3, 1, 0, 0);
    run_records("MBAFF field MB ref_idx", slice_job(0, 0, 1, 2, 8, 1, 0, 0), EZ_ST_OK, 0, 2);
    add_16x16(0, 2, 1, 2, 0);
    add_16x16(0, 3, 1, 0, 0);
    run_records("MBAFF field MB ref_idx above 2n+1", slice_job(0, 0, 1, 2, 8, 1, 0, 0),
                EZ_ST_ENC_RECORD, 2, 0);
    add_16x16(0, 2, 0, 2, 0);
    add_16x16(0, 3, 0, 0, 0);
    run_records("MBAFF frame MB ref_idx above n", slice_job(0, 0, 1, 2, 8, 1, 1, 0),
                EZ_ST_ENC_RECORD, 2, 0);
    add_16x16(0, 1, 0, 0, 0);
    run_records("MBAFF first MB not doubled", slice_job(0, 0, 1, 2, 8, 1, 0, 0), EZ_ST_ENC_RECORD,
                2, 0);

    // MBAFF pairs: flags that differ, and a slice that ends after a top MB
    add_16x16(0, 0, 1, 0, 0);
    add_16x16(0, 1, 0, 0, 0);
    run_records("MBAFF pair flags differ", slice_job(0, 0, 1, 2, 8, 0, 0, 0), EZ_ST_ENC_RECORD, 1,
                1);
    add_skip(0, 1);
    add_16x16(0, 1, 0, 0, 0);
    run_records("MBAFF flag coded at the bottom differs", slice_job(0, 0, 1, 2, 8, 0, 0, 0),
                EZ_ST_ENC_RECORD, 1, 1);
    add_16x16(0, 0, 0, 0, 0);
    add_skip(1, 0);
    add_16x16(0, 2, 1, 0, 0);
    run_records("MBAFF ends after a top MB", slice_job(0, 0, 1, 2, 8, 0, 0, 0), EZ_ST_ENC_RECORD, 2,
                2);
    add_skip(2, 0);
    run_records("MBAFF ends after a skipped top MB", slice_job(0, 0, 1, 2, 8, 1, 0, 0),
                EZ_ST_ENC_RECORD, 2, 0);

    // MBAFF skipped pairs: the left pair's flag, else the flag of the pair above, else 0
    for (int bad = 0; bad < 2; bad++) begin
      add_16x16(0, 0, 1, 0, 0);
      add_skip(1, 1);
      add_skip(2, bad == 0);
      add_skip(3, bad == 0);
      add_skip(4, 1);
      add_skip(5, 1);
      run_records(bad ? "MBAFF skipped pair without the left flag" : "MBAFF skipped pair, left",
                  slice_job(0, 0, 1, 2, 8, 0, 0, 0), bad ? EZ_ST_ENC_RECORD : EZ_ST_OK, bad ? 3 : 0,
                  bad ? 3 : 6);
    end
    for (int bad = 0; bad < 2; bad++) begin
      add_16x16(0, 0, 1, 0, 0);
      add_16x16(0, 1, 1, 0, 0);
      add_skip(2, 1);
      add_skip(3, 1);
      add_skip(4, bad == 0);
      add_skip(5, bad == 0);
      run_records(bad ? "MBAFF skipped pair without the flag above" : "MBAFF skipped pair, above",
                  slice_job(0, 0, 1, 1, 6, 0, 0, 0), bad ? EZ_ST_ENC_RECORD : EZ_ST_OK, bad ? 5 : 0,
                  bad ? 5 : 6);
    end
    // width 7, first pair 20 in column 6: the next pair starts a row with neither neighbor
    for (int bad = 0; bad < 2; bad++) begin
      add_16x16(0, 40, 1, 0, 0);
      add_16x16(0, 41, 1, 0, 0);
      add_skip(42, bad == 1);
      add_skip(43, bad == 1);
      run_records(
          bad ? "MBAFF skipped pair at a row start set" : "MBAFF skipped pair at a row start",
          slice_job(0, 0, 1, 7, 56, 20, 0, 0), bad ? EZ_ST_ENC_RECORD : EZ_ST_OK, bad ? 43 : 0,
          bad ? 3 : 4);
    end
    // width 300, first pair 1000 in column 100: the left pair is in the slice
    add_16x16(0, 2000, 1, 0, 0);
    add_16x16(0, 2001, 1, 0, 0);
    add_skip(2002, 0);
    add_skip(2003, 0);
    run_records("MBAFF skipped pair inside a row", slice_job(0, 0, 1, 300, 3000, 1000, 0, 0),
                EZ_ST_ENC_RECORD, 2003, 3);
  endtask

  // FORMAT RECORD CHECKS
  // I slice jobs of each chroma format and depth. Expected results follow the record format of
  // 4:2:2 and 4:4:4 coding: level beats of ceil(n/8) 16-bit or ceil(n/4) 32-bit levels, levels
  // within -2^(7+BitDepth) to 2^(7+BitDepth)-1 of the block's component, mb_qp_delta within
  // -(26+QpBdOffsetY/2) to 25+QpBdOffsetY/2, PCM beats per format and samples below 2^BitDepth.
  int fmt_jobs = 0;

  function automatic logic [EZ_JOB_W-1:0] fmt_job(bit cavlc, int chroma, int depth_luma,
                                                  int depth_chroma, bit t8x8);
    logic [EZ_JOB_W-1:0] word = '0;
    word[EZ_J_DESC+EZ_D_ENTROPY] = cavlc;
    word[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = EZ_SLICE_I;
    word[EZ_J_DESC+EZ_D_SLICE_QP+:6] = 6'd26;
    word[EZ_J_DESC+EZ_D_CHROMA+:2] = chroma[1:0];
    word[EZ_J_DESC+EZ_D_T8X8] = t8x8;
    word[EZ_J_DESC+EZ_D_DIRECT8X8] = 1'b1;
    word[EZ_J_DESC+EZ_D_WIDTH+:10] = 10'd4;
    word[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = 18'd16;
    word[EZ_J_DESC+EZ_D_DEPTH_LUMA+:3] = depth_luma[2:0];
    word[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:3] = depth_chroma[2:0];
    return word;
  endfunction

  function automatic bit wide_of(logic [EZ_JOB_W-1:0] word);
    return word[EZ_J_DESC+EZ_D_DEPTH_LUMA+:3] != 0 ||
        (word[EZ_J_DESC+EZ_D_CHROMA+:2] != 0 && word[EZ_J_DESC+EZ_D_DEPTH_CHROMA+:3] != 0);
  endfunction

  // I slice header: mb_type 0 I_NxN, 1 to 24 I_16x16, 25 I_PCM
  task automatic add_mb(int addr, int mb_type, int cbp, bit t8x8, int qp_delta, int blocks);
    logic [127:0] beat = '0;
    beat[EZ_R_TAG+:4] = EZ_TAG_MB;
    beat[EZ_R_MB_ADDR+:18] = addr[17:0];
    beat[EZ_R_MB_TYPE+:6] = mb_type[5:0];
    beat[EZ_R_T8X8] = t8x8;
    beat[EZ_R_CBP+:6] = cbp[5:0];
    beat[EZ_R_QP_DELTA+:7] = qp_delta[6:0];
    beat[EZ_R_BLOCKS+:6] = blocks[5:0];
    beats.push_back(beat);
    if (mb_type == 0) begin
      beat = '0;
      beat[EZ_R_TAG+:4] = EZ_TAG_INTRA;
      beats.push_back(beat);
    end
  endtask

  // A block whose levels sit at the first positions of the map, or at the positions of `sig`.
  task automatic add_block_at(bit wide, int cat, int idx, logic [63:0] sig, int values[$]);
    logic [127:0] beat = '0;
    int per_beat = wide ? 4 : 8;
    int width = wide ? 32 : 16;
    beat[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
    beat[EZ_R_SIGMAP+:64] = sig;
    beat[EZ_R_CAT+:4] = cat[3:0];
    beat[EZ_R_BLK_IDX+:4] = idx[3:0];
    beats.push_back(beat);
    for (int b = 0; b < (values.size() + per_beat - 1) / per_beat; b++) begin
      beat = '0;
      for (int lane = 0; lane < per_beat && per_beat * b + lane < values.size(); lane++) begin
        if (wide) beat[32*lane+:32] = 32'(values[per_beat*b+lane]);
        else beat[16*lane+:16] = 16'(values[per_beat*b+lane]);
      end
      beats.push_back(beat);
    end
  endtask

  task automatic add_block(bit wide, int cat, int idx, int values[$]);
    logic [63:0] sig = '0;
    for (int k = 0; k < values.size(); k++) sig[k] = 1'b1;
    add_block_at(wide, cat, idx, sig, values);
  endtask

  function automatic int pcm_beats_of(int chroma, bit wide);
    int narrow[4] = '{16, 24, 32, 48};
    return wide ? 2 * narrow[chroma] : narrow[chroma];
  endfunction

  // PCM samples of value `luma` and `chroma`, with `bad` at sample `bad_at` when it is set.
  task automatic add_pcm(int addr, int chroma, bit wide, int beats_count, int luma,
                         int chroma_value, int bad_at = -1, int bad = 0);
    logic [127:0] beat;
    int per_beat = wide ? 8 : 16;
    add_mb(addr, 25, 0, 0, 0, 0);
    for (int b = 0; b < beats_count; b++) begin
      beat = '0;
      for (int k = 0; k < per_beat; k++) begin
        int sample = per_beat * b + k;
        int value = (sample < 256) ? luma : chroma_value;
        if (sample == bad_at) value = bad;
        if (wide) beat[16*k+:16] = 16'(value);
        else beat[8*k+:8] = 8'(value);
      end
      beats.push_back(beat);
    end
  endtask

  task automatic fmt_records(string name, logic [EZ_JOB_W-1:0] word, logic [7:0] status, int err_mb,
                             int mb_count);
    fmt_jobs++;
    run_records(name, word, status, err_mb, mb_count);
  endtask

  task automatic format_checks();
    logic [EZ_JOB_W-1:0] cavlc_422 = fmt_job(1, 2, 0, 0, 0);
    logic [EZ_JOB_W-1:0] cavlc_420 = fmt_job(1, 1, 0, 0, 0);
    logic [EZ_JOB_W-1:0] cabac_444 = fmt_job(0, 3, 0, 0, 1);
    logic [EZ_JOB_W-1:0] cabac_420 = fmt_job(0, 1, 0, 0, 1);
    logic [EZ_JOB_W-1:0] cabac_400 = fmt_job(0, 0, 0, 0, 1);
    logic [EZ_JOB_W-1:0] wide_420 = fmt_job(1, 1, 2, 0, 0);  // luma 10 bits, chroma 8
    logic [EZ_JOB_W-1:0] wide_444 = fmt_job(0, 3, 1, 2, 1);  // luma 9 bits, chroma 10
    logic [EZ_JOB_W-1:0] narrow_400 = fmt_job(1, 0, 0, 3, 0);  // chroma depth unused
    int eight[$] = '{1, -2, 3, -4, 5, -6, 7, -8};

    // 4:2:2 chroma: DC of 8 coefficients, AC index NumC4x4 * iCbCr + blk up to 15
    add_mb(0, 9, 0, 0, 0, 5);
    add_block(0, EZ_CAT_LUMA_DC, 0, '{3});
    add_block(0, EZ_CAT_CHROMA_DC, 0, eight);
    add_block(0, EZ_CAT_CHROMA_DC, 1, '{-1});
    add_block(0, EZ_CAT_CHROMA_AC, 7, '{2, 2});
    add_block(0, EZ_CAT_CHROMA_AC, 15, '{-9});
    add_mb(1, 1, 0, 0, 0, 0);
    fmt_records("4:2:2 chroma DC and AC", cavlc_422, EZ_ST_OK, 0, 2);
    add_mb(0, 9, 0, 0, 0, 1);
    add_block(0, EZ_CAT_CHROMA_AC, 8, '{1});
    fmt_records("4:2:0 chroma AC index 8", cavlc_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 5, 0, 0, 0, 0);
    add_mb(1, 5, 0, 0, 0, 1);
    add_block_at(0, EZ_CAT_CHROMA_DC, 0, 64'h10, '{1});
    fmt_records("4:2:0 chroma DC position 4", cavlc_420, EZ_ST_ENC_RECORD, 1, 1);
    add_mb(0, 5, 0, 0, 0, 1);
    add_block_at(0, EZ_CAT_CHROMA_DC, 1, 64'h80, '{1});
    fmt_records("4:2:2 chroma DC position 7", cavlc_422, EZ_ST_OK, 0, 1);
    add_mb(0, 5, 0, 0, 0, 1);
    add_block_at(0, EZ_CAT_CHROMA_DC, 1, 64'h100, '{1});
    fmt_records("4:2:2 chroma DC position 8", cavlc_422, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 9, 0, 0, 0, 2);
    add_block(0, EZ_CAT_CHROMA_AC, 8, '{1});
    add_block(0, EZ_CAT_CHROMA_AC, 3, '{1});
    fmt_records("4:2:2 Cr AC before Cb AC", cavlc_422, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 9, 0, 0, 0, 1);
    add_block(0, EZ_CAT_CB_4X4, 0, '{1});
    fmt_records("4:2:2 Cb 4x4 category", cavlc_422, EZ_ST_ENC_RECORD, 0, 0);

    // 4:4:4: Cb and Cr sets after luma, governed by the luma CBP and the transform size
    add_mb(0, 13, 0, 0, 0, 6);
    add_block(0, EZ_CAT_LUMA_DC, 0, '{1});
    add_block(0, EZ_CAT_LUMA_AC, 3, '{1});
    add_block(0, EZ_CAT_CB_DC, 0, '{1});
    add_block(0, EZ_CAT_CB_AC, 5, '{1, 1});
    add_block(0, EZ_CAT_CR_DC, 0, '{-1});
    add_block(0, EZ_CAT_CR_AC, 15, '{4});
    fmt_records("4:4:4 Intra16x16 Cb and Cr", cabac_444, EZ_ST_OK, 0, 1);
    add_mb(0, 0, 6'h03, 1, 0, 3);
    add_block(0, EZ_CAT_LUMA_8X8, 0, '{1});
    add_block(0, EZ_CAT_CB_8X8, 1, '{1});
    add_block(0, EZ_CAT_CR_8X8, 0, '{1});
    add_mb(1, 1, 0, 0, 0, 0);
    fmt_records("4:4:4 CABAC 8x8 blocks absent", cabac_444, EZ_ST_OK, 0, 2);
    add_mb(0, 0, 6'h03, 1, 0, 1);
    add_block(0, EZ_CAT_LUMA_8X8, 0, '{1});
    add_mb(1, 1, 0, 0, 0, 0);
    fmt_records("4:2:0 CABAC 8x8 block absent", cabac_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 1, 0, 1);
    add_block(0, EZ_CAT_CB_8X8, 1, '{1});
    fmt_records("4:4:4 Cb 8x8 without its CBP bit", cabac_444, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 1, 0, 1);
    add_block(0, EZ_CAT_CB_4X4, 0, '{1});
    fmt_records("4:4:4 Cb 4x4 in an 8x8 MB", cabac_444, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 2);
    add_block(0, EZ_CAT_CR_4X4, 0, '{1});
    add_block(0, EZ_CAT_CB_4X4, 3, '{1});
    fmt_records("4:4:4 Cr before Cb", cabac_444, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(0, EZ_CAT_CHROMA_DC, 0, '{1});
    fmt_records("4:4:4 chroma DC category", cabac_444, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 9, 0, 0, 0, 1);
    add_block(0, EZ_CAT_CB_DC, 0, '{1});
    fmt_records("4:2:0 Cb DC category", cabac_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 9, 0, 0, 0, 1);
    add_block(0, EZ_CAT_CHROMA_AC, 0, '{1});
    fmt_records("4:0:0 chroma AC category", cabac_400, EZ_ST_ENC_RECORD, 0, 0);

    // wide levels: 4 a beat, luma of 10 bits within +-2^17, chroma of 8 bits within +-2^15
    add_mb(0, 0, 6'h01, 0, 0, 3);
    add_block(1, EZ_CAT_LUMA_4X4, 0, '{131071, -131072, 1, -1, 5});
    add_block(1, EZ_CAT_LUMA_4X4, 1, '{9, 9, 9, 9});
    add_block(1, EZ_CAT_LUMA_4X4, 2, '{-7});
    add_mb(1, 9, 0, 0, 0, 2);
    add_block(1, EZ_CAT_CHROMA_DC, 0, '{32767, -32768, 1});
    add_block(1, EZ_CAT_CHROMA_AC, 7, '{2});
    fmt_records("wide levels at their limits", wide_420, EZ_ST_OK, 0, 2);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(1, EZ_CAT_LUMA_4X4, 0, '{1, 2, 3, 4, 131072});
    fmt_records("wide luma level above 2^17-1", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(1, EZ_CAT_LUMA_4X4, 0, '{-131073});
    fmt_records("wide luma level below -2^17", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 5, 0, 0, 0, 1);
    add_block(1, EZ_CAT_CHROMA_DC, 1, '{1, 32768});
    fmt_records("wide chroma level above 2^15-1", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 5, 0, 0, 0, 1);
    add_block(1, EZ_CAT_CHROMA_DC, 1, '{-32769});
    fmt_records("wide chroma level below -2^15", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(1, EZ_CAT_LUMA_4X4, 0, '{1, 2, 3, 4, 0});
    fmt_records("wide zero level", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(0, EZ_CAT_LUMA_4X4, 0, '{1, 1, 1, 1, 1, 1, 1, 1});
    fmt_records("wide block with a narrow level beat", wide_420, EZ_ST_ENC_SHORT, 0, 0);
    add_mb(0, 0, 6'h01, 1, 0, 1);
    begin
      int full[$];
      for (int k = 0; k < 64; k++) full.push_back(k + 1);
      add_block(1, EZ_CAT_LUMA_8X8, 0, full);
    end
    fmt_records("wide 8x8 block of 16 level beats", fmt_job(1, 1, 2, 0, 1), EZ_ST_OK, 0, 1);
    add_mb(0, 0, 6'h01, 1, 0, 3);
    add_block(1, EZ_CAT_LUMA_8X8, 0, '{1});
    add_block(1, EZ_CAT_CB_8X8, 0, '{-131072, 131071});
    add_block(1, EZ_CAT_CR_8X8, 0, '{65536});
    fmt_records("4:4:4 Cb and Cr take the chroma depth", wide_444, EZ_ST_OK, 0, 1);
    add_mb(0, 0, 6'h01, 1, 0, 2);
    add_block(1, EZ_CAT_LUMA_8X8, 0, '{65536});
    add_block(1, EZ_CAT_CB_8X8, 0, '{1});
    fmt_records("4:4:4 9-bit luma level above 2^16-1", wide_444, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 0, 6'h01, 0, 0, 1);
    add_block(0, EZ_CAT_LUMA_4X4, 0, '{32767, -32768});
    fmt_records("4:0:0 narrow with an unused chroma depth", narrow_400, EZ_ST_OK, 0, 1);

    // mb_qp_delta: -26 to 25 at 8 bits, -32 to 31 with QpBdOffsetY 12
    add_mb(0, 1, 0, 0, 31, 0);
    add_mb(1, 1, 0, 0, -32, 0);
    fmt_records("mb_qp_delta at the 10-bit limits", wide_420, EZ_ST_OK, 0, 2);
    add_mb(0, 1, 0, 0, 31, 0);
    add_mb(1, 1, 0, 0, 32, 0);
    fmt_records("mb_qp_delta above the 10-bit range", wide_420, EZ_ST_ENC_RECORD, 1, 1);
    add_mb(0, 1, 0, 0, -33, 0);
    fmt_records("mb_qp_delta below the 10-bit range", wide_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 1, 0, 0, 26, 0);
    fmt_records("mb_qp_delta above the 8-bit range", cavlc_420, EZ_ST_ENC_RECORD, 0, 0);
    add_mb(0, 1, 0, 0, -26, 0);
    fmt_records("mb_qp_delta at the 8-bit low limit", cavlc_420, EZ_ST_OK, 0, 1);

    // PCM beats of every format, narrow and wide
    for (int chroma = 0; chroma < 4; chroma++) begin
      for (int wide = 0; wide < 2; wide++) begin
        logic [EZ_JOB_W-1:0] word = fmt_job(chroma % 2, chroma, wide, wide, 0);
        int count = pcm_beats_of(chroma, wide);
        add_pcm(0, chroma, wide, count, wide ? 511 : 255, 128);
        add_mb(1, 1, 0, 0, 0, 0);
        fmt_records($sformatf("PCM format %0d wide %0d", chroma, wide), word, EZ_ST_OK, 0, 2);
        add_pcm(0, chroma, wide, count - 8, 16, 16);
        fmt_records($sformatf("PCM format %0d wide %0d short", chroma, wide), word, EZ_ST_ENC_SHORT,
                    0, 0);
      end
    end
    // 9-bit luma and 10-bit chroma samples: luma are samples 0 to 255, beats 0 to 31
    add_pcm(0, 3, 1, 96, 511, 1023, 300, 600);
    fmt_records("PCM 10-bit chroma sample", wide_444, EZ_ST_OK, 0, 1);
    add_pcm(0, 3, 1, 96, 511, 1023, 255, 512);
    fmt_records("PCM 9-bit luma sample of 512", wide_444, EZ_ST_ENC_RECORD, 0, 0);
    add_pcm(0, 3, 1, 96, 511, 1023, 767, 1024);
    fmt_records("PCM 10-bit chroma sample of 1024", wide_444, EZ_ST_ENC_RECORD, 0, 0);
    add_pcm(0, 0, 1, 32, 511, 0, 100, 1023);
    fmt_records("PCM 4:0:0 9-bit luma sample of 1023", fmt_job(1, 0, 1, 0, 0), EZ_ST_ENC_RECORD, 0,
                0);
  endtask

  // Context init of a job with a negative SliceQPY and one above 51 after Clip3.
  task automatic clip_checks();
    logic [EZ_JOB_W-1:0] word = fmt_job(0, 1, 1, 0, 0);
    word[EZ_J_DESC+EZ_D_SLICE_QP+:6]   = 6'd58;  // SliceQPY -6
    word[EZ_J_DESC+EZ_D_SLICE_QP_SIGN] = 1'b1;
    add_mb(0, 1, 0, 0, 0, 0);
    fmt_records("negative SliceQPY", word, EZ_ST_OK, 0, 1);
    if (ej_ctx_init_qp != 6'd0) begin
      errors++;
      $error("context init QP %0d for SliceQPY -6, 0 expected", ej_ctx_init_qp);
    end
    word[EZ_J_DESC+EZ_D_SLICE_QP+:6]   = 6'd60;
    word[EZ_J_DESC+EZ_D_SLICE_QP_SIGN] = 1'b0;
    add_mb(0, 1, 0, 0, 0, 0);
    fmt_records("SliceQPY 60", word, EZ_ST_OK, 0, 1);
    if (ej_ctx_init_qp != 6'd51) begin
      errors++;
      $error("context init QP %0d for SliceQPY 60, 51 expected", ej_ctx_init_qp);
    end
  endtask

  // MODEL SLICES
  // Random field and MBAFF slices from the reference model, some of them changed at one place:
  // a bottom MB's flag, both flags of a pair, the last MB dropped, a ref_idx, or a flag set in a
  // field picture. The model's record check gives the expected status, err_mb and mb_count.
  int model_fails = 0;

  task automatic model_checks(int count);
    logic [511:0] desc;
    logic [127:0] beat;
    logic [EZ_JOB_W-1:0] word;
    for (int i = 0; i < count; i++) begin
      bit mbaff = (i % 3) != 2;
      int width = $urandom_range(1, 6);
      int rows = mbaff ? 2 * $urandom_range(1, 3) : $urandom_range(1, 4);
      int size = width * rows;
      int field_max = mbaff ? 15 : 31;
      int mbs;
      int change = $urandom_range(5);
      int status;
      ez_model_init();
      void'(ez_model_set(EZ_P_ENTROPY, $urandom_range(1)));
      void'(ez_model_set(EZ_P_SLICE_TYPE, $urandom_range(1)));
      void'(ez_model_set(EZ_P_CHROMA, 1));
      void'(ez_model_set(EZ_P_T8X8, $urandom_range(1)));
      void'(ez_model_set(EZ_P_DIRECT8X8, 1));
      void'(ez_model_set(EZ_P_NREF0, $urandom_range(2) == 0 ? 0 : $urandom_range(field_max)));
      void'(ez_model_set(EZ_P_NREF1, $urandom_range(2) == 0 ? 0 : $urandom_range(field_max)));
      void'(ez_model_set(EZ_P_SLICE_QP, 26));
      void'(ez_model_set(EZ_P_WIDTH, width));
      void'(ez_model_set(EZ_P_PIC_SIZE, size));
      void'(ez_model_set(EZ_P_FIRST_MB, $urandom_range((mbaff ? size / 2 : size) - 1)));
      void'(ez_model_set(EZ_P_FIELD_PIC, !mbaff));
      void'(ez_model_set(EZ_P_MBAFF, mbaff));
      void'(ez_model_set(EZ_P_BOTTOM_FIELD, $urandom_range(1)));
      void'(ez_model_set(EZ_G_FIELD_PCT, 50));
      void'(ez_model_set(EZ_G_SKIP_PCT, 60));
      void'(ez_model_set(EZ_G_MB_COUNT, 0));
      mbs = ez_model_gen_slice(1000 + i);
      for (int j = 0; j < ez_model_buf_len(EZ_BUF_REC); j++) begin
        ez_model_buf_beat(EZ_BUF_REC, j, beat);
        beats.push_back(beat);
      end
      case (change)
        1:
        if (mbaff && mbs >= 2) begin
          int k = 2 * $urandom_range(mbs / 2 - 1) + 1;
          int at = ez_model_rec_start(EZ_BUF_REC, k);
          beats[at][EZ_R_FIELD] = !beats[at][EZ_R_FIELD];
        end
        2:
        if (mbaff && mbs >= 2) begin
          int k = 2 * $urandom_range(mbs / 2 - 1);
          int top = ez_model_rec_start(EZ_BUF_REC, k);
          int bottom = ez_model_rec_start(EZ_BUF_REC, k + 1);
          beats[top][EZ_R_FIELD] = !beats[top][EZ_R_FIELD];
          beats[bottom][EZ_R_FIELD] = !beats[bottom][EZ_R_FIELD];
        end
        3:
        if (mbs >= 2) begin
          int last = ez_model_rec_start(EZ_BUF_REC, mbs - 1);
          beats = beats[0:last-1];
        end
        4: begin
          int inters[$];
          foreach (beats[j]) if (beats[j][EZ_R_TAG+:4] == EZ_TAG_INTER) inters.push_back(j);
          if (inters.size() != 0) begin
            int at = inters[$urandom_range(inters.size()-1)];
            beats[at][EZ_R_REF_L0+5*$urandom_range(3)+:5] = 5'($urandom_range(31));
            beats[at][EZ_R_REF_L1+5*$urandom_range(3)+:5] = 5'($urandom_range(31));
          end
        end
        5:
        if (!mbaff) beats[ez_model_rec_start(EZ_BUF_REC, $urandom_range(mbs-1))][EZ_R_FIELD] = 1'b1;
        default: ;
      endcase
      ez_model_buf_clear(EZ_BUF_REC);
      foreach (beats[j]) ez_model_buf_push_beat(EZ_BUF_REC, beats[j]);
      status = ez_model_check_records();
      if (status != EZ_ST_OK) model_fails++;
      ez_model_get_desc(desc);
      word = '0;
      word[EZ_J_DESC+:512] = desc;
      run_records(
          $sformatf(
          "model slice %0d (%0s, change %0d, %0d MBs)", i, mbaff ? "MBAFF" : "field", change, mbs),
          word, 8'(status), ez_model_get(EZ_RES_ERR_MB), ez_model_get(EZ_RES_MB_COUNT));
    end
  endtask

  initial begin : main
    logic [EZ_JOB_W-1:0] jobs[$];
    logic [EZ_JOB_W-1:0] looks[$];
    int leads[$];
    int drains[$];
    bit reuses[$];
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;
    @(posedge clk);

    // Each job is offered as the lookahead of the one before it, except where a different
    // lookahead stands for a job that was replaced before the hand-over. A drain of 5 cycles
    // takes the next job while the early init still runs, one of 60 after it has ended. A lead
    // of 40 lets that init end inside the job taken.
    jobs = '{
        make_job(1, 0, 1, 0, 26, 0, 0),  // first job, no early init
        make_job(2, 0, 1, 0, 26, 0, 0),  // same inputs, taken while the init runs
        make_job(3, 0, 1, 1, 30, 1, 0),  // I slice of another idc, loaded again
        make_job(4, 0, 0, 2, 20, 0, 0),  // replaces a job of other inputs, loaded again
        make_job(5, 0, 1, 0, 26, 1, 1),  // aborted stream job taken while the init runs
        make_job(6, 0, 0, 1, 33, 0, 0),  // reused after the init
        make_job(7, 1, 0, 0, 26, 1, 0),  // CAVLC job taken while the init runs
        make_job(8, 0, 0, 0, 40, 0, 0),  // loaded at its take
        make_job(9, 0, 0, 0, 40, 1, 0),  // same inputs, reused after the init
        make_job(10, 0, 1, 0, 12, 0, 0),  // P slice offered, I slice taken, loaded again
        make_job(11, 1, 1, 0, 26, 0, 0),  // CAVLC job between an early init and its job
        make_job(12, 0, 1, 0, 26, 0, 0),  // reuses the init made before the CAVLC job
        make_job(13, 0, 0, 2, 18, 1, 1),  // aborted stream job, its lookahead's init ends inside
        make_job(14, 0, 0, 2, 18, 0, 0),  // reuses the init made before the aborted job
        make_job(15, 0, 0, 0, 30, 1, 1),  // aborted stream job, another lookahead after it
        make_job(0, 0, 0, 0, 22, 0, 0)  // reuses the init made during the aborted job
    };
    reuses = '{0, 1, 0, 0, 0, 1, 0, 0, 1, 0, 0, 1, 0, 1, 0, 1};
    leads = '{0, 0, 0, 0, 40, 0, 40, 0, 0, 0, 0, 0, 40, 0, 0, 0};
    looks = '{
        jobs[1],
        make_job(3, 0, 1, 3, 30, 1, 0),
        make_job(4, 0, 0, 2, 21, 0, 0),
        make_job(5, 0, 0, 1, 33, 0, 0),
        jobs[5],
        make_job(7, 0, 0, 1, 33, 0, 0),
        jobs[7],
        jobs[8],
        make_job(10, 0, 0, 0, 12, 0, 0),
        jobs[0],
        jobs[11],
        jobs[13],
        jobs[13],
        make_job(15, 0, 1, 0, 30, 0, 0),
        jobs[15],
        jobs[0]
    };
    drains = '{5, 60, 5, 5, 60, 5, 60, 60, 5, 60, 5, 5, 5, 5, 60, 60};
    for (int i = 0; i < jobs.size(); i++)
    run_job(jobs[i], looks[i], leads[i], drains[i], reuses[i]);
    repeat (50) @(posedge clk);
    record_checks();
    format_checks();
    clip_checks();
    model_checks(120);
    if (rec_jobs != 141 + fmt_jobs || fmt_jobs != 54 || model_fails < 20 || model_fails > 100) begin
      errors++;
      $error("%0d record check jobs ran, %0d expected, %0d format jobs, %0d model slices refused",
             rec_jobs, 141 + 54, fmt_jobs, model_fails);
    end
    $display("%0d record check jobs, %0d of formats, %0d model slices refused", rec_jobs, fmt_jobs,
             model_fails);
    if (tag_mbaff_checks == 0) begin
      errors++;
      $error("no MBAFF job after the first pair had its first MB checked");
    end
    $display("%0d first MB addresses checked, %0d of MBAFF jobs after the first pair", tag_checks,
             tag_mbaff_checks);
    repeat (10) @(posedge clk);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
