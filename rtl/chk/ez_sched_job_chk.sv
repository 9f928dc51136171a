// Checker bound onto ez_sched for job ownership, kept picks and the live start.
module ez_sched_job_chk #(
    parameter integer JOB_W       = 534,
    parameter integer READY_AGE   = 24,   // cycles a live job is ready before the ask
    parameter integer START_BOUND = 6     // free cycles from the ask to the live job's hand-over
) (
    input wire             clk,
    input wire             aresetn,
    // register file
    input wire [     15:0] q_enable,
    input wire [     15:0] q_disable,
    input wire [     63:0] q_desc_size,
    // queues
    input wire [     15:0] q_cached,
    input wire [     15:0] elig_enc,
    input wire [     15:0] elig_dec,
    input wire [     15:0] live_enc,
    input wire [     15:0] live_dec,
    input wire             enc_take,
    input wire             dec_take,
    input wire [      3:0] pick_queue,
    input wire             enc_replace,
    input wire             dec_replace,
    input wire             enc_lookahead,
    input wire             enc_look_live,
    input wire [     15:0] enc_look_tail,
    input wire [     15:0] enc_lookahead_index,
    input wire             dec_lookahead,
    input wire             dec_look_live,
    input wire [     15:0] dec_look_tail,
    input wire [     15:0] dec_lookahead_index,
    input wire             hdr_busy,
    // ports
    input wire             wr0_valid,
    input wire             wr0_ready,
    input wire [    127:0] wr0_data,
    input wire             wr0_last,
    input wire             rd1_cmd_valid,
    input wire             rd1_cmd_ready,
    input wire             rd2_cmd_valid,
    input wire             rd2_cmd_ready,
    input wire             rd3_cmd_valid,
    input wire             rd3_cmd_ready,
    input wire             wr1_cmd_valid,
    input wire             wr1_cmd_ready,
    input wire             wr2_cmd_valid,
    input wire             wr2_cmd_ready,
    input wire             enc_job_valid,
    input wire             enc_job_ready,
    input wire [JOB_W-1:0] enc_job,
    input wire             enc_done_valid,
    input wire             dec_job_valid,
    input wire             dec_job_ready,
    input wire [JOB_W-1:0] dec_job,
    input wire             dec_done_valid
);

  `include "ez_defs.vh"

  localparam integer QUEUES = EZ_QUEUES;
  localparam integer SLOTS = 4096;
  localparam integer HOLD = 4;

  // RING SHADOW
  // Ring order, posting and completion room are held by ez_sched_order_chk.
  // Each queue's descriptor ring size is taken at its first enable. A queue
  // whose ring changes later is left unchecked until reset, because a resize
  // starts the slots again at 0 while jobs of the old ring can still be held.
  logic             used     [QUEUES];
  logic             unchecked[QUEUES];
  logic [      3:0] desc_log2[QUEUES];
  logic [SLOTS-1:0] handed   [QUEUES];
  logic [SLOTS-1:0] finished [QUEUES];
  logic [SLOTS-1:0] enc_owns [QUEUES];
  logic [SLOTS-1:0] dec_owns [QUEUES];

  function automatic logic [15:0] mask_of(input logic [3:0] size_log2);
    return (16'd1 << size_log2) - 16'd1;
  endfunction

  // COMPLETION RECORDS
  wire cpl_low = wr0_valid && wr0_ready && !wr0_last;
  wire [3:0] cpl_queue = wr0_data[EZ_C_QUEUE+:4];
  wire [15:0] cpl_index = wr0_data[EZ_C_INDEX+:16];
  wire [15:0] cpl_desc_mask = mask_of(desc_log2[cpl_queue]);
  wire cpl_checked = cpl_low && used[cpl_queue] && !unchecked[cpl_queue];
  wire [11:0] cpl_key = 12'(cpl_index & cpl_desc_mask);

  // JOBS HELD BY THE ENGINES
  // Queue and index of every job handed over and not yet reported done, in
  // hand-over order.
  logic [15:0] enc_held[HOLD];
  logic [15:0] dec_held[HOLD];
  int enc_held_count;
  int dec_held_count;

  wire enc_handover = enc_job_valid && enc_job_ready;
  wire dec_handover = dec_job_valid && dec_job_ready;
  wire [3:0] enc_queue = enc_job[EZ_J_QUEUE+:4];
  wire [15:0] enc_index = enc_job[EZ_J_INDEX+:16];
  wire [3:0] dec_queue = dec_job[EZ_J_QUEUE+:4];
  wire [15:0] dec_index = dec_job[EZ_J_INDEX+:16];
  wire [15:0] enc_mask = mask_of(desc_log2[enc_queue]);
  wire [15:0] dec_mask = mask_of(desc_log2[dec_queue]);
  wire [11:0] enc_key = 12'(enc_index & enc_mask);
  wire [11:0] dec_key = 12'(dec_index & dec_mask);
  wire enc_checked = enc_handover && used[enc_queue] && !unchecked[enc_queue];
  wire dec_checked = dec_handover && used[dec_queue] && !unchecked[dec_queue];
  wire enc_owned = enc_owns[enc_queue][enc_key] || dec_owns[enc_queue][enc_key];
  wire dec_owned = enc_owns[dec_queue][dec_key] || dec_owns[dec_queue][dec_key];
  wire enc_rehanded = handed[enc_queue][enc_key];
  wire dec_rehanded = handed[dec_queue][dec_key];

  wire enc_done_known = enc_done_valid && enc_held_count != 0;
  wire dec_done_known = dec_done_valid && dec_held_count != 0;
  wire [15:0] enc_done_key = enc_done_known ? enc_held[0] : 16'd0;
  wire [15:0] dec_done_key = dec_done_known ? dec_held[0] : 16'd0;

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_held_count <= 0;
      dec_held_count <= 0;
      for (int q = 0; q < QUEUES; q++) begin
        used[q]      <= 1'b0;
        unchecked[q] <= 1'b0;
        desc_log2[q] <= 4'd0;
        handed[q]    <= '0;
        finished[q]  <= '0;
        enc_owns[q]  <= '0;
        dec_owns[q]  <= '0;
      end
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (q_enable[q] && !used[q]) begin
          used[q]      <= 1'b1;
          desc_log2[q] <= q_desc_size[4*q+:4];
        end
        if (used[q] && q_desc_size[4*q+:4] != desc_log2[q]) unchecked[q] <= 1'b1;
      end
      if (enc_done_known) begin
        finished[enc_done_key[15:12]][enc_done_key[11:0]] <= 1'b1;
        enc_owns[enc_done_key[15:12]][enc_done_key[11:0]] <= 1'b0;
      end
      if (dec_done_known) begin
        finished[dec_done_key[15:12]][dec_done_key[11:0]] <= 1'b1;
        dec_owns[dec_done_key[15:12]][dec_done_key[11:0]] <= 1'b0;
      end
      if (enc_handover) begin
        handed[enc_queue][enc_key]   <= 1'b1;
        enc_owns[enc_queue][enc_key] <= 1'b1;
      end
      if (dec_handover) begin
        handed[dec_queue][dec_key]   <= 1'b1;
        dec_owns[dec_queue][dec_key] <= 1'b1;
      end

      // Held lists shift out the job that is done and take the new one last
      begin : held_lists
        int count;
        count = enc_held_count;
        if (enc_done_known) begin
          for (int i = 0; i < HOLD - 1; i++) enc_held[i] <= enc_held[i+1];
          count = count - 1;
        end
        if (enc_handover && count < HOLD) enc_held[count] <= {enc_queue, enc_key};
        enc_held_count <= count + (enc_handover ? 1 : 0);
        count = dec_held_count;
        if (dec_done_known) begin
          for (int i = 0; i < HOLD - 1; i++) dec_held[i] <= dec_held[i+1];
          count = count - 1;
        end
        if (dec_handover && count < HOLD) dec_held[count] <= {dec_queue, dec_key};
        dec_held_count <= count + (dec_handover ? 1 : 0);
      end
      if (cpl_low) begin
        handed[cpl_queue][cpl_key]   <= 1'b0;
        finished[cpl_queue][cpl_key] <= 1'b0;
      end
    end
  end

  // ONE COMPLETION PER JOB
  cpl_after_done :
  assert property (@(posedge clk) disable iff (!aresetn)
      cpl_checked && handed[cpl_queue][cpl_key] |-> finished[cpl_queue][cpl_key])
  else
    $error("queue %0d job %0d completed before its done", $sampled(cpl_queue), $sampled(cpl_index));

  enc_job_not_completed :
  assert property (@(posedge clk) disable iff (!aresetn) enc_checked |-> !enc_rehanded)
  else
    $error(
        "encode job %0d of queue %0d handed over again", $sampled(enc_index), $sampled(enc_queue)
    );

  dec_job_not_completed :
  assert property (@(posedge clk) disable iff (!aresetn) dec_checked |-> !dec_rehanded)
  else
    $error(
        "decode job %0d of queue %0d handed over again", $sampled(dec_index), $sampled(dec_queue)
    );

  // ONE OWNER PER JOB
  enc_job_unowned :
  assert property (@(posedge clk) disable iff (!aresetn) enc_checked |-> !enc_owned)
  else
    $error("encode job %0d of queue %0d already owned", $sampled(enc_index), $sampled(enc_queue));

  dec_job_unowned :
  assert property (@(posedge clk) disable iff (!aresetn) dec_checked |-> !dec_owned)
  else
    $error("decode job %0d of queue %0d already owned", $sampled(dec_index), $sampled(dec_queue));

  handovers_distinct :
  assert property (@(posedge clk) disable iff (!aresetn)
      enc_handover && dec_handover |-> enc_queue != dec_queue || enc_index != dec_index)
  else $error("one job handed to both engines");

  // KEPT PICKS
  // An engine's lookahead job is always its last pick. A job whose queue is
  // disabled after its pick, or in the cycle of the replacement, is never
  // replaced, whatever the host writes before enabling the queue again.
  logic [3:0] enc_pick_queue;
  logic [3:0] dec_pick_queue;
  logic enc_pick_disabled;
  logic dec_pick_disabled;

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_pick_queue    <= 4'd0;
      dec_pick_queue    <= 4'd0;
      enc_pick_disabled <= 1'b0;
      dec_pick_disabled <= 1'b0;
    end else begin
      if (enc_take) begin
        enc_pick_queue    <= pick_queue;
        enc_pick_disabled <= q_disable[pick_queue];
      end else if (q_disable[enc_pick_queue]) begin
        enc_pick_disabled <= 1'b1;
      end
      if (dec_take) begin
        dec_pick_queue    <= pick_queue;
        dec_pick_disabled <= q_disable[pick_queue];
      end else if (q_disable[dec_pick_queue]) begin
        dec_pick_disabled <= 1'b1;
      end
    end
  end

  wire enc_kept = enc_pick_disabled || q_disable[enc_pick_queue];
  wire dec_kept = dec_pick_disabled || q_disable[dec_pick_queue];

  enc_kept_not_replaced :
  assert property (@(posedge clk) disable iff (!aresetn) enc_replace |-> !enc_kept)
  else
    $error("encode lookahead job of queue %0d replaced after a disable of its queue",
           $sampled(enc_pick_queue));

  dec_kept_not_replaced :
  assert property (@(posedge clk) disable iff (!aresetn) dec_replace |-> !dec_kept)
  else
    $error("decode lookahead job of queue %0d replaced after a disable of its queue",
           $sampled(dec_pick_queue));

  // LIVE START
  // A live job ready (its queue eligible with its head descriptor cached, or
  // itself the lookahead job) for READY_AGE cycles when its engine asks is
  // the next job handed over, within START_BOUND cycles in which the engine
  // takes a job and the command ports and the header stream are free. A batch
  // lookahead job whose slot the host has posted over or whose queue was
  // disabled since its pick is not replaced, and a disable or an abort can
  // take the live job away, so those cases are left out. The age counts up to
  // the cycle before, so the job must still be ready at the ask, which an
  // abort in the cycle before has undone.
  // The job handed over must be the engine's last pick, taken as live. Its
  // class is the one its queue had in the pick's cycle, not the queue's batch
  // bit, because the packet at the head of the stream can compete as live
  // for a batch queue.
  logic enc_pick_live;
  logic dec_pick_live;

  always @(posedge clk) begin
    if (!aresetn) begin
      enc_pick_live <= 1'b0;
      dec_pick_live <= 1'b0;
    end else begin
      if (enc_take) enc_pick_live <= live_enc[pick_queue];
      if (dec_take) dec_pick_live <= live_dec[pick_queue];
    end
  end

  wire enc_live_ready = |(elig_enc & live_enc & q_cached) || (enc_lookahead && enc_look_live);
  wire dec_live_ready = |(elig_dec & live_dec & q_cached) || (dec_lookahead && dec_look_live);
  wire enc_posted_over = enc_lookahead && !enc_look_live && enc_look_tail == enc_lookahead_index;
  wire dec_posted_over = dec_lookahead && !dec_look_live && dec_look_tail == dec_lookahead_index;
  wire enc_look_kept = enc_lookahead && !enc_look_live && enc_kept;
  wire dec_look_kept = dec_lookahead && !dec_look_live && dec_kept;
  wire enc_ask = enc_done_valid && enc_held_count == 1;
  wire dec_ask = dec_job_ready && dec_held_count == 1 && !dec_job_valid;
  wire lost = q_disable != 16'd0;
  wire enc_free = enc_job_ready && !hdr_busy && !(rd1_cmd_valid && !rd1_cmd_ready) &&
      !(rd3_cmd_valid && !rd3_cmd_ready) && !(wr1_cmd_valid && !wr1_cmd_ready);
  wire dec_free = dec_job_ready && !(rd2_cmd_valid && !rd2_cmd_ready) &&
      !(wr2_cmd_valid && !wr2_cmd_ready);

  int enc_age;
  int dec_age;
  logic enc_due;
  logic dec_due;
  int enc_due_wait;
  int dec_due_wait;

  always @(posedge clk) begin
    if (!aresetn || !enc_live_ready || enc_posted_over || enc_look_kept) enc_age <= 0;
    else enc_age <= enc_age + 1;
    if (!aresetn || !dec_live_ready || dec_posted_over || dec_look_kept) dec_age <= 0;
    else dec_age <= dec_age + 1;
    if (!aresetn || lost || enc_handover) enc_due <= 1'b0;
    else if (enc_ask && enc_age >= READY_AGE && enc_live_ready) enc_due <= 1'b1;
    if (!aresetn || lost || dec_handover) dec_due <= 1'b0;
    else if (dec_ask && dec_age >= READY_AGE && dec_live_ready) dec_due <= 1'b1;
    if (!aresetn || !enc_due) enc_due_wait <= 0;
    else if (enc_free) enc_due_wait <= enc_due_wait + 1;
    if (!aresetn || !dec_due) dec_due_wait <= 0;
    else if (dec_free) dec_due_wait <= dec_due_wait + 1;
  end

  enc_live_next :
  assert property (@(posedge clk) disable iff (!aresetn)
      enc_due && enc_handover |-> enc_pick_live && enc_queue == enc_pick_queue && !lost)
  else
    $error("encode engine took a job of queue %0d not picked as live over a ready live job",
           $sampled(enc_queue));

  dec_live_next :
  assert property (@(posedge clk) disable iff (!aresetn)
      dec_due && dec_handover |-> dec_pick_live && dec_queue == dec_pick_queue && !lost)
  else
    $error("decode engine took a job of queue %0d not picked as live over a ready live job",
           $sampled(dec_queue));

  enc_live_in_time :
  assert property (@(posedge clk) disable iff (!aresetn) enc_due_wait <= START_BOUND)
  else $error("ready live encode job not started within %0d cycles", START_BOUND);

  dec_live_in_time :
  assert property (@(posedge clk) disable iff (!aresetn) dec_due_wait <= START_BOUND)
  else $error("ready live decode job not started within %0d cycles", START_BOUND);

  // Only the queue, index and status fields of the wide buses are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fields = ^{wr0_data, enc_job, dec_job};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind ez_sched ez_sched_job_chk #(
    .JOB_W(EZ_JOB_W)
) u_sched_job_chk (
    .clk                (clk),
    .aresetn            (aresetn),
    .q_enable           (q_enable),
    .q_disable          (q_disable),
    .q_desc_size        (q_desc_size),
    .q_cached           (q_cached),
    .elig_enc           (elig_enc),
    .elig_dec           (elig_dec),
    .live_enc           (live_enc),
    .live_dec           (live_dec),
    .enc_take           (enc_take),
    .dec_take           (dec_take),
    .pick_queue         (pick_queue),
    .enc_replace        (enc_replace),
    .dec_replace        (dec_replace),
    .enc_lookahead      (enc_lookahead),
    .enc_look_live      (u_enc.look_live_reg),
    .enc_look_tail      (u_queues.enc_look_tail),
    .enc_lookahead_index(enc_lookahead_index),
    .dec_lookahead      (dec_lookahead),
    .dec_look_live      (u_dec.look_live_reg),
    .dec_look_tail      (u_queues.dec_look_tail),
    .dec_lookahead_index(dec_lookahead_index),
    .hdr_busy           (hdr_busy),
    .wr0_valid          (wr0_valid),
    .wr0_ready          (wr0_ready),
    .wr0_data           (wr0_data),
    .wr0_last           (wr0_last),
    .rd1_cmd_valid      (rd1_cmd_valid),
    .rd1_cmd_ready      (rd1_cmd_ready),
    .rd2_cmd_valid      (rd2_cmd_valid),
    .rd2_cmd_ready      (rd2_cmd_ready),
    .rd3_cmd_valid      (rd3_cmd_valid),
    .rd3_cmd_ready      (rd3_cmd_ready),
    .wr1_cmd_valid      (wr1_cmd_valid),
    .wr1_cmd_ready      (wr1_cmd_ready),
    .wr2_cmd_valid      (wr2_cmd_valid),
    .wr2_cmd_ready      (wr2_cmd_ready),
    .enc_job_valid      (enc_job_valid),
    .enc_job_ready      (enc_job_ready),
    .enc_job            (enc_job),
    .enc_done_valid     (enc_done_valid),
    .dec_job_valid      (dec_job_valid),
    .dec_job_ready      (dec_job_ready),
    .dec_job            (dec_job),
    .dec_done_valid     (dec_done_valid)
);
