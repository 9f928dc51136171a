// Checker bound onto ez_axis_in for the port filter's drops and the order of the beats it passes.
module ez_axis_in_order_chk (
    input wire         clk,
    input wire         aresetn,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire [127:0] s_axis_tdata,
    input wire [  3:0] s_axis_tid,
    input wire         s_axis_tlast,
    input wire         sx_valid,
    input wire         sx_ready,
    input wire [127:0] sx_data,
    input wire         sx_last,
    input wire         sx_cut,
    input wire         discard,        // head beat popped without being offered
    input wire [ 15:0] sx_q_enabled,
    input wire [ 15:0] sx_purge,
    input wire [ 15:0] sx_drop_inc
);

  typedef struct {
    logic [127:0] data;
    logic [3:0]   tid;
    logic         last;
    logic         cut;
    int           packet;
    logic         purged;
  } entry_t;

  wire           in_beat = s_axis_tvalid && s_axis_tready;
  wire           out_beat = sx_valid && sx_ready;

  // FILTER REFERENCE
  // A first beat passes when its queue is enabled and not purged. A later beat
  // passes when its packet passed so far and the queue stayed open in every
  // cycle since the first beat. The first beat a passing packet loses leaves a
  // cut marker behind.
  logic          port_open;
  logic   [ 3:0] port_tid;
  logic          port_pass;
  logic          port_closed;
  int            packet;

  wire    [15:0] queue_open = sx_q_enabled & ~sx_purge;
  wire           first = !port_open;
  wire    [ 3:0] beat_tid = first ? s_axis_tid : port_tid;
  wire           closed_now = port_closed || !queue_open[beat_tid];
  wire           ref_pass = first ? queue_open[beat_tid] : (port_pass && !closed_now);
  wire           ref_marker = !first && port_pass && closed_now;

  // BEATS PASSED AND NOT YET OUT
  // A purge marks the packets of the queue held at that time, the beats and
  // any marker that arrive later included. The buffer pops every held beat in
  // order, either out on sx or discarded. Only a marked packet may be
  // discarded, and then as a whole. A marked packet can still come out,
  // because a packet already claimed or being read is kept.
  entry_t        held                                                                 [$];
  logic          purged_packet                                                        [int];
  logic          out_open;
  logic          discard_open;

  function automatic logic fits_entry(input entry_t entry);
    return sx_cut == entry.cut && sx_last == entry.last && (sx_cut || sx_data === entry.data);
  endfunction

  int            popped_packet;  // packet of the last entry popped

  function automatic logic out_fits();
    return held.size() > 0 && !discard_open && fits_entry(held[0]);
  endfunction

  // A discard starts at a packet's first held beat, which is a first beat.
  function automatic logic discard_fits();
    return held.size() > 0 && !out_open && held[0].purged &&
        (discard_open || held[0].packet != popped_packet);
  endfunction

  // Both checks are made at the clock edge and reported a cycle later.
  logic         miss;
  logic [129:0] miss_beat;
  logic         stray;

  always @(posedge clk) begin
    if (!aresetn) begin
      port_open     <= 1'b0;
      port_tid      <= 4'd0;
      port_pass     <= 1'b0;
      port_closed   <= 1'b0;
      packet        <= 0;
      out_open      <= 1'b0;
      discard_open  <= 1'b0;
      popped_packet <= 0;
      miss          <= 1'b0;
      miss_beat     <= 130'd0;
      stray         <= 1'b0;
      held.delete();
      purged_packet.delete();
    end else begin
      // Output side
      miss      <= out_beat && !out_fits();
      miss_beat <= {sx_cut, sx_last, sx_data};
      stray     <= discard && !discard_fits();
      if ((out_beat || discard) && held.size() > 0) begin
        if (held[0].last) purged_packet.delete(held[0].packet);
        popped_packet <= held[0].packet;
        void'(held.pop_front());
      end
      if (out_beat) out_open <= !sx_last;
      if (discard) discard_open <= !sx_last;

      // Purge marks
      foreach (held[i])
      if (sx_purge[held[i].tid]) begin
        held[i].purged = 1'b1;
        purged_packet[held[i].packet] = 1'b1;
      end

      // Port side
      if (port_open && !queue_open[port_tid]) port_closed <= 1'b1;
      if (in_beat) begin
        automatic int number = first ? packet + 1 : packet;
        port_open <= !s_axis_tlast;
        port_tid  <= beat_tid;
        port_pass <= ref_pass;
        packet    <= number;
        if (first) port_closed <= 1'b0;
        if (ref_pass || ref_marker)
          held.push_back('{s_axis_tdata, beat_tid, s_axis_tlast || ref_marker, ref_marker, number,
                         purged_packet.exists(number)});
      end
    end
  end

  // DROPS
  drop_counted :
  assert property (@(posedge clk) disable iff (!aresetn) in_beat && !ref_pass |=> sx_drop_inc == (16'd1 << $past(
      beat_tid
  )))
  else $error("dropped beat of queue %0d not counted", $past(beat_tid));

  drop_only_when_dropped :
  assert property (@(posedge clk) disable iff (!aresetn) !(in_beat && !ref_pass) |=> sx_drop_inc == 16'd0)
  else $error("drop counted for a beat that passed");

  // ORDER
  // Every beat out is the next passed beat.
  beat_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) !miss)
  else
    $error(
        "beat %h out with last %b and cut %b, not the next passed beat",
        $sampled(
            miss_beat[127:0]
        ),
        $sampled(
            miss_beat[128]
        ),
        $sampled(
            miss_beat[129]
        )
    );

  discard_whole_purged :
  assert property (@(posedge clk) disable iff (!aresetn) !stray)
  else $error("discarded a beat that is not the next beat of a purged packet");

endmodule

bind ez_axis_in ez_axis_in_order_chk u_axis_in_order_chk (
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
    .discard      (discarding),
    .sx_q_enabled (sx_q_enabled),
    .sx_purge     (sx_purge),
    .sx_drop_inc  (sx_drop_inc)
);
