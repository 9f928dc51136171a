// COMPLETION RING MOVED WITH A RECORD OWED
// A DRAM-fed queue with 16-entry rings completes n one- or two-MB jobs. The memory then holds the
// write response of the next job's completion record while the host disables the queue and moves
// its completion ring, either to a new 4-entry ring by CPL_BASE and CPL_SIZE (+MOVE=SIZE) or to a
// new 16-entry ring by CPL_BASE alone (+MOVE=BASE). After the response is let go the record must
// be counted in slot 0 or slot n of the new ring, and later jobs must follow it in order.
class ez_test_cpl_move_owed extends ez_test;
  bit resize = 1;
  bit decode;
  int q;
  int jobs_before;
  int jobs_after;
  int wait_max = 6000;

  // host's view of the ring at CPL_BASE
  bit [39:0] ring_base;
  int ring_log2;
  int ring_head;
  bit [7:0] fill_value = 8'ha5;
  int monitor_errors;

  function new(ez_env env);
    string move;
    int value;
    super.new(env);
    if ($value$plusargs("MOVE=%s", move)) resize = (move != "BASE");
    if ($value$plusargs("DECODE=%d", value)) decode = (value != 0);
    else decode = $urandom_range(1);
  endfunction

  // RING CONTENTS
  // A slot the host emptied holds 0xFF bytes, and a slot of a new ring its 0xA5 fill.
  function bit unwritten(bit [255:0] record);
    return record == '1 || record == {32{fill_value}};
  endfunction

  function bit [255:0] slot_record(bit [39:0] base, int slot);
    return env.mem.read_vector(base + 32 * slot, 32);
  endfunction

  // Every slot that CPL_TAIL counts past the host's head must hold a record.
  task check_counted(string step, output int tail);
    bit [31:0] value;
    int size = 1 << ring_log2;
    env.host.qread(q, EZ_QREG_CPL_TAIL, value);
    tail = value[15:0];
    if (tail >= size) begin
      monitor_errors++;
      ez_log::error($sformatf("queue %0d %s: CPL_TAIL %0d beyond a ring of %0d", q, step, tail,
                              size));
      return;
    end
    for (int slot = ring_head; slot != tail; slot = (slot + 1) % size)
      if (unwritten(slot_record(ring_base, slot))) begin
        monitor_errors++;
        ez_log::error($sformatf("queue %0d %s: CPL_TAIL %0d counts slot %0d of the ring at %h, which holds no record",
                                q, step, tail, slot, ring_base));
      end
  endtask

  task wait_tail(int expected, string step, output bit seen);
    int tail;
    seen = 0;
    for (int waited = 0; waited < wait_max; waited += 20) begin
      check_counted(step, tail);
      if (tail == expected) begin
        seen = 1;
        return;
      end
      env.wait_cycles(20);
    end
    ez_log::error($sformatf("queue %0d %s: CPL_TAIL reads %0d after %0d cycles, expected %0d", q,
                            step, tail, wait_max, expected));
  endtask

  task monitor(string step);
    int tail;
    check_counted(step, tail);
  endtask

  // The record's AW and W were taken and its response waits in the memory.
  task wait_record_held(bit [39:0] slot_addr, output bit seen);
    seen = 0;
    for (int waited = 0; waited < wait_max && !seen; waited++) begin
      foreach (env.mem.b_pending[0][i]) if (env.mem.b_pending[0][i].addr == slot_addr) seen = 1;
      env.wait_cycles(1);
    end
    if (!seen)
      ez_log::error($sformatf("queue %0d: no completion write to %h within %0d cycles", q,
                              slot_addr, wait_max));
  endtask

  task expect_irq(bit expected, bit failed, string step);
    bit [31:0] status;
    env.host.read(EZ_REG_IRQ_STATUS, status);
    if (status[q] != expected || status[16+q] != failed)
      ez_log::error($sformatf("queue %0d %s: IRQ_STATUS %h, bits %0d and %0d expected %0d and %0d",
                              q, step, status, 16 + q, q, failed, expected));
    if (status[q]) env.host.queues[q].irq_seen++;
    if (status != 0) env.host.write(EZ_REG_IRQ_STATUS, status);
  endtask

  // OWED RECORD
  // The record is checked by the scoreboard as any other. A slot with no record ends the job
  // here, so that the later jobs can still be checked.
  task take_owed(ez_job job, bit [39:0] old_slot, int slot);
    bit [255:0] record = slot_record(ring_base, slot);
    if (unwritten(record)) begin
      ez_log::error($sformatf("queue %0d: slot %0d of the new ring at %h holds no record, and slot %0d of the old ring %s",
                              q, slot, ring_base, (old_slot - env.host.queues[q].cpl_base) / 32,
                              env.mem.read_vector(old_slot, 32) == '1 ?
                                  "holds none either" : "holds the record"));
      void'(env.sb.pending[q].pop_front());
      job.done = 1;
      return;
    end
    env.sb.completion(q, slot, record, env.host.cycle);
    env.host.queues[q].completions++;
  endtask

  // The new ring holds the owed record in its slot and its fill everywhere else.
  function void check_new_ring(int slot);
    for (int i = 0; i < 1 << ring_log2; i++)
      if (i != slot && slot_record(ring_base, i) != {32{fill_value}})
        ez_log::error($sformatf("queue %0d: slot %0d of the new ring written: %h", q, i,
                                slot_record(ring_base, i)));
  endfunction

  virtual task body();
    ez_queue state;
    ez_job owed;
    ez_job later[$];
    bit [39:0] old_slot;
    bit [39:0] new_base;
    int new_log2;
    bit [31:0] status;
    int slot;
    int expected_tail;
    bit seen;

    q = $urandom_range(15);
    jobs_before = $urandom_range(6, 1);
    jobs_after = $urandom_range(5, 2);
    $display("cpl_move_owed: queue %0d %s, %0d jobs, ring moved by %s", q,
             decode ? "decode" : "encode", jobs_before, resize ? "CPL_BASE and CPL_SIZE" :
             "CPL_BASE alone");

    // first jobs, read by the host
    env.host.setup_queue(q, decode, 0, 0, 1, 4, 4);
    state = env.host.queues[q];
    for (int i = 0; i < jobs_before; i++) env.post(q, small_job(decode, 0, 2));
    env.wait_done(max_cycles);
    expect_qreg(q, EZ_QREG_CPL_TAIL, jobs_before, "CPL_TAIL after the first jobs");
    expect_qreg(q, EZ_QREG_CPL_HEAD, jobs_before, "CPL_HEAD after the first jobs");
    env.host.stop_collect();
    env.host.read(EZ_REG_IRQ_STATUS, status);
    if (status != 0) env.host.write(EZ_REG_IRQ_STATUS, status);
    ring_base = state.cpl_base;
    ring_log2 = state.cpl_log2;
    ring_head = state.cpl_head;

    // one more job, its record's response held
    old_slot = state.cpl_base + 32 * jobs_before;
    env.mem.hold_writes(old_slot, 32);
    owed = small_job(decode, 0, 2);
    env.post(q, owed);
    wait_record_held(old_slot, seen);
    for (int waited = 0; waited < wait_max; waited += 20) begin
      env.host.qread(q, EZ_QREG_STATUS, status);
      if (status[3:2] == 0) break;
      env.wait_cycles(20);
    end
    $display("cpl_move_owed: STATUS %h with the record's response held", status);
    expect_qreg(q, EZ_QREG_CPL_TAIL, jobs_before, "CPL_TAIL with the record's response held");
    expect_irq(0, 0, "with the record's response held");
    monitor("with the record's response held");

    // ring moved
    // The old ring stays among the allowed writes, because the record's first write may land
    // there.
    env.host.disable_queue(q);
    monitor("after the disable");
    new_log2 = resize ? 2 : 4;
    new_base = env.mem.alloc(32 << new_log2, 32);
    env.mem.fill(new_base, 32 << new_log2, fill_value);
    env.mem.allow_writes(new_base, 32 << new_log2, $sformatf("moved completion ring %0d", q));
    env.sb.cpl_base[q] = new_base;
    env.host.qwrite(q, EZ_QREG_CPL_BASE_LO, new_base[31:0]);
    monitor("after the CPL_BASE_LO write");
    env.host.qwrite(q, EZ_QREG_CPL_BASE_HI, {24'd0, new_base[39:32]});
    ring_base = new_base;
    monitor("after the CPL_BASE_HI write");
    if (resize) begin
      env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
      ring_log2 = new_log2;
      ring_head = 0;
      expect_qreg(q, EZ_QREG_CPL_TAIL, 0, "CPL_TAIL after the CPL_SIZE write");
      expect_qreg(q, EZ_QREG_CPL_HEAD, 0, "CPL_HEAD after the CPL_SIZE write");
      monitor("after the CPL_SIZE write");
    end else begin
      expect_qreg(q, EZ_QREG_CPL_TAIL, jobs_before, "CPL_TAIL after the CPL_BASE write");
    end

    // response let go, record counted in the new ring
    env.mem.release_writes();
    slot = resize ? 0 : jobs_before;
    expected_tail = slot + 1;
    wait_tail(expected_tail, "after the response", seen);
    take_owed(owed, old_slot, slot);
    check_new_ring(slot);
    expect_irq(1, owed.status != EZ_ST_OK, "after the owed completion");
    env.wait_cycles(1000);
    monitor("1,000 cycles after the owed completion");
    expect_qreg(q, EZ_QREG_CPL_TAIL, expected_tail, "CPL_TAIL 1,000 cycles after the owed completion");
    expect_irq(0, 0, "1,000 cycles after the owed completion");

    // later jobs after the owed one
    state.cpl_base = ring_base;
    state.cpl_log2 = ring_log2;
    state.cpl_head = expected_tail % state.cpl_size();
    env.mem.fill(ring_base, 32 << ring_log2, 8'hff);
    env.host.qwrite(q, EZ_QREG_CPL_HEAD, state.cpl_head);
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
      if (later[i].done && later[i].cpl_slot != (expected_tail + i) % state.cpl_size())
        ez_log::error($sformatf("queue %0d: job %0d after the move completed in slot %0d, expected %0d",
                                q, i, later[i].cpl_slot, (expected_tail + i) % state.cpl_size()));
    expect_qreg(q, EZ_QREG_CPL_TAIL, (expected_tail + jobs_after) % state.cpl_size(),
                "CPL_TAIL after the later jobs");
    $display("cpl_move_owed: %0d monitor errors", monitor_errors);
  endtask
endclass

function automatic ez_test make_cpl_move_test(string name, ez_env env);
  ez_test_cpl_move_owed cpl_move_owed;
  case (name)
    "cpl_move_owed": begin
      cpl_move_owed = new(env);
      return cpl_move_owed;
    end
    default: return null;
  endcase
endfunction
