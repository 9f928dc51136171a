// Encode bank init ahead of the job hand-over, and aborts and record errors at the end of a
// slice. The bound encode probes tell when the bank is loaded and which job the engine takes,
// and every round fails when its case was not reached.
class ez_test_early_init extends ez_test_lookahead;
  int lead_queue = 4;  // DRAM-fed batch queue of the running slice and its lookahead job
  int stream_queue = 2;  // stream-fed live queue of the replacing job
  int other_queue = 6;  // DRAM-fed queue of a lookahead job that is aborted
  int next_queue = 8;  // DRAM-fed queue of the job after
  int end_dram_queue = 9;
  int end_stream_queue = 7;
  int rounds_reached;

  // SNAPSHOT TAG AT THE RATE PORT
  bit [3:0] tag_queue;
  int tag_mb = -1;
  realtime tag_at;
  bit querying;
  realtime tag_changes[$];

  // PATHS REACHED
  int reloads;
  int reuses;
  int cavlc_after_init;

  covergroup init_path_cg with function sample (int path);
    path_reached: coverpoint path {
      bins reload_idc = {0};
      bins reload_qp = {1};
      bins reload_type = {2};
      bins reuse = {3};
      bins cavlc_taken = {4};
      bins lookahead_aborted = {5};
      bins abort_after_last_mb = {6};
      bins error_after_last_mb = {7};
      bins job_cut_inside_slice = {8};
    }
  endgroup

  function new(ez_env env, string mode);
    super.new(env, mode);
    init_path_cg = new();
    max_cycles = 60000;
  endfunction

  // Queries run every cycle, and the response of each names the snapshot's queue and MB. The
  // time kept is that of the latest change of the tag.
  task watch_tag();
    querying = 1;
    while (querying) begin
      @(negedge env.ctl.clk);
      env.rate.query_valid = 1'b1;
      env.rate.query_ctx = '0;
      env.rate.query_bin = '0;
      if (env.rate.resp_valid === 1'b1 &&
          (env.rate.resp_queue != tag_queue || env.rate.resp_mb_addr != tag_mb)) begin
        tag_queue = env.rate.resp_queue;
        tag_mb = env.rate.resp_mb_addr;
        tag_at = $realtime;
        tag_changes.push_back(tag_at);
      end
    end
    env.rate.query_valid = 1'b0;
  endtask

  // JOBS
  // The running slice ends in an I_PCM MB, whose raw samples drain through the packer after the
  // last context write, so the lookahead job's bank is loaded well before the engine asks.
  function ez_job lead_job(int q, int seed, bit stream = 0, bit pcm = 1);
    ez_slice slice = new();
    slice.slice_type = EZ_SLICE_I;
    slice.width = 4;
    slice.height = 2;
    slice.first_mb = 1 + seed % 3;
    slice.mb_count = 3;
    slice.qp = 30;
    slice.chroma = 1;
    slice.t8x8 = 1;
    slice.pcm_pct = pcm ? 100 : 0;
    slice.gen_seed = seed;
    return env.encode_job(slice, stream);
  endfunction

  // I slices keep cabac_init_idc 0, since the init ignores it there.
  function ez_job param_job(int slice_type, int init_idc, int qp, int seed, bit stream = 0,
                            bit cavlc = 0);
    ez_slice slice = new();
    slice.entropy = cavlc;
    slice.slice_type = slice_type;
    slice.init_idc = slice_type == EZ_SLICE_I ? 0 : init_idc;
    slice.qp = qp;
    slice.idr = slice_type == EZ_SLICE_I;
    slice.nal_ref_idc = 2;
    slice.width = 4;
    slice.height = 2;
    slice.first_mb = seed % 4;
    slice.mb_count = 4;
    slice.chroma = 1;
    slice.t8x8 = 1;
    slice.pcm_pct = 0;
    slice.gen_seed = seed;
    return env.encode_job(slice, stream);
  endfunction

  function bit same_inputs(ez_job a, ez_job b);
    return (a.desc[EZ_D_SLICE_TYPE+:2] == EZ_SLICE_I) == (b.desc[EZ_D_SLICE_TYPE+:2] == EZ_SLICE_I) &&
        a.desc[EZ_D_INIT_IDC+:2] == b.desc[EZ_D_INIT_IDC+:2] &&
        a.desc[EZ_D_SLICE_QP+:6] == b.desc[EZ_D_SLICE_QP+:6];
  endfunction

  // A stream job's descriptor is posted alone, and its packet is sent later.
  task post_held(int q, ez_job job);
    env.host.post(q, job);
    env.posted.push_back(job);
  endtask

  task send_packet(ez_job job);
    env.packet_of[job] = env.record_packet(job);
    env.source.send(env.packet_of[job]);
  endtask

  // EVENTS OF THE PROBES
  function int take_of(ez_job job);
    foreach (ez_enc_log::events[i])
      if (ez_enc_log::events[i].kind == EZ_EV_TAKE &&
          ez_enc_log::events[i].job[EZ_J_DESC+EZ_D_USER_TAG+:32] == job.tag)
        return i;
    return -1;
  endfunction

  function int next_of(int from, ez_enc_event_kind kind);
    for (int i = from + 1; i < ez_enc_log::events.size(); i++)
      if (ez_enc_log::events[i].kind == kind) return i;
    return -1;
  endfunction

  function ez_job job_of_take(int index);
    bit [31:0] tag = ez_enc_log::events[index].job[EZ_J_DESC+EZ_D_USER_TAG+:32];
    foreach (env.posted[i]) if (env.posted[i].tag == tag) return env.posted[i];
    return null;
  endfunction

  // First bin of a taken job, or its done when it codes no bin.
  function realtime coding_start(int take_index);
    realtime taken = ez_enc_log::events[take_index].at;
    realtime limit = -1.0;
    int done = next_of(take_index, EZ_EV_DONE);
    foreach (ez_bin_log::runs[0][r])
      if (ez_bin_log::runs[0][r].count > 0 && ez_bin_log::runs[0][r].first > taken &&
          (limit < 0 || ez_bin_log::runs[0][r].first < limit))
        limit = ez_bin_log::runs[0][r].first;
    if (done >= 0 && (limit < 0 || ez_enc_log::events[done].at < limit))
      limit = ez_enc_log::events[done].at;
    return limit;
  endfunction

  // The latest init started before a take and after the CABAC job taken before it began to code,
  // or -1. CAVLC jobs and jobs handed over aborted leave the bank alone.
  function int early_init(int take_index);
    int previous = -1;
    realtime after = -1.0;
    for (int i = take_index - 1; i >= 0 && previous < 0; i--)
      if (ez_enc_log::events[i].kind == EZ_EV_TAKE && !ez_enc_log::events[i].job[EZ_J_ABORT] &&
          !ez_enc_log::events[i].job[EZ_J_DESC+EZ_D_ENTROPY])
        previous = i;
    if (previous >= 0) after = coding_start(previous);
    for (int i = take_index - 1; i > previous; i--)
      if (ez_enc_log::events[i].kind == EZ_EV_INIT_START &&
          (after < 0 || ez_enc_log::events[i].at > after))
        return i;
    return -1;
  endfunction

  function bit take_between(int from, int to);
    for (int i = from + 1; i < to; i++) if (ez_enc_log::events[i].kind == EZ_EV_TAKE) return 1;
    return 0;
  endfunction

  // An init for the taken job itself starts before the job's first bin. One that starts later is
  // the early init of the job after it.
  function bit reinit(int take_index);
    realtime limit = coding_start(take_index);
    int start = next_of(take_index, EZ_EV_INIT_START);
    return start >= 0 && (limit < 0 || ez_enc_log::events[start].at < limit);
  endfunction

  function bit init_bank(int start_index, output ez_bank bank);
    int ending = next_of(start_index, EZ_EV_INIT_END);
    if (ending < 0) return 0;
    bank = ez_enc_log::events[ending].bank;
    return 1;
  endfunction

  function void trace_events();
    foreach (ez_enc_log::events[i]) begin
      ez_enc_event seen = ez_enc_log::events[i];
      string text = seen.kind.name();
      if (seen.kind == EZ_EV_TAKE) begin
        ez_job job = job_of_take(i);
        text = $sformatf("%s %s", text, job == null ? "?" : job.name);
      end
      if (seen.kind == EZ_EV_INIT_END)
        foreach (env.posted[k])
          if (bank_of(seen.bank, env.posted[k])) text = {text, " ", env.posted[k].name};
      $display("%0t events: %0d %s", seen.at, i, text);
    end
  endfunction

  function bit bank_of(ez_bank bank, ez_job job);
    if (job == null || !env.ctx.track_of.exists(job)) return 0;
    return ez_ctx_check::same(bank, env.ctx.track_of[job].expected[0],
                              env.ctx.track_of[job].slice_type);
  endfunction

  // Every CABAC job taken must code with a bank loaded for its inputs: one loaded early for the
  // same inputs is kept, also across a CAVLC job or one handed over aborted, and any other is
  // loaded again after the take.
  function void check_takes();
    foreach (ez_enc_log::events[i]) begin
      ez_enc_event taken = ez_enc_log::events[i];
      ez_job job;
      int early;
      ez_bank bank;
      bit again;
      if (taken.kind != EZ_EV_TAKE || taken.job[EZ_J_ABORT]) continue;
      job = job_of_take(i);
      if (job == null || job.desc[EZ_D_ENTROPY] || !env.ctx.track_of.exists(job)) continue;
      early = early_init(i);
      again = reinit(i);
      if (early < 0) begin
        if (!again) ez_log::error($sformatf("%s: taken with no encode bank init", job.name));
        continue;
      end
      if (!init_bank(early, bank)) begin
        ez_log::error($sformatf("%s: the init started before the take never ended", job.name));
        continue;
      end
      if (bank_of(bank, job) && again)
        ez_log::error($sformatf("%s: the bank loaded before the take for the same inputs was loaded again%s",
                                job.name, take_between(early, i) ? ", after another job" : ""));
      if (!bank_of(bank, job) && !again)
        ez_log::error($sformatf("%s: the bank loaded before the take for other inputs was kept",
                                job.name));
    end
  endfunction

  // The run of the engine's last job is closed here, since only the next run would close it.
  function void check_whole(ez_job job);
    if (!env.ctx.track_of.exists(job)) return;
    if (env.ctx.enc_running && job.done) env.ctx.close_encode();
    if (!env.ctx.track_of[job].whole)
      ez_log::error($sformatf("%s: the context check did not compare every bank of the job",
                              job.name));
  endfunction

  task wait_take(ez_job job, output int index);
    index = -1;
    for (int waited = 0; waited < 40000 && index < 0; waited++) begin
      env.wait_cycles(1);
      index = take_of(job);
    end
    if (index < 0) ez_log::error($sformatf("%s: never taken by the encode engine", job.name));
  endtask

  // Wait for an init that starts after the first MB of the taken job, which is then for the
  // lookahead job, or for the done of the taken job.
  task wait_early_init(int take_index, int q, int first_mb, output int start);
    realtime coding = -1.0;
    start = -1;
    for (int waited = 0; waited < 40000; waited++) begin
      int done = next_of(take_index, EZ_EV_DONE);
      if (coding < 0 && tag_queue == q && tag_mb > first_mb &&
          tag_at > ez_enc_log::events[take_index].at)
        coding = tag_at;
      for (int i = take_index + 1; coding >= 0 && i < ez_enc_log::events.size(); i++)
        if (ez_enc_log::events[i].kind == EZ_EV_INIT_START && ez_enc_log::events[i].at > coding &&
            (done < 0 || i < done)) begin
          start = i;
          return;
        end
      if (done >= 0) return;
      env.wait_cycles(1);
    end
  endtask

  // REPLACEMENT AFTER THE EARLY INIT
  // The lookahead job's bank is loaded while the lead slice drains, and the live job's packet is
  // sent in the cycle the init starts. The live job replaces the lookahead job and is taken
  // next, with the bank loaded again or kept.
  // A CAVLC job or one handed over aborted leaves the snapshot alone, so the tag must not change
  // from a few cycles after its take, which leaves time for the query latency, to its done.
  function void check_quiet_snapshot(string label, int take_index);
    int done = next_of(take_index, EZ_EV_DONE);
    realtime from = ez_enc_log::events[take_index].at + 4 * env.period;
    if (done < 0) return;
    foreach (tag_changes[i])
      if (tag_changes[i] > from && tag_changes[i] <= ez_enc_log::events[done].at) begin
        ez_log::error($sformatf("%s: the snapshot tag changed while a job that codes no bin ran",
                                label));
        return;
      end
  endfunction

  task replace_round(string label, int path, ez_job target, ez_job live, bit short_drain = 0);
    ez_job lead = lead_job(lead_queue, 40 + rounds_reached, 0, !short_drain);
    int init_end;
    int lead_take;
    int start;
    int next_take;
    int early;
    ez_bank bank;
    env.post(lead_queue, lead);
    env.post(lead_queue, target);
    post_held(stream_queue, live);
    wait_take(lead, lead_take);
    if (lead_take < 0) return;
    wait_early_init(lead_take, lead_queue, lead.desc[EZ_D_FIRST_MB+:18], start);
    send_packet(live);
    env.wait_done(max_cycles);

    if (start < 0) begin
      ez_log::error($sformatf("%s: no init started while %s drained", label, lead.name));
      return;
    end
    next_take = next_of(lead_take, EZ_EV_TAKE);
    if (next_take < 0 || job_of_take(next_take) != live) begin
      ez_log::error($sformatf("%s: %s was not taken after %s, so it did not replace %s after its early init",
                              label, live.name, lead.name, target.name));
      return;
    end
    early = early_init(next_take);
    if (early < 0 || !init_bank(early, bank) || !bank_of(bank, target)) begin
      ez_log::error($sformatf("%s: no bank was loaded for %s before %s was taken", label,
                              target.name, live.name));
      return;
    end
    init_end = next_of(early, EZ_EV_INIT_END);
    if (short_drain && init_end >= 0 &&
        ez_enc_log::events[init_end].at < ez_enc_log::events[next_take].at)
      ez_log::error($sformatf("%s: the init of %s ended before %s was taken", label, target.name,
                              live.name));
    if (live.desc[EZ_D_ENTROPY]) begin
      if (reinit(next_take))
        ez_log::error($sformatf("%s: an init ran for the CAVLC job %s", label, live.name));
      check_quiet_snapshot(label, next_take);
      cavlc_after_init++;
    end else if (same_inputs(target, live)) begin
      if (reinit(next_take))
        ez_log::error($sformatf("%s: %s has the inputs of %s but its bank was loaded again",
                                label, live.name, target.name));
      reuses++;
    end else begin
      if (!reinit(next_take))
        ez_log::error($sformatf("%s: %s differs from %s but its bank was not loaded again", label,
                                live.name, target.name));
      reloads++;
    end
    check_whole(live);
    check_whole(target);
    init_path_cg.sample(path);
    rounds_reached++;
    $display("EARLY_INIT %s: %s replaced %s after its early init, bank %s", label, live.name,
             target.name, reinit(next_take) ? "loaded again" : "kept");
  endtask

  task replace_rounds();
    env.host.setup_queue(stream_queue, 0, 1, 0, 1, 4, 4);
    for (int round = 0; round < 2; round++) begin
      int seed = 100 * round + 7;
      case (mode)
        "init_reload_idc":
        replace_round($sformatf("cabac_init_idc round %0d", round), 0,
                      param_job(EZ_SLICE_P, round, 26, seed), param_job(EZ_SLICE_P, round + 1, 26,
                                                                          seed + 1, 1));
        "init_reload_qp":
        replace_round($sformatf("SliceQPY round %0d", round), 1,
                      param_job(round ? EZ_SLICE_B : EZ_SLICE_P, 1, 26, seed),
                      param_job(round ? EZ_SLICE_B : EZ_SLICE_P, 1, 26 + 5 + round, seed + 1, 1));
        "init_reload_type":
        if (round == 0)
          replace_round("P lookahead, I live job", 2, param_job(EZ_SLICE_P, 0, 28, seed),
                        param_job(EZ_SLICE_I, 0, 28, seed + 1, 1));
        else
          replace_round("I lookahead, B live job", 2, param_job(EZ_SLICE_I, 0, 28, seed),
                        param_job(EZ_SLICE_B, 0, 28, seed + 1, 1));
        "init_reuse":
        replace_round($sformatf("same inputs round %0d", round), 3,
                      param_job(round ? EZ_SLICE_I : EZ_SLICE_B, 2, 24 + round, seed),
                      param_job(round ? EZ_SLICE_I : EZ_SLICE_B, 2, 24 + round, seed + 1, 1));
        default:
        replace_round($sformatf("CAVLC live job round %0d", round), 4,
                      param_job(round ? EZ_SLICE_I : EZ_SLICE_P, 1, 27, seed),
                      param_job(round ? EZ_SLICE_I : EZ_SLICE_P, 1, 27, seed + 1, 1, 1));
      endcase
    end
  endtask

  // ABORT OF THE PICKED JOB AFTER ITS EARLY INIT
  // The lookahead job's queue is aborted once its bank is loaded. The job completes ABORTED
  // without output and leaves the snapshot as the lead slice left it. The next job differs in all
  // three init inputs. It is posted after the abort's completion in the first round, so that the
  // engine is idle when the tag is read, and at once in the second.
  //
  // Rounds 2 and 3 abort a stream-fed lookahead job, which is handed over marked as aborted and
  // must neither start an init nor move the snapshot. The next job differs in round 2, and has
  // the aborted job's inputs in round 3, where it must keep the bank.
  task abort_round(int round);
    bit stream = round >= 2;
    bit same = round == 3;
    int target_queue = stream ? end_stream_queue : other_queue;
    ez_job lead = lead_job(lead_queue, 60 + round);
    ez_job target = param_job(EZ_SLICE_P, 0, 26, 61 + 10 * round, stream);
    ez_job next = same ? param_job(EZ_SLICE_P, 0, 26, 62 + 10 * round) :
        round % 2 ? param_job(EZ_SLICE_I, 0, 34, 62 + 10 * round) :
        param_job(EZ_SLICE_B, 2, 20, 62 + 10 * round);
    int target_take;
    int lead_take;
    int start;
    int lead_done;
    int next_take;
    int early;
    ez_bank bank;
    realtime mark;
    realtime abort_taken;
    target.status = EZ_ST_ABORTED;
    target.check_fields = 0;
    target.check_data = 0;
    env.post(lead_queue, lead);
    quiet_host();
    wait_take(lead, lead_take);
    if (lead_take < 0) return;
    env.post(target_queue, target);
    wait_early_init(lead_take, lead_queue, lead.desc[EZ_D_FIRST_MB+:18], start);
    mark = $realtime;
    env.host.abort_queue(target_queue);
    resume_host();
    if (round > 0) env.post(next_queue, next);
    for (int waited = 0; !target.done && waited < 20000; waited++) env.wait_cycles(1);
    if (round == 0) begin
      env.wait_cycles(40);
      if (tag_queue != lead_queue || tag_mb != lead.desc[EZ_D_FIRST_MB+:18] + lead.mb_count)
        ez_log::error($sformatf("abort round %0d: snapshot tag queue %0d MB %0d after %s was aborted, expected queue %0d MB %0d as %s left it",
                                round, tag_queue, tag_mb, target.name, lead_queue,
                                lead.desc[EZ_D_FIRST_MB+:18] + lead.mb_count, lead.name));
      env.post(next_queue, next);
    end
    env.wait_done(max_cycles);

    abort_taken = abort_after(target_queue, mark);
    lead_done = next_of(lead_take, EZ_EV_DONE);
    if (start < 0 || abort_taken < 0 || lead_done < 0 ||
        abort_taken >= ez_enc_log::events[lead_done].at) begin
      ez_log::error($sformatf("abort round %0d: the abort of %s did not land between its early init and the done of %s",
                              round, target.name, lead.name));
      return;
    end
    if (!init_bank(start, bank) || !bank_of(bank, target))
      ez_log::error($sformatf("abort round %0d: the init before the abort was not for %s", round,
                              target.name));
    target_take = take_of(target);
    if (!stream && target_take >= 0)
      ez_log::error($sformatf("abort round %0d: the aborted lookahead job %s was taken", round,
                              target.name));
    if (stream && (target_take < 0 || !ez_enc_log::events[target_take].job[EZ_J_ABORT])) begin
      ez_log::error($sformatf("abort round %0d: %s was not handed over marked as aborted", round,
                              target.name));
      return;
    end
    if (stream) begin
      if (reinit(target_take))
        ez_log::error($sformatf("abort round %0d: an init ran for %s, handed over aborted", round,
                                target.name));
      check_quiet_snapshot($sformatf("abort round %0d", round), target_take);
    end
    next_take = take_of(next);
    early = next_take < 0 ? -1 : early_init(next_take);
    if (early != start || reinit(next_take) == same)
      ez_log::error($sformatf("abort round %0d: %s was not taken with the bank of %s and %s", round,
                              next.name, target.name, same ? "kept it" : "loaded again"));
    else if (same) reuses++;
    else reloads++;
    if (!stream && env.output_first(target) >= 0)
      ez_log::error($sformatf("abort round %0d: %s wrote output", round, target.name));
    check_whole(next);
    env.host.enable_queue(target_queue);
    init_path_cg.sample(5);
    rounds_reached++;
    $display("EARLY_INIT abort round %0d: %s aborted %0.0f cycles after its init started, %0.0f before %s was done",
             round, target.name, env.to_cycles(abort_taken - ez_enc_log::events[start].at),
             env.to_cycles(ez_enc_log::events[lead_done].at - abort_taken), lead.name);
  endtask

  // A lookahead job aborted after its early init, followed by a CAVLC job.
  task cavlc_after_abort();
    ez_job lead = lead_job(lead_queue, 80);
    ez_job target = param_job(EZ_SLICE_P, 2, 22, 81);
    ez_job next = param_job(EZ_SLICE_P, 2, 22, 82, 0, 1);
    ez_job after = param_job(EZ_SLICE_P, 2, 22, 83);
    int lead_take;
    int start;
    int lead_done;
    realtime mark;
    realtime abort_taken;
    target.status = EZ_ST_ABORTED;
    target.check_fields = 0;
    target.check_data = 0;
    env.post(lead_queue, lead);
    quiet_host();
    wait_take(lead, lead_take);
    if (lead_take < 0) return;
    env.post(other_queue, target);
    wait_early_init(lead_take, lead_queue, lead.desc[EZ_D_FIRST_MB+:18], start);
    mark = $realtime;
    env.host.abort_queue(other_queue);
    resume_host();
    env.post(next_queue, next);
    env.post(next_queue, after);
    env.wait_done(max_cycles);
    abort_taken = abort_after(other_queue, mark);
    lead_done = next_of(lead_take, EZ_EV_DONE);
    if (start < 0 || abort_taken < 0 || lead_done < 0 ||
        abort_taken >= ez_enc_log::events[lead_done].at) begin
      ez_log::error($sformatf("CAVLC after abort: the abort of %s did not land between its early init and the done of %s",
                              target.name, lead.name));
      return;
    end
    if (take_of(next) < 0 || reinit(take_of(next)))
      ez_log::error($sformatf("CAVLC after abort: %s not taken, or an init ran for it",
                              next.name));
    check_whole(after);
    env.host.enable_queue(other_queue);
    cavlc_after_init++;
    init_path_cg.sample(4);
    rounds_reached++;
  endtask

  // ABORT AND RECORD ERROR AFTER THE LAST MB
  // The slice's queue is aborted once the snapshot tag names the MB after its last, while its
  // I_PCM samples still drain. The job must end ABORTED with the whole slice coded and written,
  // and its completion must give the model's figures of the whole slice. The next jobs of the
  // engine, one of them already picked, must be exact.
  task end_abort_round(bit stream);
    int q = stream ? end_stream_queue : end_dram_queue;
    ez_job job = lead_job(q, 90 + stream, stream);
    ez_job next = param_job(EZ_SLICE_P, 1, 30, 92 + stream);
    ez_job again = param_job(EZ_SLICE_B, 0, 25, 94 + stream, stream);
    string label = stream ? "stream-fed" : "DRAM-fed";
    int end_mb = job.desc[EZ_D_FIRST_MB+:18] + job.mb_count;
    int take;
    int done;
    realtime mark;
    realtime seen_at = -1.0;
    realtime abort_taken;
    bit [7:0] status;
    job.status = EZ_ST_ABORTED;
    env.post(q, job);
    quiet_host();
    wait_take(job, take);
    if (take < 0) return;
    env.post(next_queue, next);
    mark = ez_enc_log::events[take].at;
    for (int waited = 0; waited < 40000 && next_of(take, EZ_EV_DONE) < 0; waited++) begin
      if (tag_queue == q && tag_mb == end_mb && tag_at > mark) begin
        seen_at = tag_at;
        break;
      end
      env.wait_cycles(1);
    end
    env.host.abort_queue(q);
    resume_host();
    env.wait_done(max_cycles);
    abort_taken = abort_after(q, mark);
    done = next_of(take, EZ_EV_DONE);
    if (seen_at < 0 || abort_taken < 0 || done < 0 || abort_taken >= ez_enc_log::events[done].at) begin
      ez_log::error($sformatf("%s abort after the last MB: the abort of %s did not land between its last MB and its done",
                              label, job.name));
      return;
    end
    status = job.completion[EZ_C_STATUS+:8];
    if (status == EZ_ST_ABORTED) check_whole_slice(label, job);
    check_whole(job);
    check_whole(next);
    env.host.enable_queue(q);
    env.post(q, again);
    env.wait_done(max_cycles);
    check_whole(again);
    init_path_cg.sample(6);
    rounds_reached++;
    $display("EARLY_INIT %s abort after the last MB: abort taken %0.0f cycles after the tag showed MB %0d, %0.0f before the done, %s completed %s",
             label, env.to_cycles(abort_taken - seen_at), end_mb,
             env.to_cycles(ez_enc_log::events[done].at - abort_taken), job.name,
             status == EZ_ST_OK ? "OK" : status == EZ_ST_ABORTED ? "ABORTED" : "with another status");
  endtask

  // Fields and data of a job aborted after its last MB, which are those of the whole slice.
  function void check_whole_slice(string label, ez_job job);
    bit [255:0] record = job.completion;
    int last_mb = job.desc[EZ_D_FIRST_MB+:18] + job.mb_count - 1;
    if (record[EZ_C_MB_COUNT+:18] != job.mb_count || record[EZ_C_ERR_MB+:18] != last_mb ||
        record[EZ_C_OUT_BYTES+:32] != job.out_bytes || record[EZ_C_BINS+:32] != job.bin_count ||
        env.sb.est_bits(record) != job.est_bits)
      ez_log::error($sformatf("%s abort after the last MB: %s gives mb_count %0d err_mb %0d out_bytes %0d bins %0d est_bits %0d, the whole slice has %0d %0d %0d %0d %0d",
                              label, job.name, record[EZ_C_MB_COUNT+:18], record[EZ_C_ERR_MB+:18],
                              record[EZ_C_OUT_BYTES+:32], record[EZ_C_BINS+:32],
                              env.sb.est_bits(record), job.mb_count, last_mb, job.out_bytes,
                              job.bin_count, job.est_bits));
    env.sb.check_encode_data(job, record);
  endfunction

  // Records of a whole slice followed by one more beat that fails: a block beat where the next
  // header belongs (kind 0), or the next MB's header with a block and no more beats (kind 1).
  function ez_job trailing_error_job(int q, int kind, bit stream, int seed);
    ez_slice slice = new();
    ez_job job;
    bit [127:0] extra = '0;
    int end_mb;
    slice.slice_type = EZ_SLICE_I;
    slice.width = 4;
    slice.height = 2;
    slice.first_mb = seed % 2;
    slice.mb_count = 4;
    slice.qp = 28;
    slice.chroma = 1;
    slice.pcm_pct = 0;
    slice.gen_seed = seed;
    end_mb = slice.first_mb + slice.mb_count;
    job = env.new_job(kind ? "encshort" : "enctag", slice, 0, stream);
    job.write_out = 0;
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    void'(ez_model_write_header());
    if (kind == 0) begin
      extra[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
      extra[EZ_R_CAT+:4] = 4'd2;
      extra[0] = 1'b1;
    end else begin
      extra[EZ_R_TAG+:4] = EZ_TAG_MB;
      extra[EZ_R_MB_ADDR+:18] = end_mb;
      extra[EZ_R_MB_TYPE+:6] = 6'd1;
      extra[EZ_R_BLOCKS+:6] = 6'd1;
    end
    ez_model_buf_push_beat(EZ_BUF_REC, extra);
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);
    if (job.status == EZ_ST_OK || job.err_mb != end_mb)
      ez_log::error($sformatf("%s: the model gives status %h at MB %0d for a failing beat after MB %0d",
                              job.name, job.status, job.err_mb, end_mb - 1));
    return job;
  endfunction

  bit sent;

  // The s_axis beats of a packet, with a pause before its last beat, driven while the driver is
  // idle.
  task send_with_pause(ez_job job, int pause);
    virtual ez_axis_if vif = env.source.vif;
    while (env.source.pending() > 0) env.wait_cycles(1);
    foreach (job.records[i]) begin
      if (i == job.records.size() - 1) begin
        vif.tvalid <= 1'b0;
        env.wait_cycles(pause);
      end
      vif.tvalid <= 1'b1;
      vif.tdata <= job.records[i];
      vif.tid <= job.queue;
      vif.tlast <= (i == job.records.size() - 1);
      do @(posedge env.ctl.clk); while (!(vif.tvalid && vif.tready));
    end
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
  endtask

  // The failing beat of a stream job comes long after the last whole record, and that of a
  // DRAM job right behind it. The job ends with the model's status at the MB after the slice,
  // and the next jobs of its queue and of another queue must be exact.
  task end_error_round(bit stream, int kind);
    int q = stream ? end_stream_queue : end_dram_queue;
    ez_job job = trailing_error_job(q, kind, stream, 110 + 2 * kind + stream);
    ez_job next = param_job(EZ_SLICE_P, 2, 23, 120 + 2 * kind + stream);
    ez_job same = param_job(EZ_SLICE_I, 0, 28, 130 + 2 * kind + stream, stream);
    string label = $sformatf("%s %s", stream ? "stream-fed" : "DRAM-fed",
                             kind ? "record cut after the last MB" : "bad tag after the last MB");
    int take;
    sent = 0;
    if (stream) begin
      post_held(q, job);
      fork
        begin
          send_with_pause(job, 400);
          sent = 1;
        end
      join_none
    end else begin
      env.post(q, job);
    end
    wait_take(job, take);
    if (take < 0) return;
    env.post(next_queue, next);
    for (int waited = 0; stream && !sent && waited < 40000; waited++) env.wait_cycles(1);
    env.post(q, same);
    env.wait_done(max_cycles);
    if (job.completion[EZ_C_STATUS+:8] == job.status) begin
      init_path_cg.sample(7);
      rounds_reached++;
    end
    check_whole(next);
    check_whole(same);
    $display("EARLY_INIT %s: %s completed with status %h at MB %0d after %0d MBs", label,
             job.name, job.completion[EZ_C_STATUS+:8], job.completion[EZ_C_ERR_MB+:18],
             job.completion[EZ_C_MB_COUNT+:18]);
  endtask

  // CUT RUN AND THE CONTEXT CHECK
  // Two jobs with the same slice wait at once. The one on the higher queue runs first and is
  // aborted after some MBs, and the one on the lower queue runs after it. The cut run must not
  // close the job still to run, whose every bank must then be compared, and the aborted job's
  // mb_count must equal the MB snapshots of its run.
  task cut_round(int round);
    int cut_queue = 11;
    int later_queue = 3;
    ez_slice slice = new();
    ez_job cut;
    ez_job later;
    int take;
    int owned = env.ctx.cuts_owned;
    slice.slice_type = EZ_SLICE_P;
    slice.idr = 0;
    slice.init_idc = round % 3;
    slice.width = 4;
    slice.height = 3;
    slice.first_mb = 1;
    slice.mb_count = 10;
    slice.qp = 24;
    slice.heavy = 1;
    slice.pcm_pct = 0;
    slice.gen_seed = 140 + round;
    cut = env.encode_job(slice, 0);
    later = env.encode_job(slice, 0);
    cut.status = EZ_ST_ABORTED;
    cut.other_status = '{EZ_ST_OK};
    cut.check_fields = 0;
    env.host.setup_queue(cut_queue, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(later_queue, 0, 0, 0, 1, 4, 4, 0);
    env.post(cut_queue, cut);
    env.post(later_queue, later);
    quiet_host();
    wait_take(cut, take);
    if (take < 0) return;
    for (int waited = 0; waited < 40000; waited++) begin
      if (tag_queue == cut_queue && tag_mb >= slice.first_mb + 2 + round &&
          tag_at > ez_enc_log::events[take].at)
        break;
      env.wait_cycles(1);
    end
    env.host.abort_queue(cut_queue);
    resume_host();
    for (int waited = 0; !cut.done && waited < 20000; waited++) env.wait_cycles(1);
    env.host.enable_queue(later_queue);
    env.wait_done(max_cycles);
    if (cut.completion[EZ_C_STATUS+:8] != EZ_ST_ABORTED ||
        cut.completion[EZ_C_MB_COUNT+:18] == 0 ||
        cut.completion[EZ_C_MB_COUNT+:18] >= cut.mb_count) begin
      ez_log::error($sformatf("cut round %0d: %s was not cut inside its slice (status %h, %0d MBs)",
                              round, cut.name, cut.completion[EZ_C_STATUS+:8],
                              cut.completion[EZ_C_MB_COUNT+:18]));
      return;
    end
    check_whole(later);
    if (env.ctx.cuts_owned != owned + 1)
      ez_log::error($sformatf("cut round %0d: the run of %s was not matched to its completion's %0d MBs",
                              round, cut.name, cut.completion[EZ_C_MB_COUNT+:18]));
    init_path_cg.sample(8);
    rounds_reached++;
    $display("EARLY_INIT cut round %0d: %s cut after %0d MBs, then %s ran", round, cut.name,
             cut.completion[EZ_C_MB_COUNT+:18], later.name);
  endtask

  virtual task body();
    int expected_rounds = 2;
    env.read_latency(20, 40);
    steady_host();
    fork
      watch_writes();
      watch_tag();
    join_none
    env.host.setup_queue(lead_queue, 0, 0, 1, 1, 4, 4);
    env.host.setup_queue(next_queue, 0, 0, 1, 1, 4, 4);
    env.host.setup_queue(other_queue, 0, 0, 1, 1, 4, 4);
    case (mode)
      "init_abort": begin
        env.host.setup_queue(end_stream_queue, 0, 1, 1, 1, 4, 4);
        for (int round = 0; round < 4; round++) abort_round(round);
        expected_rounds = 4;
      end
      "init_cavlc": begin
        replace_rounds();
        replace_round("CAVLC live job taken during the init", 4, param_job(EZ_SLICE_B, 0, 31, 9),
                      param_job(EZ_SLICE_P, 0, 31, 10, 1, 1), 1);
        cavlc_after_abort();
        expected_rounds = 4;
      end
      "end_abort": begin
        env.host.setup_queue(end_dram_queue, 0, 0, 0, 1, 4, 4);
        env.host.setup_queue(end_stream_queue, 0, 1, 0, 1, 4, 4);
        end_abort_round(0);
        end_abort_round(1);
      end
      "end_error": begin
        env.host.setup_queue(end_dram_queue, 0, 0, 0, 1, 4, 4);
        env.host.setup_queue(end_stream_queue, 0, 1, 0, 1, 4, 4);
        for (int kind = 0; kind < 2; kind++) begin
          end_error_round(0, kind);
          end_error_round(1, kind);
        end
        expected_rounds = 4;
      end
      "track_cut": begin
        for (int round = 0; round < 3; round++) cut_round(round);
        expected_rounds = 3;
      end
      default: replace_rounds();
    endcase
    env.wait_done(max_cycles);
    querying = 0;
    if ($test$plusargs("INIT_TRACE")) trace_events();
    check_takes();
    $display("EARLY_INIT %s: %0d of %0d rounds reached their case, %0d reloads, %0d reuses, %0d CAVLC jobs after an init",
             mode, rounds_reached, expected_rounds, reloads, reuses, cavlc_after_init);
    if (rounds_reached < expected_rounds)
      ez_log::error($sformatf("%s: only %0d of %0d rounds reached their case", mode,
                              rounds_reached, expected_rounds));
  endtask
endclass

function automatic ez_test make_early_init_test(string name, ez_env env);
  ez_test_early_init early_init;
  case (name)
    "init_reload_idc", "init_reload_qp", "init_reload_type", "init_reuse", "init_abort",
        "init_cavlc", "end_abort", "end_error", "track_cut": begin
      early_init = new(env, name);
      return early_init;
    end
    default: return null;
  endcase
endfunction
