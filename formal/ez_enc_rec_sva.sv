// Record order and MBAFF pair rule checker bound onto every ez_enc_rec.
module ez_enc_rec_sva (
    input wire         clk,
    input wire         aresetn,
    input wire         job_valid,
    input wire         job_ready,
    input wire [533:0] job,
    input wire         done_valid,
    input wire [  7:0] done_status,
    input wire [ 17:0] done_mb_count,
    input wire [ 17:0] done_err_mb,
    input wire         rb_valid,
    input wire         rb_ready,
    input wire [127:0] rb_data,
    input wire [  2:0] rb_kind,
    input wire         rb_mb_last,
    input wire         hold_valid,
    input wire [  2:0] job_state,
    input wire         column_busy,
    input wire         hold_last,
    input wire         hold_cut,
    input wire         hold_short,
    input wire         hold_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  `include "ez_enc_bin_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] J_RUN = 3'd1;

  wire job_take = job_valid && job_ready;
  wire job_mbaff = job[EZ_J_DESC+EZ_D_MBAFF];
  wire [17:0] job_first = job[EZ_J_DESC+EZ_D_FIRST_MB+:18];
  wire [9:0] job_width = job[EZ_J_DESC+EZ_D_WIDTH+:10];

  // SLICE TRACKING
  // Pairs and columns are followed from the headers passed. The flag of the
  // pair above is kept per pair column.
  logic mbaff;
  logic [17:0] first_mb;
  logic [17:0] pic_size;
  logic [9:0] width;
  logic [9:0] column;  // pair column of the current pair
  logic [17:0] pairs;  // pairs of the slice passed
  logic [17:0] records;  // records passed
  logic top_field;
  logic top_skip;
  logic left_field;
  logic column_field[0:1023];
  logic fail_seen;  // a record was held back by the checks below
  logic [17:0] fail_mb;
  logic [17:0] fail_count;

  wire [17:0] position = first_mb + records;
  wire bottom = mbaff && position[0];
  wire left_in_slice = pairs != 18'd0 && column != 10'd0;
  wire above_in_slice = pairs >= {8'd0, width};
  wire inferred = left_in_slice ? left_field : above_in_slice ? column_field[column] : 1'b0;

  wire [17:0] hdr_addr = rb_data[EZ_R_MB_ADDR+:18];
  wire hdr_field = rb_data[EZ_R_FIELD];
  wire hdr_skip = rb_data[EZ_R_SKIP];
  wire pair_bad = bottom && (hdr_field != top_field || (top_skip && hdr_skip && hdr_field != inferred));
  wire hdr_bad = hdr_addr != position || hdr_addr >= pic_size || (hdr_field && !mbaff) || pair_bad;

  // the beat in the hold register is judged in this cycle
  wire decide = hold_valid && job_state == J_RUN && !column_busy;
  wire clean_end = hold_last && !hold_cut && !hold_short && !hold_err;
  wire header_fails = decide && rb_kind == EZ_RB_HDR && hdr_bad;
  wire top_ends = decide && rb_mb_last && clean_end && mbaff && !bottom;
  wire record_fails = (header_fails && !hold_cut) || top_ends;

  wire pass = rb_valid && rb_ready && rb_kind != EZ_RB_FAIL;
  wire header_pass = pass && rb_kind == EZ_RB_HDR;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      mbaff <= 1'b0;
      fail_seen <= 1'b0;
      records <= 18'd0;
    end else if (job_take) begin
      mbaff <= job_mbaff;
      first_mb <= job_mbaff ? {job_first[16:0], 1'b0} : job_first;
      pic_size <= job[EZ_J_DESC+EZ_D_PIC_SIZE+:18];
      width <= job_width;
      column <= (job_width == 10'd0) ? 10'd0 : 10'(job_first % job_width);
      pairs <= 18'd0;
      records <= 18'd0;
      left_field <= 1'b0;
      fail_seen <= 1'b0;
    end else begin
      if (pass && rb_mb_last) records <= records + 18'd1;
      if (header_pass && mbaff && !bottom) begin
        top_field <= hdr_field;
        top_skip  <= hdr_skip;
      end
      if (header_pass && bottom) begin
        left_field <= top_field;
        column_field[column] <= top_field;
        column <= (column == width - 10'd1) ? 10'd0 : column + 10'd1;
        pairs <= pairs + 18'd1;
      end
      if (record_fails && !fail_seen) begin
        fail_seen  <= 1'b1;
        fail_mb    <= position;
        fail_count <= records;
      end
    end
  end

  // RECORDS IN ORDER
  header_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) header_pass |-> hdr_addr == position)
  else $error("record of MB %0d passed where MB %0d is due", $sampled(hdr_addr), $sampled(position));

  done_whole :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid && done_status == EZ_ST_OK |->
      done_mb_count == records && !(mbaff && records[0]))
  else
    $error(
        "slice done with %0d MBs after %0d records passed, MBAFF %b",
        $sampled(done_mb_count),
        $sampled(records),
        $sampled(mbaff)
    );

  // PAIR RULES
  bad_header_held :
  assert property (@(posedge clk) disable iff (!aresetn) header_fails |-> !rb_valid)
  else $error("the header of MB %0d passed against the pair or address rules", $sampled(position));

  bad_header_fails :
  assert property (@(posedge clk) disable iff (!aresetn) header_fails |=> rb_valid && rb_kind == EZ_RB_FAIL)
  else $error("no fail item after the bad header of MB %0d", $past(position));

  top_end_held :
  assert property (@(posedge clk) disable iff (!aresetn) top_ends |-> !rb_valid ##1 rb_valid && rb_kind == EZ_RB_FAIL)
  else $error("an MBAFF slice ended after the top MB %0d without a fail item", $sampled(position));

  done_record_error :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid && fail_seen |->
      done_status == EZ_ST_ENC_RECORD && done_err_mb == fail_mb && done_mb_count == fail_count)
  else
    $error(
        "slice done with status %h at MB %0d after %0d MBs, expected ENC_RECORD at MB %0d after %0d",
        $sampled(done_status),
        $sampled(done_err_mb),
        $sampled(done_mb_count),
        $sampled(fail_mb),
        $sampled(fail_count)
    );

endmodule

bind ez_enc_rec ez_enc_rec_sva u_enc_rec_sva (
    .clk          (clk),
    .aresetn      (aresetn),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job          (job),
    .done_valid   (done_valid),
    .done_status  (done_status),
    .done_mb_count(done_mb_count),
    .done_err_mb  (done_err_mb),
    .rb_valid     (rb_valid),
    .rb_ready     (rb_ready),
    .rb_data      (rb_data),
    .rb_kind      (rb_kind),
    .rb_mb_last   (rb_mb_last),
    .hold_valid   (hold_valid_reg),
    .job_state    (job_state_reg),
    .column_busy  (column_busy_reg),
    .hold_last    (hold_last_reg),
    .hold_cut     (hold_cut_reg),
    .hold_short   (hold_short_reg),
    .hold_err     (hold_err_reg)
);
