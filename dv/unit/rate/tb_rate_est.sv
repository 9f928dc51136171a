module tb_rate_est;

  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SETTINGS
  // A long job of heavy bundles passes 2^32 in about 90,000 taps.
  int long_taps = 120000;
  int short_jobs = 6;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  logic query_valid = 1'b0;
  logic [EZ_RATE_LANES*EZ_CTX_IDX_W-1:0] query_ctx = '0;
  logic [EZ_RATE_LANES-1:0] query_bin = '0;
  logic resp_valid;
  logic [EZ_RATE_LANES*EZ_RATE_COST_W-1:0] resp_cost;
  logic [EZ_QUEUE_W-1:0] resp_queue;
  logic [EZ_MB_ADDR_W-1:0] resp_mb_addr;
  logic job_start = 1'b0;
  logic [2:0] job_header_phase = 3'd0;
  logic tap_valid = 1'b0;
  logic [1:0] tap_bins = 2'd0;
  logic [5:0] tap_state0 = 6'd0;
  logic tap_lps0 = 1'b0;
  logic [5:0] tap_state1 = 6'd0;
  logic tap_lps1 = 1'b0;
  logic [1:0] tap_flushes = 2'd0;
  logic [4:0] tap_bypass = 5'd0;
  logic tap_raw = 1'b0;
  logic tap_align_valid = 1'b0;
  logic [2:0] tap_align_bits = 3'd0;
  logic tap_end = 1'b0;
  logic done_valid;
  logic [EZ_EST_W-1:0] done_est;

  ez_rate_est dut (
      .clk             (clk),
      .aresetn         (aresetn),
      .query_valid     (query_valid),
      .query_ctx       (query_ctx),
      .query_bin       (query_bin),
      .resp_valid      (resp_valid),
      .resp_cost       (resp_cost),
      .resp_queue      (resp_queue),
      .resp_mb_addr    (resp_mb_addr),
      .snap_state      ({EZ_CTX_BANK_W{1'b0}}),
      .snap_queue      ({EZ_QUEUE_W{1'b0}}),
      .snap_mb_addr    ({EZ_MB_ADDR_W{1'b0}}),
      .job_start       (job_start),
      .job_header_phase(job_header_phase),
      .tap_valid       (tap_valid),
      .tap_bins        (tap_bins),
      .tap_state0      (tap_state0),
      .tap_lps0        (tap_lps0),
      .tap_state1      (tap_state1),
      .tap_lps1        (tap_lps1),
      .tap_flushes     (tap_flushes),
      .tap_bypass      (tap_bypass),
      .tap_raw         (tap_raw),
      .tap_align_valid (tap_align_valid),
      .tap_align_bits  (tap_align_bits),
      .tap_end         (tap_end),
      .done_valid      (done_valid),
      .done_est        (done_est)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // INDEPENDENT COST
  // The cost of a bin is taken from the probability of the state, as the
  // interface specification gives it, not from the design's table.
  function automatic longint bin_cost(input int state, input bit lps);
    real q;
    real p;
    if (state == 63) return lps ? 0 : 2;
    q = 0.5 * ((0.01875 / 0.5) ** (state / 63.0));
    p = lps ? q : 1.0 - q;
    return longint'($floor(-256.0 * $ln(p) / $ln(2.0) + 0.5));
  endfunction

  // STIMULUS
  longint expected;

  task automatic start_job(input int phase);
    @(negedge clk);
    job_start = 1'b1;
    job_header_phase = phase[2:0];
    expected = longint'((8 - phase) % 8) * 256;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // heavy: most taps carry a raw beat and full bypass and flush counts
  task automatic tap(input bit heavy);
    tap_valid = 1'b1;
    tap_bins = heavy ? 2'd2 : 2'($urandom_range(0, 2));
    tap_state0 = heavy ? 6'($urandom_range(50, 62)) : 6'($urandom_range(0, 63));
    tap_lps0 = heavy ? 1'b1 : 1'($urandom);
    tap_state1 = heavy ? 6'($urandom_range(50, 62)) : 6'($urandom_range(0, 63));
    tap_lps1 = heavy ? 1'b1 : 1'($urandom);
    tap_flushes = heavy ? 2'd2 : 2'($urandom_range(0, 2));
    tap_bypass = heavy ? 5'd31 : 5'($urandom);
    tap_raw = heavy ? ($urandom_range(0, 9) != 0) : ($urandom_range(0, 7) == 0);
    tap_align_valid = ($urandom_range(0, 15) == 0);
    tap_align_bits = 3'($urandom);
    if (tap_bins >= 2'd1) expected += bin_cost(tap_state0, tap_lps0);
    if (tap_bins == 2'd2) expected += bin_cost(tap_state1, tap_lps1);
    expected += 256 * (longint'(tap_bypass) + 10 * longint'(tap_flushes) + (tap_raw ? 128 : 0));
    if (tap_align_valid) expected += 256 * longint'(tap_align_bits);
  endtask

  task automatic run_job(input int taps, input bit heavy, input string what);
    start_job($urandom_range(0, 7));
    for (int i = 0; i < taps; i++) begin
      @(negedge clk);
      if ($urandom_range(0, 9) < 8) tap(heavy);
      else begin
        tap_valid = 1'b0;
        tap_align_valid = 1'b0;
      end
    end
    @(negedge clk);
    tap_valid = 1'b0;
    tap_align_valid = 1'b0;
    repeat (5) @(negedge clk);
    tap_end = 1'b1;
    @(negedge clk);
    tap_end = 1'b0;
    if (!done_valid) fail($sformatf("%s: no done after the end", what));
    else if (done_est != expected[EZ_EST_W-1:0] || (expected >> EZ_EST_W) != 0)
      fail($sformatf("%s: estimate %0d, expected %0d", what, done_est, expected));
    else $display("%s: estimate %0d matches", what, done_est);
  endtask

  initial begin
    void'($urandom);
    repeat (4) @(negedge clk);
    aresetn = 1'b1;

    run_job(long_taps, 1'b1, "long job");
    if (expected <= 64'hFFFF_FFFF)
      fail($sformatf("long job summed %0d, short of the old 32-bit limit", expected));

    for (int j = 0; j < short_jobs; j++)
      run_job($urandom_range(1, 400), 1'b0, $sformatf("short job %0d", j));

    // A second long job starts from zero again
    run_job(long_taps, 1'b1, "second long job");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
