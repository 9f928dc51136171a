// Checker bound onto the encode record reader.
module ez_enc_rec_chk (
    clk,
    aresetn,
    job_valid,
    job_ready,
    job,
    done_valid,
    sx_ready,
    sx_active,
    rd_ready,
    ej_start,
    ej_job,
    ej_ctx_init_start,
    pk_done_valid,
    est_done_valid,
    cv_done_valid
);

  `include "ez_defs.vh"

  input wire clk;
  input wire aresetn;
  input wire job_valid;
  input wire job_ready;
  input wire [EZ_JOB_W-1:0] job;
  input wire done_valid;
  input wire sx_ready;
  input wire sx_active;
  input wire rd_ready;
  input wire ej_start;
  input wire [EZ_JOB_W-1:0] ej_job;
  input wire ej_ctx_init_start;
  input wire pk_done_valid;
  input wire est_done_valid;
  input wire cv_done_valid;

  wire  job_take = job_valid && job_ready;

  // JOB TRACKING
  logic running;
  logic packer_done;
  logic coder_done;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      running <= 1'b0;
      packer_done <= 1'b0;
      coder_done <= 1'b0;
    end else begin
      if (job_take) begin
        running <= 1'b1;
        packer_done <= 1'b0;
        coder_done <= 1'b0;
      end else if (done_valid) begin
        running <= 1'b0;
      end
      if (running && pk_done_valid) packer_done <= 1'b1;
      if (running && (ej_job[EZ_J_DESC+EZ_D_ENTROPY] ? cv_done_valid : est_done_valid))
        coder_done <= 1'b1;
    end
  end

  one_job :
  assert property (@(posedge clk) disable iff (!aresetn) running && !done_valid |-> !job_ready)
  else $error("record reader ready for a job while one runs");

  start_follows_take :
  assert property (@(posedge clk) disable iff (!aresetn) job_take |=> ej_start && ej_job == $past(
      job
  ))
  else $error("ej_start or ej_job does not follow the job handshake");

  done_after_packer :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> running && packer_done)
  else $error("done before the packer finished the job");

  done_after_coder :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> coder_done)
  else $error("done before the estimate or the CAVLC encoder's done");

  no_init_for_cavlc :
  assert property (@(posedge clk) disable iff (!aresetn) ej_ctx_init_start |-> !ej_job[EZ_J_DESC+EZ_D_ENTROPY])
  else $error("context init started for a CAVLC job");

  // INPUT SOURCE
  stream_only :
  assert property (@(posedge clk) disable iff (!aresetn) sx_ready || sx_active |->
      running && ej_job[EZ_J_STREAM])
  else $error("stream input read outside a stream job");

  dram_only :
  assert property (@(posedge clk) disable iff (!aresetn) rd_ready |-> running && !ej_job[EZ_J_STREAM])
  else $error("DRAM records read outside a DRAM job");

  control_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(
      {job_ready, done_valid, sx_ready, sx_active, rd_ready, ej_start}
  ))
  else $error("record reader control is unknown");

endmodule

bind ez_enc_rec ez_enc_rec_chk u_enc_rec_chk (
    .clk              (clk),
    .aresetn          (aresetn),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job              (job),
    .done_valid       (done_valid),
    .sx_ready         (sx_ready),
    .sx_active        (sx_active),
    .rd_ready         (rd_ready),
    .ej_start         (ej_start),
    .ej_job           (ej_job),
    .ej_ctx_init_start(ej_ctx_init_start),
    .pk_done_valid    (pk_done_valid),
    .est_done_valid   (est_done_valid),
    .cv_done_valid    (cv_done_valid)
);
