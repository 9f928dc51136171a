class ez_axis_driver;
  virtual ez_axis_if vif;
  mailbox #(ez_packet) packets;
  int gap_pct = 10;
  int packets_sent;
  int beats_sent;
  bit busy;
  realtime first_taken[ez_packet];  // first beat of a packet taken

  function new(virtual ez_axis_if vif);
    this.vif = vif;
    packets = new();
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
  endfunction

  function void send(ez_packet packet);
    void'(packets.try_put(packet));
  endfunction

  function void flush();
    ez_packet packet;
    while (packets.try_get(packet)) begin
    end
  endfunction

  function int pending();
    return packets.num() + busy;
  endfunction

  // A reset cuts the packet in flight, and the rest of it is never sent.
  task run();
    ez_packet packet;
    vif.tdata <= '0;
    vif.tid <= '0;
    idle();
    forever begin
      packets.get(packet);
      busy = 1;
      for (int i = 0; i < packet.beats.size(); i++) begin
        bit taken = 0;
        if ($urandom_range(99) < gap_pct) begin
          bit cut = 0;
          idle();
          do begin
            @(posedge vif.clk);
            cut = !vif.aresetn;
          end while (!cut && $urandom_range(99) < gap_pct);
          if (cut) break;
        end
        vif.tvalid <= 1'b1;
        vif.tdata <= packet.beats[i];
        vif.tid <= packet.tid;
        vif.tlast <= (i == packet.beats.size() - 1);
        while (!taken) begin
          @(posedge vif.clk);
          if (!vif.aresetn) break;
          taken = vif.tvalid && vif.tready;
        end
        if (!taken) break;
        if (i == 0) first_taken[packet] = $realtime;
        beats_sent++;
      end
      idle();
      packets_sent++;
      busy = 0;
    end
  endtask
endclass
