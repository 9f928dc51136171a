// Testbench probe of a coder's bin or element handshake, bound into the coder.
module ez_bin_probe #(
    parameter int PATH = 0
) (
    input logic clk,
    input logic aresetn,
    input logic start,
    input logic fire
);
  import ez_tb_pkg::*;

  // A start and a bin in one cycle put the bin in the new run.
  always @(posedge clk) begin
    if (!aresetn) begin
      ez_bin_log::clear(PATH);
    end else begin
      if (start) ez_bin_log::open(PATH, $realtime);
      if (fire) ez_bin_log::bin(PATH, $realtime);
    end
  end
endmodule

// CODER PROBES
bind ez_enc_bae ez_bin_probe #(
    .PATH(0)
) u_bin_probe (
    .clk    (clk),
    .aresetn(aresetn),
    .start  (job_start),
    .fire   (bnd_valid && bnd_ready)
);

bind ez_cavlc_enc_pack ez_bin_probe #(
    .PATH(1)
) u_bin_probe (
    .clk    (clk),
    .aresetn(aresetn),
    .start  (job_start),
    .fire   (cd_valid && cd_ready)
);

bind ez_dec_bad ez_bin_probe #(
    .PATH(2)
) u_bin_probe (
    .clk    (clk),
    .aresetn(aresetn),
    .start  (flush),
    .fire   (req_valid && req_ready)
);

// The CAVLC decoder hands on a record beat as the elements of its MB are decoded.
bind ez_cavlc_dec ez_bin_probe #(
    .PATH(3)
) u_bin_probe (
    .clk    (clk),
    .aresetn(aresetn),
    .start  (start || kill),
    .fire   (beat_valid && beat_ready)
);
