// Formal wrapper of one engine's queue arbiter with live and batch wait counters.
module ez_sched_arb_fv #(
    parameter integer QUEUES = 3,
    parameter integer MAX_WEIGHT = 3
) (
    input wire        clk,
    input wire        aresetn,
    input wire [15:0] eligible,
    input wire [15:0] live,
    input wire [63:0] weight,
    input wire        take,
    input wire        refund
);

  localparam integer WAIT_W = 6;
  localparam integer BATCH_BOUND = (QUEUES - 1) * MAX_WEIGHT;

  wire       grant_valid;
  wire [3:0] grant_queue;
  reg  [3:0] refund_queue_reg;

  ez_sched_arb u_dut (
      .clk         (clk),
      .aresetn     (aresetn),
      .eligible    (eligible),
      .live        (live),
      .weight      (weight),
      .take        (take),
      .refund      (refund),
      .refund_queue(refund_queue_reg),
      .grant_valid (grant_valid),
      .grant_queue (grant_queue)
  );

  // RESET IN THE FIRST CYCLE
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!aresetn);

  wire settled = started_reg && aresetn;

  // SCHEDULER RULES
  // Only the first queues are used and weights stay small. A pick is taken
  // only from a valid grant. A refund gives back the last pick, only when it
  // was a batch pick, nothing was picked since, and a live queue is eligible.
  reg  last_batch_reg;  // the last pick was a batch pick not given back

  always @(*) begin
    assume ((eligible >> QUEUES) == 16'd0);
    if (take) assume (grant_valid && !refund);
    if (refund) assume (last_batch_reg && (eligible & live) != 16'd0);
  end

  genvar i;
  generate
    for (i = 0; i < QUEUES; i = i + 1) begin : g_weight
      always @(*) assume (weight[4*i+:4] <= MAX_WEIGHT);
    end
  endgenerate

  wire live_pick = take && live[grant_queue];
  wire batch_pick = take && !live[grant_queue];

  always @(posedge clk) begin
    if (!aresetn) begin
      last_batch_reg   <= 1'b0;
      refund_queue_reg <= 4'd0;
    end else if (take) begin
      last_batch_reg   <= batch_pick;
      refund_queue_reg <= grant_queue;
    end else if (refund) begin
      last_batch_reg <= 1'b0;
    end
  end

  // GRANT
  wire [15:0] grant_bit = 16'd1 << grant_queue;

  grant_when_eligible :
  assert property (@(posedge clk) !settled || grant_valid == (eligible != 16'd0));
  grant_to_eligible :
  assert property (@(posedge clk) !settled || !grant_valid || (eligible & grant_bit) != 16'd0);
  live_first :
  assert property (@(posedge clk) !settled || !grant_valid || (eligible & live) == 16'd0 ||
      (live & grant_bit) != 16'd0);

  // WAIT BOUNDS
  // A live queue held eligible sees at most QUEUES-1 live picks of others.
  // A batch queue held eligible sees at most the other queues' weights in
  // batch picks of others, less the picks given back. Live picks do not count.
  generate
    for (i = 0; i < QUEUES; i = i + 1) begin : g_wait
      reg [WAIT_W-1:0] live_wait_reg;
      reg [WAIT_W-1:0] batch_wait_reg;
      wire mine = grant_queue == i;
      wire live_held = eligible[i] && live[i];
      wire batch_held = eligible[i] && !live[i];

      always @(posedge clk) begin
        if (!aresetn || !live_held || (live_pick && mine)) live_wait_reg <= {WAIT_W{1'b0}};
        else if (live_pick) live_wait_reg <= live_wait_reg + 1'b1;

        if (!aresetn || !batch_held || (batch_pick && mine)) batch_wait_reg <= {WAIT_W{1'b0}};
        else if (batch_pick) batch_wait_reg <= batch_wait_reg + 1'b1;
        else if (refund && refund_queue_reg != i && batch_wait_reg != {WAIT_W{1'b0}})
          batch_wait_reg <= batch_wait_reg - 1'b1;
      end

      live_wait_bound :
      assert property (@(posedge clk) !settled || live_wait_reg <= QUEUES - 1);
      batch_wait_bound :
      assert property (@(posedge clk) !settled || batch_wait_reg <= BATCH_BOUND);

      always @(posedge clk) begin
        if (settled) cover (batch_pick && mine && batch_wait_reg == BATCH_BOUND);
      end
    end
  endgenerate

endmodule
