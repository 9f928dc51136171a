// Register reset values, access masks, and port use in the first cycle after reset.
class ez_test_reg_access extends ez_test;
  function new(ez_env env);
    super.new(env);
    use_collector = 0;
  endfunction

  task check_reset_values(string when);
    expect_reg(EZ_REG_ID, EZ_ID_VALUE, '1, {when, " ID"});
    expect_reg(EZ_REG_IRQ_STATUS, 0, '1, {when, " IRQ_STATUS"});
    expect_reg(EZ_REG_IRQ_ENABLE, 0, '1, {when, " IRQ_ENABLE"});
    expect_reg(EZ_REG_ENC_STATUS, 0, '1, {when, " ENC_STATUS"});
    expect_reg(EZ_REG_DEC_STATUS, 0, '1, {when, " DEC_STATUS"});
    for (int q = 0; q < 16; q++)
      for (int offset = 0; offset < 64; offset += 4)
        expect_qreg(q, offset, 0, $sformatf("%s queue %0d offset %h", when, q, offset));
    foreach (unmapped[i]) expect_reg(unmapped[i], 0, '1, {when, " unmapped"});
  endtask

  bit [11:0] unmapped[$] = '{12'h014, 12'h018, 12'h0fc, 12'h4fc, 12'h500, 12'h7f0, 12'hffc};

  task check_masks();
    int q = $urandom_range(15);
    bit [31:0] base = $urandom & 32'hffff_fff0;
    bit [31:0] value;
    bit [39:0] ring;
    env.host.qwrite(q, EZ_QREG_DESC_BASE_LO, base);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_HI, 32'hffff_ff5a);
    env.host.qwrite(q, EZ_QREG_DESC_SIZE, 32'hffff_fff7);
    env.host.qwrite(q, EZ_QREG_DESC_TAIL, 32'hffff_0005);
    env.host.qwrite(q, EZ_QREG_CPL_BASE_LO, ~base & 32'hffff_ffe0);
    env.host.qwrite(q, EZ_QREG_CPL_BASE_HI, 32'h0000_00a5);
    env.host.qwrite(q, EZ_QREG_CPL_SIZE, 32'h0000_0003);
    env.host.qwrite(q, EZ_QREG_CPL_HEAD, 32'h0000_0002);
    env.host.qwrite(q, EZ_QREG_CFG, 32'h0000_0a0e);
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_BASE_LO), base, 32'hffff_fff0, "DESC_BASE_LO");
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_BASE_HI), 32'h5a, 32'hff, "DESC_BASE_HI");
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_SIZE), 7, 32'hf, "DESC_SIZE");
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_TAIL), 5, 32'hffff, "DESC_TAIL");
    expect_reg(env.host.qreg(q, EZ_QREG_CPL_BASE_LO), ~base & 32'hffff_ffe0, 32'hffff_fff0,
               "CPL_BASE_LO");
    expect_reg(env.host.qreg(q, EZ_QREG_CPL_BASE_HI), 32'ha5, 32'hff, "CPL_BASE_HI");
    expect_reg(env.host.qreg(q, EZ_QREG_CPL_SIZE), 3, 32'hf, "CPL_SIZE");
    expect_reg(env.host.qreg(q, EZ_QREG_CPL_HEAD), 2, 32'hffff, "CPL_HEAD");
    expect_reg(env.host.qreg(q, EZ_QREG_CFG), 32'h0000_0a0e, 32'h8000_0f0f, "CFG");

    // byte strobes
    env.host.write(env.host.qreg(q, EZ_QREG_DESC_BASE_LO), 32'h1234_5670, 4'b0100);
    value = base;
    value[23:16] = 8'h34;
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_BASE_LO), value, 32'hffff_fff0, "DESC_BASE_LO strobe");

    // read-only and unmapped writes
    env.host.write(EZ_REG_ID, 32'h0);
    env.host.write(12'h014, 32'hffff_ffff);
    env.host.qwrite(q, EZ_QREG_DESC_HEAD, 32'h3);
    env.host.qwrite(q, EZ_QREG_CPL_TAIL, 32'h3);
    env.host.qwrite(q, EZ_QREG_STATUS, 32'hf);
    expect_reg(EZ_REG_ID, EZ_ID_VALUE, '1, "ID after a write");
    expect_reg(12'h014, 0, '1, "unmapped after a write");
    expect_qreg(q, EZ_QREG_DESC_HEAD, 0, "DESC_HEAD after a write");
    expect_qreg(q, EZ_QREG_CPL_TAIL, 0, "CPL_TAIL after a write");
    expect_qreg(q, EZ_QREG_STATUS, 0, "STATUS after a write");

    // ring fields are locked while the queue is enabled
    ring = env.mem.alloc(64 * 16, 64);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_LO, ring[31:0]);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_HI, ring[39:32]);
    env.host.qwrite(q, EZ_QREG_DESC_SIZE, 4);
    env.host.qwrite(q, EZ_QREG_DESC_TAIL, 0);
    env.host.qwrite(q, EZ_QREG_CFG, 32'h0000_0001);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_LO, ring[31:0] + 32'h1000);
    env.host.qwrite(q, EZ_QREG_DESC_SIZE, 6);
    env.host.qwrite(q, EZ_QREG_CFG, 32'h0000_000f);
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_BASE_LO), ring[31:0], 32'hffff_fff0,
               "DESC_BASE_LO written while enabled");
    expect_reg(env.host.qreg(q, EZ_QREG_DESC_SIZE), 4, 32'hf, "DESC_SIZE written while enabled");
    expect_reg(env.host.qreg(q, EZ_QREG_CFG), 1, 32'h0000_000f, "CFG direction written while enabled");
    expect_reg(env.host.qreg(q, EZ_QREG_STATUS), 1, 32'h1, "STATUS enabled bit");
    env.host.qwrite(q, EZ_QREG_CFG, 0);
    expect_reg(env.host.qreg(q, EZ_QREG_STATUS), 0, 32'h1, "STATUS after disable");
  endtask

  virtual task body();
    check_reset_values("after reset");
    check_masks();
    first_cycle_access();

    // one job through the registers just checked
    fork
      env.host.collect();
    join_none
    env.host.setup_queue(9, 0, 0, 0, 1, 4, 4);
    env.post(9, small_job(0, 0));
    env.wait_done(max_cycles);
  endtask
endclass

// A small descriptor ring that wraps several times on each direction.
class ez_test_ring_wrap extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(2, 0, 0, 0, 1, 2, 2);
    env.host.setup_queue(9, 1, 0, 0, 1, 1, 3);
    for (int i = 0; i < 11; i++) begin
      env.post(2, small_job(0, 0));
      env.post(9, small_job(1, 0));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// A ring filled to its size minus one before the tail is written.
class ez_test_ring_full extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(4, 0, 0, 0, 1, 3, 4, 0);
    for (int i = 0; i < 7; i++) env.post(4, small_job(0, 0), 0);
    env.host.write_tail(4);
    env.wait_cycles(200);
    expect_qreg(4, EZ_QREG_DESC_HEAD, 0, "DESC_HEAD of a disabled queue");
    env.host.enable_queue(4);
    env.wait_done(max_cycles);
    expect_qreg(4, EZ_QREG_DESC_HEAD, env.host.queues[4].tail, "DESC_HEAD after the full ring");

    // refill the same ring while it runs
    for (int i = 0; i < 7; i++) env.post(4, small_job(0, 0), 0);
    env.host.write_tail(4);
    env.wait_done(max_cycles);
  endtask
endclass

// A two-entry completion ring drained slowly while other queues keep running.
class ez_test_cpl_slow extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint slow_done;
    longint others_done;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 1);
    env.host.setup_queue(1, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 1, 0, 0, 1, 4, 4);
    env.host.queues[0].drain_delay = 3000;
    env.host.queues[0].drain_batch = 1;
    for (int i = 0; i < 5; i++) env.post(0, small_job(0, 0));
    for (int i = 0; i < 8; i++) begin
      env.post(1, small_job(0, 0));
      env.post(6, small_job(1, 0));
    end
    env.wait_done(max_cycles);
    foreach (env.sb.finished[i]) begin
      ez_job job = env.sb.finished[i];
      if (job.queue == 0 && job.done_cycle > slow_done) slow_done = job.done_cycle;
      if (job.queue != 0 && job.done_cycle > others_done) others_done = job.done_cycle;
    end
    $display("slow queue done at %0d, others at %0d", slow_done, others_done);
    if (others_done > slow_done)
      ez_log::error("queues 1 and 6 finished after the slowly drained queue 0");
  endtask
endclass

// Descriptors with each field out of range, between good jobs.
class ez_test_desc_err extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] err;
    env.host.setup_queue(3, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(12, 1, 0, 0, 1, 4, 4);
    for (int flaw = 0; flaw < 6; flaw++) begin
      env.post(3, env.bad_job(flaw, 0));
      env.post(12, env.bad_job(flaw, 1));
      if (codec_on) begin
        env.post(3, small_job(0, 0));
        env.post(12, small_job(1, 0));
      end
    end
    env.wait_done(max_cycles);
    env.host.qread(12, EZ_QREG_ERR, err);
    if (err[7:0] != EZ_ST_DESC_ERR && !codec_on)
      ez_log::error($sformatf("queue 12 ERR %h after DESC_ERR jobs", err));
    env.host.qwrite(12, EZ_QREG_ERR, 0);
    expect_qreg(12, EZ_QREG_ERR, 0, "ERR after a write");
  endtask
endclass

// Abort of a stream queue with a running job, a lookahead job and packets in the buffer.
class ez_test_abort extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job victim[$];
    ez_job other[$];
    ez_slice slice;
    bit seen;
    bit [31:0] head;
    int resend = 0;
    int aborted = 0;
    ez_job extra;
    env.host.setup_queue(5, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(10, 0, 1, 0, 1, 4, 4);
    for (int i = 0; i < 5; i++) begin
      slice = small_slice(i == 0 ? 24 : 3);
      slice.width = 8;
      slice.height = 4;
      slice.first_mb = 0;
      victim.push_back(env.encode_job(slice, 1));
      victim[i].other_status.push_back(EZ_ST_ABORTED);
    end
    for (int i = 0; i < 3; i++) other.push_back(small_job(0, 1));
    env.post(5, victim[0]);
    env.post(5, victim[1]);
    env.post(5, victim[2]);
    env.post(10, other[0]);
    env.post(5, victim[3]);
    env.post(10, other[1]);
    env.post(5, victim[4]);
    env.post(10, other[2]);
    wait_qreg_bits(5, EZ_QREG_STATUS, 32'hc, 20000, seen);
    if (!seen) ez_log::error("queue 5 never showed a running and a lookahead job together");
    env.host.abort_queue(5);
    expect_reg(env.host.qreg(5, EZ_QREG_CFG), 0, 32'h8000_0001, "CFG after abort");

    // a tail written after the abort is kept for the next enable
    extra = small_job(0, 1);
    env.host.post(5, extra);

    // let queue 10 finish, then resend what queue 5 had not picked
    env.wait_cycles(4000);
    while (env.source.pending() > 0) env.wait_cycles(100);
    env.wait_cycles(2000);
    env.host.qread(5, EZ_QREG_DESC_HEAD, head);
    foreach (victim[i]) begin
      if (victim[i].done) continue;
      if (i < (head[15:0] - victim[0].index + 16) % 16) continue;
      resend++;
    end
    $display("abort: DESC_HEAD %0d, %0d jobs of queue 5 to run again", head[15:0], resend);
    env.host.enable_queue(5);
    foreach (victim[i])
      if ((i >= (head[15:0] - victim[0].index + 16) % 16)) begin
        victim[i].other_status.delete();
        env.source.send(env.record_packet(victim[i]));
      end
    env.source.send(env.record_packet(extra));
    env.wait_done(max_cycles);
    foreach (other[i])
      if (!other[i].done || other[i].completion[7:0] != other[i].status)
        ez_log::error($sformatf("queue 10 job %0d hurt by the abort of queue 5", i));
    foreach (victim[i]) if (victim[i].done && victim[i].completion[7:0] == EZ_ST_ABORTED) aborted++;
    $display("abort: %0d jobs of queue 5 ended ABORTED", aborted);
    if (seen && aborted != 2)
      ez_log::error($sformatf("%0d jobs ABORTED, expected the running and the lookahead job", aborted));
  endtask
endclass

// Two stream queues interleaved packet by packet beside a DRAM-fed queue.
class ez_test_stream_interleave extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(1, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(2, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(3, 0, 0, 0, 1, 4, 4);
    for (int i = 0; i < 6; i++) begin
      env.post(1, small_job(0, 1));
      env.post(2, small_job(0, 1));
      env.post(3, small_job(0, 0));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// Disable and enable again refetch a head descriptor that the host rewrote meanwhile.
class ez_test_reenable extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job first;
    ez_job stale;
    ez_job fresh;
    env.host.setup_queue(8, 0, 0, 0, 1, 3, 1);
    env.host.queues[8].drain_delay = 1 << 30;
    first = small_job(0, 0);
    env.post(8, first);
    env.wait_cycles(3000);
    // The unread completion fills the two-entry ring, so the next job is cached but not picked.
    stale = small_job(0, 0);
    env.post(8, stale);
    env.wait_cycles(500);
    expect_reg(env.host.qreg(8, EZ_QREG_STATUS), 32'h3, 32'hf, "STATUS with a cached head");
    env.host.disable_queue(8);
    fresh = small_job(0, 0);
    env.mem.write_vector(env.host.queues[8].desc_base + 64 * stale.index, fresh.desc, 64);
    env.sb.replace_job(stale, fresh);
    env.host.enable_queue(8);
    env.host.queues[8].drain_delay = 0;
    env.wait_done(max_cycles);
  endtask
endclass

// s_axis packets for disabled queues are dropped and counted, live queues are untouched.
class ez_test_drop extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    int dropped[16];
    env.host.setup_queue(0, 0, 1, 0, 1, 4, 4);
    if (!codec_on) env.host.setup_queue(1, 0, 0, 0, 1, 4, 4);
    for (int i = 0; i < 6; i++) begin
      ez_packet junk = new();
      junk.tid = $urandom_range(15, 11);
      repeat ($urandom_range(40, 1)) junk.beats.push_back({$urandom, $urandom, $urandom, $urandom});
      dropped[junk.tid] += junk.beats.size();
      env.source.send(junk);
      // A stream queue with no packet is never eligible, so descriptor errors go to a DRAM queue.
      if (codec_on) env.post(0, small_job(0, 1));
      else env.post(1, small_job(0, 0));
    end
    env.wait_done(max_cycles);
    for (int q = 11; q < 16; q++) begin
      expect_qreg(q, EZ_QREG_DROP_COUNT, dropped[q], $sformatf("DROP_COUNT of queue %0d", q));
      env.host.qwrite(q, EZ_QREG_DROP_COUNT, 0);
      expect_qreg(q, EZ_QREG_DROP_COUNT, 0, "DROP_COUNT after a write");
    end
    expect_qreg(0, EZ_QREG_DROP_COUNT, 0, "DROP_COUNT of the enabled queue");
  endtask
endclass

// Many DRAM-fed jobs under long random latency and backpressure.
class ez_test_dma_stress extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.mem.read_latency_min = 20;
    env.mem.read_latency_max = 150;
    env.mem.write_latency_min = 20;
    env.mem.write_latency_max = 150;
    env.mem.aw_stall_pct = 30;
    env.mem.w_stall_pct = 30;
    env.mem.ar_stall_pct = 30;
    env.mem.r_interleave = 1;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 0, 1, 2, 4, 4);
    env.host.setup_queue(3, 0, 0, 1, 3, 4, 4);
    for (int i = 0; i < 6; i++) begin
      env.post(0, small_job(0, 0, 24));
      env.post(1, small_job(1, 0, 24));
      env.post(2, small_job(1, 0, 24));
      env.post(3, small_job(0, 0, 24));
    end
    env.wait_done(max_cycles);

    // A long write latency lets even a slow producer fill the write side.
    env.mem.write_latency_min = 1500;
    env.mem.write_latency_max = 2000;
    for (int i = 0; i < 4; i++) begin
      env.post(1, small_job(1, 0, 24));
      env.post(2, small_job(1, 0, 24));
    end
    env.wait_done(max_cycles);
    $display("METRIC dma_reads_in_flight %0d", env.mem.max_reads_open);
    $display("METRIC dma_writes_in_flight %0d", env.mem.max_writes_open);
    if (env.mem.max_reads_open < EZ_BURSTS_IN_FLIGHT)
      ez_log::error($sformatf("at most %0d read bursts in flight", env.mem.max_reads_open));
    if (env.mem.max_writes_open < EZ_BURSTS_IN_FLIGHT)
      ez_log::error($sformatf("at most %0d write bursts in flight", env.mem.max_writes_open));
  endtask
endclass

// Bus errors on the input, the header and the output of jobs end them with BUS_ERR.
class ez_test_bus_err extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job job;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    for (int i = 0; i < 6; i++) begin
      bit decode = i % 2;
      job = decode ? env.decode_job(small_slice(6), 0) : env.encode_job(small_slice(6), 0);
      case (i / 2)
        0: env.mem.inject_errors(job.in_addr(), 16);
        1: env.mem.inject_errors(decode ? job.out_addr() : job.desc[EZ_D_HDR_ADDR+:40], 16);
        default: env.mem.inject_errors(job.out_addr(), 16);
      endcase
      job.status = EZ_ST_BUS_ERR;
      job.check_fields = 0;
      env.post(decode, job);
      env.post(decode, small_job(decode, 0));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// Reset while every path is busy, then the same traffic again from a clean start.
class ez_test_reset_mid extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  task traffic();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(4, 0, codec_on, 0, 1, 4, 4);
    env.host.setup_queue(8, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(9, 1, 0, 1, 1, 4, 4);
    for (int i = 0; i < 4; i++) begin
      env.post(0, small_job(0, 0, 12));
      env.post(4, small_job(0, codec_on, 12));
      env.post(8, small_job(1, 1, 12));
      env.post(9, small_job(1, 0, 12));
    end
  endtask

  virtual task body();
    int reset_cycles;
    traffic();
    env.wait_cycles($urandom_range(3000, 300));
    env.host.stop_collect();
    env.forget_jobs();
    reset_cycles = $urandom_range(10, 1);
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    first_cycle_access(reset_cycles);
    expect_reg(EZ_REG_ENC_STATUS, 0, '1, "ENC_STATUS after reset");
    expect_reg(EZ_REG_DEC_STATUS, 0, '1, "DEC_STATUS after reset");
    expect_reg(EZ_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");
    for (int q = 0; q < 16; q++) expect_qreg(q, EZ_QREG_STATUS, 0, "STATUS after reset");
    // responses to bursts issued before the reset are never given
    env.wait_cycles(200);
    fork
      env.host.collect();
    join_none
    traffic();
    env.wait_done(max_cycles);
  endtask
endclass

// IRQ_STATUS set by completions, masked by IRQ_ENABLE and cleared bit by bit.
class ez_test_irq extends ez_test;
  function new(ez_env env);
    super.new(env);
    use_collector = 0;
  endfunction

  task expect_irq(bit level, string what);
    env.wait_cycles(3);
    if (env.host.vif.irq !== level) ez_log::error($sformatf("irq is %b %s", env.host.vif.irq, what));
  endtask

  virtual task body();
    env.host.setup_queue(3, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(4, 1, 0, 0, 1, 4, 4);
    env.host.write(EZ_REG_IRQ_ENABLE, 32'hffff_ffff);
    env.post(4, env.bad_job(2, 1));
    for (int i = 0; i < 2000 && env.host.vif.irq !== 1'b1; i++) env.wait_cycles(1);
    expect_irq(1, "after a completion with every bit enabled");
    env.wait_cycles(200);
    expect_irq(1, "200 cycles after a completion, with no register access");
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0010_0010, '1, "IRQ_STATUS with every bit enabled");
    env.host.write(EZ_REG_IRQ_STATUS, 32'hffff_ffff);
    env.host.write(EZ_REG_IRQ_ENABLE, 32'h0000_0008);
    env.post(4, env.bad_job(3, 1));
    env.wait_cycles(2000);
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0010_0010, '1, "IRQ_STATUS after a DESC_ERR on queue 4");
    expect_irq(0, "with queue 4 masked");
    env.host.write(EZ_REG_IRQ_ENABLE, 32'h0010_0008);
    expect_irq(1, "with bit 20 enabled");
    env.host.write(EZ_REG_IRQ_STATUS, 32'h0010_0000);
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0000_0010, '1, "IRQ_STATUS after clearing bit 20");
    expect_irq(0, "after clearing bit 20");
    env.host.write(EZ_REG_IRQ_STATUS, 32'h0000_0010, 4'b0010);
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0000_0010, '1, "IRQ_STATUS after a write with the wrong strobe");
    env.host.write(EZ_REG_IRQ_STATUS, 32'h0000_0010);
    expect_reg(EZ_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clearing bit 4");
    env.post(3, env.bad_job(0, 0));
    env.wait_cycles(2000);
    expect_irq(1, "after a completion on enabled queue 3");
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0008_0008, '1, "IRQ_STATUS after a DESC_ERR on queue 3");
    expect_reg(env.host.qreg(3, EZ_QREG_ERR), EZ_ST_DESC_ERR, 32'hff, "ERR of queue 3");
    env.host.write(EZ_REG_IRQ_STATUS, 32'hffff_ffff);
    expect_irq(0, "after clearing every bit");
    env.host.service(3);
    env.host.service(4);
    env.host.queues[3].irq_seen = 1;
    env.host.queues[4].irq_seen = 1;
    env.host.queues[3].irq_error_seen = 1;
    env.host.queues[4].irq_error_seen = 1;
  endtask
endclass

// A live job posted behind a busy batch queue waits at most for the running slice.
class ez_test_live_first extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job batch[$];
    ez_job live;
    bit seen;
    bit [31:0] status;
    longint posted;
    int overtaken = 0;
    env.host.setup_queue(2, 0, 0, 1, 2, 4, 4);
    env.host.setup_queue(7, 0, 0, 0, 1, 4, 4);
    for (int i = 0; i < 6; i++) begin
      batch.push_back(small_job(0, 0, 12));
      env.post(2, batch[i], 0);
    end
    env.host.write_tail(2);
    wait_qreg_bits(2, EZ_QREG_STATUS, 32'hc, 20000, seen);
    if (!seen) ez_log::error("queue 2 never showed a running and a lookahead job together");
    live = small_job(0, 0, 4);
    posted = env.mem.cycle;
    env.post(7, live);

    // the live job takes the place of the batch lookahead job
    // A replacement just before the engine asks leaves the live job the lookahead for only a few
    // cycles, so a poll may see it running already. The count of batch slices ahead of it below
    // still tells a replacement from a hand-over of the batch lookahead.
    seen = 0;
    for (int waited = 0; waited < 2000 && !seen; waited += 20) begin
      env.host.qread(7, EZ_QREG_STATUS, status);
      seen = (status & 32'hc) != 0;
      if (!seen) env.wait_cycles(20);
    end
    if (!seen) ez_log::error("the live job never became the lookahead job");
    else if (status[3])
      expect_reg(env.host.qreg(2, EZ_QREG_STATUS), 32'h4, 32'hc,
                 "batch queue STATUS once the live job is the lookahead");
    else $display("the live job was seen running before a poll saw it as the lookahead");
    env.wait_done(max_cycles);
    foreach (batch[i]) begin
      bit [39:0] slot = env.host.queues[2].cpl_base + 32 * batch[i].cpl_slot;
      bit [39:0] live_slot = env.host.queues[7].cpl_base + 32 * live.cpl_slot;
      if (env.mem.id0_write_cycle[slot] > posted &&
          env.mem.id0_write_cycle[slot] < env.mem.id0_write_cycle[live_slot])
        overtaken++;
    end
    $display("batch completions between the live post and its completion: %0d", overtaken);
    if (overtaken > 1)
      ez_log::error($sformatf("the live job waited for %0d batch slices", overtaken));
  endtask
endclass

// Abort of a decode queue that sends its records on m_axis, beside a decode queue to memory.
class ez_test_abort_dec extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job victim[$];
    ez_job other[$];
    bit seen;
    bit [31:0] head;
    int picked;
    int aborted = 0;
    env.host.setup_queue(9, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 0, 1, 1, 4, 4);
    for (int i = 0; i < 5; i++) begin
      ez_slice slice = small_slice(i == 0 ? 12 : 3);
      if (i == 0) slice.heavy = 1;
      victim.push_back(env.decode_job(slice, 1));
      victim[i].other_status.push_back(EZ_ST_ABORTED);
      env.post(9, victim[i], 0);
      other.push_back(small_job(1, 0, 6));
      env.post(2, other[i], 0);
    end
    env.host.write_tail(9);
    env.host.write_tail(2);
    wait_qreg_bits(9, EZ_QREG_STATUS, 32'hc, 20000, seen);
    if (!seen) ez_log::error("queue 9 never showed a running and a lookahead job together");
    env.host.abort_queue(9);
    env.wait_cycles(3000);
    env.host.qread(9, EZ_QREG_DESC_HEAD, head);
    picked = (head[15:0] - victim[0].index + 16) % 16;
    foreach (victim[i]) if (i >= picked) victim[i].other_status.delete();
    env.host.enable_queue(9);
    env.wait_done(max_cycles);
    foreach (victim[i]) if (victim[i].done && victim[i].completion[7:0] == EZ_ST_ABORTED) aborted++;
    $display("abort: %0d picked, %0d ABORTED", picked, aborted);
    if (seen && aborted != 2)
      ez_log::error($sformatf("%0d jobs ABORTED, expected the running and the lookahead job", aborted));
  endtask
endclass

// Disable stops new picks, picked jobs finish normally, and enable resumes at DESC_HEAD.
class ez_test_disable extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job jobs[$];
    bit seen;
    bit [31:0] head;
    int picked;
    int finished = 0;
    env.host.setup_queue(11, 0, 0, 0, 1, 4, 4);
    for (int i = 0; i < 8; i++) begin
      jobs.push_back(small_job(0, 0, i == 0 ? 12 : 4));
      env.post(11, jobs[i], 0);
    end
    env.host.write_tail(11);
    wait_qreg_bits(11, EZ_QREG_STATUS, 32'h4, 20000, seen);
    env.host.disable_queue(11);
    env.host.qread(11, EZ_QREG_DESC_HEAD, head);
    picked = head[15:0] - jobs[0].index;
    env.wait_cycles(20000);
    foreach (jobs[i]) if (jobs[i].done) finished++;
    $display("disable: %0d picked, %0d finished while disabled", picked, finished);
    if (finished != picked)
      ez_log::error($sformatf("%0d jobs finished after the disable, %0d were picked", finished, picked));
    expect_qreg(11, EZ_QREG_DESC_HEAD, head, "DESC_HEAD while disabled");
    env.host.enable_queue(11);
    env.wait_done(max_cycles);
  endtask
endclass

// Random SLVERR and DECERR on the data bursts of every path.
class ez_test_bus_err_random extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_job jobs[$];
    int failed = 0;
    int queues[4] = '{0, 1, 2, 3};
    env.mem.error_per_mille = 40;
    env.mem.error_ids = 16'b0000_0000_0000_1110;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(3, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 5; i++)
      foreach (queues[k]) begin
        ez_job job = small_job(k >= 2, k % 2, 8);
        job.other_status.push_back(EZ_ST_BUS_ERR);
        jobs.push_back(job);
        env.post(queues[k], job);
      end
    env.wait_done(max_cycles);
    foreach (jobs[i]) if (jobs[i].done && jobs[i].completion[7:0] == EZ_ST_BUS_ERR) failed++;
    $display("bus errors: %0d bursts answered with an error, %0d jobs ended BUS_ERR",
             env.mem.error_bursts, failed);
    if (env.mem.error_bursts > 0 && failed == 0)
      ez_log::error("error responses were given but no job ended with BUS_ERR");
  endtask
endclass

// A queue disabled while its packet is on the port: the rest is cut and dropped, and the stream
// carries on with other queues' packets and the queue's own after it is enabled again.
class ez_test_cut extends ez_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    ez_packet orphan = new();
    int start;
    bit [31:0] dropped;
    env.host.setup_queue(4, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(5, 0, 1, 0, 1, 4, 4);
    orphan.tid = 4;
    repeat (60) orphan.beats.push_back({$urandom, $urandom, $urandom, $urandom});
    env.source.gap_pct = 80;
    start = env.source.beats_sent;
    env.source.send(orphan);
    while (env.source.beats_sent < start + 20) env.wait_cycles(1);
    env.host.disable_queue(4);
    env.source.gap_pct = 10;
    while (env.source.pending() > 0) env.wait_cycles(10);
    env.host.qread(4, EZ_QREG_DROP_COUNT, dropped);
    $display("cut: %0d beats of the cut packet counted as dropped", dropped);
    if (dropped == 0 || dropped > 40)
      ez_log::error($sformatf("DROP_COUNT %0d after cutting a packet at beat 20 or later", dropped));
    for (int i = 0; i < 3; i++) env.post(5, small_job(0, 1, 4));
    env.wait_done(max_cycles);
    env.host.enable_queue(4);
    for (int i = 0; i < 3; i++) begin
      env.post(4, small_job(0, 1, 4));
      env.post(5, small_job(0, 1, 4));
    end
    env.wait_done(max_cycles);
  endtask
endclass
