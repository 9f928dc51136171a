class ez_axi_burst;
  bit [3:0] id;
  bit [39:0] addr;
  int beats;
  int beat;
  longint ready_cycle;
  bit [1:0] resp;
  bit write;
endclass

class ez_mem_region;
  bit [39:0] low;
  bit [39:0] high;  // exclusive
  string name;
endclass

class ez_axi_mem;
  virtual ez_axi_if vif;

  // KNOBS
  int read_latency_min = 4;
  int read_latency_max = 40;
  int write_latency_min = 4;
  int write_latency_max = 40;
  int aw_stall_pct = 10;
  int w_stall_pct = 10;
  int ar_stall_pct = 10;
  int r_gap_pct = 5;
  bit r_interleave = 0;
  int error_per_mille = 0;
  bit [15:0] error_ids = 16'hffff;  // IDs that random errors may hit
  int max_outstanding = 32;
  bit strict_rready = 1;

  // STORAGE
  bit [127:0] lines[bit [35:0]];
  ez_mem_region write_regions[$];
  ez_mem_region error_regions[$];
  ez_mem_region write_holds[$];
  ez_mem_region read_holds[$];

  // OUTSTANDING BURSTS
  ez_axi_burst aw_queue[$];
  bit [127:0] w_data[$];
  bit [15:0] w_strb[$];
  bit w_last[$];
  realtime w_time[$];
  ez_axi_burst b_pending[16][$];
  ez_axi_burst r_pending[16][$];
  ez_axi_burst r_current;
  ez_axi_burst b_current;
  int writes_open;
  int reads_open;

  // STATISTICS
  longint cycle;
  int max_writes_open;
  int max_reads_open;
  int read_bursts[16];
  int write_bursts[16];
  int error_bursts;
  int rule_errors;
  longint id0_write_cycle[bit [39:0]];
  ez_axi_burst answered_writes[$];

  // PORT PROBES
  // Time of the first R beat and of the W beat of each data line of IDs 1 and 2.
  realtime read_taken[bit [35:0]];
  realtime write_taken[bit [35:0]];
  realtime aw_taken[bit [35:0]];  // AW of IDs 1 and 2, by its first line
  int aw_beats[bit [35:0]];

  // PREVIOUS CYCLE, FOR STABILITY CHECKS
  bit prev_aw_wait;
  bit prev_w_wait;
  bit prev_ar_wait;
  bit [71:0] prev_aw;
  bit [144:0] prev_w;
  bit [71:0] prev_ar;

  function new(virtual ez_axi_if vif);
    this.vif = vif;
  endfunction

  // BACKDOOR ACCESS
  function void write_byte(bit [39:0] addr, bit [7:0] value);
    bit [127:0] line;
    line = lines.exists(addr[39:4]) ? lines[addr[39:4]] : '0;
    line[8*addr[3:0]+:8] = value;
    lines[addr[39:4]] = line;
  endfunction

  function bit [7:0] read_byte(bit [39:0] addr);
    if (!lines.exists(addr[39:4])) return 8'h00;
    return lines[addr[39:4]][8*addr[3:0]+:8];
  endfunction

  function void write_bytes(bit [39:0] addr, input byte unsigned data[$]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function void read_bytes(bit [39:0] addr, int count, ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i < count; i++) data.push_back(read_byte(addr + i));
  endfunction

  function void write_line(bit [39:0] addr, bit [127:0] value);
    lines[addr[39:4]] = value;
  endfunction

  function bit [127:0] read_line(bit [39:0] addr);
    return lines.exists(addr[39:4]) ? lines[addr[39:4]] : '0;
  endfunction

  function void write_vector(bit [39:0] addr, bit [511:0] value, int count);
    for (int i = 0; i < count; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function bit [511:0] read_vector(bit [39:0] addr, int count);
    bit [511:0] value = '0;
    for (int i = 0; i < count; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function void fill(bit [39:0] addr, int count, bit [7:0] value);
    for (int i = 0; i < count; i++) write_byte(addr + i, value);
  endfunction

  // ALLOCATION
  bit [39:0] next_free = 40'h01_2340_0000;

  // Buffers start at a random aligned offset so that bursts meet 4 KB boundaries anywhere.
  function bit [39:0] alloc(longint size, int align = 16);
    bit [39:0] addr = next_free + align * $urandom_range(4096 / align - 1);
    addr = (addr + align - 1) / align * align;
    next_free = (addr + size + 4095) / 4096 * 4096 + 4096;
    return addr;
  endfunction

  // REGIONS
  function void allow_writes(bit [39:0] low, longint size, string name);
    ez_mem_region region = new();
    region.low = low;
    region.high = low + size;
    region.name = name;
    write_regions.push_back(region);
  endfunction

  function void inject_errors(bit [39:0] low, longint size);
    ez_mem_region region = new();
    region.low = low;
    region.high = low + size;
    region.name = "error";
    error_regions.push_back(region);
  endfunction

  function void clear_errors();
    error_regions.delete();
  endfunction

  function bit hits_error(bit [39:0] addr, int beats);
    foreach (error_regions[i])
      if (addr < error_regions[i].high && addr + 16 * beats > error_regions[i].low) return 1;
    return 0;
  endfunction

  // HOLDS
  // A held burst stays at the head of its ID, so later responses of that ID wait behind it.
  function void hold_writes(bit [39:0] low, longint size);
    ez_mem_region region = new();
    region.low = low;
    region.high = low + size;
    region.name = "write hold";
    write_holds.push_back(region);
  endfunction

  function void release_writes();
    write_holds.delete();
  endfunction

  function void hold_reads(bit [39:0] low, longint size);
    ez_mem_region region = new();
    region.low = low;
    region.high = low + size;
    region.name = "read hold";
    read_holds.push_back(region);
  endfunction

  function void release_reads();
    read_holds.delete();
  endfunction

  function bit held(ez_axi_burst burst);
    if (burst.write) begin
      foreach (write_holds[i])
        if (burst.addr >= write_holds[i].low && burst.addr < write_holds[i].high) return 1;
    end else begin
      foreach (read_holds[i])
        if (burst.addr >= read_holds[i].low && burst.addr < read_holds[i].high) return 1;
    end
    return 0;
  endfunction

  function bit write_allowed(bit [39:0] addr);
    foreach (write_regions[i])
      if (addr >= write_regions[i].low && addr < write_regions[i].high) return 1;
    return 0;
  endfunction

  // RULE CHECKS
  function void rule_error(string message);
    rule_errors++;
    ez_log::error($sformatf("m_axi: %s", message));
  endfunction

  function void check_request(string channel, bit [3:0] id, bit [39:0] addr, bit [7:0] len,
                              bit [2:0] size, bit [1:0] burst, bit [3:0] cache, bit [2:0] prot,
                              bit lock);
    if (len > 15) rule_error($sformatf("%s id %0d len %0d above 15", channel, id, len));
    if (size != 3'd4) rule_error($sformatf("%s id %0d size %0d", channel, id, size));
    if (burst != 2'd1) rule_error($sformatf("%s id %0d burst type %0d", channel, id, burst));
    if (cache != 4'b0011 || prot != 3'd0 || lock != 1'b0)
      rule_error($sformatf("%s id %0d cache %0h prot %0h lock %0d", channel, id, cache, prot, lock));
    if (addr[3:0] != 4'd0) rule_error($sformatf("%s id %0d unaligned address %h", channel, id, addr));
    if ({28'd0, addr[11:0]} + 16 * (len + 1) > 4096)
      rule_error($sformatf("%s id %0d crosses 4 KB at %h len %0d", channel, id, addr, len));
  endfunction

  function int latency(bit write);
    if (write) return $urandom_range(write_latency_max, write_latency_min);
    return $urandom_range(read_latency_max, read_latency_min);
  endfunction

  function void reset_state();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    w_time.delete();
    for (int i = 0; i < 16; i++) begin
      b_pending[i].delete();
      r_pending[i].delete();
    end
    r_current = null;
    b_current = null;
    writes_open = 0;
    reads_open = 0;
    prev_aw_wait = 0;
    prev_w_wait = 0;
    prev_ar_wait = 0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
  endfunction

  task run();
    reset_state();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.aresetn) begin
        reset_state();
        continue;
      end
      check_stability();
      take_address_write();
      take_write_data();
      retire_write_data();
      drive_write_response();
      take_address_read();
      drive_read_data();
      drive_ready();
    end
  endtask

  function void check_stability();
    bit [71:0] aw_now;
    bit [144:0] w_now;
    bit [71:0] ar_now;
    aw_now = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot,
              vif.awlock, 9'd0};
    w_now = {vif.wdata, vif.wstrb, vif.wlast};
    ar_now = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot,
              vif.arlock, 9'd0};
    if (prev_aw_wait && (!vif.awvalid || aw_now != prev_aw))
      rule_error("AW valid dropped or payload changed before awready");
    if (prev_w_wait && (!vif.wvalid || w_now != prev_w))
      rule_error("W valid dropped or payload changed before wready");
    if (prev_ar_wait && (!vif.arvalid || ar_now != prev_ar))
      rule_error("AR valid dropped or payload changed before arready");
    prev_aw_wait = vif.awvalid && !vif.awready;
    prev_w_wait = vif.wvalid && !vif.wready;
    prev_ar_wait = vif.arvalid && !vif.arready;
    prev_aw = aw_now;
    prev_w = w_now;
    prev_ar = ar_now;
  endfunction

  function void take_address_write();
    ez_axi_burst burst;
    if (!(vif.awvalid && vif.awready)) return;
    check_request("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                  vif.awprot, vif.awlock);
    if (vif.awid > 4'd2) rule_error($sformatf("AW uses unassigned id %0d", vif.awid));
    burst = new();
    burst.write = 1;
    burst.id = vif.awid;
    burst.addr = vif.awaddr;
    burst.beats = vif.awlen + 1;
    burst.resp = 2'd0;
    if (hits_error(burst.addr, burst.beats) ||
        (error_ids[burst.id] && $urandom_range(999) < error_per_mille)) begin
      burst.resp = $urandom_range(1) ? 2'd2 : 2'd3;
      error_bursts++;
    end
    aw_queue.push_back(burst);
    if (burst.id == 4'd1 || burst.id == 4'd2) begin
      aw_taken[burst.addr[39:4]] = $realtime;
      aw_beats[burst.addr[39:4]] = burst.beats;
    end
    if (burst.id == 4'd0)
      for (int i = 0; i < burst.beats; i++) id0_write_cycle[burst.addr+16*i] = cycle;
    write_bursts[burst.id]++;
    writes_open++;
    if (writes_open > max_writes_open) max_writes_open = writes_open;
  endfunction

  function void take_write_data();
    if (!(vif.wvalid && vif.wready)) return;
    w_data.push_back(vif.wdata);
    w_strb.push_back(vif.wstrb);
    w_last.push_back(vif.wlast);
    w_time.push_back($realtime);
  endfunction

  // Write data may run ahead of its address, so beats wait in w_data until their burst is known.
  function void retire_write_data();
    while (aw_queue.size() > 0 && w_data.size() > 0) begin
      ez_axi_burst burst = aw_queue[0];
      bit [39:0] addr = burst.addr + 16 * burst.beat;
      bit [127:0] data = w_data.pop_front();
      bit [15:0] strb = w_strb.pop_front();
      bit last = w_last.pop_front();
      realtime taken = w_time.pop_front();
      bit expect_last = (burst.beat == burst.beats - 1);
      if (last != expect_last)
        rule_error($sformatf("AW id %0d at %h: wlast %0d on beat %0d of %0d", burst.id, burst.addr,
                             last, burst.beat, burst.beats));
      for (int i = 0; i < 16; i++) begin
        if (!strb[i]) continue;
        if (!write_allowed(addr + i)) begin
          rule_error($sformatf("write id %0d to %h outside every output buffer", burst.id,
                               addr + i));
          break;
        end
      end
      if (burst.resp == 2'd0)
        for (int i = 0; i < 16; i++) if (strb[i]) write_byte(addr + i, data[8*i+:8]);
      if (burst.id == 4'd1 || burst.id == 4'd2) write_taken[addr[39:4]] = taken;
      burst.beat++;
      if (burst.beat == burst.beats) begin
        void'(aw_queue.pop_front());
        burst.ready_cycle = cycle + latency(1);
        b_pending[burst.id].push_back(burst);
      end
    end
  endfunction

  function ez_axi_burst pick_ready(bit write);
    int candidates[$];
    for (int id = 0; id < 16; id++) begin
      if (write && b_pending[id].size() > 0 && b_pending[id][0].ready_cycle <= cycle &&
          !held(b_pending[id][0]))
        candidates.push_back(id);
      if (!write && r_pending[id].size() > 0 && r_pending[id][0].ready_cycle <= cycle &&
          !held(r_pending[id][0]))
        candidates.push_back(id);
    end
    if (candidates.size() == 0) return null;
    if (write) return b_pending[candidates[$urandom_range(candidates.size()-1)]][0];
    return r_pending[candidates[$urandom_range(candidates.size()-1)]][0];
  endfunction

  function void drive_write_response();
    if (b_current != null && vif.bvalid && vif.bready) begin
      b_current.ready_cycle = cycle;
      if (b_current.id != 4'd0) answered_writes.push_back(b_current);
      void'(b_pending[b_current.id].pop_front());
      writes_open--;
      b_current = null;
    end
    if (b_current == null) b_current = pick_ready(1);
    if (b_current != null) begin
      vif.bvalid <= 1'b1;
      vif.bid <= b_current.id;
      vif.bresp <= b_current.resp;
    end else begin
      vif.bvalid <= 1'b0;
    end
  endfunction

  function void take_address_read();
    ez_axi_burst burst;
    if (!(vif.arvalid && vif.arready)) return;
    check_request("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                  vif.arprot, vif.arlock);
    if (vif.arid > 4'd3) rule_error($sformatf("AR uses unassigned id %0d", vif.arid));
    burst = new();
    burst.id = vif.arid;
    burst.addr = vif.araddr;
    burst.beats = vif.arlen + 1;
    burst.ready_cycle = cycle + latency(0);
    burst.resp = 2'd0;
    if (hits_error(burst.addr, burst.beats) ||
        (error_ids[burst.id] && $urandom_range(999) < error_per_mille)) begin
      burst.resp = $urandom_range(1) ? 2'd2 : 2'd3;
      error_bursts++;
    end
    r_pending[burst.id].push_back(burst);
    read_bursts[burst.id]++;
    reads_open++;
    if (reads_open > max_reads_open) max_reads_open = reads_open;
  endfunction

  function void drive_read_data();
    if (vif.rvalid && !vif.rready && strict_rready)
      rule_error("rready low while rvalid is high");
    if (r_current != null && vif.rvalid && vif.rready) begin
      note_read(r_current.id, r_current.addr + 16 * r_current.beat);
      r_current.beat++;
      if (r_current.beat == r_current.beats) begin
        void'(r_pending[r_current.id].pop_front());
        reads_open--;
        r_current = null;
      end else if (r_interleave) begin
        r_current = null;
      end
    end else if (r_current != null && vif.rvalid) begin
      return;
    end
    if (r_current == null) r_current = pick_ready(0);
    if (r_current != null && $urandom_range(99) >= r_gap_pct) begin
      bit [39:0] addr = r_current.addr + 16 * r_current.beat;
      vif.rvalid <= 1'b1;
      vif.rid <= r_current.id;
      vif.rdata <= read_line(addr);
      vif.rresp <= r_current.resp;
      vif.rlast <= (r_current.beat == r_current.beats - 1);
    end else begin
      vif.rvalid <= 1'b0;
      vif.rlast <= 1'b0;
    end
  endfunction

  function void note_read(bit [3:0] id, bit [39:0] addr);
    if ((id == 4'd1 || id == 4'd2) && !read_taken.exists(addr[39:4])) read_taken[addr[39:4]] = $realtime;
  endfunction

  // Time of the first R beat of a line, or of the W beat that wrote it; -1 when there was none.
  function realtime first_read(bit [39:0] addr);
    return read_taken.exists(addr[39:4]) ? read_taken[addr[39:4]] : -1.0;
  endfunction

  function realtime line_written(bit [39:0] addr);
    return write_taken.exists(addr[39:4]) ? write_taken[addr[39:4]] : -1.0;
  endfunction

  // Time and length of the write burst that starts at a line, or -1 and 0.
  function realtime burst_taken(bit [39:0] addr);
    return aw_taken.exists(addr[39:4]) ? aw_taken[addr[39:4]] : -1.0;
  endfunction

  function int burst_beats(bit [39:0] addr);
    return aw_beats.exists(addr[39:4]) ? aw_beats[addr[39:4]] : 0;
  endfunction

  function void drive_ready();
    bit room = (writes_open < max_outstanding);
    vif.awready <= room && ($urandom_range(99) >= aw_stall_pct);
    vif.wready <= ($urandom_range(99) >= w_stall_pct);
    vif.arready <= (reads_open < max_outstanding) && ($urandom_range(99) >= ar_stall_pct);
  endfunction

  // Cycle of the last write response to a burst inside [low, low + size).
  function longint last_response(bit [39:0] low, longint size);
    longint last = 0;
    foreach (answered_writes[i])
      if (answered_writes[i].addr >= low && answered_writes[i].addr < low + size &&
          answered_writes[i].ready_cycle > last)
        last = answered_writes[i].ready_cycle;
    return last;
  endfunction

  function void report();
    $display("m_axi: max bursts in flight: %0d reads, %0d writes", max_reads_open, max_writes_open);
    $display("m_axi: read bursts by id %0d %0d %0d %0d, write bursts by id %0d %0d %0d",
             read_bursts[0], read_bursts[1], read_bursts[2], read_bursts[3], write_bursts[0],
             write_bursts[1], write_bursts[2]);
    if (error_bursts > 0) $display("m_axi: %0d bursts answered with an error", error_bursts);
  endfunction
endclass
