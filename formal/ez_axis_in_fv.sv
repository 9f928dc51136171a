// Formal wrapper of the record stream input with a port filter reference and a beat scoreboard.
module ez_axis_in_fv #(
    parameter integer QUEUES = 2,
    parameter integer SEQ_W  = 4
) (
    input wire         clk,
    input wire         aresetn,
    input wire         s_axis_tvalid,
    input wire [127:0] s_axis_tdata,
    input wire [  3:0] s_axis_tid,
    input wire         s_axis_tlast,
    input wire         sx_ready,
    input wire [ 15:0] sx_q_enabled,
    input wire [ 15:0] sx_purge,
    input wire         claim_now,      // a job is picked for the packet at the head
    input wire         read_now,       // the engine starts reading the claimed packet
    input wire         tag_now         // picks the accepted beat whose data is followed
);

  localparam integer BEATS = 1 << SEQ_W;

  wire         s_axis_tready;
  wire         sx_valid;
  wire [127:0] sx_data;
  wire         sx_last;
  wire         sx_cut;
  wire         sx_head_valid;
  wire [  3:0] sx_head_tid;
  wire [ 15:0] sx_drop_inc;
  wire         sx_active;
  wire         sx_purge_keep;

  ez_axis_in u_dut (
      .clk          (clk),
      .aresetn      (aresetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tid   (s_axis_tid),
      .s_axis_tlast (s_axis_tlast),
      .sx_valid     (sx_valid),
      .sx_ready     (sx_ready),
      .sx_data      (sx_data),
      .sx_last      (sx_last),
      .sx_cut       (sx_cut),
      .sx_active    (sx_active),
      .sx_head_valid(sx_head_valid),
      .sx_head_tid  (sx_head_tid),
      .sx_q_enabled (sx_q_enabled),
      .sx_purge     (sx_purge),
      .sx_purge_keep(sx_purge_keep),
      .sx_drop_inc  (sx_drop_inc)
  );

  // RESET IN THE FIRST CYCLE
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @(*) if (!started_reg) assume (!aresetn);

  wire             settled = started_reg && aresetn;
  wire             in_beat = s_axis_tvalid && s_axis_tready;
  wire             out_beat = sx_valid && sx_ready;

  // PRODUCER AND SCHEDULER RULES
  // Beats carry their acceptance number in the low data bits and four free
  // bits above it. The unit never looks at the data, so the upper bits are
  // held at zero to keep the run short. Only the listed queues are used, and
  // a purge follows the queue's disable by a cycle, as the scheduler drives it.
  reg  [SEQ_W-1:0] seq_reg;
  reg              port_open_reg;  // a packet has started at the port
  reg  [      3:0] port_tid_reg;
  reg              held_reg;
  reg  [    132:0] held_beat_reg;
  reg  [     15:0] enabled_past_reg;

  always @(*) begin
    assume (s_axis_tid < QUEUES);
    assume ((sx_q_enabled >> QUEUES) == 16'd0);
    assume ((sx_purge >> QUEUES) == 16'd0);
    assume ((sx_purge & (sx_q_enabled | enabled_past_reg)) == 16'd0);
    if (s_axis_tvalid) assume (s_axis_tdata[SEQ_W-1:0] == seq_reg);
    assume ((s_axis_tdata >> (SEQ_W + 4)) == 128'd0);
    if (s_axis_tvalid && port_open_reg) assume (s_axis_tid == port_tid_reg);
    if (settled && held_reg)
      assume (s_axis_tvalid && {s_axis_tdata, s_axis_tid, s_axis_tlast} == held_beat_reg);
    if (in_beat) assume (seq_reg != {SEQ_W{1'b1}});
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      held_reg         <= 1'b0;
      held_beat_reg    <= 133'd0;
      enabled_past_reg <= 16'd0;
    end else begin
      held_reg         <= s_axis_tvalid && !s_axis_tready;
      held_beat_reg    <= {s_axis_tdata, s_axis_tid, s_axis_tlast};
      enabled_past_reg <= sx_q_enabled;
    end
  end

  // ENGINE AND SCHEDULER
  // A picked job claims the packet offered at the head, and the claim ends
  // when the head flag drops. The engine reads only a claimed packet, from
  // its first beat to its last, and takes beats only while it reads. A purge
  // of the claimed queue while the packet is still unread keeps that packet.
  reg       claimed_reg;
  reg [3:0] claim_tid_reg;
  reg       claim_unread_reg;
  reg       reading_reg;


  assign sx_active = reading_reg;
  assign sx_purge_keep = claim_unread_reg && sx_purge[claim_tid_reg];

  always @(*) begin
    if (sx_ready) assume (reading_reg);
    if (claim_now) assume (sx_head_valid && !claimed_reg);
    if (read_now) assume (claimed_reg && sx_head_valid && !reading_reg);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      claimed_reg      <= 1'b0;
      claim_tid_reg    <= 4'd0;
      claim_unread_reg <= 1'b0;
      reading_reg      <= 1'b0;
    end else begin
      if (claim_now) begin
        claimed_reg   <= 1'b1;
        claim_tid_reg <= sx_head_tid;
      end else if (!sx_head_valid) begin
        claimed_reg <= 1'b0;
      end
      claim_unread_reg <= claimed_reg && sx_head_valid;
      if (read_now) reading_reg <= 1'b1;
      else if (out_beat && sx_last) reading_reg <= 1'b0;
    end
  end

  // FILTER REFERENCE
  // A first beat passes when its queue is enabled and not purged. A later beat
  // passes when its packet passed so far and the queue stayed open in every
  // cycle since the first beat. The first beat a passing packet loses leaves a
  // cut marker behind.
  wire [     15:0] queue_open = sx_q_enabled & ~sx_purge;
  reg              port_pass_reg;
  reg              port_closed_reg;
  reg  [SEQ_W-1:0] packet_reg;  // packet number of the packet at the port

  wire             first = !port_open_reg;
  wire [      3:0] beat_tid = first ? s_axis_tid : port_tid_reg;
  wire             closed_now = port_closed_reg || !queue_open[beat_tid];
  wire             ref_pass = first ? queue_open[beat_tid] : (port_pass_reg && !closed_now);
  wire             ref_marker = !first && port_pass_reg && closed_now;
  wire [SEQ_W-1:0] beat_packet = first ? packet_reg + 1'b1 : packet_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      seq_reg         <= {SEQ_W{1'b0}};
      port_open_reg   <= 1'b0;
      port_tid_reg    <= 4'd0;
      port_pass_reg   <= 1'b0;
      port_closed_reg <= 1'b0;
      packet_reg      <= {SEQ_W{1'b0}};
    end else begin
      if (port_open_reg && !queue_open[port_tid_reg]) port_closed_reg <= 1'b1;
      if (in_beat) begin
        seq_reg       <= seq_reg + 1'b1;
        port_open_reg <= !s_axis_tlast;
        port_tid_reg  <= beat_tid;
        port_pass_reg <= ref_pass;
        packet_reg    <= beat_packet;
        if (first) port_closed_reg <= 1'b0;
      end
    end
  end

  // DROP COUNT
  reg       drop_expected_reg;
  reg [3:0] drop_tid_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      drop_expected_reg <= 1'b0;
      drop_tid_reg      <= 4'd0;
    end else begin
      drop_expected_reg <= in_beat && !ref_pass;
      drop_tid_reg      <= beat_tid;
    end
  end

  drop_counted_exactly :
  assert property (@(posedge clk) !settled ||
      (sx_drop_inc == (drop_expected_reg ? (16'd1 << drop_tid_reg) : 16'd0)));

  // BEAT TABLE
  reg [BEATS-1:0] passed_reg;
  reg [3:0] queue_reg[0:BEATS-1];
  reg [SEQ_W-1:0] owner_reg[0:BEATS-1];  // packet number
  reg [BEATS-1:0] last_reg;
  reg [BEATS-1:0] purged_reg;  // its queue was purged after it was accepted
  reg [BEATS-1:0] marker_reg;  // by packet number, a cut marker was written

  genvar k;
  generate
    for (k = 0; k < BEATS; k = k + 1) begin : g_beat
      always @(posedge clk) begin
        if (!aresetn) begin
          passed_reg[k] <= 1'b0;
          queue_reg[k]  <= 4'd0;
          owner_reg[k]  <= {SEQ_W{1'b0}};
          last_reg[k]   <= 1'b0;
          purged_reg[k] <= 1'b0;
          marker_reg[k] <= 1'b0;
        end else begin
          if (in_beat && seq_reg == k) begin
            passed_reg[k] <= ref_pass;
            queue_reg[k]  <= beat_tid;
            owner_reg[k]  <= beat_packet;
            last_reg[k]   <= s_axis_tlast;
          end
          if (k < seq_reg && sx_purge[queue_reg[k]]) purged_reg[k] <= 1'b1;
          if (in_beat && ref_marker && beat_packet == k) marker_reg[k] <= 1'b1;
        end
      end
    end
  endgenerate

  // OUTPUT SCOREBOARD
  // Beats come out in acceptance order. A passed beat may be missing only when
  // its queue was purged after it arrived, and then only with its whole packet.
  reg                 any_out_reg;
  reg     [SEQ_W-1:0] last_out_reg;
  reg                 out_open_reg;  // the last beat out did not end its packet
  reg                 tagged_reg;
  reg     [SEQ_W-1:0] tag_seq_reg;
  reg     [    127:0] tag_data_reg;

  wire    [SEQ_W-1:0] out_seq = sx_data[SEQ_W-1:0];
  wire    [SEQ_W-1:0] out_packet = owner_reg[out_seq];
  wire    [SEQ_W-1:0] prev_packet = owner_reg[last_out_reg];

  reg                 skip_bad;
  reg                 skip_purged;
  integer             j;
  always @(*) begin
    skip_bad = 1'b0;
    skip_purged = 1'b0;
    for (j = 0; j < BEATS; j = j + 1) begin
      if ((!any_out_reg || j > last_out_reg) && j < out_seq && passed_reg[j]) begin
        skip_purged = 1'b1;
        if (!purged_reg[j] || owner_reg[j] == out_packet) skip_bad = 1'b1;
        if (any_out_reg && owner_reg[j] == prev_packet) skip_bad = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      any_out_reg  <= 1'b0;
      last_out_reg <= {SEQ_W{1'b0}};
      out_open_reg <= 1'b0;
      tagged_reg   <= 1'b0;
      tag_seq_reg  <= {SEQ_W{1'b0}};
      tag_data_reg <= 128'd0;
    end else begin
      if (out_beat) out_open_reg <= !sx_last;
      if (out_beat && !sx_cut) begin
        any_out_reg  <= 1'b1;
        last_out_reg <= out_seq;
      end
      if (in_beat && tag_now && !tagged_reg) begin
        tagged_reg   <= 1'b1;
        tag_seq_reg  <= seq_reg;
        tag_data_reg <= s_axis_tdata;
      end
    end
  end

  beat_was_passed :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut ||
      (out_seq < seq_reg && passed_reg[out_seq]));
  beat_in_order :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut || !any_out_reg ||
      out_seq > last_out_reg);
  beat_not_lost :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut || !skip_bad);
  beat_last_kept :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut || sx_last == last_reg[out_seq]);
  packet_not_mixed :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut || !out_open_reg ||
      out_packet == prev_packet);
  beat_data_kept :
  assert property (@(posedge clk) !settled || !out_beat || sx_cut || !tagged_reg ||
      out_seq != tag_seq_reg || sx_data == tag_data_reg);
  marker_after_cut_packet :
  assert property (@(posedge clk) !settled || !out_beat || !sx_cut ||
      (any_out_reg && out_open_reg && marker_reg[prev_packet] && sx_last));

  // REACH
  reg dropped_seen_reg;

  always @(posedge clk) begin
    if (!aresetn) dropped_seen_reg <= 1'b0;
    else if (in_beat && first && !ref_pass) dropped_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (settled) begin
      cover (out_beat && sx_last && !sx_cut);
      cover (out_beat && sx_cut);
      cover (out_beat && !sx_cut && dropped_seen_reg);
      cover (out_beat && !sx_cut && skip_purged);
    end
  end

endmodule
