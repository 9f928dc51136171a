// MBAFF frames and field pictures on both paths, in both entropy modes.
class ez_test_interlaced extends ez_test;
  string name;

  // QUEUES
  int enc_q = 0;
  int dec_stream_q = 9;
  int dec_memory_q = 10;

  // SLICES CHECKED
  int encodes_checked;
  int loops_checked;
  int again_checked;
  int field_parity[2];
  int mbaff_width[int];
  int ref_idx_31;

  function new(ez_env env, string name);
    super.new(env);
    this.name = name;
  endfunction

  // SLICE SHAPES
  // Kind 1 is an MBAFF frame and kind 2 a field picture. rows counts the picture's MB rows, first
  // and unit_count the slice's first pair and pairs (MBAFF) or MBs, and -1 draws them.
  function ez_slice il_slice(int kind, int slice_type, bit entropy, int width = 0, int rows = 0,
                             int first = -1, int unit_count = -1);
    ez_slice slice = new();
    int total;
    slice.gen_seed = $urandom;
    slice.entropy = entropy;
    slice.slice_type = slice_type;
    slice.init_idc = $urandom_range(2);
    slice.qp = $urandom_range(40, 16);
    slice.chroma = $urandom_range(1);
    slice.t8x8 = $urandom_range(3) != 0;
    slice.direct8x8 = 1;
    slice.idr = slice_type == EZ_SLICE_I && $urandom_range(1);
    slice.nal_ref_idc = slice.idr ? 3 : $urandom_range(3);
    slice.nref0 = slice_type != EZ_SLICE_I ? $urandom_range(2) : 0;
    slice.nref1 = slice_type == EZ_SLICE_B ? $urandom_range(2) : 0;
    slice.mbaff = kind == 1;
    slice.field_pic = kind == 2;
    slice.bottom_field = kind == 2 && $urandom_range(1);
    slice.width = width > 0 ? width : $urandom_range(6, 1);
    slice.height = rows > 0 ? rows : (kind == 1 ? 2 * $urandom_range(2, 1) : $urandom_range(3, 1));
    total = kind == 1 ? slice.pic_size() / 2 : slice.pic_size();
    slice.first_mb = first >= 0 ? first : $urandom_range(total / 3);
    if (unit_count < 0)
      unit_count = $urandom_range(total - slice.first_mb < 8 ? total - slice.first_mb : 8, 1);
    slice.mb_count = kind == 1 ? 2 * unit_count : unit_count;
    return slice;
  endfunction

  // RECORD WALK
  // PCM, MVD and level beats carry no tag, and their top bits can read as the MB tag, so a header
  // beat must also hold the address of the next MB.
  function bit next_header(const ref bit [127:0] records[$], input int i, int count);
    return records[i][EZ_R_TAG+:4] == EZ_TAG_MB &&
        records[i][EZ_R_MB_ADDR+:18] == records[0][EZ_R_MB_ADDR+:18] + count;
  endfunction

  // Record of MB k: the header beat's index and the index past its last beat.
  function void record_span(bit [127:0] records[$], int k, output int start, output int stop);
    int count = -1;
    start = -1;
    stop  = records.size();
    foreach (records[i])
    if (next_header(records, i, count + 1)) begin
      count++;
      if (count == k) start = i;
      else if (count == k + 1) begin
        stop = i;
        return;
      end
    end
  endfunction

  function int mb_records(bit [127:0] records[$]);
    int count = 0;
    foreach (records[i]) if (next_header(records, i, count)) count++;
    return count;
  endfunction

  function void header_beats(const ref bit [127:0] records[$], ref int headers[$]);
    headers.delete();
    foreach (records[i]) if (next_header(records, i, headers.size())) headers.push_back(i);
  endfunction

  // Index of the inter beat of the MB whose header is at i, or -1. Only a skipped MB,
  // B_Direct_16x16 and the intra types have none.
  function int inter_beat(const ref bit [127:0] records[$], input int i, int slice_type);
    int mb_type = records[i][EZ_R_MB_TYPE+:6];
    if (records[i][EZ_R_SKIP]) return -1;
    if (!(slice_type == EZ_SLICE_P && mb_type <= 4) &&
        !(slice_type == EZ_SLICE_B && mb_type >= 1 && mb_type <= 22))
      return -1;
    if (i + 1 >= records.size() || records[i+1][EZ_R_TAG+:4] != EZ_TAG_INTER) begin
      ez_log::error($sformatf("%s: MB %0d of mb_type %0d has no inter beat after its header", name,
                              records[i][EZ_R_MB_ADDR+:18], mb_type));
      return -1;
    end
    return i + 1;
  endfunction

  // COUNTS
  function void tally(ez_slice slice, bit [127:0] records[$]);
    int headers[$];
    if (slice.field_pic) field_parity[slice.bottom_field]++;
    if (slice.mbaff) begin
      if (!mbaff_width.exists(slice.width)) mbaff_width[slice.width] = 0;
      mbaff_width[slice.width]++;
    end
    header_beats(records, headers);
    if (headers.size() != slice.mb_count)
      ez_log::error($sformatf("%s: %0d MB headers found in the records of a %0d-MB slice", name,
                              headers.size(), slice.mb_count));
    foreach (headers[k]) begin
      int i = inter_beat(records, headers[k], slice.slice_type);
      if (i < 0) continue;
      for (int p = 0; p < 8; p++)
      if (records[i][(p<4?EZ_R_REF_L0 : EZ_R_REF_L1)+EZ_R_REF_W*(p%4)+:EZ_R_REF_W] == 31)
        ref_idx_31++;
    end
  endfunction

  function bit ok(ez_job job);
    return job.done && job.completion[EZ_C_STATUS+:8] == EZ_ST_OK;
  endfunction

  function void records_written(ez_job job, ref bit [127:0] records[$]);
    records.delete();
    for (int k = 0; k < job.completion[EZ_C_OUT_BYTES+:32] / 16 - 1; k++)
    records.push_back(env.mem.read_line(job.out_addr() + 16 * k));
  endfunction

  task setup_queues();
    env.host.setup_queue(enc_q, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(dec_stream_q, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(dec_memory_q, 1, 0, 0, 1, 4, 4);
  endtask

  // THREE CHECKS
  // The RTL encodes the model's records and decodes the model's bitstream, both against the model.
  // The RTL's bitstream is then decoded by the RTL, with the context banks after every MB compared
  // with those of the encode, and the records it gives are encoded again by the RTL, which must
  // reproduce its first bitstream bit for bit. The first encodes are left for the ffmpeg check.
  task three_checks(ez_slice slices[$], bit ffmpeg = 1);
    ez_job sources[$];
    ez_job loops[$];
    ez_job again[$];
    ez_job source_of[ez_job];
    ez_slice slice_of[ez_job];
    foreach (slices[i]) begin
      ez_job source = env.encode_job(slices[i], 0);
      ez_job decode = env.decode_job(slices[i], i % 2);
      source.write_out = ffmpeg;
      tally(slices[i], source.records);
      slice_of[source] = slices[i];
      sources.push_back(source);
      env.post(enc_q, source);
      env.post(i % 2 ? dec_stream_q : dec_memory_q, decode);
      if (source.status != EZ_ST_OK || decode.status != EZ_ST_OK)
        ez_log::error($sformatf(
                      "%s: the model refuses its own slice with status %h and %h",
                      source.name,
                      source.status,
                      decode.status
                      ));
      if (i % 8 == 7) env.wait_done(max_cycles * 4);
    end
    env.wait_done(max_cycles * 4);

    foreach (sources[i]) begin
      byte unsigned nal[$];
      ez_job loop_job;
      if (!ok(sources[i])) continue;
      encodes_checked++;
      env.mem.read_bytes(sources[i].out_addr(), sources[i].completion[EZ_C_OUT_BYTES+:32], nal);
      loop_job = env.decode_nal(slice_of[sources[i]], nal, 0);
      if (env.ctx.track_of.exists(loop_job) && env.ctx.track_of.exists(sources[i]))
        env.ctx.track_of[loop_job].source = env.ctx.track_of[sources[i]];
      for (int k = 0; k < sources[i].records.size(); k++)
      if (k >= loop_job.expect_records.size() ||
            loop_job.expect_records[k] != sources[i].records[k]) begin
        ez_log::error(
            $sformatf(
            "%s: the model's decode of the RTL bitstream differs at beat %0d", sources[i].name, k));
        break;
      end
      source_of[loop_job] = sources[i];
      loops.push_back(loop_job);
      env.post(dec_memory_q, loop_job);
    end
    env.wait_done(max_cycles * 4);

    foreach (loops[i]) begin
      bit [127:0] records[$];
      ez_job encode;
      if (!ok(loops[i])) continue;
      loops_checked++;
      records_written(loops[i], records);
      encode = env.records_encode_job(slice_of[source_of[loops[i]]], records);
      encode.write_out = 0;
      source_of[encode] = source_of[loops[i]];
      again.push_back(encode);
      env.post(enc_q, encode);
    end
    env.wait_done(max_cycles * 4);

    foreach (again[i]) begin
      byte unsigned first_pass[$];
      byte unsigned second_pass[$];
      ez_job source = source_of[again[i]];
      if (!ok(again[i])) continue;
      env.mem.read_bytes(source.out_addr(), source.completion[EZ_C_OUT_BYTES+:32], first_pass);
      env.mem.read_bytes(again[i].out_addr(), again[i].completion[EZ_C_OUT_BYTES+:32], second_pass);
      if (first_pass != second_pass)
        ez_log::error($sformatf(
                      "%s: the RTL's second encode (%0d bytes) differs from its first (%0d bytes)",
                      source.name,
                      second_pass.size(),
                      first_pass.size()
                      ));
      else again_checked++;
    end
    if (again_checked < sources.size())
      ez_log::error($sformatf(
                    "%s: %0d of %0d slices came through the RTL's loop unchanged",
                    name,
                    again_checked,
                    sources.size()
                    ));
  endtask

  function void report();
    $display(
        "%s: %0d encodes against the model, %0d RTL loops, %0d second encodes equal to the first",
        name, encodes_checked, loops_checked, again_checked);
    $display("COVER field pictures: top %0d, bottom %0d", field_parity[0], field_parity[1]);
    foreach (mbaff_width[w]) $display("COVER MBAFF width %0d: %0d slices", w, mbaff_width[w]);
    $display("COVER ref_idx 31: %0d", ref_idx_31);
  endfunction

  // RANDOM SLICES
  // MBAFF frames and field pictures, I, P and B, CABAC and CAVLC. A field P slice with 32
  // references then carries ref_idx 31 in one partition. It cannot be wrapped for ffmpeg, whose
  // frame_num of four bits gives too few reference fields, so it skips that check.
  task random_slices();
    ez_slice slices[$];
    ez_slice wide_refs[$];
    // Every fourth inter slice draws many mvd components from the extremes, so that a frame MB's
    // saturated vertical absMvdComp is halved for a field neighbor.
    for (int i = 0; i < 24; i++) begin
      int slice_type = i % 3 == 0 ? EZ_SLICE_I : i % 3 == 1 ? EZ_SLICE_P : EZ_SLICE_B;
      slices.push_back(il_slice(1 + i % 2, slice_type, (i / 2) % 2));
      if (i % 4 == 0 && slice_type != EZ_SLICE_I) slices[$].mvd_limit_pct = 40;
    end
    three_checks(slices);
    for (int i = 0; i < 2; i++) begin
      ez_slice slice = il_slice(2, EZ_SLICE_P, i);
      slice.nref0 = 31;
      slice.skip_pct = 0;
      wide_refs.push_back(slice);
      slice = il_slice(1, EZ_SLICE_P, i);
      slice.nref0 = 15;
      slice.skip_pct = 0;
      slice.field_pct = 100;
      wide_refs.push_back(slice);
    end
    ref_31_slices(wide_refs);
    if (field_parity[0] == 0 || field_parity[1] == 0 || ref_idx_31 == 0)
      ez_log::error("il_random: a field parity or ref_idx 31 was never coded");
  endtask

  // The first coded ref_idx_l0 of a field MB is set to the top of its range, 31, and the model
  // codes the changed records.
  task ref_31_slices(ez_slice slices[$]);
    foreach (slices[i]) begin
      bit [127:0] records[$];
      ez_job job;
      env.model_setup(slices[i]);
      void'(ez_model_gen_slice(slices[i].gen_seed));
      env.read_beats(EZ_BUF_REC, records);
      set_ref_31(records, slices[i]);
      job = env.records_encode_job(slices[i], records, "ref31_");
      job.write_out = 0;
      tally(slices[i], records);
      env.post(enc_q, job);
    end
    env.wait_done(max_cycles * 4);
  endtask

  // P_L0_16x16 codes one ref_idx_l0. In MBAFF only a field pair has the range up to 31.
  function void set_ref_31(ref bit [127:0] records[$], input ez_slice slice);
    int headers[$];
    header_beats(records, headers);
    foreach (headers[k]) begin
      bit [127:0] header = records[headers[k]];
      int i = inter_beat(records, headers[k], slice.slice_type);
      if (i < 0 || header[EZ_R_MB_TYPE+:6] != 0 || (slice.mbaff && !header[EZ_R_FIELD])) continue;
      records[i][EZ_R_REF_L0+:EZ_R_REF_W] = 31;
      return;
    end
  endfunction

  // SINGLE REFERENCE FIELD SLICES
  // A field picture with one active reference codes no ref_idx, although its records carry a
  // zero flag, while MBAFF field MBs with one reference code theirs.
  task single_reference();
    ez_slice slices[$];
    for (int i = 0; i < 16; i++) begin
      ez_slice slice = il_slice(i % 4 == 3 ? 1 : 2, i % 2 ? EZ_SLICE_B : EZ_SLICE_P, (i / 2) % 2);
      slice.nref0 = 0;
      slice.nref1 = 0;
      slice.intra_pct = 5;
      slice.skip_pct = 10;
      slices.push_back(slice);
    end
    three_checks(slices);
  endtask

  // 8,192 PIXELS WIDE
  // Two pair rows of 512 pairs, field and frame pairs alternating down each column, one slice per
  // picture in each entropy mode.
  task wide();
    ez_slice slices[$];
    for (int i = 0; i < 2; i++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, i, 512, 4, 0, 1024);
      slice.pair_alt = 1;
      slice.qp = 36;
      slice.skip_pct = 40;
      slice.intra_pct = 10;
      slice.t8x8 = 1;
      slices.push_back(slice);
    end
    three_checks(slices);
    if (mbaff_width[512] != 2) ez_log::error("il_wide: the 512-pair slices were not coded");
  endtask

  // NARROW PICTURES
  // MBAFF pictures one and two MBs wide, and slices from the left edge and from mid-row.
  task narrow();
    ez_slice slices[$];
    int widths[6] = '{1, 1, 2, 2, 3, 5};
    for (int i = 0; i < 24; i++) begin
      int width = widths[i%6];
      int rows = 2 * $urandom_range(4, 1);
      int pairs = width * rows / 2;
      int first = (i / 6) % 2 ? $urandom_range(pairs - 1) : width * $urandom_range(rows / 2 - 1);
      slices.push_back(il_slice(
                       1,
                       i % 3 == 0 ? EZ_SLICE_I : i % 3 == 1 ? EZ_SLICE_P : EZ_SLICE_B,
                       (i / 3) % 2,
                       width,
                       rows,
                       first,
                       pairs - first
                       ));
    end
    three_checks(slices);
    if (!mbaff_width.exists(1) || !mbaff_width.exists(2))
      ez_log::error("il_narrow: MBAFF widths 1 and 2 were not coded");
  endtask

  // GATE-LEVEL RUNS
  // A short set for the synthesized netlist, either encoded or decoded against the model: MBAFF
  // frames in every slice type and entropy mode, then field pictures. Decodes alternate between
  // m_axis and memory.
  task gate_slices(bit decode);
    ez_job jobs[$];
    int headers[$];
    int field_mbs = 0;
    int passed = 0;
    for (int i = 0; i < 16; i++) begin
      int slice_type = i % 3 == 0 ? EZ_SLICE_I : i % 3 == 1 ? EZ_SLICE_P : EZ_SLICE_B;
      ez_slice slice = il_slice(i < 12 ? 1 : 2, slice_type, i % 2);
      ez_job job;
      if (i == 4 || i == 11) slice.mvd_limit_pct = 40;
      job = decode ? env.decode_job(slice, (i / 2) % 2) : env.encode_job(slice, 0);
      if (job.status != EZ_ST_OK)
        ez_log::error($sformatf(
                      "%s: the model refuses its own slice with status %h", job.name, job.status));
      tally(slice, job.records);
      header_beats(job.records, headers);
      foreach (headers[k]) if (job.records[headers[k]][EZ_R_FIELD]) field_mbs++;
      jobs.push_back(job);
      env.post(decode ? ((i / 2) % 2 ? dec_stream_q : dec_memory_q) : enc_q, job);
    end
    env.wait_done(max_cycles * 4);
    foreach (jobs[i]) if (ok(jobs[i])) passed++;
    $display("%s: %0d of 16 slices %s, %0d field MBs in MBAFF frames", name, passed,
             decode ? "decoded" : "encoded", field_mbs);
    if (field_mbs == 0 || field_parity[0] + field_parity[1] != 4)
      ez_log::error($sformatf("%s: no field pair or field picture was coded", name));
  endtask

  virtual task body();
    setup_queues();
    case (name)
      "il_random": random_slices();
      "il_single_ref": single_reference();
      "il_wide": wide();
      "il_narrow": narrow();
      "il_gate_enc", "il_gate_dec": begin
        gate_slices(name == "il_gate_dec");
        return;
      end
      default: ez_log::error($sformatf("no interlaced test %s", name));
    endcase
    report();
  endtask
endclass

// ERRORS OF THE INTERLACED RULES
// Each error runs on one path while the other path codes heavy slices, whose throughput must
// keep its target. The expected status and err_mb come from the model, and are compared with
// those the specification gives for the change made.
class ez_test_interlaced_errors extends ez_test_interlaced;
  bit decode_errors;
  int busy_q;
  int errors_posted;

  function new(ez_env env, string name);
    super.new(env, name);
    decode_errors = name == "il_dec_errors";
  endfunction

  function void expect_model(ez_job job, bit [7:0] status, int err_mb, string what);
    string seen = $sformatf("status %h at MB %0d", job.status, job.err_mb);
    if (job.status != status || (status != EZ_ST_OK && job.err_mb != err_mb))
      ez_log::error(
          $sformatf(
          "%s: the model gives %s, the specification %h at MB %0d", what, seen, status, err_mb));
  endfunction

  // ENCODER
  // 0 the flag set outside MBAFF, 1 a pair whose records disagree, 2 a skipped pair whose flag is
  // not the inferred one, 3 a ref_idx above the MB's range, 4 records ending after a top MB.
  function ez_job bad_records(int kind, bit entropy);
    ez_slice slice;
    bit [127:0] records[$];
    int count, start, stop, err_mb = -1;
    for (int draw = 0; draw < 32 && err_mb < 0; draw++) begin
      int slice_type = (kind == 2 || kind == 3) ? EZ_SLICE_P : $urandom_range(2);
      slice = il_slice(kind == 0 ? 2 : 1, slice_type, entropy);
      if (kind == 0 && $urandom_range(1)) slice.field_pic = 0;
      if (kind == 2) slice.skip_pct = 70;
      if (kind == 3) slice.nref0 = 1;
      env.model_setup(slice);
      void'(ez_model_gen_slice(slice.gen_seed));
      env.read_beats(EZ_BUF_REC, records);
      count = mb_records(records);
      case (kind)
        0: begin
          record_span(records, $urandom_range(count - 1), start, stop);
          records[start][EZ_R_FIELD] = 1'b1;
          err_mb = records[start][EZ_R_MB_ADDR+:18];
        end
        1: begin
          record_span(records, 2 * $urandom_range(count / 2 - 1) + 1, start, stop);
          records[start][EZ_R_FIELD] = !records[start][EZ_R_FIELD];
          err_mb = records[start][EZ_R_MB_ADDR+:18];
        end
        2: begin
          for (int k = 0; k + 1 < count && err_mb < 0; k += 2) begin
            int top, bottom;
            record_span(records, k, top, stop);
            record_span(records, k + 1, bottom, stop);
            if (!records[top][EZ_R_SKIP] || !records[bottom][EZ_R_SKIP]) continue;
            records[top][EZ_R_FIELD] = !records[top][EZ_R_FIELD];
            records[bottom][EZ_R_FIELD] = !records[bottom][EZ_R_FIELD];
            err_mb = records[bottom][EZ_R_MB_ADDR+:18];
          end
        end
        3: begin
          // a frame pair's range is 0 to 1, a field pair's 0 to 3
          int mb = 0;
          for (int i = 0; i < records.size() && err_mb < 0; i++) begin
            if (!next_header(records, i, mb)) continue;
            mb++;
            if (records[i][EZ_R_SKIP] || records[i][EZ_R_MB_TYPE+:6] != 0) continue;
            for (int k = i + 1; k < records.size() && records[k][EZ_R_TAG+:4] != EZ_TAG_MB; k++)
            if (records[k][EZ_R_TAG+:4] == EZ_TAG_INTER) begin
              records[k][EZ_R_REF_L0+:EZ_R_REF_W] = records[i][EZ_R_FIELD] ? $urandom_range(31, 4) :
                  $urandom_range(31, 2);
              err_mb = records[i][EZ_R_MB_ADDR+:18];
              break;
            end
          end
        end
        default: begin
          record_span(records, count - 1, start, stop);
          records = records[0:start-1];
          err_mb  = records[0][EZ_R_MB_ADDR+:18] + count - 2;
        end
      endcase
    end
    if (err_mb < 0) begin
      ez_log::error($sformatf("%s: no slice to change for error %0d", name, kind));
      return null;
    end
    begin
      ez_job job = env.records_encode_job(slice, records, $sformatf("bad%0d_", kind));
      job.write_out = 0;
      expect_model(job, EZ_ST_ENC_RECORD, err_mb, job.name);
      return job;
    end
  endfunction

  // DECODER
  // 0 a ref_idx above the range of the descriptor, coded for a larger one whose ue(v) length in
  // the header is the same (7 and 4 references), 1 CAVLC slice data that ends after a top MB.
  function ez_job bad_stream(int kind, bit entropy);
    for (int draw = 0; draw < 32; draw++) begin
      ez_slice slice = il_slice(kind == 1 ? 1 : 1 + draw % 2, EZ_SLICE_P, kind == 1 ? 1 : entropy);
      ez_job   job;
      if (kind == 0) begin
        slice.nref0 = 6;
        slice.intra_pct = 0;
        slice.skip_pct = 0;
        env.model_setup(slice);
        void'(ez_model_gen_slice(slice.gen_seed));
        void'(ez_model_write_header());
        if (ez_model_encode() != EZ_ST_OK) continue;
        void'(ez_model_set(EZ_P_NREF0, 3));
        slice.nref0 = 3;
        job = env.new_job("decbad0_", slice, 1, 1);
        env.finish_decode_job(job, slice);
        if (job.status != EZ_ST_DEC_SYNTAX) continue;
        return job;
      end else begin
        byte unsigned nal[$];
        slice.mbaff = 1;
        slice.field_pic = 0;
        slice.bottom_field = 0;
        slice.skip_pct = 50;
        if (!cut_after_top(slice, nal)) continue;
        job = env.decode_nal(slice, nal, 1);
        job.name = {job.name, "_cut_after_top"};
        expect_model(job, EZ_ST_DEC_SYNTAX, slice.first_address() + slice.mb_count - 1, job.name);
        return job;
      end
    end
    ez_log::error($sformatf("%s: no slice for decode error %0d", name, kind));
    return null;
  endfunction

  // A CAVLC P slice whose last pair has a coded top and a skipped bottom MB ends with mb_skip_run
  // 1 (bits 010) before the stop bit. Those three bits are removed.
  function bit cut_after_top(ez_slice slice, ref byte unsigned nal[$]);
    bit [127:0] records[$];
    byte unsigned rbsp[$];
    bit bits[$];
    int count, top, bottom, stop, prefix, last;
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    env.read_beats(EZ_BUF_REC, records);
    count = mb_records(records);
    if (count < 2) return 0;
    record_span(records, count - 2, top, stop);
    record_span(records, count - 1, bottom, stop);
    if (records[top][EZ_R_SKIP] || !records[bottom][EZ_R_SKIP]) return 0;
    void'(ez_model_write_header());
    if (ez_model_encode() != EZ_ST_OK) return 0;
    env.read_bytes(EZ_BUF_NAL, nal);
    env.nal_to_rbsp(nal, rbsp);
    foreach (rbsp[i]) for (int b = 7; b >= 0; b--) bits.push_back(rbsp[i][b]);
    last = bits.size() - 1;
    while (last > 0 && !bits[last]) last--;
    if (last < 3 || bits[last-3] || !bits[last-2] || bits[last-1]) return 0;
    bits = bits[0:last-4];
    bits.push_back(1'b1);
    while (bits.size() % 8) bits.push_back(1'b0);
    prefix = 0;
    while (prefix + 2 < nal.size() && !(nal[prefix] == 0 && nal[prefix+1] == 0 && nal[prefix+2] == 1))
    prefix++;
    nal = nal[0:prefix+3];
    rbsp.delete();
    for (int i = 0; i < bits.size(); i += 8) begin
      byte unsigned value = 0;
      for (int b = 0; b < 8; b++) value = {value[6:0], bits[i+b]};
      rbsp.push_back(value);
    end
    append_rbsp(nal, rbsp);
    return 1;
  endfunction

  // Emulation prevention after two zero bytes
  function void append_rbsp(ref byte unsigned nal[$], input byte unsigned rbsp[$]);
    int zeros = 0;
    foreach (rbsp[i]) begin
      if (zeros >= 2 && rbsp[i] <= 3) begin
        nal.push_back(8'h03);
        zeros = 0;
      end
      nal.push_back(rbsp[i]);
      zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    end
  endfunction

  // DESCRIPTORS
  // 0 both flags, 1 MBAFF with an odd number of MB rows, 2 an MBAFF first MB at pic_size_in_mbs,
  // 3 and 4 direct_8x8_inference_flag 0 in a field and an MBAFF slice, 5 and 6 more than 16
  // references in an MBAFF and a progressive frame slice.
  function ez_job bad_descriptor(int flaw, bit decode);
    ez_slice slice = il_slice(flaw == 3 ? 2 : 1, EZ_SLICE_B, $urandom_range(1));
    ez_job job;
    int check;
    if (flaw == 6) begin
      slice.mbaff = 0;
      slice.first_mb = 0;
    end
    job = decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0);
    job.write_out = 0;
    job.desc[EZ_D_FIELD_PIC] = slice.field_pic;
    job.desc[EZ_D_MBAFF] = slice.mbaff;
    case (flaw)
      0: job.desc[EZ_D_FIELD_PIC] = 1'b1;
      1: job.desc[EZ_D_PIC_SIZE+:18] = slice.width * (slice.height + 1);
      2: job.desc[EZ_D_FIRST_MB+:18] = slice.pic_size() / 2;
      3, 4: job.desc[EZ_D_DIRECT8X8] = 1'b0;
      default: begin
        if ($urandom_range(1)) job.desc[EZ_D_NREF0+:5] = $urandom_range(31, 16);
        else job.desc[EZ_D_NREF1+:5] = $urandom_range(31, 16);
      end
    endcase
    job.name = $sformatf("%s_desc%0d", job.name, flaw);
    job.status = EZ_ST_DESC_ERR;
    job.mb_count = 0;
    job.err_mb = 0;
    job.out_bytes = 0;
    job.check_data = 0;
    job.expect_records.delete();
    job.expect_bytes.delete();
    env.ctx.track_of.delete(job);
    void'(ez_model_set_desc(job.desc));
    check = ez_model_desc_check(decode, job.desc[EZ_D_IN_LEN+:32], 0);
    if (check != EZ_ST_DESC_ERR)
      ez_log::error(
          $sformatf(
          "%s: the model's range check passes a descriptor the specification refuses", job.name));
    return job;
  endfunction

  // HEAVY SLICES ON THE OTHER PATH
  function ez_job heavy_job(bit decode, int i);
    ez_slice slice = il_slice(
        1 + i % 2, i % 4 < 2 ? EZ_SLICE_I : EZ_SLICE_P, 0, 11, 4, 0, i % 2 ? 44 : 22
    );
    slice.qp = $urandom_range(22, 12);
    slice.heavy = 1;
    slice.pcm_pct = 0;
    return decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0);
  endfunction

  virtual task body();
    ez_job busy[$];
    real rate_min = 1.0e9;
    int error_q = decode_errors ? dec_stream_q : enc_q;
    env.host.setup_queue(enc_q, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(dec_stream_q, 1, 1, 0, 1, 4, 4);

    for (int i = 0; i < 6; i++) begin
      busy.push_back(heavy_job(!decode_errors, i));
      env.post(decode_errors ? enc_q : dec_stream_q, busy[$], 0);
    end
    env.host.write_tail(decode_errors ? enc_q : dec_stream_q);

    for (int i = 0; i < (decode_errors ? 4 : 10); i++) begin
      ez_job bad = decode_errors ? bad_stream(
          i % 2 == 0 ? 0 : (i % 4 == 1 ? 1 : 0), i % 2
      ) : bad_records(
          i % 5, (i / 5) % 2
      );
      if (bad != null) begin
        env.post(error_q, bad);
        errors_posted++;
      end
      env.post(error_q, decode_errors ? env.decode_job(il_slice(1, EZ_SLICE_P, i % 2), 1
               ) : env.encode_job(il_slice(2, EZ_SLICE_B, i % 2), 0));
    end
    for (int flaw = 0; flaw < 7; flaw++) env.post(error_q, bad_descriptor(flaw, decode_errors));
    env.wait_done(max_cycles * 8);

    foreach (busy[i]) begin
      real cycles = env.port_cycles(busy[i]);
      real rate = cycles > 0 ? busy[i].bin_count / cycles : 0.0;
      if (!ok(busy[i])) continue;
      $display("METRIC %s_busy_bins_per_cycle_slice%0d %0.3f", name, i, rate);
      if (rate < rate_min) rate_min = rate;
    end
    $display("METRIC %s_busy_bins_per_cycle_min %0.3f", name, rate_min);
    if (rate_min < (decode_errors ? 2.0 : 1.4))
      ez_log::error($sformatf(
                    "%s: %s bins per cycle %0.3f beside the errors, below %0.1f",
                    name,
                    decode_errors ? "encode" : "decode",
                    rate_min,
                    decode_errors ? 2.0 : 1.4
                    ));
    $display("%s: %0d changed slices and 7 refused descriptors posted", name, errors_posted);
  endtask
endclass

// PROGRESSIVE, MBAFF AND FIELD SLICES INTERLEAVED
// Three queues per path, one for each picture structure, each with a short slice in turn, so
// that every hand-over is between structures. The gap between slices at the coders must stay
// at or below 100 cycles.
class ez_test_interlaced_mix extends ez_test_interlaced;
  function new(ez_env env, string name);
    super.new(env, name);
  endfunction

  function ez_job short_job(int kind, bit decode, bit entropy);
    ez_slice slice;
    if (kind == 0) begin
      slice = small_slice(6);
      slice.width = 6;
      slice.height = 2;
      slice.first_mb = 0;
      slice.mb_count = 6;
      slice.entropy = entropy;
    end else begin
      slice = il_slice(kind, $urandom_range(2), entropy, 3, 4, 0, kind == 1 ? 3 : 6);
    end
    return decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0);
  endfunction

  task measure(string label, ez_job jobs[$]);
    real gaps[$];
    real gap_max = -1.0e9;
    env.coder_gaps(label, jobs, gaps);
    if (gaps.size() == 0) begin
      ez_log::error($sformatf("%s: too few slices to measure a gap", label));
      return;
    end
    foreach (gaps[i]) if (gaps[i] > gap_max) gap_max = gaps[i];
    $display("METRIC %s_gap_cycles_max %0.1f", label, gap_max);
    if (gap_max > 100.0)
      ez_log::error($sformatf("%s: gap between slices of %0.1f cycles, above 100", label, gap_max));
  endtask

  virtual task body();
    int enc_queues[3] = '{0, 1, 2};
    int dec_queues[3] = '{8, 9, 10};
    env.read_latency(40, 60);
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;
    foreach (enc_queues[k]) env.host.setup_queue(enc_queues[k], 0, 0, 0, 1, 4, 4);
    foreach (dec_queues[k]) env.host.setup_queue(dec_queues[k], 1, 1, 0, 1, 4, 4);
    for (int entropy = 0; entropy < 2; entropy++) begin
      ez_job encodes[$];
      ez_job decodes[$];
      for (int round = 0; round < 3; round++)
      for (int kind = 0; kind < 3; kind++) begin
        encodes.push_back(short_job(kind, 0, entropy));
        env.post(enc_queues[kind], encodes[$], 0);
        decodes.push_back(short_job(kind, 1, entropy));
        env.post(dec_queues[kind], decodes[$], 0);
      end
      foreach (enc_queues[k]) env.host.write_tail(enc_queues[k]);
      foreach (dec_queues[k]) env.host.write_tail(dec_queues[k]);
      env.wait_done(max_cycles);
      measure(entropy ? "il_enc_cavlc" : "il_enc_cabac", encodes);
      measure(entropy ? "il_dec_cavlc" : "il_dec_cabac", decodes);
    end
  endtask
endclass

// THROUGHPUT
// Coefficient-heavy MBAFF and field I and P slices at QP 22 and below, measured as the
// progressive ones are, with 10% stall on the output port.
class ez_test_interlaced_perf extends ez_test_perf;
  function new(ez_env env, bit decode);
    super.new(env, decode, 0);
    path = {decode ? "dec" : "enc", "_interlaced"};
  endfunction

  function ez_job heavy_job(int i);
    ez_slice slice = new();
    slice.gen_seed = $urandom;
    slice.width = 11;
    slice.height = 4;
    slice.mbaff = i % 2 == 0;
    slice.field_pic = i % 2 == 1;
    slice.bottom_field = (i / 2) % 2;
    slice.first_mb = 0;
    slice.mb_count = 44;
    slice.qp = $urandom_range(22, 12);
    slice.heavy = 1;
    slice.pcm_pct = 0;
    if (i % 4 >= 2) begin
      slice.slice_type = EZ_SLICE_P;
      slice.init_idc = $urandom_range(2);
      slice.idr = 0;
      slice.nref0 = $urandom_range(3);
    end
    return decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0);
  endfunction

  virtual task body();
    ez_job jobs[$];
    env.read_latency(10, 20);
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;
    env.mem.w_stall_pct = 10;
    env.sink.stall_pct = 10;
    foreach (queues[k]) env.host.setup_queue(queues[k], decode, decode, 0, 1, 4, 4);
    for (int i = 0; i < 8; i++) jobs.push_back(heavy_job(i));
    run_jobs(jobs);
    measure("random", jobs);
    if (rate_count == 0) rate_min = 0.0;
    $display("METRIC %s_bins_per_cycle_min %0.3f", path, rate_min);
    $display("METRIC %s_slice_gap_cycles_max %0.1f", path, gap_max);
    if (rate_min < target)
      ez_log::error($sformatf(
                    "%s bins per cycle %0.3f below the target %0.1f", path, rate_min, target));
    if (gap_max > 100.0)
      ez_log::error($sformatf("%s gap between slices %0.1f cycles above 100", path, gap_max));
  endtask
endclass

// CAVLC THROUGHPUT
// Coefficient-heavy MBAFF and field I and P slices at QP 22 and below, decoded to m_axis and
// encoded from memory one at a time, with 10% stall on m_axis and W. Coefficients per cycle are
// counted at the ports as in cavlc_perf. CAVLC has no rate target, so the rates are not judged.
// CABAC progressive and CAVLC interlaced slices of different queues are then interleaved on both
// paths, and the gap between them must stay at or below 100 cycles.
class ez_test_interlaced_cavlc_perf extends ez_test_interlaced_mix;
  ez_port_probe probe;
  ez_cavlc_test outputs;

  function new(ez_env env, string name);
    super.new(env, name);
    outputs = new(env);
  endfunction

  function ez_slice heavy_slice(int i);
    ez_slice slice = new();
    slice.gen_seed = $urandom;
    slice.entropy = 1;
    slice.width = 11;
    slice.height = 4;
    slice.mbaff = i % 2 == 0;
    slice.field_pic = i % 2 == 1;
    slice.bottom_field = (i / 2) % 2;
    slice.first_mb = 0;
    slice.mb_count = 44;
    slice.qp = $urandom_range(22, 12);
    slice.heavy = 1;
    slice.pcm_pct = 0;
    if (i % 4 >= 2) begin
      slice.slice_type = EZ_SLICE_P;
      slice.idr = 0;
      slice.nref0 = $urandom_range(3);
    end
    return slice;
  endfunction

  // The window runs from the first input beat read to the trailer on m_axis (decode) or to the
  // write of the last output byte (encode), both counted.
  task run_alone(ez_job job, int queue, int coefficients, string shape, ref real rates[$]);
    longint first;
    longint last;
    env.post(queue, job);
    env.wait_done(max_cycles * 2);
    first = probe.first_read(job.in_addr());
    if (job.decode) last = probe.trailer(queue, job.index);
    else last = probe.last_write(job.out_addr() + job.completion[EZ_C_OUT_BYTES+:32] - 1);
    if (!ok(job) || first < 0 || last <= first) begin
      ez_log::error($sformatf("%s: not measured, status %h, first input at cycle %0d, end at %0d",
                              job.name, job.completion[EZ_C_STATUS+:8], first, last));
      return;
    end
    rates.push_back(real'(coefficients) / real'(last - first + 1));
    $display("%s: %s, %0d MBs, %0d coefficients in %0d cycles", job.name, shape, job.mb_count,
             coefficients, last - first + 1);
  endtask

  function void report_rates(string path, real rates[$]);
    real low = 1.0e9;
    real sum = 0.0;
    if (rates.size() == 0) begin
      ez_log::error($sformatf("no CAVLC interlaced %s slice measured", path));
      return;
    end
    foreach (rates[i]) begin
      $display("METRIC il_cavlc_%s_coeffs_per_cycle_slice%0d %0.3f", path, i, rates[i]);
      sum += rates[i];
      if (rates[i] < low) low = rates[i];
    end
    $display("METRIC il_cavlc_%s_coeffs_per_cycle_min %0.3f", path, low);
    $display("METRIC il_cavlc_%s_coeffs_per_cycle_mean %0.3f", path, sum / rates.size());
  endfunction

  virtual task body();
    int enc_queues[4] = '{0, 1, 2, 3};
    int dec_queues[4] = '{8, 9, 10, 11};
    real encode_rates[$];
    real decode_rates[$];
    ez_job encodes[$];
    ez_job decodes[$];
    probe = new(env.mem.vif, env.sink.vif);
    fork
      probe.run();
    join_none
    foreach (enc_queues[k]) env.host.setup_queue(enc_queues[k], 0, 0, 0, 1, 4, 4);
    foreach (dec_queues[k]) env.host.setup_queue(dec_queues[k], 1, 1, 0, 1, 4, 4);

    // THROUGHPUT
    env.read_latency(10, 20);
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;
    env.mem.w_stall_pct = 10;
    env.sink.stall_pct = 10;
    for (int i = 0; i < 8; i++) begin
      ez_slice slice = heavy_slice(i);
      string shape = $sformatf("%s %s QP %0d", slice.mbaff ? "MBAFF" : "field",
                               slice.slice_type == EZ_SLICE_P ? "P" : "I", slice.qp);
      ez_job job;
      int coefficients;
      job = env.decode_job(slice, 1);
      coefficients = ez_model_rec_coeffs(EZ_BUF_DEC);
      run_alone(job, dec_queues[1], coefficients, shape, decode_rates);
      job = env.encode_job(slice, 0);
      coefficients = ez_model_rec_coeffs(EZ_BUF_REC);
      outputs.encodes.push_back(job);
      run_alone(job, enc_queues[0], coefficients, shape, encode_rates);
    end
    report_rates("enc", encode_rates);
    report_rates("dec", decode_rates);
    outputs.check_outputs();

    // BESIDE CABAC PROGRESSIVE SLICES
    // Queues 0 and 2 of a path take CABAC progressive slices, 1 MBAFF and 3 field CAVLC slices.
    env.read_latency(40, 60);
    for (int round = 0; round < 3; round++)
    for (int k = 0; k < 4; k++) begin
      int kind = k % 2 == 0 ? 0 : (k + 1) / 2;
      encodes.push_back(short_job(kind, 0, kind != 0));
      env.post(enc_queues[k], encodes[$], 0);
      decodes.push_back(short_job(kind, 1, kind != 0));
      env.post(dec_queues[k], decodes[$], 0);
    end
    foreach (enc_queues[k]) env.host.write_tail(enc_queues[k]);
    foreach (dec_queues[k]) env.host.write_tail(dec_queues[k]);
    env.wait_done(max_cycles);
    measure("il_enc_cavlc_cabac", encodes);
    measure("il_dec_cavlc_cabac", decodes);
  endtask
endclass

// LIBX264 MBAFF SLICES
// Every MBAFF slice of the fixture lists is decoded by the RTL, to memory and to m_axis, and those
// decoded to memory are encoded again by the RTL and compared with the fixture.
class ez_test_interlaced_fixtures extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    string lists[3] = '{".txt", "_inter.txt", "_cavlc.txt"};
    string manifest = "build/tb/fixtures/manifest.txt";
    string prefixes[$];
    ez_job to_memory[$];
    int count = 0;
    ez_test_dec_fixtures again = new(env, 1);
    void'($value$plusargs("FIXTURES=%s", manifest));
    manifest = manifest.substr(0, manifest.len() - 5);
    env.host.setup_queue(3, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(12, 1, 1, 0, 1, 4, 4);
    foreach (lists[l]) begin
      string found[$];
      env.read_manifest({manifest, lists[l]}, found);
      foreach (found[i]) begin
        ez_model_init();
        if (ez_model_load_params({found[i], ".params"}) == 0 && ez_model_get(EZ_P_MBAFF) == 1)
          prefixes.push_back(found[i]);
      end
    end
    foreach (prefixes[i]) begin
      ez_job job = env.fixture_decode_job(prefixes[i], i % 2);
      if (job == null) continue;
      env.post(i % 2 ? 12 : 3, job);
      count++;
      if (i % 2 == 0) to_memory.push_back(job);
      if (count % 16 == 0) env.wait_done(max_cycles * 4);
    end
    env.wait_done(max_cycles * 4);
    $display("il_fixtures: %0d MBAFF fixture slices decoded", count);
    if (count == 0) ez_log::error("il_fixtures: no MBAFF fixture slice to decode");
    else again.reencode(to_memory);
  endtask
endclass

function automatic ez_test make_interlaced_test(string name, ez_env env);
  ez_test_interlaced shapes;
  ez_test_interlaced_errors errors;
  ez_test_interlaced_mix mix;
  ez_test_interlaced_perf perf;
  ez_test_interlaced_cavlc_perf cavlc_perf;
  ez_test_interlaced_fixtures fixtures;
  case (name)
    "il_enc_errors", "il_dec_errors": begin
      errors = new(env, name);
      return errors;
    end
    "il_interleave": begin
      mix = new(env, name);
      return mix;
    end
    "il_perf_enc", "il_perf_dec": begin
      perf = new(env, name == "il_perf_dec");
      return perf;
    end
    "il_cavlc_perf": begin
      cavlc_perf = new(env, name);
      return cavlc_perf;
    end
    "il_fixtures": begin
      fixtures = new(env);
      return fixtures;
    end
    default: begin
      shapes = new(env, name);
      return shapes;
    end
  endcase
endfunction
