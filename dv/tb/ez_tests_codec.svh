// Random CABAC I slices across the corners of the syntax.
class ez_test_enc extends ez_test;
  bit stream;
  int slices = 8;

  function new(ez_env env, bit stream);
    super.new(env);
    this.stream = stream;
  endfunction

  function ez_slice corner_slice(int i);
    ez_slice slice = small_slice(12);
    case (i % 8)
      0: begin
        slice.width = 1;
        slice.height = 8;
      end
      1: begin
        slice.width = 2;
        slice.height = 5;
      end
      2: begin
        slice.chroma = 0;
      end
      3: begin
        slice.pcm_pct = 30;
        slice.pcm_align_random = 1;
        slice.first_mb = 0;
        slice.mb_count = 10;
      end
      4: begin
        slice.t8x8 = 1;
        slice.t8x8_pct = 100;
        slice.i16_pct = 0;
      end
      5: begin
        slice.level_limit_pct = 30;
      end
      6: begin
        slice.width = 512;
        slice.height = 2;
        slice.first_mb = 508;
        slice.mb_count = 8;
      end
      default: begin
        slice.qp = $urandom_range(51);
        slice.zero_byte = $urandom_range(1);
        slice.idr = $urandom_range(1);
        slice.nal_ref_idc = $urandom_range(3, slice.idr);
      end
    endcase
    if (slice.first_mb + slice.mb_count > slice.pic_size())
      slice.first_mb = slice.pic_size() - slice.mb_count > 0 ? slice.pic_size() - slice.mb_count : 0;
    return slice;
  endfunction

  virtual task body();
    env.host.setup_queue(stream ? 6 : 0, 0, stream, 0, 1, 4, 4);
    for (int i = 0; i < slices; i++) env.post(stream ? 6 : 0, env.encode_job(corner_slice(i), stream));
    env.wait_done(max_cycles);
  endtask
endclass

// A slice 8,192 pixels wide that runs across a row boundary.
class ez_test_enc_wide extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_slice slice = small_slice();
    slice.width = 512;
    slice.height = 3;
    slice.first_mb = 480;
    slice.mb_count = 80;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.post(0, env.encode_job(slice, 0));
    slice.gen_seed++;
    slice.first_mb = 1000;
    slice.mb_count = 536;
    slice.pcm_pct = 0;
    env.post(0, env.encode_job(slice, 0));
    env.wait_done(max_cycles * 4);
  endtask
endclass

// Model-made slices decoded to memory or to m_axis.
class ez_test_dec extends ez_test;
  bit stream;

  function new(ez_env env, bit stream);
    super.new(env);
    this.stream = stream;
  endfunction

  virtual task body();
    ez_test_enc shapes = new(env, 0);
    int q = stream ? 11 : 2;
    env.host.setup_queue(q, 1, stream, 0, 1, 4, 4);
    for (int i = 0; i < 8; i++) env.post(q, env.decode_job(shapes.corner_slice(i), stream));
    env.wait_done(max_cycles);
  endtask
endclass

// The RTL decodes what the RTL encoded, and the records come back unchanged.
class ez_test_loopback extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_test_enc shapes = new(env, 0);
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 6; i++) begin
      ez_slice slice = shapes.corner_slice(i);
      ez_job source = env.encode_job(slice, 0);
      ez_job loop_job;
      byte unsigned nal[$];
      env.post(0, source);
      env.wait_done(max_cycles);
      if (!source.done || source.completion[7:0] != EZ_ST_OK) continue;
      env.mem.read_bytes(source.out_addr(), source.completion[EZ_C_OUT_BYTES+:32], nal);
      loop_job = env.decode_nal(slice, nal, 1);
      if (env.ctx.track_of.exists(loop_job) && env.ctx.track_of.exists(source))
        env.ctx.track_of[loop_job].source = env.ctx.track_of[source];
      for (int k = 0; k < source.records.size(); k++)
        if (k >= loop_job.expect_records.size() || loop_job.expect_records[k] != source.records[k]) begin
          ez_log::error($sformatf("loopback %0d: model decode of the RTL stream differs at beat %0d", i,
                                  k));
          break;
        end
      env.post(1, loop_job);
    end
    env.wait_done(max_cycles);
  endtask
endclass

// Damaged slices on the decode path while the encode path keeps running.
class ez_test_dec_errors extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_test_enc shapes = new(env, 0);
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(13, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(14, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 10; i++) begin
      ez_slice slice = shapes.corner_slice(i);
      int q = (i % 2) ? 14 : 13;
      ez_job bad;
      case (i % 5)
        0: bad = env.decode_job(slice, q == 14, 0, $urandom_range(12, 6));
        1: bad = env.decode_job(slice, q == 14, 1 + $urandom_range(3));
        2: bad = env.decode_job(slice, q == 14, 0, 20 + $urandom_range(40));
        3: bad = env.damaged_start(slice, q == 14, i % 3);
        default: bad = env.decode_job(slice, q == 14, 8);
      endcase
      env.post(q, bad);
      env.post(q, env.decode_job(shapes.corner_slice(i + 3), q == 14));
      env.post(0, env.encode_job(shapes.corner_slice(i + 5), 0));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// Slices of different queues and directions, each queue posted at once.
class ez_test_b2b extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    int queues[$] = '{0, 1, 2, 3, 4, 5};
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(2, 0, 0, 1, 2, 4, 4);
    env.host.setup_queue(3, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(4, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(5, 1, 0, 1, 3, 4, 4);
    for (int i = 0; i < 5; i++)
      foreach (queues[k]) begin
        bit decode = queues[k] >= 3;
        bit stream = queues[k] == 1 || queues[k] == 4;
        env.post(queues[k], small_job(decode, stream, 3), 0);
      end
    foreach (queues[k]) env.host.write_tail(queues[k]);
    env.wait_done(max_cycles);
  endtask
endclass

// Throughput on coefficient-heavy slices, counted at the ports, and the gap between them, counted
// at the coders.
class ez_test_perf extends ez_test;
  bit decode;
  bit inter;
  string path;
  real target;
  int queues[2];
  real rate_min = 1.0e9;
  real rate_sum = 0.0;
  int rate_count = 0;
  real gap_max = -1.0e9;

  function new(ez_env env, bit decode, bit inter = 0);
    super.new(env);
    this.decode = decode;
    this.inter = inter;
    path = {decode ? "dec" : "enc", inter ? "_p" : ""};
    target = decode ? 1.4 : 2.0;
    queues = decode ? '{9, 10} : '{0, 1};
  endfunction

  // Slices alternate between two queues, so that every hand-over is a gap between streams.
  task run_jobs(ez_job jobs[$]);
    foreach (jobs[i]) env.post(queues[i%2], jobs[i], 0);
    foreach (queues[k]) env.host.write_tail(queues[k]);
    env.wait_done(max_cycles * 4);
  endtask

  function void measure(string source, ez_job jobs[$]);
    real gaps[$];
    real low = 1.0e9;
    real window_sum = 0.0;
    real bins_sum = 0.0;
    realtime first_in = -1.0;
    realtime last_out = -1.0;
    foreach (jobs[i]) begin
      real cycles = env.port_cycles(jobs[i]);
      real rate;
      if (!jobs[i].done || jobs[i].completion[7:0] != EZ_ST_OK) continue;
      if (cycles <= 0) begin
        ez_log::error($sformatf("%s: the port probes saw no first input or last output beat",
                                jobs[i].name));
        continue;
      end
      rate = jobs[i].bin_count / cycles;
      $display("METRIC %s_%s_bins_per_cycle_slice%0d %0.3f", path, source, i, rate);
      $display("%s: %0d MBs, %0d bins in %0.0f cycles", jobs[i].name, jobs[i].mb_count,
               jobs[i].bin_count, cycles);
      rate_sum += rate;
      rate_count++;
      if (rate < low) low = rate;
      window_sum += cycles;
      bins_sum += jobs[i].bin_count;
      if (first_in < 0 || env.input_start(jobs[i]) < first_in) first_in = env.input_start(jobs[i]);
      if (env.output_last(jobs[i]) > last_out) last_out = env.output_last(jobs[i]);
    end
    if (low < rate_min) rate_min = low;
    if (low < 1.0e9) $display("METRIC %s_%s_bins_per_cycle_min %0.3f", path, source, low);
    else ez_log::error($sformatf("%s: no %s slice was measured", path, source));

    // run total
    if (window_sum > 0) begin
      real span = env.to_cycles(last_out - first_in) + 1.0;
      $display("%s %s run: %0.0f cycles from its first input beat to its last output beat",
               path, source, span);
      $display("%s %s run: %0.0f cycles in the slices' windows", path, source, window_sum);
      $display("METRIC %s_%s_bins_per_cycle_run %0.3f", path, source, bins_sum / span);
      if (window_sum != span)
        ez_log::error($sformatf("%s %s run: the slices' windows add up to %0.0f cycles, not %0.0f",
                                path, source, window_sum, span));
    end

    env.coder_gaps({path, "_", source}, jobs, gaps);
    foreach (gaps[i]) if (gaps[i] > gap_max) gap_max = gaps[i];
    env.trace_gaps({path, "_", source}, jobs);
  endfunction

  function ez_job random_job();
    ez_slice slice = new();
    slice.gen_seed = $urandom;
    slice.width = 11;
    slice.height = 4;
    slice.mb_count = $urandom_range(44, 40);
    slice.first_mb = $urandom_range(44 - slice.mb_count);
    slice.qp = $urandom_range(22, 12);
    slice.heavy = 1;
    slice.pcm_pct = 0;
    if (inter) begin
      slice.slice_type = EZ_SLICE_P;
      slice.init_idc = $urandom_range(2);
      slice.idr = 0;
      slice.nref0 = $urandom_range(3);
    end
    return decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0);
  endfunction

  // The records come from the RTL's own decode. Where that decode fails (P slices until the
  // decoder parses them), the model's records stand in, so the encoder is still measured.
  task fixture_records(string prefix, ref bit [127:0] records[$]);
    ez_job job = env.fixture_decode_job(prefix, 0);
    records.delete();
    if (job == null) return;
    job.other_status = '{EZ_ST_DEC_SYNTAX, EZ_ST_DEC_TRUNC, EZ_ST_DEC_OVERRUN};
    env.ctx.track_of.delete(job);
    env.post(3, job);
    env.wait_done(max_cycles * 2);
    if (job.done && job.completion[7:0] == EZ_ST_OK) begin
      for (int k = 0; k < job.completion[EZ_C_OUT_BYTES+:32] / 16 - 1; k++)
        records.push_back(env.mem.read_line(job.out_addr() + 16 * k));
    end else begin
      $display("%s: the RTL decode ended with status %h, the model's records are encoded",
               prefix, job.completion[7:0]);
      for (int k = 0; k < job.expect_records.size() - 1; k++)
        records.push_back(job.expect_records[k]);
    end
  endtask

  virtual task body();
    ez_job jobs[$];
    string streams[$];
    string prefixes[$];
    env.read_latency(10, 20);
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;
    foreach (queues[k]) env.host.setup_queue(queues[k], decode, decode, 0, 1, 4, 4);

    // random heavy slices
    for (int i = 0; i < 6; i++) jobs.push_back(random_job());
    run_jobs(jobs);
    measure("random", jobs);

    // libx264 heavy streams
    streams = inter ? '{"cabac_p_heavy_qp18"} : '{"cabac_i_heavy_qp18", "cabac_i_heavy_qp22"};
    foreach (streams[i]) env.fixture_slices(streams[i], inter ? EZ_SLICE_P : EZ_SLICE_I, prefixes);
    if (prefixes.size() > 4) prefixes = prefixes[0:3];
    jobs.delete();
    if (!decode) env.host.setup_queue(3, 1, 0, 0, 1, 4, 4);
    foreach (prefixes[i]) begin
      ez_job job;
      if (decode) begin
        job = env.fixture_decode_job(prefixes[i], 1);
      end else begin
        bit [127:0] records[$];
        fixture_records(prefixes[i], records);
        if (records.size() > 0) job = env.fixture_encode_job(prefixes[i], records);
      end
      if (job != null) jobs.push_back(job);
    end
    run_jobs(jobs);
    measure("fixture", jobs);

    if (rate_count == 0) rate_min = 0.0;
    $display("METRIC %s_bins_per_cycle_min %0.3f", path, rate_min);
    if (rate_count > 0) $display("METRIC %s_bins_per_cycle_mean %0.3f", path, rate_sum / rate_count);
    $display("METRIC %s_slice_gap_cycles_max %0.1f", path, gap_max);
    if (rate_min < target)
      ez_log::error($sformatf("%s bins per cycle %0.3f below the target %0.1f", path, rate_min,
                              target));
    if (gap_max < 0.0) ez_log::error($sformatf("%s: no gap between slices was measured", path));
    if (gap_max > 100.0)
      ez_log::error($sformatf("%s gap between slices %0.1f cycles above 100", path, gap_max));
  endtask
endclass

// Plain records encoded and decoded again by the RTL alone.
class ez_test_selfloop extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 8; i++) begin
      ez_slice slice = small_slice(10);
      ez_job source = env.plain_encode_job(slice);
      env.post(0, source);
      env.wait_done(max_cycles);
      if (!source.done || source.completion[7:0] != EZ_ST_OK) continue;
      env.post(1 + i % 2, env.plain_decode_job(source, i % 2));
    end
    env.wait_done(max_cycles);
  endtask
endclass

typedef class ez_test_reencode;

// libx264 slices decoded to memory and to m_axis, and for P and B encoded again.
class ez_test_dec_fixtures extends ez_test;
  bit inter;

  function new(ez_env env, bit inter);
    super.new(env);
    this.inter = inter;
  endfunction

  virtual task body();
    string prefixes[$];
    string manifest = "build/tb/fixtures/manifest.txt";
    ez_job to_memory[$];
    void'($value$plusargs("FIXTURES=%s", manifest));
    if (inter) manifest = {manifest.substr(0, manifest.len() - 5), "_inter.txt"};
    env.read_manifest(manifest, prefixes);
    env.host.setup_queue(3, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(12, 1, 1, 0, 1, 4, 4);
    foreach (prefixes[i]) begin
      ez_job job = env.fixture_decode_job(prefixes[i], i % 2);
      if (job != null) env.post(i % 2 ? 12 : 3, job);
      if (job != null && i % 2 == 0) to_memory.push_back(job);
    end
    env.wait_done(max_cycles * 4);
    if (prefixes.size() == 0) ez_log::error("no fixture slices to decode");
    if (inter) reencode(to_memory);
  endtask

  // P and B slices that the RTL decoded to memory are encoded again by the RTL.
  task reencode(ez_job decodes[$]);
    ez_test_reencode compare = new(env);
    int checked = 0;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    foreach (decodes[i]) begin
      ez_job encode;
      bit [127:0] records[$];
      if (!decodes[i].done || decodes[i].completion[7:0] != EZ_ST_OK) continue;
      for (int k = 0; k < decodes[i].completion[EZ_C_OUT_BYTES+:32] / 16 - 1; k++)
        records.push_back(env.mem.read_line(decodes[i].out_addr() + 16 * k));
      encode = env.fixture_encode_job(decodes[i].name, records);
      if (encode == null) continue;
      env.post(0, encode);
      env.wait_done(max_cycles);
      if (encode.done && encode.completion[7:0] == EZ_ST_OK) begin
        compare.check_against_fixture(encode);
        checked++;
      end
    end
    $display("%0d of %0d fixture slices encoded again", checked, decodes.size());
    if (checked < decodes.size())
      ez_log::error($sformatf("%0d fixture slices decoded to memory were not encoded again",
                              decodes.size() - checked));
  endtask
endclass

// libx264 slices decoded by the RTL and encoded again by the RTL come back as they were.
class ez_test_reencode extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Bytes must match from the start code up to the stop bit of the RTL's slice. libx264 may end its
  // flush with more bits and append cabac_zero_words, so what follows the stop bit is not compared,
  // and it puts a zero_byte before the first NAL unit of each picture, which the slice's
  // parameters do not carry.
  task check_against_fixture(ez_job job);
    byte unsigned seen[$];
    byte unsigned fixture[$] = job.nal;
    int count = job.completion[EZ_C_OUT_BYTES+:32];
    bit [7:0] mask = 8'hff;
    env.mem.read_bytes(job.out_addr(), count, seen);
    while (seen.size() > 3 && seen[2] == 0) void'(seen.pop_front());
    while (fixture.size() > 3 && fixture[2] == 0) void'(fixture.pop_front());
    count = seen.size();
    if (count == 0 || count > fixture.size()) begin
      ez_log::error($sformatf("%s: %0d bytes for a fixture of %0d", job.name, count, fixture.size()));
      return;
    end
    for (int i = 0; i < count - 1; i++)
      if (seen[i] != fixture[i]) begin
        ez_log::error($sformatf("%s: byte %0d after the zero bytes is %02h, the fixture has %02h",
                                job.name, i, seen[i], fixture[i]));
        return;
      end
    for (int b = 0; b < 8 && !seen[count-1][b]; b++) mask[b] = 1'b0;
    if (((seen[count-1] ^ fixture[count-1]) & mask) != 0)
      ez_log::error($sformatf("%s: last byte %02h, the fixture has %02h", job.name, seen[count-1],
                              fixture[count-1]));
  endtask

  virtual task body();
    string prefixes[$];
    string manifest = "build/tb/fixtures/manifest.txt";
    int checked = 0;
    void'($value$plusargs("FIXTURES=%s", manifest));
    env.read_manifest(manifest, prefixes);
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    foreach (prefixes[i]) begin
      ez_job decode = env.fixture_decode_job(prefixes[i], 0);
      ez_job encode;
      bit [127:0] records[$];
      int beats;
      if (decode == null) continue;
      env.post(1, decode);
      env.wait_done(max_cycles);
      if (!decode.done || decode.completion[7:0] != EZ_ST_OK) continue;
      beats = decode.completion[EZ_C_OUT_BYTES+:32] / 16 - 1;
      for (int k = 0; k < beats; k++) records.push_back(env.mem.read_line(decode.out_addr() + 16 * k));
      encode = env.fixture_encode_job(prefixes[i], records);
      if (encode == null) continue;
      env.post(0, encode);
      env.wait_done(max_cycles);
      if (encode.done && encode.completion[7:0] == EZ_ST_OK) begin
        check_against_fixture(encode);
        checked++;
      end
    end
    $display("%0d fixture slices encoded again", checked);
    if (checked == 0) ez_log::error("no fixture slice was encoded again");
  endtask
endclass

// Gap between back-to-back short slices of different queues, counted at the coders. Every job is
// posted before the first slice starts, so each next job is ready long before the last bin of the
// slice ahead of it.
class ez_test_gap extends ez_test;
  real engine_max[2] = '{-1.0e9, -1.0e9};
  bit records_to_memory = $test$plusargs("DEC_MEMORY");

  function new(ez_env env);
    super.new(env);
  endfunction

  task measure(string label, ez_job jobs[$]);
    real gaps[$];
    real gap_max = -1.0e9;
    real gap_sum = 0.0;
    env.coder_gaps(label, jobs, gaps);
    if (gaps.size() == 0) begin
      ez_log::error($sformatf("%s: too few slices to measure a gap", label));
      return;
    end
    foreach (gaps[i]) begin
      gap_sum += gaps[i];
      if (gaps[i] > gap_max) gap_max = gaps[i];
    end
    $display("METRIC %s_gap_cycles_max %0.1f", label, gap_max);
    $display("METRIC %s_gap_cycles_mean %0.1f", label, gap_sum / gaps.size());
    if (gap_max > engine_max[jobs[0].decode]) engine_max[jobs[0].decode] = gap_max;
    if (gap_max > 100.0)
      ez_log::error($sformatf("%s: gap between slices of %0.1f cycles, above 100", label, gap_max));
  endtask

  function ez_job short_job(bit decode, bit stream, bit cavlc);
    ez_slice slice = small_slice(6);
    slice.mb_count = 6;
    slice.first_mb = 0;
    slice.width = 6;
    slice.height = 2;
    slice.entropy = cavlc;
    return decode ? env.decode_job(slice, stream) : env.encode_job(slice, stream);
  endfunction

  // Three slices on each queue, in turn. A CAVLC share of 2 alternates CABAC and CAVLC slices.
  task post_round(int queues[$], bit decode, bit stream, int cavlc, ref ez_job jobs[$]);
    for (int i = 0; i < 3; i++)
      foreach (queues[k]) begin
        bit entropy = cavlc == 2 ? (i * queues.size() + k) % 2 : cavlc;
        jobs.push_back(short_job(decode, stream, entropy));
        env.post(queues[k], jobs[$], 0);
      end
  endtask

  task setup(int queues[$], bit decode, bit stream, bit batch);
    foreach (queues[k]) env.host.setup_queue(queues[k], decode, stream, batch, 1, 4, 4);
  endtask

  task release_tails(int queues[$]);
    foreach (queues[k]) env.host.write_tail(queues[k]);
  endtask

  virtual task body();
    ez_job encodes[$];
    ez_job decodes[$];
    bit dec_stream = !records_to_memory;
    env.read_latency(40, 60);
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;

    // CABAC, live queues, input from memory
    setup('{0, 1, 2, 3}, 0, 0, 0);
    setup('{8, 9, 10, 11}, 1, dec_stream, 0);
    post_round('{0, 1, 2, 3}, 0, 0, 0, encodes);
    post_round('{8, 9, 10, 11}, 1, dec_stream, 0, decodes);
    release_tails('{0, 1, 2, 3, 8, 9, 10, 11});
    env.wait_done(max_cycles);
    measure("enc_cabac", encodes);
    measure("dec_cabac", decodes);

    // CAVLC
    encodes.delete();
    decodes.delete();
    setup('{4, 5}, 0, 0, 0);
    setup('{12, 13}, 1, dec_stream, 0);
    post_round('{4, 5}, 0, 0, 1, encodes);
    post_round('{12, 13}, 1, dec_stream, 1, decodes);
    release_tails('{4, 5, 12, 13});
    env.wait_done(max_cycles);
    measure("enc_cavlc", encodes);
    measure("dec_cavlc", decodes);

    // records from s_axis, CABAC and CAVLC in turn
    encodes.delete();
    setup('{6, 7}, 0, 1, 0);
    post_round('{6, 7}, 0, 1, 2, encodes);
    release_tails('{6, 7});
    env.wait_done(max_cycles);
    measure("enc_stream", encodes);

    // Batch queues beside an enabled, empty live queue of each engine. Queues 0 and 8 stay
    // enabled from the first round.
    encodes.delete();
    decodes.delete();
    setup('{14, 15}, 0, 0, 1);
    setup('{12, 13}, 1, dec_stream, 1);
    post_round('{14, 15}, 0, 0, 2, encodes);
    post_round('{12, 13}, 1, dec_stream, 2, decodes);
    release_tails('{14, 15, 12, 13});
    env.wait_done(max_cycles);
    measure("enc_batch", encodes);
    measure("dec_batch", decodes);

    $display("METRIC enc_gap_cycles_max %0.1f", engine_max[0]);
    $display("METRIC dec_gap_cycles_max %0.1f", engine_max[1]);
  endtask
endclass

// Random CABAC P and B slices on both paths.
class ez_test_inter extends ez_test;
  bit decode;
  bit encoded[int];  // syntax items (EZ_SYN_) encoded so far

  // P_8x8ref0 (P mb_type 4) has no CABAC binarization.
  function string encoded_missing();
    string text = "";
    if (encoded.size() == 0) begin
      for (int item = EZ_SYN_P_TYPE; item < EZ_SYN_P_TYPE + 4; item++) encoded[item] = 0;
      for (int item = EZ_SYN_B_TYPE; item < EZ_SYN_B_SUB + 13; item++) encoded[item] = 0;
      encoded[EZ_SYN_REF_SIXTEEN] = 0;
    end
    foreach (encoded[item]) if (!encoded[item]) text = {text, $sformatf(" %0d", item)};
    return text;
  endfunction

  function new(ez_env env, bit decode);
    super.new(env);
    this.decode = decode;
  endfunction

  virtual task body();
    int q = decode ? 5 : 4;
    if (decode) begin
      ez_test_dec_inter test = new(env);
      test.max_cycles = max_cycles;
      test.body();
      return;
    end
    env.host.setup_queue(q, decode, decode, 0, 1, 4, 4);
    for (int i = 0; i < 10; i++) begin
      ez_slice slice = small_slice(12);
      slice.slice_type = i % 2;
      slice.init_idc = $urandom_range(2);
      slice.idr = 0;
      slice.nal_ref_idc = $urandom_range(3);
      slice.nref0 = $urandom_range(2);
      slice.nref1 = slice.slice_type == 1 ? $urandom_range(2) : 0;
      slice.direct8x8 = (i % 4 == 1) ? 0 : 1;
      env.post(q, decode ? env.decode_job(slice, 1) : env.encode_job(slice, 0));
    end
    env.wait_done(max_cycles);

    // Larger B-heavy slices with 16 references in a list, until every inter MB and sub-MB type
    // has been encoded. They are compared with the model only. The ffmpeg wrapper needs frame_num
    // above num_ref_idx_active_minus1, and frame_num has four bits.
    void'(encoded_missing());
    for (int i = 0; i < 240 && (i < 12 || encoded_missing() != ""); i++) begin
      ez_job job;
      ez_slice slice = small_slice(24);
      slice.slice_type = (i % 3) ? EZ_SLICE_B : EZ_SLICE_P;
      slice.init_idc = $urandom_range(2);
      slice.idr = 0;
      slice.intra_pct = 0;
      slice.skip_pct = 0;
      slice.nref0 = (i % 2) ? 15 : $urandom_range(1);
      slice.nref1 = slice.slice_type == EZ_SLICE_B ? ((i % 2) ? $urandom_range(1) : 15) : 0;
      slice.direct8x8 = i % 2;
      job = env.encode_job(slice, 0);
      job.write_out = 0;
      if (job.status == EZ_ST_OK) begin
        void'(ez_model_syntax_scan());
        foreach (encoded[item]) if (ez_model_syntax_count(item) > 0) encoded[item] = 1;
      end
      env.post(q, job);
      if (i % 16 == 15) env.wait_done(max_cycles);
    end
    env.wait_done(max_cycles);
    if (encoded_missing() != "") ez_log::error({"enc_inter: never encoded:", encoded_missing()});
  endtask
endclass

// Records and output buffers the encoder must refuse, each followed by a good slice.
class ez_test_enc_errors extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);
    for (int i = 0; i < 9; i++) begin
      int q = (i % 2) ? 6 : 0;
      ez_slice slice = small_slice(8);
      env.post(q, env.bad_encode_job(slice, q == 6, i % 3));
      env.post(q, small_job(0, q == 6, 6));
    end
    env.wait_done(max_cycles);
  endtask
endclass
