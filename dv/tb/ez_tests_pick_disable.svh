// LOOKAHEAD JOB PICKED BEFORE A DISABLE
// A batch DRAM-fed queue runs a 30-MB job and holds a 3-MB job as its engine's lookahead when the
// host disables it. The host then either turns the queue to the other direction and posts two jobs
// there (+CASE=dir) or points it at a new descriptor ring of zeros and posts one job at DESC_TAIL
// (+CASE=ring), and enables it again. A live DRAM-fed queue of the same engine then gets a job while
// the 30-MB job still runs. +DECODE=1 starts the batch queue in the decode direction. Without the
// plusargs both are drawn from the seed.
class ez_test_lookahead_disable extends ez_test_lookahead;
  bit ring_case;
  bit old_decode;
  int wait_max = 20000;
  string label;
  ez_ring_watch watch;
  ez_job running;
  ez_job lookahead;
  ez_job live;
  ez_job after[$];  // posted on the batch queue after the disable
  realtime live_enabled;

  function new(ez_env env);
    string name;
    int value;
    super.new(env, "lookahead_disable");
    ring_case = $urandom_range(1);
    old_decode = $urandom_range(1);
    if ($value$plusargs("CASE=%s", name)) begin
      if (name != "dir" && name != "ring")
        ez_log::error($sformatf("+CASE=%s names no case (dir or ring)", name));
      ring_case = (name == "ring");
    end
    if ($value$plusargs("DECODE=%d", value)) old_decode = (value != 0);
    batch_queue = $urandom_range(15);
    live_queue = (batch_queue + $urandom_range(15, 1)) % 16;
    label = $sformatf("%s, %s first", ring_case ? "new descriptor ring" : "direction change",
                      old_decode ? "decode" : "encode");
  endfunction

  // HELPERS
  function ez_job job_of(bit job_decode, int mb_count, int seed);
    ez_slice slice = small_slice(12);
    slice.width = 11;
    slice.height = 4;
    slice.first_mb = 0;
    slice.mb_count = mb_count;
    slice.qp = 22;
    slice.pcm_pct = 0;
    slice.chroma = 1;
    slice.t8x8 = 1;
    slice.gen_seed = seed;
    return job_decode ? env.decode_job(slice, 0) : env.encode_job(slice, 0);
  endfunction

  // Input reads and output writes of an engine's jobs use one ID, 1 for encode and 2 for decode.
  function bit [3:0] data_id(bit job_decode);
    return job_decode ? 4'd2 : 4'd1;
  endfunction

  function longint input_length(ez_job job);
    return job.desc[EZ_D_IN_LEN+:32];
  endfunction

  function bit [39:0] record_address(ez_job job);
    return env.host.queues[job.queue].cpl_base + 32 * job.cpl_slot;
  endfunction

  // First ID 0 write over the job's completion slot, or -1
  function longint record_issued(ez_job job);
    bit [39:0] low = record_address(job);
    foreach (watch.writes[i])
      if (watch.writes[i].id == 4'd0 && watch.writes[i].low < low + 32 && watch.writes[i].high > low)
        return watch.writes[i].issued;
    return -1;
  endfunction

  function string seen_ids(bit write, bit [39:0] low, longint size);
    string text = "";
    if (write) begin
      foreach (watch.writes[i])
        if (watch.writes[i].low < low + size && watch.writes[i].high > low)
          text = {text, $sformatf(" %0d", watch.writes[i].id)};
    end else begin
      foreach (watch.reads[i])
        if (watch.reads[i].low < low + size && watch.reads[i].high > low)
          text = {text, $sformatf(" %0d", watch.reads[i].id)};
    end
    return text;
  endfunction

  // The queue's STATUS reads 0xD (enabled, a job running and one held as the lookahead, ring
  // empty) and the lookahead job's input read has started.
  task wait_lookahead(output bit seen);
    bit [31:0] status = '0;
    seen = 0;
    for (int waited = 0; waited < wait_max && !seen; waited += 10) begin
      env.host.qread(batch_queue, EZ_QREG_STATUS, status);
      seen = status[3:0] == 4'hd &&
             watch.first_read(data_id(old_decode), lookahead.in_addr(), input_length(lookahead)) >= 0;
      if (!seen) env.wait_cycles(10);
    end
    if (!seen)
      ez_log::error($sformatf("%s: queue %0d STATUS %h, %s's input %s read after %0d cycles", label,
                              batch_queue, status, lookahead.name,
                              watch.first_read(data_id(old_decode), lookahead.in_addr(),
                                               input_length(lookahead)) >= 0 ? "was" : "not",
                              wait_max));
  endtask

  // CHECKS
  // The lookahead job completes as picked, and only the old engine's ID touches its buffers.
  function void check_lookahead();
    bit [3:0] id = data_id(old_decode);
    int reads = 0;
    bit [255:0] record = lookahead.completion;
    foreach (watch.reads[i])
      if (watch.reads[i].low < lookahead.in_addr() + input_length(lookahead) &&
          watch.reads[i].high > lookahead.in_addr()) begin
        reads++;
        if (watch.reads[i].id != id) begin
          ez_log::error($sformatf("%s: %s's input read with ID %0d at %h, the %s engine reads with ID %0d (IDs seen:%s)",
                                  label, lookahead.name, watch.reads[i].id, watch.reads[i].low,
                                  old_decode ? "decode" : "encode", id,
                                  seen_ids(0, lookahead.in_addr(), input_length(lookahead))));
          break;
        end
      end
    if (reads == 0) ez_log::error($sformatf("%s: %s's input was never read", label, lookahead.name));
    foreach (watch.writes[i])
      if (watch.writes[i].low < lookahead.out_addr() + lookahead.out_cap() &&
          watch.writes[i].high > lookahead.out_addr() && watch.writes[i].id != id) begin
        ez_log::error($sformatf("%s: %s's output written with ID %0d (IDs seen:%s)", label,
                                lookahead.name, watch.writes[i].id,
                                seen_ids(1, lookahead.out_addr(), lookahead.out_cap())));
        break;
      end
    if (!lookahead.done) begin
      ez_log::error($sformatf("%s: %s never completed", label, lookahead.name));
      return;
    end
    $display("LOOKAHEAD_DISABLE %s: %s completed in slot %0d with status %h, user_tag %h, mb_count %0d",
             label, lookahead.name, lookahead.cpl_slot, record[EZ_C_STATUS+:8],
             record[EZ_C_USER_TAG+:32], record[EZ_C_MB_COUNT+:18]);
    if (record[EZ_C_USER_TAG+:32] != lookahead.tag || record[EZ_C_STATUS+:8] != lookahead.status ||
        record[EZ_C_MB_COUNT+:18] != lookahead.mb_count)
      ez_log::error($sformatf("%s: the lookahead job %s (user_tag %h) completed with user_tag %h, status %h and mb_count %0d, the model gives status %h and mb_count %0d",
                              label, lookahead.name, lookahead.tag, record[EZ_C_USER_TAG+:32],
                              record[EZ_C_STATUS+:8], record[EZ_C_MB_COUNT+:18], lookahead.status,
                              lookahead.mb_count));
  endfunction

  // Every job has exactly one completion, and no completion carries a user_tag of no job.
  task check_completions();
    ez_job jobs[$] = '{running, lookahead, live};
    int batch_jobs = 2 + after.size();
    foreach (after[k]) jobs.push_back(after[k]);
    foreach (jobs[j]) begin
      int count = 0;
      foreach (env.sb.finished[i])
        if (env.sb.finished[i].completion[EZ_C_USER_TAG+:32] == jobs[j].tag) count++;
      if (count != 1)
        ez_log::error($sformatf("%s: %0d completions carry the user_tag %h of %s", label, count,
                                jobs[j].tag, jobs[j].name));
    end
    foreach (env.sb.finished[i]) begin
      bit [31:0] tag = env.sb.finished[i].completion[EZ_C_USER_TAG+:32];
      bit known = 0;
      foreach (jobs[j]) if (jobs[j].tag == tag) known = 1;
      if (!known)
        ez_log::error($sformatf("%s: completion in slot %0d of queue %0d with user_tag %h and status %h belongs to no posted job",
                                label, env.sb.finished[i].cpl_slot, env.sb.finished[i].queue, tag,
                                env.sb.finished[i].completion[EZ_C_STATUS+:8]));
    end
    if (!live.done || live.completion[EZ_C_STATUS+:8] != live.status)
      ez_log::error($sformatf("%s: the live job %s %s", label, live.name,
                              live.done ? $sformatf("completed with status %h", live.completion[7:0]) :
                                          "never completed"));
    expect_qreg(batch_queue, EZ_QREG_CPL_TAIL, batch_jobs,
                $sformatf("%s: CPL_TAIL of the batch queue after its %0d jobs", label, batch_jobs));
    expect_qreg(live_queue, EZ_QREG_CPL_TAIL, 1, $sformatf("%s: CPL_TAIL of the live queue", label));
  endtask

  // The lookahead job's record is written ahead of every job posted after the disable, in the
  // batch ring's slot order, and ahead of the live job's, since its engine completes in pick
  // order. After a direction change the new engine reads no input of the queue until the
  // lookahead job's record has been answered.
  function void check_order();
    longint issued = record_issued(lookahead);
    longint answered = watch.last_answer(record_address(lookahead), 32);
    int first_slot = running.cpl_slot;
    ez_job later[$] = after;
    if (!lookahead.done || issued < 0) return;
    later.push_back(live);
    foreach (after[k]) begin
      if (!after[k].done) continue;
      if ((after[k].cpl_slot - first_slot + 16) % 16 <= (lookahead.cpl_slot - first_slot + 16) % 16)
        ez_log::error($sformatf("%s: %s, posted after the disable, completed in slot %0d, the lookahead job in slot %0d",
                                label, after[k].name, after[k].cpl_slot, lookahead.cpl_slot));
      if (!ring_case) begin
        longint read = watch.first_read(data_id(!old_decode), after[k].in_addr(),
                                        input_length(after[k]));
        $display("LOOKAHEAD_DISABLE %s: %s's input read in cycle %0d, the lookahead record answered in %0d",
                 label, after[k].name, read, answered);
        if (read >= 0 && (answered < 0 || read <= answered))
          ez_log::error($sformatf("%s: the %s engine read %s's input in cycle %0d, before the lookahead job's record was answered (cycle %0d)",
                                  label, old_decode ? "encode" : "decode", after[k].name, read,
                                  answered));
      end
    end
    foreach (later[k]) begin
      longint other;
      if (!later[k].done) continue;
      other = record_issued(later[k]);
      if (other >= 0 && other <= issued)
        ez_log::error($sformatf("%s: the record of %s (queue %0d) written in cycle %0d, the lookahead job's in cycle %0d",
                                label, later[k].name, later[k].queue, other, issued));
    end
  endfunction

  // On the old engine the live job comes right after the running and the lookahead slices. It was
  // picked no later than the lookahead slice's start, so when that slice spans a round trip the
  // live job's first bin follows its last bin within 100 cycles.
  function void check_wait();
    ez_bin_run run_of[ez_job];
    ez_job order[$];
    int k;
    real lead;
    real span;
    real gap;
    if (!engine_order(run_of, order)) return;
    k = position(order, running);
    if (k < 0) begin
      ez_log::error($sformatf("%s: the running job %s has no coder run", label, running.name));
      return;
    end
    lead = env.to_cycles(run_of[running].last - live_enabled);
    $display("LOOKAHEAD_DISABLE %s: running slice of %0.0f cycles, live queue enabled %0.0f cycles before its last bin",
             label, env.to_cycles(run_of[running].last - run_of[running].first), lead);
    if (lead < round_trip())
      ez_log::error($sformatf("%s: the live queue was enabled %0.0f cycles before the running slice's last bin, below a round trip, so the case was not reached",
                              label, lead));
    if (k + 2 >= order.size() || order[k+1] != lookahead || order[k+2] != live) begin
      ez_log::error($sformatf("%s: after %s the engine ran %s then %s, expected the lookahead job %s then the live job %s",
                              label, running.name, k + 1 < order.size() ? order[k+1].name : "nothing",
                              k + 2 < order.size() ? order[k+2].name : "nothing", lookahead.name,
                              live.name));
      return;
    end
    span = env.to_cycles(run_of[lookahead].last - run_of[lookahead].first);
    gap = env.to_cycles(run_of[live].first - run_of[lookahead].last);
    $display("LOOKAHEAD_DISABLE %s: lookahead slice of %0.0f cycles, live job's first bin %0.0f cycles after its last",
             label, span, gap);
    if (span >= round_trip() && gap > 100.0)
      ez_log::error($sformatf("%s: %0.0f cycles from the lookahead slice's last bin to the live job's first, above 100",
                              label, gap));
  endfunction

  virtual task body();
    ez_queue state;
    bit seen;
    env.read_latency(40, 60);
    decode = old_decode;
    watch = new(env.mem.vif);
    fork
      watch.run();
    join_none
    $display("lookahead_disable: %s, batch queue %0d, live queue %0d", label, batch_queue,
             live_queue);
    env.host.setup_queue(live_queue, old_decode, 0, 0, 1, 4, 4, 0);
    env.host.setup_queue(batch_queue, old_decode, 0, 1, 1, 3, 4);
    state = env.host.queues[batch_queue];

    // running job and lookahead job
    running = job_of(old_decode, 30, 7);
    lookahead = job_of(old_decode, 3, 8);
    env.post(batch_queue, running, 0);
    env.post(batch_queue, lookahead);
    wait_lookahead(seen);
    if (!seen) begin
      env.wait_done(max_cycles);
      return;
    end

    // disable, then a new direction or a new descriptor ring
    env.host.disable_queue(batch_queue);
    if (!ring_case) begin
      state.decode = !old_decode;
      env.host.qwrite(batch_queue, EZ_QREG_CFG, state.cfg_value());
      for (int k = 0; k < 2; k++) begin
        after.push_back(job_of(!old_decode, 4, 20 + k));
        env.post(batch_queue, after[k]);
      end
    end else begin
      bit [39:0] ring = env.mem.alloc(64 << state.desc_log2, 64);
      env.mem.fill(ring, 64 << state.desc_log2, 8'h00);
      env.host.qwrite(batch_queue, EZ_QREG_DESC_BASE_LO, ring[31:0]);
      env.host.qwrite(batch_queue, EZ_QREG_DESC_BASE_HI, {24'd0, ring[39:32]});
      state.desc_base = ring;
      after.push_back(job_of(old_decode, 4, 20));
      env.post(batch_queue, after[0]);
    end
    env.host.enable_queue(batch_queue);

    // live job while the running job still runs
    live = job_of(old_decode, 4, 30);
    env.post(live_queue, live);
    env.host.enable_queue(live_queue);
    live_enabled = $realtime;
    env.wait_done(max_cycles);

    check_lookahead();
    check_completions();
    check_order();
    check_wait();
  endtask
endclass

function automatic ez_test make_pick_disable_test(string name, ez_env env);
  ez_test_lookahead_disable lookahead_disable;
  case (name)
    "lookahead_disable": begin
      lookahead_disable = new(env);
      return lookahead_disable;
    end
    default: return null;
  endcase
endfunction
