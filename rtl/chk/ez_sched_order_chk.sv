// Checker bound onto ez_sched for ring order, job ownership and completion room.
module ez_sched_order_chk #(
    parameter integer JOB_W = 534
) (
    input wire             clk,
    input wire             aresetn,
    input wire [     11:0] s_axil_awaddr,
    input wire             s_axil_awvalid,
    input wire             s_axil_awready,
    input wire [     31:0] s_axil_wdata,
    input wire [      3:0] s_axil_wstrb,
    input wire             s_axil_wvalid,
    input wire             s_axil_wready,
    input wire             wr0_cmd_valid,
    input wire             wr0_cmd_ready,
    input wire [     39:0] wr0_cmd_addr,
    input wire             wr0_valid,
    input wire             wr0_ready,
    input wire [    127:0] wr0_data,
    input wire             wr0_last,
    input wire             enc_job_valid,
    input wire             enc_job_ready,
    input wire [JOB_W-1:0] enc_job,
    input wire             enc_done_valid,
    input wire             dec_job_valid,
    input wire             dec_job_ready,
    input wire [JOB_W-1:0] dec_job,
    input wire             dec_done_valid,
    input wire             enc_take,        // loader picks a job for an engine
    input wire             dec_take,
    input wire [      3:0] pick_queue
);

  `include "ez_defs.vh"

  localparam integer QUEUES = EZ_QUEUES;

  // HOST SHADOW
  // Register writes are followed from the AXI4-Lite channels, with the rules
  // of the register file: ring registers and the class and direction bits
  // change only while the queue is disabled. A ring resized after its queue
  // was enabled leaves the queue unchecked until reset, because the ring
  // positions are not defined across a resize. So does a completion ring
  // moved after the enable, because records not yet counted are written
  // again at the new base. CPL_BASE_LO is held until the CPL_BASE_HI write,
  // which sets the whole base and is the move.
  logic enabled[QUEUES];
  logic decode[QUEUES];
  logic used[QUEUES];
  logic unchecked[QUEUES];
  logic [15:0] desc_mask[QUEUES];
  logic [15:0] cpl_mask[QUEUES];
  logic [39:0] cpl_base[QUEUES];
  logic [27:0] cpl_base_low[QUEUES];  // CPL_BASE_LO [31:4] until CPL_BASE_HI
  logic [15:0] tail[QUEUES];
  int outstanding[QUEUES];  // posted and not completed, not wrapped
  logic [15:0] cpl_head[QUEUES];
  logic [15:0] next_index[QUEUES];
  logic [15:0] cpl_slot[QUEUES];

  wire        write_now;
  wire        write_queue_hit;
  wire [ 3:0] write_queue;
  wire [ 5:0] write_offset;
  wire [31:0] write_data;
  wire [ 3:0] write_strb;
  wire [31:0] write_mask;

  ez_axil_write_tap u_write_tap (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .write_now      (write_now),
      .write_queue_hit(write_queue_hit),
      .write_queue    (write_queue),
      .write_offset   (write_offset),
      .write_data     (write_data),
      .write_strb     (write_strb),
      .write_mask     (write_mask)
  );

  wire tail_write = write_now && write_queue_hit && write_offset == EZ_QREG_DESC_TAIL;

  function automatic logic [31:0] merged(input logic [31:0] old_value);
    return (old_value & ~write_mask) | (write_data & write_mask);
  endfunction

  // COMPLETION RECORDS
  logic [39:0] cpl_addr;
  wire         cpl_low = wr0_valid && wr0_ready && !wr0_last;
  wire  [ 7:0] cpl_status = wr0_data[EZ_C_STATUS+:8];
  wire  [ 3:0] cpl_queue = wr0_data[EZ_C_QUEUE+:4];
  wire  [15:0] cpl_index = wr0_data[EZ_C_INDEX+:16];
  wire  [31:0] cpl_posted = outstanding[cpl_queue];
  wire  [15:0] cpl_unread = (cpl_slot[cpl_queue] - cpl_head[cpl_queue]) & cpl_mask[cpl_queue];
  wire         cpl_checked = cpl_low && !unchecked[cpl_queue];

  // JOBS HELD BY THE ENGINES
  // Queue and index of every job handed over and not yet reported done, in
  // hand-over order. An engine holds at most its running and lookahead jobs.
  localparam integer HOLD = 4;

  logic [19:0] enc_held                                      [HOLD];
  logic [19:0] dec_held                                      [HOLD];
  int          enc_held_count;
  int          dec_held_count;

  wire         enc_handover = enc_job_valid && enc_job_ready;
  wire         dec_handover = dec_job_valid && dec_job_ready;
  wire  [ 3:0] enc_queue = enc_job[EZ_DESC_W+:4];
  wire  [15:0] enc_index = enc_job[EZ_DESC_W+4+:16];
  wire  [ 3:0] dec_queue = dec_job[EZ_DESC_W+:4];
  wire  [15:0] dec_index = dec_job[EZ_DESC_W+4+:16];

  logic        enc_key_held;
  logic        dec_key_held;

  // Queue of each engine's last pick, with its enable and direction then.
  // The direction may change while a picked job waits as the lookahead, and
  // that job still goes to the engine that picked it.
  logic [ 3:0] enc_pick_queue;
  logic        enc_pick_encode;
  logic [ 3:0] dec_pick_queue;
  logic        dec_pick_decode;

  always_comb begin
    enc_key_held = 1'b0;
    dec_key_held = 1'b0;
    for (int i = 0; i < HOLD; i++) begin
      if (i < enc_held_count && enc_held[i] == {enc_queue, enc_index}) enc_key_held = 1'b1;
      if (i < dec_held_count && dec_held[i] == {enc_queue, enc_index}) enc_key_held = 1'b1;
      if (i < enc_held_count && enc_held[i] == {dec_queue, dec_index}) dec_key_held = 1'b1;
      if (i < dec_held_count && dec_held[i] == {dec_queue, dec_index}) dec_key_held = 1'b1;
    end
  end

  // Jobs ahead of a handed-over job in its ring, posted descriptors not yet
  // completed, and completions not yet read by the host
  wire [15:0] enc_ahead = (enc_index - next_index[enc_queue]) & desc_mask[enc_queue];
  wire [31:0] enc_posted = outstanding[enc_queue];
  wire [15:0] enc_unread = (cpl_slot[enc_queue] - cpl_head[enc_queue]) & cpl_mask[enc_queue];
  wire [15:0] enc_ring_mask = cpl_mask[enc_queue];
  wire [15:0] dec_ahead = (dec_index - next_index[dec_queue]) & desc_mask[dec_queue];
  wire [31:0] dec_posted = outstanding[dec_queue];
  wire [15:0] dec_unread = (cpl_slot[dec_queue] - cpl_head[dec_queue]) & cpl_mask[dec_queue];
  wire [15:0] dec_ring_mask = cpl_mask[dec_queue];
  wire        enc_checked = enc_handover && !unchecked[enc_queue];
  wire        dec_checked = dec_handover && !unchecked[dec_queue];
  wire [15:0] cpl_expected = next_index[cpl_queue];
  wire [39:0] cpl_slot_addr = cpl_base[cpl_queue] + {19'd0, cpl_slot[cpl_queue], 5'd0};
  wire [15:0] cpl_room_mask = cpl_mask[cpl_queue];

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_held_count  <= 0;
      dec_held_count  <= 0;
      enc_pick_queue  <= 4'd0;
      enc_pick_encode <= 1'b0;
      dec_pick_queue  <= 4'd0;
      dec_pick_decode <= 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        enabled[q]     <= 1'b0;
        decode[q]      <= 1'b0;
        used[q]        <= 1'b0;
        unchecked[q]   <= 1'b0;
        desc_mask[q]   <= 16'd0;
        cpl_mask[q]    <= 16'd0;
        cpl_base[q]    <= 40'd0;
        cpl_base_low[q] <= 28'd0;
        tail[q]        <= 16'd0;
        outstanding[q] <= 0;
        cpl_head[q]    <= 16'd0;
        next_index[q]  <= 16'd0;
        cpl_slot[q]    <= 16'd0;
      end
    end else begin
      // Queue registers
      if (write_now && write_queue_hit) begin
        automatic int q = write_queue;
        case (write_offset)
          EZ_QREG_CFG: begin
            automatic logic [31:0] cfg = merged({31'd0, enabled[q]} | {30'd0, decode[q], 1'b0});
            if (!enabled[q]) decode[q] <= cfg[EZ_CFG_DECODE];
            enabled[q] <= cfg[EZ_CFG_ENABLE] && !cfg[EZ_CFG_ABORT];
            if (cfg[EZ_CFG_ENABLE] && !cfg[EZ_CFG_ABORT]) used[q] <= 1'b1;
          end
          EZ_QREG_DESC_SIZE:
          if (!enabled[q]) begin
            automatic logic [31:0] size = merged({16'd0, desc_mask[q]});
            desc_mask[q] <= (16'd1 << size[3:0]) - 16'd1;
            if (used[q]) unchecked[q] <= 1'b1;
          end
          EZ_QREG_CPL_SIZE:
          if (!enabled[q]) begin
            automatic logic [31:0] size = merged({16'd0, cpl_mask[q]});
            cpl_mask[q] <= (16'd1 << size[3:0]) - 16'd1;
            if (used[q]) unchecked[q] <= 1'b1;
          end
          EZ_QREG_CPL_BASE_LO:
          if (!enabled[q]) begin
            automatic logic [31:0] base = merged({cpl_base_low[q], 4'd0});
            cpl_base_low[q] <= base[31:4];
          end
          EZ_QREG_CPL_BASE_HI:
          if (!enabled[q]) begin
            automatic logic [31:0] base = merged({24'd0, cpl_base[q][39:32]});
            cpl_base[q] <= {base[7:0], cpl_base_low[q], 4'd0};
            if (used[q]) unchecked[q] <= 1'b1;
          end
          EZ_QREG_DESC_TAIL: begin
            automatic logic [31:0] value = merged({16'd0, tail[q]});
            automatic logic [15:0] added = (value[15:0] - tail[q]) & desc_mask[q];
            tail[q] <= value[15:0];
            outstanding[q] <= outstanding[q] + int'(added) - int'(cpl_low && cpl_queue == q);
          end
          EZ_QREG_CPL_HEAD: begin
            automatic logic [31:0] value = merged({16'd0, cpl_head[q]});
            cpl_head[q] <= value[15:0];
          end
          default: ;
        endcase
      end

      // Picks
      if (enc_take) begin
        enc_pick_queue  <= pick_queue;
        enc_pick_encode <= used[pick_queue] && !decode[pick_queue];
      end
      if (dec_take) begin
        dec_pick_queue  <= pick_queue;
        dec_pick_decode <= used[pick_queue] && decode[pick_queue];
      end

      // Completions
      if (wr0_cmd_valid && wr0_cmd_ready) cpl_addr <= wr0_cmd_addr;
      if (cpl_low) begin
        if (!(tail_write && write_queue == cpl_queue))
          outstanding[cpl_queue] <= outstanding[cpl_queue] - 1;
        next_index[cpl_queue] <= (next_index[cpl_queue] + 16'd1) & desc_mask[cpl_queue];
        cpl_slot[cpl_queue]   <= (cpl_slot[cpl_queue] + 16'd1) & cpl_mask[cpl_queue];
      end

      // Engine jobs
      begin
        automatic logic [19:0] enc_next[HOLD] = enc_held;
        automatic logic [19:0] dec_next[HOLD] = dec_held;
        automatic int enc_count = enc_held_count;
        automatic int dec_count = dec_held_count;
        if (enc_done_valid && enc_count > 0) begin
          for (int i = 0; i < HOLD - 1; i++) enc_next[i] = enc_next[i+1];
          enc_count--;
        end
        if (dec_done_valid && dec_count > 0) begin
          for (int i = 0; i < HOLD - 1; i++) dec_next[i] = dec_next[i+1];
          dec_count--;
        end
        if (enc_handover && enc_count < HOLD) begin
          enc_next[enc_count] = {enc_queue, enc_index};
          enc_count++;
        end
        if (dec_handover && dec_count < HOLD) begin
          dec_next[dec_count] = {dec_queue, dec_index};
          dec_count++;
        end
        enc_held       <= enc_next;
        dec_held       <= dec_next;
        enc_held_count <= enc_count;
        dec_held_count <= dec_count;
      end
    end
  end

  // RING ORDER
  cpl_in_ring_order :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_checked |-> cpl_index == cpl_expected)
  else
    $error(
        "queue %0d completed slot %0d, expected %0d",
        $sampled(
            cpl_queue
        ),
        $sampled(
            cpl_index
        ),
        $sampled(
            cpl_expected
        )
    );

  cpl_only_when_posted :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_checked |-> cpl_posted != 32'd0)
  else $error("queue %0d completed a job with no descriptor posted", $sampled(cpl_queue));

  cpl_slot_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_checked |-> cpl_addr == cpl_slot_addr)
  else
    $error(
        "queue %0d completion written at %h, expected %h",
        $sampled(
            cpl_queue
        ),
        $sampled(
            cpl_addr
        ),
        $sampled(
            cpl_slot_addr
        )
    );

  cpl_ring_never_full :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_checked |-> cpl_unread < cpl_room_mask)
  else
    $error(
        "queue %0d completion ring overflows with %0d unread",
        $sampled(
            cpl_queue
        ),
        $sampled(
            cpl_unread
        )
    );

  // HAND-OVER
  // A job is judged by its queue's direction when it was picked.
  enc_job_of_encode_queue :
  assert property (@(posedge clk) disable iff (!aresetn)
      enc_handover |-> enc_pick_queue == enc_queue && enc_pick_encode)
  else $error("encode engine took a job of queue %0d", $sampled(enc_queue));

  dec_job_of_decode_queue :
  assert property (@(posedge clk) disable iff (!aresetn)
      dec_handover |-> dec_pick_queue == dec_queue && dec_pick_decode)
  else $error("decode engine took a job of queue %0d", $sampled(dec_queue));

  enc_job_posted :
  assert property (@(posedge clk) disable iff (!aresetn) enc_checked |-> 32'(enc_ahead) < enc_posted)
  else
    $error("encode job %0d of queue %0d was not posted", $sampled(enc_index), $sampled(enc_queue));

  dec_job_posted :
  assert property (@(posedge clk) disable iff (!aresetn) dec_checked |-> 32'(dec_ahead) < dec_posted)
  else
    $error("decode job %0d of queue %0d was not posted", $sampled(dec_index), $sampled(dec_queue));

  enc_job_not_held :
  assert property (@(posedge clk) disable iff (!aresetn) enc_handover |-> !enc_key_held)
  else $error("job %0d of queue %0d handed over twice", $sampled(enc_index), $sampled(enc_queue));

  dec_job_not_held :
  assert property (@(posedge clk) disable iff (!aresetn) dec_handover |-> !dec_key_held)
  else $error("job %0d of queue %0d handed over twice", $sampled(dec_index), $sampled(dec_queue));

  enc_slot_reserved :
  assert property (@(posedge clk) disable iff (!aresetn) enc_checked |-> enc_unread + enc_ahead < enc_ring_mask)
  else
    $error(
        "encode job %0d of queue %0d has no completion slot",
        $sampled(
            enc_index
        ),
        $sampled(
            enc_queue
        )
    );

  dec_slot_reserved :
  assert property (@(posedge clk) disable iff (!aresetn) dec_checked |-> dec_unread + dec_ahead < dec_ring_mask)
  else
    $error(
        "decode job %0d of queue %0d has no completion slot",
        $sampled(
            dec_index
        ),
        $sampled(
            dec_queue
        )
    );

  // One assertion an engine, because Verilator drops the disable of two implications joined by and.
  enc_done_of_held_job :
  assert property (@(posedge clk) disable iff (!aresetn) enc_done_valid |-> enc_held_count > 0)
  else $error("encode engine done without a job");

  dec_done_of_held_job :
  assert property (@(posedge clk) disable iff (!aresetn) dec_done_valid |-> dec_held_count > 0)
  else $error("decode engine done without a job");

  held_within_depth :
  assert property (@(posedge clk) disable iff (!aresetn) enc_held_count < HOLD && dec_held_count < HOLD)
  else $error("an engine holds more jobs than it can");

endmodule

bind ez_sched ez_sched_order_chk #(
    .JOB_W(EZ_JOB_W)
) u_sched_order_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .wr0_cmd_valid (wr0_cmd_valid),
    .wr0_cmd_ready (wr0_cmd_ready),
    .wr0_cmd_addr  (wr0_cmd_addr),
    .wr0_valid     (wr0_valid),
    .wr0_ready     (wr0_ready),
    .wr0_data      (wr0_data),
    .wr0_last      (wr0_last),
    .enc_job_valid (enc_job_valid),
    .enc_job_ready (enc_job_ready),
    .enc_job       (enc_job),
    .enc_done_valid(enc_done_valid),
    .dec_job_valid (dec_job_valid),
    .dec_job_ready (dec_job_ready),
    .dec_job       (dec_job),
    .dec_done_valid(dec_done_valid),
    .enc_take      (enc_take),
    .dec_take      (dec_take),
    .pick_queue    (pick_queue)
);
