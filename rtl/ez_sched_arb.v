// Strict live-over-batch arbiter of one engine, weighted round robin among batch queues.
module ez_sched_arb (
    input  wire        clk,
    input  wire        aresetn,
    input  wire [15:0] eligible,
    input  wire [15:0] live,
    input  wire [63:0] weight,
    input  wire        take,          // the grant is used this cycle
    input  wire        refund,        // a batch pick went back to its ring
    input  wire [ 3:0] refund_queue,
    output wire        grant_valid,
    output wire [ 3:0] grant_queue
);

  // CANDIDATES
  wire [15:0] live_request = eligible & live;
  wire [15:0] batch_request = eligible & ~live;
  wire        any_live = |live_request;

  wire [15:0] live_grant;
  wire [15:0] batch_grant;

  reg         turn_valid_reg;
  reg  [ 3:0] turn_queue_reg;
  reg  [ 3:0] credit_reg;
  reg         refunded_reg;

  wire        keep_turn = turn_valid_reg && batch_request[turn_queue_reg] && (credit_reg != 4'd0);
  wire        new_turn = !any_live && !keep_turn;

  ez_rr_arb #(
      .N(16)
  ) u_live_arb (
      .clk    (clk),
      .aresetn(aresetn),
      .req    (live_request),
      .advance(take && any_live),
      .grant  (live_grant)
  );

  ez_rr_arb #(
      .N(16)
  ) u_batch_arb (
      .clk    (clk),
      .aresetn(aresetn),
      .req    (batch_request),
      .advance(take && new_turn),
      .grant  (batch_grant)
  );

  function [3:0] encode16;
    input [15:0] onehot;
    integer i;
    begin
      encode16 = 4'd0;
      for (i = 0; i < 16; i = i + 1) if (onehot[i]) encode16 = i[3:0];
    end
  endfunction

  wire [3:0] live_queue = encode16(live_grant);
  wire [3:0] batch_queue = encode16(batch_grant);

  assign grant_valid = |eligible;
  assign grant_queue = any_live ? live_queue : (keep_turn ? turn_queue_reg : batch_queue);

  // BATCH TURN
  wire [3:0] turn_weight = weight[4*batch_queue+:4];

  always @(posedge clk) begin
    if (!aresetn) refunded_reg <= 1'b0;
    else refunded_reg <= refund;
  end

  // A replaced pick is given back to its turn, which keeps the weight read at
  // its first pick. The turn is restored even when the pick itself had emptied
  // the ring, and it is not ended in the cycle after the refund, in which the
  // registered eligibility still shows the ring before the head moved back.
  always @(posedge clk) begin
    if (!aresetn) begin
      turn_valid_reg <= 1'b0;
      turn_queue_reg <= 4'd0;
      credit_reg     <= 4'd0;
    end else if (refund) begin
      if (turn_queue_reg == refund_queue) begin
        turn_valid_reg <= 1'b1;
        credit_reg     <= credit_reg + 4'd1;
      end
    end else if (take && !any_live) begin
      if (keep_turn) begin
        credit_reg <= credit_reg - 4'd1;
      end else begin
        turn_valid_reg <= 1'b1;
        turn_queue_reg <= batch_queue;
        credit_reg     <= (turn_weight == 4'd0) ? 4'd0 : turn_weight - 4'd1;
      end
    end else if (!batch_request[turn_queue_reg] && !refunded_reg) begin
      // A queue that stops being eligible as a batch queue loses its turn
      turn_valid_reg <= 1'b0;
    end
  end

endmodule
