// COMPLETION BASE WRITTEN IN TWO HALVES
// A DRAM-fed queue with 16-entry rings completes n jobs, then owes one more completion while the
// host disables it and writes CPL_BASE_LO and, 200 to 1,000 cycles later, CPL_BASE_HI of a ring
// whose high half differs from the old one. Cases: held (the record's write response is held
// across the CPL_BASE_LO write and let go before CPL_BASE_HI), held_size (as held, with a
// CPL_SIZE write after CPL_BASE_HI) and running (the job still runs at the CPL_BASE_LO write and
// ends before CPL_BASE_HI). No completion record may be written at an address formed from halves
// of the two bases, and later jobs must follow in the new ring.
class ez_test_cpl_base_halves extends ez_test;
  typedef enum {HELD, HELD_SIZE, RUNNING} case_t;

  case_t kind;
  bit decode;
  int q;
  int jobs_before;
  int jobs_after;
  int gap;
  int wait_max = 20000;
  ez_ring_watch watch;
  string label;

  // rings and the areas that mix their halves
  bit [39:0] old_base;
  bit [39:0] new_base;
  bit [39:0] mixed_low;  // old [39:32], new [31:0]
  bit [39:0] mixed_high;  // new [39:32], old [31:0]
  int mixed_size = 32 << 4;
  bit [7:0] mixed_fill = 8'h5a;
  bit [7:0] new_fill = 8'ha5;
  int new_log2;
  int mixed_reported;
  int window_first;  // first burst after the disable
  longint hi_cycle;  // cycle of the CPL_BASE_HI write's start

  // host's view of the ring in effect
  bit [39:0] view_base;
  int view_log2;
  int view_tail;
  int counted;  // of the one owed completion
  bit [39:0] counted_base;
  int counted_slot;

  ez_job owed;

  function new(ez_env env);
    string name;
    int value;
    super.new(env);
    kind = case_t'(env.seed % 3);
    decode = (env.seed / 3) % 2;
    if ($value$plusargs("CASE=%s", name)) begin
      case (name)
        "held": kind = HELD;
        "held_size": kind = HELD_SIZE;
        "running": kind = RUNNING;
        default: ez_log::error($sformatf("cpl_base_halves: unknown case %s", name));
      endcase
    end
    if ($value$plusargs("DECODE=%d", value)) decode = (value != 0);
    label = $sformatf("cpl_base_halves %s %s", kind == HELD ? "held" : kind == HELD_SIZE ?
                      "held_size" : "running", decode ? "decode" : "encode");
  endfunction

  function bit overlaps(bit [39:0] low, bit [39:0] high, bit [39:0] area, longint size);
    return low < area + size && high > area;
  endfunction

  // MIXED ADDRESSES
  // Every write burst over either mixed area is reported once, with its cycles.
  function void check_mixed(string step);
    for (int i = mixed_reported; i < watch.writes.size(); i++) begin
      ez_ring_watch::burst_t burst = watch.writes[i];
      if (overlaps(burst.low, burst.high, mixed_low, mixed_size) ||
          overlaps(burst.low, burst.high, mixed_high, mixed_size))
        ez_log::error($sformatf("%s, %s: write id %0d to %h in cycle %0d, at an address formed from halves of the rings at %h and %h",
                                label, step, burst.id, burst.low, burst.issued, old_base,
                                new_base));
    end
    mixed_reported = watch.writes.size();
  endfunction

  // Completion writes since the disable go to the owed slot of the old ring, or to the new ring
  // once CPL_BASE_HI was written.
  function void check_record_writes();
    bit [39:0] old_slot = old_base + 32 * jobs_before;
    for (int i = window_first; i < watch.writes.size(); i++) begin
      ez_ring_watch::burst_t burst = watch.writes[i];
      if (burst.id != 4'd0) continue;
      if (burst.low >= old_slot && burst.high <= old_slot + 32) continue;
      if (burst.low >= new_base && burst.high <= new_base + (32 << new_log2)) begin
        if (hi_cycle < 0 || burst.issued < hi_cycle)
          ez_log::error($sformatf("%s: completion write to %h of the new ring in cycle %0d, before the CPL_BASE_HI write",
                                  label, burst.low, burst.issued));
        continue;
      end
      ez_log::error($sformatf("%s: completion write to %h in cycle %0d, outside slot %0d of the old ring at %h and the new ring at %h",
                              label, burst.low, burst.issued, jobs_before, old_base, new_base));
    end
  endfunction

  function void check_fill(bit [39:0] base, int size, bit [7:0] value, string what);
    for (int i = 0; i < size; i += 32)
      if (env.mem.read_vector(base + i, 32) != {32{value}}) begin
        ez_log::error($sformatf("%s: %s at %h written at %h: %h", label, what, base, base + i,
                                env.mem.read_vector(base + i, 32)));
        return;
      end
  endfunction

  // CPL_TAIL
  // Every slot that CPL_TAIL counts must hold the owed job's record in the ring in effect, with
  // an OKAY response to a write there.
  task read_tail(string step, output int tail);
    bit [31:0] value;
    int size = 1 << view_log2;
    int fresh;
    env.host.qread(q, EZ_QREG_CPL_TAIL, value);
    tail = value[15:0];
    check_mixed(step);
    if (tail >= size) begin
      ez_log::error($sformatf("%s, %s: CPL_TAIL %0d beyond a ring of %0d", label, step, tail, size));
      return;
    end
    fresh = (tail - view_tail + size) % size;
    if (fresh == 0) return;
    if (counted + fresh > 1) begin
      ez_log::error($sformatf("%s, %s: CPL_TAIL moves from %0d to %0d, beyond the one completion owed",
                              label, step, view_tail, tail));
      view_tail = tail;
      return;
    end
    counted_base = view_base;
    counted_slot = view_tail;
    check_slot(step);
    counted = 1;
    view_tail = tail;
  endtask

  function void check_slot(string step);
    bit [39:0] addr = counted_base + 32 * counted_slot;
    bit [255:0] record = env.mem.read_vector(addr, 32);
    if (record[EZ_C_USER_TAG+:32] != owed.tag || record[EZ_C_QUEUE+:4] != q ||
        record[EZ_C_INDEX+:16] != owed.index)
      ez_log::error($sformatf("%s, %s: CPL_TAIL counts slot %0d of the ring at %h, which holds %h, not the owed record (user_tag %h, index %0d)",
                              label, step, counted_slot, counted_base, record[63:0], owed.tag,
                              owed.index));
    if (watch.answered_ok(addr, 32) < 0)
      ez_log::error($sformatf("%s, %s: CPL_TAIL counts slot %0d of the ring at %h before an OKAY response to a write there",
                              label, step, counted_slot, counted_base));
  endfunction

  // Reads CPL_TAIL every 50 cycles up to the cycle given.
  task watch_until(longint end_cycle, string step);
    int tail;
    while (watch.cycle < end_cycle) begin
      read_tail(step, tail);
      if (watch.cycle + 50 < end_cycle) env.wait_cycles(50);
      else env.wait_cycles(int'(end_cycle - watch.cycle) > 0 ? int'(end_cycle - watch.cycle) : 1);
    end
  endtask

  task wait_counted(string step);
    int tail;
    for (int waited = 0; waited < wait_max && !counted; waited += 20) begin
      read_tail(step, tail);
      if (!counted) env.wait_cycles(20);
    end
    if (!counted)
      ez_log::error($sformatf("%s, %s: CPL_TAIL reads %0d after %0d cycles, the owed completion not counted",
                              label, step, view_tail, wait_max));
  endtask

  task settle();
    bit [31:0] value;
    for (int waited = 0; waited < wait_max; waited += 20) begin
      env.host.qread(q, EZ_QREG_STATUS, value);
      if (value[3:2] == 2'b00) return;
      env.wait_cycles(20);
    end
    ez_log::error($sformatf("%s: STATUS %h, queue %0d still holds a job after %0d cycles", label,
                            value, q, wait_max));
  endtask

  task expect_irq(string step);
    bit [31:0] status;
    env.host.read(EZ_REG_IRQ_STATUS, status);
    if (!status[q] || status[16+q] != (owed.status != EZ_ST_OK))
      ez_log::error($sformatf("%s, %s: IRQ_STATUS %h", label, step, status));
    if (status[q]) env.host.queues[q].irq_seen++;
    if (status != 0) env.host.write(EZ_REG_IRQ_STATUS, status);
  endtask

  // STIMULUS
  // The record's AW and W are taken and its response held. The host disables the queue, writes
  // CPL_BASE_LO, then the response is let go.
  task held_record(int tail);
    bit [39:0] old_slot = old_base + 32 * jobs_before;
    bit seen = 0;
    env.mem.hold_writes(old_slot, 32);
    env.post(q, owed);
    for (int waited = 0; waited < wait_max && !seen; waited++) begin
      foreach (env.mem.b_pending[0][i]) if (env.mem.b_pending[0][i].addr == old_slot) seen = 1;
      env.wait_cycles(1);
    end
    if (!seen)
      ez_log::error($sformatf("%s: no completion write to %h within %0d cycles", label, old_slot,
                              wait_max));
    settle();
    env.wait_cycles(100);
    read_tail("with the record's response held", tail);

    window_first = watch.writes.size();
    env.host.disable_queue(q);
    read_tail("after the disable", tail);
    write_low();
    read_tail("after the CPL_BASE_LO write", tail);
    env.wait_cycles(50);
    read_tail("after the CPL_BASE_LO write", tail);
    env.mem.release_writes();
    $display("%s: response released in cycle %0d", label, watch.cycle);
  endtask

  // The job's first input read is held, so that it still runs at the CPL_BASE_LO write. Once
  // let go, the job ends and its record is written with no response held.
  task running_job(int tail);
    int id = decode ? 2 : 1;
    bit [31:0] value;
    int waited = 0;
    env.mem.hold_reads(owed.in_addr(), 16);
    env.post(q, owed);
    while (watch.first_read(id, owed.in_addr(), 16) < 0 && waited < wait_max) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (watch.first_read(id, owed.in_addr(), 16) < 0)
      ez_log::error($sformatf("%s: no read of the job's input within %0d cycles", label, wait_max));

    window_first = watch.writes.size();
    env.host.disable_queue(q);
    write_low();
    env.host.qread(q, EZ_QREG_STATUS, value);
    if (value[2] != 1'b1)
      ez_log::error($sformatf("%s: STATUS %h after the CPL_BASE_LO write, the job no longer runs",
                              label, value));
    read_tail("after the CPL_BASE_LO write", tail);
    env.mem.release_reads();
    $display("%s: input released in cycle %0d", label, watch.cycle);

    // job end: its completion write answered
    waited = 0;
    while (!record_answered() && waited < wait_max) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (!record_answered())
      ez_log::error($sformatf("%s: no answered completion write within %0d cycles of the release",
                              label, wait_max));
    $display("%s: job ended in cycle %0d", label, watch.cycle);
  endtask

  function bit record_answered();
    bit found = 0;
    for (int i = window_first; i < watch.writes.size(); i++) begin
      if (watch.writes[i].id != 4'd0) continue;
      if (watch.writes[i].answered < 0) return 0;
      found = 1;
    end
    return found;
  endfunction

  task write_low();
    env.host.qwrite(q, EZ_QREG_CPL_BASE_LO, new_base[31:0]);
    expect_qreg(q, EZ_QREG_CPL_BASE_LO, new_base[31:0], {label, ": CPL_BASE_LO after its write"});
    expect_qreg(q, EZ_QREG_CPL_BASE_HI, old_base[39:32],
                {label, ": CPL_BASE_HI after the CPL_BASE_LO write"});
  endtask

  // OWED COMPLETION
  // Counted before the CPL_BASE_HI write, it belongs to slot n of the old ring. Otherwise it goes
  // to the new ring at slot CPL_TAIL, or at slot 0 after the CPL_SIZE write.
  task take_owed();
    bit [255:0] record;
    int tail;
    bit counted_before = counted;
    longint answered = watch.answered_ok(old_base + 32 * jobs_before, 32);
    int slot = kind == HELD_SIZE ? 0 : jobs_before;

    if (!counted_before && answered >= 0 && answered + 100 < hi_cycle)
      ez_log::error($sformatf("%s: slot %0d of the old ring answered OKAY in cycle %0d, CPL_TAIL reads %0d at the CPL_BASE_HI write in cycle %0d",
                              label, jobs_before, answered, view_tail, hi_cycle));
    if (counted_before) begin
      read_tail("after the CPL_BASE_HI write", tail);
      if (kind == HELD_SIZE) resize(tail);
      env.wait_cycles(500);
      read_tail("500 cycles after the CPL_BASE_HI write", tail);
      if (tail != (kind == HELD_SIZE ? 0 : jobs_before + 1))
        ez_log::error($sformatf("%s: CPL_TAIL reads %0d after the moves, the owed completion was counted in the old ring",
                                label, tail));
      check_fill(new_base, 32 << new_log2, new_fill, "new ring");
    end else begin
      if (kind == HELD_SIZE) resize(tail);
      wait_counted("after the CPL_BASE_HI write");
      if (counted && (counted_base != new_base || counted_slot != slot))
        ez_log::error($sformatf("%s: owed completion counted in slot %0d of the ring at %h, expected slot %0d of the new ring",
                                label, counted_slot, counted_base, slot));
    end
    $display("%s: owed completion counted in slot %0d of the %s ring, %s the CPL_BASE_HI write",
             label, counted_slot, counted_base == old_base ? "old" : counted_base == new_base ?
             "new" : "mixed", counted_before ? "before" : "after");

    if (!counted) begin
      void'(env.sb.pending[q].pop_front());
      owed.done = 1;
      return;
    end
    record = env.mem.read_vector(counted_base + 32 * counted_slot, 32);
    env.sb.cpl_base[q] = counted_base;
    env.sb.completion(q, counted_slot, record, env.host.cycle);
    env.host.queues[q].completions++;
    expect_irq("after the owed completion");
  endtask

  task resize(output int tail);
    env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
    view_log2 = new_log2;
    view_tail = 0;
    expect_qreg(q, EZ_QREG_CPL_HEAD, 0, {label, ": CPL_HEAD after the CPL_SIZE write"});
    read_tail("after the CPL_SIZE write", tail);
  endtask

  virtual task body();
    ez_queue state;
    ez_job later[$];
    bit [31:0] status;
    bit [7:0] new_high;
    int tail;
    int first;

    watch = new(env.mem.vif);
    fork
      watch.run();
    join_none
    q = $urandom_range(15);
    jobs_before = $urandom_range(6, 1);
    jobs_after = $urandom_range(5, 2);
    gap = $urandom_range(1000, 200);
    hi_cycle = -1;

    // first jobs, read by the host
    env.host.setup_queue(q, decode, 0, 0, 1, 4, 4);
    state = env.host.queues[q];
    for (int i = 0; i < jobs_before; i++) env.post(q, small_job(decode, 0, 2));
    env.wait_done(max_cycles);
    expect_qreg(q, EZ_QREG_CPL_TAIL, jobs_before, {label, ": CPL_TAIL after the first jobs"});
    expect_qreg(q, EZ_QREG_CPL_HEAD, jobs_before, {label, ": CPL_HEAD after the first jobs"});
    env.host.stop_collect();
    env.host.read(EZ_REG_IRQ_STATUS, status);
    if (status != 0) env.host.write(EZ_REG_IRQ_STATUS, status);

    // new ring, its high half changed, and the mixed areas
    old_base = state.cpl_base;
    new_log2 = kind == HELD_SIZE ? 2 : 4;
    mixed_low = env.mem.alloc(mixed_size, 32);
    do new_high = $urandom_range(255); while (new_high == old_base[39:32] || new_high == mixed_low[39:32]);
    new_base = {new_high, mixed_low[31:0]};
    mixed_low[39:32] = old_base[39:32];
    mixed_high = {new_high, old_base[31:0]};
    env.mem.fill(mixed_low, mixed_size, mixed_fill);
    env.mem.fill(mixed_high, mixed_size, mixed_fill);
    env.mem.fill(new_base, 32 << new_log2, new_fill);
    env.mem.allow_writes(new_base, 32 << new_log2, $sformatf("moved completion ring %0d", q));
    $display("%s: queue %0d, %0d jobs, ring %h to %h, mixed areas %h and %h, %0d cycles to CPL_BASE_HI",
             label, q, jobs_before, old_base, new_base, mixed_low, mixed_high, gap);

    view_base = old_base;
    view_log2 = 4;
    view_tail = jobs_before;
    owed = small_job(decode, 0, 2);
    if (kind == RUNNING) running_job(tail);
    else held_record(tail);

    // gap, then the high half
    watch_until(watch.cycle + gap, "before the CPL_BASE_HI write");
    read_tail("just before the CPL_BASE_HI write", tail);
    hi_cycle = watch.cycle;
    env.host.qwrite(q, EZ_QREG_CPL_BASE_HI, {24'd0, new_base[39:32]});
    view_base = new_base;
    expect_qreg(q, EZ_QREG_CPL_BASE_LO, new_base[31:0], {label, ": CPL_BASE_LO after the CPL_BASE_HI write"});
    expect_qreg(q, EZ_QREG_CPL_BASE_HI, new_base[39:32], {label, ": CPL_BASE_HI after its write"});
    take_owed();
    check_mixed("after the owed completion");

    // later jobs in the new ring
    first = view_tail;
    state.cpl_base = new_base;
    state.cpl_log2 = new_log2;
    state.cpl_head = first;
    env.sb.cpl_base[q] = new_base;
    env.mem.fill(new_base, 32 << new_log2, 8'hff);
    env.host.qwrite(q, EZ_QREG_CPL_HEAD, first);
    fork
      env.host.collect();
    join_none
    env.host.enable_queue(q);
    for (int i = 0; i < jobs_after; i++) begin
      later.push_back(small_job(decode, 0, 2));
      env.post(q, later[i]);
    end
    env.wait_done(max_cycles);
    foreach (later[i])
      if (later[i].done && later[i].cpl_slot != (first + i) % (1 << new_log2))
        ez_log::error($sformatf("%s: job %0d after the move completed in slot %0d, expected %0d",
                                label, i, later[i].cpl_slot, (first + i) % (1 << new_log2)));
    expect_qreg(q, EZ_QREG_CPL_TAIL, (first + jobs_after) % (1 << new_log2),
                {label, ": CPL_TAIL after the later jobs"});

    // whole window
    check_mixed("at the end");
    check_record_writes();
    check_fill(mixed_low, mixed_size, mixed_fill, "mixed area");
    check_fill(mixed_high, mixed_size, mixed_fill, "mixed area");
    $display("%s: %0d completion bursts since the disable", label, record_bursts());
  endtask

  function int record_bursts();
    int count = 0;
    for (int i = window_first; i < watch.writes.size(); i++) if (watch.writes[i].id == 4'd0) count++;
    return count;
  endfunction
endclass

function automatic ez_test make_cpl_halves_test(string name, ez_env env);
  ez_test_cpl_base_halves halves;
  if (name != "cpl_base_halves") return null;
  halves = new(env);
  return halves;
endfunction
