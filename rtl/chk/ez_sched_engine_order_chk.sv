// Checker bound onto ez_sched_engine for one completion per pick, in pick order, and one hand-over per job.
module ez_sched_engine_order_chk #(
    parameter integer JOB_W = 534,
    parameter integer CPL_W = 256
) (
    input wire             clk,
    input wire             aresetn,
    input wire             load_done,
    input wire [      3:0] load_queue,
    input wire [     15:0] load_index,
    input wire [      7:0] load_bad_status,
    input wire             replace,
    input wire             handover,
    input wire             job_valid,
    input wire [JOB_W-1:0] job,
    input wire             done_valid,
    input wire             hold,
    input wire             in_cmd_valid,
    input wire             in_cmd_ready,
    input wire             tail_cmd_valid,
    input wire             tail_cmd_ready,
    input wire             out_cmd_valid,
    input wire             out_cmd_ready,
    input wire             cpl_take,
    input wire [CPL_W-1:0] cpl_data,
    input wire             lookahead,
    input wire [      3:0] lookahead_queue,
    input wire [     15:0] lookahead_index
);

  `include "ez_defs.vh"

  localparam integer PICKS = 16;

  // PICK-ORDER REFERENCE
  // Picks enter in load order and leave with their completion. A replaced
  // pick leaves without one, and a job goes to the engine at most once, the
  // oldest open pick first. A pick is open from its load until its hand-over,
  // unless it failed its checks or its lookahead slot emptied without a
  // hand-over or a replacement, which drops a marked job.
  logic [19:0] pick_key[PICKS];  // queue and index
  logic [7:0] pick_bad[PICKS];
  logic pick_handed[PICKS];
  logic pick_open[PICKS];
  int count;
  logic overflow;

  logic look_before;
  logic kept_before;
  logic [19:0] look_key;

  wire dropped = look_before && !kept_before && !lookahead;
  wire [19:0] job_key = {job[EZ_DESC_W+:4], job[EZ_DESC_W+4+:16]};
  wire [19:0] cpl_key = {cpl_data[EZ_C_QUEUE+:4], cpl_data[EZ_C_INDEX+:16]};
  wire [7:0] cpl_status = cpl_data[EZ_C_STATUS+:8];

  // Oldest open pick, newest pick, and the pick at the head
  int oldest_open;
  logic [19:0] oldest_key;
  logic [7:0] oldest_bad;
  logic [19:0] head_key;
  logic [7:0] head_bad;
  logic head_handed;
  logic [19:0] newest_key;
  logic newest_open;

  always_comb begin
    oldest_open = -1;
    for (int i = PICKS - 1; i >= 0; i--) if (i < count && pick_open[i]) oldest_open = i;
    oldest_key  = (oldest_open >= 0) ? pick_key[oldest_open] : 20'd0;
    oldest_bad  = (oldest_open >= 0) ? pick_bad[oldest_open] : 8'd0;
    head_key    = pick_key[0];
    head_bad    = pick_bad[0];
    head_handed = pick_handed[0];
    newest_key  = (count > 0) ? pick_key[count-1] : 20'd0;
    newest_open = (count > 0) ? pick_open[count-1] : 1'b0;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      count       <= 0;
      overflow    <= 1'b0;
      look_before <= 1'b0;
      kept_before <= 1'b0;
      look_key    <= 20'd0;
      for (int i = 0; i < PICKS; i++) begin
        pick_handed[i] <= 1'b0;
        pick_open[i]   <= 1'b0;
      end
    end else begin
      automatic logic [19:0] key[PICKS] = pick_key;
      automatic logic [7:0] bad[PICKS] = pick_bad;
      automatic logic handed[PICKS] = pick_handed;
      automatic logic open[PICKS] = pick_open;
      automatic int number = count;

      look_before <= lookahead;
      kept_before <= handover || replace;
      look_key    <= {lookahead_queue, lookahead_index};

      if (handover && oldest_open >= 0) begin
        handed[oldest_open] = 1'b1;
        open[oldest_open]   = 1'b0;
      end
      for (int i = 0; i < PICKS; i++)
      if (dropped && i < number && key[i] == look_key) open[i] = 1'b0;
      if (cpl_take && number > 0) begin
        for (int i = 0; i < PICKS - 1; i++) begin
          key[i]    = key[i+1];
          bad[i]    = bad[i+1];
          handed[i] = handed[i+1];
          open[i]   = open[i+1];
        end
        number--;
      end
      if (replace && number > 0) number--;
      if (load_done) begin
        if (number < PICKS) begin
          key[number]    = {load_queue, load_index};
          bad[number]    = load_bad_status;
          handed[number] = 1'b0;
          open[number]   = (load_bad_status == EZ_ST_OK);
          number++;
        end else begin
          overflow <= 1'b1;
        end
      end

      pick_key    <= key;
      pick_bad    <= bad;
      pick_handed <= handed;
      pick_open   <= open;
      count       <= number;
    end
  end

  // COMPLETIONS
  cpl_of_a_pick :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_take |-> count > 0)
  else
    $error(
        "completion of queue %0d slot %0d without a pick",
        $sampled(
            cpl_key[19:16]
        ),
        $sampled(
            cpl_key[15:0]
        )
    );

  cpl_in_pick_order :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_take && count > 0 |-> cpl_key == head_key)
  else
    $error(
        "completion of queue %0d slot %0d, the oldest pick is queue %0d slot %0d",
        $sampled(
            cpl_key[19:16]
        ),
        $sampled(
            cpl_key[15:0]
        ),
        $sampled(
            head_key[19:16]
        ),
        $sampled(
            head_key[15:0]
        )
    );

  cpl_status_of_unrun_job :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_take && count > 0 && !head_handed |-> cpl_status == ((head_bad != EZ_ST_OK) ? head_bad : EZ_ST_ABORTED))
  else $error("job that never ran completed with status %h", $sampled(cpl_status));

  // HAND-OVER
  job_handed_once_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) handover |-> oldest_open >= 0 && job_key == oldest_key && oldest_bad == EZ_ST_OK)
  else
    $error(
        "hand-over of queue %0d slot %0d, the oldest open pick is queue %0d slot %0d",
        $sampled(
            job_key[19:16]
        ),
        $sampled(
            job_key[15:0]
        ),
        $sampled(
            oldest_key[19:16]
        ),
        $sampled(
            oldest_key[15:0]
        )
    );

  replace_takes_newest :
  assert property (@(posedge clk) disable iff (!aresetn) replace |-> newest_open && newest_key == {
    lookahead_queue, lookahead_index
  })
  else $error("replacement of a job that is not the newest open pick");

  picks_within_depth :
  assert property (@(posedge clk) disable iff (!aresetn) !overflow)
  else $error("more picks held than the checker follows");

  // OFFER BOUND
  // An idle engine with a lookahead job is offered it within two cycles,
  // while the command ports take commands, the header stream is free and
  // fewer than four run jobs await their completion.
  int held;
  int run_pending;
  int offer_wait;

  always_comb begin
    run_pending = 0;
    for (int i = 0; i < PICKS; i++) if (i < count && pick_handed[i]) run_pending++;
  end

  wire cooperative = !hold && !(in_cmd_valid && !in_cmd_ready) &&
      !(tail_cmd_valid && !tail_cmd_ready) && !(out_cmd_valid && !out_cmd_ready) &&
      run_pending < 4;

  always @(posedge clk) begin
    if (!aresetn) held <= 0;
    else held <= held + int'(handover) - int'(done_valid);
    if (!aresetn || !lookahead || held != 0 || job_valid || !cooperative) offer_wait <= 0;
    else offer_wait <= offer_wait + 1;
  end

  offer_wait_bound :
  assert property (@(posedge clk) disable iff (!aresetn) offer_wait <= 2)
  else $error("idle engine kept from its lookahead job for %0d cycles", $sampled(offer_wait));

endmodule

bind ez_sched_engine ez_sched_engine_order_chk #(
    .JOB_W(EZ_JOB_W),
    .CPL_W(EZ_CPL_W)
) u_engine_order_chk (
    .clk            (clk),
    .aresetn        (aresetn),
    .load_done      (load_done),
    .load_queue     (load_queue),
    .load_index     (load_index),
    .load_bad_status(load_bad_status),
    .replace        (replace),
    .handover       (handover),
    .job_valid      (job_valid),
    .job            (job),
    .done_valid     (done_valid),
    .hold           (hold),
    .in_cmd_valid   (in_cmd_valid),
    .in_cmd_ready   (in_cmd_ready),
    .tail_cmd_valid (tail_cmd_valid),
    .tail_cmd_ready (tail_cmd_ready),
    .out_cmd_valid  (out_cmd_valid),
    .out_cmd_ready  (out_cmd_ready),
    .cpl_take       (cpl_valid && cpl_ready),
    .cpl_data       (cpl_data),
    .lookahead      (lookahead),
    .lookahead_queue(lookahead_queue),
    .lookahead_index(lookahead_index)
);
