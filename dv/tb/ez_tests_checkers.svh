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

function automatic ez_test make_checker_test(string name, ez_env env);
  ez_test_chk_cavlc_abort cavlc_abort;
  case (name)
    "chk_cavlc_abort": begin
      cavlc_abort = new(env);
      return cavlc_abort;
    end
    default: return null;
  endcase
endfunction
