// Formal wrapper of the decode record emitter on a small ring with a record reference and one followed beat.
module ez_dec_rec_fv (
    input wire         clk,
    input wire         aresetn,
    input wire         start,
    input wire         stream,
    input wire [ 31:0] out_cap,
    input wire [  3:0] job_queue,
    input wire [  3:0] first_mb,
    input wire         rec_valid,
    input wire [127:0] rec_data,
    input wire [  1:0] rec_kind,
    input wire         m_axis_tready,
    input wire         wr_ready,
    input wire         pick            // follows the beat taken in this cycle
);

  `include "ez_defs.vh"

  localparam [1:0] KIND_BODY = 2'd0;
  localparam [1:0] KIND_HEADER = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [1:0] KIND_TRAILER = 2'd3;

  // A 4-beat ring takes MBs of up to 2 beats.
  localparam integer RING_W = 2;
  localparam [6:0] BODY_LIMIT = 7'((1 << (RING_W - 1)) - 1);
  localparam integer MARK = 127;  // set on the followed beat alone

  wire                    rec_ready;
  wire                    overflow;
  wire [EZ_MB_ADDR_W-1:0] overflow_mb;
  wire                    done_valid;
  wire [    EZ_LEN_W-1:0] done_bytes;
  wire [EZ_MB_ADDR_W-1:0] done_mb_count;
  wire                    m_axis_tvalid;
  wire [           127:0] m_axis_tdata;
  wire [             3:0] m_axis_tid;
  wire                    m_axis_tlast;
  wire                    wr_valid;
  wire [           127:0] wr_data;
  wire                    wr_last;
  wire [             4:0] wr_bytes;

  ez_dec_rec #(
      .RING_W(RING_W)
  ) u_dut (
      .clk          (clk),
      .aresetn      (aresetn),
      .start        (start),
      .stream       (stream),
      .out_cap      (out_cap),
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

  // RESET IN THE FIRST CYCLE
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!aresetn);

  wire settled = started_reg && aresetn;

  wire rec_fire = rec_valid && rec_ready;
  wire body_in = rec_fire && rec_kind == KIND_BODY;
  wire header_in = rec_fire && rec_kind == KIND_HEADER;
  wire drop_in = rec_fire && rec_kind == KIND_DROP;
  wire trailer_in = rec_fire && rec_kind == KIND_TRAILER;
  wire hold_in = rec_data[EZ_DEC_HOLD];

  wire axis_fire = m_axis_tvalid && m_axis_tready;
  wire wr_fire = wr_valid && wr_ready;
  wire out_fire = axis_fire || wr_fire;
  wire [127:0] out_data = m_axis_tvalid ? m_axis_tdata : wr_data;
  wire out_last = m_axis_tvalid ? m_axis_tlast : wr_last;

  // JOB REFERENCE
  // An MB fits when the job's released beats, its own and the trailer fit in
  // out_cap. A held top MB is taken without a check, and its beat counts
  // with its bottom MB's beats.
  reg        in_job_reg;  // started, trailer not yet taken
  reg  [1:0] jobs_reg;  // started, trailer not yet sent
  reg        job_stream_reg;
  reg  [3:0] job_queue_reg;
  reg [27:0] cap_beats_reg;
  reg  [7:0] next_addr_reg;
  reg  [6:0] body_beats_reg;  // of the MB being taken
  reg  [7:0] job_beats_reg;
  reg  [7:0] job_mbs_reg;  // MBs released in the job
  reg        held_reg;
  reg  [7:0] held_addr_reg;
  reg        over_reg;
  reg  [7:0] over_mb_reg;
  reg        dropped_reg;
  reg  [7:0] queued_reg;  // beats released and not yet sent, trailers included

  wire [ 7:0] mb_beats = {1'b0, body_beats_reg} + 8'd1;
  wire [32:0] mb_need = {25'd0, job_beats_reg} + {25'd0, mb_beats} + {32'd0, held_reg} + 33'd1;
  wire [32:0] trailer_need = {25'd0, job_beats_reg} + 33'd1;
  wire fits = job_stream_reg || mb_need <= {5'd0, cap_beats_reg};
  wire trailer_fits = job_stream_reg || trailer_need <= {5'd0, cap_beats_reg};
  wire release_in = header_in && !over_reg && (fits || hold_in);
  wire commit_in = release_in && !hold_in;
  wire [7:0] queued_after = queued_reg - {7'd0, out_fire};
  wire [7:0] commit_beats = mb_beats + {7'd0, held_reg};

  // DECODE ENGINE RULES
  // Headers carry consecutive MB addresses. The hold bit comes only on a
  // skipped top MB, and a trailer only once no MB is held. After a drop the
  // job's trailer is all that follows, and a third job waits for the first
  // trailer to leave. Trailer bits above the index are zero.
  always @(*) begin
    if (start) assume (!in_job_reg && jobs_reg != 2'd2 && !rec_valid);
    if (rec_valid) assume (in_job_reg);
    if (rec_valid && dropped_reg) assume (rec_kind == KIND_TRAILER);
    if (rec_valid && rec_kind == KIND_BODY) assume (body_beats_reg != BODY_LIMIT);
    if (rec_valid && rec_kind == KIND_HEADER) begin
      assume (rec_data[17:0] == {10'd0, next_addr_reg});
      if (hold_in) assume (!next_addr_reg[0] && body_beats_reg == 7'd0 && (!held_reg || over_reg));
    end
    if (rec_valid && rec_kind == KIND_TRAILER) assume (!held_reg && rec_data[123:64] == 60'd0);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      in_job_reg <= 1'b0;
      jobs_reg <= 2'd0;
      body_beats_reg <= 7'd0;
      held_reg <= 1'b0;
      over_reg <= 1'b0;
      dropped_reg <= 1'b0;
      queued_reg <= 8'd0;
    end else begin
      if (start) begin
        in_job_reg <= 1'b1;
        job_stream_reg <= stream;
        job_queue_reg <= job_queue;
        cap_beats_reg <= out_cap[31:4];
        next_addr_reg <= {4'd0, first_mb};
        body_beats_reg <= 7'd0;
        job_beats_reg <= 8'd0;
        job_mbs_reg <= 8'd0;
        over_reg <= 1'b0;
        dropped_reg <= 1'b0;
      end

      if (body_in) body_beats_reg <= body_beats_reg + 7'd1;
      if (header_in || drop_in) body_beats_reg <= 7'd0;
      if (header_in) next_addr_reg <= next_addr_reg + 8'd1;

      if (commit_in) job_beats_reg <= job_beats_reg + commit_beats;
      if (header_in && !over_reg && !hold_in && !fits) begin
        over_reg <= 1'b1;
        over_mb_reg <= held_reg ? held_addr_reg : next_addr_reg;
      end
      if (release_in && hold_in) begin
        held_reg <= 1'b1;
        held_addr_reg <= next_addr_reg;
      end
      if (commit_in) begin
        held_reg <= 1'b0;
        job_mbs_reg <= job_mbs_reg + 8'd1 + {7'd0, held_reg};
      end
      if (drop_in) begin
        dropped_reg <= 1'b1;
        held_reg <= 1'b0;
      end
      if (trailer_in) in_job_reg <= 1'b0;

      queued_reg <= queued_after + (commit_in ? commit_beats : 8'd0) + {7'd0, trailer_in};
      jobs_reg <= jobs_reg + {1'b0, start} - {1'b0, out_fire && out_last};
    end
  end

  // FOLLOWED BEAT
  // The solver picks one beat as it is taken: a body beat of an MB not yet
  // complete, a header or a trailer. Once its MB is released the wrapper
  // counts the released beats ahead of it, and the beat must be the one sent
  // when that count reaches zero. A picked record beat alone carries the
  // MARK bit, so a beat of an MB that is dropped or does not fit, a held MB
  // that is dropped and a beat sent twice are all seen at the output. The
  // ring keeps the low KEPT bits and the MARK bit of each beat, so records
  // are compared on those.
  localparam integer KEPT = 2;

  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_BODY = 3'd1;  // in an MB not yet complete
  localparam [2:0] T_HELD = 3'd2;  // header of the held top MB
  localparam [2:0] T_DUE = 3'd3;  // released
  localparam [2:0] T_DROPPED = 3'd4;  // held top MB dropped with its bottom
  localparam [2:0] T_DONE = 3'd5;
  localparam [2:0] T_ABORTED = 3'd6;  // in an MB dropped or not released

  reg [  2:0] track_reg;
  reg [  7:0] track_place_reg;  // within its MB, 0 for the header
  reg [  7:0] ahead_reg;
  reg [127:0] track_data_reg;
  reg         track_trailer_reg;
  reg         track_empty_reg;
  reg         track_stream_reg;
  reg [  3:0] track_queue_reg;
  reg         track_was_held_reg;
  reg [ 31:0] track_bytes_reg;  // job's bytes, for a trailer
  reg         done_due_reg;

  wire track_hit = out_fire && ahead_reg == 8'd0;
  wire [7:0] ahead_next = ahead_reg - {7'd0, out_fire};
  wire [127:0] header_stored = rec_data & ~(128'd1 << EZ_DEC_HOLD);
  wire [127:0] trailer_sent = {
    rec_data[127:48], job_queue_reg, rec_data[43:26], 10'd0, job_mbs_reg, rec_data[7:0]
  };
  wire [31:0] job_bytes = {20'd0, job_beats_reg + {7'd0, trailer_fits}, 4'd0};
  wire marked_out = out_fire && !out_last && out_data[MARK];

  always @(*) begin
    if (body_in || header_in) assume (rec_data[MARK] == (pick && track_reg == T_IDLE));
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      track_reg <= T_IDLE;
      ahead_reg <= 8'd0;
      track_was_held_reg <= 1'b0;
      done_due_reg <= 1'b0;
    end else begin
      done_due_reg <= 1'b0;
      case (track_reg)
        T_IDLE: begin
          track_stream_reg <= job_stream_reg;
          track_queue_reg <= job_queue_reg;
          track_empty_reg <= 1'b0;
          track_trailer_reg <= 1'b0;
          if (pick && body_in) begin
            track_reg <= over_reg ? T_ABORTED : T_BODY;
            track_place_reg <= {1'b0, body_beats_reg} + 8'd1;
            track_data_reg <= rec_data;
          end else if (pick && header_in) begin
            track_reg <= !release_in ? T_ABORTED : hold_in ? T_HELD : T_DUE;
            track_place_reg <= 8'd0;
            track_data_reg <= header_stored;
            ahead_reg <= queued_after + {7'd0, held_reg};
          end else if (pick && trailer_in) begin
            track_reg <= T_DUE;
            track_data_reg <= trailer_sent;
            track_trailer_reg <= 1'b1;
            track_empty_reg <= !trailer_fits;
            track_bytes_reg <= job_bytes;
            ahead_reg <= queued_after;
          end
        end

        T_BODY: begin
          if (commit_in) begin
            track_reg <= T_DUE;
            ahead_reg <= queued_after + {7'd0, held_reg} + track_place_reg;
          end else if (header_in || drop_in || trailer_in) begin
            track_reg <= T_ABORTED;
          end
        end

        T_HELD: begin
          ahead_reg <= ahead_next;
          if (commit_in) begin
            track_reg <= T_DUE;
            track_was_held_reg <= 1'b1;
          end else if (drop_in) begin
            track_reg <= T_DROPPED;
          end
        end

        T_DUE, T_DROPPED: begin
          ahead_reg <= ahead_next;
          if (track_hit) begin
            track_reg <= T_DONE;
            done_due_reg <= track_reg == T_DUE && track_trailer_reg;
          end
        end

        default: ;
      endcase
    end
  end

  // PROPERTIES
  // every beat sent was released, on one port at a time
  beat_released :
  assert property (@(posedge clk) !settled || !out_fire || queued_reg != 8'd0);
  one_port :
  assert property (@(posedge clk) !settled || !(m_axis_tvalid && wr_valid));

  // the followed beat sent in its place, unchanged, on its job's port
  beat_data_kept :
  assert property (@(posedge clk) !settled || track_reg != T_DUE || !track_hit ||
      (track_trailer_reg ? out_data == track_data_reg :
       out_data[KEPT-1:0] == track_data_reg[KEPT-1:0]));
  hold_bit_cleared :
  assert property (@(posedge clk) !settled || !header_in || !u_dut.ram_wr_en ||
      !u_dut.u_buffer.wr_data[EZ_DEC_HOLD]);
  beat_last_only_trailer :
  assert property (@(posedge clk) !settled || track_reg != T_DUE || !track_hit ||
      out_last == track_trailer_reg);
  beat_on_job_port :
  assert property (@(posedge clk) !settled || track_reg != T_DUE || !track_hit ||
      (track_stream_reg ? axis_fire && m_axis_tid == track_queue_reg : wr_fire));
  beat_bytes :
  assert property (@(posedge clk) !settled || track_reg != T_DUE || !track_hit ||
      track_stream_reg || wr_bytes == (track_empty_reg ? 5'd0 : 5'd16));

  // a held top MB leaves only after its bottom MB's header, and never once dropped
  held_not_sent_early :
  assert property (@(posedge clk) !settled || track_reg != T_HELD || !track_hit);
  held_dropped_not_sent :
  assert property (@(posedge clk) !settled || track_reg != T_DROPPED || !track_hit || out_last);

  // a picked record beat leaves once, in its place, and never from an MB
  // that is not complete, is dropped or does not fit
  marked_in_place :
  assert property (@(posedge clk) !settled || !marked_out || (track_reg == T_DUE && track_hit));
  uncommitted_not_sent :
  assert property (@(posedge clk) !settled || !marked_out ||
      (track_reg != T_BODY && track_reg != T_HELD));
  aborted_not_sent :
  assert property (@(posedge clk) !settled || !marked_out || track_reg != T_ABORTED);
  sent_once :
  assert property (@(posedge clk) !settled || !marked_out || track_reg != T_DONE);

  // the ring holds at most its size, the MB being taken at most half of it,
  // and a full ring always has a complete MB to send
  ring_within_size :
  assert property (@(posedge clk) !settled ||
      u_dut.fill_reg - u_dut.read_reg <= 3'(1 << RING_W));
  mb_within_half :
  assert property (@(posedge clk) !settled ||
      u_dut.fill_reg - u_dut.base_reg <= 3'(1 << (RING_W - 1)));
  held_at_commit :
  assert property (@(posedge clk) !settled ||
      u_dut.base_reg - u_dut.commit_reg == {2'd0, u_dut.held_reg});
  full_ring_drains :
  assert property (@(posedge clk) !settled || !u_dut.ring_full ||
      u_dut.read_reg != u_dut.commit_reg);

  // overflow at the MB that does not fit, reported at the held top MB
  overflow_when_full :
  assert property (@(posedge clk) !settled || overflow == over_reg);
  overflow_at_mb :
  assert property (@(posedge clk) !settled || !over_reg || overflow_mb == {10'd0, over_mb_reg});

  // done after the trailer with the MBs and bytes sent
  done_with_counts :
  assert property (@(posedge clk) !settled || !done_due_reg ||
      (done_valid && done_mb_count == track_data_reg[25:8] && done_bytes == track_bytes_reg));

  // REACH
  always @(posedge clk) begin
    if (settled) begin
      cover (track_reg == T_DUE && track_was_held_reg && track_hit);
      cover (track_reg == T_DROPPED && track_hit);
      cover (drop_in && held_reg && over_reg);
      cover (track_reg == T_DUE && track_trailer_reg && track_hit && jobs_reg == 2'd2);
      cover (rec_valid && !rec_ready && u_dut.ring_full && track_reg == T_BODY);
      cover (track_reg == T_DUE && !track_trailer_reg && track_hit && u_dut.read_reg[RING_W]);
      cover (track_reg == T_ABORTED && drop_in);
    end
  end

endmodule
