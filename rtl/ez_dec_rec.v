// Decode record emitter: keeps MBs in a beat ring until each is complete, then sends them and the trailer.
module ez_dec_rec #(
    parameter integer RING_W = 9  // 512 beats, twice the largest MB
) (
    clk,
    aresetn,
    start,
    stream,
    out_cap,
    job_queue,
    rec_valid,
    rec_ready,
    rec_data,
    rec_kind,
    overflow,
    overflow_mb,
    done_valid,
    done_bytes,
    done_mb_count,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tid,
    m_axis_tlast,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire start;
  input wire stream;
  // Records leave in whole beats, so the capacity counts in beats.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EZ_LEN_W-1:0] out_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EZ_QUEUE_W-1:0] job_queue;
  input wire rec_valid;
  output reg rec_ready;
  input wire [EZ_DATA_W-1:0] rec_data;
  input wire [1:0] rec_kind;
  output wire overflow;
  output wire [EZ_MB_ADDR_W-1:0] overflow_mb;
  output reg done_valid;
  output reg [EZ_LEN_W-1:0] done_bytes;
  output reg [EZ_MB_ADDR_W-1:0] done_mb_count;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [EZ_DATA_W-1:0] m_axis_tdata;
  output wire [EZ_QUEUE_W-1:0] m_axis_tid;
  output wire m_axis_tlast;
  output wire wr_valid;
  input wire wr_ready;
  output wire [EZ_DATA_W-1:0] wr_data;
  output wire wr_last;
  output wire [EZ_BYTES_W-1:0] wr_bytes;

  localparam [1:0] KIND_BODY = 2'd0;
  localparam [1:0] KIND_HEADER = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [1:0] KIND_TRAILER = 2'd3;

  localparam integer RING_BEATS = 1 << RING_W;
  localparam integer PTR_W = RING_W + 1;  // ring place and wrap bit
  localparam integer MB_W = RING_W - 1;  // body beats of one MB, below half the ring
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_FULL = {1'b1, {RING_W{1'b0}}};
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_W = EZ_DATA_W + 2;  // {empty, last, data}
  localparam integer OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH[OUT_COUNT_W:0];

  // JOB STATE
  // A job can start while the previous one still sends its last MB and
  // trailer, so the write side and the read side keep their own parameters.
  reg stream_reg;
  reg [EZ_QUEUE_W-1:0] queue_reg;
  reg read_stream_reg;
  reg [EZ_QUEUE_W-1:0] read_queue_reg;
  reg [1:0] jobs_reg;  // started jobs whose trailer has not left
  reg [EZ_LEN_W-4:0] room_reg;  // free beats, negative when none
  reg [EZ_LEN_W-5:0] sent_reg;  // beats with data
  reg [EZ_MB_ADDR_W-1:0] mb_count_reg;
  reg overflow_reg;
  reg [EZ_MB_ADDR_W-1:0] overflow_mb_reg;

  // WRITE SIDE
  reg [MB_W-1:0] write_count_reg;  // body beats of the MB being taken
  reg [PTR_W-1:0] base_reg;  // header place of the MB being taken
  reg [PTR_W-1:0] fill_reg;  // place of its next body beat
  reg trailer_pending_reg;
  reg trailer_queued_reg;  // in the output queue, its done not yet given
  reg trailer_empty_reg;
  reg [PTR_W-1:0] trailer_place_reg;  // end of the trailer's own job
  reg [EZ_DATA_W-1:0] trailer_reg;

  // HELD MB
  // The skipped top MB of an MBAFF pair sits at the commit place, ahead of
  // the read limit, until the bottom MB's header releases it or a drop
  // discards it with the bottom.
  reg held_reg;

  // READ SIDE
  reg [PTR_W-1:0] commit_reg;  // end of the last complete MB
  reg [PTR_W-1:0] read_reg;
  reg inflight_reg;

  // MB CAPACITY CHECK
  // An MB is released only if the trailer still fits behind it, so a job
  // that runs out of room can always end with its trailer. The room is kept
  // in whole beats, as the capacity's beats less the trailer and the released
  // MBs, so the check is a short compare instead of a full-width sum.
  // A held top header is taken without the check and counted with its
  // bottom MB, because a bottom MB that fails must report its own status.
  wire [MB_W:0] mb_beats = {1'b0, write_count_reg} + {{(MB_W - 1) {1'b0}}, held_reg, !held_reg};
  wire room_negative = room_reg[EZ_LEN_W-4];
  wire room_large = |room_reg[EZ_LEN_W-5:MB_W+1];
  wire mb_fits = stream_reg || (!room_negative && (room_large || mb_beats <= room_reg[MB_W:0]));
  wire trailer_fits = stream_reg || !room_negative;

  // RING ROOM
  // Every taken beat keeps the place behind it free for the next header,
  // so a header is taken under the same rule as a body beat.
  wire ring_full = (fill_reg ^ read_reg) == PTR_FULL;

  // A trailer is taken only once the one before it has left the port,
  // because the decode engine keeps a single finished job's status until
  // its done, and a whole job can fit in the ring behind a draining one.
  always @(*) begin
    case (rec_kind)
      KIND_BODY, KIND_HEADER: rec_ready = overflow_reg || !ring_full;
      KIND_DROP: rec_ready = 1'b1;
      default: rec_ready = !trailer_pending_reg && !trailer_queued_reg;
    endcase
  end

  wire rec_fire = rec_valid & rec_ready;
  wire store_body = rec_fire && rec_kind == KIND_BODY && !overflow_reg &&
      write_count_reg != {MB_W{1'b1}};
  wire store_header = rec_fire && rec_kind == KIND_HEADER && !overflow_reg;
  wire hold_header = rec_data[EZ_DEC_HOLD];
  wire take_drop = rec_fire && rec_kind == KIND_DROP;
  wire drop_held = take_drop && held_reg;
  wire [EZ_DATA_W-1:0] hold_clear = {
    {(EZ_DATA_W - EZ_DEC_HOLD - 1) {1'b1}}, 1'b0, {EZ_DEC_HOLD{1'b1}}
  };

  // MB RING
  wire ram_wr_en = store_body || store_header;
  wire [RING_W-1:0] ram_wr_addr = store_header ? base_reg[RING_W-1:0] : fill_reg[RING_W-1:0];
  wire ram_rd_en;
  wire [RING_W-1:0] ram_rd_addr = read_reg[RING_W-1:0];
  wire [EZ_DATA_W-1:0] ram_rd_data;

  ez_ram_1r1w #(
      .WIDTH(EZ_DATA_W),
      .DEPTH(RING_BEATS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(store_header ? rec_data & hold_clear : rec_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // OUTPUT QUEUE
  wire out_in_valid;
  // Reads are issued only with room in the queue, so its ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_in_data;
  wire out_valid;
  wire out_ready;
  wire [OUT_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_count;

  wire [OUT_COUNT_W:0] occupancy = {1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, inflight_reg};
  wire room = occupancy < OUT_LIMIT;
  // MBs of the next job wait behind a pending trailer.
  wire beat_ready = read_reg != commit_reg &&
      !(trailer_pending_reg && read_reg == trailer_place_reg);
  assign ram_rd_en = beat_ready && room;
  wire trailer_go = trailer_pending_reg && read_reg == trailer_place_reg && !inflight_reg && room;

  assign out_in_valid = inflight_reg || trailer_go;
  assign out_in_data = inflight_reg ? {1'b0, 1'b0, ram_rd_data} : {trailer_empty_reg, 1'b1, trailer_reg};

  ez_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  wire out_last = out_data[EZ_DATA_W];
  wire out_empty = out_data[EZ_DATA_W+1];
  assign m_axis_tvalid = out_valid && read_stream_reg;
  assign m_axis_tdata = out_data[EZ_DATA_W-1:0];
  assign m_axis_tid = read_queue_reg;
  assign m_axis_tlast = out_last;
  assign wr_valid = out_valid && !read_stream_reg;
  assign wr_data = out_data[EZ_DATA_W-1:0];
  assign wr_last = out_last;
  assign wr_bytes = out_empty ? 5'd0 : 5'd16;
  assign out_ready = read_stream_reg ? m_axis_tready : wr_ready;
  wire out_fire = out_valid && out_ready;
  wire trailer_out = out_fire && out_last;
  // The sent count is in beats and its increment is formed ahead, so the
  // queue's output only selects it.
  wire [EZ_LEN_W-5:0] sent_plus = sent_reg + 1'b1;
  wire [EZ_LEN_W-5:0] sent_next = out_empty ? sent_reg : sent_plus;

  // WRITE SEQUENCE
  always @(posedge clk) begin
    if (!aresetn || start) begin
      write_count_reg <= {MB_W{1'b0}};
      room_reg <= start ? {1'b0, out_cap[EZ_LEN_W-1:4]} - 1'b1 : {(EZ_LEN_W - 3) {1'b1}};
      mb_count_reg <= {EZ_MB_ADDR_W{1'b0}};
      overflow_reg <= 1'b0;
      overflow_mb_reg <= {EZ_MB_ADDR_W{1'b0}};
    end else begin
      if (store_body) write_count_reg <= write_count_reg + 1'b1;
      if (take_drop) write_count_reg <= {MB_W{1'b0}};
      if (store_header) write_count_reg <= {MB_W{1'b0}};
      if (store_header && !hold_header) begin
        if (mb_fits) begin
          room_reg <= room_reg - {{(EZ_LEN_W - MB_W - 4) {1'b0}}, mb_beats};
          mb_count_reg <= mb_count_reg + {{(EZ_MB_ADDR_W - 2) {1'b0}}, held_reg, !held_reg};
        end else begin
          overflow_reg <= 1'b1;
          overflow_mb_reg <= rec_data[EZ_R_MB_ADDR+:EZ_MB_ADDR_W] - {{(EZ_MB_ADDR_W - 1) {1'b0}}, held_reg};
        end
      end
    end
  end

  // RING AND TRAILER
  // These span job boundaries, so a start does not clear them. A header
  // writes at the MB's base and moves the base past the MB. The read limit
  // follows it unless the MB is held. An MB that does not fit or is dropped
  // gives its places back by moving the fill place to the base, and a drop
  // with a held MB moves the base back to the read limit.
  wire release_mb = store_header && (mb_fits || hold_header);
  wire commit_mb = release_mb && !hold_header;
  wire take_trailer = rec_fire && rec_kind == KIND_TRAILER;
  wire [PTR_W-1:0] fill_plus = fill_reg + PTR_ONE;
  wire [PTR_W-1:0] base_plus = base_reg + PTR_ONE;
  wire [PTR_W-1:0] commit_plus = commit_reg + PTR_ONE;

  always @(posedge clk) begin
    if (!aresetn) begin
      base_reg <= {PTR_W{1'b0}};
      fill_reg <= PTR_ONE;
      commit_reg <= {PTR_W{1'b0}};
      held_reg <= 1'b0;
      trailer_pending_reg <= 1'b0;
      trailer_queued_reg <= 1'b0;
      trailer_empty_reg <= 1'b0;
      trailer_place_reg <= {PTR_W{1'b0}};
      trailer_reg <= {EZ_DATA_W{1'b0}};
    end else begin
      if (store_body) fill_reg <= fill_plus;

      if (release_mb) begin
        base_reg <= fill_reg;
        fill_reg <= fill_plus;
      end else if (store_header || start) begin
        fill_reg <= base_plus;
      end

      if (commit_mb) commit_reg <= fill_reg;

      if (drop_held) begin
        base_reg <= commit_reg;
        fill_reg <= commit_plus;
      end else if (take_drop) begin
        fill_reg <= base_plus;
      end

      if (release_mb && hold_header) held_reg <= 1'b1;
      else if (release_mb || drop_held) held_reg <= 1'b0;

      if (take_trailer) begin
        trailer_pending_reg <= 1'b1;
        trailer_empty_reg <= !trailer_fits;
        trailer_place_reg <= commit_reg;
        trailer_reg <= rec_data;
        trailer_reg[EZ_R_T_MB_COUNT+:EZ_MB_ADDR_W] <= mb_count_reg;
        trailer_reg[EZ_R_T_QUEUE+:EZ_QUEUE_W] <= queue_reg;
      end
      if (trailer_go) begin
        trailer_pending_reg <= 1'b0;
        trailer_queued_reg  <= 1'b1;
      end
      if (trailer_out) trailer_queued_reg <= 1'b0;
    end
  end

  // READ SEQUENCE
  always @(posedge clk) begin
    if (!aresetn) begin
      read_reg <= {PTR_W{1'b0}};
      inflight_reg <= 1'b0;
      sent_reg <= {(EZ_LEN_W - 4) {1'b0}};
      done_valid <= 1'b0;
      done_bytes <= {EZ_LEN_W{1'b0}};
      done_mb_count <= {EZ_MB_ADDR_W{1'b0}};
    end else begin
      inflight_reg <= ram_rd_en;
      done_valid   <= trailer_out;
      if (ram_rd_en) read_reg <= read_reg + PTR_ONE;
      if (trailer_out) begin
        sent_reg <= {(EZ_LEN_W - 4) {1'b0}};
        done_bytes <= {sent_next, 4'd0};
        done_mb_count <= out_data[EZ_R_T_MB_COUNT+:EZ_MB_ADDR_W];
      end else if (out_fire) begin
        sent_reg <= sent_next;
      end
    end
  end

  // JOB PARAMETERS
  // The read side takes a job's parameters at its start when no earlier job
  // is still sending, else when the earlier job's trailer leaves.
  wire read_take_start = start && (jobs_reg == 2'd0 || (jobs_reg == 2'd1 && trailer_out));
  wire read_take_next = trailer_out && jobs_reg == 2'd2;

  always @(posedge clk) begin
    if (!aresetn) begin
      stream_reg      <= 1'b0;
      queue_reg       <= {EZ_QUEUE_W{1'b0}};
      read_stream_reg <= 1'b0;
      read_queue_reg  <= {EZ_QUEUE_W{1'b0}};
      jobs_reg        <= 2'd0;
    end else begin
      if (start) begin
        stream_reg <= stream;
        queue_reg  <= job_queue;
      end
      if (read_take_start) begin
        read_stream_reg <= stream;
        read_queue_reg  <= job_queue;
      end else if (read_take_next) begin
        read_stream_reg <= stream_reg;
        read_queue_reg  <= queue_reg;
      end
      jobs_reg <= jobs_reg + {1'b0, start} - {1'b0, trailer_out};
    end
  end

  assign overflow    = overflow_reg;
  assign overflow_mb = overflow_mb_reg;

endmodule
