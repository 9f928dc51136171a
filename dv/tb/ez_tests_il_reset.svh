// Resets in mid-traffic where interlaced state lives, each followed by clean traffic.
class ez_test_il_reset extends ez_test_interlaced;
  // QUEUES OF THE TRAFFIC CUT BY A RESET
  int target_enc_q = 1;
  int busy_enc_q = 2;
  int target_dec_q = 6;
  int busy_dec_q = 8;
  int enc_stream_q = 3;

  // MOMENT OF THE RESET
  string point;
  int target_path;
  int target_run;
  int busy_path;
  int busy_run;
  int stop_beats;  // s_axis beats through the top MB's record
  int hold_mode;  // 0 none, 1 a fixed count, 2 until the coder is quiet
  int hold_cycles;
  int probe_target;  // CAVLC decoder beats at which the reset falls
  int requests_after;  // arithmetic decoder requests after the top MB's update
  int packet_beats;  // m_axis beats at which the reset falls
  int top_addr;
  int top_beat;
  int bottom_bins;
  int beats_driven;
  string where;

  // CHECKS AFTER A RESET
  bit quiet;
  int stale_tids[$];
  int stale_beats;
  int resets_done;
  int fresh_posted;
  int fresh_ok;

  function new(ez_env env, string name);
    super.new(env, name);
  endfunction

  function int probe(int path, int run);
    if (ez_bin_log::runs[path].size() <= run) return 0;
    return ez_bin_log::runs[path][run].count;
  endfunction

  function bit coder_quiet(int path, int run, int cycles);
    if (probe(path, run) == 0) return 0;
    return env.to_cycles($realtime - ez_bin_log::runs[path][run].last) >= cycles;
  endfunction

  function bit top_update();
`ifdef EZ_GATE_LEVEL
    return 0;
`else
    return tb_top.dut.u_dec_nbr.upd_valid && tb_top.dut.u_dec_nbr.upd_ready &&
        tb_top.dut.u_dec_nbr.upd_mb_addr == top_addr;
`endif
  endfunction

  function int taken_on_m_axis();
    if (env.sink.open_packet[target_dec_q] == null) return 0;
    return env.sink.open_packet[target_dec_q].beats.size();
  endfunction

  function int bursts();
    int count = 0;
    for (int id = 0; id < 16; id++) count += env.mem.read_bursts[id] + env.mem.write_bursts[id];
    return count;
  endfunction

  // First beat of every MB's record, then the count of beats.
  function void record_starts(ez_job job, ref int starts[$]);
    starts.delete();
    ez_model_init();
    void'(ez_model_set_desc(job.desc));
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (job.records[i]) ez_model_buf_push_beat(EZ_BUF_REC, job.records[i]);
    for (int k = 0; k <= job.records.size(); k++) begin
      int start = ez_model_rec_start(EZ_BUF_REC, k);
      if (start < 0) break;
      starts.push_back(start);
    end
    starts.push_back(job.records.size());
  endfunction

  // JOBS
  // A heavy slice keeps the other path coding through the reset.
  function ez_job busy_job(bit decode, bit stream);
    int kind = $urandom_range(2);
    ez_slice slice = il_slice(kind, $urandom_range(1) ? EZ_SLICE_I : EZ_SLICE_P, $urandom_range(1),
                              11, 4, 0, kind == 1 ? 22 : 44);
    ez_job job;
    slice.qp = $urandom_range(22, 12);
    slice.heavy = 1;
    slice.pcm_pct = 0;
    job = decode ? env.decode_job(slice, stream) : env.encode_job(slice, stream);
    job.write_out = 0;
    return job;
  endfunction

  function ez_job pair_job(bit entropy);
    int width = $urandom_range(4, 2);
    ez_slice slice = il_slice(1, $urandom_range(2), entropy, width, 4, 0, 2 * width);
    ez_job job;
    int starts[$];
    int skipped_tops[$];
    int pair;
    slice.skip_pct = 40;
    slice.field_pct = 50;
    job = env.encode_job(slice, 1);
    job.write_out = 0;
    if (job.status != EZ_ST_OK)
      ez_log::error($sformatf("%s: the model refuses its own slice with status %h", job.name,
                              job.status));
    record_starts(job, starts);
    for (int p = 0; p < 2 * width; p++)
      if (job.records[starts[2*p]][EZ_R_SKIP]) skipped_tops.push_back(p);
    pair = $urandom_range(2 * width - 1);
    if (skipped_tops.size() > 0 && $urandom_range(1))
      pair = skipped_tops[$urandom_range(skipped_tops.size() - 1)];
    top_addr = 2 * pair;
    stop_beats = starts[2*pair+1];
    hold_mode = $urandom_range(2);
    hold_cycles = $urandom_range(48, 1);
    where = $sformatf("%s top MB %0d ends at s_axis beat %0d of %0d", job.name, top_addr,
                      stop_beats, job.records.size());
    if (job.records[starts[2*pair]][EZ_R_SKIP]) where = {where, ", skipped"};
    return job;
  endfunction

  // A pair whose top MB is skipped and whose bottom MB is coded, so that the top's record is held
  // while the bottom is decoded.
  function ez_job held_job(bit entropy);
    for (int draw = 0; draw < 64; draw++) begin
      int width = $urandom_range(4, 2);
      ez_slice slice = il_slice(1, $urandom_range(1) ? EZ_SLICE_P : EZ_SLICE_B, entropy, width, 4,
                                0, 2 * width);
      ez_job job;
      int mb_bins[$];
      int starts[$];
      int tops[$];
      int top;
      slice.skip_pct = 45;
      slice.field_pct = 50;
      job = env.decode_job(slice, 1);
      if (job.status != EZ_ST_OK) continue;
      for (int k = 0; k < 4 * width; k++) mb_bins.push_back(ez_model_mb_bins(EZ_PATH_DEC, k));
      record_starts(job, starts);
      for (int t = 0; t + 1 < 4 * width; t += 2)
        if (job.records[starts[t]][EZ_R_SKIP] && !job.records[starts[t+1]][EZ_R_SKIP] &&
            (entropy || mb_bins[t+1] >= 24))
          tops.push_back(t);
      if (tops.size() == 0) continue;
      top = tops[$urandom_range(tops.size() - 1)];
      top_addr = top;
      top_beat = starts[top];
      bottom_bins = mb_bins[top+1];
      probe_target = $urandom_range(starts[top+2] - 1, starts[top+1]);
      requests_after = $urandom_range(5, 3);
      where = $sformatf("%s skipped top MB %0d is beat %0d, its bottom MB beats %0d to %0d",
                        job.name, top, top_beat, starts[top+1], starts[top+2] - 1);
      if (!entropy) where = {where, $sformatf(" with %0d bins", bottom_bins)};
      return job;
    end
    ez_log::error($sformatf("%s: no MBAFF slice with a skipped top over a coded bottom", name));
    return null;
  endfunction

  function ez_job field_job(bit entropy);
    int width = $urandom_range(5, 3);
    int rows = $urandom_range(3, 2);
    ez_slice slice = il_slice(2, $urandom_range(2), entropy, width, rows, 0, width * rows);
    ez_job job = env.decode_job(slice, 1);
    if (job.status != EZ_ST_OK)
      ez_log::error($sformatf("%s: the model refuses its own slice with status %h", job.name,
                              job.status));
    packet_beats = $urandom_range(job.expect_records.size() - 2, 1);
    where = $sformatf("%s field of %0d MBs, %0d record beats and the trailer, bottom_field_flag %0d",
                      job.name, width * rows, job.expect_records.size() - 1, slice.bottom_field);
    return job;
  endfunction

  // STREAM UP TO THE BOTTOM MB
  // The packet stops after the top MB's record and is never finished, as a reset cuts it.
  task drive_records(ez_packet packet, int stop);
    virtual ez_axis_if vif = env.source.vif;
    for (int i = 0; i < stop; i++) begin
      vif.tvalid <= 1'b1;
      vif.tdata <= packet.beats[i];
      vif.tid <= packet.tid;
      vif.tlast <= (i == packet.beats.size() - 1);
      do @(posedge vif.clk); while (vif.aresetn && !(vif.tvalid && vif.tready));
      if (!vif.aresetn) break;
      beats_driven++;
    end
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
  endtask

  // THE MOMENT
  // Probes and ports are read at the falling edge, and reset is asserted there, so that the design
  // takes no beat or bin between the moment and the reset.
  task wait_moment();
    int reached_at = -1;
    bit top_seen = 0;
    int base = 0;
    bit hit = 0;
    int waited;
    for (waited = 0; waited < 50000 && !hit; waited++) begin
      @(negedge env.ctl.clk);
      case (point)
        "enc_cabac_pair", "enc_cavlc_pair": begin
          if (reached_at < 0 && beats_driven >= stop_beats) reached_at = waited;
          if (reached_at >= 0)
            case (hold_mode)
              0: hit = 1;
              1: hit = waited - reached_at >= hold_cycles;
              default: hit = coder_quiet(target_path, target_run, 24) || waited - reached_at >= 4000;
            endcase
        end
        "dec_cavlc_held": hit = probe(3, target_run) >= probe_target;
        "dec_cabac_held": begin
          if (!top_seen && top_update()) begin
            top_seen = 1;
            base = probe(2, target_run);
          end
          hit = top_seen && probe(2, target_run) - base >= requests_after;
        end
        default: hit = taken_on_m_axis() >= packet_beats;
      endcase
    end
    env.ctl.aresetn = 1'b0;
    if (!hit) ez_log::error($sformatf("%s: the moment was not reached in %0d cycles (%s)", point,
                                      waited, where));
    case (point)
      "enc_cabac_pair", "enc_cavlc_pair":
      where = {where, $sformatf(", %0d beats taken, reset %0d cycles after the last", beats_driven,
                                reached_at < 0 ? -1 : waited - 1 - reached_at)};
      "dec_cavlc_held":
      where = {where, $sformatf(", %0d beats out of the CAVLC decoder, %0d taken on m_axis",
                                probe(3, target_run), taken_on_m_axis())};
      "dec_cabac_held":
      where = {where, $sformatf(", %0d requests after the top MB's update, %0d beats taken on m_axis",
                                probe(2, target_run) - base, taken_on_m_axis())};
      default: where = {where, $sformatf(", %0d beats taken on m_axis", taken_on_m_axis())};
    endcase
  endtask

  // The other path must still be coding when the reset falls.
  function void check_busy();
    int idle;
    if (probe(busy_path, busy_run) == 0) begin
      ez_log::error($sformatf("%s: the other path coded nothing before the reset", point));
      return;
    end
    idle = env.to_cycles($realtime - ez_bin_log::runs[busy_path][busy_run].last);
    $display("il_reset: %s at %0t: %s; the other path had coded %0d bins or elements, the last %0d cycles before",
             point, $time, where, probe(busy_path, busy_run), idle);
    if (idle > 200)
      ez_log::error($sformatf("%s: the other path was idle for %0d cycles at the reset", point, idle));
  endfunction

  // AFTER THE RESET
  // Every buffer written so far belongs to traffic that the reset cut, so writes to any of them
  // are refused from now on. No burst and no m_axis beat may come before new jobs are posted.
  task after_reset();
    int reset_cycles = $urandom_range(10, 1);
    int bursts_before = bursts();
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    quiet = 1;
    stale_tids = '{target_dec_q, busy_dec_q};
    env.mem.write_regions.delete();
    env.forget_jobs();
    first_cycle_access(reset_cycles);
    expect_reg(EZ_REG_ENC_STATUS, 0, '1, "ENC_STATUS after reset");
    expect_reg(EZ_REG_DEC_STATUS, 0, '1, "DEC_STATUS after reset");
    expect_reg(EZ_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");
    for (int q = 0; q < 16; q++) expect_qreg(q, EZ_QREG_STATUS, 0, "STATUS after reset");
    env.wait_cycles(200);
    quiet = 0;
    if (bursts() != bursts_before)
      ez_log::error($sformatf("%s: %0d m_axi bursts after the reset before any job was posted",
                              point, bursts() - bursts_before));
    resets_done++;
  endtask

  task watch_m_axis();
    virtual ez_axis_if m_axis = env.sink.vif;
    forever begin
      bit stale = 0;
      @(posedge m_axis.clk);
      if (!m_axis.aresetn || !(m_axis.tvalid && m_axis.tready)) continue;
      foreach (stale_tids[i]) if (m_axis.tid == stale_tids[i]) stale = 1;
      if (!quiet && !stale) continue;
      stale_beats++;
      if (stale_beats > 4) continue;
      if (quiet)
        ez_log::error($sformatf("%s: m_axis beat of tid %0d before any job was posted after the reset: %h",
                                point, m_axis.tid, m_axis.tdata));
      else
        ez_log::error($sformatf("%s: m_axis beat of tid %0d, a queue whose slice the reset cut: %h",
                                point, m_axis.tid, m_axis.tdata));
    end
  endtask

  // ONE RESET
  task run_point(string name_of_point);
    bit decode = name_of_point.substr(0, 2) == "dec";
    bit busy_stream = decode ? $urandom_range(1) : 1;
    int busy_q = decode ? busy_enc_q : busy_dec_q;
    ez_job target;
    ez_job busy;
    point = name_of_point;
    stale_tids.delete();
    case (point)
      "enc_cabac_pair": target = pair_job(0);
      "enc_cavlc_pair": target = pair_job(1);
      "dec_cabac_held": target = held_job(0);
      "dec_cavlc_held": target = held_job(1);
      default: target = field_job($urandom_range(1));
    endcase
    if (target == null) return;
    target_path = (decode ? 2 : 0) + target.desc[EZ_D_ENTROPY];
    busy = busy_job(!decode, busy_stream);
    busy_path = (decode ? 0 : 2) + busy.desc[EZ_D_ENTROPY];

    // other path at full rate
    env.sink.stall_pct = 0;
    env.source.gap_pct = 0;
    env.host.setup_queue(busy_q, !decode, busy_stream);
    env.host.setup_queue(decode ? target_dec_q : target_enc_q, decode, 1);
    busy_run = ez_bin_log::runs[busy_path].size();
    env.post(busy_q, busy);
    for (int waited = 0; waited < 50000 && probe(busy_path, busy_run) == 0; waited++)
      @(negedge env.ctl.clk);

    // target slice
    env.host.stop_collect();
    target_run = ez_bin_log::runs[target_path].size();
    if (decode) begin
      env.post(target_dec_q, target);
    end else begin
      env.host.post(target_enc_q, target);
      env.posted.push_back(target);
      beats_driven = 0;
      fork
        drive_records(env.record_packet(target), stop_beats);
      join_none
    end
    wait_moment();
    check_busy();
    after_reset();
  endtask

  // CLEAN TRAFFIC
  // Progressive, MBAFF and field slices on both paths, to memory and to the streams.
  task fresh_slices(int round);
    ez_job jobs[$];
    int passed = 0;
    env.sink.stall_pct = 10;
    env.source.gap_pct = 10;
    if (!env.host.collecting)
      fork
        env.host.collect();
      join_none
    env.host.setup_queue(enc_q, 0, 0);
    env.host.setup_queue(enc_stream_q, 0, 1);
    env.host.setup_queue(dec_stream_q, 1, 1);
    env.host.setup_queue(dec_memory_q, 1, 0);
    for (int i = 0; i < 6; i++) begin
      ez_slice slice = il_slice(i % 3, $urandom_range(2), (i / 3 + round) % 2);
      ez_job encode = env.encode_job(slice, i % 2);
      ez_job decode = env.decode_job(slice, i % 2 == 0);
      if (encode.status != EZ_ST_OK || decode.status != EZ_ST_OK)
        ez_log::error($sformatf("%s: the model refuses its own slice with status %h and %h",
                                encode.name, encode.status, decode.status));
      env.post(i % 2 ? enc_stream_q : enc_q, encode);
      env.post(i % 2 ? dec_memory_q : dec_stream_q, decode);
      jobs.push_back(encode);
      jobs.push_back(decode);
    end
    env.wait_done(max_cycles * 4);
    foreach (jobs[i]) if (ok(jobs[i])) passed++;
    fresh_posted += jobs.size();
    fresh_ok += passed;
    $display("il_reset: after %s, %0d of %0d slices completed OK", point, passed, jobs.size());
  endtask

  virtual task body();
    string points[$] = '{"enc_cabac_pair", "enc_cavlc_pair", "dec_cabac_held", "dec_cavlc_held",
                         "dec_field"};
    points.shuffle();
    fork
      watch_m_axis();
    join_none
    foreach (points[i]) begin
      run_point(points[i]);
      fresh_slices(i);
    end
    $display("il_reset: %0d resets, %0d of %0d slices after them completed OK, %0d stale m_axis beats",
             resets_done, fresh_ok, fresh_posted, stale_beats);
    if (resets_done != points.size())
      ez_log::error($sformatf("il_reset: %0d of %0d resets made", resets_done, points.size()));
  endtask
endclass

function automatic ez_test make_il_reset_test(string name, ez_env env);
  ez_test_il_reset test = new(env, name);
  return test;
endfunction
