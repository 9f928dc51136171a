// Bound checker of the rate estimator: query latency and the slice estimate.
module ez_rate_est_chk (
    input wire        clk,
    input wire        aresetn,
    input wire        query_valid,
    input wire        resp_valid,
    input wire        job_start,
    input wire        e3_valid,
    input wire [45:0] estimate,  // est_bits, EZ_EST_W wide
    input wire        tap_end,
    input wire        done_valid
);

  // QUERY LATENCY
  // Antecedents also sample aresetn, since a one-cycle reset can end before
  // disable iff sees it.
  answered_after_three :
  assert property (@(posedge clk) disable iff (!aresetn) aresetn && query_valid |-> ##3 resp_valid)
  else $error("rate query not answered three cycles later");

  answer_has_query :
  assert property (@(posedge clk) disable iff (!aresetn) resp_valid |-> $past(query_valid, 3))
  else $error("rate answer with no query three cycles earlier");

  response_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(resp_valid))
  else $error("rate_resp_valid is unknown");

  // SLICE ESTIMATE
  estimate_monotonic :
  assert property (@(posedge clk) disable iff (!aresetn) aresetn && !job_start |=> estimate >= $past(
      estimate
  ))
  else $error("slice estimate fell within a job");

  estimate_still :
  assert property (@(posedge clk) disable iff (!aresetn) aresetn && !job_start && !e3_valid |=> $stable(
      estimate
  ))
  else $error("slice estimate changed with no increment");

  done_follows_end :
  assert property (@(posedge clk) disable iff (!aresetn) aresetn && tap_end |=> done_valid)
  else $error("estimate done not in the cycle after the encoder's done");

endmodule

bind ez_rate_est ez_rate_est_chk u_ez_rate_est_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .query_valid   (query_valid),
    .resp_valid    (resp_valid),
    .job_start     (job_start),
    .e3_valid      (e3_valid_reg),
    .estimate      (estimate),
    .tap_end       (tap_end),
    .done_valid    (done_valid)
);
