// Random records whose uncoded fields carry random values, encoded against the model's clean slice.
class ez_test_uncoded extends ez_test_interlaced;
  int enc_stream_q = 1;
  int filled[string];
  int slices_posted;
  int slices_invalid;
  int slices_clean;
  int loops_clean;
  bit skip_frame_refs = $test$plusargs("NO_FRAME_REF");
  int only_class = -1;  // +FILL_CLASS, that kind filled alone
  bit out_of_range = $test$plusargs("FILL_OUT_OF_RANGE");
  int mb_type_max;
  int filling_mb;
  string fills_of_mb[int];
  int invalid_by[string];  // invalid slices by the cause at their first invalid MB

  // B mb_type 4 to 21 by (mb_type - 4) / 2, and sub_mb_type, as 1 L0, 2 L1, 3 Bi
  int b_part_pred[9][2] = '{'{1, 1}, '{2, 2}, '{1, 2}, '{2, 1}, '{1, 3}, '{2, 3}, '{3, 1}, '{3, 2},
                            '{3, 3}};
  int b_sub_pred[13] = '{0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
  int b_sub_parts[13] = '{4, 1, 1, 1, 2, 2, 2, 2, 2, 2, 4, 4, 4};
  int p_sub_parts[4] = '{1, 2, 2, 4};

  string classes[$] = '{
      "mb_type of a skipped MB",
      "coded_block_pattern of a skipped MB",
      "coded_block_pattern of I_16x16 and I_PCM",
      "chroma coded_block_pattern in 4:0:0",
      "mb_qp_delta",
      "intra_chroma_pred_mode",
      "pcm_alignment_bits of a non-PCM MB",
      "pcm_alignment_bits past the coded count",
      "intra modes 4 to 15 of an 8x8 MB",
      "rem_intra_pred_mode after a flag of 1",
      "sub_mb_type of a non-8x8 MB",
      "ref_idx of a partition not present",
      "ref_idx of a list not predicted",
      "ref_idx of B_Direct_8x8 or P_8x8ref0",
      "ref_idx with one reference, progressive or field picture",
      "ref_idx with one reference, MBAFF frame MB",
      "unused mvd pairs",
      "unused level lanes"
  };

  string causes[$] = '{
      "mb_type of a skipped MB above the range",
      "mb_type 4 of a skipped MB in a CABAC P slice",
      "mb_qp_delta of a skipped MB",
      "mb_qp_delta of a coded MB"
  };

  function new(ez_env env, string name);
    super.new(env, name);
    foreach (classes[i]) filled[classes[i]] = 0;
    foreach (causes[i]) invalid_by[causes[i]] = 0;
    void'($value$plusargs("FILL_CLASS=%d", only_class));
  endfunction

  // FILLING
  // A nonzero value in [low, high] other than avoid, or over the whole field when high is below low
  function bit [127:0] fill(bit [127:0] beat, int lo, int width, string what, int low = 1,
                            int high = 0, int avoid = 0);
    longint unsigned top = (64'd1 << width) - 1;
    int unsigned value = $urandom_range(top, 1);
    if (high >= low)
      do value = low + $urandom_range(high - low); while (value == 0 || value == avoid);
    if (only_class >= 0 && classes[only_class] != what) return beat;
    if (skip_frame_refs && what == "ref_idx with one reference, MBAFF frame MB") return beat;
    for (int b = 0; b < width; b++) beat[lo+b] = value[b];
    filled[what]++;
    fills_of_mb[filling_mb] = {fills_of_mb[filling_mb], $sformatf(", %s %0h at bit %0d", what,
                                                                  value & top, lo)};
    return beat;
  endfunction

  function int ones(bit [63:0] value);
    int count = 0;
    for (int b = 0; b < 64; b++) count += value[b];
    return count;
  endfunction

  // pcm_alignment_zero_bit values that the model writes for the PCM MB whose header is at h: the
  // slice coded with all seven bits clear and with all seven set differs in exactly those bits.
  function int pcm_coded_bits(ez_slice slice, bit [127:0] records[$], int h);
    byte unsigned nal[2][$];
    byte unsigned rbsp[2][$];
    int count = 0;
    for (int value = 0; value < 2; value++) begin
      bit [63:0] estimate;
      int bin_count;
      records[h][EZ_R_PCM_ALIGN+:7] = value ? 7'h7f : 7'h00;
      if (!model_code(slice, records, nal[value], estimate, bin_count)) return -1;
      env.nal_to_rbsp(nal[value], rbsp[value]);
    end
    if (rbsp[0].size() != rbsp[1].size()) return -1;
    for (int i = 0; i < rbsp[0].size(); i++) count += ones(64'(rbsp[0][i] ^ rbsp[1][i]));
    return count;
  endfunction

  // Every field of MB record [h, stop) that the syntax does not code gets a random nonzero value.
  // mb_addr, mb_skip_flag, transform_size_8x8_flag, mb_field_decoding_flag, block_count, tags,
  // significance maps and the reserved bits keep their values, because the record rules check
  // them or the framing depends on them.
  function void fill_mb(ez_slice slice, bit [127:0] clean[$], ref bit [127:0] records[$],
                        input int h, int stop);
    bit [127:0] header = records[h];
    int mb_type = header[EZ_R_MB_TYPE+:6];
    bit field = slice.mbaff && header[EZ_R_FIELD];
    bit cabac_p = slice.slice_type == EZ_SLICE_P && !slice.entropy;
    bit intra, i_nxn, i16, pcm;
    int itype = 0;
    int cbp_luma, cbp_chroma;
    int range[2];
    int p = h + 1;

    filling_mb = header[EZ_R_MB_ADDR+:18];
    fills_of_mb[filling_mb] = "";
    mb_type_max = slice.slice_type == EZ_SLICE_P ? 30 : 48;
    range[0] = field ? 2 * slice.nref0 + 1 : slice.nref0;
    range[1] = field ? 2 * slice.nref1 + 1 : slice.nref1;

    // Skipped MB
    // The in-range draw leaves out mb_type 4, which is out of range in CABAC P slices. With
    // +FILL_OUT_OF_RANGE one field may break its range: 0 mb_type above the slice type's range,
    // 1 mb_type 4, 2 mb_qp_delta over the whole field.
    if (header[EZ_R_SKIP]) begin
      int broken = out_of_range ? $urandom_range(2) : -1;
      if (broken == 1)
        header = fill(header, EZ_R_MB_TYPE, 6, "mb_type of a skipped MB", 4, 4);
      else if (broken == 0)
        header = fill(header, EZ_R_MB_TYPE, 6, "mb_type of a skipped MB", mb_type_max + 1, 63);
      else
        header = fill(header, EZ_R_MB_TYPE, 6, "mb_type of a skipped MB", 1, mb_type_max,
                      cabac_p ? 4 : 0);
      header = fill(header, EZ_R_CBP, 6, "coded_block_pattern of a skipped MB");
      header = fill(header, EZ_R_QP_DELTA, 7, "mb_qp_delta", -26, broken == 2 ? -27 : 25);
      header = fill(header, EZ_R_CHROMA_PRED, 2, "intra_chroma_pred_mode");
      header = fill(header, EZ_R_PCM_ALIGN, 7, "pcm_alignment_bits of a non-PCM MB");
      records[h] = header;
      if (stop != h + 1) ez_log::error($sformatf("%s: skipped MB at beat %0d has %0d beats", name, h, stop - h));
      return;
    end

    // MB type
    case (slice.slice_type)
      EZ_SLICE_I: begin
        intra = 1;
        itype = mb_type;
      end
      EZ_SLICE_P: begin
        intra = mb_type >= 5;
        itype = mb_type - 5;
      end
      default: begin
        intra = mb_type >= 23;
        itype = mb_type - 23;
      end
    endcase
    i_nxn = intra && itype == 0;
    i16 = intra && itype >= 1 && itype <= 24;
    pcm = intra && itype == 25;
    cbp_luma = i16 ? (itype >= 13 ? 15 : 0) : header[EZ_R_CBP+:4];
    cbp_chroma = i16 ? ((itype - 1) / 4) % 3 : header[EZ_R_CBP+4+:2];

    // Header beat
    if (i16 || pcm) header = fill(header, EZ_R_CBP, 6, "coded_block_pattern of I_16x16 and I_PCM");
    else if (!slice.chroma) header = fill(header, EZ_R_CBP + 4, 2, "chroma coded_block_pattern in 4:0:0");
    if (pcm || !(i16 || cbp_luma != 0 || cbp_chroma != 0))
      header = fill(header, EZ_R_QP_DELTA, 7, "mb_qp_delta", -26, out_of_range ? -27 : 25);
    if (!intra || pcm || !slice.chroma)
      header = fill(header, EZ_R_CHROMA_PRED, 2, "intra_chroma_pred_mode");
    if (!pcm) begin
      header = fill(header, EZ_R_PCM_ALIGN, 7, "pcm_alignment_bits of a non-PCM MB");
    end else begin
      int coded = pcm_coded_bits(slice, clean, h);
      if (coded < 0 || coded > 7)
        ez_log::error($sformatf("%s: no alignment count found for the PCM MB at beat %0d", name, h));
      else if (coded < 7)
        header = fill(header, EZ_R_PCM_ALIGN, 7 - coded, "pcm_alignment_bits past the coded count");
    end
    records[h] = header;

    // Intra beat
    if (i_nxn) begin
      bit [127:0] beat = records[p];
      int blocks = header[EZ_R_T8X8] ? 4 : 16;
      for (int i = 0; i < 16; i++)
      if (i >= blocks) beat = fill(beat, 4 * i, 4, "intra modes 4 to 15 of an 8x8 MB");
      else if (beat[4*i+3]) beat = fill(beat, 4 * i, 3, "rem_intra_pred_mode after a flag of 1");
      records[p++] = beat;
    end

    // Inter beat and MVD beats
    if (!intra && !(slice.slice_type == EZ_SLICE_B && mb_type == 0)) begin
      bit [127:0] beat = records[p];
      bit p8x8 = slice.slice_type == EZ_SLICE_P ? mb_type >= 3 : mb_type == 22;
      bit ref0 = slice.slice_type == EZ_SLICE_P && mb_type == 4;
      int parts = p8x8 ? 4 : slice.slice_type == EZ_SLICE_P ? (mb_type == 0 ? 1 : 2) : mb_type <= 3 ? 1 : 2;
      int pairs = 0;
      if (!p8x8) beat = fill(beat, EZ_R_SUB_TYPE, 16, "sub_mb_type of a non-8x8 MB");
      for (int i = 0; i < 4; i++) begin
        int sub = beat[EZ_R_SUB_TYPE+4*i+:4];
        bit direct = p8x8 && slice.slice_type == EZ_SLICE_B && sub == 0;
        int pred = 0;
        int sub_parts = 1;
        if (i < parts) begin
          if (slice.slice_type == EZ_SLICE_P) begin
            pred = 1;
            if (p8x8) sub_parts = p_sub_parts[sub%4];
          end else if (p8x8) begin
            pred = b_sub_pred[sub%13];
            sub_parts = b_sub_parts[sub%13];
          end else begin
            pred = mb_type <= 3 ? mb_type : b_part_pred[(mb_type-4)/2][i];
          end
        end
        for (int list = 0; list < 2; list++) begin
          int lo = (list ? EZ_R_REF_L1 : EZ_R_REF_L0) + EZ_R_REF_W * i;
          if (i < parts && pred[list] && !direct) pairs += sub_parts;
          if (i >= parts) beat = fill(beat, lo, EZ_R_REF_W, "ref_idx of a partition not present");
          else if (!pred[list]) beat = fill(beat, lo, EZ_R_REF_W, "ref_idx of a list not predicted");
          else if (direct || ref0) beat = fill(beat, lo, EZ_R_REF_W, "ref_idx of B_Direct_8x8 or P_8x8ref0");
          else if (range[list] == 0 && slice.mbaff)
            beat = fill(beat, lo, EZ_R_REF_W, "ref_idx with one reference, MBAFF frame MB");
          else if (range[list] == 0)
            beat = fill(beat, lo, EZ_R_REF_W, "ref_idx with one reference, progressive or field picture");
        end
      end
      records[p++] = beat;
      for (int first = 0; first < pairs; first += 4) begin
        beat = records[p];
        for (int k = pairs - first; k < 4; k++) beat = fill(beat, 32 * k, 32, "unused mvd pairs");
        records[p++] = beat;
      end
    end

    // PCM samples, or block beats and level beats
    if (pcm) begin
      p += slice.chroma ? 24 : 16;
    end else begin
      for (int b = 0; b < header[EZ_R_BLOCKS+:6]; b++) begin
        int count = ones(records[p][EZ_R_SIGMAP+:64]);
        p++;
        for (int first = 0; first < count; first += 8) begin
          bit [127:0] beat = records[p];
          for (int k = count - first; k < 8; k++) beat = fill(beat, 16 * k, 16, "unused level lanes");
          records[p++] = beat;
        end
      end
    end
    if (p != stop)
      ez_log::error($sformatf("%s: the walk of the MB at beat %0d ends at beat %0d, its record at %0d",
                              name, h, p, stop));
  endfunction

  function void fill_slice(ez_slice slice, bit [127:0] clean[$], ref bit [127:0] records[$]);
    int headers[$];
    records = clean;
    fills_of_mb.delete();
    header_beats(clean, headers);
    foreach (headers[k])
    fill_mb(slice, clean, records, headers[k], k + 1 < headers.size() ? headers[k+1] : clean.size());
  endfunction

  // SPECIFICATION
  // First MB whose mb_type or mb_qp_delta breaks its range, coded or not, with its cause, or -1.
  // The clean records break neither rule, so this is where the specification ends the job. The
  // headers are found in the clean records, because a filled level or MVD lane can look like one.
  function int first_invalid(ez_slice slice, bit [127:0] clean[$], bit [127:0] records[$],
                             ref string cause);
    int headers[$];
    int type_max = slice.slice_type == EZ_SLICE_I ? 25 : slice.slice_type == EZ_SLICE_P ? 30 : 48;
    header_beats(clean, headers);
    foreach (headers[k]) begin
      bit [127:0] header = records[headers[k]];
      int mb_type = header[EZ_R_MB_TYPE+:6];
      int qp_delta = header[EZ_R_QP_DELTA+:7];
      if (qp_delta >= 64) qp_delta -= 128;
      if (mb_type > type_max) cause = causes[0];
      else if (slice.slice_type == EZ_SLICE_P && !slice.entropy && mb_type == 4) cause = causes[1];
      else if (qp_delta < -26 || qp_delta > 25) cause = causes[header[EZ_R_SKIP] ? 2 : 3];
      else continue;
      return k;
    end
    return -1;
  endfunction

  // MODEL
  function bit model_code(ez_slice slice, bit [127:0] records[$], ref byte unsigned nal[$],
                          ref bit [63:0] estimate, ref int bin_count);
    env.model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[i]) ez_model_buf_push_beat(EZ_BUF_REC, records[i]);
    if (ez_model_encode() != EZ_ST_OK) return 0;
    env.read_bytes(EZ_BUF_NAL, nal);
    estimate = {32'(ez_model_get(EZ_RES_EST_BITS_HI)), 32'(ez_model_get(EZ_RES_EST_BITS))};
    bin_count = ez_model_get(EZ_RES_BINS);
    return 1;
  endfunction

  // SLICES
  function ez_slice draw_slice(int i);
    int kind = i % 3;
    int slice_type = (i / 3) % 3;
    bit entropy = (i / 9) % 2;
    ez_slice slice = il_slice(kind, slice_type, entropy);
    if (i % 2 == 0) begin
      slice.nref0 = 0;
      slice.nref1 = 0;
    end
    if (slice_type == EZ_SLICE_I || i % 4 == 1) slice.pcm_pct = 15;
    if (i % 5 == 0) slice.chroma = 0;
    return slice;
  endfunction

  // Valid filled records must code as the clean ones, in the model and in the RTL, and the RTL's
  // NAL unit must decode back to the clean records. Invalid ones must end where the specification
  // says, in the model and in the RTL.
  task run_slices(int count);
    ez_job jobs[$];
    ez_job loops[$];
    ez_slice slice_of[ez_job];
    bit [127:0] clean_of[ez_job][$];
    string fills_of[ez_job][int];

    for (int i = 0; i < count; i++) begin
      ez_slice slice = draw_slice(i);
      bit [127:0] clean[$];
      bit [127:0] records[$];
      byte unsigned nal[$];
      bit [63:0] estimate;
      int bin_count;
      ez_job job;
      int invalid;
      string cause;
      env.model_setup(slice);
      void'(ez_model_gen_slice(slice.gen_seed));
      env.read_beats(EZ_BUF_REC, clean);
      if (!model_code(slice, clean, nal, estimate, bin_count)) begin
        ez_log::error($sformatf("%s: the model refuses its own slice %0d", name, i));
        continue;
      end
      fill_slice(slice, clean, records);
      job = env.records_encode_job(slice, records, "uncoded_");
      job.stream = i % 2;
      invalid = first_invalid(slice, clean, records, cause);

      // Invalid records, checked against the specification's outcome
      if (invalid >= 0) begin
        int err_mb = slice.first_address() + invalid;
        job.write_out = 0;
        slices_invalid++;
        invalid_by[cause]++;
        $display("%s: %s is invalid at MB %0d, %s", name, job.name, err_mb, cause);
        if (job.status != EZ_ST_ENC_RECORD || job.err_mb != err_mb || job.mb_count != invalid)
          ez_log::error($sformatf(
                        "%s: the model gives status %h, err_mb %0d, mb_count %0d, the specification %h, %0d, %0d",
                        job.name,
                        job.status,
                        job.err_mb,
                        job.mb_count,
                        EZ_ST_ENC_RECORD,
                        err_mb,
                        invalid
                        ));
      end else if (job.status != EZ_ST_OK || job.expect_bytes != nal || job.est_bits != estimate ||
                   job.bin_count != bin_count) begin
        ez_log::error($sformatf(
                      "%s: the model codes the filled records with status %h, %0d bytes, est_bits %0d, the clean ones %0d bytes, est_bits %0d",
                      job.name, job.status, job.expect_bytes.size(), job.est_bits, nal.size(), estimate));
        job.status = EZ_ST_OK;
        job.expect_bytes = nal;
        job.est_bits = estimate;
        job.bin_count = bin_count;
      end
      slice_of[job] = slice;
      clean_of[job] = clean;
      fills_of[job] = fills_of_mb;
      jobs.push_back(job);
      env.post(job.stream ? enc_stream_q : enc_q, job);
      slices_posted++;
      if (i % 8 == 7) env.wait_done(max_cycles * 4);
    end
    env.wait_done(max_cycles * 4);

    foreach (jobs[i]) begin
      byte unsigned nal[$];
      bit [127:0] clean[$] = clean_of[jobs[i]];
      ez_job loop;
      int err_mb = jobs[i].completion[EZ_C_ERR_MB+:18];
      if (jobs[i].done && jobs[i].completion[EZ_C_STATUS+:8] != jobs[i].status &&
          fills_of[jobs[i]].exists(err_mb))
        $display("%s: %s slice type %0d, %s, MB %0d filled with%s", name, jobs[i].name,
                 slice_of[jobs[i]].slice_type,
                 slice_of[jobs[i]].entropy ? "CAVLC" : "CABAC", err_mb,
                 fills_of[jobs[i]][err_mb].substr(1, fills_of[jobs[i]][err_mb].len() - 1));
      if (!ok(jobs[i]) || jobs[i].status != EZ_ST_OK) continue;
      slices_clean++;
      env.mem.read_bytes(jobs[i].out_addr(), jobs[i].completion[EZ_C_OUT_BYTES+:32], nal);
      loop = env.decode_nal(slice_of[jobs[i]], nal, i % 2);
      if (loop.status != EZ_ST_OK || loop.expect_records.size() != clean.size() + 1 ||
          loop.expect_records[0:clean.size()-1] != clean) begin
        ez_log::error($sformatf("%s: the model's decode of the RTL bitstream (status %h, %0d beats) differs from the clean records (%0d beats)",
                                jobs[i].name, loop.status, loop.expect_records.size() - 1, clean.size()));
        continue;
      end
      loops.push_back(loop);
      env.post(i % 2 ? dec_stream_q : dec_memory_q, loop);
    end
    env.wait_done(max_cycles * 4);

    foreach (loops[i]) if (ok(loops[i])) loops_clean++;
  endtask

  virtual task body();
    setup_queues();
    env.host.setup_queue(enc_stream_q, 0, 1, 0, 1, 4, 4);
    run_slices(48);
    $display("%s: %0d slices with filled fields, %0d invalid, %0d encoded OK by the RTL, %0d decoded back OK",
             name, slices_posted, slices_invalid, slices_clean, loops_clean);
    if (!out_of_range && slices_invalid != 0)
      ez_log::error($sformatf("%s: %0d slices filled in range are invalid", name, slices_invalid));

    // Every rule must end a slice alone, so that an encoder ignoring one of them fails the seed.
    foreach (causes[i]) begin
      $display("COVER uncoded invalid by %s: %0d", causes[i], invalid_by[causes[i]]);
      if (out_of_range && invalid_by[causes[i]] == 0 && only_class < 0)
        ez_log::error($sformatf("%s: no slice ends first at %s", name, causes[i]));
    end
    foreach (classes[i]) begin
      $display("COVER uncoded %s: %0d", classes[i], filled[classes[i]]);
      if (filled[classes[i]] == 0 && (only_class < 0 || only_class == i) &&
          !(skip_frame_refs && classes[i] == "ref_idx with one reference, MBAFF frame MB"))
        ez_log::error($sformatf("%s: no %s was filled", name, classes[i]));
    end
  endtask
endclass

function automatic ez_test make_uncoded_test(string name, ez_env env);
  ez_test_uncoded uncoded = new(env, name);
  return uncoded;
endfunction
