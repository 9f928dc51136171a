// Directed cases of the interlaced error rules, each checked against the specification's outcome.
class ez_test_il_rules extends ez_test_interlaced_errors;
  int enc_stream_q = 1;
  int cases_checked;
  int outcome_errors;

  function new(ez_env env, string name);
    super.new(env, name);
  endfunction

  // RECORD HELPERS
  function int header_of(bit [127:0] records[$], int k);
    int start, stop;
    record_span(records, k, start, stop);
    return start;
  endfunction

  function bit [127:0] skip_header(int address, bit field);
    bit [127:0] header = '0;
    header[EZ_R_TAG+:4] = EZ_TAG_MB;
    header[EZ_R_MB_ADDR+:18] = address;
    header[EZ_R_SKIP] = 1'b1;
    header[EZ_R_FIELD] = field;
    return header;
  endfunction

  // Records of MBs k to k + count - 1 taken out
  function void drop_mbs(ref bit [127:0] records[$], input int k, int count);
    bit [127:0] kept[$];
    int start, stop, last;
    record_span(records, k, start, last);
    record_span(records, k + count - 1, last, stop);
    foreach (records[i]) if (i < start || i >= stop) kept.push_back(records[i]);
    records = kept;
  endfunction

  // Flag of picture pair p, or -1 when the pair is not in the slice
  function int pair_flag(bit [127:0] records[$], ez_slice slice, int pair);
    int k = 2 * (pair - slice.first_mb);
    if (pair < slice.first_mb || k + 1 >= mb_records(records)) return -1;
    return records[header_of(records, k)][EZ_R_FIELD];
  endfunction

  function int inferred_flag(bit [127:0] records[$], ez_slice slice, int pair);
    int left = pair % slice.width != 0 ? pair_flag(records, slice, pair - 1) : -1;
    int above = pair_flag(records, slice, pair - slice.width);
    if (left >= 0) return left;
    if (above >= 0) return above;
    return 0;
  endfunction

  function int trailing_skips(bit [127:0] records[$]);
    int count = mb_records(records);
    int n = 0;
    while (n < count && records[header_of(records, count - 1 - n)][EZ_R_SKIP]) n++;
    return n;
  endfunction

  function int first_of(ez_job job);
    return job.desc[EZ_D_FIRST_MB+:18] << job.desc[EZ_D_MBAFF];
  endfunction

  // MODEL
  function void model_records(ez_slice slice, ref bit [127:0] records[$]);
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    env.read_beats(EZ_BUF_REC, records);
  endfunction

  function bit model_nal(ez_slice slice, bit [127:0] records[$], ref byte unsigned nal[$]);
    env.model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[i]) ez_model_buf_push_beat(EZ_BUF_REC, records[i]);
    if (ez_model_encode() != EZ_ST_OK) return 0;
    env.read_bytes(EZ_BUF_NAL, nal);
    return 1;
  endfunction

  // Decode job for a NAL unit of the slice, with one descriptor parameter changed when param is
  // not negative.
  function ez_job decode_changed(ez_slice slice, byte unsigned nal[$], int param, int value,
                                 string label, bit stream);
    ez_job job = env.new_job({"rule_", label, "_"}, slice, 1, stream);
    env.model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_NAL);
    foreach (nal[i]) ez_model_buf_push_byte(EZ_BUF_NAL, nal[i]);
    if (param >= 0) void'(ez_model_set(param, value));
    env.finish_decode_job(job, slice);
    return job;
  endfunction

  function ez_job encode_case(ez_slice slice, bit [127:0] records[$], string label);
    ez_job job = env.records_encode_job(slice, records, {"rule_", label, "_"});
    job.write_out = 0;
    return job;
  endfunction

  // OUTCOMES
  // The model's outcome against the specification's. A job that stops at err_mb has coded or
  // output exactly the MBs below it, and an OK job all of them up to end_mb.
  function void expect_outcome(ez_job job, bit [7:0] status, int end_mb, int first);
    int err_mb = status == EZ_ST_OK ? 0 : end_mb;
    cases_checked++;
    if (job.status != status || job.err_mb != err_mb || job.mb_count != end_mb - first) begin
      outcome_errors++;
      ez_log::error($sformatf(
                    "%s: the model gives status %h, err_mb %0d, mb_count %0d, the specification %h, %0d, %0d",
                    job.name,
                    job.status,
                    job.err_mb,
                    job.mb_count,
                    status,
                    err_mb,
                    end_mb - first
                    ));
    end
    if (job.decode) expect_trailer(job, status, err_mb, end_mb - first);
  endfunction

  function void expect_trailer(ez_job job, bit [7:0] status, int err_mb, int mb_count);
    bit [127:0] trailer;
    bit [127:0] records[$];
    if (job.expect_records.size() == 0) begin
      ez_log::error($sformatf("%s: the model gives no trailer", job.name));
      return;
    end
    trailer = job.expect_records[$];
    records = job.expect_records[0:job.expect_records.size()-2];
    if (trailer[EZ_R_TAG+:4] != EZ_TAG_TRAILER || trailer[EZ_R_T_STATUS+:8] != status ||
        trailer[EZ_R_T_ERR_MB+:18] != err_mb || trailer[EZ_R_T_MB_COUNT+:18] != mb_count ||
        mb_records(records) != mb_count)
      ez_log::error($sformatf(
                    "%s: the model's trailer %h with %0d MB records, the specification status %h, err_mb %0d, %0d MBs",
                    job.name,
                    trailer,
                    mb_records(records),
                    status,
                    err_mb,
                    mb_count
                    ));
  endfunction

  // The decoded records are those of the source below end_mb, beat for beat, then the trailer.
  function void expect_source(ez_job job, bit [127:0] source[$], int end_mb, int first);
    int keep = source.size();
    if (end_mb - first < mb_records(source)) keep = header_of(source, end_mb - first);
    if (job.out_bytes != 16 * (keep + 1))
      ez_log::error($sformatf("%s: the model writes %0d bytes, the source has %0d below MB %0d and the trailer",
                              job.name, job.out_bytes, 16 * (keep + 1), end_mb));
    if (job.expect_records.size() != keep + 1) begin
      ez_log::error($sformatf("%s: the model decodes %0d beats, the source has %0d below MB %0d",
                              job.name, job.expect_records.size() - 1, keep, end_mb));
      return;
    end
    for (int i = 0; i < keep; i++)
    if (job.expect_records[i] != source[i]) begin
      ez_log::error($sformatf(
                    "%s: the model's decoded beat %0d differs from the source", job.name, i));
      return;
    end
  endfunction

  // ENCODE CASES
  // mb_field_decoding_flag set on one MB of a field picture or a progressive frame.
  function ez_job flag_outside(bit entropy, bit field_pic);
    ez_slice slice = il_slice(2, $urandom_range(2), entropy);
    bit [127:0] records[$];
    ez_job job;
    int k;
    slice.field_pic = field_pic;
    slice.bottom_field = field_pic && slice.bottom_field;
    model_records(slice, records);
    k = $urandom_range(mb_records(records) - 1);
    records[header_of(records, k)][EZ_R_FIELD] = 1'b1;
    job = encode_case(slice, records, field_pic ? "flag_in_field" : "flag_in_frame");
    expect_outcome(job, EZ_ST_ENC_RECORD, slice.first_address() + k, slice.first_address());
    return job;
  endfunction

  // The flag changed on the skipped top of a coded bottom MB, or on the skipped bottom of a coded
  // top MB. The error is at the bottom MB either way.
  function ez_job pair_disagree(bit entropy, bit top_skipped);
    for (int draw = 0; draw < 32; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      int count;
      slice.skip_pct = 50;
      model_records(slice, records);
      count = mb_records(records);
      for (int k = 0; k + 1 < count; k += 2) begin
        int top = header_of(records, k);
        int bottom = header_of(records, k + 1);
        int changed = top_skipped ? top : bottom;
        ez_job job;
        if (records[top][EZ_R_SKIP] != top_skipped || records[bottom][EZ_R_SKIP] == top_skipped)
          continue;
        records[changed][EZ_R_FIELD] = !records[changed][EZ_R_FIELD];
        job = encode_case(slice, records, top_skipped ? "pair_skipped_top" : "pair_skipped_bottom");
        expect_outcome(job, EZ_ST_ENC_RECORD, slice.first_address() + k + 1,
                       slice.first_address());
        return job;
      end
    end
    ez_log::error($sformatf("%s: no pair with one skipped MB", name));
    return null;
  endfunction

  // A skipped pair given the flag that is not inferred, where the inferred flag comes from the
  // left pair (0, the pair above holding the other value), from the pair above (1, with no left
  // pair in the slice and the above flag 1), or from neither (2, the slice's first pair starting
  // mid-row below another pair row).
  function ez_job skipped_pair(bit entropy, int source);
    for (int draw = 0; draw < 64; draw++) begin
      int width = 2 + draw % 4;
      ez_slice slice;
      bit [127:0] records[$];
      int count;
      if (source == 2) slice = il_slice(1, EZ_SLICE_P, entropy, 3, 4, 4, 2);
      else slice = il_slice(1, EZ_SLICE_P, entropy, width, 4, 0, 2 * width);
      slice.skip_pct = 60;
      slice.field_pct = 50;
      model_records(slice, records);
      if (source == 2) begin
        drop_mbs(records, 0, 2);
        records.push_front(skip_header(slice.first_address() + 1, 1'b1));
        records.push_front(skip_header(slice.first_address(), 1'b1));
        return skipped_pair_case(slice, records, 0, "skipped_pair_first");
      end
      count = mb_records(records);
      for (int k = 0; k + 1 < count; k += 2) begin
        int pair = slice.first_mb + k / 2;
        int left = pair % slice.width != 0 ? pair_flag(records, slice, pair - 1) : -1;
        int above = pair_flag(records, slice, pair - slice.width);
        int top = header_of(records, k);
        int bottom = header_of(records, k + 1);
        if (!records[top][EZ_R_SKIP] || !records[bottom][EZ_R_SKIP]) continue;
        if (source == 0 && (left < 0 || above < 0 || left == above)) continue;
        if (source == 1 && (left >= 0 || above != 1)) continue;
        if (records[top][EZ_R_FIELD] != inferred_flag(records, slice, pair)) begin
          ez_log::error($sformatf("%s: the model's skipped pair %0d carries a flag not inferred",
                                  name, pair));
          return null;
        end
        records[top][EZ_R_FIELD] = !records[top][EZ_R_FIELD];
        records[bottom][EZ_R_FIELD] = !records[bottom][EZ_R_FIELD];
        return skipped_pair_case(slice, records, k,
                                 source == 0 ? "skipped_pair_left" : "skipped_pair_above");
      end
    end
    ez_log::error($sformatf("%s: no skipped pair for source %0d", name, source));
    return null;
  endfunction

  function ez_job skipped_pair_case(ez_slice slice, bit [127:0] records[$], int k, string label);
    ez_job job = encode_case(slice, records, label);
    expect_outcome(job, EZ_ST_ENC_RECORD, slice.first_address() + k + 1, slice.first_address());
    return job;
  endfunction

  // First 16x16 MB of the type (P_L0_16x16 0, B_L1_16x16 2) whose field state fits the kind (0 an
  // MBAFF frame MB, 1 an MBAFF field MB, 2 a field picture MB, 3 an MBAFF bottom MB after a
  // skipped top), or -1.
  function int mb_16x16(bit [127:0] records[$], int kind, int mb_type = 0);
    int count = mb_records(records);
    for (int k = 0; k < count; k++) begin
      int header = header_of(records, k);
      bit held = kind != 2 && k % 2 == 1 && records[header_of(records, k - 1)][EZ_R_SKIP];
      if (header + 1 >= records.size()) continue;
      if (records[header][EZ_R_SKIP] || records[header][EZ_R_MB_TYPE+:6] != mb_type) continue;
      if (records[header+1][EZ_R_TAG+:4] != EZ_TAG_INTER) continue;
      if (kind == 3 ? !held : held) continue;
      if (kind < 2 && records[header][EZ_R_FIELD] != kind) continue;
      return k;
    end
    return -1;
  endfunction

  // One ref_idx set to value with refs as num_ref_idx_active_minus1 of its list, in a P_L0_16x16
  // MB (list 0) or a B_L1_16x16 MB (list 1). A value that the syntax does not code (refs 0
  // outside an MBAFF field MB) is ignored, so the slice codes as before.
  function ez_job ref_encode(bit entropy, int kind, int refs, int value, bit list = 0);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(kind == 2 ? 2 : 1, list ? EZ_SLICE_B : EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      byte unsigned unchanged[$];
      int range = kind == 1 ? 2 * refs + 1 : refs;
      int k;
      int header;
      ez_job job;
      if (list) slice.nref1 = refs;
      else slice.nref0 = refs;
      slice.skip_pct = 0;
      slice.intra_pct = 0;
      if (kind < 2) slice.field_pct = 50;
      model_records(slice, records);
      k = mb_16x16(records, kind, list ? 2 : 0);
      if (k < 0) continue;
      if (!model_nal(slice, records, unchanged)) begin
        ez_log::error($sformatf("%s: the model refuses its own slice", name));
        return null;
      end
      header = header_of(records, k);
      records[header+1][(list ? EZ_R_REF_L1 : EZ_R_REF_L0)+:EZ_R_REF_W] = value;
      job = encode_case(slice, records, $sformatf("ref%0d_l%0d_%0d_of_%0d", kind, list, value, refs));
      if (range == 0) begin
        expect_outcome(job, EZ_ST_OK, slice.first_address() + mb_records(records),
                       slice.first_address());
        if (job.expect_bytes != unchanged)
          ez_log::error($sformatf("%s: the model codes the ignored ref_idx", job.name));
      end else begin
        expect_outcome(job, EZ_ST_ENC_RECORD, slice.first_address() + k, slice.first_address());
      end
      return job;
    end
    ez_log::error($sformatf("%s: no P_L0_16x16 MB of kind %0d", name, kind));
    return null;
  endfunction

  // 0 the first record at first_mb_in_slice instead of twice it, 1 a bottom MB with its top's
  // address, 2 a pair left out.
  function ez_job out_of_order(bit entropy, int kind);
    int first = kind == 0 ? $urandom_range(3, 1) : $urandom_range(2);
    ez_slice slice = il_slice(1, $urandom_range(2), entropy, 3, 4, first, 6 - first);
    bit [127:0] records[$];
    int pairs = 6 - first;
    int pair = kind == 1 ? $urandom_range(pairs - 1) : $urandom_range(pairs - 2);
    int err_mb = slice.first_address();
    ez_job job;
    model_records(slice, records);
    case (kind)
      0: records[0][EZ_R_MB_ADDR+:18] = slice.first_mb;
      1: begin
        records[header_of(records, 2 * pair + 1)][EZ_R_MB_ADDR+:18] = err_mb + 2 * pair;
        err_mb += 2 * pair + 1;
      end
      default: begin
        drop_mbs(records, 2 * pair, 2);
        err_mb += 2 * pair;
      end
    endcase
    job = encode_case(slice, records, $sformatf("order%0d", kind));
    expect_outcome(job, EZ_ST_ENC_RECORD, err_mb, slice.first_address());
    return job;
  endfunction

  // A slice that runs to its picture's last MB with one skipped MB (field) or pair (MBAFF) more,
  // at pic_size_in_mbs.
  function ez_job past_end(bit entropy, bit mbaff);
    int width = $urandom_range(4, 1);
    int rows = mbaff ? 4 : 3;
    int units = mbaff ? width * 2 : width * 3;
    int first = $urandom_range(units - 1);
    ez_slice slice = il_slice(mbaff ? 1 : 2, EZ_SLICE_P, entropy, width, rows, first, units - first);
    bit [127:0] records[$];
    ez_job job;
    model_records(slice, records);
    records.push_back(skip_header(slice.pic_size(), 1'b0));
    if (mbaff) records.push_back(skip_header(slice.pic_size() + 1, 1'b0));
    job = encode_case(slice, records, mbaff ? "past_end_mbaff" : "past_end_field");
    expect_outcome(job, EZ_ST_ENC_RECORD, slice.pic_size(), slice.first_address());
    return job;
  endfunction

  // A bottom MB after a skipped top with an mb_type out of range for P (0), or the slice's records
  // ending inside such a bottom MB (1). The skipped top is coded and counted either way.
  function ez_job bad_bottom(bit entropy, int kind);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      int count, top, bottom, stop;
      ez_job job;
      slice.skip_pct = 40;
      slice.intra_pct = 0;
      model_records(slice, records);
      count = mb_records(records);
      record_span(records, count - 2, top, stop);
      record_span(records, count - 1, bottom, stop);
      if (!records[top][EZ_R_SKIP] || records[bottom][EZ_R_SKIP] || stop - bottom < 2) continue;
      if (kind == 0) records[bottom][EZ_R_MB_TYPE+:6] = $urandom_range(63, 31);
      else records = records[0:bottom+$urandom_range(stop - bottom - 2)];
      job = encode_case(slice, records, kind == 0 ? "bottom_mb_type" : "bottom_short");
      expect_outcome(job, kind == 0 ? EZ_ST_ENC_RECORD : EZ_ST_ENC_SHORT,
                     slice.first_address() + count - 1, slice.first_address());
      return job;
    end
    ez_log::error($sformatf("%s: no slice ending in a skipped top and a coded bottom MB", name));
    return null;
  endfunction

  // A CABAC MBAFF P slice with one reference whose frame P_L0_16x16 top MB carries ref_idx_l0 1,
  // which the syntax does not code, with a field pair to its right whose top MB codes its
  // ref_idx_l0 and has that MB as neighbor A. The slice must code as with ref_idx_l0 0.
  function ez_job ignored_ref_neighbor();
    for (int draw = 0; draw < 256; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, 0, $urandom_range(6, 2), 2, 0, -1);
      bit [127:0] records[$];
      byte unsigned unchanged[$];
      int count;
      slice.mb_count = slice.pic_size();
      slice.nref0 = 0;
      slice.skip_pct = 0;
      slice.intra_pct = 0;
      slice.field_pct = 50;
      model_records(slice, records);
      count = mb_records(records);
      for (int k = 0; k + 2 < count; k += 2) begin
        int left = header_of(records, k);
        int right = header_of(records, k + 2);
        ez_job job;
        if ((k / 2 + 1) % slice.width == 0) continue;
        if (records[left][EZ_R_FIELD] || records[left][EZ_R_MB_TYPE+:6] != 0) continue;
        if (!records[right][EZ_R_FIELD] || records[right][EZ_R_MB_TYPE+:6] != 0) continue;
        if (!model_nal(slice, records, unchanged)) break;
        records[left+1][EZ_R_REF_L0+:EZ_R_REF_W] = 1;
        job = encode_case(slice, records, "ref_ignored_beside_field");
        expect_outcome(job, EZ_ST_OK, mb_records(records), 0);
        if (job.expect_bytes != unchanged)
          ez_log::error($sformatf("%s: the model codes the ignored ref_idx", job.name));
        return job;
      end
    end
    ez_log::error($sformatf("%s: no frame P_L0_16x16 top MB beside a field one", name));
    return null;
  endfunction

  // The existing changes of il_enc_errors, with the MB count checked as well
  function ez_job changed_records(int kind, bit entropy);
    ez_job job = bad_records(kind, entropy);
    if (job != null) expect_outcome(job, EZ_ST_ENC_RECORD, job.err_mb, first_of(job));
    return job;
  endfunction

  // Field B slices with 32 references in both lists, which only a field slice may have
  function ez_job many_refs(bit entropy, bit decode);
    ez_slice slice = il_slice(2, EZ_SLICE_B, entropy);
    ez_job job;
    slice.nref0 = 31;
    slice.nref1 = 31;
    job = decode ? env.decode_job(slice, entropy) : env.encode_job(slice, 0);
    job.write_out = 0;
    job.name = {job.name, "_32_refs"};
    expect_outcome(job, EZ_ST_OK, slice.first_address() + slice.mb_count, slice.first_address());
    return job;
  endfunction

  function void encode_cases(ref ez_job cases[$]);
    if (name == "il_rules_faults") begin
      for (int i = 0; i < 2; i++) cases.push_back(ignored_ref_neighbor());
      return;
    end
    for (int entropy = 0; entropy < 2; entropy++) begin
      cases.push_back(flag_outside(entropy, 1));
      cases.push_back(flag_outside(entropy, 0));
      cases.push_back(pair_disagree(entropy, 1));
      cases.push_back(pair_disagree(entropy, 0));
      for (int source = 0; source < 3; source++) cases.push_back(skipped_pair(entropy, source));
      cases.push_back(ref_encode(entropy, 0, 1, 2));
      cases.push_back(ref_encode(entropy, 1, 1, 4));
      cases.push_back(ref_encode(entropy, 2, 2, 3));
      cases.push_back(ref_encode(entropy, 0, 0, 1));
      cases.push_back(ref_encode(entropy, 1, 0, 2));
      cases.push_back(ref_encode(entropy, 2, 0, 1));
      cases.push_back(ref_encode(entropy, 1, 1, 4, 1));
      cases.push_back(ref_encode(entropy, 0, 0, 1, 1));
      cases.push_back(bad_bottom(entropy, 0));
      cases.push_back(bad_bottom(entropy, 1));
      for (int kind = 1; kind < 5; kind++) cases.push_back(changed_records(kind, entropy));
      for (int kind = 0; kind < 3; kind++) cases.push_back(out_of_order(entropy, kind));
      cases.push_back(past_end(entropy, 0));
      cases.push_back(past_end(entropy, 1));
      cases.push_back(many_refs(entropy, 0));
    end
  endfunction

  // DECODE CASES
  // A ref_idx_l0 one above the MB's range, coded with 7 references and decoded with 4 (headers of
  // the same length). Kind as for l0_16x16, and for kind 3 the held top is dropped. An earlier
  // P_L0_16x16 MB takes the top of its range, which must pass.
  function ez_job ref_decode(bit entropy, int kind, bit stream);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(kind == 2 ? 2 : 1, EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      byte unsigned nal[$];
      int k, header, err_mb;
      ez_job job;
      slice.nref0 = 3;
      slice.intra_pct = 0;
      slice.skip_pct = kind == 3 ? 50 : 0;
      if (kind != 2) slice.field_pct = 50;
      model_records(slice, records);
      k = mb_16x16(records, kind);
      if (k < 0) continue;
      header = header_of(records, k);
      records[header+1][EZ_R_REF_L0+:EZ_R_REF_W] = slice.mbaff && records[header][EZ_R_FIELD] ? 8 : 4;
      for (int j = 0; j < k; j++) begin
        int other = header_of(records, j);
        if (records[other][EZ_R_SKIP] || records[other][EZ_R_MB_TYPE+:6] != 0 ||
            records[other+1][EZ_R_TAG+:4] != EZ_TAG_INTER)
          continue;
        records[other+1][EZ_R_REF_L0+:EZ_R_REF_W] = slice.mbaff && records[other][EZ_R_FIELD] ? 7 : 3;
        break;
      end
      slice.nref0 = 6;
      if (!model_nal(slice, records, nal)) begin
        ez_log::error($sformatf("%s: the model refuses a slice with 7 references", name));
        return null;
      end
      job = decode_changed(slice, nal, EZ_P_NREF0, 3, $sformatf("ref_above%0d", kind), stream);
      err_mb = slice.first_address() + (kind == 3 ? k - 1 : k);
      expect_outcome(job, EZ_ST_DEC_SYNTAX, err_mb, slice.first_address());
      expect_source(job, records, err_mb, slice.first_address());
      return job;
    end
    ez_log::error($sformatf("%s: no P_L0_16x16 MB of kind %0d to decode", name, kind));
    return null;
  endfunction

  // A skipped top MB whose pair's flag, coded in the bottom MB, is not the inferred one. The
  // held record leaves with the coded flag.
  function ez_job release_held(bit entropy, bit stream);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      int count;
      slice.skip_pct = 50;
      slice.field_pct = 50;
      model_records(slice, records);
      count = mb_records(records);
      for (int k = 0; k + 1 < count; k += 2) begin
        int top = header_of(records, k);
        int bottom = header_of(records, k + 1);
        int pair = slice.first_mb + k / 2;
        ez_job job;
        if (!records[top][EZ_R_SKIP] || records[bottom][EZ_R_SKIP]) continue;
        if (records[top][EZ_R_FIELD] == inferred_flag(records, slice, pair)) continue;
        job = env.decode_job(slice, stream);
        job.name = {job.name, "_release"};
        expect_outcome(job, EZ_ST_OK, slice.first_address() + count, slice.first_address());
        expect_source(job, records, slice.first_address() + count, slice.first_address());
        return job;
      end
    end
    ez_log::error($sformatf("%s: no skipped top with a coded flag other than the inferred", name));
    return null;
  endfunction

  // Longest cut of the NAL unit at which the model gives DEC_TRUNC at err_mb, or -1
  function int cut_at(ez_slice slice, byte unsigned nal[$], int err_mb);
    env.model_setup(slice);
    void'(ez_model_write_header());
    for (int keep = nal.size() - 1; keep > ez_model_get(EZ_P_HDR_BITS) / 8 + 5; keep--) begin
      int status;
      ez_model_buf_clear(EZ_BUF_NAL);
      for (int i = 0; i < keep; i++) ez_model_buf_push_byte(EZ_BUF_NAL, nal[i]);
      status = ez_model_decode();
      if (status == EZ_ST_OK) continue;
      if (ez_model_get(EZ_RES_ERR_MB) < err_mb) return -1;
      if (status == EZ_ST_DEC_TRUNC && ez_model_get(EZ_RES_ERR_MB) == err_mb) return keep;
    end
    return -1;
  endfunction

  // A NAL unit cut inside the last pair's coded bottom MB after a skipped top (0) or a coded top
  // (1), or inside the last MB of a field picture (2).
  function ez_job cut_case(bit entropy, int kind, bit stream);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice;
      bit [127:0] records[$];
      byte unsigned nal[$];
      int count, keep, err_mb;
      ez_job job;
      if (kind == 2) begin
        slice = il_slice(2, $urandom_range(2), entropy);
        slice.mb_count = slice.pic_size() - slice.first_mb;
      end else begin
        slice = il_slice(1, EZ_SLICE_P, entropy);
        slice.skip_pct = 50;
      end
      model_records(slice, records);
      count = mb_records(records);
      if (kind < 2 && (records[header_of(records, count - 2)][EZ_R_SKIP] != (kind == 0) ||
                       records[header_of(records, count - 1)][EZ_R_SKIP]))
        continue;
      if (!model_nal(slice, records, nal)) continue;
      err_mb = slice.first_address() + count - (kind == 0 ? 2 : 1);
      keep = cut_at(slice, nal, err_mb);
      if (keep < 0) continue;
      nal = nal[0:keep-1];
      job = decode_changed(slice, nal, -1, 0, $sformatf("cut%0d", kind), stream);
      expect_outcome(job, EZ_ST_DEC_TRUNC, err_mb, slice.first_address());
      expect_source(job, records, err_mb, slice.first_address());
      return job;
    end
    ez_log::error($sformatf("%s: no cut for case %0d", name, kind));
    return null;
  endfunction

  // A slice that runs to the end of its picture, decoded with one MB row (field, 0 and 1) or one
  // pair row (MBAFF, 2 and 3) fewer. In cases 0 and 3 the MBs on both sides of the new end are
  // skipped, so a skip run crosses it (in MBAFF after a held top), and in case 1 the last MB
  // below it is coded.
  function ez_job overrun_case(bit entropy, int kind, bit stream);
    for (int draw = 0; draw < 64; draw++) begin
      bit mbaff = kind >= 2;
      int width = $urandom_range(4, 1);
      int units = mbaff ? 2 * width : 3 * width;
      int first = $urandom_range(width - 1);
      ez_slice slice = il_slice(mbaff ? 1 : 2, EZ_SLICE_P, entropy, width, mbaff ? 4 : 3, first,
                                units - first);
      bit [127:0] records[$];
      byte unsigned nal[$];
      int size = slice.pic_size() - (mbaff ? 2 : 1) * width;
      int k = size - slice.first_address();
      bit crossing;
      ez_job job;
      slice.skip_pct = kind == 0 || kind == 3 ? 70 : 30;
      model_records(slice, records);
      crossing = records[header_of(records, k - 1)][EZ_R_SKIP] && records[header_of(records, k)][EZ_R_SKIP];
      if (kind == 3) crossing = crossing && records[header_of(records, k - 2)][EZ_R_SKIP];
      if ((kind == 0 || kind == 3) && !crossing) continue;
      if (kind == 1 && records[header_of(records, k - 1)][EZ_R_SKIP]) continue;
      if (!model_nal(slice, records, nal)) continue;
      job = decode_changed(slice, nal, EZ_P_PIC_SIZE, size, $sformatf("overrun%0d", kind), stream);
      expect_outcome(job, EZ_ST_DEC_OVERRUN, size, slice.first_address());
      expect_source(job, records, size, slice.first_address());
      return job;
    end
    ez_log::error($sformatf("%s: no slice for overrun case %0d", name, kind));
    return null;
  endfunction

  // Records to memory whose out_cap ends at a pair with a skipped top and a coded bottom MB,
  // leaving room for the trailer and the MBs below the pair (0) or also for the top record (1).
  // The job fails in the bottom MB either way, so the held top is dropped.
  function ez_job out_overflow(bit entropy, int kind);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, entropy);
      bit [127:0] records[$];
      int count;
      slice.skip_pct = 50;
      model_records(slice, records);
      count = mb_records(records);
      for (int k = 0; k + 1 < count; k += 2) begin
        int top = header_of(records, k);
        int err_mb = slice.first_address() + k;
        ez_job job;
        if (!records[top][EZ_R_SKIP] || records[header_of(records, k + 1)][EZ_R_SKIP]) continue;
        slice.out_cap = 16 * (top + 1 + kind);
        job = env.decode_job(slice, 0);
        job.name = $sformatf("%s_out_overflow%0d", job.name, kind);
        expect_outcome(job, EZ_ST_DEC_OUT_OVERFLOW, err_mb, slice.first_address());
        expect_source(job, records, err_mb, slice.first_address());
        return job;
      end
    end
    ez_log::error($sformatf("%s: no skipped top with a coded bottom MB for out_cap", name));
    return null;
  endfunction

  function void ue_bits(int value, ref bit bits[$]);
    int code = value + 1;
    int length = $clog2(code + 1);
    bits.delete();
    for (int i = 1; i < length; i++) bits.push_back(1'b0);
    for (int i = length - 1; i >= 0; i--) bits.push_back(code[i]);
  endfunction

  // A CAVLC MBAFF P slice ending in a skipped pair, whose last mb_skip_run is made one shorter so
  // that the data ends after the skipped top. The held top is dropped.
  function ez_job run_after_top(bit stream);
    for (int draw = 0; draw < 64; draw++) begin
      ez_slice slice = il_slice(1, EZ_SLICE_P, 1);
      bit [127:0] records[$];
      byte unsigned nal[$];
      byte unsigned rbsp[$];
      bit bits[$];
      bit code[$];
      bit shorter[$];
      int count, run, last, prefix, err_mb;
      bit same = 1;
      ez_job job;
      slice.skip_pct = 70;
      model_records(slice, records);
      count = mb_records(records);
      run = trailing_skips(records);
      if (run < 2 || !model_nal(slice, records, nal)) continue;
      env.nal_to_rbsp(nal, rbsp);
      foreach (rbsp[i]) for (int b = 7; b >= 0; b--) bits.push_back(rbsp[i][b]);
      last = bits.size() - 1;
      while (last > 0 && !bits[last]) last--;
      ue_bits(run, code);
      ue_bits(run - 1, shorter);
      if (last < code.size()) continue;
      foreach (code[i]) if (bits[last-code.size()+i] != code[i]) same = 0;
      if (!same) begin
        ez_log::error($sformatf("%s: the model's CAVLC slice does not end in mb_skip_run %0d",
                                name, run));
        return null;
      end
      bits = bits[0:last-code.size()-1];
      foreach (shorter[i]) bits.push_back(shorter[i]);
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
      job = decode_changed(slice, nal, -1, 0, "run_after_top", stream);
      err_mb = slice.first_address() + count - 2;
      expect_outcome(job, EZ_ST_DEC_SYNTAX, err_mb, slice.first_address());
      expect_source(job, records, err_mb, slice.first_address());
      return job;
    end
    ez_log::error($sformatf("%s: no CAVLC slice ending in a skipped pair", name));
    return null;
  endfunction

  // The CAVLC cut after a coded top of il_dec_errors, with the MB count and records checked too
  function ez_job cut_after_coded_top();
    ez_job job = bad_stream(1, 1);
    if (job != null) expect_outcome(job, EZ_ST_DEC_SYNTAX, job.err_mb, first_of(job));
    return job;
  endfunction

  function void decode_cases(ref ez_job cases[$]);
    if (name == "il_rules_faults") return;
    for (int entropy = 0; entropy < 2; entropy++) begin
      for (int kind = 0; kind < 4; kind++) cases.push_back(ref_decode(entropy, kind, kind % 2));
      cases.push_back(release_held(entropy, entropy));
      for (int kind = 0; kind < 3; kind++) cases.push_back(cut_case(entropy, kind, !entropy));
      for (int kind = 0; kind < 4; kind++) cases.push_back(overrun_case(entropy, kind, kind % 2));
      for (int kind = 0; kind < 2; kind++) cases.push_back(out_overflow(entropy, kind));
      cases.push_back(many_refs(entropy, 1));
    end
    cases.push_back(run_after_top(1));
    cases.push_back(run_after_top(0));
    cases.push_back(cut_after_coded_top());
  endfunction

  // DESCRIPTORS
  // The seven refusals of il_enc_errors in both entropy modes, then 7 an MBAFF picture size that
  // is no multiple of its width, 8 and 9 num_ref_idx_l0 and l1_active_minus1 of exactly 16 in an
  // MBAFF and a progressive frame slice.
  function ez_job refused(int flaw, bit decode, bit entropy);
    ez_job job = bad_descriptor(flaw < 7 ? flaw : flaw == 7 ? 1 : flaw - 3, decode);
    int width = job.desc[EZ_D_WIDTH+:10];
    case (flaw)
      7: job.desc[EZ_D_PIC_SIZE+:18] = job.desc[EZ_D_PIC_SIZE+:18] - width + 1;
      8: begin
        job.desc[EZ_D_NREF0+:5] = 16;
        job.desc[EZ_D_NREF1+:5] = 0;
      end
      9: begin
        job.desc[EZ_D_NREF0+:5] = 0;
        job.desc[EZ_D_NREF1+:5] = 16;
      end
      default: ;
    endcase
    job.desc[EZ_D_ENTROPY] = entropy;
    job.name = $sformatf("%s_flaw%0d_%s", job.name, flaw, entropy ? "cavlc" : "cabac");
    void'(ez_model_set_desc(job.desc));
    if (ez_model_desc_check(decode, job.desc[EZ_D_IN_LEN+:32], 0) != EZ_ST_DESC_ERR)
      ez_log::error($sformatf("%s: the model passes a descriptor the specification refuses",
                              job.name));
    cases_checked++;
    return job;
  endfunction

  // RUN
  // Each path takes its cases, each followed by a legal slice, while the other path codes heavy
  // slices whose throughput must keep its target.
  task run_path(bit decode);
    ez_job busy[$];
    ez_job cases[$];
    real rate_min = 1.0e9;
    int other_q = decode ? enc_q : dec_stream_q;
    for (int i = 0; i < 6; i++) begin
      busy.push_back(heavy_job(!decode, i));
      env.post(other_q, busy[$], 0);
    end
    env.host.write_tail(other_q);

    if (decode) decode_cases(cases);
    else encode_cases(cases);
    for (int flaw = 0; flaw < 10 && name == "il_rules"; flaw++)
    for (int entropy = 0; entropy < 2; entropy++) cases.push_back(refused(flaw, decode, entropy));
    foreach (cases[i]) begin
      ez_job legal;
      int q;
      if (cases[i] == null) continue;
      if (!decode && i % 2 == 1 && cases[i].status != EZ_ST_DESC_ERR) cases[i].stream = 1;
      q = cases[i].decode ? (cases[i].stream ? dec_stream_q : dec_memory_q) :
          cases[i].stream ? enc_stream_q : enc_q;
      $display("%s case %s on queue %0d: status %h, err_mb %0d, mb_count %0d", name, cases[i].name,
               q, cases[i].status, cases[i].err_mb, cases[i].mb_count);
      env.post(q, cases[i]);
      errors_posted++;
      legal = decode ? env.decode_job(il_slice(1 + i % 2, EZ_SLICE_P, i % 2), cases[i].stream) :
          env.encode_job(il_slice(2 - i % 2, EZ_SLICE_B, i % 2), cases[i].stream);
      legal.write_out = 0;
      env.post(q, legal);
    end
    env.wait_done(max_cycles * 8);

    foreach (busy[i]) begin
      real cycles = env.port_cycles(busy[i]);
      real rate = cycles > 0 ? busy[i].bin_count / cycles : 0.0;
      if (!ok(busy[i])) continue;
      if (rate < rate_min) rate_min = rate;
    end
    $display("METRIC %s_%s_busy_bins_per_cycle_min %0.3f", name, decode ? "dec" : "enc", rate_min);
    if (rate_min < (decode ? 2.0 : 1.4))
      ez_log::error($sformatf(
                    "%s: %s bins per cycle %0.3f beside the %s cases, below %0.1f",
                    name,
                    decode ? "encode" : "decode",
                    rate_min,
                    decode ? "decode" : "encode",
                    decode ? 2.0 : 1.4
                    ));
  endtask

  virtual task body();
    setup_queues();
    env.host.setup_queue(enc_stream_q, 0, 1, 0, 1, 4, 4);
    run_path(0);
    run_path(1);
    $display("%s: %0d cases posted, %0d outcomes checked against the specification, %0d differ",
             name, errors_posted, cases_checked, outcome_errors);
  endtask
endclass

function automatic ez_test make_il_rules_test(string name, ez_env env);
  ez_test_il_rules rules = new(env, name);
  return rules;
endfunction
