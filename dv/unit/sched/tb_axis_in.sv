// Random packet testbench of the stream input buffer.
module tb_axis_in;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  logic s_axis_tvalid, s_axis_tready, s_axis_tlast;
  logic [127:0] s_axis_tdata;
  logic [  3:0] s_axis_tid;
  logic sx_valid, sx_ready, sx_last, sx_cut, sx_active;
  logic [127:0] sx_data;
  logic sx_head_valid;
  logic [3:0] sx_head_tid;
  logic [15:0] sx_q_enabled, sx_purge, sx_drop_inc;
  logic sx_purge_keep;

  ez_axis_in dut (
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

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%t %s", $time, msg);
  endtask

  // PRODUCER
  // Beat data: packet number in [127:96], queue in [95:92], beat in [31:0].
  int packet_count = 0;
  int expected[$];  // packet numbers the consumer must see, in order
  int lengths[int];
  int sent_beats = 0;
  int gap_percent = 0;

  // The driver changes its outputs just after an edge and learns from a
  // sampled flag whether the beat was taken at that edge.
  logic in_taken = 1'b0;
  always @(posedge clk) in_taken <= s_axis_tvalid && s_axis_tready;

  // A copy repeats the data of an earlier packet beat for beat.
  task automatic send_packet(input int q, input int beats, input bit expect_it,
                             input int copy_of = -1);
    int id = (copy_of >= 0) ? copy_of : packet_count++;
    lengths[id] = beats;
    if (expect_it) expected.push_back(id);
    #0.1;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        s_axis_tvalid = 1'b0;
        @(posedge clk);
        #0.1;
      end
      s_axis_tvalid = 1'b1;
      s_axis_tid    = 4'(q);
      s_axis_tdata  = {32'(id), 4'(q), 60'd0, 32'(b)};
      s_axis_tlast  = (b == beats - 1);
      do begin
        @(posedge clk);
        #0.1;
      end while (!in_taken);
      sent_beats++;
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  // CONSUMER
  int ready_percent = 100;
  int got_beats = 0;
  int cuts = 0;
  int current = -1;
  logic active_reg = 1'b0;
  int next_beat = 0;
  int drops[16];

  always @(posedge clk) begin
    sx_ready <= aresetn && ($urandom_range(99) < ready_percent);
    for (int q = 0; q < 16; q++) if (aresetn && sx_drop_inc[q]) drops[q]++;
    if (aresetn && sx_valid && sx_ready) begin
      got_beats++;
      if (sx_cut) begin
        cuts++;
        if (!sx_last) fail("cut marker without last");
        current = -1;
      end else begin
        if (current < 0) begin
          if (expected.size() == 0) fail($sformatf("unexpected packet %0d", sx_data[127:96]));
          else if (sx_data[127:96] != expected[0])
            fail($sformatf("packet %0d, expected %0d", sx_data[127:96], expected[0]));
          else void'(expected.pop_front());
          current   = sx_data[127:96];
          next_beat = 0;
        end
        if (sx_data[127:96] != current || sx_data[31:0] != next_beat)
          fail($sformatf("beat %0d of packet %0d out of order", sx_data[31:0], sx_data[127:96]));
        if (sx_last != (next_beat == lengths[current] - 1)) fail("last misplaced");
        next_beat++;
        if (sx_last) current = -1;
      end
    end
    active_reg <= (current >= 0);
  end

  assign sx_active = active_reg;

  task automatic wait_drained(input int limit);
    int t = 0;
    while ((expected.size() != 0 || current >= 0) && t < limit) begin
      @(posedge clk);
      t++;
    end
    if (expected.size() != 0) fail($sformatf("%0d packets never arrived", expected.size()));
    #0.1;
  endtask

  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  // TRACE
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && aresetn && $time < 40000)
      $display(
          "%t in %b%b %0d:%0d  out %b%b %0d:%0d last %b",
          $time,
          s_axis_tvalid,
          s_axis_tready,
          s_axis_tdata[127:96],
          s_axis_tdata[31:0],
          sx_valid,
          sx_ready,
          sx_data[127:96],
          sx_data[31:0],
          sx_last
      );
  end

  // TEST SEQUENCE
  int start_time;
  int beats_before;
  int reset_beats;
  int copied;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    s_axis_tdata = '0;
    s_axis_tid = '0;
    sx_q_enabled = 16'h0000;
    sx_purge = 16'h0000;
    sx_purge_keep = 1'b0;
    foreach (drops[q]) drops[q] = 0;
    repeat (4) @(posedge clk);
    if (s_axis_tready) fail("tready high during reset");
    aresetn <= 1'b1;

    // Every queue disabled: the first packet is taken and dropped
    send_packet(3, 4, 0);
    step(4);
    if (drops[3] != 4) fail($sformatf("%0d drops counted, expected 4", drops[3]));

    // Full rate in and out
    sx_q_enabled = 16'h000f;
    start_time   = $time;
    beats_before = got_beats;
    for (int i = 0; i < 40; i++) send_packet(i % 4, 1 + (i * 7) % 16, 1);
    wait_drained(1000);
    $display("full rate: %0d beats in %0d cycles", got_beats - beats_before,
             ($time - start_time) / 2);
    if (got_beats - beats_before < (($time - start_time) / 2) - 16)
      fail($sformatf("%0d beats in %0d cycles", got_beats - beats_before, ($time - start_time) / 2
           ));

    // Random gaps and backpressure
    gap_percent   = 30;
    ready_percent = 60;
    for (int i = 0; i < 200; i++) send_packet($urandom_range(3), $urandom_range(1, 40), 1);
    wait_drained(20000);

    // A disabled queue loses whole packets only
    sx_q_enabled = 16'h000b;
    drops[2] = 0;
    for (int i = 0; i < 20; i++) send_packet(i % 4, 3, (i % 4) != 2);
    wait_drained(5000);
    if (drops[2] != 15) fail($sformatf("%0d drops for queue 2, expected 15", drops[2]));

    // Full buffer: the consumer stops, the port backs up, nothing is lost
    gap_percent   = 0;
    ready_percent = 0;
    sx_q_enabled  = 16'h000f;
    fork
      for (int i = 0; i < 20; i++) send_packet(i % 2, 20, 1);
      begin
        repeat (400) @(posedge clk);
        if (s_axis_tready) fail("tready high with a full buffer");
        ready_percent = 100;
      end
    join
    wait_drained(2000);

    // Purge: queue 1 packets buffered behind queue 0 packets are discarded
    ready_percent = 0;
    step(4);
    for (int i = 0; i < 6; i++) send_packet(i % 2, 5, (i % 2) == 0);
    sx_q_enabled = 16'h000d;
    step(1);
    sx_purge = 16'h0002;
    step(1);
    sx_purge = 16'h0000;
    step(4);
    ready_percent = 100;
    wait_drained(2000);
    sx_q_enabled = 16'h000f;
    send_packet(1, 3, 1);
    wait_drained(200);

    // Disable in the middle of a packet: a cut marker ends it
    cuts = 0;
    fork
      send_packet(0, 30, 1);
      begin
        step(10);
        sx_q_enabled = 16'h000e;
        sx_purge = 16'h0001;
        step(1);
        sx_purge = 16'h0000;
      end
    join
    repeat (50) @(posedge clk);
    if (cuts != 1) fail($sformatf("%0d cut markers, expected 1", cuts));
    sx_q_enabled = 16'h000f;
    send_packet(0, 2, 1);
    wait_drained(200);

    // Quick re-enable: the picked head packet and later packets survive, a packet
    // buffered behind the head at the purge is discarded
    ready_percent = 0;
    step(4);
    send_packet(1, 4, 1);
    send_packet(1, 3, 0);
    wait (sx_head_valid && sx_head_tid == 4'd1);
    step(1);
    sx_q_enabled = 16'h000d;
    step(1);
    sx_purge = 16'h0002;
    sx_purge_keep = 1'b1;
    step(1);
    sx_purge = 16'h0000;
    sx_purge_keep = 1'b0;
    sx_q_enabled = 16'h000f;
    for (int i = 0; i < 3; i++) send_packet(1, 2 + i, 1);
    step(4);
    ready_percent = 100;
    wait_drained(500);

    // A purge without the keep flag discards the offered head packet
    ready_percent = 0;
    send_packet(2, 3, 0);
    wait (sx_head_valid && sx_head_tid == 4'd2);
    step(1);
    sx_q_enabled = 16'h000b;
    step(1);
    sx_purge = 16'h0004;
    step(1);
    sx_purge = 16'h0000;
    sx_q_enabled = 16'h000f;
    send_packet(2, 2, 1);
    step(4);
    ready_percent = 100;
    wait_drained(500);

    // A packet cut by a purge is discarded, and the same packet sent again
    // whole comes out whole
    if ($test$plusargs("resend")) begin
      copied = packet_count;
      ready_percent = 0;
      fork
        send_packet(2, 28, 0);
        begin
          step(12);
          sx_q_enabled = 16'h000b;
          sx_purge = 16'h0004;
          step(1);
          sx_purge = 16'h0000;
        end
      join
      step(20);
      sx_q_enabled  = 16'h000f;
      ready_percent = 100;
      send_packet(2, 28, 1, copied);
      wait_drained(500);
    end

    // Reset inside a packet: its rest is a new packet, dropped for a disabled queue
    ready_percent = 0;
    drops[1] = 0;
    beats_before = sent_beats;
    fork
      send_packet(1, 12, 0);
      begin
        step(5);
        aresetn = 1'b0;
        sx_q_enabled = 16'h000d;
        step(3);
        reset_beats = sent_beats - beats_before;
        if (s_axis_tready) fail("tready high during reset");
        aresetn = 1'b1;
      end
    join
    step(4);
    if (drops[1] != 12 - reset_beats)
      fail($sformatf("%0d beats dropped after the reset, expected %0d", drops[1], 12 - reset_beats
           ));
    ready_percent = 100;
    sx_q_enabled  = 16'h000f;
    send_packet(2, 3, 1);
    wait_drained(200);
    if (got_beats == 0) fail("nothing delivered");

    repeat (20) @(posedge clk);
    $display("%0d packets, %0d beats sent, %0d beats delivered", packet_count, sent_beats,
             got_beats);
    if (errors == 0) begin
      $display("TEST PASSED");
      $display("tb_axis_in: 1 passed, 0 failed");
    end else begin
      $display("TEST FAILED");
      $display("tb_axis_in: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #4000000;
    $error("timeout");
    $finish;
  end

endmodule
