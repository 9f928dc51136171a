// Bound checker of the slice estimate at the encoder's done, seen from the top.
module ez_rate_end_chk (
    input wire clk,
    input wire aresetn,
    input wire coder_done,
    input wire job_good,
    input wire pricing
);

  // A job that stops at a failing MB can hand its end token on while its last bins are still
  // being priced. Its est_bits is not defined, so the rule holds for jobs with no error so far,
  // whose estimate must be complete at the done.
  drained_at_end :
  assert property (@(posedge clk) disable iff (!aresetn) coder_done && job_good |-> !pricing)
  else $error("encoder's done while bins of a good job are still being priced");

endmodule

bind ez_cabac_top ez_rate_end_chk u_ez_rate_end_chk (
    .clk       (clk),
    .aresetn   (aresetn),
    .coder_done(bae_done_valid),
    .job_good  (u_enc_rec.status_reg == EZ_ST_OK),
    .pricing   (u_rate_est.e1_valid_reg || u_rate_est.e1_align_valid_reg ||
                u_rate_est.e2_valid_reg || u_rate_est.e3_valid_reg)
);
