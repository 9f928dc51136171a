// Lookahead job, hand-over, prefetch commands and completion order of one engine.
module ez_sched_engine #(
    parameter integer DECODE = 0
) (
    clk,
    aresetn,
    load_beat_valid,
    load_beat_row,
    load_beat_data,
    load_done,
    load_queue,
    load_index,
    load_abort,
    load_stream,
    load_bad_status,
    load_live,
    replace,
    q_abort,
    look_free,
    ticket_room,
    in_cmd_valid,
    in_cmd_ready,
    in_cmd_addr,
    in_cmd_len,
    in_rewind,
    tail_cmd_valid,
    tail_cmd_ready,
    tail_cmd_addr,
    tail_cmd_len,
    tail_rewind,
    out_cmd_valid,
    out_cmd_ready,
    out_cmd_addr,
    out_done_valid,
    out_done_err,
    job_valid,
    job_ready,
    job,
    abort,
    done_valid,
    done_status,
    done_mb_count,
    done_err_mb,
    done_out_bytes,
    done_est,
    done_bins,
    done_cycles,
    hold,
    extra_err,
    handover,
    cpl_valid,
    cpl_ready,
    cpl_data,
    running,
    running_queue,
    lookahead,
    lookahead_queue,
    lookahead_index,
    replaceable
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  input wire load_beat_valid;
  input wire [1:0] load_beat_row;
  input wire [127:0] load_beat_data;
  input wire load_done;
  input wire [3:0] load_queue;
  input wire [15:0] load_index;
  input wire load_abort;
  input wire load_stream;
  input wire [7:0] load_bad_status;  // nonzero ends the job without running
  input wire load_live;  // picked as a live job
  input wire replace;  // drop the lookahead job, a live job takes its place
  input wire [15:0] q_abort;

  output wire look_free;
  output wire ticket_room;

  output wire in_cmd_valid;
  input wire in_cmd_ready;
  output wire [39:0] in_cmd_addr;
  output wire [31:0] in_cmd_len;
  output wire in_rewind;  // the read client takes back the replaced job's input

  // header bits past the cached 1,024, encode only
  output wire tail_cmd_valid;
  input wire tail_cmd_ready;
  output wire [39:0] tail_cmd_addr;
  output wire [31:0] tail_cmd_len;
  output wire tail_rewind;

  output wire out_cmd_valid;
  input wire out_cmd_ready;
  output wire [39:0] out_cmd_addr;
  input wire out_done_valid;
  input wire out_done_err;

  output wire job_valid;
  input wire job_ready;
  output wire [EZ_JOB_W-1:0] job;
  output wire abort;
  input wire done_valid;
  input wire [7:0] done_status;
  input wire [17:0] done_mb_count;
  input wire [17:0] done_err_mb;
  input wire [31:0] done_out_bytes;
  input wire [EZ_EST_W-1:0] done_est;
  input wire [31:0] done_bins;
  input wire [31:0] done_cycles;

  input wire hold;  // header stream of the previous job still busy
  input wire extra_err;  // bus error on a read made for the running job
  output wire handover;

  output wire cpl_valid;
  input wire cpl_ready;
  output wire [EZ_CPL_W-1:0] cpl_data;

  output wire running;
  output wire [3:0] running_queue;
  output wire lookahead;
  output wire [3:0] lookahead_queue;
  output wire [15:0] lookahead_index;
  output wire replaceable;

  localparam integer TICKET_W = 62;
  localparam integer TICKET_DEPTH = 8;
  localparam integer DONE_W = 186;
  localparam integer DONE_DEPTH = 4;

  // LOOKAHEAD JOB
  reg  [EZ_DESC_W-1:0] look_desc_reg;
  reg                  look_valid_reg;
  reg  [          3:0] look_queue_reg;
  reg  [         15:0] look_index_reg;
  reg                  look_abort_reg;
  reg                  look_stream_reg;
  reg                  look_live_reg;
  reg                  in_cmd_pending_reg;
  reg                  in_cmd_sent_reg;
  reg                  in_orphan_reg;  // command of a replaced job, still offered
  reg  [         39:0] in_cmd_addr_reg;
  reg  [         31:0] in_cmd_len_reg;
  reg                  tail_cmd_pending_reg;
  reg                  tail_cmd_sent_reg;
  reg                  tail_orphan_reg;
  reg  [         39:0] tail_cmd_addr_reg;
  reg  [         31:0] tail_cmd_len_reg;
  reg                  offered_abort_reg;

  reg                  out_cmd_pending_reg;
  reg  [         39:0] out_cmd_addr_reg;
  reg  [          1:0] engine_jobs_reg;  // handed over and not done
  reg  [          3:0] running_queue_reg;
  reg                  running_err_reg;
  reg                  abort_reg;
  reg  [          2:0] inflight_reg;

  wire                 load_good = load_done && (load_bad_status == EZ_ST_OK);
  wire                 load_in_cmd = (DECODE != 0) || !load_stream;
  wire                 sink_dram = (DECODE == 0) || !look_stream_reg;
  wire                 engine_busy = engine_jobs_reg != 2'd0;

  // The encode lookahead job is offered once the running job has reported
  // done. Until then the job bus may still change, so an abort reaches it as
  // EZ_J_ABORT. The decode engine takes its next job while the last records
  // of the running one drain. Its job is offered in the cycle after the
  // decoder asks, because a job that may still be replaced must not be
  // offered, and an abort after the offer reaches it as an abort pulse.
  reg                  asked_reg;
  wire                 engine_free = (DECODE != 0) ? (asked_reg || !engine_busy) : !engine_busy;

  // A DRAM-fed job aborted during its load has no input or header tail read,
  // so it is never offered and is dropped in the next cycle. Offered to an
  // idle engine, it would wait for input and header beats that never come.
  wire                 load_dropped = look_abort_reg && !look_stream_reg;
  assign job_valid = look_valid_reg && !load_dropped && engine_free && !in_cmd_pending_reg &&
      !tail_cmd_pending_reg && !out_cmd_pending_reg && (inflight_reg < 3'd4) && !hold;
  assign handover = job_valid && job_ready;

  // REPLACEMENT WINDOW
  // The engine asks for its next job in the cycle of the running job's done
  // (encode) or as soon as the running job's last MB is decoded (decode). From
  // then on the lookahead job is no longer replaced. A replaced job's input
  // command is taken back from the read client. A command still offered
  // stays offered, because a valid may not drop, and is taken back once the
  // client takes it. The next job is not loaded before that.
  wire asking = !engine_busy || ((DECODE != 0) ? job_ready : done_valid);
  wire in_cmd_taken = in_cmd_valid && in_cmd_ready;

  // ABORTED LOOKAHEAD
  // A lookahead job whose queue is aborted before it is offered is dropped
  // the same way and completes as ABORTED without running, so an aborted job
  // never reads a long input through. A job of a stream queue is handed over
  // marked instead, because only the engine drains an s_axis packet or sends
  // the m_axis trailer.
  wire look_marked = look_abort_reg || q_abort[look_queue_reg];
  wire droppable = !look_stream_reg;
  wire drop_marked = look_valid_reg && look_marked && droppable && !job_valid;
  wire take_back = replace || drop_marked;
  wire load_marked = load_abort || q_abort[load_queue];
  wire load_fetch = !(load_marked && !load_stream);
  assign in_rewind = (take_back && (in_cmd_sent_reg || in_cmd_taken)) ||
      (in_orphan_reg && in_cmd_taken);

  // HEADER TAIL
  // The header bits beyond the 1,024 that the head cache holds are read at
  // the pick too, and taken back the same way on a replacement.
  wire [12:0] look_hdr_bits = look_desc_reg[EZ_D_HDR_BITS+:13];
  wire [10:0] look_hdr_bytes = {1'b0, look_hdr_bits[12:3]} + {10'd0, |look_hdr_bits[2:0]};
  wire load_tail = (DECODE == 0) && (look_hdr_bytes > 11'd128);
  wire tail_cmd_taken = tail_cmd_valid && tail_cmd_ready;
  assign tail_rewind = (take_back && (tail_cmd_sent_reg || tail_cmd_taken)) ||
      (tail_orphan_reg && tail_cmd_taken);
  assign job = {look_abort_reg, look_stream_reg, look_index_reg, look_queue_reg, look_desc_reg};

  always @(posedge clk) begin
    if (load_beat_valid) look_desc_reg[128*load_beat_row+:128] <= load_beat_data;
  end

  // The command fields are held apart from the descriptor, so that a command
  // left offered by a replacement keeps them while the next job loads.
  always @(posedge clk) begin
    if (load_good) begin
      in_cmd_addr_reg   <= look_desc_reg[EZ_D_IN_ADDR+:40];
      in_cmd_len_reg    <= look_desc_reg[EZ_D_IN_LEN+:32];
      tail_cmd_addr_reg <= look_desc_reg[EZ_D_HDR_ADDR+:40] + 40'd128;
      tail_cmd_len_reg  <= {21'd0, look_hdr_bytes} - 32'd128;
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      look_valid_reg       <= 1'b0;
      look_queue_reg       <= 4'd0;
      look_index_reg       <= 16'd0;
      look_abort_reg       <= 1'b0;
      look_stream_reg      <= 1'b0;
      look_live_reg        <= 1'b0;
      in_cmd_pending_reg   <= 1'b0;
      in_cmd_sent_reg      <= 1'b0;
      tail_cmd_pending_reg <= 1'b0;
      tail_cmd_sent_reg    <= 1'b0;
      in_orphan_reg        <= 1'b0;
      tail_orphan_reg      <= 1'b0;
      offered_abort_reg    <= 1'b0;
      out_cmd_pending_reg  <= 1'b0;
      out_cmd_addr_reg     <= 40'd0;
      engine_jobs_reg      <= 2'd0;
      running_queue_reg    <= 4'd0;
      running_err_reg      <= 1'b0;
      abort_reg            <= 1'b0;
      asked_reg            <= 1'b0;
    end else begin
      abort_reg <= 1'b0;
      if (handover) asked_reg <= 1'b0;
      else if (engine_busy && job_ready) asked_reg <= 1'b1;

      // Load
      if (load_good) begin
        look_valid_reg       <= 1'b1;
        look_queue_reg       <= load_queue;
        look_index_reg       <= load_index;
        look_abort_reg       <= load_abort || q_abort[load_queue];
        look_stream_reg      <= load_stream;
        look_live_reg        <= load_live;
        in_cmd_pending_reg   <= load_in_cmd && load_fetch;
        in_cmd_sent_reg      <= 1'b0;
        tail_cmd_pending_reg <= load_tail && load_fetch;
        tail_cmd_sent_reg    <= 1'b0;
        offered_abort_reg    <= 1'b0;
      end

      if (in_cmd_taken) begin
        in_cmd_pending_reg <= 1'b0;
        in_cmd_sent_reg    <= 1'b1;
        in_orphan_reg      <= 1'b0;
      end

      if (tail_cmd_taken) begin
        tail_cmd_pending_reg <= 1'b0;
        tail_cmd_sent_reg    <= 1'b1;
        tail_orphan_reg      <= 1'b0;
      end

      if (take_back) begin
        look_valid_reg <= 1'b0;
        if (in_cmd_pending_reg && !in_cmd_taken) in_orphan_reg <= 1'b1;
        if (tail_cmd_pending_reg && !tail_cmd_taken) tail_orphan_reg <= 1'b1;
      end

      // The job bus must hold while it is offered, so a late abort is passed
      // on as an abort pulse right after the hand-over.
      if (look_valid_reg && q_abort[look_queue_reg]) begin
        if (job_valid) offered_abort_reg <= 1'b1;
        else look_abort_reg <= 1'b1;
      end

      // Hand-over
      engine_jobs_reg <= engine_jobs_reg + {1'b0, handover} - {1'b0, done_valid};
      if (handover) begin
        look_valid_reg    <= 1'b0;
        running_queue_reg <= look_queue_reg;
        running_err_reg   <= 1'b0;
        abort_reg         <= offered_abort_reg || q_abort[look_queue_reg];
        if (sink_dram) begin
          out_cmd_pending_reg <= 1'b1;
          out_cmd_addr_reg    <= look_desc_reg[EZ_D_OUT_ADDR+:40];
        end
      end else begin
        if (engine_busy && q_abort[running_queue_reg]) abort_reg <= 1'b1;
        if (extra_err) running_err_reg <= 1'b1;
      end

      if (out_cmd_valid && out_cmd_ready) out_cmd_pending_reg <= 1'b0;
    end
  end

  assign in_cmd_valid   = in_cmd_pending_reg;
  assign in_cmd_addr    = in_cmd_addr_reg;
  assign in_cmd_len     = in_cmd_len_reg;
  assign tail_cmd_valid = tail_cmd_pending_reg;
  assign tail_cmd_addr  = tail_cmd_addr_reg;
  assign tail_cmd_len   = tail_cmd_len_reg;
  assign out_cmd_valid  = out_cmd_pending_reg;
  assign out_cmd_addr   = out_cmd_addr_reg;
  assign abort          = abort_reg;

  // TICKETS IN PICK ORDER
  // A job that runs gets its ticket at the hand-over, where it can no longer be
  // replaced. A job that ends without running gets it when loaded or, for an
  // aborted lookahead job, when it is dropped. All are in order because
  // nothing is picked while a lookahead job is held.
  wire load_bad = load_done && (load_bad_status != EZ_ST_OK);
  wire tk_in_valid = load_bad || drop_marked || handover;
  wire [TICKET_W-1:0] tk_in_data = load_bad ? {
    1'b1, load_bad_status, load_queue, load_index, look_desc_reg[EZ_D_USER_TAG+:32], 1'b0
  } : drop_marked ? {
    1'b1, EZ_ST_ABORTED, look_queue_reg, look_index_reg, look_desc_reg[EZ_D_USER_TAG+:32], 1'b0
  } : {
    1'b0, EZ_ST_OK, look_queue_reg, look_index_reg, look_desc_reg[EZ_D_USER_TAG+:32], sink_dram
  };
  wire tk_valid;
  wire tk_ready;
  wire [TICKET_W-1:0] tk_data;
  wire [3:0] tk_count;
  wire tk_in_ready;

  ez_fifo #(
      .WIDTH(TICKET_W),
      .DEPTH(TICKET_DEPTH)
  ) u_tickets (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (tk_in_valid),
      .in_ready (tk_in_ready),
      .in_data  (tk_in_data),
      .out_valid(tk_valid),
      .out_ready(tk_ready),
      .out_data (tk_data),
      .count    (tk_count)
  );

  wire tk_internal = tk_data[61];
  wire [7:0] tk_status = tk_data[60:53];
  wire [3:0] tk_queue = tk_data[52:49];
  wire [15:0] tk_index = tk_data[48:33];
  wire [31:0] tk_user_tag = tk_data[32:1];
  wire tk_wr_expected = tk_data[0];

  // ENGINE AND WRITE DONES
  // Both arrive as pulses, so the hand-over limit keeps these FIFOs from filling.
  wire [7:0] done_status_final = (running_err_reg || extra_err) ? EZ_ST_BUS_ERR : done_status;
  wire [DONE_W-1:0] dn_in_data = {
    done_status_final, done_mb_count, done_err_mb, done_out_bytes, done_est, done_bins, done_cycles
  };
  wire dn_valid;
  wire dn_ready;
  wire [DONE_W-1:0] dn_data;
  wire dn_in_ready;
  wire [2:0] dn_count;

  ez_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_dones (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (done_valid),
      .in_ready (dn_in_ready),
      .in_data  (dn_in_data),
      .out_valid(dn_valid),
      .out_ready(dn_ready),
      .out_data (dn_data),
      .count    (dn_count)
  );

  wire wd_valid;
  wire wd_ready;
  wire wd_err;
  wire wd_in_ready;
  wire [2:0] wd_count;

  ez_fifo #(
      .WIDTH(1),
      .DEPTH(DONE_DEPTH)
  ) u_write_dones (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (out_done_valid),
      .in_ready (wd_in_ready),
      .in_data  (out_done_err),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data (wd_err),
      .count    (wd_count)
  );

  // COMPLETION MERGE
  reg                 cpl_valid_reg;
  reg  [EZ_CPL_W-1:0] cpl_data_reg;

  wire                out_free = !cpl_valid_reg || cpl_ready;
  wire                engine_ready = dn_valid && (!tk_wr_expected || wd_valid);
  wire                merge = tk_valid && out_free && (tk_internal || engine_ready);
  wire                merge_engine = merge && !tk_internal;

  assign tk_ready = merge;
  assign dn_ready = merge_engine;
  assign wd_ready = merge_engine && tk_wr_expected;

  wire [ 7:0] merge_status = tk_internal ? tk_status :
      ((tk_wr_expected && wd_err) ? EZ_ST_BUS_ERR : dn_data[185:178]);
  wire [17:0] merge_mb_count = tk_internal ? 18'd0 : dn_data[177:160];
  wire [17:0] merge_err_mb = tk_internal ? 18'd0 : dn_data[159:142];
  wire [31:0] merge_out_bytes = tk_internal ? 32'd0 : dn_data[141:110];
  wire [EZ_EST_W-1:0] merge_est = tk_internal ? {EZ_EST_W{1'b0}} : dn_data[109:64];
  wire [31:0] merge_bins = tk_internal ? 32'd0 : dn_data[63:32];
  wire [31:0] merge_cycles = tk_internal ? 32'd0 : dn_data[31:0];

  always @(posedge clk) begin
    if (!aresetn) begin
      cpl_valid_reg <= 1'b0;
      cpl_data_reg  <= {EZ_CPL_W{1'b0}};
      inflight_reg  <= 3'd0;
    end else begin
      if (merge) begin
        cpl_valid_reg <= 1'b1;
        cpl_data_reg <= {
          tk_user_tag,
          merge_cycles,
          merge_bins,
          merge_est[31:0],
          merge_out_bytes,
          merge_est[EZ_EST_W-1:32],
          merge_err_mb,
          14'd0,
          merge_mb_count,
          tk_index,
          4'd0,
          tk_queue,
          merge_status
        };
      end else if (cpl_ready) begin
        cpl_valid_reg <= 1'b0;
      end
      inflight_reg <= inflight_reg + {2'd0, handover} - {2'd0, merge_engine};
    end
  end

  assign cpl_valid = cpl_valid_reg;
  assign cpl_data = cpl_data_reg;

  // STATUS
  assign look_free = !look_valid_reg && !in_orphan_reg && !tail_orphan_reg;
  assign ticket_room = (tk_count < 4'd6);
  assign running = engine_busy;
  assign running_queue = running_queue_reg;
  assign lookahead = look_valid_reg;
  assign lookahead_queue = look_queue_reg;
  assign lookahead_index = look_index_reg;
  // An abort pulse clears the queue's enable in the same cycle, which blocks a
  // replacement without the queue select here.
  assign replaceable = look_valid_reg && !look_live_reg && !look_marked && !asking && !job_valid;

  // Overflow cannot happen, the ready and count outputs are kept for the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fifo = ^{tk_in_ready, dn_in_ready, wd_in_ready, dn_count, wd_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
