// Random legal CABAC P and B slices decoded to memory and to m_axis, and damaged ones beside a busy encoder.
class ez_test_dec_inter extends ez_test;
  bit errors;

  // SYNTAX SEEN
  // Inter mb_type values, then I_NxN, I_16x16 and I_PCM
  bit p_types[7];
  bit b_types[26];
  bit p_subs[4];
  bit b_subs[13];
  bit skip_seen[2];
  bit t8x8_seen[2];

  function new(ez_env env);
    super.new(env);
    errors = $test$plusargs("ERRORS");
  endfunction

  // 1 to 16 references per list, every picture shape up to 8 MBs wide
  function ez_slice inter_slice(int slice_type, int mb_max = 24);
    ez_slice slice = new();
    int left;
    slice.gen_seed = $urandom;
    slice.slice_type = slice_type;
    slice.init_idc = $urandom_range(2);
    slice.qp = $urandom_range(40, 10);
    slice.chroma = $urandom_range(1);
    slice.t8x8 = $urandom_range(3) != 0;
    slice.direct8x8 = $urandom_range(1);
    slice.idr = 0;
    slice.nal_ref_idc = $urandom_range(3);
    slice.nref0 = $urandom_range(15);
    slice.nref1 = slice_type == EZ_SLICE_B ? $urandom_range(15) : 0;
    slice.width = $urandom_range(8, 1);
    slice.height = $urandom_range(4, 1);
    slice.first_mb = $urandom_range(slice.pic_size() / 4);
    left = slice.pic_size() - slice.first_mb;
    slice.mb_count = $urandom_range(left < mb_max ? left : mb_max, left < 8 ? left : 8);
    return slice;
  endfunction

  function int type_class(int mb_type, int intra_offset);
    if (mb_type < intra_offset) return mb_type > 3 && intra_offset == 5 ? 3 : mb_type;
    if (mb_type == intra_offset) return intra_offset == 5 ? 4 : 23;
    if (mb_type == intra_offset + 25) return intra_offset == 5 ? 6 : 25;
    return intra_offset == 5 ? 5 : 24;
  endfunction

  function void tally(int slice_type, bit [127:0] records[$]);
    int mb_type = -1;
    bit t8x8 = 0;
    foreach (records[i]) begin
      bit [127:0] beat = records[i];
      if (beat[EZ_R_TAG+:4] == EZ_TAG_MB) begin
        mb_type = beat[EZ_R_MB_TYPE+:6];
        if (beat[EZ_R_SKIP]) skip_seen[slice_type] = 1;
        else if (slice_type == EZ_SLICE_P) p_types[type_class(mb_type, 5)] = 1;
        else b_types[type_class(mb_type, 23)] = 1;
        if (beat[EZ_R_T8X8] && mb_type < (slice_type == EZ_SLICE_P ? 5 : 23))
          t8x8_seen[slice_type] = 1;
      end else if (beat[EZ_R_TAG+:4] == EZ_TAG_INTER) begin
        for (int k = 0; k < 4; k++)
          if (slice_type == EZ_SLICE_P && mb_type == 3) p_subs[beat[4*k+:4]] = 1;
          else if (slice_type == EZ_SLICE_B && mb_type == 22) b_subs[beat[4*k+:4]] = 1;
      end
    end
  endfunction

  // CABAC P slices never code P_8x8ref0, which has no binarization.
  function string missing();
    string text = "";
    foreach (p_types[t]) if (!p_types[t]) text = {text, $sformatf(" P%0d", t)};
    foreach (b_types[t]) if (!b_types[t]) text = {text, $sformatf(" B%0d", t)};
    foreach (p_subs[t]) if (!p_subs[t]) text = {text, $sformatf(" P_sub%0d", t)};
    foreach (b_subs[t]) if (!b_subs[t]) text = {text, $sformatf(" B_sub%0d", t)};
    foreach (skip_seen[t]) if (!skip_seen[t]) text = {text, t ? " B_Skip" : " P_Skip"};
    foreach (t8x8_seen[t]) if (!t8x8_seen[t]) text = {text, t ? " B_8x8_transform" : " P_8x8_transform"};
    return text;
  endfunction

  // Legal slices until every MB type, sub-MB type, skip and inter 8x8 transform has been decoded.
  task legal();
    int slices = 0;
    env.host.setup_queue(5, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(7, 1, 0, 0, 1, 4, 4);
    // B slices have most of the types to reach, so two of every three slices are B.
    while (slices < 200 && (slices < 16 || missing() != "")) begin
      ez_slice slice = inter_slice(slices % 3 ? EZ_SLICE_B : EZ_SLICE_P);
      ez_job job;
      bit stream = (slices / 2) % 2;
      if (slices % 8 >= 6) slice.heavy = 1;
      if (slices % 4 == 1) begin
        slice.intra_pct = 30;
        slice.pcm_pct = 25;
      end
      job = env.decode_job(slice, stream);
      tally(slice.slice_type, job.records);
      env.post(stream ? 5 : 7, job);
      slices++;
      if (slices % 16 == 0) env.wait_done(max_cycles);
    end
    env.wait_done(max_cycles);
    $display("dec_inter: %0d P and B slices decoded", slices);
    if (missing() != "") ez_log::error($sformatf("dec_inter: never decoded:%s", missing()));
  endtask

  // DAMAGE
  // NAL byte that holds RBSP byte position, past the start code, header byte and emulation prevention bytes.
  function int nal_index(byte unsigned nal[$], int position);
    int i = 0;
    int zeros = 0;
    int count = 0;
    while (i + 2 < nal.size() && !(nal[i] == 0 && nal[i+1] == 0 && nal[i+2] == 1)) i++;
    for (i = i + 4; i < nal.size(); i++) begin
      if (zeros >= 2 && nal[i] == 8'h03) begin
        zeros = 0;
        continue;
      end
      if (count == position) return i;
      count++;
      zeros = (nal[i] == 0) ? zeros + 1 : 0;
    end
    return -1;
  endfunction

  // A bit flipped where an mb_type or mvd bin is decided, a cut inside an MB, or MBs coded past
  // the end of the picture (mostly skipped, as a skip run would be).
  function ez_job damaged_job(int kind, bit stream);
    ez_slice slice;
    byte unsigned nal[$];
    int marks[$];
    ez_job job;
    if (kind == 3) begin
      ez_slice coded;
      slice = inter_slice($urandom_range(1));
      slice.first_mb = slice.pic_size() > 2 ? slice.pic_size() - 2 : 0;
      coded = new slice;
      coded.height = slice.height + 1;
      coded.mb_count = slice.pic_size() - slice.first_mb + slice.width;
      coded.skip_pct = 80;
      env.model_setup(coded);
    end else begin
      slice = inter_slice($urandom_range(1));
      slice.mb_count = slice.pic_size() - slice.first_mb;
      slice.intra_pct = 5;
      env.model_setup(slice);
    end
    void'(ez_model_gen_slice(slice.gen_seed));
    void'(ez_model_write_header());
    void'(ez_model_encode());
    env.read_bytes(EZ_BUF_NAL, nal);
    for (int k = 0; k < ez_model_get(EZ_RES_MB_COUNT); k++) begin
      int bit_position = ez_model_bin_bit(kind == 1 ? 1 : 0, k);
      if (bit_position >= 0) marks.push_back(bit_position);
    end
    if (kind < 3 && marks.size() > 0) begin
      int bit_position = marks[$urandom_range(marks.size() - 1)] + $urandom_range(7);
      int index = nal_index(nal, bit_position / 8);
      if (kind < 2 && index >= 0) nal[index] ^= 8'h80 >> (bit_position % 8);
      if (kind == 2 && index >= 0) nal = nal[0:index];
    end
    job = env.decode_nal(slice, nal, stream);
    job.name = {job.name, kind == 0 ? "_mb_type_flip" : kind == 1 ? "_mvd_flip" : kind == 2 ?
                "_cut" : "_past_picture"};
    return job;
  endfunction

  task damaged();
    ez_job encodes[$];
    int failing = 0;
    real rate_min = 1.0e9;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(5, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(7, 1, 0, 0, 1, 4, 4);

    // heavy encode slices that outlast the decode jobs
    for (int i = 0; i < 4; i++) begin
      ez_slice slice = new();
      slice.gen_seed = $urandom;
      slice.width = 11;
      slice.height = 4;
      slice.mb_count = 44;
      slice.qp = $urandom_range(22, 12);
      slice.heavy = 1;
      slice.pcm_pct = 0;
      if (i % 2) begin
        slice.slice_type = EZ_SLICE_P;
        slice.idr = 0;
      end
      encodes.push_back(env.encode_job(slice, 0));
      env.post(0, encodes[i], 0);
    end
    env.host.write_tail(0);

    for (int i = 0; i < 24; i++) begin
      bit stream = (i / 4) % 2;
      ez_job bad = damaged_job(i % 4, stream);
      if (bad.status != EZ_ST_OK) failing++;
      env.post(stream ? 5 : 7, bad);
      env.post(stream ? 5 : 7, env.decode_job(inter_slice(i % 2, 12), stream));
    end

    // A broken start code or NAL header byte, and records past a short out_cap, in P and B slices
    for (int i = 0; i < 6; i++) begin
      ez_slice slice = inter_slice(i % 2, 12);
      ez_job bad;
      if (i < 4) begin
        bad = env.damaged_start(slice, 0, i / 2);
      end else begin
        slice.out_cap = 48;
        bad = env.decode_job(slice, 0);
        bad.name = {bad.name, "_out_cap"};
      end
      if (bad.status == EZ_ST_OK) ez_log::warning($sformatf("%s decodes in the model", bad.name));
      env.post(7, bad);
    end

    // A flipped mb_type or mvd bin of a P slice that the model decodes as DEC_SYNTAX
    for (int draw = 0; draw < 64; draw++) begin
      ez_job bad = damaged_job(draw % 2, 0);
      if (bad.status != EZ_ST_DEC_SYNTAX || bad.desc[EZ_D_SLICE_TYPE+:2] != EZ_SLICE_P) continue;
      env.post(7, bad);
      break;
    end
    env.wait_done(max_cycles * 4);
    $display("dec_inter: %0d of 24 damaged slices fail in the model", failing);

    foreach (encodes[i]) begin
      real cycles = env.port_cycles(encodes[i]);
      real rate = cycles > 0 ? encodes[i].bin_count / cycles : 0.0;
      if (!encodes[i].done || encodes[i].completion[7:0] != EZ_ST_OK) continue;
      $display("METRIC enc_beside_dec_errors_bins_per_cycle_slice%0d %0.3f", i, rate);
      if (rate < rate_min) rate_min = rate;
    end
    $display("METRIC enc_beside_dec_errors_bins_per_cycle_min %0.3f", rate_min);
    if (rate_min < 2.0)
      ez_log::error($sformatf("encode bins per cycle %0.3f beside damaged decode slices, below 2.0",
                              rate_min));
  endtask

  virtual task body();
    if (errors) damaged();
    else legal();
  endtask
endclass
