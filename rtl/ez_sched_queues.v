// Queue ring pointers, eligibility, live replacement and stream input control.
module ez_sched_queues (
    clk,
    aresetn,
    q_enable,
    q_decode,
    q_batch,
    q_stream,
    q_desc_size,
    q_desc_tail,
    q_cpl_size,
    q_cpl_head,
    q_disable,
    q_desc_resize,
    q_cpl_resize,
    resize_log2,
    q_take,
    stream_claim,
    claim_queue,
    loader_busy,
    cpl_event_valid,
    cpl_event_queue,
    enc_replaceable,
    enc_lookahead_queue,
    enc_lookahead_index,
    dec_replaceable,
    dec_lookahead_queue,
    dec_lookahead_index,
    sx_head_valid,
    sx_head_tid,
    q_desc_head,
    q_cpl_tail,
    posted,
    room,
    elig_enc,
    elig_dec,
    live_enc,
    live_dec,
    enc_replace,
    dec_replace,
    q_unpick,
    sx_q_enabled,
    sx_purge,
    sx_purge_keep
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  input wire [15:0] q_enable;
  input wire [15:0] q_decode;
  input wire [15:0] q_batch;
  input wire [15:0] q_stream;
  input wire [63:0] q_desc_size;
  input wire [255:0] q_desc_tail;
  input wire [63:0] q_cpl_size;
  input wire [255:0] q_cpl_head;
  input wire [15:0] q_disable;
  input wire [15:0] q_desc_resize;
  input wire [15:0] q_cpl_resize;
  input wire [3:0] resize_log2;

  input wire [15:0] q_take;
  input wire stream_claim;  // a good stream-fed encode job was picked
  input wire [3:0] claim_queue;
  input wire loader_busy;
  input wire cpl_event_valid;
  input wire [3:0] cpl_event_queue;

  input wire enc_replaceable;
  input wire [3:0] enc_lookahead_queue;
  input wire [15:0] enc_lookahead_index;
  input wire dec_replaceable;
  input wire [3:0] dec_lookahead_queue;
  input wire [15:0] dec_lookahead_index;

  input wire sx_head_valid;
  input wire [3:0] sx_head_tid;

  output wire [255:0] q_desc_head;
  output wire [255:0] q_cpl_tail;
  output wire [15:0] posted;
  output wire [15:0] room;
  output wire [15:0] elig_enc;
  output wire [15:0] elig_dec;
  output wire [15:0] live_enc;
  output wire [15:0] live_dec;
  output wire enc_replace;
  output wire dec_replace;
  output wire [15:0] q_unpick;  // a replaced lookahead job goes back to its ring
  output wire [15:0] sx_q_enabled;
  output wire [15:0] sx_purge;
  output wire sx_purge_keep;

  localparam integer QUEUES = EZ_QUEUES;

  // RING POINTERS
  function [15:0] ring_mask;
    input [3:0] size_log2;
    begin
      ring_mask = (16'd1 << size_log2) - 16'd1;
    end
  endfunction

  reg [15:0] desc_head_reg[0:QUEUES-1];
  reg [15:0] cpl_alloc_reg[0:QUEUES-1];  // next completion slot to reserve
  reg [15:0] cpl_tail_reg[0:QUEUES-1];
  wire [15:0] enc_unpick = enc_replace ? (16'd1 << enc_lookahead_queue) : 16'd0;
  wire [15:0] resize_mask = ring_mask(resize_log2);
  integer q;

  always @(posedge clk) begin
    if (!aresetn) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        desc_head_reg[q] <= 16'd0;
        cpl_alloc_reg[q] <= 16'd0;
        cpl_tail_reg[q]  <= 16'd0;
      end
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        if (q_take[q]) begin
          desc_head_reg[q] <= (desc_head_reg[q] + 16'd1) & ring_mask(q_desc_size[4*q+:4]);
          cpl_alloc_reg[q] <= (cpl_alloc_reg[q] + 16'd1) & ring_mask(q_cpl_size[4*q+:4]);
        end
        if (q_unpick[q]) begin
          desc_head_reg[q] <= enc_unpick[q] ? enc_lookahead_index : dec_lookahead_index;
          cpl_alloc_reg[q] <= (cpl_alloc_reg[q] - 16'd1) & ring_mask(q_cpl_size[4*q+:4]);
        end
        if (cpl_event_valid && cpl_event_queue == q[3:0])
          cpl_tail_reg[q] <= (cpl_tail_reg[q] + 16'd1) & ring_mask(q_cpl_size[4*q+:4]);

        // Size writes come only while the queue is disabled, so no pick or
        // replacement meets them. Completions still owed keep their reserved
        // slots, counted from slot 0 of the new ring.
        if (q_desc_resize[q]) desc_head_reg[q] <= 16'd0;
        if (q_cpl_resize[q]) begin
          cpl_tail_reg[q] <= 16'd0;
          cpl_alloc_reg[q] <= (cpl_alloc_reg[q] - cpl_tail_reg[q] -
              {15'd0, cpl_event_valid && cpl_event_queue == q[3:0]}) & resize_mask;
        end
      end
    end
  end

  // ELIGIBILITY
  // Ring and room checks are registered. Enable and the stream head are
  // applied unregistered so a disable or a pick is seen at once.
  reg  [15:0] ring_ok_reg;
  reg  [15:0] posted_reg;  // posted as the ring check sees it
  reg         sx_claimed_reg;
  reg  [15:0] purge_reg;
  reg  [15:0] purge_late_reg;
  reg  [ 3:0] sx_claim_queue_reg;

  wire [15:0] stream_encode = q_stream & ~q_decode;
  wire [15:0] unwritten;  // picked jobs whose completion is not written

  genvar g;
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_ring
      wire [15:0] desc_mask = ring_mask(q_desc_size[4*g+:4]);
      wire [15:0] cpl_mask = ring_mask(q_cpl_size[4*g+:4]);
      wire [15:0] reserved = (cpl_alloc_reg[g] - q_cpl_head[16*g+:16]) & cpl_mask;
      assign posted[g] = (desc_head_reg[g] != (q_desc_tail[16*g+:16] & desc_mask));
      assign room[g] = (reserved < cpl_mask);
      assign unwritten[g] = (cpl_alloc_reg[g] != cpl_tail_reg[g]);
      assign q_desc_head[16*g+:16] = desc_head_reg[g];
      assign q_cpl_tail[16*g+:16] = cpl_tail_reg[g];
    end
  endgenerate

  // CLASS
  // The class is taken from the registers of the cycle in which the queue's
  // enable is seen, so a queue enabled as batch in the write that sets its
  // class is batch from its first eligible cycle. While a live stream-fed
  // queue is enabled with a descriptor posted, the packet at the head of the
  // stream competes as live, whatever the class of its queue. The posted
  // flag is taken from the register stage of the ring check.
  wire any_live_stream = |(q_enable & stream_encode & ~q_batch & posted_reg);
  assign live_enc = ~q_batch | (stream_encode & {16{any_live_stream}});
  assign live_dec = ~q_batch;

  // JOBS HELD BY THE OTHER ENGINE
  // A queue whose direction was changed while disabled stays off its new
  // engine until every job picked on the old one has its completion written,
  // because the two engines would otherwise complete it out of pick order.
  // The flag is set from the pick itself, since the reserved slots only count
  // it a cycle later, and it clears a cycle after the last completion.
  reg [15:0] owed_reg;
  reg [15:0] owed_decode_reg;  // direction of the owed jobs
  wire [15:0] held_other = owed_reg & (owed_decode_reg ^ q_decode);

  always @(posedge clk) begin
    if (!aresetn) begin
      owed_reg        <= 16'd0;
      owed_decode_reg <= 16'd0;
    end else begin
      owed_reg        <= unwritten | q_take;
      owed_decode_reg <= (owed_decode_reg & ~q_take) | (q_decode & q_take);
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      ring_ok_reg <= 16'd0;
      posted_reg  <= 16'd0;
    end else begin
      ring_ok_reg <= posted & room;
      posted_reg  <= posted;
    end
  end

  // The purge reaches the stream input a cycle after the disable, and the
  // head flag drops a cycle after that, so a queue's packet at the head is
  // hidden for the two cycles from its purge, even if the queue is enabled
  // again in them.
  wire [15:0] head_purged = purge_reg | purge_late_reg;
  wire [15:0] sx_head_match = (sx_head_valid && !sx_claimed_reg) ?
      ((16'd1 << sx_head_tid) & ~head_purged) : 16'd0;
  // A queue whose head descriptor is still being fetched stays eligible, and
  // its engine waits for the fetch, so that priority and weighted turns hold.
  wire [15:0] base_ok = ring_ok_reg & q_enable & ~held_other;

  assign elig_enc = base_ok & ~q_decode & (~q_stream | sx_head_match);
  assign elig_dec = base_ok & q_decode;

  // LIVE REPLACES BATCH
  // A live queue that becomes eligible while the lookahead job is a batch job
  // sends that job back to its ring, until the engine asks for its next job.
  // The engine has the read client take back any input already fetched. A job
  // of a queue that was disabled or aborted since its pick is never sent back.
  // A job whose slot the host has posted over since the pick is kept, because
  // moving DESC_HEAD back onto DESC_TAIL would make the full ring read empty.
  wire [15:0] enc_look_tail = q_desc_tail[16*enc_lookahead_queue+:16] & ring_mask(
      q_desc_size[4*enc_lookahead_queue+:4]
  );
  wire [15:0] dec_look_tail = q_desc_tail[16*dec_lookahead_queue+:16] & ring_mask(
      q_desc_size[4*dec_lookahead_queue+:4]
  );
  wire enc_slot_free = enc_look_tail != enc_lookahead_index;
  wire dec_slot_free = dec_look_tail != dec_lookahead_index;

  // KEPT PICKS
  // A job picked before a disable of its queue is never sent back, because
  // the host may have moved or resized the ring or changed the direction or
  // class before enabling the queue again. The flag follows the disable pulse
  // by a cycle, which the enable check covers, and a disable wins over a pick
  // in its cycle. Nothing of the queue is picked while the job is held, so
  // the flag clears at the queue's next pick.
  reg [15:0] disabled_since_pick_reg;

  always @(posedge clk) begin
    if (!aresetn) disabled_since_pick_reg <= 16'd0;
    else disabled_since_pick_reg <= (disabled_since_pick_reg & ~q_take) | q_disable;
  end

  // STREAM HEAD SEEN BY THE REPLACEMENT
  // The replacement takes the stream head of the cycle before, because the
  // read clients' rewind follows it in the same cycle and the head arrives
  // late from the input port. So a stream-fed queue whose packet reaches the
  // head replaces the lookahead job from the next cycle. The packet seen is
  // still at the head then, unless its job took it, which the claim flag
  // shows. A packet being purged is not seen, as for the eligibility.
  reg        sx_seen_reg;
  reg  [3:0] sx_seen_tid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sx_seen_reg     <= 1'b0;
      sx_seen_tid_reg <= 4'd0;
    end else begin
      sx_seen_reg     <= sx_head_valid && !sx_claimed_reg && !head_purged[sx_head_tid];
      sx_seen_tid_reg <= sx_head_tid;
    end
  end

  wire [15:0] sx_seen_match = (sx_seen_reg && !sx_claimed_reg) ? (16'd1 << sx_seen_tid_reg) : 16'd0;
  wire [15:0] enc_live_ready = base_ok & ~q_decode & live_enc & (~q_stream | sx_seen_match);

  assign enc_replace = enc_replaceable && q_enable[enc_lookahead_queue] && enc_slot_free &&
      !disabled_since_pick_reg[enc_lookahead_queue] && |enc_live_ready && !loader_busy;
  assign dec_replace = dec_replaceable && q_enable[dec_lookahead_queue] && dec_slot_free &&
      !disabled_since_pick_reg[dec_lookahead_queue] && |(elig_dec & live_dec) && !loader_busy;

  // Both engines can send a job back in one cycle, to queues of either direction
  assign q_unpick = enc_unpick | (dec_replace ? (16'd1 << dec_lookahead_queue) : 16'd0);

  // STREAM INPUT CONTROL
  // A picked stream-fed job owns the packet at the head of the buffer until
  // the engine starts reading it, which the head flag dropping shows. The purge
  // of a disabled or aborted queue goes out in the next cycle, so the buffer
  // counts only the packets it holds then. When the owned packet is still
  // unread the keep flag goes with it, because the engine drains that packet
  // even when the job was aborted. A job that ends with a descriptor or fetch
  // error never runs, so it leaves the packet to the queue's next job.
  reg         purge_keep_reg;
  wire        claim_unread = (sx_claimed_reg || stream_claim) && sx_head_valid;
  wire [ 3:0] claim_owner = stream_claim ? claim_queue : sx_claim_queue_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      sx_claimed_reg     <= 1'b0;
      sx_claim_queue_reg <= 4'd0;
      purge_reg          <= 16'd0;
      purge_late_reg     <= 16'd0;
      purge_keep_reg     <= 1'b0;
    end else begin
      if (stream_claim) begin
        sx_claimed_reg     <= 1'b1;
        sx_claim_queue_reg <= claim_queue;
      end else if (!sx_head_valid || (enc_replace && sx_claim_queue_reg == enc_lookahead_queue)) begin
        sx_claimed_reg <= 1'b0;
      end
      purge_reg      <= q_disable;
      purge_late_reg <= purge_reg;
      purge_keep_reg <= claim_unread && q_disable[claim_owner];
    end
  end

  assign sx_q_enabled = q_enable & stream_encode;
  assign sx_purge = purge_reg;
  assign sx_purge_keep = purge_keep_reg;

endmodule
