// A live job posted while a batch slice runs replaces the batch lookahead job and is the next slice
// on the engine.
class ez_test_replace extends ez_test;
  string mode;
  bit decode;
  int batch_queue = 12;
  int live_queue = 2;
  int cpl_log2 = 4;
  ez_job live_jobs[$];
  realtime live_posted[$];
  string live_case[$];
  realtime desc_request[bit [39:0]];  // AR of the latest descriptor read, by address
  realtime desc_return[bit [39:0]];  // its last R beat
  bit [39:0] read_address[$];  // every descriptor read, in AR order
  realtime read_issued[$];
  realtime read_returned[$];
  realtime refill_posted[$];
  real slice_cycles;
  bit [39:0] any_read_address[$];  // every read burst, in AR order
  realtime any_read_issued[$];

  // A live job ran next while a batch job whose input had been read at its pick ran later.
  covergroup replace_cg with function sample (bit decode);
    replaced_pick_read_and_run_later: coverpoint decode {
      bins encode = {0};
      bins decode = {1};
    }
  endgroup

  function new(ez_env env, string mode);
    super.new(env);
    this.mode = mode;
    replace_cg = new();
  endfunction

  // The input of a job ends at in_len bytes, or at its record beats on an encode job.
  function bit reads_input(ez_job job, bit [39:0] address);
    longint length = job.desc[EZ_D_IN_LEN+:32];
    if (!job.decode) length = 16 * job.records.size();
    return !job.stream && address >= job.in_addr() && address < job.in_addr() + length;
  endfunction

  // A batch job started after the live job whose input was read before the live job started and
  // after the slice ahead of the running one ended. Only the replaced pick reads it there.
  function bit replaced_read(realtime window_start, realtime live_first, ez_job order[$],
                             int next_index);
    for (int j = next_index + 1; j < order.size(); j++) begin
      bit live = 0;
      foreach (live_jobs[r]) if (live_jobs[r] == order[j]) live = 1;
      if (live) continue;
      foreach (any_read_address[i])
        if (any_read_issued[i] >= window_start && any_read_issued[i] < live_first &&
            reads_input(order[j], any_read_address[i]))
          return 1;
    end
    return 0;
  endfunction

  // Descriptor reads (ID 0) by the address of their first line.
  task watch_descriptors();
    virtual ez_axi_if axi = env.mem.vif;
    bit [39:0] open_reads[$];
    int open_index[$];
    forever begin
      @(posedge env.ctl.clk);
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        any_read_address.push_back(axi.araddr);
        any_read_issued.push_back($realtime);
      end
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.arid == 4'd0) begin
        open_reads.push_back(axi.araddr);
        open_index.push_back(read_address.size());
        read_address.push_back(axi.araddr);
        read_issued.push_back($realtime);
        read_returned.push_back(-1.0);
        desc_request[axi.araddr] = $realtime;
        desc_return.delete(axi.araddr);
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rid == 4'd0 && axi.rlast === 1'b1 &&
          open_reads.size() > 0) begin
        desc_return[open_reads.pop_front()] = $realtime;
        read_returned[open_index.pop_front()] = $realtime;
      end
    end
  endtask

  function ez_job slice_job(int mb_count, bit heavy, int seed);
    ez_slice slice = small_slice(12);
    slice.width = 11;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = mb_count;
    slice.qp = 22;
    slice.pcm_pct = 0;
    slice.heavy = heavy;
    slice.chroma = 1;
    slice.t8x8 = 1;
    slice.gen_seed = seed;
    return decode ? env.decode_job(slice, 0) : env.encode_job(slice, 0);
  endfunction

  // Cycles of a round trip from a DESC_TAIL write to the live job's input reads: the write on
  // the host port, the descriptor read and the input read.
  function real round_trip();
    return 2.0 * env.mem.read_latency_max + 64.0;
  endfunction

  function int runs_seen();
    ez_bin_run runs[$];
    env.coder_runs(decode, runs);
    return runs.size();
  endfunction

  function ez_bin_run latest_run();
    ez_bin_run runs[$];
    env.coder_runs(decode, runs);
    return runs.size() > 0 ? runs[$] : null;
  endfunction

  // Wait until the last live job is done and the engine starts coding another slice, which is
  // then a batch slice, and return its run.
  task next_slice(output ez_bin_run run);
    int count;
    for (int waited = 0; live_jobs.size() > 0 && !live_jobs[$].done && waited < 400000; waited++)
      env.wait_cycles(1);
    count = runs_seen();
    run = null;
    for (int waited = 0; runs_seen() == count && waited < 400000; waited++) env.wait_cycles(1);
    if (runs_seen() == count) ez_log::error("no further slice started on the engine");
    else run = latest_run();
  endtask

  task keep_batch_busy(int q, int depth, int mb_count, bit heavy);
    while (env.sb.pending[q].size() < depth) env.post(q, slice_job(mb_count, heavy, 7));
  endtask

  task post_live(string label, int mb_count = 4);
    ez_job job = slice_job(mb_count, 0, $urandom);
    env.post(live_queue, job);
    live_jobs.push_back(job);
    live_posted.push_back($realtime);
    live_case.push_back(label);
  endtask

  // One slice of the batch queue alone gives the length of every later batch slice, since all of
  // them code the same records.
  task measure_slice(int mb_count, bit heavy);
    ez_bin_run run;
    ez_job job = slice_job(mb_count, heavy, 7);
    env.post(batch_queue, job);
    env.wait_done(max_cycles);
    run = latest_run();
    slice_cycles = run == null ? 0.0 : env.to_cycles(run.last - run.first);
    $display("a batch slice codes its bins in %0.0f cycles", slice_cycles);
  endtask

  // Live posts at points of a long batch slice: early, in the middle, late, one round trip before
  // its last bin and after the last moment at which the bound still holds.
  task points();
    real fractions[$] = '{0.05, 0.5, 0.9};
    measure_slice(24, 1);
    foreach (fractions[i]) one_point($sformatf("at %0.0f%% of the slice", 100 * fractions[i]),
                                     fractions[i] * slice_cycles);
    one_point("one round trip before the last bin", slice_cycles - round_trip() - 32.0);
    one_point("after the last moment", slice_cycles - 16.0);
  endtask

  task one_point(string label, real offset);
    ez_bin_run run;
    keep_batch_busy(batch_queue, 3, 24, 1);
    next_slice(run);
    if (run == null) return;
    env.wait_cycles(offset > 0 ? int'(offset) : 0);
    post_live(label);
  endtask

  // The engine picks the lookahead job as it starts a slice, and the pick of a batch job starts
  // the head-cache refill of its queue. The live job is posted from 60 cycles before the running
  // slice's last bin to 240 after it, and reads of 20 to 250 cycles make its descriptor return
  // before the refill's in some rounds and after it in others.
  task refill();
    measure_slice(12, 0);
    for (int round = 0; round < 16; round++) begin
      ez_bin_run run;
      keep_batch_busy(batch_queue, 4, 12, 0);
      next_slice(run);
      if (run == null) return;
      env.wait_cycles(int'(slice_cycles) - 60 + 20 * round);
      refill_posted.push_back($realtime);
      post_live($sformatf("refill round %0d", round));
    end
  endtask

  // Four replacements in a row on a batch queue with a four-entry completion ring.
  task ring();
    measure_slice(12, 0);
    for (int round = 0; round < 4; round++) begin
      ez_bin_run run;
      keep_batch_busy(batch_queue, 3, 12, 0);
      next_slice(run);
      if (run == null) return;
      env.wait_cycles($urandom_range(int'(slice_cycles / 2), 40));
      post_live($sformatf("replacement %0d on the small ring", round));
    end
  endtask

  // The batch queue is aborted around the cycle in which the live queue becomes eligible, at
  // offsets of -6 to 5 cycles from the return of the live descriptor. The host port cannot place
  // the abort in one exact cycle, so the sweep is what reaches it. The jobs that the abort leaves
  // in the ring run once the queue is enabled again.
  task abort_sweep();
    measure_slice(12, 0);
    for (int round = 0; round < 12; round++) begin
      ez_bin_run run;
      bit [39:0] live_slot;
      realtime mark;
      int offset = round - 6;
      env.host.setup_queue(batch_queue, decode, 0, 1, 1, 4, cpl_log2);
      for (int k = 0; k < 3; k++) begin
        ez_job job = slice_job(12, 0, 7);
        job.other_status = '{EZ_ST_ABORTED};
        job.check_fields = 0;
        env.post(batch_queue, job);
      end
      next_slice(run);
      if (run == null) return;
      env.wait_cycles(int'(slice_cycles / 3));
      live_slot = env.host.queues[live_queue].desc_base + 64 * env.host.queues[live_queue].tail;
      mark = $realtime;
      post_live($sformatf("abort offset %0d", offset));
      for (int waited = 0; !(desc_request.exists(live_slot) && desc_request[live_slot] > mark) &&
           waited < 2000; waited++)
        env.wait_cycles(1);
      if (offset < 0) begin
        env.wait_cycles(env.mem.read_latency_min + offset);
      end else begin
        for (int waited = 0; !desc_return.exists(live_slot) && waited < 2000; waited++)
          env.wait_cycles(1);
        env.wait_cycles(offset);
      end
      env.host.abort_queue(batch_queue);
      env.wait_cycles(4000);
      env.host.enable_queue(batch_queue);
      env.wait_done(max_cycles);
    end
  endtask

  // A live job's wait: random posts across many batch slices.
  task wait_bound();
    measure_slice(12, 0);
    for (int round = 0; round < 10; round++) begin
      ez_bin_run run;
      keep_batch_busy(batch_queue, 3, 12, 0);
      next_slice(run);
      if (run == null) return;
      env.wait_cycles($urandom_range(int'(slice_cycles), 1));
      post_live($sformatf("random post %0d", round));
    end
  endtask

  // The running slice at each live post and the slice after it, in engine order. A live job posted
  // at least one round trip before the running slice's last bin must come next, within 100 cycles
  // of that bin. One posted later waits at most a round trip beyond its post and one more slice.
  function void check_live();
    ez_bin_run run_of[ez_job];
    ez_job order[$];
    int judged = 0;
    if (mode == "replace_abort") return;
    if (!env.attribute_runs(decode, run_of)) return;
    foreach (run_of[job]) order.push_back(job);
    order.sort(job) with (run_of[job].first);
    foreach (live_jobs[r]) begin
      int k;
      ez_bin_run running;
      ez_job next;
      real lead;
      real gap;
      if (!run_of.exists(live_jobs[r])) begin
        ez_log::error($sformatf("%s (%s): the live job has no coder run", live_jobs[r].name,
                                live_case[r]));
        continue;
      end
      for (k = order.size() - 1; k >= 0; k--) if (run_of[order[k]].first <= live_posted[r]) break;
      if (k < 0 || k + 1 >= order.size()) continue;
      running = run_of[order[k]];
      next = order[k+1];
      lead = env.to_cycles(running.last - live_posted[r]);
      gap = env.to_cycles(run_of[next].first - running.last);
      if (next == live_jobs[r] &&
          replaced_read(k > 0 ? run_of[order[k-1]].last : 0.0, run_of[next].first, order, k + 1))
        replace_cg.sample(decode);
      $display("REPLACE %s %s: posted %0.0f cycles before the last bin of %s, next slice %s after %0.0f cycles",
               decode ? "dec" : "enc", live_case[r], lead, order[k].name, next.name, gap);
      if (lead >= round_trip()) begin
        judged++;
        if (next != live_jobs[r])
          ez_log::error($sformatf("%s (%s): %s ran before the live job posted %0.0f cycles before the running slice's last bin",
                                  live_jobs[r].name, live_case[r], next.name, lead));
        else if (gap > 100.0)
          ez_log::error($sformatf("%s (%s): %0.0f cycles from the running slice's last bin to the live job's first, above 100",
                                  live_jobs[r].name, live_case[r], gap));
      end else if (next != live_jobs[r] && (k + 2 >= order.size() || order[k+2] != live_jobs[r])) begin
        ez_log::error($sformatf("%s (%s): posted late, and more than one slice ran before it",
                                live_jobs[r].name, live_case[r]));
      end
    end
    $display("%0d of %0d live posts on %s judged against the bound", judged, live_jobs.size(),
             decode ? "decode" : "encode");
    if (judged == 0 && mode != "replace_refill") ez_log::error("no live post was judged");
  endfunction

  // A round is classed by when the live descriptor returned, against the batch queue's first
  // descriptor read after the post. That read is the pick's refill or the reload of a replaced
  // slot, which the port cannot tell apart, so the classes are reported and not judged.
  function void check_refill();
    bit [39:0] batch_low = env.host.queues[batch_queue].desc_base;
    bit [39:0] batch_high = batch_low + 64 * env.host.queues[batch_queue].desc_size();
    bit [39:0] live_low = env.host.queues[live_queue].desc_base;
    bit [39:0] live_high = live_low + 64 * env.host.queues[live_queue].desc_size();
    int early = 0;
    int late = 0;
    int direct = 0;
    foreach (refill_posted[r]) begin
      int refill = -1;
      int live = -1;
      foreach (read_address[i]) begin
        if (read_issued[i] < refill_posted[r]) continue;
        if (refill < 0 && read_address[i] >= batch_low && read_address[i] < batch_high) refill = i;
        if (live < 0 && read_address[i] >= live_low && read_address[i] < live_high) live = i;
      end
      if (refill < 0 || live < 0 || read_returned[refill] < 0 || read_returned[live] < 0) continue;
      if (read_returned[live] < read_issued[refill]) direct++;
      else if (read_returned[live] < read_returned[refill]) early++;
      else late++;
    end
    $display("live descriptors back before the pick %0d, between the pick and its refill %0d, after the refill %0d",
             direct, early, late);
  endfunction

  task one_engine(bit decode);
    this.decode = decode;
    live_jobs.delete();
    live_posted.delete();
    live_case.delete();
    refill_posted.delete();
    batch_queue = decode ? 12 : 4;
    live_queue = decode ? 10 : 2;
    env.host.setup_queue(live_queue, decode, 0, 0, 1, 4, 4);
    env.host.setup_queue(batch_queue, decode, 0, 1, 1, 4, cpl_log2);
    case (mode)
      "replace_points": points();
      "replace_refill": refill();
      "replace_ring": ring();
      "replace_abort": abort_sweep();
      default: wait_bound();
    endcase
    env.wait_done(max_cycles * 4);
    check_live();
    if (mode == "replace_refill") check_refill();
  endtask

  virtual task body();
    env.read_latency(40, 60);
    if (mode == "replace_refill") env.read_latency(20, 250);
    if (mode == "replace_ring") cpl_log2 = 2;
    fork
      watch_descriptors();
    join_none
    one_engine(0);
    one_engine(1);
  endtask
endclass

// est_bits of a slice whose MBs alternate between blocks of level 2 and blocks of level 15, so
// that the contexts swing from one MB to the next and the price of each MB from the snapshot
// before it runs far from its coded size. The scoreboard compares est_bits with the model's.
class ez_test_est_swing extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function void block(ref bit [127:0] beats[$], input int category, int index, int count,
                      int level);
    bit [127:0] mask = '0;
    bit [127:0] levels = '0;
    for (int i = 0; i < count; i++) mask[i] = 1'b1;
    mask[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
    mask[EZ_R_CAT+:4] = category;
    mask[EZ_R_BLK_IDX+:4] = index;
    beats.push_back(mask);
    for (int i = 0; i < count; i++) begin
      levels[16*(i%8)+:16] = i % 2 ? -level : level;
      if (i % 8 == 7 || i == count - 1) begin
        beats.push_back(levels);
        levels = '0;
      end
    end
  endfunction

  // Every MB is I_16x16 with AC and both chroma components coded, all coefficients present.
  function void swing_records(ez_slice slice, ref bit [127:0] records[$]);
    records.delete();
    for (int mb = slice.first_mb; mb < slice.first_mb + slice.mb_count; mb++) begin
      bit [127:0] header = '0;
      bit [127:0] blocks[$];
      int level = mb % 2 ? 15 : 2;
      block(blocks, 0, 0, 16, level);
      for (int b = 0; b < 16; b++) block(blocks, 1, b, 15, level);
      for (int c = 0; c < 2; c++) block(blocks, 3, c, 4, level);
      for (int b = 0; b < 8; b++) block(blocks, 4, b, 15, level);
      header[EZ_R_TAG+:4] = EZ_TAG_MB;
      header[EZ_R_MB_ADDR+:18] = mb;
      header[EZ_R_MB_TYPE+:6] = 1 + 4 * 2 + 12;
      header[EZ_R_BLOCKS+:6] = 27;
      records.push_back(header);
      foreach (blocks[i]) records.push_back(blocks[i]);
    end
  endfunction

  virtual task body();
    ez_slice slice = small_slice(4);
    ez_job job;
    slice.width = 8;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = 32;
    slice.chroma = 1;
    slice.qp = 26;
    job = env.plain_encode_job(slice);
    swing_records(slice, job.records);
    env.model_setup(slice);
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (job.records[i]) ez_model_buf_push_beat(EZ_BUF_REC, job.records[i]);
    if (ez_model_check_records() != EZ_ST_OK)
      ez_log::error($sformatf("the model rejects the swing records at MB %0d",
                              ez_model_get(EZ_RES_ERR_MB)));
    env.place_job(job, slice, 64 * job.records.size() + 64);
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.post(0, job);
    env.wait_done(max_cycles);
    if (env.sb.estimates_checked == 0) ez_log::error("no estimate was compared with the model");
  endtask
endclass

function automatic ez_test make_replace_test(string name, ez_env env);
  ez_test_replace replace;
  ez_test_est_swing est_swing;
  case (name)
    "replace_points", "replace_refill", "replace_ring", "replace_abort", "replace_wait": begin
      replace = new(env, name);
      return replace;
    end
    "est_swing": begin
      est_swing = new(env);
      return est_swing;
    end
    default: return null;
  endcase
endfunction
