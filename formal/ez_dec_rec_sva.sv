// Record order and held MB checker bound onto every ez_dec_rec, a list of the beats due beside it.
module ez_dec_rec_sva #(
    parameter integer HOLD_BIT = 120
) (
    input wire         clk,
    input wire         aresetn,
    input wire         start,
    input wire         stream,
    input wire [ 27:0] out_cap_beats,
    input wire [  3:0] job_queue,
    input wire         rec_valid,
    input wire         rec_ready,
    input wire [127:0] rec_data,
    input wire [  1:0] rec_kind,
    input wire         overflow,
    input wire [ 17:0] overflow_mb,
    input wire         done_valid,
    input wire [ 31:0] done_bytes,
    input wire [ 17:0] done_mb_count,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [127:0] m_axis_tdata,
    input wire [  3:0] m_axis_tid,
    input wire         m_axis_tlast,
    input wire         wr_valid,
    input wire         wr_ready,
    input wire [127:0] wr_data,
    input wire         wr_last,
    input wire [  4:0] wr_bytes
);

  localparam [1:0] KIND_BODY = 2'd0;
  localparam [1:0] KIND_HEADER = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [1:0] KIND_TRAILER = 2'd3;
  localparam integer LIST = 1024;

  wire rec_fire = rec_valid && rec_ready;
  wire body_in = rec_fire && rec_kind == KIND_BODY;
  wire header_in = rec_fire && rec_kind == KIND_HEADER;
  wire drop_in = rec_fire && rec_kind == KIND_DROP;
  wire trailer_in = rec_fire && rec_kind == KIND_TRAILER;
  wire hold_in = rec_data[HOLD_BIT];
  wire [17:0] rec_addr = rec_data[17:0];

  wire axis_fire = m_axis_tvalid && m_axis_tready;
  wire wr_fire = wr_valid && wr_ready;
  wire out_fire = axis_fire || wr_fire;
  wire [127:0] out_data = m_axis_tvalid ? m_axis_tdata : wr_data;
  wire out_last = m_axis_tvalid ? m_axis_tlast : wr_last;

  // BEATS DUE
  // Each beat is written at its place in the output order as it arrives: a
  // header at the MB's first place and its body beats behind it. A held top
  // MB takes the place ahead of its bottom MB. Only a released MB or a trailer
  // moves the end of the list, so the places of a dropped MB are written over.
  logic [127:0] due_data[LIST];
  logic due_last[LIST];
  logic due_empty[LIST];
  logic due_stream[LIST];
  logic [3:0] due_queue[LIST];
  logic [31:0] due_bytes[LIST];
  int due_head;
  int due_tail;

  // JOB STATE
  // An MB fits when the job's released beats, its own and the trailer fit in
  // out_cap. A held top MB is taken without a check, and its beat counts
  // with its bottom MB's beats.
  logic job_stream;
  logic [3:0] job_queue_now;
  int cap_beats;
  int body_beats;
  int job_beats;
  int job_mbs;
  logic held;
  int held_place;
  logic [17:0] held_addr;
  logic over;
  logic [17:0] over_mb;
  logic dropped;
  int dropped_place;
  logic done_due;
  logic [17:0] done_count_due;
  logic [31:0] done_bytes_due;

  // BEATS GIVEN BACK
  // The last beats of MBs that were dropped or did not fit, a held top MB
  // dropped with its bottom included, are kept to be looked for at the
  // output. A released held MB is followed until the next slice starts,
  // because a later slice may hold an equal header.
  localparam integer GONE = 1024;
  logic [127:0] taken_data[$];
  logic [127:0] gone_data[$];
  logic [127:0] held_data;
  logic held_followed;
  int held_sent;

  wire [31:0] mb_beats = 32'(body_beats + 1);
  wire fits = job_stream || job_beats + mb_beats + (held ? 1 : 0) + 1 <= cap_beats;
  wire trailer_fits = job_stream || job_beats + 1 <= cap_beats;
  wire release_in = header_in && !over && (fits || hold_in);
  wire [31:0] mb_place = 32'(due_tail + (held ? 1 : 0));
  wire [127:0] trailer_due = {
    rec_data[127:48], job_queue_now, rec_data[43:26], 18'(job_mbs), rec_data[7:0]
  };
  wire [31:0] job_bytes = 32'((job_beats + (trailer_fits ? 1 : 0)) * 16);

  always @(posedge clk) begin
    if (!aresetn) begin
      due_head   <= 0;
      due_tail   <= 0;
      held_sent  <= 0;
      held_followed <= 1'b0;
      taken_data.delete();
      gone_data.delete();
      body_beats <= 0;
      held       <= 1'b0;
      over       <= 1'b0;
      dropped    <= 1'b0;
      done_due   <= 1'b0;
    end else begin
      if (start) begin
        job_stream <= stream;
        job_queue_now <= job_queue;
        cap_beats <= int'(out_cap_beats);
        body_beats <= 0;
        job_beats <= 0;
        job_mbs <= 0;
        over <= 1'b0;
        dropped <= 1'b0;
      end

      if (body_in && !over) taken_data.push_back(rec_data);
      if (header_in && !over) taken_data.push_back(rec_data & ~(128'd1 << HOLD_BIT));
      if (header_in && !over && !hold_in && !fits || drop_in) begin
        foreach (taken_data[i]) gone_data.push_back(taken_data[i]);
        if (drop_in && held) gone_data.push_back(held_data);
      end
      if (header_in || drop_in || trailer_in) taken_data.delete();
      while (gone_data.size() > GONE) void'(gone_data.pop_front());
      if (start) held_followed <= 1'b0;
      if (release_in && hold_in) begin
        held_data <= rec_data & ~(128'd1 << HOLD_BIT);
        held_followed <= 1'b1;
        held_sent <= 0;
      end
      if (out_fire && held_followed && out_data === held_data) held_sent <= held_sent + 1;

      if (body_in) begin
        body_beats <= body_beats + 1;
        due_data[(mb_place+1+body_beats)%LIST] <= rec_data;
        due_last[(mb_place+1+body_beats)%LIST] <= 1'b0;
        due_stream[(mb_place+1+body_beats)%LIST] <= job_stream;
        due_queue[(mb_place+1+body_beats)%LIST] <= job_queue_now;
      end

      if (header_in) begin
        body_beats <= 0;
        due_data[mb_place%LIST] <= rec_data & ~(128'd1 << HOLD_BIT);
        due_last[mb_place%LIST] <= 1'b0;
        due_stream[mb_place%LIST] <= job_stream;
        due_queue[mb_place%LIST] <= job_queue_now;
      end
      if (header_in && !over && !hold_in && !fits) begin
        over <= 1'b1;
        over_mb <= held ? held_addr : rec_addr;
      end
      if (release_in && !hold_in) job_beats <= job_beats + mb_beats + (held ? 1 : 0);
      if (release_in && hold_in) begin
        held <= 1'b1;
        held_place <= due_tail;
        held_addr <= rec_addr;
      end
      if (release_in && !hold_in) begin
        held <= 1'b0;
        job_mbs <= job_mbs + 1 + (held ? 1 : 0);
        due_tail <= (mb_place + mb_beats) % LIST;
      end

      if (drop_in) begin
        body_beats <= 0;
        dropped <= held;
        dropped_place <= held_place;
        held <= 1'b0;
      end

      if (trailer_in) begin
        due_data[due_tail] <= trailer_due;
        due_last[due_tail] <= 1'b1;
        due_empty[due_tail] <= !trailer_fits;
        due_stream[due_tail] <= job_stream;
        due_queue[due_tail] <= job_queue_now;
        due_bytes[due_tail] <= job_bytes;
        due_tail <= (due_tail + 1) % LIST;
      end

      if (out_fire) due_head <= (due_head + 1) % LIST;
      done_due <= out_fire && due_last[due_head];
      done_count_due <= due_data[due_head][25:8];
      done_bytes_due <= due_bytes[due_head];
    end
  end

  // DECODE ENGINE RULES
  hold_only_on_top :
  assert property (@(posedge clk) disable iff (!aresetn)
      header_in && hold_in |-> !rec_addr[0] && body_beats == 0 && (!held || over))
  else $error("MB %0d held, not the first beat of a top MB", $sampled(rec_addr));

  trailer_after_release :
  assert property (@(posedge clk) disable iff (!aresetn) trailer_in |-> !held)
  else $error("trailer taken while MB %0d is held", $sampled(held_addr));

  // EVERY BEAT RELEASED ONCE, IN ORDER
  beat_released :
  assert property (@(posedge clk) disable iff (!aresetn) out_fire |-> due_head != due_tail)
  else $error("beat %h sent with no beat released", $sampled(out_data));

  one_port :
  assert property (@(posedge clk) disable iff (!aresetn) !(m_axis_tvalid && wr_valid))
  else $error("both output ports valid");

  beat_data_kept :
  assert property (@(posedge clk) disable iff (!aresetn) out_fire |->
      out_data === due_data[due_head] && out_last == due_last[due_head])
  else
    $error(
        "beat %h last %b sent, expected %h last %b",
        $sampled(out_data),
        $sampled(out_last),
        $sampled(due_data[due_head]),
        $sampled(due_last[due_head])
    );

  beat_on_job_port :
  assert property (@(posedge clk) disable iff (!aresetn) out_fire |->
      (due_stream[due_head] ? axis_fire && m_axis_tid == due_queue[due_head] : wr_fire))
  else $error("beat %h sent on the port of another job", $sampled(out_data));

  beat_bytes :
  assert property (@(posedge clk) disable iff (!aresetn) wr_fire |->
      wr_bytes == (due_last[due_head] && due_empty[due_head] ? 5'd0 : 5'd16))
  else $error("%0d bytes in a beat", $sampled(wr_bytes));

  // HELD TOP MB
  held_not_sent_early :
  assert property (@(posedge clk) disable iff (!aresetn) out_fire && held |-> due_head != held_place)
  else $error("held MB %0d sent before its bottom MB", $sampled(held_addr));

  held_dropped_not_sent :
  assert property (@(posedge clk) disable iff (!aresetn)
      out_fire && dropped && due_head == dropped_place |-> out_last)
  else $error("dropped held MB sent in place of the trailer");

  // MBs GIVEN BACK
  function automatic bit is_gone(input logic [127:0] data);
    foreach (gone_data[i]) if (gone_data[i] === data) return 1'b1;
    return 1'b0;
  endfunction

  aborted_not_sent :
  assert property (@(posedge clk) disable iff (!aresetn)
      out_fire && !out_last && out_data !== due_data[due_head] |-> !is_gone(out_data))
  else $error("beat %h of a dropped MB sent", $sampled(out_data));

  held_released_once :
  assert property (@(posedge clk) disable iff (!aresetn)
      out_fire && !out_last && held_followed && out_data === held_data |-> held_sent == 0)
  else $error("held MB %h sent twice", $sampled(held_data));

  // OVERFLOW AND DONE
  overflow_when_full :
  assert property (@(posedge clk) disable iff (!aresetn) overflow == over)
  else $error("overflow %b, expected %b", $sampled(overflow), $sampled(over));

  overflow_at_mb :
  assert property (@(posedge clk) disable iff (!aresetn) over |-> overflow_mb == over_mb)
  else $error("overflow at MB %0d, expected %0d", $sampled(overflow_mb), $sampled(over_mb));

  done_with_counts :
  assert property (@(posedge clk) disable iff (!aresetn) done_due |->
      done_valid && done_mb_count == done_count_due && done_bytes == done_bytes_due)
  else
    $error(
        "done with %0d MBs and %0d bytes, expected %0d and %0d",
        $sampled(done_mb_count),
        $sampled(done_bytes),
        $sampled(done_count_due),
        $sampled(done_bytes_due)
    );

  // REACH
  held_released :
  cover property (@(posedge clk) disable iff (!aresetn) header_in && held && !hold_in && release_in);
  held_dropped :
  cover property (@(posedge clk) disable iff (!aresetn) drop_in && held);

endmodule

bind ez_dec_rec ez_dec_rec_sva #(
    .HOLD_BIT(EZ_DEC_HOLD)
) u_dec_rec_sva (
    .clk          (clk),
    .aresetn      (aresetn),
    .start        (start),
    .stream       (stream),
    .out_cap_beats(out_cap[31:4]),
    .job_queue    (job_queue),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .rec_kind     (rec_kind),
    .overflow     (overflow),
    .overflow_mb  (overflow_mb),
    .done_valid   (done_valid),
    .done_bytes   (done_bytes),
    .done_mb_count(done_mb_count),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tlast (m_axis_tlast),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (wr_last),
    .wr_bytes     (wr_bytes)
);
