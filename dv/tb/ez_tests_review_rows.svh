// Reads on m_axi by ID, with the time of each burst's address and of its last data beat.
class ez_read_trace;
  bit [3:0] ids[$];
  bit [39:0] addresses[$];
  realtime issued[$];
  realtime returned[$];

  task run(virtual ez_axi_if axi);
    int open[16][$];
    forever begin
      @(posedge axi.clk);
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        open[axi.arid].push_back(addresses.size());
        ids.push_back(axi.arid);
        addresses.push_back(axi.araddr);
        issued.push_back($realtime);
        returned.push_back(-1.0);
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1 &&
          open[axi.rid].size() > 0)
        returned[open[axi.rid].pop_front()] = $realtime;
    end
  endtask

  // Bursts of one ID that start inside [low, high) and were issued inside [first, last).
  function int count(bit [3:0] id, bit [39:0] low, bit [39:0] high, realtime first,
                     realtime last = -1.0);
    int found = 0;
    foreach (addresses[i])
      if (ids[i] == id && addresses[i] >= low && addresses[i] < high && issued[i] >= first &&
          (last < 0 || issued[i] < last))
        found++;
    return found;
  endfunction

  // Return of the latest such burst issued before a time, or -1 when it has not returned.
  function realtime last_return(bit [3:0] id, bit [39:0] low, bit [39:0] high, realtime last);
    realtime seen = -1.0;
    foreach (addresses[i])
      if (ids[i] == id && addresses[i] >= low && addresses[i] < high && issued[i] < last)
        seen = returned[i];
    return seen;
  endfunction
endclass

// A queue is aborted with a descriptor in its head cache. The host rewrites that descriptor in
// memory and enables the queue again, and the rewritten descriptor must run. The scoreboard holds
// the rewritten job, so a run of the stale copy fails on its tag, status or data.
class ez_test_abort_cached_head extends ez_test;
  ez_read_trace reads;
  int rounds_proved;

  function new(ez_env env);
    super.new(env);
    reads = new();
  endfunction

  function ez_job make_job(bit decode, int mb_count, bit heavy);
    ez_slice slice = small_slice(24);
    slice.width = 8;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = mb_count;
    slice.heavy = heavy;
    slice.pcm_pct = 0;
    return decode ? env.decode_job(slice, 0) : env.encode_job(slice, 0);
  endfunction

  function bit [39:0] slot_address(int q, ez_job job);
    return env.host.queues[q].desc_base + 64 * job.index;
  endfunction

  // Wait until the descriptor in a slot has been read and returned after a time.
  task wait_cached(int q, ez_job job, realtime posted, output bit seen);
    bit [39:0] slot = slot_address(q, job);
    seen = 0;
    for (int waited = 0; waited < 40000; waited++) begin
      realtime back = reads.last_return(EZ_ARID_DESC, slot, slot + 64, $realtime + 1.0);
      if (back >= 0 && reads.count(EZ_ARID_DESC, slot, slot + 64, posted) > 0) begin
        seen = 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // The stale job was read into the head cache before the abort and never ran. Its rewritten
  // descriptor was read after the enable and ran in its place.
  function void check_round(string label, int q, ez_job stale, ez_job fresh, realtime cached,
                            realtime aborted, realtime enabled);
    bit [39:0] slot = slot_address(q, stale);
    int errors_before = ez_log::errors;
    if (cached < 0 || cached >= aborted)
      ez_log::error($sformatf("%s: the head descriptor was not cached before the abort", label));
    if (reads.count(EZ_ARID_DESC, slot, slot + 64, enabled) == 0)
      ez_log::error($sformatf("%s: the slot was not read again after the enable", label));
    if (env.mem.first_read(stale.in_addr()) >= 0)
      ez_log::error($sformatf("%s: the stale job's input was read", label));
    if (env.mem.line_written(stale.out_addr()) >= 0 ||
        env.mem.last_response(stale.out_addr(), stale.out_cap() + 16) != 0)
      ez_log::error($sformatf("%s: the stale job wrote its output", label));
    if (!fresh.done || fresh.completion[EZ_C_STATUS+:8] != fresh.status)
      ez_log::error($sformatf("%s: the rewritten job did not complete with status %h", label,
                              fresh.status));
    if (ez_log::errors == errors_before) begin
      rounds_proved++;
      $display("%s: head cached %0.0f ns before the abort, the rewritten job ran", label,
               aborted - cached);
    end
  endfunction

  // An idle queue whose unread completion fills its two-entry ring, so that the head is cached
  // and not picked.
  task idle_round(int q, bit decode);
    string label = $sformatf("queue %0d, %s, idle", q, decode ? "decode" : "encode");
    ez_job first;
    ez_job stale;
    ez_job fresh;
    bit seen;
    realtime posted;
    realtime aborted;
    realtime enabled;
    env.host.setup_queue(q, decode, 0, 0, 1, 3, 1);
    env.host.queues[q].drain_delay = 1 << 30;
    first = make_job(decode, 4, 0);
    env.post(q, first);
    for (int waited = 0; env.mem.line_written(first.out_addr()) < 0 && waited < 40000; waited++)
      env.wait_cycles(1);
    env.wait_cycles(2000);

    posted = $realtime;
    stale = make_job(decode, 4, 0);
    env.post(q, stale);
    wait_cached(q, stale, posted, seen);
    env.wait_cycles(300);
    aborted = $realtime;
    env.host.abort_queue(q);
    env.wait_cycles(500);

    fresh = make_job(decode, 6, 0);
    env.mem.write_vector(slot_address(q, stale), fresh.desc, 64);
    env.sb.replace_job(stale, fresh);
    enabled = $realtime;
    env.host.enable_queue(q);
    env.host.queues[q].drain_delay = 0;
    env.wait_done(max_cycles);
    check_round(label, q, stale, fresh,
                seen ? reads.last_return(EZ_ARID_DESC, slot_address(q, stale),
                                         slot_address(q, stale) + 64, aborted) : -1.0,
                aborted, enabled);
  endtask

  // A long running job with the next job as the lookahead, so that the head cache holds the job
  // after them. The abort ends the first two and leaves the third in the ring.
  task busy_round(int q, bit decode);
    string label = $sformatf("queue %0d, %s, busy", q, decode ? "decode" : "encode");
    ez_job running;
    ez_job lookahead;
    ez_job stale;
    ez_job fresh;
    ez_job after;
    bit seen;
    realtime posted;
    realtime aborted;
    realtime enabled;
    env.host.setup_queue(q, decode, 0, 0, 1, 4, 4);
    running = make_job(decode, 24, 1);
    lookahead = make_job(decode, 4, 0);
    stale = make_job(decode, 4, 0);
    running.other_status.push_back(EZ_ST_ABORTED);
    lookahead.other_status.push_back(EZ_ST_ABORTED);
    posted = $realtime;
    env.post(q, running, 0);
    env.post(q, lookahead, 0);
    env.post(q, stale, 0);
    env.host.write_tail(q);
    wait_cached(q, stale, posted, seen);
    env.wait_cycles(200);
    aborted = $realtime;
    env.host.abort_queue(q);
    env.wait_cycles(2000);
    if (!running.done || running.completion[EZ_C_STATUS+:8] != EZ_ST_ABORTED)
      ez_log::error($sformatf("%s: the running job did not end ABORTED at the abort", label));

    fresh = make_job(decode, 6, 0);
    env.mem.write_vector(slot_address(q, stale), fresh.desc, 64);
    env.sb.replace_job(stale, fresh);
    enabled = $realtime;
    env.host.enable_queue(q);
    after = make_job(decode, 4, 0);
    env.post(q, after);
    env.wait_done(max_cycles);
    check_round(label, q, stale, fresh,
                seen ? reads.last_return(EZ_ARID_DESC, slot_address(q, stale),
                                         slot_address(q, stale) + 64, aborted) : -1.0,
                aborted, enabled);
  endtask

  virtual task body();
    env.read_latency(40, 60);
    fork
      reads.run(env.mem.vif);
    join_none
    idle_round(8, 0);
    busy_round(9, 0);
    idle_round(13, 1);
    busy_round(14, 1);
    if (rounds_proved != 4)
      $fatal(1, "abort_cached_head: %0d of 4 rounds showed a cached head replaced by its rewrite",
             rounds_proved);
  endtask
endclass

// A batch lookahead job with a 1,500-bit header is replaced by a live job with a 1,200-bit
// header. Both headers pass the 1,024 bits of the head cache, so each job has a header tail read.
// The scoreboard compares both NAL units with the model.
class ez_test_replace_long_header extends ez_test;
  ez_read_trace reads;
  int batch_queue = 4;
  int live_queue = 2;
  int replaced;
  int tail_back_first;

  function new(ez_env env);
    super.new(env);
    reads = new();
  endfunction

  // Random header bytes, so the job writes no parameter file for the ffmpeg check.
  function ez_job header_job(int bits, int mb_count, bit heavy);
    ez_slice slice = small_slice(24);
    ez_job job;
    slice.width = 11;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = mb_count;
    slice.heavy = heavy;
    slice.pcm_pct = 0;
    job = env.new_job("hdr", slice, 0, 0);
    job.name = $sformatf("%s_%0dbits", job.name, bits);
    job.write_out = 0;
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    ez_model_buf_clear(EZ_BUF_HDR);
    for (int i = 0; i < (bits + 7) / 8; i++) ez_model_buf_push_byte(EZ_BUF_HDR, $urandom_range(255));
    void'(ez_model_set(EZ_P_HDR_BITS, bits));
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);
    if (job.desc[EZ_D_HDR_BITS+:13] != bits)
      ez_log::error($sformatf("%s: descriptor header_bits %0d", job.name,
                              job.desc[EZ_D_HDR_BITS+:13]));
    return job;
  endfunction

  // The running slice has the model's own short header.
  function ez_job long_job();
    ez_slice slice = small_slice(24);
    slice.width = 11;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = 24;
    slice.heavy = 1;
    slice.pcm_pct = 0;
    return env.encode_job(slice, 0);
  endfunction

  function bit [39:0] header_low(ez_job job);
    return job.desc[EZ_D_HDR_ADDR+:40];
  endfunction

  function bit [39:0] header_high(ez_job job);
    return header_low(job) + job.header.size();
  endfunction

  // The batch job's header tail was read before the live job was posted, so it had been picked.
  // The live job then ran ahead of it, which only a replacement allows, and the batch job read its
  // tail again for its second pick.
  function void check_round(string label, ez_job running, ez_job batch, ez_job live,
                            realtime live_posted);
    int early = reads.count(EZ_ARID_HDR, header_low(batch), header_high(batch), 0.0, live_posted);
    int later = reads.count(EZ_ARID_HDR, header_low(batch), header_high(batch), live_posted);
    realtime back = reads.last_return(EZ_ARID_HDR, header_low(batch), header_high(batch),
                                      live_posted);
    realtime running_first = env.output_first(running);
    realtime live_first = env.output_first(live);
    realtime batch_first = env.output_first(batch);
    if (!live.done || !batch.done || live_first < 0 || batch_first < 0) begin
      ez_log::error($sformatf("%s: the live or the batch job has no output", label));
      return;
    end
    if (reads.count(EZ_ARID_HDR, header_low(live), header_high(live), 0.0) == 0)
      ez_log::error($sformatf("%s: the live job's header tail was never read", label));
    if (early == 0 || later == 0 || !(running_first < live_first && live_first < batch_first)) begin
      ez_log::error($sformatf("%s: no replacement (batch tail reads %0d before the live post and %0d after, first output of the running job %0.0f ns, live %0.0f ns, batch %0.0f ns)",
                              label, early, later, running_first, live_first, batch_first));
      return;
    end
    replaced++;
    if (back >= 0 && back < live_posted) tail_back_first++;
    $display("%s: replaced, the batch header tail %s when the live job was posted", label,
             back >= 0 && back < live_posted ? "had returned" : "was in flight");
  endfunction

  // The running slice and the batch job go in with one DESC_TAIL write, so the batch job is
  // the lookahead from the running slice's start. The live job is posted at an offset after the
  // batch job's header tail read is issued.
  task round(int offset);
    string label = $sformatf("live post %0d cycles after the batch tail read", offset);
    ez_job running = long_job();
    ez_job batch = header_job(1500, 6, 0);
    ez_job live = header_job(1200, 6, 0);
    realtime start = $realtime;
    realtime live_posted;
    env.post(batch_queue, running, 0);
    env.post(batch_queue, batch, 0);
    env.host.write_tail(batch_queue);
    for (int waited = 0;
         reads.count(EZ_ARID_HDR, header_low(batch), header_high(batch), start) == 0 &&
         waited < 40000; waited++)
      env.wait_cycles(1);
    env.wait_cycles(offset);
    live_posted = $realtime;
    env.post(live_queue, live);
    env.wait_done(max_cycles);
    check_round(label, running, batch, live, live_posted);
  endtask

  virtual task body();
    int offsets[$] = '{0, 30, 80, 400, 1200};
    env.read_latency(40, 60);
    fork
      reads.run(env.mem.vif);
    join_none
    env.host.setup_queue(live_queue, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(batch_queue, 0, 0, 1, 1, 4, 4);
    foreach (offsets[i]) round(offsets[i]);
    $display("%0d of %0d rounds replaced the batch job, %0d with its header tail back", replaced,
             offsets.size(), tail_back_first);
    if (replaced != offsets.size())
      $fatal(1, "replace_long_header: %0d of %0d rounds replaced the batch job", replaced,
             offsets.size());
  endtask
endclass

function automatic ez_test make_review_rows_test(string name, ez_env env);
  ez_test_abort_cached_head abort_cached_head;
  ez_test_replace_long_header replace_long_header;
  case (name)
    "abort_cached_head": begin
      abort_cached_head = new(env);
      return abort_cached_head;
    end
    "replace_long_header": begin
      replace_long_header = new(env);
      return replace_long_header;
    end
    default: return null;
  endcase
endfunction
