// A batch packet at the head of s_axis ahead of a live stream packet, beside a live DRAM-fed
// queue that always has a job ready.
class ez_test_stream_batch_head extends ez_test;
  // A contender waits for the running slice, the lookahead already picked and one round-robin
  // turn of the other live queue.
  int turn_limit = 3;

  function new(ez_env env);
    super.new(env);
  endfunction

  function longint cpl_cycle(ez_job job);
    bit [39:0] slot = env.host.queues[job.queue].cpl_base + 32 * job.cpl_slot;
    if (!job.done || !env.mem.id0_write_cycle.exists(slot)) return -1;
    return env.mem.id0_write_cycle[slot];
  endfunction

  function int dram_between(ez_job dram[$], longint low, longint high);
    int count = 0;
    foreach (dram[i]) if (cpl_cycle(dram[i]) > low && cpl_cycle(dram[i]) < high) count++;
    return count;
  endfunction

  function ez_job dram_job();
    ez_slice slice = small_slice(12);
    slice.width = 6;
    slice.height = 2;
    slice.first_mb = 0;
    slice.mb_count = 12;
    return env.encode_job(slice, 0);
  endfunction

  // One batch packet and then one live packet while queue 0 is busy.
  task round(int number, ref ez_job dram[$]);
    ez_job batch;
    ez_job live;
    bit seen;
    longint sent;
    longint batch_done;
    longint live_done;
    int before_batch;
    int before_live;
    int dram_left;

    // queue 0 topped up to ten waiting slices
    while (env.sb.pending[0].size() < 10) begin
      dram.push_back(dram_job());
      env.post(0, dram[$], 0);
    end
    env.host.write_tail(0);
    wait_qreg_bits(0, EZ_QREG_STATUS, 32'hc, 20000, seen);
    if (!seen) ez_log::error("queue 0 never showed a running and a lookahead job together");

    // live descriptor first, then the batch packet ahead of the live one
    batch = small_job(0, 1, 6);
    live = small_job(0, 1, 6);
    env.host.post(1, live);
    env.host.post(8, batch);
    sent = env.mem.cycle;
    env.source.send(env.record_packet(batch));
    env.source.send(env.record_packet(live));
    for (int waited = 0; !(batch.done && live.done) && waited < 100000; waited += 10)
      env.wait_cycles(10);
    dram_left = env.sb.pending[0].size();

    // bounded wait of both stream packets
    batch_done = cpl_cycle(batch);
    live_done = cpl_cycle(live);
    if (batch_done < 0 || live_done < 0) begin
      ez_log::error($sformatf("round %0d: a stream job has no completion to time", number));
      return;
    end
    before_batch = dram_between(dram, sent, batch_done);
    before_live = dram_between(dram, batch_done, live_done);
    $display("round %0d: %0d queue 0 slices before the batch packet, %0d between it and the live packet, %0d left",
             number, before_batch, before_live, dram_left);
    $display("METRIC stream_batch_head_dram_slices_before_batch %0d", before_batch);
    $display("METRIC stream_batch_head_dram_slices_before_live %0d", before_live);
    if (batch_done > live_done)
      ez_log::error($sformatf("round %0d: the live packet was coded before the batch packet ahead of it",
                              number));
    if (before_batch > turn_limit)
      ez_log::error($sformatf("round %0d: the batch packet at the head waited for %0d live DRAM-fed slices",
                              number, before_batch));
    if (before_live > turn_limit)
      ez_log::error($sformatf("round %0d: the live packet waited for %0d live DRAM-fed slices behind the batch packet",
                              number, before_live));

    // Queue 0 must still have had work when both were done, or nothing competed.
    if (dram_left == 0)
      ez_log::error($sformatf("round %0d: queue 0 ran dry before the stream packets completed", number));
  endtask

  virtual task body();
    ez_job dram[$];
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(8, 0, 1, 1, 1, 4, 4);
    for (int i = 0; i < 3; i++) round(i, dram);
    env.wait_done(max_cycles);
  endtask
endclass

// Slice headers longer than the head cache holds, copied verbatim by the packer.
class ez_test_long_header extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Header bits are random, with zero bytes around every 1,024-bit boundary to force emulation
  // prevention where the cached part meets the part read at pick time. Bits past the length in
  // the last byte are random too and must not reach the NAL unit.
  function ez_job header_job(int bits, bit stream, bit inter);
    ez_slice slice = small_slice(6);
    ez_job job = env.new_job("hdr", slice, 0, stream);
    job.name = $sformatf("%s_%0dbits", job.name, bits);
    job.write_out = 0;
    if (inter) begin
      slice.slice_type = EZ_SLICE_P;
      slice.idr = 0;
      slice.nref0 = 15;
      slice.init_idc = $urandom_range(2);
    end
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    ez_model_buf_clear(EZ_BUF_HDR);
    for (int i = 0; i < (bits + 7) / 8; i++) begin
      int value = $urandom_range(255);
      if (i % 128 >= 125 || i % 128 == 0 || $urandom_range(15) == 0) value = $urandom_range(3);
      ez_model_buf_push_byte(EZ_BUF_HDR, value);
    end
    void'(ez_model_set(EZ_P_HDR_BITS, bits));
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);

    // Headers over 4,096 bits cross a 4 KB page 64 bytes into their uncached part.
    if (bits > 4096) begin
      bit [39:0] page = env.mem.alloc(3 * 4096, 4096);
      job.desc[EZ_D_HDR_ADDR+:40] = page + 4096 - 192;
      env.mem.write_bytes(job.desc[EZ_D_HDR_ADDR+:40], job.header);
    end
    if (job.desc[EZ_D_HDR_BITS+:13] != bits)
      ez_log::error($sformatf("%s: descriptor header_bits %0d", job.name, job.desc[EZ_D_HDR_BITS+:13]));
    return job;
  endfunction

  virtual task body();
    int dram_bits[$] = '{1024, 1025, 0, 8000, 1500, 8191};
    int stream_bits[$] = '{1500, 1023, 8000, 0, 1025, 2049};
    env.host.setup_queue(2, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);

    // a zero length is an ordinary slice with the model's own header
    foreach (dram_bits[i]) begin
      if (dram_bits[i] == 0) env.post(2, small_job(0, 0, 6), 0);
      else env.post(2, header_job(dram_bits[i], 0, dram_bits[i] == 1500), 0);
    end
    foreach (stream_bits[i]) begin
      if (stream_bits[i] == 0) env.post(6, small_job(0, 1, 6), 0);
      else env.post(6, header_job(stream_bits[i], 1, stream_bits[i] == 1500), 0);
    end
    env.host.write_tail(2);
    env.host.write_tail(6);
    env.wait_done(max_cycles);

    $display("header tail reads: %0d bursts on ID 3", env.mem.read_bursts[EZ_ARID_HDR]);
    if (env.mem.read_bursts[EZ_ARID_HDR] == 0)
      ez_log::error("headers beyond 1,024 bits were coded without a read on ID 3");
  endtask
endclass

// A stream queue disabled and enabled again while its picked packet waits unread at the head.
class ez_test_reenable_quick extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_job stream_job(int first_mb, int mb_count);
    ez_slice slice = small_slice(8);
    slice.width = 8;
    slice.height = 4;
    slice.first_mb = first_mb;
    slice.mb_count = mb_count;
    slice.pcm_pct = 0;
    return env.encode_job(slice, 1);
  endfunction

  virtual task body();
    ez_slice slice = small_slice(24);
    ez_job running;
    ez_job picked;
    ez_job later[$];
    bit seen;
    bit [31:0] value;
    env.source.gap_pct = 0;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(5, 0, 1, 0, 1, 4, 4);

    // a long DRAM-fed slice keeps the engine off the stream
    slice.width = 8;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = 24;
    slice.heavy = 1;
    slice.pcm_pct = 0;
    running = env.encode_job(slice, 0);
    env.post(0, running);
    wait_qreg_bits(0, EZ_QREG_STATUS, 32'h4, 20000, seen);
    if (!seen) ez_log::error("queue 0 never started its slice");

    // picked as the lookahead job, its packet unread
    picked = stream_job(0, 4);
    env.post(5, picked);
    wait_qreg_bits(5, EZ_QREG_STATUS, 32'h8, 20000, seen);
    if (!seen) ez_log::error("queue 5 never held the lookahead job");

    // The picked packet may be lost, and its job then ends short of records.
    picked.other_status.push_back(EZ_ST_ENC_SHORT);
    env.host.disable_queue(5);
    env.host.enable_queue(5);
    for (int i = 0; i < 3; i++) begin
      later.push_back(stream_job(8 + 8 * i, 2));
      env.post(5, later[i]);
    end
    while (env.source.pending() > 0) env.wait_cycles(10);
    env.wait_cycles(20);
    env.host.qread(0, EZ_QREG_STATUS, value);
    if (!value[2])
      ez_log::error("queue 0 finished before the packets sent after the enable were buffered");

    // A purged packet never comes back, so wait a bounded time and report what is missing.
    for (int waited = 0; env.sb.outstanding() > 0 && waited < 50000; waited += 100)
      env.wait_cycles(100);
    if (env.sb.outstanding() > 0) env.dump_state();
    env.wait_cycles(env.host.poll_interval + 100);
    if (picked.done)
      $display("picked job of the disabled queue ended with status %h", picked.completion[7:0]);
    foreach (later[i])
      if (!later[i].done || later[i].completion[7:0] != EZ_ST_OK)
        ez_log::error($sformatf("packet %0d sent after the enable was not coded", i));
  endtask
endclass

// Levels steered so that the arithmetic encoder holds more than 64 outstanding bits at once.
class ez_test_long_outstanding extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Dense 8x8 blocks of small levels, steered, hold long runs in a few seeds out of a hundred,
  // so the seed is drawn again until the model's longest run passes 64 bits.
  function ez_job steered_job(output int longest);
    ez_slice slice;
    ez_job job;
    for (int tries = 0; tries < 400; tries++) begin
      slice = small_slice(12);
      slice.width = 4;
      slice.height = 3;
      slice.first_mb = 0;
      slice.mb_count = 12;
      slice.qp = 5 + (slice.gen_seed & 32'h7fff_ffff) % 40;
      slice.heavy = 1;
      slice.t8x8 = 1;
      slice.t8x8_pct = 100;
      slice.i16_pct = 0;
      slice.pcm_pct = 0;
      slice.level_limit_pct = 0;
      job = env.new_job("steered", slice, 0, 0);
      env.model_setup(slice);
      void'(ez_model_set(EZ_G_LEVEL_MAX, 3));
      void'(ez_model_set(EZ_G_STEER, 1));
      void'(ez_model_gen_slice(slice.gen_seed));
      void'(ez_model_write_header());
      job.status = ez_model_encode();
      longest = ez_model_get(EZ_RES_MAX_OUTSTANDING);
      if (job.status == EZ_ST_OK && longest > 64) break;
    end
    env.finish_encode_job(job, slice);
    return job;
  endfunction

  virtual task body();
    int longest;
    int best = 0;
    env.host.setup_queue(3, 0, 0, 0, 1, 4, 4);
    for (int i = 0; i < 3; i++) begin
      ez_job job = steered_job(longest);
      if (longest > best) best = longest;
      env.post(3, job);
    end
    env.wait_done(max_cycles);
    $display("METRIC long_outstanding_model_run_bits %0d", best);
    if (best <= 64) ez_log::error($sformatf("no steered slice holds more than 64 outstanding bits (longest %0d)", best));
  endtask
endclass

// A stream queue disabled while its running job reads its packet: the encode engine sees the
// end marker of the cut packet and ends the job, and the queue works again once re-enabled.
class ez_test_cut_running extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_job long_stream_job();
    ez_slice slice = small_slice(24);
    slice.width = 6;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = 24;
    slice.heavy = 1;
    slice.pcm_pct = 0;
    return env.encode_job(slice, 1);
  endfunction

  virtual task body();
    ez_job cut_job;
    bit seen;
    int start;
    bit [31:0] dropped;
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);

    // a slow packet, so that the job runs well ahead of the beats
    cut_job = long_stream_job();
    cut_job.status = EZ_ST_ENC_SHORT;
    cut_job.other_status.push_back(EZ_ST_OK);
    cut_job.check_fields = 0;
    cut_job.check_data = 0;
    env.source.gap_pct = 90;
    start = env.source.beats_sent;
    env.post(6, cut_job);
    wait_qreg_bits(6, EZ_QREG_STATUS, 32'h4, 40000, seen);
    if (!seen) ez_log::error("the stream job never started");
    while (env.source.beats_sent < start + 24) env.wait_cycles(1);
    env.host.disable_queue(6);
    env.source.gap_pct = 10;
    while (env.source.pending() > 0) env.wait_cycles(10);
    env.wait_done(max_cycles);
    env.host.qread(6, EZ_QREG_DROP_COUNT, dropped);
    $display("cut_running: job ended with status %h after %0d MBs, %0d beats dropped",
             cut_job.completion[EZ_C_STATUS+:8], cut_job.completion[EZ_C_MB_COUNT+:18], dropped);
    if (cut_job.done && cut_job.completion[EZ_C_STATUS+:8] == EZ_ST_OK &&
        cut_job.completion[EZ_C_MB_COUNT+:18] == 24)
      ez_log::error("the cut job coded every MB, so the cut came too late");
    if (dropped == 0) ez_log::error("no beat of the cut packet was dropped");

    // the queue carries on after the enable
    env.host.enable_queue(6);
    for (int i = 0; i < 2; i++) env.post(6, small_job(0, 1, 4));
    env.wait_done(max_cycles);
  endtask
endclass

// Decode jobs whose cabac_alignment_one_bits hold a zero end with DEC_SYNTAX, and the engine
// decodes the next slice.
class ez_test_dec_alignment extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Index in the NAL unit of RBSP byte n, past the start code, the header byte and the emulation
  // prevention bytes.
  function int nal_index(int n);
    int zeros = 0;
    int length = ez_model_buf_len(EZ_BUF_NAL);
    int i = 0;
    int count = 0;
    while (i + 2 < length && !(ez_model_buf_byte(EZ_BUF_NAL, i) == 0 &&
           ez_model_buf_byte(EZ_BUF_NAL, i + 1) == 0 && ez_model_buf_byte(EZ_BUF_NAL, i + 2) == 1))
      i++;
    for (i = i + 4; i < length; i++) begin
      int value = ez_model_buf_byte(EZ_BUF_NAL, i);
      if (zeros >= 2 && value == 3) begin
        zeros = 0;
        continue;
      end
      if (count == n) return i;
      count++;
      zeros = (value == 0) ? zeros + 1 : 0;
    end
    return -1;
  endfunction

  // The header's length is drawn until it leaves alignment bits, and the first of them is cleared
  // unless that would make an emulation prevention pattern.
  function ez_job misaligned_job(bit stream);
    ez_slice slice;
    ez_job job;
    for (int tries = 0; tries < 200; tries++) begin
      int header_bits;
      int index;
      int value;
      slice = small_slice(6);
      slice.idr = $urandom_range(1);
      slice.nal_ref_idc = $urandom_range(3, slice.idr);
      job = env.new_job("dec_align", slice, 1, stream);
      env.model_setup(slice);
      void'(ez_model_gen_slice(slice.gen_seed));
      header_bits = ez_model_write_header();
      void'(ez_model_encode());
      if (header_bits % 8 == 0) continue;
      index = nal_index(header_bits / 8);
      if (index < 2) continue;
      value = ez_model_buf_byte(EZ_BUF_NAL, index) & ~(8'h80 >> (header_bits % 8));
      if (value <= 3 && ez_model_buf_byte(EZ_BUF_NAL, index - 1) == 0 &&
          ez_model_buf_byte(EZ_BUF_NAL, index - 2) == 0)
        continue;
      ez_model_buf_set_byte(EZ_BUF_NAL, index, value);
      env.finish_decode_job(job, slice);
      if (job.status == EZ_ST_DEC_SYNTAX) return job;
    end
    ez_log::error("no slice could be given a zero alignment bit");
    return job;
  endfunction

  virtual task body();
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(5, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 4; i++) begin
      int q = i % 2 ? 5 : 1;
      env.post(q, misaligned_job(q == 5));
      env.post(q, small_job(1, q == 5));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// Records that only CAVLC can code, sent to CABAC encode jobs (P_8x8ref0, and an 8x8 transform
// MB with a luma CBP bit and no category 5 block for it). Each must end with ENC_RECORD at its MB,
// and the good slice behind it must code.
class ez_test_cabac_cavlc_records extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Change one MB of a generated P slice. Returns 0 when the slice has no MB to change.
  function bit make_cavlc_only(int kind);
    for (int k = 0; k < ez_model_get(EZ_RES_MB_COUNT); k++) begin
      int start = ez_model_rec_start(EZ_BUF_REC, k);
      bit [127:0] header;
      ez_model_buf_beat(EZ_BUF_REC, start, header);
      if (header[EZ_R_SKIP]) continue;
      if (kind == 0 && header[EZ_R_MB_TYPE+:6] == 6'd3) begin
        header[EZ_R_MB_TYPE+:6] = 6'd4;
        ez_model_buf_set_beat(EZ_BUF_REC, start, header);
        return 1;
      end
      if (kind == 1 && header[EZ_R_T8X8] && header[EZ_R_CBP+:4] != 4'hf) begin
        for (int block = 0; block < 4; block++)
          if (!header[EZ_R_CBP+block]) begin
            header[EZ_R_CBP+block] = 1'b1;
            break;
          end
        ez_model_buf_set_beat(EZ_BUF_REC, start, header);
        return 1;
      end
    end
    return 0;
  endfunction

  function ez_job cavlc_only_job(int kind, bit stream);
    ez_slice slice = small_slice(12);
    ez_job job = env.new_job(kind == 0 ? "encref0" : "enc8x8empty", slice, 0, stream);
    bit found = 0;
    slice.slice_type = EZ_SLICE_P;
    slice.idr = 0;
    slice.intra_pct = 0;
    slice.skip_pct = 0;
    slice.t8x8 = 1;
    slice.t8x8_pct = 100;
    slice.nref0 = $urandom_range(3);
    for (int draw = 0; draw < 64 && !found; draw++) begin
      slice.gen_seed++;
      env.model_setup(slice);
      void'(ez_model_gen_slice(slice.gen_seed));
      void'(ez_model_write_header());
      found = make_cavlc_only(kind);
    end
    if (!found) ez_log::error($sformatf("%s: no slice with an MB to change", job.name));
    job.write_out = 0;
    job.status = ez_model_encode();
    if (job.status != EZ_ST_ENC_RECORD)
      ez_log::error($sformatf("%s: the model codes the record with status %h", job.name,
                              job.status));
    env.finish_encode_job(job, slice);
    return job;
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);
    for (int i = 0; i < 8; i++) begin
      int q = (i % 2) ? 6 : 0;
      env.post(q, cavlc_only_job(i / 2 % 2, q == 6));
      env.post(q, small_job(0, q == 6, 6));
    end
    env.wait_done(max_cycles);
  endtask
endclass

function automatic ez_test make_review_test(string name, ez_env env);
  ez_test_stream_batch_head stream_batch_head;
  ez_test_long_header long_header;
  ez_test_reenable_quick reenable_quick;
  ez_test_long_outstanding long_outstanding;
  ez_test_cut_running cut_running;
  ez_test_dec_alignment dec_alignment;
  ez_test_cabac_cavlc_records cabac_cavlc_records;
  case (name)
    "stream_batch_head": begin
      stream_batch_head = new(env);
      return stream_batch_head;
    end
    "long_header": begin
      long_header = new(env);
      return long_header;
    end
    "reenable_quick": begin
      reenable_quick = new(env);
      return reenable_quick;
    end
    "long_outstanding": begin
      long_outstanding = new(env);
      return long_outstanding;
    end
    "cut_running": begin
      cut_running = new(env);
      return cut_running;
    end
    "dec_alignment": begin
      dec_alignment = new(env);
      return dec_alignment;
    end
    "cabac_cavlc_records": begin
      cabac_cavlc_records = new(env);
      return cabac_cavlc_records;
    end
    default: return null;
  endcase
endfunction
