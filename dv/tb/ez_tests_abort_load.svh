// A DRAM-fed queue is aborted at every cycle from 0 to 160 after the DESC_TAIL write that posts
// its only job to an idle engine, which takes in the pick of that job and its descriptor load.
// Passes run the encode engine with a slice header past the cached 1,024 bits and with a short
// header, and the decode engine. The job must complete once, ABORTED or OK, and an ABORTED job
// whose input was never read must write no output. Jobs then posted on another queue and on
// the aborted queue, once enabled again, must complete within the cycle limit of wait_done.
class ez_test_abort_load extends ez_test_lookahead;
  int load_queue;
  int other_queue;
  bit long_header;
  int last_delay = 160;
  ez_test_long_header headers;
  int aborted_unread;  // ABORTED with no input read
  int aborted_after_desc;  // the same, with the abort taken after the descriptor came back
  int aborted_running;
  int run_later;
  int run_before;

  function new(ez_env env);
    super.new(env, "abort_load");
    headers = new(env);
    max_cycles = 60000;
  endfunction

  function string label();
    return decode ? "dec" : long_header ? "enc_long_header" : "enc_short_header";
  endfunction

  function ez_job load_job(int seed);
    if (long_header) return headers.header_job(2000, 0, 0);
    return slice_job(4, 0, seed);
  endfunction

  // Return of the first descriptor read of an address issued at or after a moment, or -1.
  function realtime descriptor_back(bit [39:0] address, realtime moment);
    foreach (read_address[i])
      if (read_address[i] == address && read_issued[i] >= moment) return read_returned[i];
    return -1.0;
  endfunction

  // First write of a queue register taken at or after a moment, or -1.
  function realtime first_write(int q, bit [5:0] offset, realtime moment);
    foreach (write_taken[i])
      if (write_address[i] == env.host.qreg(q, offset) && write_taken[i] >= moment)
        return write_taken[i];
    return -1.0;
  endfunction

  task one_round(int delay);
    ez_queue queue = env.host.queues[load_queue];
    ez_job job = load_job(delay);
    bit [39:0] slot;
    bit [31:0] abort_value;
    realtime mark;
    realtime tail;
    realtime taken;
    realtime back;
    realtime input_read;
    realtime output_seen;
    bit [7:0] status;
    string outcome;
    job.other_status = '{EZ_ST_ABORTED};

    // DESC_TAIL, then the abort delay cycles after it is taken
    mark = $realtime;
    env.post(load_queue, job, 0);
    slot = queue.desc_base + 64 * job.index;
    quiet_host();
    queue.enabled = 0;
    abort_value = queue.cfg_value() | (32'd1 << EZ_CFG_ABORT);
    write_pair(env.host.qreg(load_queue, EZ_QREG_DESC_TAIL), queue.tail,
               env.host.qreg(load_queue, EZ_QREG_CFG), abort_value, delay);
    resume_host();

    // The job may still sit in the ring, so its completion is awaited only for a while.
    for (int waited = 0; !job.done && waited < 1000; waited++) env.wait_cycles(1);
    back = descriptor_back(slot, mark);
    env.host.enable_queue(load_queue);
    env.post(other_queue, slice_job(4, 0, 5));
    env.post(load_queue, slice_job(4, 0, 6));
    env.wait_done(max_cycles);

    tail = first_write(load_queue, EZ_QREG_DESC_TAIL, mark);
    taken = abort_after(load_queue, mark);
    if (tail < 0 || taken < 0) begin
      ez_log::error($sformatf("%s delay %0d: DESC_TAIL or abort write not seen", label(), delay));
      return;
    end
    input_read = env.input_start(job);
    output_seen = env.output_first(job);
    status = job.completion[EZ_C_STATUS+:8];
    if (status == EZ_ST_ABORTED && input_read < 0) begin
      outcome = "ABORTED without a read";
      aborted_unread++;
      if (back >= 0 && taken >= back) aborted_after_desc++;
      if (output_seen >= 0)
        ez_log::error($sformatf("%s delay %0d: job ABORTED before any input read wrote output",
                                label(), delay));
    end else if (status == EZ_ST_ABORTED) begin
      outcome = "ABORTED with its input read";
      aborted_running++;
    end else if (input_read > taken) begin
      outcome = "left in the ring and run after the enable";
      run_later++;
    end else begin
      outcome = "run before the abort";
      run_before++;
    end
    $display("ABORT_LOAD %s delay %0d: abort taken %0.0f cycles after DESC_TAIL, descriptor back at %0.0f, input read at %0.0f, job %s",
             label(), delay, env.to_cycles(taken - tail),
             back < 0 ? -1.0 : env.to_cycles(back - tail),
             input_read < 0 ? -1.0 : env.to_cycles(input_read - tail), outcome);
  endtask

  // Both sides of the load must be reached, and an abort after the descriptor's return must
  // have caught a job before its input read.
  function void check_pass();
    $display("ABORT_LOAD %s: %0d ABORTED without a read (%0d after the descriptor came back), %0d ABORTED with a read, %0d run after the enable, %0d run before the abort",
             label(), aborted_unread, aborted_after_desc, aborted_running, run_later, run_before);
    if (aborted_after_desc == 0)
      ez_log::error($sformatf("%s: no abort caught a picked job before its input read",
                              label()));
    if (run_later == 0)
      ez_log::error($sformatf("%s: no abort came before the pick", label()));
    if (run_before + aborted_running == 0)
      ez_log::error($sformatf("%s: no round ended a job that had read its input", label()));
  endfunction

  virtual task body();
    env.read_latency(40, 40);
    steady_host();
    fork
      watch_writes();
      watch_descriptors();
    join_none
    for (int pass = 0; pass < 3; pass++) begin
      use_engine(pass == 2);
      long_header = pass == 0;
      load_queue = pass == 0 ? 3 : pass == 1 ? 5 : 11;
      other_queue = pass == 0 ? 1 : pass == 1 ? 7 : 10;
      aborted_unread = 0;
      aborted_after_desc = 0;
      aborted_running = 0;
      run_later = 0;
      run_before = 0;
      env.host.setup_queue(load_queue, decode, 0, 0, 1, 4, 4);
      env.host.setup_queue(other_queue, decode, 0, 0, 1, 4, 4);
      for (int delay = 0; delay <= last_delay; delay++) one_round(delay);
      check_pass();
    end
  endtask
endclass

function automatic ez_test make_abort_load_test(string name, ez_env env);
  ez_test_abort_load abort_load;
  if (name != "abort_load") return null;
  abort_load = new(env);
  return abort_load;
endfunction
