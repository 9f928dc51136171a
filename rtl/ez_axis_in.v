// Record stream input: port filter, 4 KB packet buffer and head-of-stream queue.
module ez_axis_in (
    input wire clk,
    input wire aresetn,

    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire [  3:0] s_axis_tid,
    input  wire         s_axis_tlast,

    output wire         sx_valid,
    input  wire         sx_ready,
    output wire [127:0] sx_data,
    output wire         sx_last,
    output wire         sx_cut,
    input  wire         sx_active,

    output wire        sx_head_valid,
    output wire [ 3:0] sx_head_tid,
    input  wire [15:0] sx_q_enabled,
    input  wire [15:0] sx_purge,
    input  wire        sx_purge_keep,
    output wire [15:0] sx_drop_inc
);

  localparam integer DEPTH = 256;
  localparam integer PTR_W = 9;
  localparam integer ENTRY_W = 135;  // data, tid, cut, last, first
  localparam integer OUT_DEPTH = 4;
  localparam [1:0] M_WRITE = 2'd0;
  localparam [1:0] M_DROP = 2'd1;
  localparam [1:0] M_CUT = 2'd2;

  // PORT FILTER
  reg              in_packet_reg;
  reg  [      1:0] mode_reg;
  reg  [      3:0] in_tid_reg;
  reg              cut_armed_reg;
  reg  [     15:0] drop_reg;
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;

  wire [PTR_W-1:0] used = wr_ptr_reg - rd_ptr_reg;
  wire             full = used[PTR_W-1];

  assign s_axis_tready = aresetn && !full;

  wire       in_beat = s_axis_tvalid && s_axis_tready;
  wire       first_beat = !in_packet_reg;
  wire [3:0] beat_tid = first_beat ? s_axis_tid : in_tid_reg;
  wire       tid_open = sx_q_enabled[beat_tid] && !sx_purge[beat_tid];
  wire       cut_now = cut_armed_reg || !tid_open;

  reg        write_beat;
  reg        write_marker;
  reg        drop_beat;
  always @(*) begin
    write_beat   = 1'b0;
    write_marker = 1'b0;
    drop_beat    = 1'b0;
    if (in_beat) begin
      if (first_beat) begin
        write_beat = tid_open;
        drop_beat  = !tid_open;
      end else if (mode_reg == M_WRITE) begin
        write_marker = cut_now;
        write_beat   = !cut_now;
        drop_beat    = cut_now;
      end else begin
        drop_beat = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      in_packet_reg <= 1'b0;
      mode_reg      <= M_WRITE;
      in_tid_reg    <= 4'd0;
      cut_armed_reg <= 1'b0;
      drop_reg      <= 16'd0;
    end else begin
      drop_reg <= drop_beat ? (16'd1 << beat_tid) : 16'd0;

      if (in_packet_reg && mode_reg == M_WRITE && (!sx_q_enabled[in_tid_reg] || sx_purge[in_tid_reg]))
        cut_armed_reg <= 1'b1;

      if (in_beat) begin
        in_packet_reg <= !s_axis_tlast;
        if (first_beat) begin
          in_tid_reg    <= s_axis_tid;
          mode_reg      <= tid_open ? M_WRITE : M_DROP;
          cut_armed_reg <= 1'b0;
        end else if (mode_reg == M_WRITE && cut_now) begin
          mode_reg <= M_CUT;
        end
      end
    end
  end

  assign sx_drop_inc = drop_reg;

  // BUFFER
  wire buf_write = write_beat || write_marker;
  // A cut marker keeps the port's data in its entry and is cleared at the
  // output, which keeps the marker decision off the RAM's 128 data inputs. A
  // marker is never a first beat.
  wire [ENTRY_W-1:0] buf_entry = {
    s_axis_tdata, beat_tid, write_marker, s_axis_tlast || write_marker, first_beat
  };
  wire [ENTRY_W-1:0] ram_rd_data;

  wire out_in_ready;
  wire [2:0] out_count;
  reg inflight_reg;
  wire               ram_read = (used != {PTR_W{1'b0}}) &&
      (({1'b0, out_count} + {3'd0, inflight_reg}) < OUT_DEPTH[3:0]);

  ez_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (buf_write),
      .wr_addr(wr_ptr_reg[PTR_W-2:0]),
      .wr_data(buf_entry),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg[PTR_W-2:0]),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if (!aresetn) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      if (buf_write) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (ram_read) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      inflight_reg <= ram_read;
    end
  end

  // OUTPUT STAGE
  wire               head_valid;
  wire [ENTRY_W-1:0] head;
  wire               pop;

  ez_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (inflight_reg),
      .in_ready (out_in_ready),
      .in_data  (ram_rd_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (out_count)
  );

  wire [127:0] head_data = head[134:7];
  wire [3:0] head_tid = head[6:3];
  wire head_cut = head[2];
  wire head_last = head[1];
  wire head_first = head[0];

  // PURGE
  // Each queue keeps the number of its packets in the buffer. A purge marks
  // that many, less the one being read, for discarding when they reach the head.
  // The count is taken in the purge cycle, so packets that arrive later are kept.
  // With sx_purge_keep the offered head packet belongs to a picked job whose
  // engine will drain it, so it is left out of the count and skipped.
  reg in_progress_reg;
  reg discard_reg;
  reg offered_reg;
  reg head_valid_reg;
  reg [3:0] out_tid_reg;
  reg [8:0] packets_reg[0:15];
  reg [8:0] purge_left_reg[0:15];
  reg [15:0] keep_reg;  // head packet of the queue is skipped

  wire         start_discard = head_valid && head_first && !in_progress_reg && !discard_reg &&
      !sx_active && (purge_left_reg[head_tid] != 9'd0) && !keep_reg[head_tid];
  wire discarding = head_valid && (discard_reg || start_discard);
  wire deliver = head_valid && !discarding;

  assign sx_valid = deliver;
  assign sx_data  = head_cut ? 128'd0 : head_data;
  assign sx_last  = head_last;
  assign sx_cut   = head_cut;

  wire take = deliver && sx_ready;
  assign pop = take || discarding;

  wire       in_progress_next = take ? !head_last : in_progress_reg;
  wire       discard_next = discarding ? !head_last : discard_reg;
  wire [3:0] out_tid_next = (pop && head_first) ? head_tid : out_tid_reg;
  wire       first_written = buf_write && first_beat;
  wire       head_offered = (offered_reg || head_valid_reg) && !pop;

  always @(posedge clk) begin
    if (!aresetn) begin
      in_progress_reg <= 1'b0;
      discard_reg     <= 1'b0;
      offered_reg     <= 1'b0;
      out_tid_reg     <= 4'd0;
    end else begin
      in_progress_reg <= in_progress_next;
      discard_reg     <= discard_next;
      offered_reg     <= head_offered;
      out_tid_reg     <= out_tid_next;
    end
  end

  // A packet is counted in the cycle after its first beat is written, to keep
  // the port's tid out of the purge count. A queue's first beat is never
  // written in its purge cycle, so the count taken then is the same.
  reg [15:0] written_reg;

  always @(posedge clk) begin
    if (!aresetn) written_reg <= 16'd0;
    else written_reg <= first_written ? (16'd1 << beat_tid) : 16'd0;
  end

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_queue
      wire [8:0] packets_next = packets_reg[g] + {8'd0, written_reg[g]} -
          {8'd0, pop && head_last && (head_tid == g)};
      wire out_busy = (in_progress_next || discard_next) && (out_tid_next == g);
      wire kept = sx_purge_keep && head_offered && (head_tid == g);

      always @(posedge clk) begin
        if (!aresetn) begin
          packets_reg[g]    <= 9'd0;
          purge_left_reg[g] <= 9'd0;
          keep_reg[g]       <= 1'b0;
        end else begin
          packets_reg[g] <= packets_next;
          if (sx_purge[g]) begin
            purge_left_reg[g] <= packets_next - {8'd0, out_busy || kept};
            keep_reg[g]       <= kept;
          end else begin
            if (start_discard && head_tid == g) purge_left_reg[g] <= purge_left_reg[g] - 9'd1;
            if (take && head_first && head_tid == g) keep_reg[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // HEAD OF STREAM
  // The flag drops for a cycle after every pop, so a new packet at the head is
  // always seen as a fresh rising edge by the scheduler. A skipped packet stays
  // offered to keep the scheduler's claim on it.
  reg [3:0] head_tid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      head_valid_reg <= 1'b0;
      head_tid_reg   <= 4'd0;
    end else begin
      head_valid_reg <= head_valid && head_first && !in_progress_reg && !discard_reg && !pop &&
          (purge_left_reg[head_tid] == 9'd0 || keep_reg[head_tid]);
      head_tid_reg <= head_tid;
    end
  end

  assign sx_head_valid = head_valid_reg;
  assign sx_head_tid   = head_tid_reg;

  // The output stage never fills, it is sized by the read credit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
