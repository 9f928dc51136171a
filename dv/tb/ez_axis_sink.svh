class ez_axis_sink;
  virtual ez_axis_if vif;
  ez_scoreboard sb;
  int stall_pct = 10;
  ez_packet open_packet[16];
  int beats_taken;
  int packets_taken;

  // PORT PROBES
  // First beat and trailer of each packet, by queue and ring slot of the trailer, in arrival
  // order, because a ring size write starts the slots again from 0
  realtime open_first[16];
  realtime packet_first[int][$];
  realtime packet_last[int][$];

  bit prev_wait;
  bit [132:0] prev_beat;

  function new(virtual ez_axis_if vif, ez_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.aresetn) begin
        foreach (open_packet[i]) open_packet[i] = null;
        prev_wait = 0;
        vif.tready <= 1'b0;
        continue;
      end
      check_stability();
      if (vif.tvalid && vif.tready) take();
      vif.tready <= ($urandom_range(99) >= stall_pct);
    end
  endtask

  function void check_stability();
    bit [132:0] beat = {vif.tdata, vif.tid, vif.tlast};
    if (prev_wait && (!vif.tvalid || beat != prev_beat))
      ez_log::error("m_axis: tvalid dropped or beat changed before tready");
    prev_wait = vif.tvalid && !vif.tready;
    prev_beat = beat;
  endfunction

  function void take();
    int tid = vif.tid;
    foreach (open_packet[i])
      if (i != tid && open_packet[i] != null)
        ez_log::error($sformatf("m_axis: tid %0d beat inside an open packet of tid %0d", tid, i));
    if (open_packet[tid] == null) begin
      open_packet[tid] = new();
      open_packet[tid].tid = vif.tid;
      open_first[tid] = $realtime;
    end
    open_packet[tid].beats.push_back(vif.tdata);
    beats_taken++;
    if (vif.tlast) begin
      int key = packet_key(tid, vif.tdata[EZ_R_T_INDEX+:16]);
      packet_first[key].push_back(open_first[tid]);
      packet_last[key].push_back($realtime);
      packets_taken++;
      sb.stream_packet(open_packet[tid]);
      open_packet[tid] = null;
    end
  endfunction

  function int packet_key(int tid, int index);
    return (tid << 16) | index;
  endfunction

  function void check_idle();
    foreach (open_packet[i])
      if (open_packet[i] != null)
        ez_log::error($sformatf("m_axis: packet of tid %0d left open with %0d beats", i,
                                open_packet[i].beats.size()));
  endfunction
endclass
