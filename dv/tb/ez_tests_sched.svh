// A batch lookahead job aborted beside an enabled live queue, on each engine, ends ABORTED once and
// ahead of a live job posted after the abort. Its input may be read at its pick, so the reads made
// while it was held are only reported.
class ez_test_sched_deferred_abort extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  task one_engine(bit decode, int live_q, int run_q, int batch_q);
    ez_job run;
    ez_job victim;
    ez_job live;
    ez_slice slice;
    bit seen;
    int id = decode ? 2 : 1;
    int bursts;
    env.host.setup_queue(live_q, decode, 0, 0, 1, 4, 4);
    env.host.setup_queue(run_q, decode, 0, 1, 1, 4, 4);
    env.host.setup_queue(batch_q, decode, 0, 1, 1, 4, 4);
    slice = small_slice(24);
    slice.heavy = 1;
    run = decode ? env.decode_job(slice, 0) : env.encode_job(slice, 0);
    env.post(run_q, run);
    wait_qreg_bits(run_q, EZ_QREG_STATUS, 32'h4, 20000, seen);
    if (!seen) ez_log::error($sformatf("queue %0d never ran its job", run_q));

    victim = small_job(decode, 0, 4);
    victim.status = EZ_ST_ABORTED;
    victim.check_fields = 0;
    victim.check_data = 0;
    bursts = env.mem.read_bursts[id];
    env.post(batch_q, victim);
    wait_qreg_bits(batch_q, EZ_QREG_STATUS, 32'h8, 20000, seen);
    if (!seen) ez_log::error($sformatf("queue %0d job never became the lookahead job", batch_q));
    expect_qreg(run_q, EZ_QREG_STATUS, 32'h5, "running queue STATUS at the abort");
    env.host.abort_queue(batch_q);
    live = small_job(decode, 0, 4);
    env.post(live_q, live);
    env.wait_done(max_cycles);

    if (!victim.done || victim.completion[7:0] != EZ_ST_ABORTED)
      ez_log::error($sformatf("aborted lookahead job of queue %0d did not end ABORTED", batch_q));
    if (live.done_cycle < victim.done_cycle)
      ez_log::error("live job completed before the aborted job picked ahead of it");
    $display("lookahead abort on %s: %0d read bursts on ID %0d while it was held",
             decode ? "decode" : "encode", env.mem.read_bursts[id] - bursts, id);
  endtask

  virtual task body();
    one_engine(0, 1, 9, 8);
    one_engine(1, 3, 14, 15);
  endtask
endclass

function automatic ez_test make_sched_test(string name, ez_env env);
  ez_test_sched_deferred_abort deferred_abort;
  case (name)
    "sched_deferred_abort": begin
      deferred_abort = new(env);
      return deferred_abort;
    end
    default: return null;
  endcase
endfunction
