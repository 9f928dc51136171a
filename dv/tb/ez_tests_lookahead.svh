// Register write probes and timed host writes shared by the lookahead tests.
class ez_test_lookahead extends ez_test_replace;
  realtime write_taken[$];  // W handshake of every register write
  bit [11:0] write_address[$];
  bit [31:0] write_data[$];

  function new(ez_env env, string mode);
    super.new(env, mode);
  endfunction

  // Host writes are made to land in fixed cycles, so that an offset of the sweep is one cycle.
  function void steady_host();
    env.host.skew_max = 0;
    env.host.bready_stall_pct = 0;
    env.source.gap_pct = 0;
  endfunction

  task watch_writes();
    virtual ez_axil_if axil = env.host.vif;
    bit [11:0] address = '0;
    forever begin
      @(posedge env.ctl.clk);
      if (axil.awvalid === 1'b1 && axil.awready === 1'b1) address = axil.awaddr;
      if (axil.wvalid === 1'b1 && axil.wready === 1'b1) begin
        write_taken.push_back($realtime);
        write_address.push_back(address);
        write_data.push_back(axil.wdata);
      end
    end
  endtask

  // Latest write of a queue register taken at or after a moment, with the given data bits set,
  // or -1.
  function realtime write_after(int q, bit [5:0] offset, bit [31:0] bits, realtime moment);
    realtime found = -1.0;
    foreach (write_taken[i])
      if (write_address[i] == env.host.qreg(q, offset) && (write_data[i] & bits) == bits &&
          write_taken[i] >= moment)
        found = write_taken[i];
    return found;
  endfunction

  function realtime abort_after(int q, realtime moment);
    return write_after(q, EZ_QREG_CFG, 32'd1 << EZ_CFG_ABORT, moment);
  endfunction

  // Two register writes on the host port, the second offered gap cycles after the first is
  // taken and without waiting for its response, so that the two can land a cycle apart. The
  // host's own writes wait for each response, which keeps them at least three cycles apart.
  task write_pair(bit [11:0] first_address, bit [31:0] first_data, bit [11:0] second_address,
                  bit [31:0] second_data, int gap);
    virtual ez_axil_if axil = env.host.vif;
    int current = 0;
    int countdown = -1;
    int responses = 0;
    bit aw_done = 0;
    bit w_done = 0;
    env.host.bus.get(1);
    axil.awvalid <= 1'b1;
    axil.awaddr <= first_address;
    axil.wvalid <= 1'b1;
    axil.wdata <= first_data;
    axil.wstrb <= 4'hf;
    axil.bready <= 1'b1;
    for (int waited = 0; responses < 2 && waited < 2000; waited++) begin
      @(posedge axil.clk);
      if (axil.bvalid === 1'b1) begin
        if (axil.bresp != 2'd0)
          ez_log::error($sformatf("s_axil: paired write answered with bresp %0d", axil.bresp));
        responses++;
      end
      if (axil.awvalid === 1'b1 && axil.awready === 1'b1) begin
        aw_done = 1;
        axil.awvalid <= 1'b0;
      end
      if (axil.wvalid === 1'b1 && axil.wready === 1'b1) begin
        w_done = 1;
        axil.wvalid <= 1'b0;
      end
      if (current == 0 && aw_done && w_done) begin
        current = 1;
        aw_done = 0;
        w_done = 0;
        countdown = gap;
      end
      if (countdown == 0) begin
        axil.awvalid <= 1'b1;
        axil.awaddr <= second_address;
        axil.wvalid <= 1'b1;
        axil.wdata <= second_data;
      end
      if (countdown >= 0) countdown--;
    end
    if (responses < 2) ez_log::error("s_axil: paired writes not answered");
    env.host.idle();
    env.host.bus.put(1);
  endtask

  // Stop the register collector so that no poll holds the host port when a timed write is due.
  task quiet_host();
    env.host.stop_collect();
  endtask

  task resume_host();
    fork
      env.host.collect();
    join_none
  endtask

  // Wait until DESC_HEAD reaches the host's tail, so that every posted job of the queue is picked.
  task wait_picked(int q, output bit picked);
    bit [31:0] head;
    picked = 0;
    for (int waited = 0; waited < 4000 && !picked; waited += 10) begin
      env.host.qread(q, EZ_QREG_DESC_HEAD, head);
      picked = head[15:0] % env.host.queues[q].desc_size() == env.host.queues[q].tail;
      if (!picked) env.wait_cycles(10);
    end
    if (!picked) ez_log::error($sformatf("queue %0d: posted jobs not picked after 4000 cycles", q));
  endtask

  // Wait for the first bin of a slice posted after count runs, and return its run.
  task wait_run(int count, output ez_bin_run run);
    for (int waited = 0; runs_seen() == count && waited < 40000; waited++) env.wait_cycles(1);
    run = runs_seen() > count ? latest_run() : null;
    if (run == null) ez_log::error("no slice started on the engine");
  endtask

  // Engine order of the jobs that completed OK, by their first bin.
  function bit engine_order(ref ez_bin_run run_of[ez_job], ref ez_job order[$]);
    order.delete();
    if (!env.attribute_runs(decode, run_of)) return 0;
    foreach (run_of[job]) order.push_back(job);
    order.sort(job) with (run_of[job].first);
    return 1;
  endfunction

  function int position(ez_job order[$], ez_job job);
    foreach (order[i]) if (order[i] == job) return i;
    return -1;
  endfunction

  function void use_engine(bit decode);
    this.decode = decode;
    batch_queue = decode ? 12 : 4;
    live_queue = decode ? 10 : 2;
  endfunction
endclass

// A batch job is the lookahead when the host fills its ring, so that DESC_TAIL stands on the
// job's slot, and a live job is posted early in the running slice. That lookahead job must not
// be replaced: it runs next and the live job after it. With the ring one short of full the live
// job replaces it and runs next. Rounds alternate the two and move the lookahead slot round a
// four-entry ring.
class ez_test_full_ring extends ez_test_lookahead;
  ez_job round_running[$];
  ez_job round_lookahead[$];
  ez_job round_live[$];
  bit round_full[$];
  realtime round_posted[$];
  int rounds = 8;

  function new(ez_env env);
    super.new(env, "replace_full_ring");
  endfunction

  task one_round(bit full);
    ez_queue batch = env.host.queues[batch_queue];
    ez_job running = slice_job(12, 0, 7);
    ez_job lookahead = slice_job(4, 0, 7);
    ez_job live;
    ez_bin_run run;
    bit picked;
    int fill = batch.desc_size() - (full ? 1 : 2);

    // running and lookahead jobs of one queue
    env.post(batch_queue, running, 0);
    env.post(batch_queue, lookahead);
    wait_run(runs_seen(), run);
    wait_picked(batch_queue, picked);
    if (run == null || !picked) return;

    // fill the ring behind the lookahead job
    for (int k = 0; k < fill; k++) env.post(batch_queue, slice_job(4, 0, 7), 0);
    env.host.write_tail(batch_queue);
    if ((batch.tail == lookahead.index) != full)
      ez_log::error($sformatf("DESC_TAIL %0d against the lookahead slot %0d in a %s round",
                              batch.tail, lookahead.index, full ? "full" : "one short"));

    live = slice_job(4, 0, $urandom);
    env.post(live_queue, live);
    round_running.push_back(running);
    round_lookahead.push_back(lookahead);
    round_live.push_back(live);
    round_full.push_back(full);
    round_posted.push_back($realtime);
    env.wait_done(max_cycles);
  endtask

  // The live job waits for the running slice, and for the lookahead slice only on a full ring.
  // It was posted well ahead of the last bin it waits for, so it starts within 100 cycles of it.
  function void check_rounds();
    ez_bin_run run_of[ez_job];
    ez_job order[$];
    if (!engine_order(run_of, order)) return;
    foreach (round_live[r]) begin
      int k = position(order, round_running[r]);
      int l = position(order, round_live[r]);
      ez_job first = round_full[r] ? round_lookahead[r] : round_live[r];
      ez_job second = round_full[r] ? round_live[r] : round_lookahead[r];
      real lead;
      real gap;
      if (k < 0 || l < 1 || k + 2 >= order.size()) begin
        ez_log::error($sformatf("round %0d: the slices after the running job were not seen", r));
        continue;
      end
      lead = env.to_cycles(run_of[order[l-1]].last - round_posted[r]);
      gap = env.to_cycles(run_of[round_live[r]].first - run_of[order[l-1]].last);
      $display("FULL_RING %s round %0d, %s, lookahead slot %0d: %s then %s, live posted %0.0f cycles before the last bin it waits for, first bin %0.0f cycles after it",
               decode ? "dec" : "enc", r, round_full[r] ? "ring full" : "one short of full",
               round_lookahead[r].index, order[k+1].name, order[k+2].name, lead, gap);
      if (order[k+1] != first || order[k+2] != second)
        ez_log::error($sformatf("round %0d (%s): %s and %s ran after %s, expected %s and %s", r,
                                round_full[r] ? "ring full" : "one short of full",
                                order[k+1].name, order[k+2].name, round_running[r].name,
                                first.name, second.name));
      else if (lead < round_trip())
        ez_log::error($sformatf("round %0d: the live job was posted only %0.0f cycles ahead, below a round trip",
                                r, lead));
      else if (gap > 100.0)
        ez_log::error($sformatf("round %0d: %0.0f cycles to the live job's first bin, above 100", r,
                                gap));
    end
  endfunction

  virtual task body();
    env.read_latency(40, 60);
    for (int engine = 0; engine < 2; engine++) begin
      use_engine(engine);
      round_running.delete();
      round_lookahead.delete();
      round_live.delete();
      round_full.delete();
      round_posted.delete();
      env.host.setup_queue(live_queue, decode, 0, 0, 1, 4, 4);
      env.host.setup_queue(batch_queue, decode, 0, 1, 1, 2, 4);
      for (int round = 0; round < rounds; round++) one_round(round % 2 == 0);
      check_rounds();
    end
  endtask
endclass

// A live DRAM-fed queue of each engine is aborted at every offset from 8 cycles before the
// running slice's last bin to 4 after the live job's first bin, which takes in the hand-over of
// its job and the pick of the job behind it as the next lookahead. The handed-over job must end
// ABORTED, the one behind it ABORTED or, left in the ring, run later, and the third job of the
// queue run later. Jobs on two other queues and one more on the aborted queue, once enabled
// again, must then run.
class ez_test_abort_handover extends ez_test_lookahead;
  int run_queue = 9;
  int other_live = 1;
  int other_batch = 8;
  int first_offset = -8;
  real slice_cycles_seen;
  real handover_gap;

  function new(ez_env env);
    super.new(env, "abort_handover");
  endfunction

  // With no abort: the running slice's length and the cycles from its last bin to the live
  // job's first.
  task calibrate();
    ez_bin_run running;
    ez_bin_run next;
    ez_job live = slice_job(4, 0, 3);
    int count = runs_seen();
    env.post(run_queue, slice_job(12, 0, 7));
    wait_run(count, running);
    env.post(live_queue, live);
    env.wait_done(max_cycles);
    next = latest_run();
    if (running == null || next == null || next == running) return;
    slice_cycles_seen = env.to_cycles(running.last - running.first);
    handover_gap = env.to_cycles(next.first - running.last);
    $display("%s: running slice of %0.0f cycles, live job's first bin %0.0f cycles after its last",
             decode ? "decode" : "encode", slice_cycles_seen, handover_gap);
  endtask

  task one_round(int offset);
    ez_bin_run running;
    ez_job live = slice_job(4, 0, 3);
    ez_job behind[2] = '{slice_job(4, 0, 8), slice_job(4, 0, 9)};
    realtime first;
    realtime taken;
    int count = runs_seen();
    live.status = EZ_ST_ABORTED;
    live.check_fields = 0;
    behind[0].other_status = '{EZ_ST_ABORTED};

    env.post(run_queue, slice_job(12, 0, 7));
    wait_run(count, running);
    if (running == null) return;
    first = running.first;
    env.post(live_queue, live, 0);
    env.post(live_queue, behind[0], 0);
    env.post(live_queue, behind[1]);
    quiet_host();
    env.wait_cycles(int'(slice_cycles_seen + offset - env.to_cycles($realtime - first)));
    env.host.abort_queue(live_queue);
    resume_host();

    // other queues, then the aborted queue again
    env.post(other_live, slice_job(4, 0, 5));
    env.post(other_batch, slice_job(4, 0, 6));
    for (int waited = 0; !live.done && waited < max_cycles; waited++) env.wait_cycles(1);
    env.host.enable_queue(live_queue);
    env.post(live_queue, slice_job(4, 0, 4));
    env.wait_done(max_cycles);

    taken = abort_after(live_queue, first);
    $display("ABORT_HANDOVER %s offset %0d: abort taken %0.0f cycles after the running slice's last bin, the live job %s output, the job behind it %s",
             decode ? "dec" : "enc", offset,
             taken < 0 ? -9999.0 : env.to_cycles(taken - running.last),
             env.output_first(live) >= 0 ? "wrote" : "wrote no",
             behind[0].completion[7:0] == EZ_ST_ABORTED ? "ABORTED" : "ran after the enable");
  endtask

  virtual task body();
    env.read_latency(40, 60);
    steady_host();
    fork
      watch_writes();
    join_none
    for (int engine = 0; engine < 2; engine++) begin
      use_engine(engine);
      live_queue = decode ? 11 : 3;
      run_queue = decode ? 14 : 9;
      other_live = decode ? 10 : 1;
      other_batch = decode ? 12 : 8;
      env.host.setup_queue(live_queue, decode, 0, 0, 1, 4, 4);
      env.host.setup_queue(run_queue, decode, 0, 1, 1, 4, 4);
      env.host.setup_queue(other_live, decode, 0, 0, 1, 4, 4);
      env.host.setup_queue(other_batch, decode, 0, 1, 1, 4, 4);
      slice_cycles_seen = 0.0;
      calibrate();
      if (slice_cycles_seen <= 0) begin
        ez_log::error("the calibration round saw no slice");
        return;
      end
      for (int offset = first_offset; offset <= handover_gap + 4; offset++) one_round(offset);
    end
  endtask
endclass

// The batch lookahead job's queue is aborted at 40 offsets around the DESC_TAIL write that makes
// a live queue eligible to replace it, on each engine, and around the first s_axis beat of a
// stream-fed live job on the encode engine. An abort up to the replacement wins and the job ends
// ABORTED without running. One after it finds the job back in the ring, where it runs once the
// queue is enabled again. Both outcomes must be seen, and the live job runs next either way.
class ez_test_abort_meet extends ez_test_lookahead;
  int run_queue;
  bit stream_live;
  int first_offset = -15;
  int offsets = 40;
  ez_job round_running[$];
  ez_job round_lookahead[$];
  ez_job round_live[$];
  int round_offset[$];
  real round_taken[$];

  function new(ez_env env);
    super.new(env, "replace_abort_meet");
  endfunction

  // A live job whose records come on s_axis, for the encode engine.
  function ez_job stream_job(int mb_count, int seed);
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
    return env.encode_job(slice, 1);
  endfunction

  task one_round(int offset);
    ez_bin_run running;
    ez_job run = slice_job(12, 0, 7);
    ez_job lookahead = slice_job(4, 0, 7);
    ez_job live = stream_live ? stream_job(4, 3) : slice_job(4, 0, 3);
    realtime mark;
    realtime tail;
    realtime taken;
    bit [31:0] abort_value;
    bit [31:0] tail_value;
    bit picked;
    int count = runs_seen();
    lookahead.other_status = '{EZ_ST_ABORTED};

    // running job, then the batch lookahead job of another queue
    env.post(run_queue, run);
    wait_run(count, running);
    if (running == null) return;
    env.post(batch_queue, lookahead);
    wait_picked(batch_queue, picked);
    if (!picked) return;

    // The live descriptor is placed first, then DESC_TAIL and the abort are written in the order
    // and at the distance that the offset gives. A stream-fed live queue is made eligible by the
    // first beat of its packet instead, which comes on a port of its own.
    mark = $realtime;
    if (stream_live) begin
      env.host.post(live_queue, live);
      env.posted.push_back(live);
      env.packet_of[live] = env.record_packet(live);
      quiet_host();
      if (offset < 0) begin
        env.host.abort_queue(batch_queue);
        env.wait_cycles(-offset - 1);
        env.source.send(env.packet_of[live]);
      end else begin
        env.source.send(env.packet_of[live]);
        env.wait_cycles(offset);
        env.host.abort_queue(batch_queue);
      end
    end else begin
      env.post(live_queue, live, 0);
      quiet_host();
      env.host.queues[batch_queue].enabled = 0;
      abort_value = env.host.queues[batch_queue].cfg_value() | (32'd1 << EZ_CFG_ABORT);
      tail_value = env.host.queues[live_queue].tail;
      if (offset < 0)
        write_pair(env.host.qreg(batch_queue, EZ_QREG_CFG), abort_value,
                   env.host.qreg(live_queue, EZ_QREG_DESC_TAIL), tail_value, -offset - 1);
      else
        write_pair(env.host.qreg(live_queue, EZ_QREG_DESC_TAIL), tail_value,
                   env.host.qreg(batch_queue, EZ_QREG_CFG), abort_value, offset);
    end
    resume_host();
    for (int waited = 0; !live.done && waited < max_cycles; waited++) env.wait_cycles(1);
    env.host.enable_queue(batch_queue);
    env.wait_done(max_cycles);

    if (!stream_live) tail = write_after(live_queue, EZ_QREG_DESC_TAIL, 0, mark);
    else if (env.source.first_taken.exists(env.packet_of[live]))
      tail = env.source.first_taken[env.packet_of[live]];
    else tail = -1.0;
    taken = abort_after(batch_queue, mark);
    round_running.push_back(run);
    round_lookahead.push_back(lookahead);
    round_live.push_back(live);
    round_offset.push_back(offset);
    round_taken.push_back(taken < 0 || tail < 0 ? -9999.0 : env.to_cycles(taken - tail));
  endtask

  function string label();
    return decode ? "dec" : stream_live ? "enc_stream" : "enc";
  endfunction

  // Outcome of each round by the abort's cycle against the live DESC_TAIL write, and the live
  // job next after the running slice.
  function void check_rounds();
    ez_bin_run run_of[ez_job];
    ez_job order[$];
    int aborted = 0;
    int replaced = 0;
    real last_aborted = -9999.0;
    real first_replaced = 9999.0;
    void'(engine_order(run_of, order));
    foreach (round_live[r]) begin
      bit won = round_lookahead[r].completion[7:0] == EZ_ST_ABORTED;
      int k = position(order, round_running[r]);
      if (won) begin
        aborted++;
        if (round_taken[r] > last_aborted) last_aborted = round_taken[r];
      end else begin
        replaced++;
        if (round_taken[r] < first_replaced) first_replaced = round_taken[r];
      end
      $display("ABORT_MEET %s offset %0d: abort taken %0.0f cycles after the live %s, lookahead job %s",
               label(), round_offset[r], round_taken[r],
               stream_live ? "packet's first beat" : "DESC_TAIL write",
               won ? "ABORTED" : "replaced and run later");
      if (order.size() > 0 && (k < 0 || k + 1 >= order.size() || order[k+1] != round_live[r]))
        ez_log::error($sformatf("offset %0d: the live job did not run next after %s",
                                round_offset[r], round_running[r].name));
    end
    $display("ABORT_MEET %s: %0d rounds aborted the lookahead job (latest abort at %0.0f), %0d found it replaced (earliest at %0.0f)",
             label(), aborted, last_aborted, replaced, first_replaced);
    if (aborted == 0 || replaced == 0)
      ez_log::error($sformatf("%s: the sweep did not reach both sides of the replacement",
                              label()));
  endfunction

  virtual task body();
    env.read_latency(50, 50);
    steady_host();
    fork
      watch_writes();
    join_none
    for (int pass = 0; pass < 3; pass++) begin
      use_engine(pass == 1);
      stream_live = pass == 2;
      if (stream_live) live_queue = 6;
      run_queue = decode ? 13 : 5;
      round_running.delete();
      round_lookahead.delete();
      round_live.delete();
      round_offset.delete();
      round_taken.delete();
      env.host.setup_queue(live_queue, decode, stream_live, 0, 1, 4, 4);
      env.host.setup_queue(run_queue, decode, 0, 1, 1, 4, 4);
      env.host.setup_queue(batch_queue, decode, 0, 1, 1, 4, 4);
      for (int offset = first_offset; offset < first_offset + offsets; offset++)
        one_round(offset);
      check_rounds();
    end
  endtask
endclass

function automatic ez_test make_lookahead_test(string name, ez_env env);
  ez_test_full_ring full_ring;
  ez_test_abort_handover abort_handover;
  ez_test_abort_meet abort_meet;
  case (name)
    "replace_full_ring": begin
      full_ring = new(env);
      return full_ring;
    end
    "abort_handover": begin
      abort_handover = new(env);
      return abort_handover;
    end
    "replace_abort_meet": begin
      abort_meet = new(env);
      return abort_meet;
    end
    default: return null;
  endcase
endfunction
