// Formal wrapper of one engine's job slot with a pick-order reference of its completions.
module ez_sched_engine_fv #(
    parameter integer DECODE = 0
) (
    input wire        clk,
    input wire        aresetn,
    // picks loaded by the scheduler
    input wire        load_done,
    input wire [ 3:0] load_queue,
    input wire        load_abort,
    input wire        load_stream,
    input wire [ 7:0] load_bad_status,
    input wire        load_live,
    input wire        load_beat_valid,
    input wire [12:0] load_hdr_bits,
    input wire        replace,
    input wire [15:0] q_abort,
    // commands and write dones
    input wire        in_cmd_ready,
    input wire        tail_cmd_ready,
    input wire        out_cmd_ready,
    input wire        out_done_valid,
    input wire        out_done_err,
    // engine
    input wire        job_ready,
    input wire        done_valid,
    input wire [ 7:0] done_status,
    input wire        hold,
    input wire        extra_err,
    input wire        cpl_ready
);

  `include "ez_defs.vh"

  localparam integer QUEUES = 2;
  localparam integer JOBS = 8;  // picks followed by the reference
  localparam integer SERIAL_W = 4;

  wire                look_free;
  wire                ticket_room;
  wire                in_cmd_valid;
  wire [        39:0] in_cmd_addr;
  wire [        31:0] in_cmd_len;
  wire                in_rewind;
  wire                tail_cmd_valid;
  wire [        39:0] tail_cmd_addr;
  wire [        31:0] tail_cmd_len;
  wire                tail_rewind;
  wire                out_cmd_valid;
  wire [        39:0] out_cmd_addr;
  wire                job_valid;
  wire [EZ_JOB_W-1:0] job;
  wire                abort;
  wire                handover;
  wire                cpl_valid;
  wire [EZ_CPL_W-1:0] cpl_data;
  wire                running;
  wire [         3:0] running_queue;
  wire                lookahead;
  wire [         3:0] lookahead_queue;
  wire [        15:0] lookahead_index;
  wire                replaceable;

  // Each pick carries its serial number as its ring index. Only the
  // descriptor row that holds the header length is loaded, with a free
  // length, which decides the header tail read.
  reg  [SERIAL_W-1:0] serial_reg;

  ez_sched_engine #(
      .DECODE(DECODE)
  ) u_dut (
      .clk            (clk),
      .aresetn        (aresetn),
      .load_beat_valid(load_beat_valid),
      .load_beat_row  (2'd1),
      .load_beat_data ({115'd0, load_hdr_bits}),
      .load_done      (load_done),
      .load_queue     (load_queue),
      .load_index     ({{(16 - SERIAL_W) {1'b0}}, serial_reg}),
      .load_abort     (load_abort),
      .load_stream    (load_stream),
      .load_bad_status(load_bad_status),
      .load_live      (load_live),
      .replace        (replace),
      .q_abort        (q_abort),
      .look_free      (look_free),
      .ticket_room    (ticket_room),
      .in_cmd_valid   (in_cmd_valid),
      .in_cmd_ready   (in_cmd_ready),
      .in_cmd_addr    (in_cmd_addr),
      .in_cmd_len     (in_cmd_len),
      .in_rewind      (in_rewind),
      .tail_cmd_valid (tail_cmd_valid),
      .tail_cmd_ready (tail_cmd_ready),
      .tail_cmd_addr  (tail_cmd_addr),
      .tail_cmd_len   (tail_cmd_len),
      .tail_rewind    (tail_rewind),
      .out_cmd_valid  (out_cmd_valid),
      .out_cmd_ready  (out_cmd_ready),
      .out_cmd_addr   (out_cmd_addr),
      .out_done_valid (out_done_valid),
      .out_done_err   (out_done_err),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .abort          (abort),
      .done_valid     (done_valid),
      .done_status    (done_status),
      .done_mb_count  (18'd0),
      .done_err_mb    (18'd0),
      .done_out_bytes (32'd0),
      .done_est       ({EZ_EST_W{1'b0}}),
      .done_bins      (32'd0),
      .done_cycles    (32'd0),
      .hold           (hold),
      .extra_err      (extra_err),
      .handover       (handover),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_data       (cpl_data),
      .running        (running),
      .running_queue  (running_queue),
      .lookahead      (lookahead),
      .lookahead_queue(lookahead_queue),
      .lookahead_index(lookahead_index),
      .replaceable    (replaceable)
  );

  // RESET IN THE FIRST CYCLE
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!aresetn);

  wire settled = started_reg && aresetn;

  // SCHEDULER AND ENGINE RULES
  // A pick is loaded only into a free lookahead slot with ticket room, and a
  // replacement only takes a replaceable job. The engine reports one done per
  // job it took, the encoder holds one job and the decoder two. The write
  // client reports one done per command.
  reg [1:0] held_reg;
  reg [2:0] out_open_reg;

  always @(*) begin
    assume (load_queue < QUEUES);
    assume ((q_abort >> QUEUES) == 16'd0);
    if (load_done) assume (look_free && ticket_room && !replace);
    if (replace) assume (replaceable);
    if (done_valid) assume (held_reg != 2'd0);
    if (DECODE == 0 && held_reg != 2'd0) assume (!job_ready);
    if (held_reg == 2'd2) assume (!job_ready);
    if (out_done_valid) assume (out_open_reg != 3'd0);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      held_reg     <= 2'd0;
      out_open_reg <= 3'd0;
    end else begin
      held_reg <= held_reg + {1'b0, handover} - {1'b0, done_valid};
      out_open_reg <= out_open_reg + {2'd0, out_cmd_valid && out_cmd_ready} - {2'd0, out_done_valid};
    end
  end

  // PICK-ORDER REFERENCE
  // Picks enter in load order and leave with their completion. A replaced
  // pick leaves without one, and a job goes to the engine at most once, the
  // oldest open pick first. A pick is open from its load until its hand-over,
  // unless it failed its checks or its lookahead slot emptied without a
  // hand-over or a replacement, which drops a marked job.
  reg     [SERIAL_W-1:0] order_serial_reg                            [0:15];
  reg     [         3:0] order_queue_reg                             [0:15];
  reg     [         7:0] order_bad_reg                               [0:15];
  reg     [    JOBS-1:0] order_handed_reg;
  reg     [    JOBS-1:0] order_open_reg;
  reg                    look_before_reg;
  reg                    kept_before_reg;  // handed over or replaced
  reg     [SERIAL_W-1:0] look_serial_reg;
  reg     [         3:0] order_count_reg;
  reg                    overflow_reg;

  wire                   cpl_take = cpl_valid && cpl_ready;
  wire    [         7:0] cpl_status = cpl_data[EZ_C_STATUS+:8];
  wire    [         3:0] cpl_queue = cpl_data[EZ_C_QUEUE+:4];
  wire    [        15:0] cpl_index = cpl_data[EZ_C_INDEX+:16];
  wire    [         3:0] job_queue = job[EZ_DESC_W+:4];
  wire    [        15:0] job_index = job[EZ_DESC_W+4+:16];

  // Position of the newest pick, the one a replacement takes back
  wire    [         3:0] newest = order_count_reg - 4'd1;

  // Oldest pick not handed over
  reg     [         3:0] unhanded;
  reg                    unhanded_found;
  integer                k;
  always @(*) begin
    unhanded = 4'd0;
    unhanded_found = 1'b0;
    for (k = JOBS - 1; k >= 0; k = k - 1) begin
      if (k < order_count_reg && order_open_reg[k]) begin
        unhanded = k;
        unhanded_found = 1'b1;
      end
    end
  end

  wire dropped = look_before_reg && !kept_before_reg && !lookahead;

  always @(posedge clk) begin
    if (!aresetn) begin
      look_before_reg <= 1'b0;
      kept_before_reg <= 1'b0;
      look_serial_reg <= {SERIAL_W{1'b0}};
    end else begin
      look_before_reg <= lookahead;
      kept_before_reg <= handover || replace;
      look_serial_reg <= lookahead_index[SERIAL_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      serial_reg       <= {SERIAL_W{1'b0}};
      order_handed_reg <= {JOBS{1'b0}};
      order_open_reg   <= {JOBS{1'b0}};
      order_count_reg  <= 4'd0;
      overflow_reg     <= 1'b0;
    end else begin : update
      reg [3:0] count;
      reg [JOBS-1:0] handed;
      reg [JOBS-1:0] open;
      count  = order_count_reg;
      handed = order_handed_reg;
      open   = order_open_reg;
      if (handover && unhanded_found) begin
        handed[unhanded] = 1'b1;
        open[unhanded]   = 1'b0;
      end
      for (k = 0; k < JOBS; k = k + 1)
      if (dropped && k < count && order_serial_reg[k] == look_serial_reg) open[k] = 1'b0;
      if (cpl_take && count != 4'd0) begin
        for (k = 0; k < JOBS - 1; k = k + 1) begin
          order_serial_reg[k] <= order_serial_reg[k+1];
          order_queue_reg[k]  <= order_queue_reg[k+1];
          order_bad_reg[k]    <= order_bad_reg[k+1];
        end
        handed = {1'b0, handed[JOBS-1:1]};
        open   = {1'b0, open[JOBS-1:1]};
        count  = count - 4'd1;
      end
      if (replace && count != 4'd0) count = count - 4'd1;
      if (load_done) begin
        if (count == JOBS) overflow_reg <= 1'b1;
        order_serial_reg[count] <= serial_reg;
        order_queue_reg[count]  <= load_queue;
        order_bad_reg[count]    <= load_bad_status;
        if (count < JOBS) begin
          handed[count] = 1'b0;
          open[count]   = (load_bad_status == EZ_ST_OK);
        end
        count = count + 4'd1;
        serial_reg <= serial_reg + 1'b1;
      end
      order_handed_reg <= handed;
      order_open_reg   <= open;
      order_count_reg  <= count;
    end
  end

  wire [SERIAL_W-1:0] head_serial = order_serial_reg[0];
  wire [         3:0] head_queue = order_queue_reg[0];
  wire [         7:0] head_bad = order_bad_reg[0];
  wire                head_handed = order_handed_reg[0];
  wire [SERIAL_W-1:0] unhanded_serial = order_serial_reg[unhanded];
  wire [         3:0] unhanded_queue = order_queue_reg[unhanded];
  wire [         7:0] unhanded_bad = order_bad_reg[unhanded];
  wire [SERIAL_W-1:0] newest_serial = order_serial_reg[newest];
  wire                newest_open = order_open_reg[newest];

  cpl_of_a_pick :
  assert property (@(posedge clk) !settled || !cpl_valid || order_count_reg != 4'd0);
  cpl_in_pick_order :
  assert property (@(posedge clk) !settled || !cpl_valid || order_count_reg == 4'd0 ||
      (cpl_index == {{(16 - SERIAL_W) {1'b0}}, head_serial} && cpl_queue == head_queue));
  cpl_status_of_unrun_job :
  assert property (@(posedge clk) !settled || !cpl_valid || order_count_reg == 4'd0 ||
      head_handed || cpl_status == ((head_bad != EZ_ST_OK) ? head_bad : EZ_ST_ABORTED));
  job_handed_once_in_order :
  assert property (@(posedge clk) !settled || !handover || (unhanded_found &&
      job_index == {{(16 - SERIAL_W) {1'b0}}, unhanded_serial} && job_queue == unhanded_queue &&
      unhanded_bad == EZ_ST_OK));
  replace_takes_newest :
  assert property (@(posedge clk) !settled || !replace || (order_count_reg != 4'd0 &&
      newest_open && lookahead_index == {{(16 - SERIAL_W) {1'b0}}, newest_serial}));
  reference_holds_every_pick :
  assert property (@(posedge clk) !settled || !overflow_reg);

  // OFFER BOUND
  // An idle engine with a lookahead job is offered it within two cycles,
  // while the command ports take commands, the header stream is free and
  // fewer than four run jobs await their completion.
  reg [2:0] wait_reg;
  reg [3:0] run_pending;

  always @(*) begin
    run_pending = 4'd0;
    for (k = 0; k < JOBS; k = k + 1)
    if (k < order_count_reg && order_handed_reg[k]) run_pending = run_pending + 4'd1;
  end

  wire cooperative = !hold && !(in_cmd_valid && !in_cmd_ready) &&
      !(tail_cmd_valid && !tail_cmd_ready) &&
      !(out_cmd_valid && !out_cmd_ready) && run_pending < 4'd4;

  always @(posedge clk) begin
    if (!aresetn || !lookahead || held_reg != 2'd0 || job_valid || !cooperative) wait_reg <= 3'd0;
    else if (wait_reg != 3'd7) wait_reg <= wait_reg + 3'd1;
  end

  offer_wait_bound :
  assert property (@(posedge clk) !settled || wait_reg <= 3'd2);

  // A DRAM-fed job marked aborted before its offer has made no read, so it
  // is dropped. Only a stream job is offered with its abort bit.
  aborted_offer_is_stream :
  assert property (@(posedge clk) !settled || !job_valid || !job[EZ_J_ABORT] || job[EZ_J_STREAM]);

  // REACH
  reg replaced_seen_reg;
  reg aborted_seen_reg;
  reg pulse_seen_reg;  // a running job was aborted
  reg tail_seen_reg;  // a header tail read was issued

  always @(posedge clk) begin
    if (!aresetn) begin
      replaced_seen_reg <= 1'b0;
      aborted_seen_reg  <= 1'b0;
      pulse_seen_reg    <= 1'b0;
      tail_seen_reg     <= 1'b0;
    end else begin
      if (tail_cmd_valid && tail_cmd_ready) tail_seen_reg <= 1'b1;
      if (abort) pulse_seen_reg <= 1'b1;
      if (replace) replaced_seen_reg <= 1'b1;
      if (cpl_take && cpl_status == EZ_ST_ABORTED && !head_handed) aborted_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (settled) begin
      cover (cpl_take && head_handed && cpl_status == EZ_ST_OK);
      cover (cpl_take && head_handed && replaced_seen_reg);
      cover (cpl_take && !head_handed && cpl_status == EZ_ST_ABORTED);
      cover (cpl_take && head_handed && aborted_seen_reg);
      cover (cpl_take && head_bad != EZ_ST_OK);
      cover (cpl_take && head_handed && pulse_seen_reg);
      if (DECODE == 0) cover (cpl_take && head_handed && tail_seen_reg);
    end
  end

  // Commands, the abort pulse and status are checked by the unit's checker.
  wire unused_out = ^{in_cmd_addr, in_cmd_len, in_rewind, tail_cmd_addr, tail_cmd_len, tail_rewind,
      out_cmd_addr, running, running_queue, lookahead_queue};

endmodule
