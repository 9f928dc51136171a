// A stream-fed CAVLC lookahead job aborted behind a long CABAC slice. The engine takes it marked,
// and its one item reaches the CAVLC encoder in the cycle of the job start.
class ez_test_chk_cavlc_abort extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job running[$];
    ez_job victim[$];
    int aborted = 0;
    env.host.setup_queue(12, 0, 0);
    env.host.setup_queue(4, 0, 1);
    for (int round = 0; round < 3; round++) begin
      ez_slice slice = small_slice(16);
      ez_job job;
      bit seen;
      slice.width = 4;
      slice.height = 4;
      slice.first_mb = 0;
      slice.mb_count = 16;
      running.push_back(env.encode_job(slice, 0));

      slice = small_slice(6);
      slice.entropy = 1;
      slice.width = 6;
      slice.height = 1;
      slice.first_mb = 0;
      slice.mb_count = 6;
      job = env.encode_job(slice, 1);
      job.other_status.push_back(EZ_ST_ABORTED);
      victim.push_back(job);

      env.post(12, running[round]);
      wait_qreg_bits(12, EZ_QREG_STATUS, 32'h4, 20000, seen);
      env.post(4, job);
      wait_qreg_bits(4, EZ_QREG_STATUS, 32'h8, 20000, seen);
      if (!seen) ez_log::error("queue 4's job never became the lookahead job");
      env.host.abort_queue(4);
      env.wait_done(max_cycles);
      env.host.enable_queue(4);
    end
    foreach (victim[i]) if (victim[i].done && victim[i].completion[7:0] == EZ_ST_ABORTED) aborted++;
    $display("chk_cavlc_abort: %0d of %0d lookahead jobs ended ABORTED", aborted, victim.size());
    if (aborted != victim.size())
      ez_log::error($sformatf("%0d lookahead jobs ABORTED, expected %0d", aborted, victim.size()));
  endtask
endclass

// CABAC I slices of 2 to 8 MBs whose last record is an I_PCM record cut after some sample beats.
// The encoder's done then reaches the rate estimator with bundles still in its pipeline. Each
// failing job is followed by a good one on the same queue, whose estimate the scoreboard compares
// with the model. The failing job's est_bits is not defined.
class ez_test_chk_pcm_short extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_job pcm_short_job();
    ez_slice slice = small_slice(8);
    ez_job job = env.new_job("pcm_short", slice, 0, 0);
    int last_start;
    int beats;
    slice.width = 4;
    slice.height = 2;
    slice.first_mb = 0;
    slice.mb_count = $urandom_range(8, 2);
    slice.chroma = 1;
    slice.pcm_pct = 100;
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    beats = ez_model_buf_len(EZ_BUF_REC);
    last_start = ez_model_rec_start(EZ_BUF_REC, slice.mb_count - 1);
    void'(ez_model_write_header());
    ez_model_buf_truncate(EZ_BUF_REC, $urandom_range(beats - 1, last_start + 2));
    job.write_out = 0;
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);
    return job;
  endfunction

  virtual task body();
    env.host.setup_queue(3, 0, 0);
    for (int i = 0; i < 12; i++) begin
      ez_job job = pcm_short_job();
      if (job.status != EZ_ST_ENC_SHORT)
        ez_log::error($sformatf("%s: the model gives status %h", job.name, job.status));
      env.post(3, job);
      env.post(3, small_job(0, 0, 8));
    end
    env.wait_done(max_cycles);
  endtask
endclass

function automatic ez_test make_checker_test(string name, ez_env env);
  ez_test_chk_cavlc_abort cavlc_abort;
  ez_test_chk_pcm_short pcm_short;
  case (name)
    "chk_cavlc_abort": begin
      cavlc_abort = new(env);
      return cavlc_abort;
    end
    "chk_pcm_short": begin
      pcm_short = new(env);
      return pcm_short;
    end
    default: return null;
  endcase
endfunction
