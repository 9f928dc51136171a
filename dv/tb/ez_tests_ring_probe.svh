// Bursts at m_axi with the cycles of their address and response handshakes.
class ez_ring_watch;
  typedef struct {
    bit [3:0] id;
    bit [39:0] low;
    bit [39:0] high;  // exclusive
    longint issued;
    longint answered;  // -1 until the response
    bit [1:0] resp;
  } burst_t;

  virtual ez_axi_if axi;
  longint cycle;
  burst_t writes[$];
  burst_t reads[$];
  int open_writes[16][$];

  function new(virtual ez_axi_if axi);
    this.axi = axi;
  endfunction

  // Responses of one ID come in the order of its addresses.
  task run();
    forever begin
      @(posedge axi.clk);
      cycle++;
      if (axi.aresetn !== 1'b1) continue;
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        writes.push_back(burst(axi.awid, axi.awaddr, axi.awlen));
        open_writes[axi.awid].push_back(writes.size() - 1);
      end
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && open_writes[axi.bid].size() > 0) begin
        int i = open_writes[axi.bid].pop_front();
        writes[i].answered = cycle;
        writes[i].resp = axi.bresp;
      end
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1)
        reads.push_back(burst(axi.arid, axi.araddr, axi.arlen));
    end
  endtask

  function burst_t burst(bit [3:0] id, bit [39:0] addr, bit [7:0] len);
    burst_t item;
    item.id = id;
    item.low = addr;
    item.high = addr + 16 * (len + 1);
    item.issued = cycle;
    item.answered = -1;
    item.resp = 2'd0;
    return item;
  endfunction

  // Completion writes (ID 0) that overlap [low, low + size)
  function int issued_to(bit [39:0] low, longint size);
    int count = 0;
    foreach (writes[i])
      if (writes[i].id == 4'd0 && writes[i].low < low + size && writes[i].high > low) count++;
    return count;
  endfunction

  // Cycle by which every line of [low, low + size) had an OKAY response to a completion write,
  // or -1. A record can go out as two bursts of one beat.
  function longint answered_ok(bit [39:0] low, longint size);
    longint last = -1;
    for (bit [39:0] line = low; line < low + size; line += 16) begin
      longint first = -1;
      foreach (writes[i])
        if (writes[i].id == 4'd0 && writes[i].low <= line && writes[i].high > line &&
            writes[i].answered >= 0 && writes[i].resp == 2'd0 &&
            (first < 0 || writes[i].answered < first))
          first = writes[i].answered;
      if (first < 0) return -1;
      if (first > last) last = first;
    end
    return last;
  endfunction

  // Cycle of the last response to a completion write over [low, low + size), or -1
  function longint last_answer(bit [39:0] low, longint size);
    longint last = -1;
    foreach (writes[i])
      if (writes[i].id == 4'd0 && writes[i].low < low + size && writes[i].high > low &&
          writes[i].answered > last)
        last = writes[i].answered;
    return last;
  endfunction

  // Response code of the first completion write over [low, low + size), or -1
  function int first_resp(bit [39:0] low, longint size);
    foreach (writes[i])
      if (writes[i].id == 4'd0 && writes[i].low < low + size && writes[i].high > low &&
          writes[i].answered >= 0)
        return writes[i].resp;
    return -1;
  endfunction

  // Cycle of the first read of one ID over [low, low + size), or -1
  function longint first_read(bit [3:0] id, bit [39:0] low, longint size);
    foreach (reads[i])
      if (reads[i].id == id && reads[i].low < low + size && reads[i].high > low)
        return reads[i].issued;
    return -1;
  endfunction

  // Write bursts of any ID over [low, low + size)
  function int writes_over(bit [39:0] low, longint size);
    int count = 0;
    foreach (writes[i]) if (writes[i].low < low + size && writes[i].high > low) count++;
    return count;
  endfunction
endclass

// RING MOVE PROBE
// A completion record, a data write response or a head descriptor fetch is held at m_axi while
// the host moves or resizes the queue's ring, changes its direction, or moves another queue's
// ring. One case per seed: a) two held records, b) another queue's held record, c) a held record
// answered with SLVERR, d) two moves of CPL_BASE, the second with the record in flight to the
// first new ring, e) a held head fetch and a new descriptor ring, f) a held record and a change
// of direction, g) a held data write. Odd rounds of seven seeds use the decode direction, and
// rounds 2 and 3 move the base alone instead of writing the size too.
class ez_test_ring_move_probe extends ez_test;
  int kind;
  bit decode;
  bit size_write;
  int q = 5;
  int other_q = 10;
  int new_log2 = 2;
  int wait_max = 20000;
  ez_ring_watch watch;
  string label;

  function new(ez_env env);
    int round;
    string letter;
    super.new(env);
    kind = env.seed >= 711 ? (env.seed - 711) % 7 : env.seed % 7;
    round = env.seed >= 711 ? (env.seed - 711) / 7 : 0;
    if ($value$plusargs("CASE=%s", letter) && letter.len() == 1 && letter[0] >= "a" &&
        letter[0] <= "g")
      kind = letter[0] - "a";
    decode = round % 2;
    size_write = (round / 2) % 2 == 0;
    letter = " ";
    letter[0] = "a" + kind;
    label = $sformatf("case %s (%s, %s)", letter, decode ? "decode" : "encode",
                      size_write ? "size written" : "base alone");
  endfunction

  // HELPERS
  function ez_job one_job(bit job_decode);
    return small_job(job_decode, 0, 2);
  endfunction

  // Jobs run to completion and read by the collector, so both rings stand at count.
  task warm_up(int queue, bit queue_decode, int count);
    env.host.setup_queue(queue, queue_decode, 0, 0, 1, 4, 4);
    for (int i = 0; i < count; i++) env.post(queue, one_job(queue_decode));
    env.wait_done(max_cycles);
    expect_qreg(queue, EZ_QREG_CPL_TAIL, count,
                $sformatf("queue %0d CPL_TAIL after the first jobs", queue));
    expect_qreg(queue, EZ_QREG_CPL_HEAD, count,
                $sformatf("queue %0d CPL_HEAD after the first jobs", queue));
  endtask

  task wait_issued(bit [39:0] low, longint size, string what);
    int waited = 0;
    while (watch.issued_to(low, size) == 0 && waited < wait_max) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (watch.issued_to(low, size) == 0)
      ez_log::error($sformatf("%s: no write of %s at %h within %0d cycles", label, what, low, wait_max));
  endtask

  // STATUS bits 2 and 3 clear once the queue's jobs have left the engine.
  task settle(int queue, int head);
    bit [31:0] head_value;
    bit [31:0] value = '0;
    int waited = 0;
    forever begin
      env.host.qread(queue, EZ_QREG_DESC_HEAD, head_value);
      if (head_value[15:0] == head) begin
        env.host.qread(queue, EZ_QREG_STATUS, value);
        if (value[3:2] == 2'b00) break;
      end
      if (waited >= wait_max) begin
        ez_log::error($sformatf("%s: queue %0d still holds jobs after %0d cycles (DESC_HEAD %0d, STATUS %h)",
                                label, queue, wait_max, head_value[15:0], value));
        break;
      end
      env.wait_cycles(20);
      waited += 20;
    end
  endtask

  // The collector is stopped while records are held, so that only the probe reads the rings.
  task hold_start(int queue);
    ez_queue state = env.host.queues[queue];
    env.host.stop_collect();
    env.host.write(EZ_REG_IRQ_STATUS, 32'hffff_ffff);
    env.host.qwrite(queue, EZ_QREG_ERR, 0);
    env.mem.hold_writes(state.cpl_base, 32 << state.cpl_log2);
  endtask

  function bit [39:0] new_ring(int log2, string name);
    bit [39:0] base = env.mem.alloc(32 << log2, 32);
    env.mem.fill(base, 32 << log2, 8'ha5);
    env.mem.allow_writes(base, 32 << log2, name);
    return base;
  endfunction

  task write_cpl_base(int queue, bit [39:0] base);
    env.host.qwrite(queue, EZ_QREG_CPL_BASE_LO, base[31:0]);
    env.host.qwrite(queue, EZ_QREG_CPL_BASE_HI, {24'd0, base[39:32]});
  endtask

  // The host's and the scoreboard's view of the ring after a move
  task hand_back(int queue, bit [39:0] base, int log2, int head);
    ez_queue state = env.host.queues[queue];
    state.cpl_base = base;
    state.cpl_log2 = log2;
    state.cpl_head = head;
    env.sb.cpl_base[queue] = base;
  endtask

  task collect_again();
    fork
      env.host.collect();
    join_none
  endtask

  // CPL_TAIL must come to first + jobs.size(), and every slot must hold its job's record, with a
  // write response to it, by the time CPL_TAIL counts it. With steady set the count must then stay.
  task expect_counted(int queue, bit [39:0] base, int log2, int first, ez_job jobs[$], string ring,
                      bit steady = 1);
    int size = 1 << log2;
    int counted = 0;
    int waited = 0;
    bit [31:0] value;
    while (waited < wait_max) begin
      int now;
      env.host.qread(queue, EZ_QREG_CPL_TAIL, value);
      now = (int'(value[15:0]) - first + size) % size;
      if (value[15:0] >= size) now = size;
      if (now > jobs.size()) begin
        ez_log::error($sformatf("%s: queue %0d CPL_TAIL reads %0d, beyond the %0d completions owed from slot %0d of the %s",
                                label, queue, value[15:0], jobs.size(), first, ring));
        return;
      end
      for (int k = counted; k < now; k++)
        check_slot(queue, base, (first + k) % size, jobs[k], ring);
      counted = now;
      if (counted == jobs.size()) break;
      env.wait_cycles(10);
      waited += 10;
    end
    if (counted < jobs.size())
      ez_log::error($sformatf("%s: queue %0d CPL_TAIL counts %0d of the %0d completions owed from slot %0d of the %s after %0d cycles",
                              label, queue, counted, jobs.size(), first, ring, wait_max));
    if (!steady) return;
    env.wait_cycles(2000);
    expect_qreg(queue, EZ_QREG_CPL_TAIL, (first + jobs.size()) % size,
                $sformatf("%s: queue %0d CPL_TAIL 2000 cycles after the owed completions", label, queue));
  endtask

  function void check_slot(int queue, bit [39:0] base, int slot, ez_job job, string ring);
    bit [39:0] addr = base + 32 * slot;
    bit [255:0] record = env.mem.read_vector(addr, 32);
    if (record[EZ_C_USER_TAG+:32] != job.tag || record[EZ_C_QUEUE+:4] != queue ||
        record[EZ_C_INDEX+:16] != job.index) begin
      ez_log::error($sformatf("%s: CPL_TAIL counts slot %0d of the %s at %h, which holds %h, not the record of %s (user_tag %h, index %0d)",
                              label, slot, ring, base, record[63:0], job.name, job.tag, job.index));
      return;
    end
    if (record[EZ_C_STATUS+:8] != job.status)
      ez_log::error($sformatf("%s: %s completes in slot %0d of the %s with status %h, expected %h",
                              label, job.name, slot, ring, record[EZ_C_STATUS+:8], job.status));
    if (watch.answered_ok(addr, 32) < 0)
      ez_log::error($sformatf("%s: CPL_TAIL counts slot %0d of the %s before an OKAY response to a write there",
                              label, slot, ring));
  endfunction

  // IRQ_STATUS bit q set and bit 16+q clear, and ERR still clear
  task expect_clean(int queue);
    bit [31:0] value;
    env.host.read(EZ_REG_IRQ_STATUS, value);
    if (!value[queue])
      ez_log::error($sformatf("%s: IRQ_STATUS %h lacks bit %0d after the owed completions", label, value, queue));
    if (value[16+queue])
      ez_log::error($sformatf("%s: IRQ_STATUS %h shows a failed completion of queue %0d", label, value, queue));
    expect_qreg(queue, EZ_QREG_ERR, 0, $sformatf("%s: queue %0d ERR after the owed completions", label, queue));
  endtask

  // Later jobs run through the queue's present rings.
  task run_more(int queue, int count);
    env.host.enable_queue(queue);
    for (int i = 0; i < count; i++) env.post(queue, one_job(env.host.queues[queue].decode));
    env.wait_done(max_cycles);
  endtask

  // Records of jobs posted to the queue and held at the first ring, until the engine is empty
  task post_held(int queue, int count, ref ez_job jobs[$]);
    ez_queue state = env.host.queues[queue];
    int first_cpl = state.cpl_head;
    int head = state.tail;
    for (int i = 0; i < count; i++) begin
      jobs.push_back(one_job(state.decode));
      env.post(queue, jobs[$]);
    end
    wait_issued(state.cpl_base + 32 * first_cpl, 32, $sformatf("queue %0d's record", queue));
    settle(queue, (head + count) % state.desc_size());
    env.wait_cycles(300);
    expect_qreg(queue, EZ_QREG_CPL_TAIL, first_cpl,
                $sformatf("%s: queue %0d CPL_TAIL while the record's response is held", label, queue));
    $display("%s: queue %0d, %0d records held, %0d bursts of them issued", label, queue, count,
             watch.issued_to(state.cpl_base + 32 * first_cpl, 32 * count));
  endtask

  // CASES A, C AND D
  // The queue is disabled and its ring moved once or twice. A new ring with a size write is
  // counted from slot 0, a base alone from the old CPL_TAIL.
  task move_case(int held, bit error, bit twice);
    ez_queue state;
    ez_job jobs[$];
    int done_before = $urandom_range(6, 1);
    bit [39:0] old_base;
    bit [39:0] first_base;
    bit [39:0] base;
    int log2;
    int first;
    warm_up(q, decode, done_before);
    state = env.host.queues[q];
    old_base = state.cpl_base;
    hold_start(q);
    if (error) env.mem.inject_errors(old_base + 32 * done_before, 32);
    post_held(q, held, jobs);

    env.host.disable_queue(q);
    if (twice) begin
      int waited = 0;
      first_base = new_ring(4, "first moved completion ring");
      write_cpl_base(q, first_base);

      // The old ring's response returns while the write to the first new ring is held, so that
      // the second move meets a record in flight to a ring that is no longer CPL_BASE.
      env.wait_cycles(100);
      env.mem.release_writes();
      env.mem.hold_writes(first_base, 32 << 4);
      while (watch.issued_to(first_base + 32 * done_before, 32) == 0 && waited < 2000) begin
        env.wait_cycles(10);
        waited += 10;
      end
      env.wait_cycles(100);
      expect_qreg(q, EZ_QREG_CPL_TAIL, done_before,
                  $sformatf("%s: CPL_TAIL after the old ring's response to a record since moved", label));
    end
    log2 = size_write ? new_log2 : 4;
    base = new_ring(log2, "moved completion ring");
    write_cpl_base(q, base);
    if (size_write) env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
    first = size_write ? 0 : done_before;
    env.wait_cycles(100);
    env.mem.release_writes();

    expect_counted(q, base, log2, first, jobs, "moved ring");
    if (twice)
      $display("%s: %0d bursts to the first moved ring, %0d to the second", label,
               watch.writes_over(first_base, 32 << 4), watch.writes_over(base, 32 << log2));
    if (error) begin
      int resp = watch.first_resp(old_base + 32 * done_before, 32);
      if (resp >= 0 && resp < 2)
        ez_log::error($sformatf("%s: the held write to the old ring was answered %0d, not an error",
                                label, resp));
      env.mem.clear_errors();
    end
    expect_clean(q);
    hand_back(q, base, log2, first);
    collect_again();
    run_more(q, 3);
  endtask

  // CASE B
  // Queue other_q runs in the other direction, its record held with queue q's (on rounds with a
  // size write) while q's ring is moved. Its completion must be counted in its own ring.
  task other_case();
    ez_job jobs[$];
    ez_job others[$];
    int done_before = $urandom_range(6, 1);
    int other_done = $urandom_range(6, 1);
    bit q_owed = size_write ? 1 : $urandom_range(1);
    bit [39:0] base;
    int log2 = size_write ? new_log2 : 4;
    int first = size_write ? 0 : done_before;
    ez_queue other;
    warm_up(q, decode, done_before);
    warm_up(other_q, !decode, other_done);
    other = env.host.queues[other_q];
    hold_start(q);
    env.host.qwrite(other_q, EZ_QREG_ERR, 0);
    env.mem.hold_writes(other.cpl_base, 32 << other.cpl_log2);
    if (q_owed) begin
      fork
        post_held(q, 1, jobs);
        post_held(other_q, 1, others);
      join
    end else begin
      post_held(other_q, 1, others);
    end
    $display("%s: queue %0d %s", label, q, q_owed ? "owes a record" : "owes nothing");

    env.host.disable_queue(q);
    base = new_ring(log2, "moved completion ring");
    write_cpl_base(q, base);
    if (size_write) env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
    env.wait_cycles(100);
    env.mem.release_writes();

    expect_counted(other_q, other.cpl_base, other.cpl_log2, other_done, others,
                   $sformatf("ring of queue %0d", other_q));
    expect_clean(other_q);
    expect_counted(q, base, log2, first, jobs, "moved ring");
    if (q_owed) expect_clean(q);
    hand_back(q, base, log2, first);
    collect_again();
    env.post(other_q, one_job(!decode));
    run_more(q, 3);
  endtask

  // CASE E
  // A descriptor posted in the old ring is fetched and its data held. The queue is disabled, its
  // ring moved (and resized on rounds with a size write), new descriptors posted there and the
  // queue enabled before the held data returns. Only the new descriptors may run.
  task descriptor_case();
    ez_queue state;
    ez_job stale;
    ez_job jobs[$];
    int done_before = $urandom_range(6, 1);
    bit [39:0] old_base;
    bit [39:0] base;
    int log2 = size_write ? new_log2 : 4;
    warm_up(q, decode, done_before);
    state = env.host.queues[q];
    old_base = state.desc_base;
    env.mem.hold_reads(old_base, 64 << state.desc_log2);

    // stale descriptor, unknown to the scoreboard
    stale = one_job(decode);
    env.mem.write_vector(old_base + 64 * done_before, stale.desc, 64);
    env.host.qwrite(q, EZ_QREG_DESC_TAIL, done_before + 1);
    for (int waited = 0; waited < wait_max; waited += 10) begin
      if (watch.first_read(0, old_base + 64 * done_before, 64) >= 0) break;
      env.wait_cycles(10);
    end
    if (watch.first_read(0, old_base + 64 * done_before, 64) < 0)
      ez_log::error($sformatf("%s: no fetch of the descriptor posted at slot %0d of the old ring",
                              label, done_before));

    env.host.disable_queue(q);
    base = env.mem.alloc(64 << log2, 64);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_LO, base[31:0]);
    env.host.qwrite(q, EZ_QREG_DESC_BASE_HI, {24'd0, base[39:32]});
    state.desc_base = base;
    state.tail = done_before;
    if (size_write) begin
      env.host.qwrite(q, EZ_QREG_DESC_SIZE, new_log2);
      state.desc_log2 = new_log2;
      state.tail = 0;
    end
    for (int i = 0; i < 3; i++) begin
      jobs.push_back(one_job(decode));
      env.post(q, jobs[$]);
    end
    env.host.enable_queue(q);
    env.wait_cycles(500);
    $display("%s: head fetch at slot %0d of the old ring in cycle %0d, released in cycle %0d", label,
             done_before, watch.first_read(0, old_base + 64 * done_before, 64), watch.cycle);
    env.mem.release_reads();
    env.wait_done(max_cycles);
    env.wait_cycles(2000);

    if (watch.first_read(decode ? 2 : 1, stale.in_addr(), stale.desc[EZ_D_IN_LEN+:32]) >= 0)
      ez_log::error($sformatf("%s: the input of the descriptor left in the old ring was read", label));
    if (!decode && watch.first_read(0, stale.desc[EZ_D_HDR_ADDR+:40], 16) >= 0)
      ez_log::error($sformatf("%s: the header of the descriptor left in the old ring was read", label));
    if (watch.writes_over(stale.out_addr(), stale.out_cap()) > 0)
      ez_log::error($sformatf("%s: the output buffer of the descriptor left in the old ring was written",
                              label));
    expect_qreg(q, EZ_QREG_DESC_HEAD, (state.tail) % state.desc_size(),
                $sformatf("%s: DESC_HEAD after the new descriptors", label));
    run_more(q, 2);
  endtask

  // CASE F
  // A record held while the queue is disabled, turned to the other direction, given jobs and
  // enabled. None may be picked before CPL_TAIL counts the held record.
  task direction_case();
    ez_queue state;
    ez_job jobs[$];
    ez_job turned[$];
    int done_before = $urandom_range(6, 1);
    bit [31:0] value;
    longint released;
    longint counted;
    warm_up(q, decode, done_before);
    state = env.host.queues[q];
    hold_start(q);
    post_held(q, 1, jobs);

    env.host.disable_queue(q);
    state.decode = !decode;
    env.host.disable_queue(q);
    for (int i = 0; i < 2; i++) begin
      turned.push_back(one_job(!decode));
      env.post(q, turned[$]);
    end
    env.host.enable_queue(q);
    for (int waited = 0; waited < 3000; waited += 50) begin
      env.host.qread(q, EZ_QREG_STATUS, value);
      if (value[3:2] != 2'b00) begin
        ez_log::error($sformatf("%s: STATUS %h, a job of the turned queue was picked while the old engine's record is uncounted",
                                label, value));
        break;
      end
      env.wait_cycles(50);
    end
    released = watch.cycle;
    env.mem.release_writes();
    expect_counted(q, state.cpl_base, state.cpl_log2, done_before, jobs, "ring", 0);
    collect_again();
    env.wait_done(max_cycles);

    counted = watch.last_answer(state.cpl_base + 32 * done_before, 32);
    foreach (turned[i]) begin
      longint read = watch.first_read(decode ? 1 : 2, turned[i].in_addr(), 16);
      if (read < 0)
        ez_log::error($sformatf("%s: no read of the input of %s, which completed", label, turned[i].name));
      else if (read <= counted)
        ez_log::error($sformatf("%s: input of %s read in cycle %0d, before the held record's response in %0d",
                                label, turned[i].name, read, counted));
    end
    $display("%s: held record answered in cycle %0d, %0d cycles after the release", label, counted,
             counted - released);
    run_more(q, 2);
  endtask

  // CASE G
  // The job's last data write is held, so its record is not yet issued when the ring moves. The
  // record must go to the moved ring as in case a.
  task data_case();
    ez_queue state;
    ez_job job;
    ez_job jobs[$];
    int done_before = $urandom_range(6, 1);
    bit [39:0] base;
    bit [39:0] old_slot;
    int log2 = size_write ? new_log2 : 4;
    int first = size_write ? 0 : done_before;
    int waited = 0;
    warm_up(q, decode, done_before);
    state = env.host.queues[q];
    old_slot = state.cpl_base + 32 * done_before;
    env.host.stop_collect();
    env.host.write(EZ_REG_IRQ_STATUS, 32'hffff_ffff);
    env.host.qwrite(q, EZ_QREG_ERR, 0);
    job = one_job(decode);
    jobs.push_back(job);
    env.mem.hold_writes(job.out_addr(), job.out_cap());
    env.post(q, job);
    while (watch.writes_over(job.out_addr(), job.out_cap()) == 0 && waited < wait_max) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (watch.writes_over(job.out_addr(), job.out_cap()) == 0)
      ez_log::error($sformatf("%s: no output write of %s within %0d cycles", label, job.name, wait_max));
    env.wait_cycles(300);
    if (watch.issued_to(old_slot, 32) > 0)
      ez_log::error($sformatf("%s: record of %s written while its data write response is held", label,
                              job.name));

    env.host.disable_queue(q);
    base = new_ring(log2, "moved completion ring");
    write_cpl_base(q, base);
    if (size_write) env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
    env.wait_cycles(100);
    env.mem.release_writes();

    expect_counted(q, base, log2, first, jobs, "moved ring");
    expect_clean(q);
    hand_back(q, base, log2, first);
    collect_again();
    run_more(q, 3);
  endtask

  virtual task body();
    watch = new(env.mem.vif);
    fork
      watch.run();
    join_none
    $display("ring_move_probe: %s", label);
    case (kind)
      0: move_case(2, 0, 0);
      1: other_case();
      2: move_case(1, 1, 0);
      3: move_case(1, 0, 1);
      4: descriptor_case();
      5: direction_case();
      default: data_case();
    endcase
  endtask
endclass

function automatic ez_test make_ring_probe_test(string name, ez_env env);
  ez_test_ring_move_probe probe;
  if (name != "ring_move_probe") return null;
  probe = new(env);
  return probe;
endfunction
