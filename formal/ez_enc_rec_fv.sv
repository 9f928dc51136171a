// Formal wrapper of the record reader on slices of one-beat records.
module ez_enc_rec_fv (
    input wire        clk,
    input wire        aresetn,
    input wire        job_valid,
    input wire        job_stream,
    input wire        job_mbaff,
    input wire        job_cavlc,
    input wire [ 1:0] job_type,
    input wire [ 1:0] job_width_index,  // pic_width_in_mbs less 1
    input wire [ 1:0] job_rows_index,  // MB rows less 1
    input wire [ 3:0] job_first,  // first_mb_in_slice
    input wire        in_valid,
    input wire [17:0] in_addr,
    input wire        in_skip,
    input wire        in_field,
    input wire [ 4:0] in_intra_type,  // I_16x16 type less 1
    input wire        in_last,
    input wire        in_cut,
    input wire        in_err,
    input wire        in_short,
    input wire        rb_ready
);

  `include "ez_defs.vh"
  `include "ez_enc_bin_defs.vh"

  // JOB
  // One job after reset, as the scheduler hands it over: not aborted, a
  // picture 1 to 3 MBs wide and up to 4 MB rows, an even row count in MBAFF,
  // the first MB inside the picture. Fields that the reader does not check
  // are fixed. The packer and the coder report done at once and never
  // overflow, and the host never aborts.
  wire [9:0] job_width = {8'd0, job_width_index} + 10'd1;
  wire [17:0] job_size = {16'd0, job_rows_index} * {8'd0, job_width} + {8'd0, job_width};
  wire [17:0] job_first_mb = job_mbaff ? {13'd0, job_first, 1'b0} : {14'd0, job_first};
  reg [EZ_JOB_W-1:0] job;

  always @(*) begin
    job = {EZ_JOB_W{1'b0}};
    job[EZ_J_STREAM] = job_stream;
    job[EZ_J_DESC+EZ_D_ENTROPY] = job_cavlc;
    job[EZ_J_DESC+EZ_D_SLICE_TYPE+:2] = job_type;
    job[EZ_J_DESC+EZ_D_DIRECT8X8] = 1'b1;
    job[EZ_J_DESC+EZ_D_MBAFF] = job_mbaff;
    job[EZ_J_DESC+EZ_D_WIDTH+:10] = job_width;
    job[EZ_J_DESC+EZ_D_PIC_SIZE+:18] = job_size;
    job[EZ_J_DESC+EZ_D_FIRST_MB+:18] = {14'd0, job_first};
  end

  always @(*) begin
    if (job_valid) begin
      assume (job_type != 2'd3 && job_width_index != 2'd3);
      assume (job_first_mb < job_size);
      if (job_mbaff) assume (job_rows_index[0]);
    end
  end

  // RECORD BEATS
  // Every beat is an MB header that makes a whole record: a skipped MB, or an
  // I_16x16 MB without blocks. Fields that the header does not code are zero,
  // as the record format requires, and so are mb_qp_delta,
  // intra_chroma_pred_mode and transform_size_8x8_flag.
  reg [EZ_DATA_W-1:0] in_data;
  wire [5:0] intra_base;
  wire [5:0] in_type = in_skip ? 6'd0 : intra_base + {1'b0, in_intra_type} + 6'd1;

  always @(*) begin
    in_data = {EZ_DATA_W{1'b0}};
    in_data[EZ_R_TAG+:4] = EZ_TAG_MB;
    in_data[EZ_R_MB_ADDR+:18] = in_addr;
    in_data[EZ_R_MB_TYPE+:6] = in_type;
    in_data[EZ_R_SKIP] = in_skip;
    in_data[EZ_R_FIELD] = in_field;
  end

  wire                    job_ready;
  wire                    done_valid;
  wire [             7:0] done_status;
  wire [EZ_MB_ADDR_W-1:0] done_mb_count;
  wire [EZ_MB_ADDR_W-1:0] done_err_mb;
  wire                    sx_ready;
  wire                    rd_ready;
  wire                    rb_valid;
  wire [   EZ_DATA_W-1:0] rb_data;
  wire [             2:0] rb_kind;
  wire                    rb_mb_last;
  wire                    rb_slice_last;

  ez_enc_rec u_dut (
      .clk              (clk),
      .aresetn          (aresetn),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .look_valid       (1'b0),
      .abort            (1'b0),
      .done_valid       (done_valid),
      .done_status      (done_status),
      .done_mb_count    (done_mb_count),
      .done_err_mb      (done_err_mb),
      .done_out_bytes   (),
      .done_est         (),
      .done_bins        (),
      .done_cycles      (),
      .sx_valid         (in_valid),
      .sx_ready         (sx_ready),
      .sx_data          (in_data),
      .sx_last          (in_last),
      .sx_cut           (in_cut),
      .sx_active        (),
      .rd_valid         (in_valid),
      .rd_ready         (rd_ready),
      .rd_data          (in_data),
      .rd_last          (in_last),
      .rd_bytes         (in_short ? 5'd15 : 5'd16),
      .rd_err           (in_err),
      .rd_flush         (),
      .ej_start         (),
      .ej_job           (),
      .ej_ctx_init_start(),
      .ej_ctx_init_islice(),
      .ej_ctx_init_idc  (),
      .ej_ctx_init_qp   (),
      .ej_ctx_init_busy (1'b0),
      .ej_ctx_free      (1'b0),
      .ej_snap_hold     (),
      .ej_snap_load     (),
      .pk_done_valid    (1'b1),
      .pk_done_bytes    (32'd0),
      .pk_done_overflow (1'b0),
      .bae_done_valid   (1'b0),
      .bae_done_bins    (32'd0),
      .bae_done_cycles  (32'd0),
      .est_done_valid   (1'b1),
      .est_done_bits    (32'd0),
      .cv_done_valid    (1'b1),
      .cv_done_bits     (32'd0),
      .cv_done_cycles   (32'd0),
      .rb_valid         (rb_valid),
      .rb_ready         (rb_ready),
      .rb_data          (rb_data),
      .rb_kind          (rb_kind),
      .rb_mb_last       (rb_mb_last),
      .rb_slice_last    (rb_slice_last)
  );

  // RESET IN THE FIRST CYCLE AND ONE JOB
  wire job_take = job_valid && job_ready;
  reg started_reg = 1'b0;
  reg job_seen_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (job_take) job_seen_reg <= 1'b1;
  end

  always @(*) begin
    assume (aresetn == started_reg);
    if (job_seen_reg) assume (!job_valid);
  end

  // SLICE AND RECORD STATE
  reg running_reg;  // a job is taken and its done not yet seen
  reg [17:0] first_reg;  // first MB address
  reg [1:0] width_reg;
  reg [17:0] size_reg;
  reg [1:0] type_reg;
  reg mbaff_reg;
  reg stream_reg;
  reg ended_reg;  // the last input beat has been taken
  reg [4:0] taken_reg;  // beats taken, one record each
  reg [4:0] passed_reg;  // records passed to the binarizer
  reg fail_reg;  // a taken beat fails the slice
  reg fail_dirty_reg;  // it ends the input with a cut, a bus error or a short beat
  reg fail_pair_reg;  // its flag breaks a pair rule
  reg [4:0] fail_index_reg;
  reg top_field_reg;
  reg top_skip_reg;
  reg [2:0] history_reg;  // flags of the last three pairs, newest in bit 0
  reg [1:0] column_reg;  // pair column of the current pair
  reg [4:0] pairs_reg;  // pairs of the slice taken whole
  reg [54:0] beat_reg[0:3];  // header fields of the beats in flight
  reg infer_seen_reg;  // a skipped pair took its flag from a pair of the slice
  reg [4:0] infer_index_reg;

  // A skipped MB lies only in a P or B slice, and every other MB is I_16x16.
  assign intra_base = (type_reg == EZ_SLICE_P) ? 6'd5 : (type_reg == EZ_SLICE_B) ? 6'd23 : 6'd0;

  always @(*) begin
    if (in_skip) assume (type_reg != EZ_SLICE_I);
    if (!in_skip) assume (in_intra_type < 5'd24);
  end

  // INPUT BEATS
  wire in_take = in_valid && (sx_ready || rd_ready);
  wire in_end = stream_reg ? (in_last || in_cut) : in_last;
  wire in_dirty = stream_reg ? in_cut : in_last && (in_err || in_short);
  wire [17:0] position = first_reg + {13'd0, taken_reg};
  wire bottom = mbaff_reg && taken_reg[0];
  wire left_in_slice = pairs_reg != 5'd0 && column_reg != 2'd0;
  wire above_in_slice = pairs_reg >= {3'd0, width_reg};
  wire inferred = left_in_slice ? history_reg[0] : above_in_slice ? history_reg[width_reg-1'b1] :
      1'b0;
  wire flag_bad = in_field && !mbaff_reg;
  wire pair_bad = bottom && (in_field != top_field_reg ||
      (top_skip_reg && in_skip && in_field != inferred));
  wire beat_bad = in_addr != position || in_addr >= size_reg || flag_bad || pair_bad;
  wire end_top = in_end && !in_dirty && mbaff_reg && !bottom;
  wire beat_fails = beat_bad || in_dirty || end_top;

  always @(posedge clk) begin
    if (!aresetn) begin
      running_reg <= 1'b0;
    end else if (job_take) begin
      running_reg <= 1'b1;
      first_reg <= job_first_mb;
      width_reg <= job_width[1:0];
      size_reg <= job_size;
      type_reg <= job_type;
      mbaff_reg <= job_mbaff;
      stream_reg <= job_stream;
      ended_reg <= 1'b0;
      taken_reg <= 5'd0;
      passed_reg <= 5'd0;
      fail_reg <= 1'b0;
      fail_dirty_reg <= 1'b0;
      fail_pair_reg <= 1'b0;
      fail_index_reg <= 5'd0;
      history_reg <= 3'd0;
      column_reg <= job_first[2:0] % job_width[1:0];
      pairs_reg <= 5'd0;
      infer_seen_reg <= 1'b0;
    end else begin
      if (done_valid) running_reg <= 1'b0;
      if (rb_valid && rb_ready && rb_kind == EZ_RB_HDR) passed_reg <= passed_reg + 1'b1;

      if (in_take) begin
        taken_reg <= taken_reg + 1'b1;
        if (!fail_reg) beat_reg[taken_reg[1:0]] <= in_data[54:0];
        if (in_end) ended_reg <= 1'b1;
        if (!fail_reg && beat_fails) begin
          fail_reg <= 1'b1;
          fail_dirty_reg <= in_dirty;
          fail_pair_reg <= pair_bad && !in_dirty;
          fail_index_reg <= taken_reg;
        end
        if (!fail_reg && !beat_fails && !bottom) begin
          top_field_reg <= in_field;
          top_skip_reg  <= in_skip;
        end
        if (!fail_reg && !beat_fails && bottom) begin
          history_reg <= {history_reg[1:0], top_field_reg};
          column_reg <= (column_reg == width_reg - 1'b1) ? 2'd0 : column_reg + 1'b1;
          pairs_reg <= pairs_reg + 1'b1;
          if (top_skip_reg && in_skip && in_field && (left_in_slice || above_in_slice)) begin
            infer_seen_reg  <= 1'b1;
            infer_index_reg <= taken_reg;
          end
        end
      end
    end
  end

  // PROPERTIES
  wire settled = started_reg && aresetn;
  wire record_pass = rb_valid && rb_ready && rb_kind == EZ_RB_HDR;
  wire [4:0] in_flight = taken_reg - passed_reg;
  wire [54:0] beat_next = beat_reg[passed_reg[1:0]];
  wire [17:0] fail_mb = first_reg + {13'd0, fail_index_reg};
  wire done_checked = settled && done_valid && running_reg;

  // every item passed is a whole one-beat record of the running job
  pass_whole_record :
  assert property (@(posedge clk) !settled || !rb_valid || rb_kind == EZ_RB_FAIL ||
      (running_reg && rb_kind == EZ_RB_HDR && rb_mb_last));
  beats_held :
  assert property (@(posedge clk) !settled || !running_reg || fail_reg || in_flight <= 5'd3);

  // records pass once each, in order, and none from the failing one on
  pass_in_order :
  assert property (@(posedge clk) !settled || !record_pass ||
      (passed_reg < taken_reg && rb_data[54:0] == beat_next));
  pass_before_fail :
  assert property (@(posedge clk) !settled || !record_pass || !fail_reg ||
      passed_reg < fail_index_reg);

  // a failing record ends the slice at its MB with the MBs before it coded
  done_record_error :
  assert property (@(posedge clk) !done_checked || !fail_reg || fail_dirty_reg ||
      (done_status == EZ_ST_ENC_RECORD && done_err_mb == fail_mb &&
      done_mb_count == {13'd0, fail_index_reg}));
  done_input_error :
  assert property (@(posedge clk) !done_checked || !fail_reg || !fail_dirty_reg ||
      (done_status != EZ_ST_OK && done_err_mb == fail_mb &&
      done_mb_count == {13'd0, fail_index_reg}));

  // a slice with no failing record passes every record
  done_whole :
  assert property (@(posedge clk) !done_checked || fail_reg ||
      (done_status == EZ_ST_OK && ended_reg && passed_reg == taken_reg &&
      done_mb_count == {13'd0, taken_reg}));

  // REACH POINTS
  // Building with EZ_FV_REACH set to an index below turns that point into a
  // failing assertion, whose counterexample gives the step it is reached at.
`ifdef EZ_FV_REACH
  wire [5:0] reach = {
    record_pass && infer_seen_reg && passed_reg == infer_index_reg,
    done_checked && !fail_reg && !mbaff_reg && taken_reg >= 5'd2,
    done_checked && !fail_reg && mbaff_reg && taken_reg >= 5'd4,
    rb_valid && rb_kind == EZ_RB_FAIL && fail_pair_reg && fail_index_reg >= 5'd3,
    done_checked && fail_reg && !fail_dirty_reg && !fail_pair_reg && ended_reg &&
        fail_index_reg == taken_reg - 1'b1 && mbaff_reg && !fail_index_reg[0],
    done_checked && fail_pair_reg
  };
  reach_point :
  assert property (@(posedge clk) !settled || !reach[`EZ_FV_REACH]);
`endif

  wire unused_outputs = rb_slice_last;

endmodule
