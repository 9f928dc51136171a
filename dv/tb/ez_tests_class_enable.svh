// CLASS SET BY THE ENABLE
// A batch DRAM-fed queue b runs a 30-MB job and holds a 3-MB job as its engine's lookahead. A
// disabled queue c of the same direction, set up as a live queue, gets one 3-MB job posted, and
// 20 to 200 cycles after its DESC_TAIL write the host writes c's CFG once with enable and batch
// set (+CASE=joint), or writes the batch bit alone first and the enable at that distance
// (+CASE=split). Either way c is a batch queue when it is enabled, so b's lookahead job must not
// be replaced. Each round draws b and c afresh, and the rounds sweep the distance. +DECODE=1 runs
// the decode engine. Without the plusargs both are drawn from the seed.
class ez_test_class_enable extends ez_test_lookahead;
  typedef struct {
    bit [3:0] id;
    bit [39:0] low;
    bit [39:0] high;  // exclusive
    longint cycle;
  } burst_t;

  bit split;
  int rounds = 6;
  int first_delay = 20;
  int last_delay = 200;
  string label;
  int checks;
  int rounds_reached;
  bit hold_poll;
  bit stop_poll;
  int head_polls;

  // port log, in host cycles
  burst_t reads[$];
  burst_t writes[$];
  bit [11:0] reg_address[$];
  bit [31:0] reg_data[$];
  longint reg_cycle[$];

  // per round
  ez_job round_running[$];
  ez_job round_lookahead[$];
  ez_job round_late[$];
  int round_delay[$];
  longint round_enable[$];

  function new(ez_env env);
    string name;
    int value;
    super.new(env, "class_enable");
    split = $urandom_range(1);
    decode = $urandom_range(1);
    if ($value$plusargs("CASE=%s", name)) begin
      if (name != "joint" && name != "split")
        ez_log::error($sformatf("+CASE=%s names no case (joint or split)", name));
      split = (name == "split");
    end
    if ($value$plusargs("DECODE=%d", value)) decode = (value != 0);
    if ($value$plusargs("ROUNDS=%d", value)) rounds = value;
    label = $sformatf("%s, %s", split ? "class written before the enable" :
                                        "class written with the enable",
                      decode ? "decode" : "encode");
  endfunction

  // PORT PROBES
  task watch_ports();
    virtual ez_axi_if axi = env.mem.vif;
    virtual ez_axil_if axil = env.host.vif;
    bit [11:0] address = '0;
    forever begin
      @(posedge env.ctl.clk);
      if (axi.aresetn !== 1'b1) continue;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1)
        reads.push_back('{axi.arid, axi.araddr, axi.araddr + 16 * (axi.arlen + 1),
                          env.host.cycle});
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1)
        writes.push_back('{axi.awid, axi.awaddr, axi.awaddr + 16 * (axi.awlen + 1),
                           env.host.cycle});
      if (axil.awvalid === 1'b1 && axil.awready === 1'b1) address = axil.awaddr;
      if (axil.wvalid === 1'b1 && axil.wready === 1'b1) begin
        reg_address.push_back(address);
        reg_data.push_back(axil.wdata);
        reg_cycle.push_back(env.host.cycle);
      end
    end
  endtask

  // Cycle of the latest write of a queue register, or -1
  function longint last_write(int q, bit [5:0] offset);
    for (int i = reg_cycle.size() - 1; i >= 0; i--)
      if (reg_address[i] == env.host.qreg(q, offset)) return reg_cycle[i];
    return -1;
  endfunction

  function bit [3:0] data_id();
    return decode ? 4'd2 : 4'd1;
  endfunction

  function bit [39:0] input_low(ez_job job);
    return job.in_addr() & ~40'hf;
  endfunction

  function bit [39:0] input_high(ez_job job);
    return (job.in_addr() + job.desc[EZ_D_IN_LEN+:32] + 15) & ~40'hf;
  endfunction

  // First ID 0 write over a completion slot, or -1
  function longint record_issued(bit [39:0] slot);
    foreach (writes[i])
      if (writes[i].id == 4'd0 && writes[i].low < slot + 32 && writes[i].high > slot)
        return writes[i].cycle;
    return -1;
  endfunction

  // DESC_HEAD of b must stay past the lookahead job from its pick to the end of the round.
  task poll_head(int round, int q, int expected);
    bit [31:0] head;
    int size = env.host.queues[q].desc_size();
    bit reported = 0;
    while (!stop_poll) begin
      env.wait_cycles(16);
      if (hold_poll || stop_poll) continue;
      env.host.qread(q, EZ_QREG_DESC_HEAD, head);
      head_polls++;
      if (head[15:0] % size != expected && !reported) begin
        ez_log::error($sformatf("%s round %0d: DESC_HEAD of queue %0d reads %0d in cycle %0d, expected %0d past the lookahead job",
                                label, round, q, head[15:0] % size, env.host.cycle, expected));
        reported = 1;
      end
    end
  endtask

  // The queue's STATUS reads 0xD and the lookahead job's input read has been issued.
  task wait_lookahead(int q, ez_job job, output bit seen);
    bit [31:0] status = '0;
    bit read = 0;
    seen = 0;
    for (int waited = 0; waited < 20000 && !seen; waited += 10) begin
      env.host.qread(q, EZ_QREG_STATUS, status);
      read = 0;
      foreach (reads[i])
        if (reads[i].id == data_id() && reads[i].low < input_high(job) &&
            reads[i].high > input_low(job))
          read = 1;
      seen = status[3:0] == 4'hd && read;
      if (!seen) env.wait_cycles(10);
    end
    if (!seen)
      ez_log::error($sformatf("%s: queue %0d STATUS %h, %s's input %s read after 20000 cycles",
                              label, q, status, job.name, read ? "was" : "not"));
  endtask

  // ROUND
  task one_round(int round, int delay);
    int b = $urandom_range(15);
    int c = (b + $urandom_range(15, 1)) % 16;
    ez_queue late_queue;
    ez_job running;
    ez_job lookahead;
    ez_job late;
    longint tail;
    longint enable;
    bit seen;

    env.host.setup_queue(b, decode, 0, 1, 1, 3, 4);
    env.host.setup_queue(c, decode, 0, 0, 1, 4, 4, 0);
    late_queue = env.host.queues[c];
    running = slice_job(30, 0, 7 + round);
    lookahead = slice_job(3, 0, 40 + round);
    late = slice_job(3, 0, 80 + round);

    // running and lookahead jobs of b
    env.post(b, running, 0);
    env.post(b, lookahead);
    wait_lookahead(b, lookahead, seen);
    if (!seen) begin
      env.wait_done(max_cycles);
      return;
    end
    stop_poll = 0;
    hold_poll = 1;
    head_polls = 0;
    fork
      poll_head(round, b, (lookahead.index + 1) % env.host.queues[b].desc_size());
    join_none

    // c's job, then its CFG at the round's distance from the DESC_TAIL write
    quiet_host();
    env.post(c, late);
    tail = last_write(c, EZ_QREG_DESC_TAIL);
    late_queue.batch = 1;
    if (split) env.host.qwrite(c, EZ_QREG_CFG, late_queue.cfg_value());
    while (env.host.cycle < tail + delay - 2) env.wait_cycles(1);
    late_queue.enabled = 1;
    env.host.qwrite(c, EZ_QREG_CFG, late_queue.cfg_value());
    enable = last_write(c, EZ_QREG_CFG);
    hold_poll = 0;
    resume_host();
    $display("CLASS_ENABLE %s round %0d: batch queue %0d, queue %0d, DESC_TAIL written in cycle %0d, CFG %h in cycle %0d",
             label, round, b, c, tail, late_queue.cfg_value(), enable);

    env.wait_done(max_cycles);
    stop_poll = 1;
    env.wait_cycles(40);
    env.host.disable_queue(b);
    env.host.disable_queue(c);

    checks += head_polls;
    if (head_polls == 0)
      ez_log::error($sformatf("%s round %0d: DESC_HEAD of queue %0d never read", label, round, b));
    if (tail < 0 || enable < 0 || enable - tail < first_delay || enable - tail > last_delay)
      ez_log::error($sformatf("%s round %0d: CFG written %0d cycles after DESC_TAIL, outside %0d to %0d",
                              label, round, enable - tail, first_delay, last_delay));
    check_reads(round, lookahead, enable);
    check_jobs(round, b, c, '{running, lookahead}, '{late});
    check_records(round, b, c, lookahead, late);
    round_running.push_back(running);
    round_lookahead.push_back(lookahead);
    round_late.push_back(late);
    round_delay.push_back(enable - tail);
    round_enable.push_back(enable);
  endtask

  // CHECKS
  // Every line of the lookahead job's input is read exactly once with the engine's ID.
  function void check_reads(int round, ez_job job, longint enable);
    int twice = 0;
    int missed = 0;
    longint again = -1;
    for (bit [39:0] line = input_low(job); line < input_high(job); line += 16) begin
      int count = 0;
      foreach (reads[i])
        if (reads[i].id == data_id() && reads[i].low <= line && reads[i].high > line) begin
          count++;
          if (count == 2 && (again < 0 || reads[i].cycle < again)) again = reads[i].cycle;
        end
      if (count == 0) missed++;
      if (count > 1) twice++;
    end
    checks++;
    $display("CLASS_ENABLE %s round %0d: %0d input lines of %s, %0d read more than once, %0d never read",
             label, round, (input_high(job) - input_low(job)) / 16, job.name, twice, missed);
    if (twice > 0)
      ez_log::error($sformatf("%s round %0d: %0d input lines of the lookahead job %s read again from cycle %0d, CFG written in cycle %0d",
                              label, round, twice, job.name, again, enable));
    if (missed > 0)
      ez_log::error($sformatf("%s round %0d: %0d input lines of %s never read", label, round,
                              missed, job.name));
  endfunction

  // Each job completes once, as the model has it, and no other completion reaches b or c.
  function void check_jobs(int round, int b, int c, ez_job mine[$], ez_job others[$]);
    foreach (others[k]) mine.push_back(others[k]);
    foreach (mine[j]) begin
      int count = 0;
      foreach (env.sb.finished[i])
        if (env.sb.finished[i].completion[EZ_C_USER_TAG+:32] == mine[j].tag) count++;
      checks++;
      if (count != 1 || !mine[j].done || mine[j].completion[EZ_C_STATUS+:8] != mine[j].status)
        ez_log::error($sformatf("%s round %0d: %s of queue %0d has %0d completions, status %h, the model gives %h",
                                label, round, mine[j].name, mine[j].queue, count,
                                mine[j].completion[EZ_C_STATUS+:8], mine[j].status));
    end
  endfunction

  // One engine completes in pick order, so the record of c's job goes out after the lookahead's.
  function void check_records(int round, int b, int c, ez_job lookahead, ez_job late);
    longint first;
    longint second;
    if (!lookahead.done || !late.done) return;
    first = record_issued(env.host.queues[b].cpl_base + 32 * lookahead.cpl_slot);
    second = record_issued(env.host.queues[c].cpl_base + 32 * late.cpl_slot);
    checks++;
    if (first < 0 || second < 0 || second <= first)
      ez_log::error($sformatf("%s round %0d: the record of %s written in cycle %0d, that of the lookahead job %s in cycle %0d",
                              label, round, late.name, second, lookahead.name, first));
  endfunction

  // The engine runs the running job, the lookahead job and c's job in that order, and c's CFG
  // was written at least a round trip before the running slice's last bin.
  function void check_order();
    ez_bin_run run_of[ez_job];
    ez_job order[$];
    if (!engine_order(run_of, order)) return;
    foreach (round_running[r]) begin
      int k = position(order, round_running[r]);
      real lead;
      if (k < 0) begin
        ez_log::error($sformatf("%s round %0d: %s has no coder run", label, r,
                                round_running[r].name));
        continue;
      end
      lead = env.to_cycles(run_of[round_running[r]].last) - round_enable[r];
      $display("CLASS_ENABLE %s round %0d: CFG written %0d cycles after DESC_TAIL and %0.0f before the running slice's last bin, then %s and %s",
               label, r, round_delay[r], lead, k + 1 < order.size() ? order[k+1].name : "nothing",
               k + 2 < order.size() ? order[k+2].name : "nothing");
      checks++;
      if (lead < round_trip())
        ez_log::error($sformatf("%s round %0d: CFG written %0.0f cycles before the running slice's last bin, below a round trip, so the case was not reached",
                                label, r, lead));
      else rounds_reached++;
      if (k + 2 >= order.size() || order[k+1] != round_lookahead[r] || order[k+2] != round_late[r])
        ez_log::error($sformatf("%s round %0d: after %s the engine ran %s then %s, expected the lookahead job %s then %s",
                                label, r, round_running[r].name,
                                k + 1 < order.size() ? order[k+1].name : "nothing",
                                k + 2 < order.size() ? order[k+2].name : "nothing",
                                round_lookahead[r].name, round_late[r].name));
    end
  endfunction

  virtual task body();
    env.read_latency(40, 60);
    steady_host();
    fork
      watch_ports();
    join_none
    $display("class_enable: %s, %0d rounds", label, rounds);
    for (int round = 0; round < rounds; round++) begin
      int delay = first_delay;
      if (rounds > 1) delay += (last_delay - first_delay) * round / (rounds - 1);
      if (round > 0 && round < rounds - 1) delay += $urandom_range(20) - 10;
      one_round(round, delay);
    end
    check_order();
    $display("CLASS_ENABLE %s: %0d checks, %0d of %0d rounds reached the case", label, checks,
             rounds_reached, rounds);
    if (checks == 0 || rounds_reached == 0) ez_log::error($sformatf("%s: nothing was checked", label));
  endtask
endclass

function automatic ez_test make_class_enable_test(string name, ez_env env);
  ez_test_class_enable class_enable;
  case (name)
    "class_enable": begin
      class_enable = new(env);
      return class_enable;
    end
    default: return null;
  endcase
endfunction
