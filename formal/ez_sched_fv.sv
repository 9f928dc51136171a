// Formal wrapper of the whole scheduler with two queues, a host, memory and both engines.
module ez_sched_fv #(
    parameter integer LATENCY = 2,  // longest wait for any memory or engine handshake
    parameter integer READY_AGE = 24,  // cycles a live job is ready before the ask
    parameter integer START_BOUND = 6,  // cycles from the ask to the live job's hand-over
    parameter integer CPL_BOUND = 24  // cycles from an engine done to its completion record
) (
    input wire         clk,
    input wire         aresetn,
    // host writes
    input wire         host_valid,
    input wire         host_queue,
    input wire [  1:0] host_kind,
    input wire [  1:0] host_step,
    input wire         host_enable,
    input wire         host_decode,
    input wire         host_batch,
    input wire [  1:0] host_weight,
    input wire         host_abort,
    // memory
    input wire         rd0_cmd_ready,
    input wire         rd0_valid,
    input wire [127:0] rd0_data,
    input wire         rd0_last,
    input wire         rd0_err,
    input wire         rd1_cmd_ready,
    input wire         rd2_cmd_ready,
    input wire         wr0_cmd_ready,
    input wire         wr0_ready,
    input wire         wr0_done_valid,
    input wire         wr0_done_err,
    input wire         wr1_cmd_ready,
    input wire         wr1_done_valid,
    input wire         wr1_done_err,
    input wire         wr2_cmd_ready,
    input wire         wr2_done_valid,
    input wire         wr2_done_err,
    // engines
    input wire         enc_job_ready,
    input wire         enc_done_valid,
    input wire [  7:0] enc_done_status,
    input wire         dec_job_ready,
    input wire         dec_done_valid,
    input wire [  7:0] dec_done_status,
    input wire         enc_hdr_ready
);

  `include "ez_defs.vh"

  localparam integer QUEUES = 2;
  localparam [3:0] DESC_LOG2 = `EZ_FV_DESC_LOG2;
  localparam [3:0] CPL_LOG2 = `EZ_FV_CPL_LOG2;
  localparam [3:0] DESC_SIZE = 4'd1 << DESC_LOG2;
  localparam [3:0] CPL_SIZE = 4'd1 << CPL_LOG2;
  localparam [3:0] DESC_MASK = DESC_SIZE - 4'd1;
  localparam [3:0] CPL_MASK = CPL_SIZE - 4'd1;
  localparam [1:0] KIND_CFG = 2'd0;
  localparam [1:0] KIND_TAIL = 2'd1;
  localparam [1:0] KIND_HEAD = 2'd2;

  // SCHEDULER
  wire [        11:0] s_axil_awaddr;
  wire [        31:0] s_axil_wdata;
  wire                rd0_cmd_valid;
  wire [        39:0] rd0_cmd_addr;
  wire [        31:0] rd0_cmd_len;
  wire                rd0_ready;
  wire                rd0_flush;
  wire                rd1_cmd_valid;
  wire [        39:0] rd1_cmd_addr;
  wire [        31:0] rd1_cmd_len;
  wire                rd1_rewind;
  wire                rd2_cmd_valid;
  wire [        39:0] rd2_cmd_addr;
  wire [        31:0] rd2_cmd_len;
  wire                rd2_rewind;
  wire                rd3_cmd_valid;
  wire [        39:0] rd3_cmd_addr;
  wire [        31:0] rd3_cmd_len;
  wire                rd3_rewind;
  wire                rd3_ready;
  wire                rd3_flush;
  wire                wr0_cmd_valid;
  wire [        39:0] wr0_cmd_addr;
  wire                wr0_valid;
  wire [       127:0] wr0_data;
  wire                wr0_last;
  wire [         4:0] wr0_bytes;
  wire                wr1_cmd_valid;
  wire [        39:0] wr1_cmd_addr;
  wire                wr2_cmd_valid;
  wire [        39:0] wr2_cmd_addr;
  wire                enc_job_valid;
  wire [EZ_JOB_W-1:0] enc_job;
  wire                enc_look_valid;
  wire                enc_abort;
  wire                dec_job_valid;
  wire [EZ_JOB_W-1:0] dec_job;
  wire                dec_abort;
  wire                enc_hdr_valid;
  wire [       127:0] enc_hdr_data;
  wire                enc_hdr_last;
  wire [        15:0] sx_q_enabled;
  wire [        15:0] sx_purge;
  wire                sx_purge_keep;

  ez_sched u_dut (
      .clk               (clk),
      .aresetn           (aresetn),
      .port_resetn       (aresetn),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (3'd0),
      .s_axil_awvalid    (host_valid),
      .s_axil_awready    (),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (4'hf),
      .s_axil_wvalid     (host_valid),
      .s_axil_wready     (),
      .s_axil_bresp      (),
      .s_axil_bvalid     (),
      .s_axil_bready     (1'b1),
      .s_axil_araddr     (12'd0),
      .s_axil_arprot     (3'd0),
      .s_axil_arvalid    (1'b0),
      .s_axil_arready    (),
      .s_axil_rdata      (),
      .s_axil_rresp      (),
      .s_axil_rvalid     (),
      .s_axil_rready     (1'b1),
      .irq               (),
      .rd0_cmd_valid     (rd0_cmd_valid),
      .rd0_cmd_ready     (rd0_cmd_ready),
      .rd0_cmd_addr      (rd0_cmd_addr),
      .rd0_cmd_len       (rd0_cmd_len),
      .rd0_valid         (rd0_valid),
      .rd0_ready         (rd0_ready),
      .rd0_data          (rd0_data),
      .rd0_last          (rd0_last),
      .rd0_bytes         (5'd16),
      .rd0_err           (rd0_err),
      .rd0_flush         (rd0_flush),
      .rd1_cmd_valid     (rd1_cmd_valid),
      .rd1_cmd_ready     (rd1_cmd_ready),
      .rd1_cmd_addr      (rd1_cmd_addr),
      .rd1_cmd_len       (rd1_cmd_len),
      .rd1_rewind        (rd1_rewind),
      .rd2_cmd_valid     (rd2_cmd_valid),
      .rd2_cmd_ready     (rd2_cmd_ready),
      .rd2_cmd_addr      (rd2_cmd_addr),
      .rd2_cmd_len       (rd2_cmd_len),
      .rd2_rewind        (rd2_rewind),
      .rd3_cmd_valid     (rd3_cmd_valid),
      .rd3_cmd_ready     (1'b0),
      .rd3_cmd_addr      (rd3_cmd_addr),
      .rd3_cmd_len       (rd3_cmd_len),
      .rd3_rewind        (rd3_rewind),
      .rd3_valid         (1'b0),
      .rd3_ready         (rd3_ready),
      .rd3_data          (128'd0),
      .rd3_last          (1'b0),
      .rd3_bytes         (5'd0),
      .rd3_err           (1'b0),
      .rd3_flush         (rd3_flush),
      .wr0_cmd_valid     (wr0_cmd_valid),
      .wr0_cmd_ready     (wr0_cmd_ready),
      .wr0_cmd_addr      (wr0_cmd_addr),
      .wr0_valid         (wr0_valid),
      .wr0_ready         (wr0_ready),
      .wr0_data          (wr0_data),
      .wr0_last          (wr0_last),
      .wr0_bytes         (wr0_bytes),
      .wr0_done_valid    (wr0_done_valid),
      .wr0_done_err      (wr0_done_err),
      .wr0_done_bytes    (32'd32),
      .wr1_cmd_valid     (wr1_cmd_valid),
      .wr1_cmd_ready     (wr1_cmd_ready),
      .wr1_cmd_addr      (wr1_cmd_addr),
      .wr1_done_valid    (wr1_done_valid),
      .wr1_done_err      (wr1_done_err),
      .wr1_done_bytes    (32'd0),
      .wr2_cmd_valid     (wr2_cmd_valid),
      .wr2_cmd_ready     (wr2_cmd_ready),
      .wr2_cmd_addr      (wr2_cmd_addr),
      .wr2_done_valid    (wr2_done_valid),
      .wr2_done_err      (wr2_done_err),
      .wr2_done_bytes    (32'd0),
      .enc_job_valid     (enc_job_valid),
      .enc_job_ready     (enc_job_ready),
      .enc_job           (enc_job),
      .enc_look_valid    (enc_look_valid),
      .enc_abort         (enc_abort),
      .enc_done_valid    (enc_done_valid),
      .enc_done_status   (enc_done_status),
      .enc_done_mb_count (18'd0),
      .enc_done_err_mb   (18'd0),
      .enc_done_out_bytes(32'd0),
      .enc_done_est      ({EZ_EST_W{1'b0}}),
      .enc_done_bins     (32'd0),
      .enc_done_cycles   (32'd0),
      .dec_job_valid     (dec_job_valid),
      .dec_job_ready     (dec_job_ready),
      .dec_job           (dec_job),
      .dec_abort         (dec_abort),
      .dec_done_valid    (dec_done_valid),
      .dec_done_status   (dec_done_status),
      .dec_done_mb_count (18'd0),
      .dec_done_err_mb   (18'd0),
      .dec_done_out_bytes(32'd0),
      .dec_done_est      ({EZ_EST_W{1'b0}}),
      .dec_done_bins     (32'd0),
      .dec_done_cycles   (32'd0),
      .enc_hdr_valid     (enc_hdr_valid),
      .enc_hdr_ready     (enc_hdr_ready),
      .enc_hdr_data      (enc_hdr_data),
      .enc_hdr_last      (enc_hdr_last),
      .sx_head_valid     (1'b0),
      .sx_head_tid       (4'd0),
      .sx_q_enabled      (sx_q_enabled),
      .sx_purge          (sx_purge),
      .sx_purge_keep     (sx_purge_keep),
      .sx_drop_inc       (16'd0)
  );

  // RESET IN THE FIRST CYCLE ONLY
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) assume (aresetn == started_reg);

  wire settled = started_reg;

  // HOST
  // The host posts a descriptor only into a slot whose completion has been
  // written, and moves CPL_HEAD only over completions whose write response
  // has returned (as read from CPL_TAIL). Counts are kept unwrapped modulo 16.
  reg [3:0] tail_count_reg[0:QUEUES-1];
  reg [3:0] head_count_reg[0:QUEUES-1];
  reg [3:0] cpl_count_reg[0:QUEUES-1];
  reg [3:0] event_count_reg[0:QUEUES-1];

  wire [3:0] host_tail = tail_count_reg[host_queue] + {2'd0, host_step};
  wire [3:0] host_head = head_count_reg[host_queue] + {2'd0, host_step};
  wire [3:0] host_open = host_tail - cpl_count_reg[host_queue];
  wire [3:0] host_read = event_count_reg[host_queue] - head_count_reg[host_queue];

  assign s_axil_awaddr = {2'b00, 4'd4 + {3'd0, host_queue}, 6'd0} +
      ((host_kind == KIND_TAIL) ? {6'd0, EZ_QREG_DESC_TAIL} :
       (host_kind == KIND_HEAD) ? {6'd0, EZ_QREG_CPL_HEAD} : {6'd0, EZ_QREG_CFG});
  assign s_axil_wdata = (host_kind == KIND_TAIL) ? {28'd0, host_tail & DESC_MASK} :
      (host_kind == KIND_HEAD) ? {28'd0, host_head & CPL_MASK} :
      {host_abort, 19'd0, 2'd0, host_weight, 5'd0, host_batch, host_decode, host_enable};

  always @(*) begin
    if (host_valid) begin
      assume (host_kind != 2'd3);
      if (host_kind == KIND_TAIL) assume (host_open <= DESC_SIZE - 4'd1);
      if (host_kind == KIND_HEAD) assume ({2'd0, host_step} <= host_read);
    end
  end

  integer q;
  always @(posedge clk) begin
    if (!aresetn) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        tail_count_reg[q]  <= 4'd0;
        head_count_reg[q]  <= 4'd0;
        event_count_reg[q] <= 4'd0;
      end
    end else begin
      if (host_valid && host_kind == KIND_TAIL) tail_count_reg[host_queue] <= host_tail;
      if (host_valid && host_kind == KIND_HEAD) head_count_reg[host_queue] <= host_head;
      if (u_dut.cpl_event_valid && u_dut.cpl_event_queue < QUEUES)
        event_count_reg[u_dut.cpl_event_queue[0]] <= event_count_reg[u_dut.cpl_event_queue[0]] +
            4'd1;
    end
  end

  // MEMORY
  // Head cache reads answer in command order with the command's beat count.
  // Header tails are not read (every header fits the cached 1,024 bits), and
  // nothing is on s_axis.
  reg  [3:0] rd0_beats_reg                                   [0:1];
  reg  [1:0] rd0_open_reg;
  reg  [3:0] rd0_beat_reg;
  wire       rd0_cmd_fire = rd0_cmd_valid && rd0_cmd_ready;
  wire       rd0_fire = rd0_valid && rd0_ready;
  wire [3:0] rd0_cmd_beats = 4'((rd0_cmd_len + 32'd15) >> 4);

  always @(*) begin
    assume (!rd3_cmd_valid);
    if (rd0_valid) assume (rd0_open_reg != 2'd0);
    if (rd0_fire) assume (rd0_last == (rd0_beat_reg + 4'd1 == rd0_beats_reg[0]));
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      rd0_open_reg <= 2'd0;
      rd0_beat_reg <= 4'd0;
    end else begin
      if (rd0_fire) rd0_beat_reg <= rd0_last ? 4'd0 : rd0_beat_reg + 4'd1;
      if (rd0_fire && rd0_last) rd0_beats_reg[0] <= rd0_beats_reg[1];
      if (rd0_cmd_fire) rd0_beats_reg[rd0_open_reg-{1'b0, rd0_fire&&rd0_last}] <= rd0_cmd_beats;
      rd0_open_reg <= rd0_open_reg + {1'b0, rd0_cmd_fire} - {1'b0, rd0_fire && rd0_last};
    end
  end

  // Write responses, one per command or completion record
  reg [2:0] wr0_open_reg;
  reg [2:0] wr1_open_reg;
  reg [2:0] wr2_open_reg;

  always @(*) begin
    if (wr0_done_valid) assume (wr0_open_reg != 3'd0);
    if (wr1_done_valid) assume (wr1_open_reg != 3'd0);
    if (wr2_done_valid) assume (wr2_open_reg != 3'd0);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      wr0_open_reg <= 3'd0;
      wr1_open_reg <= 3'd0;
      wr2_open_reg <= 3'd0;
    end else begin
      wr0_open_reg <= wr0_open_reg + {2'd0, wr0_valid && wr0_ready && wr0_last} -
          {2'd0, wr0_done_valid};
      wr1_open_reg <= wr1_open_reg + {2'd0, wr1_cmd_valid && wr1_cmd_ready} -
          {2'd0, wr1_done_valid};
      wr2_open_reg <= wr2_open_reg + {2'd0, wr2_cmd_valid && wr2_cmd_ready} -
          {2'd0, wr2_done_valid};
    end
  end

  // ENGINES
  // The encoder holds one job and the decoder two, and each reports one done
  // per job in hand-over order. The encoder reads its whole header before it
  // can finish the slice.
  wire       enc_handover = enc_job_valid && enc_job_ready;
  wire       dec_handover = dec_job_valid && dec_job_ready;
  wire [3:0] enc_job_queue = enc_job[EZ_J_QUEUE+:4];
  wire [3:0] dec_job_queue = dec_job[EZ_J_QUEUE+:4];
  wire [3:0] enc_job_index = enc_job[EZ_J_INDEX+:4];
  wire [3:0] dec_job_index = dec_job[EZ_J_INDEX+:4];
  reg  [1:0] enc_held_reg;
  reg  [1:0] dec_held_reg;
  reg  [4:0] enc_hold_key_reg;
  reg  [4:0] dec_hold_key_reg                              [0:1];

  always @(*) begin
    if (enc_held_reg != 2'd0) assume (!enc_job_ready);
    if (dec_held_reg == 2'd2) assume (!dec_job_ready);
    if (enc_done_valid) assume (enc_held_reg != 2'd0 && !u_dut.hdr_busy);
    if (dec_done_valid) assume (dec_held_reg != 2'd0);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_held_reg <= 2'd0;
      dec_held_reg <= 2'd0;
    end else begin
      enc_held_reg <= enc_held_reg + {1'b0, enc_handover} - {1'b0, enc_done_valid};
      dec_held_reg <= dec_held_reg + {1'b0, dec_handover} - {1'b0, dec_done_valid};
      if (enc_handover) enc_hold_key_reg <= {enc_job_queue[0], enc_job_index};
      if (dec_done_valid) dec_hold_key_reg[0] <= dec_hold_key_reg[1];
      if (dec_handover)
        dec_hold_key_reg[dec_held_reg-{1'b0, dec_done_valid}] <= {dec_job_queue[0], dec_job_index};
    end
  end

  // BOUNDED LATENCY
  // Every command, beat and response that memory, the engines' job ports
  // and the header port owe comes within LATENCY cycles. Engine dones are
  // free, because a slice takes any time.
  wire [9:0] owed = {
    rd0_cmd_valid && !rd0_cmd_ready,
    rd0_open_reg != 2'd0 && rd0_ready && !rd0_valid,
    rd1_cmd_valid && !rd1_cmd_ready,
    rd2_cmd_valid && !rd2_cmd_ready,
    (wr0_cmd_valid && !wr0_cmd_ready) || (wr0_valid && !wr0_ready),
    wr0_open_reg != 3'd0 && !wr0_done_valid,
    (wr1_cmd_valid && !wr1_cmd_ready) || (wr1_open_reg != 3'd0 && !wr1_done_valid),
    (wr2_cmd_valid && !wr2_cmd_ready) || (wr2_open_reg != 3'd0 && !wr2_done_valid),
    (enc_job_valid && enc_held_reg == 2'd0 && !enc_job_ready) || (enc_hdr_valid && !enc_hdr_ready),
    dec_job_valid && dec_held_reg == 2'd0 && !dec_job_ready
  };
  genvar o;
  generate
    for (o = 0; o < 10; o = o + 1) begin : g_owed
      reg [3:0] wait_reg;
      always @(posedge clk) begin
        if (!aresetn || !owed[o]) wait_reg <= 4'd0;
        else wait_reg <= wait_reg + 4'd1;
      end
      always @(*) assume (wait_reg < LATENCY);
    end
  endgenerate

  // COMPLETION RECORDS
  // A record goes out as a command and two beats. Its queue, index and
  // status are in the low beat.
  reg  [39:0] cpl_addr_reg;
  wire        cpl_low = wr0_valid && wr0_ready && !wr0_last;
  wire [ 3:0] cpl_queue = wr0_data[EZ_C_QUEUE+:4];
  wire [15:0] cpl_index = wr0_data[EZ_C_INDEX+:16];
  wire        cpl_q = cpl_queue[0];
  wire [ 3:0] cpl_expected = cpl_count_reg[cpl_q] & DESC_MASK;
  wire [ 3:0] cpl_slot = cpl_count_reg[cpl_q] & CPL_MASK;
  wire [39:0] cpl_slot_addr = {27'd1, cpl_q, 12'h000} + {31'd0, cpl_slot, 5'd0};
  wire [ 3:0] cpl_unread = cpl_count_reg[cpl_q] - head_count_reg[cpl_q];
  wire [ 3:0] cpl_posted = tail_count_reg[cpl_q] - cpl_count_reg[cpl_q];

  always @(posedge clk) if (wr0_cmd_valid && wr0_cmd_ready) cpl_addr_reg <= wr0_cmd_addr;

  // JOB TABLE
  // Each ring slot of each queue is marked when its job is handed over and
  // when its engine reports the job done. The record clears both.
  reg [DESC_SIZE-1:0] handed_reg[0:QUEUES-1];
  reg [DESC_SIZE-1:0] finished_reg[0:QUEUES-1];
  reg [DESC_SIZE-1:0] enc_owns_reg[0:QUEUES-1];
  reg [DESC_SIZE-1:0] dec_owns_reg[0:QUEUES-1];
  reg [4:0] finish_wait_reg[0:QUEUES-1][0:DESC_SIZE-1];

  wire enc_key_q = enc_hold_key_reg[4];
  wire [3:0] enc_key_i = enc_hold_key_reg[3:0];
  wire dec_key_q = dec_hold_key_reg[0][4];
  wire [3:0] dec_key_i = dec_hold_key_reg[0][3:0];

  integer s;
  always @(posedge clk) begin
    if (!aresetn) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        cpl_count_reg[q] <= 4'd0;
        handed_reg[q]    <= {DESC_SIZE{1'b0}};
        finished_reg[q]  <= {DESC_SIZE{1'b0}};
        enc_owns_reg[q]  <= {DESC_SIZE{1'b0}};
        dec_owns_reg[q]  <= {DESC_SIZE{1'b0}};
        for (s = 0; s < DESC_SIZE; s = s + 1) finish_wait_reg[q][s] <= 5'd0;
      end
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        for (s = 0; s < DESC_SIZE; s = s + 1) begin
          if (finished_reg[q][s] && finish_wait_reg[q][s] != 5'd31)
            finish_wait_reg[q][s] <= finish_wait_reg[q][s] + 5'd1;
          if (!finished_reg[q][s]) finish_wait_reg[q][s] <= 5'd0;
        end
      end
      if (enc_done_valid) begin
        finished_reg[enc_key_q][enc_key_i[DESC_LOG2-1:0]] <= 1'b1;
        enc_owns_reg[enc_key_q][enc_key_i[DESC_LOG2-1:0]] <= 1'b0;
      end
      if (dec_done_valid) begin
        finished_reg[dec_key_q][dec_key_i[DESC_LOG2-1:0]] <= 1'b1;
        dec_owns_reg[dec_key_q][dec_key_i[DESC_LOG2-1:0]] <= 1'b0;
      end
      if (enc_handover) begin
        handed_reg[enc_job_queue[0]][enc_job_index[DESC_LOG2-1:0]]   <= 1'b1;
        enc_owns_reg[enc_job_queue[0]][enc_job_index[DESC_LOG2-1:0]] <= 1'b1;
      end
      if (dec_handover) begin
        handed_reg[dec_job_queue[0]][dec_job_index[DESC_LOG2-1:0]]   <= 1'b1;
        dec_owns_reg[dec_job_queue[0]][dec_job_index[DESC_LOG2-1:0]] <= 1'b1;
      end
      if (cpl_low) begin
        cpl_count_reg[cpl_q] <= cpl_count_reg[cpl_q] + 4'd1;
        handed_reg[cpl_q][cpl_index[DESC_LOG2-1:0]] <= 1'b0;
        finished_reg[cpl_q][cpl_index[DESC_LOG2-1:0]] <= 1'b0;
      end
    end
  end

  wire cpl_handed = handed_reg[cpl_q][cpl_index[DESC_LOG2-1:0]];
  wire cpl_finished = finished_reg[cpl_q][cpl_index[DESC_LOG2-1:0]];

  // Hand-overs
  wire enc_q = enc_job_queue[0];
  wire dec_q = dec_job_queue[0];
  wire [3:0] enc_ahead = (enc_job_index - cpl_count_reg[enc_q]) & DESC_MASK;
  wire [3:0] dec_ahead = (dec_job_index - cpl_count_reg[dec_q]) & DESC_MASK;
  wire [3:0] enc_posted = tail_count_reg[enc_q] - cpl_count_reg[enc_q];
  wire [3:0] dec_posted = tail_count_reg[dec_q] - cpl_count_reg[dec_q];
  wire enc_owned = enc_owns_reg[enc_q][enc_job_index[DESC_LOG2-1:0]] ||
      dec_owns_reg[enc_q][enc_job_index[DESC_LOG2-1:0]];
  wire dec_owned = enc_owns_reg[dec_q][dec_job_index[DESC_LOG2-1:0]] ||
      dec_owns_reg[dec_q][dec_job_index[DESC_LOG2-1:0]];
  wire enc_rehanded = handed_reg[enc_q][enc_job_index[DESC_LOG2-1:0]];
  wire dec_rehanded = handed_reg[dec_q][dec_job_index[DESC_LOG2-1:0]];
  wire both_same = enc_handover && dec_handover && enc_q == dec_q && enc_job_index == dec_job_index;

  // RING ORDER
  // Completions of each queue in ring order, into the next completion
  // slot, never into a full ring and only for posted descriptors
  always @(posedge clk) begin
    if (settled && cpl_low) begin
      cpl_queue_used : assert (cpl_queue < QUEUES);
      cpl_ring_order : assert (cpl_index == {12'd0, cpl_expected});
      cpl_posted_only : assert (cpl_posted != 4'd0 && cpl_posted <= DESC_MASK);
      cpl_ring_slot : assert (cpl_addr_reg == cpl_slot_addr);
      cpl_ring_room : assert (cpl_unread < CPL_MASK);
    end
  end

  // ONE COMPLETION PER JOB
  // A job handed over completes once, after its engine's done, and a
  // finished job is recorded within CPL_BOUND cycles
  reg late;
  always @(*) begin
    late = 1'b0;
    for (q = 0; q < QUEUES; q = q + 1)
    for (s = 0; s < DESC_SIZE; s = s + 1) if (finish_wait_reg[q][s] > CPL_BOUND) late = 1'b1;
  end

  always @(posedge clk) begin
    if (settled) begin
      if (cpl_low) cpl_after_done : assert (!cpl_handed || cpl_finished);
      if (enc_handover) enc_job_not_completed : assert (enc_ahead < enc_posted && !enc_rehanded);
      if (dec_handover) dec_job_not_completed : assert (dec_ahead < dec_posted && !dec_rehanded);
      cpl_within_bound : assert (!late);
    end
  end

  // ONE OWNER PER JOB
  always @(posedge clk) begin
    if (settled) begin
      if (enc_handover) enc_job_unowned : assert (enc_job_queue < QUEUES && !enc_owned);
      if (dec_handover) dec_job_unowned : assert (dec_job_queue < QUEUES && !dec_owned);
      handovers_distinct : assert (!both_same);
    end
  end

  // KEPT PICKS
  // An engine's lookahead job is always its last pick. A pick whose queue has
  // been disabled since, or is disabled in this cycle, is kept.
  reg  [3:0] enc_pick_queue_reg;
  reg  [3:0] dec_pick_queue_reg;
  reg        enc_pick_disabled_reg;
  reg        dec_pick_disabled_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_pick_queue_reg    <= 4'd0;
      dec_pick_queue_reg    <= 4'd0;
      enc_pick_disabled_reg <= 1'b0;
      dec_pick_disabled_reg <= 1'b0;
    end else begin
      if (u_dut.enc_take) begin
        enc_pick_queue_reg    <= u_dut.pick_queue;
        enc_pick_disabled_reg <= u_dut.q_disable[u_dut.pick_queue];
      end else if (u_dut.q_disable[enc_pick_queue_reg]) begin
        enc_pick_disabled_reg <= 1'b1;
      end
      if (u_dut.dec_take) begin
        dec_pick_queue_reg    <= u_dut.pick_queue;
        dec_pick_disabled_reg <= u_dut.q_disable[u_dut.pick_queue];
      end else if (u_dut.q_disable[dec_pick_queue_reg]) begin
        dec_pick_disabled_reg <= 1'b1;
      end
    end
  end

  wire enc_kept = enc_pick_disabled_reg || u_dut.q_disable[enc_pick_queue_reg];
  wire dec_kept = dec_pick_disabled_reg || u_dut.q_disable[dec_pick_queue_reg];

  // LIVE START BOUND
  // A live job that was ready (its queue eligible with its head descriptor
  // cached, or itself the lookahead job) for READY_AGE cycles when the
  // engine asks is the next job handed over, within START_BOUND cycles. A
  // batch lookahead job whose slot the host has posted over or whose queue
  // was disabled since its pick is not replaced, and a disable or an abort
  // can take the live job away, so the check is dropped in those cases. The
  // age counts up to the cycle before, so the job must still be ready at the
  // ask.
  // The job handed over must be the engine's last pick, taken as live. Its
  // class is the one its queue had in the pick's cycle, not the queue's batch
  // bit, because the packet at the head of the stream can compete as live
  // for a batch queue.
  reg enc_pick_live_reg;
  reg dec_pick_live_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_pick_live_reg <= 1'b0;
      dec_pick_live_reg <= 1'b0;
    end else begin
      if (u_dut.enc_take) enc_pick_live_reg <= u_dut.live_enc[u_dut.pick_queue];
      if (u_dut.dec_take) dec_pick_live_reg <= u_dut.live_dec[u_dut.pick_queue];
    end
  end

  wire enc_live_ready = |(u_dut.elig_enc & u_dut.live_enc & u_dut.q_cached) ||
      (u_dut.enc_lookahead && u_dut.u_enc.look_live_reg);
  wire dec_live_ready = |(u_dut.elig_dec & u_dut.live_dec & u_dut.q_cached) ||
      (u_dut.dec_lookahead && u_dut.u_dec.look_live_reg);
  wire enc_look_posted_over = u_dut.enc_lookahead && !u_dut.u_enc.look_live_reg &&
      (u_dut.u_queues.enc_look_tail == u_dut.enc_lookahead_index);
  wire dec_look_posted_over = u_dut.dec_lookahead && !u_dut.u_dec.look_live_reg &&
      (u_dut.u_queues.dec_look_tail == u_dut.dec_lookahead_index);
  wire enc_look_kept = u_dut.enc_lookahead && !u_dut.u_enc.look_live_reg && enc_kept;
  wire dec_look_kept = u_dut.dec_lookahead && !u_dut.u_dec.look_live_reg && dec_kept;
  wire enc_ask = enc_done_valid && enc_held_reg == 2'd1;
  wire dec_ask = dec_job_ready && dec_held_reg == 2'd1 && !dec_job_valid;
  wire lost = |u_dut.q_disable;

  reg [4:0] enc_age_reg;
  reg [4:0] dec_age_reg;
  reg enc_due_reg;
  reg dec_due_reg;
  reg [3:0] enc_due_wait_reg;
  reg [3:0] dec_due_wait_reg;

  always @(posedge clk) begin
    if (!aresetn || !enc_live_ready || enc_look_posted_over || enc_look_kept)
      enc_age_reg <= 5'd0;
    else if (enc_age_reg != 5'd31) enc_age_reg <= enc_age_reg + 5'd1;
    if (!aresetn || !dec_live_ready || dec_look_posted_over || dec_look_kept)
      dec_age_reg <= 5'd0;
    else if (dec_age_reg != 5'd31) dec_age_reg <= dec_age_reg + 5'd1;
  end

  always @(posedge clk) begin
    if (!aresetn || lost || enc_handover) enc_due_reg <= 1'b0;
    else if (enc_ask && enc_age_reg >= READY_AGE && enc_live_ready) enc_due_reg <= 1'b1;
    if (!aresetn || lost || dec_handover) dec_due_reg <= 1'b0;
    else if (dec_ask && dec_age_reg >= READY_AGE && dec_live_ready) dec_due_reg <= 1'b1;
    if (!aresetn || !enc_due_reg) enc_due_wait_reg <= 4'd0;
    else if (enc_due_wait_reg != 4'd15) enc_due_wait_reg <= enc_due_wait_reg + 4'd1;
    if (!aresetn || !dec_due_reg) dec_due_wait_reg <= 4'd0;
    else if (dec_due_wait_reg != 4'd15) dec_due_wait_reg <= dec_due_wait_reg + 4'd1;
  end

  always @(posedge clk) begin
    if (settled) begin
      if (enc_due_reg && enc_handover)
        enc_live_next :
        assert (enc_pick_live_reg && enc_job_queue == enc_pick_queue_reg && !lost);
      if (dec_due_reg && dec_handover)
        dec_live_next :
        assert (dec_pick_live_reg && dec_job_queue == dec_pick_queue_reg && !lost);
      enc_live_in_time : assert (enc_due_wait_reg <= START_BOUND);
      dec_live_in_time : assert (dec_due_wait_reg <= START_BOUND);
    end
  end

  // REACH
  reg [1:0] cpl_seen_reg;
  always @(posedge clk) begin
    if (!aresetn) cpl_seen_reg <= 2'd0;
    else if (cpl_low && cpl_seen_reg != 2'd3) cpl_seen_reg <= cpl_seen_reg + 2'd1;
  end

  wire [9:0] reach = {
    cpl_low && cpl_count_reg[cpl_q] != 4'd0,
    dec_due_reg && dec_handover,
    enc_due_reg && enc_handover,
    cpl_low && cpl_seen_reg == 2'd1,
    cpl_low && cpl_handed,
    cpl_low,
    u_dut.dec_replace,
    u_dut.enc_replace,
    dec_handover,
    enc_handover
  };

  always @(posedge clk) begin
    if (settled) begin
      cover (reach[0]);
      cover (reach[1]);
      cover (reach[2]);
      cover (reach[3]);
      cover (reach[4]);
      cover (reach[5]);
      cover (reach[6]);
      cover (reach[7]);
      cover (reach[8]);
      cover (reach[9]);
    end
  end

  // The bounded engine takes no cover points, so a reach run asserts that
  // one of them is never hit and reads the depth off the counterexample.
`ifdef EZ_FV_REACH
  always @(posedge clk) if (settled) reach_point : assert (!reach[`EZ_FV_REACH]);
`endif

  wire unused_out = ^{rd0_cmd_addr, rd0_flush, rd1_cmd_addr, rd1_cmd_len, rd1_rewind,
      rd2_cmd_addr, rd2_cmd_len, rd2_rewind, rd3_cmd_addr, rd3_cmd_len, rd3_rewind, rd3_ready,
      rd3_flush, wr0_bytes, wr1_cmd_addr, wr2_cmd_addr, enc_look_valid, enc_abort, dec_abort,
      enc_hdr_data, enc_hdr_last, sx_q_enabled, sx_purge, sx_purge_keep, enc_done_status,
      dec_done_status, wr0_done_err, wr1_done_err, wr2_done_err, dec_hold_key_reg[1]};

endmodule
