// Formal wrapper of the completion writer with two queues whose rings move and resize under it.
module ez_sched_cpl_fv #(
    parameter integer RESPONSE_BOUND = 2,  // eager run, cycles from a last beat to its done
    parameter integer COUNT_BOUND = 12  // eager run, cycles from a lone record's take to its count
) (
    input wire        clk,
    input wire        aresetn,
    // engines
    input wire        enc_offer,
    input wire        enc_offer_queue,
    input wire        enc_offer_fail,
    input wire        dec_offer,
    input wire        dec_offer_queue,
    input wire        dec_offer_fail,
    // host writes of CPL_BASE_HI, with the whole base, and CPL_SIZE
    input wire        ring_write,
    input wire        ring_write_queue,
    input wire        ring_write_size,
    input wire [39:0] ring_base,
    input wire [ 3:0] ring_log2,
    // write client
    input wire        wr0_cmd_ready,
    input wire        wr0_ready,
    input wire        wr0_done_valid,
    input wire        wr0_done_err,
    input wire        eager              // client always ready and one record at a time
);

  `include "ez_defs.vh"

  localparam integer QUEUES = 2;
  localparam integer RECORDS = 4;  // records of a queue taken and not counted
  localparam integer WRITES = 4;  // write commands open at the client
  localparam integer TABLE = QUEUES * RECORDS;
  localparam [7:0] FAIL_STATUS = EZ_ST_DEC_SYNTAX;

  // Every field of a record follows from its queue, its sequence number and
  // whether it failed, so a beat can be judged without storing the record.
  function [31:0] record_tag;
    input queue;
    input [3:0] seq;
    begin
      record_tag = {12'hce0, 3'd0, queue, 12'h5a0, seq};
    end
  endfunction

  function [EZ_CPL_W-1:0] record;
    input queue;
    input [3:0] seq;
    input fail;
    reg [31:0] tag;
    begin
      tag = record_tag(queue, seq);
      record = {
        tag,
        tag,
        tag,
        tag,
        tag,
        14'd0,
        fail ? {13'd0, queue, seq} : 18'd0,
        tag,
        12'd0,
        seq,
        4'd0,
        3'd0,
        queue,
        fail ? FAIL_STATUS : EZ_ST_OK
      };
    end
  endfunction

  // RESET IN THE FIRST CYCLE ONLY
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) assume (aresetn == started_reg);

  wire settled = started_reg;

  reg  eager_reg;
  always @(posedge clk) eager_reg <= eager;
  always @(*) if (started_reg) assume (eager == eager_reg);

  // WRITER
  wire                enc_cpl_ready;
  wire                dec_cpl_ready;
  wire [EZ_CPL_W-1:0] enc_cpl_data;
  wire [EZ_CPL_W-1:0] dec_cpl_data;
  wire [       639:0] q_cpl_base;
  wire [        63:0] q_cpl_size;
  wire [       255:0] q_cpl_tail;
  wire [        15:0] q_cpl_move;
  wire [        15:0] q_cpl_resize;
  wire                wr0_cmd_valid;
  wire [        39:0] wr0_cmd_addr;
  wire                wr0_valid;
  wire [       127:0] wr0_data;
  wire                wr0_last;
  wire [         4:0] wr0_bytes;
  wire                event_valid;
  wire [         3:0] event_queue;
  wire                event_fail;
  wire [         7:0] event_status;
  wire [        17:0] event_err_mb;
  wire [       255:0] q_cpl_issue;

  ez_sched_cpl u_dut (
      .clk           (clk),
      .aresetn       (aresetn),
      .enc_cpl_valid (enc_offer),
      .enc_cpl_ready (enc_cpl_ready),
      .enc_cpl_data  (enc_cpl_data),
      .dec_cpl_valid (dec_offer),
      .dec_cpl_ready (dec_cpl_ready),
      .dec_cpl_data  (dec_cpl_data),
      .q_cpl_base    (q_cpl_base),
      .q_cpl_size    (q_cpl_size),
      .q_cpl_tail    (q_cpl_tail),
      .q_cpl_resize  (q_cpl_resize),
      .q_cpl_move    (q_cpl_move),
      .wr0_cmd_valid (wr0_cmd_valid),
      .wr0_cmd_ready (wr0_cmd_ready),
      .wr0_cmd_addr  (wr0_cmd_addr),
      .wr0_valid     (wr0_valid),
      .wr0_ready     (wr0_ready),
      .wr0_data      (wr0_data),
      .wr0_last      (wr0_last),
      .wr0_bytes     (wr0_bytes),
      .wr0_done_valid(wr0_done_valid),
      .wr0_done_err  (wr0_done_err),
      .wr0_done_bytes(32'd32),
      .event_valid   (event_valid),
      .event_queue   (event_queue),
      .event_fail    (event_fail),
      .event_status  (event_status),
      .event_err_mb  (event_err_mb),
      .q_cpl_issue   (q_cpl_issue)
  );

  integer k;
  genvar g;

  // QUEUE REGISTERS
  // Bases and sizes start free. A CPL_BASE_HI or CPL_SIZE write of a queue
  // pulses in its write cycle and the register shows the new value from the
  // next cycle, as in the register file, where the CPL_BASE_HI write sets
  // the whole base. The queue is taken as disabled at every
  // write, and at most one register write comes in a cycle.
  wire [QUEUES-1:0] move;
  wire [QUEUES-1:0] resize;
  wire [QUEUES-1:0] counted;  // event of the queue
  reg  [      39:0] base_reg                       [0:QUEUES-1];
  reg  [       3:0] log2_reg                       [0:QUEUES-1];
  reg  [      15:0] tail_reg                       [0:QUEUES-1];

  always @(*) begin
    for (k = 0; k < QUEUES; k = k + 1) assume (log2_reg[k] >= 4'd1 && log2_reg[k] <= 4'd12);
    if (!aresetn) assume (!ring_write);
    if (ring_write && ring_write_size) assume (ring_log2 >= 4'd1 && ring_log2 <= 4'd12);
  end

  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_queue
      wire [15:0] mask = (16'd1 << log2_reg[g]) - 16'd1;

      assign move[g] = ring_write && ring_write_queue == g && !ring_write_size;
      assign resize[g] = ring_write && ring_write_queue == g && ring_write_size;
      assign counted[g] = event_valid && event_queue == g;

      always @(posedge clk) begin
        if (move[g]) base_reg[g] <= ring_base;
        if (resize[g]) log2_reg[g] <= ring_log2;
        if (!aresetn || resize[g]) tail_reg[g] <= 16'd0;
        else if (counted[g]) tail_reg[g] <= (tail_reg[g] + 16'd1) & mask;
      end

      assign q_cpl_base[40*g+:40] = base_reg[g];
      assign q_cpl_size[4*g+:4]   = log2_reg[g];
      assign q_cpl_tail[16*g+:16] = tail_reg[g];
    end
  endgenerate

  assign q_cpl_base[639:40*QUEUES] = {(640 - 40 * QUEUES) {1'b0}};
  assign q_cpl_size[63:4*QUEUES] = {(16 - QUEUES) {4'd1}};
  assign q_cpl_tail[255:16*QUEUES] = {(256 - 16 * QUEUES) {1'b0}};
  assign q_cpl_move = {{(16 - QUEUES) {1'b0}}, move};
  assign q_cpl_resize = {{(16 - QUEUES) {1'b0}}, resize};

  // ENGINES
  // Each engine offers one record at a time and holds it until taken. Its
  // index field carries the queue's sequence number. The records of a queue
  // come from one engine until all of them are counted, as after a change
  // of direction, and at most RECORDS of a queue are taken and not counted.
  reg [3:0] taken_reg[0:QUEUES-1];
  reg [3:0] count_reg[0:QUEUES-1];
  reg owner_reg[0:QUEUES-1];  // engine of the records not counted, 1 decode
  reg enc_hold_reg;
  reg enc_hold_queue_reg;
  reg enc_hold_fail_reg;
  reg dec_hold_reg;
  reg dec_hold_queue_reg;
  reg dec_hold_fail_reg;

  wire [3:0] pending0 = taken_reg[0] - count_reg[0];
  wire [3:0] pending1 = taken_reg[1] - count_reg[1];
  wire [3:0] enc_pending = taken_reg[enc_offer_queue] - count_reg[enc_offer_queue];
  wire [3:0] dec_pending = taken_reg[dec_offer_queue] - count_reg[dec_offer_queue];
  wire enc_take = enc_offer && enc_cpl_ready;
  wire dec_take = dec_offer && dec_cpl_ready;
  wire take = enc_take || dec_take;
  wire take_queue = dec_take ? dec_offer_queue : enc_offer_queue;
  wire take_fail = dec_take ? dec_offer_fail : enc_offer_fail;

  assign enc_cpl_data = record(enc_offer_queue, taken_reg[enc_offer_queue], enc_offer_fail);
  assign dec_cpl_data = record(dec_offer_queue, taken_reg[dec_offer_queue], dec_offer_fail);

  always @(*) begin
    if (!aresetn) assume (!enc_offer && !dec_offer);
    if (enc_hold_reg)
      assume (enc_offer && enc_offer_queue == enc_hold_queue_reg &&
              enc_offer_fail == enc_hold_fail_reg);
    if (dec_hold_reg)
      assume (dec_offer && dec_offer_queue == dec_hold_queue_reg &&
              dec_offer_fail == dec_hold_fail_reg);
    if (enc_offer)
      assume (!(dec_offer && dec_offer_queue == enc_offer_queue) &&
              (enc_pending == 4'd0 || !owner_reg[enc_offer_queue]) && enc_pending < RECORDS);
    if (dec_offer)
      assume (!(enc_offer && enc_offer_queue == dec_offer_queue) &&
              (dec_pending == 4'd0 || owner_reg[dec_offer_queue]) && dec_pending < RECORDS);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_hold_reg <= 1'b0;
      dec_hold_reg <= 1'b0;
      for (k = 0; k < QUEUES; k = k + 1) begin
        taken_reg[k] <= 4'd0;
        count_reg[k] <= 4'd0;
        owner_reg[k] <= 1'b0;
      end
    end else begin
      enc_hold_reg <= enc_offer && !enc_cpl_ready;
      dec_hold_reg <= dec_offer && !dec_cpl_ready;
      if (take) begin
        taken_reg[take_queue] <= taken_reg[take_queue] + 4'd1;
        owner_reg[take_queue] <= dec_take;
      end
      for (k = 0; k < QUEUES; k = k + 1) if (counted[k]) count_reg[k] <= count_reg[k] + 4'd1;
    end
    enc_hold_queue_reg <= enc_offer_queue;
    enc_hold_fail_reg  <= enc_offer_fail;
    dec_hold_queue_reg <= dec_offer_queue;
    dec_hold_fail_reg  <= dec_offer_fail;
  end

  // RECORD TABLE
  // One entry per record taken and not counted, at its queue and the low
  // bits of its sequence number. It keeps the address of the record's latest
  // write, a generation number that tells that write from earlier ones,
  // whether its done has returned and with which error bit, and whether a
  // move or resize of the queue came after that write's command.
  reg [39:0] addr_reg[0:TABLE-1];
  reg [2:0] gen_reg[0:TABLE-1];
  reg fail_reg[0:TABLE-1];
  reg written_reg[0:TABLE-1];
  reg answered_reg[0:TABLE-1];
  reg err_reg[0:TABLE-1];
  reg stale_reg[0:TABLE-1];
  reg caught_reg[0:TABLE-1];  // a write was in flight at a move
  reg resized_reg[0:TABLE-1];  // a write was in flight at a resize
  reg dropped_reg[0:TABLE-1];  // an earlier write's done came with an error

  // WRITE CLIENT
  // Commands wait in order for their two beats and then for their done,
  // which returns in command order. Each command keeps its address, the
  // record its low beat names and the queues moved or resized since it was
  // accepted, whose new ring it cannot have addressed.
  reg [39:0] cmd_addr_reg[0:WRITES-1];
  reg cmd_queue_reg[0:WRITES-1];
  reg [3:0] cmd_seq_reg[0:WRITES-1];
  reg [2:0] cmd_gen_reg[0:WRITES-1];
  reg [1:0] cmd_moved_reg[0:WRITES-1];
  reg [1:0] cmd_head_reg;
  reg [2:0] cmd_open_reg;  // commands accepted and not done
  reg [2:0] cmd_full_reg;  // of them, with both beats taken
  reg beat_high_reg;

  wire cmd_fire = wr0_cmd_valid && wr0_cmd_ready;
  wire beat_fire = wr0_valid && wr0_ready;
  wire low_fire = beat_fire && !beat_high_reg;
  wire high_fire = beat_fire && beat_high_reg;
  wire [1:0] cmd_tail = cmd_head_reg + cmd_open_reg[1:0];
  wire [1:0] cmd_fill = cmd_head_reg + cmd_full_reg[1:0];
  wire [1:0] pulse = move | resize;

  // record named by a low beat
  wire low_queue = wr0_data[EZ_C_QUEUE];
  wire [3:0] low_seq = wr0_data[EZ_C_INDEX+:4];
  wire [2:0] low_entry = {low_queue, low_seq[1:0]};
  wire [3:0] low_ahead = low_seq - count_reg[low_queue];
  wire [3:0] low_pending = taken_reg[low_queue] - count_reg[low_queue];

  // record of the beat's command, after its low beat
  wire fill_queue = cmd_queue_reg[cmd_fill];
  wire [3:0] fill_seq = cmd_seq_reg[cmd_fill];

  wire [EZ_CPL_W-1:0] low_record = record(low_queue, low_seq, fail_reg[low_entry]);
  wire [EZ_CPL_W-1:0] high_record = record(
      fill_queue, fill_seq, fail_reg[{fill_queue, fill_seq[1:0]}]
  );
  wire [127:0] low_expected = low_record[127:0];
  wire [127:0] high_expected = high_record[255:128];

  // record of the oldest command, at its done
  wire done_queue = cmd_queue_reg[cmd_head_reg];
  wire [3:0] done_seq = cmd_seq_reg[cmd_head_reg];
  wire [2:0] done_entry = {done_queue, done_seq[1:0]};
  wire [3:0] done_ahead = done_seq - count_reg[done_queue];
  wire [3:0] done_pending = taken_reg[done_queue] - count_reg[done_queue];

  always @(*) begin
    if (cmd_open_reg == WRITES) assume (!wr0_cmd_ready);
    if (wr0_done_valid) assume (cmd_full_reg != 3'd0);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      cmd_head_reg  <= 2'd0;
      cmd_open_reg  <= 3'd0;
      cmd_full_reg  <= 3'd0;
      beat_high_reg <= 1'b0;
    end else begin
      for (k = 0; k < WRITES; k = k + 1) cmd_moved_reg[k] <= cmd_moved_reg[k] | pulse;
      if (cmd_fire) begin
        cmd_addr_reg[cmd_tail]  <= wr0_cmd_addr;
        cmd_moved_reg[cmd_tail] <= pulse;
      end
      if (low_fire) begin
        cmd_queue_reg[cmd_fill] <= low_queue;
        cmd_seq_reg[cmd_fill]   <= low_seq;
        cmd_gen_reg[cmd_fill]   <= gen_reg[low_entry] + 3'd1;
      end
      if (beat_fire) beat_high_reg <= !beat_high_reg;
      if (wr0_done_valid) cmd_head_reg <= cmd_head_reg + 2'd1;
      cmd_open_reg <= cmd_open_reg + {2'd0, cmd_fire} - {2'd0, wr0_done_valid};
      cmd_full_reg <= cmd_full_reg + {2'd0, high_fire} - {2'd0, wr0_done_valid};
    end
  end

  wire        done_current = wr0_done_valid && done_ahead < done_pending &&
      cmd_gen_reg[cmd_head_reg] == gen_reg[done_entry];
  wire        done_earlier = wr0_done_valid && done_ahead < done_pending &&
      cmd_gen_reg[cmd_head_reg] != gen_reg[done_entry];
  wire [2:0] take_entry = {take_queue, taken_reg[take_queue][1:0]};

  always @(posedge clk) begin
    if (!aresetn) begin
      for (k = 0; k < TABLE; k = k + 1) begin
        written_reg[k]  <= 1'b0;
        answered_reg[k] <= 1'b0;
        caught_reg[k]   <= 1'b0;
        resized_reg[k]  <= 1'b0;
        dropped_reg[k]  <= 1'b0;
      end
    end else begin
      for (k = 0; k < TABLE; k = k + 1) begin
        if (pulse[k/RECORDS]) stale_reg[k] <= 1'b1;
        if (move[k/RECORDS] && written_reg[k] && !answered_reg[k]) caught_reg[k] <= 1'b1;
        if (resize[k/RECORDS] && written_reg[k] && !answered_reg[k]) resized_reg[k] <= 1'b1;
      end
      if (done_earlier && wr0_done_err) dropped_reg[done_entry] <= 1'b1;
      if (done_current) begin
        answered_reg[done_entry] <= 1'b1;
        err_reg[done_entry] <= wr0_done_err;
      end
      if (low_fire) begin
        if (answered_reg[low_entry] && err_reg[low_entry]) dropped_reg[low_entry] <= 1'b1;
        addr_reg[low_entry] <= cmd_addr_reg[cmd_fill];
        gen_reg[low_entry] <= gen_reg[low_entry] + 3'd1;
        written_reg[low_entry] <= 1'b1;
        answered_reg[low_entry] <= 1'b0;
        stale_reg[low_entry] <= cmd_moved_reg[cmd_fill][low_queue] || pulse[low_queue];
      end
      if (take) begin
        fail_reg[take_entry]     <= take_fail;
        written_reg[take_entry]  <= 1'b0;
        answered_reg[take_entry] <= 1'b0;
        caught_reg[take_entry]   <= 1'b0;
        resized_reg[take_entry]  <= 1'b0;
        dropped_reg[take_entry]  <= 1'b0;
      end
    end
  end

  // EVENTS
  // An event counts the queue's oldest record not yet counted. A done that
  // returns in the same cycle counts as returned.
  wire        event_q = event_queue[0];
  wire [ 3:0] event_seq = count_reg[event_q];
  wire [ 2:0] event_entry = {event_q, event_seq[1:0]};
  wire [ 3:0] event_pending = taken_reg[event_q] - count_reg[event_q];
  wire        event_done_now = done_current && done_entry == event_entry;
  wire        event_answered = answered_reg[event_entry] || event_done_now;
  wire        event_err = event_done_now ? wr0_done_err : err_reg[event_entry];
  wire        event_rewritten = low_fire && low_entry == event_entry;
  wire [39:0] event_slot = base_reg[event_q] + {19'd0, tail_reg[event_q], 5'd0};
  wire        event_written = written_reg[event_entry];
  wire [39:0] event_addr = addr_reg[event_entry];
  wire        event_stale = stale_reg[event_entry];
  wire        event_bad = fail_reg[event_entry] || event_err;
  wire [ 7:0] event_bad_status = event_err ? EZ_ST_BUS_ERR : FAIL_STATUS;
  wire [17:0] event_bad_mb = event_err ? 18'd0 : {13'd0, event_q, event_seq};

  // PROPERTIES
  // Writes
  data_after_command :
  assert property (@(posedge clk) !settled || !beat_fire || cmd_full_reg < cmd_open_reg);
  record_two_beats :
  assert property (@(posedge clk) !settled || !beat_fire ||
      (wr0_last == beat_high_reg && (!wr0_last || wr0_bytes == 5'd16)));
  write_of_a_record_not_counted :
  assert property (@(posedge clk) !settled || !low_fire ||
      (wr0_data[EZ_C_QUEUE+1+:3] == 3'd0 && low_ahead < low_pending));
  write_low_beat :
  assert property (@(posedge clk) !settled || !low_fire || wr0_data == low_expected);
  write_high_beat :
  assert property (@(posedge clk) !settled || !high_fire || wr0_data == high_expected);

  // Takes
  one_take_per_cycle :
  assert property (@(posedge clk) !settled || !(enc_take && dec_take));

  // Events
  event_queue_used :
  assert property (@(posedge clk) !settled || !event_valid || event_queue < QUEUES);
  event_of_a_record :
  assert property (@(posedge clk) !settled || !event_valid || event_pending != 4'd0);
  event_after_response :
  assert property (@(posedge clk) !settled || !event_valid ||
      (event_written && event_answered && !event_rewritten));
  event_at_tail_slot :
  assert property (@(posedge clk) !settled || !event_valid || event_addr == event_slot);
  // A response in the cycle of a move or resize counts before it, in the old ring.
  event_in_current_ring :
  assert property (@(posedge clk) !settled || !event_valid || !event_stale);
  event_result :
  assert property (@(posedge clk) !settled || !event_valid || (event_fail == event_bad &&
      (!event_bad || event_status == event_bad_status)));
  event_error_mb :
  assert property (@(posedge clk) !settled || !event_valid || !event_bad ||
      event_err_mb == event_bad_mb);

  // EAGER RUN
  // With the client always ready, dones within RESPONSE_BOUND cycles and one
  // record at a time, the record is counted within COUNT_BOUND cycles of its
  // take or of the last move or resize of its queue.
  reg [2:0] response_wait_reg;
  reg [4:0] lone_wait_reg;
  wire lone_pending = pending0 != 4'd0 || pending1 != 4'd0;
  wire lone_pulse = (pending0 != 4'd0 && pulse[0]) || (pending1 != 4'd0 && pulse[1]);

  always @(posedge clk) begin
    if (!aresetn || cmd_full_reg == 3'd0 || wr0_done_valid) response_wait_reg <= 3'd0;
    else if (response_wait_reg != 3'd7) response_wait_reg <= response_wait_reg + 3'd1;
    if (!aresetn || !eager || !lone_pending || lone_pulse) lone_wait_reg <= 5'd0;
    else if (lone_wait_reg != 5'd31) lone_wait_reg <= lone_wait_reg + 5'd1;
  end

  always @(*) begin
    if (eager) begin
      assume ((wr0_cmd_ready || cmd_open_reg == WRITES) && wr0_ready &&
              response_wait_reg < RESPONSE_BOUND);
      if (enc_offer || dec_offer) assume (!lone_pending && !(enc_offer && dec_offer));
    end
  end

  lone_record_counted :
  assert property (@(posedge clk) !settled || lone_wait_reg <= COUNT_BOUND);

  // REACH
  wire counted_caught = event_valid && caught_reg[event_entry];
  wire counted_resized = event_valid && resized_reg[event_entry];
  wire counted_dropped = event_valid && dropped_reg[event_entry];

  always @(posedge clk) begin
    if (settled) begin
      cover (counted_caught);
      cover (counted_resized);
      cover (counted_caught && event_fail);
      cover (counted_dropped && !event_fail);
      cover (event_valid && eager);
    end
  end

  wire unused = ^{q_cpl_issue};

endmodule
