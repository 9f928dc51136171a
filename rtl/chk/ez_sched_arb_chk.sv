// Checker bound onto ez_sched_arb for live priority and the live and batch wait bounds.
module ez_sched_arb_chk (
    input wire        clk,
    input wire        aresetn,
    input wire [15:0] eligible,
    input wire [15:0] live,
    input wire [63:0] weight,
    input wire        take,
    input wire        refund,
    input wire [ 3:0] refund_queue,
    input wire        grant_valid,
    input wire [ 3:0] grant_queue
);

  localparam integer QUEUES = 16;

  wire [15:0] grant_bit = 16'd1 << grant_queue;
  wire        live_pick = take && live[grant_queue];
  wire        batch_pick = take && !live[grant_queue];

  // GRANT
  grant_when_eligible :
  assert property (@(posedge clk) disable iff (!aresetn) grant_valid == (eligible != 16'd0))
  else $error("grant valid %b with eligible %b", $sampled(grant_valid), $sampled(eligible));

  grant_to_eligible :
  assert property (@(posedge clk) disable iff (!aresetn) grant_valid |-> (eligible & grant_bit) != 16'd0)
  else $error("grant to queue %0d outside eligible %b", $sampled(grant_queue), $sampled(eligible));

  live_first :
  assert property (@(posedge clk) disable iff (!aresetn) grant_valid && (eligible & live) != 16'd0 |-> (live & grant_bit) != 16'd0)
  else $error("batch queue %0d granted over a live queue", $sampled(grant_queue));

  // WAIT BOUNDS
  // A live queue held eligible sees at most one live pick of each other
  // queue. A batch queue held eligible sees at most one turn of each other
  // queue, so at most the sum of their weights in batch picks, counted with
  // the largest weight each queue has had since reset and less the picks
  // given back. Live picks do not count.
  int largest[QUEUES];
  int batch_bound[QUEUES];

  always_comb begin
    for (int i = 0; i < QUEUES; i++) begin
      batch_bound[i] = 0;
      for (int j = 0; j < QUEUES; j++) if (j != i) batch_bound[i] += largest[j];
    end
  end

  always @(posedge clk) begin
    for (int j = 0; j < QUEUES; j++) begin
      automatic int now = (weight[4*j+:4] == 4'd0) ? 1 : int'(weight[4*j+:4]);
      if (!aresetn) largest[j] <= 1;
      else if (now > largest[j]) largest[j] <= now;
    end
  end

  for (genvar i = 0; i < QUEUES; i++) begin : g_wait
    int  live_wait;
    int  batch_wait;
    wire mine = grant_queue == i;
    wire live_held = eligible[i] && live[i];
    wire batch_held = eligible[i] && !live[i];

    always @(posedge clk) begin
      if (!aresetn || !live_held || (live_pick && mine)) live_wait <= 0;
      else if (live_pick) live_wait <= live_wait + 1;

      if (!aresetn || !batch_held || (batch_pick && mine)) batch_wait <= 0;
      else if (batch_pick) batch_wait <= batch_wait + 1;
      else if (refund && refund_queue != i && batch_wait > 0) batch_wait <= batch_wait - 1;
    end

    live_wait_bound :
    assert property (@(posedge clk) disable iff (!aresetn) live_wait <= QUEUES - 1)
    else $error("live queue %0d passed over %0d times", i, $sampled(live_wait));

    batch_wait_bound :
    assert property (@(posedge clk) disable iff (!aresetn) batch_wait <= batch_bound[i])
    else
      $error(
          "batch queue %0d passed over %0d times, bound %0d",
          i,
          $sampled(
              batch_wait
          ),
          $sampled(
              batch_bound[i]
          )
      );
  end

endmodule

bind ez_sched_arb ez_sched_arb_chk u_sched_arb_chk (
    .clk         (clk),
    .aresetn     (aresetn),
    .eligible    (eligible),
    .live        (live),
    .weight      (weight),
    .take        (take),
    .refund      (refund),
    .refund_queue(refund_queue),
    .grant_valid (grant_valid),
    .grant_queue (grant_queue)
);
