// Checker bound onto ez_dec_front: handshakes, flush, word format and one error per job.
module ez_dec_front_chk (
    clk,
    aresetn,
    job_start,
    active,
    reading,
    rd_valid,
    rd_ready,
    rd_data,
    rd_last,
    rd_bytes,
    rd_err,
    rd_flush,
    rbsp_valid,
    rbsp_ready,
    rbsp_data,
    rbsp_last,
    rbsp_bits,
    fe_drain,
    fe_err_valid,
    fe_err_code,
    fe_done
);

  input wire clk;
  input wire aresetn;
  input wire job_start;
  input wire active;
  input wire reading;  // the job's input is not all taken yet
  input wire rd_valid;
  input wire rd_ready;
  input wire [127:0] rd_data;
  input wire rd_last;
  input wire [4:0] rd_bytes;
  input wire rd_err;
  input wire rd_flush;
  input wire rbsp_valid;
  input wire rbsp_ready;
  input wire [31:0] rbsp_data;
  input wire rbsp_last;
  input wire [5:0] rbsp_bits;
  input wire fe_drain;
  input wire fe_err_valid;
  input wire [7:0] fe_err_code;
  input wire fe_done;

  // Offers are checked from the second cycle after reset, because a one-cycle
  // reset pulse that meets an offer would otherwise count as a change.
  logic out_of_reset = 1'b0;
  always @(posedge clk) out_of_reset <= aresetn;

  // HANDSHAKES
  // A flush takes the beat on offer away, and a drain the word on offer. A
  // beat offered while the front is not reading belongs to a job that is not
  // handed over yet, and a replacement may take it back.
  rd_held :
  assert property (@(posedge clk) disable iff (!aresetn || !out_of_reset)
      rd_valid && !rd_ready && !rd_flush && reading |=> rd_valid && $stable(
      {rd_data, rd_last, rd_bytes, rd_err}
  ))
  else $error("read beat changed before it was taken");

  rbsp_held :
  assert property (@(posedge clk) disable iff (!aresetn || !out_of_reset)
      rbsp_valid && !rbsp_ready && !fe_drain |=> rbsp_valid && $stable(
      {rbsp_data, rbsp_last, rbsp_bits}
  ))
  else $error("RBSP word changed before it was taken");

  flush_takes_nothing :
  assert property (@(posedge clk) disable iff (!aresetn) rd_flush |-> !rd_ready)
  else $error("beat taken in a flush cycle");

  flush_is_pulse :
  assert property (@(posedge clk) disable iff (!aresetn) rd_flush |=> !rd_flush)
  else $error("flush held for two cycles");

  // WORD FORMAT
  full_words :
  assert property (@(posedge clk) disable iff (!aresetn)
      rbsp_valid && !rbsp_last |-> rbsp_bits == 6'd32)
  else $error("word that is not the last with %0d bits", rbsp_bits);

  last_word_bits :
  assert property (@(posedge clk) disable iff (!aresetn) rbsp_valid && rbsp_last |-> rbsp_bits <= 6'd32)
  else $error("last word with %0d bits", rbsp_bits);

  // JOB RULES
  start_when_idle :
  assert property (@(posedge clk) disable iff (!aresetn) job_start |-> !active)
  else $error("job_start while a job is running");

  nothing_when_idle :
  assert property (@(posedge clk) disable iff (!aresetn) !active |-> !rd_ready && !rbsp_valid && !rd_flush)
  else $error("front end busy without a job");

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!aresetn) fe_done |=> !fe_done)
  else $error("fe_done held for two cycles");

  error_known :
  assert property (@(posedge clk) disable iff (!aresetn)
      fe_err_valid |-> fe_err_code inside {8'h02, 8'h20, 8'h21, 8'h24, 8'h25})
  else $error("unexpected error code %02x", fe_err_code);

  int errors_in_job;
  int lasts_in_job;

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      errors_in_job <= 0;
      lasts_in_job  <= 0;
    end else begin
      if (fe_err_valid) errors_in_job <= errors_in_job + 1;
      if (rbsp_valid && rbsp_ready && rbsp_last) lasts_in_job <= lasts_in_job + 1;
      if (fe_err_valid && (errors_in_job != 0)) $error("second error in one job");
      if (rbsp_valid && rbsp_ready && rbsp_last && (lasts_in_job != 0))
        $error("second last word in one job");
    end
  end

endmodule

bind ez_dec_front ez_dec_front_chk u_dec_front_chk (
    .clk         (clk),
    .aresetn     (aresetn),
    .job_start   (job_start),
    .active      (active_reg),
    .reading     (active_reg && !in_done_reg),
    .rd_valid    (rd_valid),
    .rd_ready    (rd_ready),
    .rd_data     (rd_data),
    .rd_last     (rd_last),
    .rd_bytes    (rd_bytes),
    .rd_err      (rd_err),
    .rd_flush    (rd_flush),
    .rbsp_valid  (rbsp_valid),
    .rbsp_ready  (rbsp_ready),
    .rbsp_data   (rbsp_data),
    .rbsp_last   (rbsp_last),
    .rbsp_bits   (rbsp_bits),
    .fe_drain    (fe_drain),
    .fe_err_valid(fe_err_valid),
    .fe_err_code (fe_err_code),
    .fe_done     (fe_done)
);
