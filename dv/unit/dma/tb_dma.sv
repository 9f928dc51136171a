// Random unit test of the DMA engine against an AXI4 memory with long latency.
module tb_dma;

  localparam int RD_N = 4;
  localparam int WR_N = 3;
  localparam int IDS = 16;
  localparam longint TIMEOUT = 400000;

  // commands per client before and after the reset
  localparam int RD_TARGET[RD_N] = '{40, 50, 50, 40};
  localparam int WR_TARGET[WR_N] = '{60, 40, 40};
  localparam int FAST_BYTES = 65536;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  longint now = 0;
  logic   reset_q = 1'b1;
  always @(posedge clk) reset_q <= !aresetn;
  int errors = 0;
  bit trace = $test$plusargs("trace");

  // DUT
  logic [3:0] m_axi_arid, m_axi_rid, m_axi_awid, m_axi_bid;
  logic [39:0] m_axi_araddr, m_axi_awaddr;
  logic [7:0] m_axi_arlen, m_axi_awlen;
  logic [2:0] m_axi_arsize, m_axi_awsize, m_axi_arprot, m_axi_awprot;
  logic [1:0] m_axi_arburst, m_axi_awburst, m_axi_rresp, m_axi_bresp;
  logic m_axi_arlock, m_axi_awlock;
  logic [3:0] m_axi_arcache, m_axi_awcache;
  logic m_axi_arvalid, m_axi_arready, m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic m_axi_bvalid, m_axi_bready;
  logic [127:0] m_axi_rdata, m_axi_wdata;
  logic [15:0] m_axi_wstrb;

  logic rd_cmd_valid[RD_N], rd_cmd_ready[RD_N];
  logic [39:0] rd_cmd_addr[RD_N];
  logic [31:0] rd_cmd_len [RD_N];
  logic rd_valid[RD_N], rd_ready[RD_N], rd_last[RD_N], rd_err[RD_N], rd_flush[RD_N];
  logic rd_rewind[RD_N];
  logic [127:0] rd_data [RD_N];
  logic [  4:0] rd_bytes[RD_N];

  logic wr_cmd_valid[WR_N], wr_cmd_ready[WR_N];
  logic [39:0] wr_cmd_addr[WR_N];
  logic wr_valid[WR_N], wr_ready[WR_N], wr_last[WR_N];
  logic [127:0] wr_data [WR_N];
  logic [  4:0] wr_bytes[WR_N];
  logic wr_done_valid[WR_N], wr_done_err[WR_N];
  logic [31:0] wr_done_bytes[WR_N];

  ez_dma u_dut (
      .clk           (clk),
      .aresetn       (aresetn),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .rd0_cmd_valid (rd_cmd_valid[0]),
      .rd0_cmd_ready (rd_cmd_ready[0]),
      .rd0_cmd_addr  (rd_cmd_addr[0]),
      .rd0_cmd_len   (rd_cmd_len[0]),
      .rd0_valid     (rd_valid[0]),
      .rd0_ready     (rd_ready[0]),
      .rd0_data      (rd_data[0]),
      .rd0_last      (rd_last[0]),
      .rd0_bytes     (rd_bytes[0]),
      .rd0_err       (rd_err[0]),
      .rd0_flush     (rd_flush[0]),
      .rd1_cmd_valid (rd_cmd_valid[1]),
      .rd1_cmd_ready (rd_cmd_ready[1]),
      .rd1_cmd_addr  (rd_cmd_addr[1]),
      .rd1_cmd_len   (rd_cmd_len[1]),
      .rd1_valid     (rd_valid[1]),
      .rd1_ready     (rd_ready[1]),
      .rd1_data      (rd_data[1]),
      .rd1_last      (rd_last[1]),
      .rd1_bytes     (rd_bytes[1]),
      .rd1_err       (rd_err[1]),
      .rd1_flush     (rd_flush[1]),
      .rd1_rewind    (rd_rewind[1]),
      .rd2_cmd_valid (rd_cmd_valid[2]),
      .rd2_cmd_ready (rd_cmd_ready[2]),
      .rd2_cmd_addr  (rd_cmd_addr[2]),
      .rd2_cmd_len   (rd_cmd_len[2]),
      .rd2_valid     (rd_valid[2]),
      .rd2_ready     (rd_ready[2]),
      .rd2_data      (rd_data[2]),
      .rd2_last      (rd_last[2]),
      .rd2_bytes     (rd_bytes[2]),
      .rd2_err       (rd_err[2]),
      .rd2_flush     (rd_flush[2]),
      .rd2_rewind    (rd_rewind[2]),
      .rd3_cmd_valid (rd_cmd_valid[3]),
      .rd3_cmd_ready (rd_cmd_ready[3]),
      .rd3_cmd_addr  (rd_cmd_addr[3]),
      .rd3_cmd_len   (rd_cmd_len[3]),
      .rd3_valid     (rd_valid[3]),
      .rd3_ready     (rd_ready[3]),
      .rd3_data      (rd_data[3]),
      .rd3_last      (rd_last[3]),
      .rd3_bytes     (rd_bytes[3]),
      .rd3_err       (rd_err[3]),
      .rd3_flush     (rd_flush[3]),
      .rd3_rewind    (rd_rewind[3]),
      .wr0_cmd_valid (wr_cmd_valid[0]),
      .wr0_cmd_ready (wr_cmd_ready[0]),
      .wr0_cmd_addr  (wr_cmd_addr[0]),
      .wr0_valid     (wr_valid[0]),
      .wr0_ready     (wr_ready[0]),
      .wr0_data      (wr_data[0]),
      .wr0_last      (wr_last[0]),
      .wr0_bytes     (wr_bytes[0]),
      .wr0_done_valid(wr_done_valid[0]),
      .wr0_done_err  (wr_done_err[0]),
      .wr0_done_bytes(wr_done_bytes[0]),
      .wr1_cmd_valid (wr_cmd_valid[1]),
      .wr1_cmd_ready (wr_cmd_ready[1]),
      .wr1_cmd_addr  (wr_cmd_addr[1]),
      .wr1_valid     (wr_valid[1]),
      .wr1_ready     (wr_ready[1]),
      .wr1_data      (wr_data[1]),
      .wr1_last      (wr_last[1]),
      .wr1_bytes     (wr_bytes[1]),
      .wr1_done_valid(wr_done_valid[1]),
      .wr1_done_err  (wr_done_err[1]),
      .wr1_done_bytes(wr_done_bytes[1]),
      .wr2_cmd_valid (wr_cmd_valid[2]),
      .wr2_cmd_ready (wr_cmd_ready[2]),
      .wr2_cmd_addr  (wr_cmd_addr[2]),
      .wr2_valid     (wr_valid[2]),
      .wr2_ready     (wr_ready[2]),
      .wr2_data      (wr_data[2]),
      .wr2_last      (wr_last[2]),
      .wr2_bytes     (wr_bytes[2]),
      .wr2_done_valid(wr_done_valid[2]),
      .wr2_done_err  (wr_done_err[2]),
      .wr2_done_bytes(wr_done_bytes[2])
  );

  // TEST CONTROL
  // Mode 0 is the random phase, mode 1 the throughput phase with a memory
  // that answers at once and never pushes back.
  int mode = 0;
  bit stop_rd = 1'b0;
  bit stop_wr = 1'b0;
  int rd_done_count[RD_N];
  int rd_flush_count[RD_N];
  int rd_err_count = 0;
  int wr_done_count[WR_N];
  int wr_err_count = 0;
  int flush_mid = 0;
  int flush_at_last = 0;
  int first_cycle_cmds = 0;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(0, 99) < percent) ? 1 : 0;
  endfunction

  // MEMORY CONTENT
  // Reads come from regions that are never written, so their data is a fixed
  // function of the address. Written bytes are kept by address.
  function automatic logic [7:0] rd_pattern(logic [39:0] a);
    logic [39:0] m;
    m = a ^ (a >> 11) ^ (a >> 23);
    return m[7:0] ^ m[15:8] ^ 8'h5a;
  endfunction

  function automatic logic [127:0] rd_beat(logic [39:0] a);
    logic [127:0] d;
    for (int i = 0; i < 16; i++) d[8*i+:8] = rd_pattern(a + i);
    return d;
  endfunction

  function automatic logic [7:0] wr_pattern(logic [39:0] a, int serial);
    logic [39:0] m;
    m = a * 40'd13 + (a >> 9) + serial * 7;
    return m[7:0];
  endfunction

  logic [7:0] wmem[longint];
  logic [39:0] rd_err_addr[RD_N][$];
  logic [39:0] wr_err_addr[WR_N][$];

  // LATENCY
  function automatic int latency();
    int pick;
    if (mode == 1) return 0;
    // one slow stretch in every four lets the in-flight limits fill up
    if ((now / 2000) % 4 == 3) return $urandom_range(150, 400);
    pick = $urandom_range(0, 99);
    if (pick < 45) return $urandom_range(0, 20);
    if (pick < 90) return $urandom_range(20, 100);
    return $urandom_range(100, 160);
  endfunction

  // AXI READ SLAVE
  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [31:0] resp;
    longint      due;
  } rburst_t;

  rburst_t rq[IDS][$];
  int rd_in_flight = 0;
  int rd_in_flight_max = 0;
  int wr_in_flight = 0;
  int wr_in_flight_max = 0;
  int rd_bursts = 0;
  int wr_bursts = 0;

  always @(posedge clk) begin
    if (!aresetn) begin
      for (int i = 0; i < IDS; i++) rq[i].delete();
      rd_in_flight = 0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      rburst_t b;
      int ready_ids[$];
      ready_ids.delete();

      // accepted AR
      if (m_axi_arvalid && m_axi_arready) begin
        b.addr = m_axi_araddr;
        b.len  = m_axi_arlen;
        b.beat = 0;
        b.resp = 0;
        b.due  = now + latency();
        if (mode == 0 && chance(3)) begin
          b.resp[2*$urandom_range(0, m_axi_arlen)+:2] = chance(50) ? 2'b10 : 2'b11;
          if (m_axi_arid < RD_N) rd_err_addr[m_axi_arid].push_back(m_axi_araddr);
        end
        rq[m_axi_arid].push_back(b);
        if (trace)
          $display(
              "%0d AR id %0d addr %h len %0d resp %h", now, m_axi_arid, b.addr, b.len + 1, b.resp
          );
        rd_in_flight++;
        rd_bursts++;
      end

      // accepted R beat
      if (m_axi_rvalid && m_axi_rready) begin
        b = rq[m_axi_rid][0];
        if (b.beat == b.len) begin
          void'(rq[m_axi_rid].pop_front());
          rd_in_flight--;
        end else begin
          b.beat++;
          rq[m_axi_rid][0] = b;
        end
      end
      if (rd_in_flight > rd_in_flight_max) rd_in_flight_max = rd_in_flight;

      // next R beat, interleaving IDs at random
      if (!m_axi_rvalid || m_axi_rready) begin
        for (int i = 0; i < IDS; i++)
        if (rq[i].size() != 0 && rq[i][0].due <= now) ready_ids.push_back(i);
        if (ready_ids.size() != 0 && (mode == 1 || chance(85))) begin
          int id;
          id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          b  = rq[id][0];
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= id;
          m_axi_rdata  <= rd_beat(b.addr + 16 * b.beat);
          m_axi_rresp  <= b.resp[2*b.beat+:2];
          m_axi_rlast  <= (b.beat == b.len);
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rdata  <= 'x;
        end
      end

      m_axi_arready <= (mode == 1) || chance(70);
    end
  end

  // AXI WRITE SLAVE
  // W beats wait in wpend until their AW is accepted, so a slave that takes
  // the data first is modelled too. In every third stretch AWREADY waits for
  // a whole burst of data.
  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_t;

  typedef struct packed {
    logic [1:0] resp;
    longint     due;
  } b_t;

  aw_t awq  [$];
  w_t  wpend[$];

  // Stored beats of every write command that has any, in client order, to
  // check the shape of each burst as its AW is taken.
  typedef struct packed {
    logic [39:0] addr;
    logic [31:0] beats;
    logic [31:0] issued;
  } wshape_t;

  wshape_t wsq[WR_N][$];
  int first_short = 0;
  longint first_aw_at[WR_N];
  logic [39:0] first_aw_addr[WR_N];
  int first_aw_beats[WR_N];

  // A burst in the middle of a command is a full one, as long as the 4 KB
  // page allows. A first burst may be shorter, to start the bus early.
  task automatic aw_shape(int k, logic [39:0] addr, int beats);
    wshape_t c;
    int room;
    int full;
    bit first;
    bit last;
    if (wsq[k].size() == 0) begin
      fail($sformatf("write client %0d: AW at %h with no command", k, addr));
      return;
    end
    c = wsq[k][0];
    room = 256 - int'(addr[11:4]);
    full = (room < 16) ? room : 16;
    first = (c.issued == 0);
    last = (c.issued + beats == c.beats);
    if (addr !== c.addr + 16 * c.issued)
      fail($sformatf("write client %0d: AW at %h, expected %h", k, addr, c.addr + 16 * c.issued));
    if (c.issued + beats > c.beats)
      fail($sformatf("write client %0d: AW of %0d beats with %0d left", k, beats, c.beats - c.issued
           ));
    if (!first && !last && beats != full)
      fail($sformatf(
           "write client %0d: AW at %h of %0d beats inside a command, expected %0d",
           k,
           addr,
           beats,
           full
           ));
    if (first && !last && beats < full) first_short++;
    if (first) begin
      first_aw_at[k]    = now;
      first_aw_addr[k]  = addr;
      first_aw_beats[k] = beats;
    end
    if (last) void'(wsq[k].pop_front());
    else begin
      c.issued += beats;
      wsq[k][0] = c;
    end
  endtask
  int wpend_bursts = 0;
  b_t bq[IDS][$];
  int w_beat = 0;
  int w_early_max = 0;

  function automatic bit w_first_stretch();
    return mode == 0 && (now / 1500) % 3 == 1;
  endfunction

  // Match buffered W beats to accepted AWs and apply them.
  task automatic w_apply();
    aw_t aw;
    w_t  w;
    b_t  bb;
    while (awq.size() != 0 && wpend.size() != 0) begin
      aw = awq[0];
      w  = wpend.pop_front();
      if (trace)
        $display(
            "%0d W id %0d addr %h strb %h last %b",
            now,
            aw.id,
            aw.addr + 16 * w_beat,
            w.strb,
            w.last
        );
      for (int i = 0; i < 16; i++) if (w.strb[i]) wmem[aw.addr+16*w_beat+i] = w.data[8*i+:8];
      if (w.last != (w_beat == aw.len))
        fail($sformatf("wlast %0d on beat %0d of %0d", w.last, w_beat, aw.len + 1));
      if (w.last) wpend_bursts--;
      if (w_beat == aw.len) begin
        bb.resp = 2'b00;
        bb.due  = now + latency();
        if (mode == 0 && chance(3)) begin
          bb.resp = chance(50) ? 2'b10 : 2'b11;
          if (aw.id < WR_N) wr_err_addr[aw.id].push_back(aw.addr);
        end
        bq[aw.id].push_back(bb);
        void'(awq.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!aresetn) begin
      awq.delete();
      wpend.delete();
      wpend_bursts = 0;
      for (int i = 0; i < IDS; i++) bq[i].delete();
      w_beat = 0;
      wr_in_flight = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      aw_t aw;
      w_t  w;
      int  ready_ids[$];
      ready_ids.delete();

      if (m_axi_wvalid && m_axi_wready) begin
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.last = m_axi_wlast;
        wpend.push_back(w);
        if (w.last) wpend_bursts++;
        if (awq.size() == 0 && !(m_axi_awvalid && m_axi_awready) && wpend.size() > w_early_max)
          w_early_max = wpend.size();
      end

      if (m_axi_awvalid && m_axi_awready) begin
        aw.id   = m_axi_awid;
        aw.addr = m_axi_awaddr;
        aw.len  = m_axi_awlen;
        awq.push_back(aw);
        if (trace) $display("%0d AW id %0d addr %h len %0d", now, aw.id, aw.addr, aw.len + 1);
        if (aw.id < WR_N) aw_shape(aw.id, aw.addr, int'(aw.len) + 1);
        wr_in_flight++;
        wr_bursts++;
      end
      if (wr_in_flight > wr_in_flight_max) wr_in_flight_max = wr_in_flight;
      w_apply();

      if (m_axi_bvalid && m_axi_bready) begin
        void'(bq[m_axi_bid].pop_front());
        wr_in_flight--;
      end

      if (!m_axi_bvalid || m_axi_bready) begin
        for (int i = 0; i < IDS; i++)
        if (bq[i].size() != 0 && bq[i][0].due <= now) ready_ids.push_back(i);
        if (ready_ids.size() != 0 && (mode == 1 || chance(80))) begin
          int id;
          id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= id;
          m_axi_bresp  <= bq[id][0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // A burst whose data came first is counted in wpend_bursts until its
      // AW is taken.
      if (w_first_stretch()) m_axi_awready <= (wpend_bursts > 0) && chance(70);
      else m_axi_awready <= (mode == 1) || chance(70);
      m_axi_wready <= (mode == 1) || chance(80);
    end
  end

  // READ CLIENTS
  typedef struct packed {
    logic [39:0] addr;
    logic [31:0] len;
    logic [31:0] taken;
  } rcmd_t;

  rcmd_t rcq[RD_N][$];
  logic [39:0] rd_cursor[RD_N];
  int rd_issued[RD_N];
  int rd_slow[RD_N];
  longint fast_first = -1;
  longint fast_beats = 0;
  longint fast_wbeats = 0;
  longint fast_last = -1;
  longint fast_wfirst = -1;
  longint fast_wlast = -1;

  function automatic logic [31:0] rd_random_len(int k);
    int pick;
    pick = $urandom_range(0, 99);
    if (k == 0 || k == 3) begin
      if (pick < 60) return $urandom_range(1, 128);
      if (pick < 90) return $urandom_range(129, 1200);
      return $urandom_range(1201, 6000);
    end
    if (pick < 25) return $urandom_range(1, 64);
    if (pick < 65) return $urandom_range(65, 1500);
    if (pick < 95) return $urandom_range(1501, 9000);
    return $urandom_range(9001, 24000);
  endfunction

  // Start some commands just below a 4 KB boundary.
  function automatic logic [39:0] next_addr(logic [39:0] cursor);
    logic [39:0] a;
    logic [39:0] b;
    a = cursor + 16 * $urandom_range(0, 4);
    if (chance(30)) begin
      b = {a[39:12], 12'h000} + 40'h1000 - 16 * $urandom_range(1, 20);
      if (b > a) a = b;
    end
    return a;
  endfunction

  function automatic bit rd_expect_err(int k, rcmd_t c);
    logic [39:0] end_addr;
    end_addr = c.addr + c.len;
    for (int i = 0; i < rd_err_addr[k].size(); i++)
    if (rd_err_addr[k][i] >= c.addr && rd_err_addr[k][i] < end_addr) return 1'b1;
    return 1'b0;
  endfunction

  // REWINDS
  // Clients 1 to 3 hold their newest command back now and then, as the
  // scheduler does with a lookahead job's input, and either release it or
  // take it back. A held command is never consumed or flushed, and no other
  // command follows it while it is held. The consumer waits while a rewind
  // takes effect.
  // The bound twins of the formal properties do not model a rewind, so a run
  // with them turns rewinds off.
  bit no_rewind = $test$plusargs("no_rewind");
  bit held[RD_N];
  int rewind_wait[RD_N];
  int rd_rewind_count[RD_N];
  int rewind_in_flight = 0;  // rewinds with bursts of the client still on the bus
  int rewind_with_flush = 0;  // rewinds that take effect with a flush

  for (genvar g = 0; g < RD_N; g++) begin : g_rd
    always @(posedge clk) begin
      int k;
      k = g;
      if (!aresetn) begin
        rcq[k].delete();
        held[k] = 1'b0;
        rewind_wait[k] = 0;
        rd_rewind[k] <= 1'b0;
        rd_flush[k] <= 1'b0;
        rd_ready[k] <= 1'b0;
        // a command is waiting in the first cycle after reset
        rd_cmd_valid[k] <= !stop_rd;
        rd_cmd_addr[k] <= rd_cursor[k];
        rd_cmd_len[k] <= rd_random_len(k);
      end else begin
        rcmd_t c;
        bit took_last;
        took_last = 1'b0;

        // beats
        if (rd_valid[k] && rd_ready[k]) begin
          if (rcq[k].size() == 0) begin
            fail($sformatf("read client %0d: beat with no command", k));
          end else begin
            int nbeats;
            int bytes;
            logic [127:0] expect_data;
            c = rcq[k][0];
            nbeats = (c.len + 15) / 16;
            bytes = (c.taken == nbeats - 1) ? c.len - 16 * (nbeats - 1) : 16;
            expect_data = rd_beat(c.addr + 16 * c.taken);
            for (int i = 0; i < bytes; i++)
            if (rd_data[k][8*i+:8] !== expect_data[8*i+:8])
              fail($sformatf(
                   "read client %0d: addr %h byte %0d is %h, expected %h",
                   k,
                   c.addr + 16 * c.taken,
                   i,
                   rd_data[k][8*i+:8],
                   expect_data[8*i+:8]
                   ));
            if (trace)
              $display(
                  "%0d rd%0d beat %0d of %0d at %h last %b",
                  now,
                  k,
                  c.taken,
                  nbeats,
                  c.addr,
                  rd_last[k]
              );
            if (rd_last[k] !== (c.taken == nbeats - 1))
              fail($sformatf(
                   "read client %0d: last %b on beat %0d of %0d", k, rd_last[k], c.taken, nbeats));
            if (rd_bytes[k] !== bytes[4:0])
              fail($sformatf("read client %0d: bytes %0d, expected %0d", k, rd_bytes[k], bytes));
            if (c.taken == nbeats - 1) begin
              bit e;
              e = rd_expect_err(k, c);
              if (rd_err[k] !== e)
                fail($sformatf("read client %0d: err %b, expected %b at %h", k, rd_err[k], e, c.addr
                     ));
              if (e) rd_err_count++;
              void'(rcq[k].pop_front());
              rd_done_count[k]++;
              took_last = 1'b1;
            end else begin
              if (rd_err[k] !== 1'b0)
                fail($sformatf("read client %0d: err before the last beat", k));
              c.taken++;
              rcq[k][0] = c;
            end
            if (mode == 1 && k == 1) begin
              if (fast_first < 0) fast_first = now;
              fast_beats++;
              fast_last = now;
            end
          end
        end

        // hold, release or take back the newest command
        if (u_dut.g_rd[g].u_client.rewind_reg && u_dut.g_rd[g].u_client.flush_hit)
          rewind_with_flush++;
        rd_rewind[k] <= 1'b0;
        if (rewind_wait[k] != 0) rewind_wait[k]--;
        if (held[k] && !rd_flush[k] && chance(3)) begin
          if (chance(50)) begin
            if (trace) $display("%0d rd%0d rewind of %h", now, k, rcq[k][$].addr);
            void'(rcq[k].pop_back());
            rd_rewind[k] <= 1'b1;
            rewind_wait[k] = 3;
            rd_rewind_count[k]++;
            if (u_dut.g_rd[g].u_client.tag_count != 0) rewind_in_flight++;
          end
          held[k] = 1'b0;
        end

        // flush
        if (rd_flush[k] && took_last) flush_at_last++;
        if (rd_flush[k] && !took_last && rcq[k].size() != 0) begin
          if (rcq[k][0].taken != 0) flush_mid++;
          if (trace)
            $display(
                "%0d rd%0d flush at %h after %0d beats", now, k, rcq[k][0].addr, rcq[k][0].taken
            );
          void'(rcq[k].pop_front());
          rd_flush_count[k]++;
        end

        // commands
        if (rd_cmd_valid[k] && rd_cmd_ready[k]) begin
          c.addr  = rd_cmd_addr[k];
          c.len   = rd_cmd_len[k];
          c.taken = 0;
          rcq[k].push_back(c);
          if (trace) $display("%0d rd%0d cmd addr %h len %0d", now, k, c.addr, c.len);
          rd_issued[k]++;
          if (reset_q) first_cycle_cmds++;
          rd_cursor[k] = (c.addr + c.len + 15) & ~40'hf;
          rd_cmd_valid[k] <= 1'b0;
          if (k != 0 && mode == 0 && !no_rewind && chance(30)) held[k] = 1'b1;
        end
        if ((!rd_cmd_valid[k] || rd_cmd_ready[k]) && !stop_rd && !held[k] &&
            rewind_wait[k] == 0 && (mode == 0 ? chance(
                30
            ) : k == 1)) begin
          rd_cmd_valid[k] <= 1'b1;
          rd_cmd_addr[k]  <= next_addr(rd_cursor[k]);
          rd_cmd_len[k]   <= (mode == 1) ? FAST_BYTES : rd_random_len(k);
        end

        // client speed changes now and then
        if (chance(1)) rd_slow[k] = $urandom_range(0, 3);
        rd_ready[k] <= ((mode == 1) || chance(rd_slow[k] == 3 ? 5 : 100 - 25 * rd_slow[k])) &&
            !(held[k] && rcq[k].size() == 1) && rewind_wait[k] == 0 && !rd_rewind[k];
        // flushes come at random, and more often when the last beat is next
        // A flush may meet a rewind, but never targets the held command.
        if (mode != 0 || (held[k] && rcq[k].size() == 1)) rd_flush[k] <= 1'b0;
        else if (rewind_wait[k] == 2 && rcq[k].size() != 0) rd_flush[k] <= chance(40);
        else if (rcq[k].size() == 0) rd_flush[k] <= $urandom_range(0, 1999) == 0;
        else if (rcq[k][0].taken == (rcq[k][0].len + 15) / 16 - 1) rd_flush[k] <= chance(2);
        else rd_flush[k] <= $urandom_range(0, 999) == 0;
      end
    end
  end

  // WRITE CLIENTS
  typedef struct packed {
    logic [39:0] addr;
    logic [31:0] len;
    logic [31:0] serial;
  } wcmd_t;

  typedef struct packed {
    logic [127:0] data;
    logic last;
    logic [4:0] bytes;
  } wbeat_t;

  wcmd_t wcq[WR_N][$];  // waiting for the command channel
  wcmd_t wdq[WR_N][$];  // waiting for done
  wbeat_t wbq[WR_N][$];  // beats not yet sent
  logic [39:0] wr_cursor[WR_N];
  int wr_issued[WR_N];
  int wr_serial = 1;

  // The first burst phase holds back commands and beats with these.
  int wr_budget[WR_N];  // beats that may still be offered, -1 for any
  bit wr_cmd_hold[WR_N];
  bit first_phase = 1'b0;
  int wr_new_len[WR_N];  // length of a command to queue, -1 for none
  longint wr_take_at[WR_N];
  longint wr_cmd_at[WR_N];

  function automatic logic [31:0] wr_random_len(int k);
    int pick;
    pick = $urandom_range(0, 99);
    if (k == 0) return chance(85) ? 32 : $urandom_range(0, 100);
    if (pick < 5) return 0;
    if (pick < 30) return $urandom_range(1, 100);
    if (pick < 70) return $urandom_range(101, 2000);
    return $urandom_range(2001, 12000);
  endfunction

  // Queue a command and its beats. A command whose length is a multiple of 16
  // sometimes ends with an extra empty beat.
  task automatic wr_generate(int k, logic [31:0] len);
    wcmd_t c;
    wbeat_t w;
    int nbeats;
    c.addr = next_addr(wr_cursor[k]);
    c.len = len;
    c.serial = wr_serial++;
    wr_cursor[k] = (c.addr + len + 16) & ~40'hf;
    wcq[k].push_back(c);
    if (trace) $display("%0d wr%0d new addr %h len %0d", now, k, c.addr, len);
    wdq[k].push_back(c);
    nbeats = (len + 15) / 16;
    if (nbeats != 0) wsq[k].push_back('{c.addr, nbeats, 0});
    for (int b = 0; b < nbeats; b++) begin
      for (int i = 0; i < 16; i++) w.data[8*i+:8] = wr_pattern(c.addr + 16 * b + i, c.serial);
      w.last  = (b == nbeats - 1);
      w.bytes = (b == nbeats - 1) ? len - 16 * b : 16;
      wbq[k].push_back(w);
    end
    if (nbeats == 0 || (len % 16 == 0 && chance(30))) begin
      if (nbeats != 0) begin
        w = wbq[k][$];
        w.last = 1'b0;
        wbq[k][$] = w;
      end
      w.data  = {4{$urandom}};
      w.last  = 1'b1;
      w.bytes = 0;
      wbq[k].push_back(w);
    end
    wr_issued[k]++;
  endtask

  function automatic bit wr_expect_err(int k, wcmd_t c);
    logic [39:0] end_addr;
    end_addr = c.addr + c.len;
    for (int i = 0; i < wr_err_addr[k].size(); i++)
    if (wr_err_addr[k][i] >= c.addr && wr_err_addr[k][i] < end_addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wr_check(int k, wcmd_t c);
    logic [39:0] tail;
    tail = (c.addr + c.len + 15) & ~40'hf;
    for (logic [39:0] a = c.addr; a < c.addr + c.len; a++) begin
      if (!wmem.exists(a)) begin
        fail($sformatf("write client %0d: byte %h never written", k, a));
        break;
      end else if (wmem[a] !== wr_pattern(a, c.serial)) begin
        fail($sformatf(
             "write client %0d: byte %h is %h, expected %h", k, a, wmem[a], wr_pattern(a, c.serial)
             ));
        break;
      end
    end
    for (logic [39:0] a = c.addr + c.len; a < tail; a++)
      if (wmem.exists(a)) begin
        fail($sformatf("write client %0d: byte %h past the end was written", k, a));
        break;
      end
  endtask

  for (genvar g = 0; g < WR_N; g++) begin : g_wr
    always @(posedge clk) begin
      int k;
      k = g;
      if (!aresetn) begin
        wcq[k].delete();
        wdq[k].delete();
        wbq[k].delete();
        wsq[k].delete();
        if (!stop_wr) wr_generate(k, wr_random_len(k));
        // command and data both wait in the first cycle after reset
        wr_cmd_valid[k] <= wcq[k].size() != 0;
        wr_cmd_addr[k] <= wcq[k].size() != 0 ? wcq[k][0].addr : '0;
        wr_valid[k] <= wbq[k].size() != 0;
        wr_data[k] <= wbq[k].size() != 0 ? wbq[k][0].data : '0;
        wr_last[k] <= wbq[k].size() != 0 ? wbq[k][0].last : 1'b0;
        wr_bytes[k] <= wbq[k].size() != 0 ? wbq[k][0].bytes : '0;
      end else begin
        wcmd_t c;

        // done
        if (wr_done_valid[k]) begin
          if (wdq[k].size() == 0) begin
            fail($sformatf("write client %0d: done with no command", k));
          end else begin
            bit e;
            c = wdq[k].pop_front();
            if (trace)
              $display(
                  "%0d wr%0d done addr %h len %0d bytes %0d",
                  now,
                  k,
                  c.addr,
                  c.len,
                  wr_done_bytes[k]
              );
            e = (c.len != 0) && wr_expect_err(k, c);
            if (wr_done_bytes[k] !== c.len)
              fail($sformatf(
                   "write client %0d: done bytes %0d, expected %0d", k, wr_done_bytes[k], c.len));
            if (wr_done_err[k] !== e)
              fail($sformatf(
                   "write client %0d: done err %b, expected %b at %h", k, wr_done_err[k], e, c.addr
                   ));
            if (e) wr_err_count++;
            wr_check(k, c);
            wr_done_count[k]++;
          end
        end

        // command channel
        if (wr_cmd_valid[k] && wr_cmd_ready[k]) begin
          void'(wcq[k].pop_front());
          if (reset_q) first_cycle_cmds++;
          wr_cmd_at[k] = now;
        end
        if ((!wr_cmd_valid[k] || wr_cmd_ready[k])) begin
          if (wcq[k].size() != 0 && !wr_cmd_hold[k] && (mode == 1 || chance(40))) begin
            wr_cmd_valid[k] <= 1'b1;
            wr_cmd_addr[k]  <= wcq[k][0].addr;
          end else begin
            wr_cmd_valid[k] <= 1'b0;
          end
        end

        // data channel
        if (wr_valid[k] && wr_ready[k]) begin
          void'(wbq[k].pop_front());
          if (wr_budget[k] > 0) wr_budget[k]--;
          wr_take_at[k] = now;
          if (mode == 1 && k == 1 && !first_phase) begin
            if (fast_wfirst < 0) fast_wfirst = now;
            fast_wbeats++;
            fast_wlast = now;
          end
        end
        if ((!wr_valid[k] || wr_ready[k])) begin
          if (wbq[k].size() != 0 && wr_budget[k] != 0 && (mode == 1 || chance(
                  k == 0 ? 50 : 85
              ))) begin
            wr_valid[k] <= 1'b1;
            wr_data[k]  <= wbq[k][0].data;
            wr_last[k]  <= wbq[k][0].last;
            wr_bytes[k] <= wbq[k][0].bytes;
          end else begin
            wr_valid[k] <= 1'b0;
          end
        end

        // new commands
        if (wr_new_len[k] >= 0) begin
          wr_generate(k, wr_new_len[k]);
          wr_new_len[k] = -1;
        end
        if (!stop_wr && wcq[k].size() < 3 && wbq[k].size() < 600 && (mode == 0 ? chance(
                5
            ) : k == 1))
          wr_generate(k, (mode == 1) ? FAST_BYTES : wr_random_len(k));
      end
    end
  end

  always @(posedge clk) now <= now + 1;

  // SEQUENCE
  function automatic bit rd_idle();
    for (int k = 0; k < RD_N; k++) if (rcq[k].size() != 0 || rd_cmd_valid[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit wr_idle();
    for (int k = 0; k < WR_N; k++)
    if (wdq[k].size() != 0 || wbq[k].size() != 0 || wr_cmd_valid[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit targets_met();
    for (int k = 0; k < RD_N; k++) if (rd_issued[k] < RD_TARGET[k]) return 1'b0;
    for (int k = 0; k < WR_N; k++) if (wr_issued[k] < WR_TARGET[k]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    int reset_at;
    for (int k = 0; k < RD_N; k++) begin
      rd_cursor[k] = (longint'(k) + 1) << 36;
      rd_slow[k] = 0;
      rd_issued[k] = 0;
      rd_done_count[k] = 0;
      rd_flush_count[k] = 0;
    end
    for (int k = 0; k < WR_N; k++) begin
      wr_cursor[k] = (longint'(k) + 5) << 36;
      wr_issued[k] = 0;
      wr_done_count[k] = 0;
      wr_budget[k] = -1;
      wr_cmd_hold[k] = 1'b0;
      wr_new_len[k] = -1;
      first_aw_addr[k] = '1;
    end

    // reset in the middle of random traffic, then traffic from the first cycle
    repeat (5) @(posedge clk);
    aresetn <= 1'b1;
    reset_at = $urandom_range(3000, 6000);
    repeat (reset_at) @(posedge clk);
    $display("reset at cycle %0d with %0d read and %0d write bursts in flight", now, rd_in_flight,
             wr_in_flight);
    aresetn <= 1'b0;
    repeat ($urandom_range(1, 8)) @(posedge clk);
    for (int k = 0; k < RD_N; k++) rd_issued[k] = 0;
    for (int k = 0; k < WR_N; k++) wr_issued[k] = 0;
    aresetn <= 1'b1;

    // random phase
    while (!targets_met()) @(posedge clk);
    stop_rd = 1'b1;
    stop_wr = 1'b1;
    while (!(rd_idle() && wr_idle())) @(posedge clk);
    // bursts of flushed commands may still be on their way
    repeat (1000) begin
      if (rd_in_flight == 0 && wr_in_flight == 0) break;
      @(posedge clk);
    end
    if (rd_in_flight != 0 || wr_in_flight != 0) fail("bursts left in flight at the end");
    $display("random phase done at cycle %0d", now);

    // throughput phase, one streaming client each way
    mode = 1;
    for (int k = 0; k < RD_N; k++) rd_slow[k] = 0;
    @(posedge clk);
    rd_issued[1] = 0;
    wr_issued[1] = 0;
    stop_rd = 1'b0;
    stop_wr = 1'b0;
    fork
      begin
        while (rd_issued[1] == 0) @(posedge clk);
        stop_rd = 1'b1;
      end
      begin
        while (wr_issued[1] == 0) @(posedge clk);
        stop_wr = 1'b1;
      end
    join
    while (!(rd_idle() && wr_idle())) @(posedge clk);
    repeat (20) @(posedge clk);

    // first burst phase
    first_phase = 1'b1;
    for (int k = 0; k < WR_N; k++) begin
      repeat (2) first_burst(k, 1'b0);
      repeat (2) first_burst(k, 1'b1);
    end
    repeat (20) @(posedge clk);
    report();
    $finish;
  end

  // One command on an idle client with only its first beats offered, either
  // one beat after the command or 2 to 15 beats before it. The first AW must
  // carry every beat offered (up to the page end) within FIRST_AW_CYCLES.
  localparam int FIRST_AW_CYCLES = 8;
  int first_checked = 0;

  task automatic first_burst(int k, bit data_first);
    int n;
    int room;
    logic [39:0] addr;
    longint start;
    n = data_first ? $urandom_range(2, 15) : 1;
    wr_cmd_hold[k] = data_first;
    wr_budget[k] = data_first ? n : 0;
    wr_new_len[k] = 16 * n + $urandom_range(1, 300);
    @(posedge clk);
    while (wr_new_len[k] >= 0) @(posedge clk);
    addr = wdq[k][$].addr;
    room = 256 - int'(addr[11:4]);
    if (data_first) begin
      while (wr_budget[k] != 0) @(posedge clk);
      wr_cmd_hold[k] = 1'b0;
      while (wcq[k].size() != 0) @(posedge clk);
      start = wr_cmd_at[k];
    end else begin
      while (wcq[k].size() != 0) @(posedge clk);
      wr_budget[k] = 1;
      while (wr_budget[k] != 0) @(posedge clk);
      start = wr_take_at[k];
    end
    repeat (4 * FIRST_AW_CYCLES) begin
      if (first_aw_addr[k] == addr) break;
      @(posedge clk);
    end
    if (first_aw_addr[k] != addr)
      fail($sformatf("write client %0d: no first AW at %h with %0d beats held", k, addr, n));
    else if (first_aw_at[k] - start > FIRST_AW_CYCLES)
      fail($sformatf(
           "write client %0d: first AW at %h %0d cycles after its data",
           k,
           addr,
           first_aw_at[k] - start
           ));
    else if (first_aw_beats[k] != ((room < n) ? room : n))
      fail($sformatf(
           "write client %0d: first AW at %h of %0d beats with %0d held",
           k,
           addr,
           first_aw_beats[k],
           n
           ));
    if (trace) $display("%0d wr%0d first AW after %0d cycles", now, k, first_aw_at[k] - start);
    first_checked++;
    wr_budget[k] = -1;
    while (!wr_idle()) @(posedge clk);
  endtask

  task automatic report();
    real rd_rate;
    real wr_rate;
    rd_rate = real'(fast_beats) / (fast_last - fast_first + 1);
    wr_rate = real'(fast_wbeats) / (fast_wlast - fast_wfirst + 1);
    $display(
        "read commands  done %0d %0d %0d %0d, flushed %0d %0d %0d %0d (%0d mid-command, %0d with the last beat), with error %0d",
        rd_done_count[0], rd_done_count[1], rd_done_count[2], rd_done_count[3], rd_flush_count[0],
        rd_flush_count[1], rd_flush_count[2], rd_flush_count[3], flush_mid, flush_at_last,
        rd_err_count);
    $display("write commands done %0d %0d %0d, with error %0d", wr_done_count[0], wr_done_count[1],
             wr_done_count[2], wr_err_count);
    $display("bursts %0d read, %0d write; commands taken in the first cycle after reset %0d",
             rd_bursts, wr_bursts, first_cycle_cmds);
    $display("short first write bursts %0d; first bursts timed with held data %0d", first_short,
             first_checked);
    $display("METRIC dma_max_read_bursts_in_flight %0d", rd_in_flight_max);
    $display("METRIC dma_max_write_bursts_in_flight %0d", wr_in_flight_max);
    $display("METRIC dma_max_w_beats_ahead_of_aw %0d", w_early_max);
    $display("METRIC dma_read_beats_per_cycle %0.3f", rd_rate);
    $display("METRIC dma_write_beats_per_cycle %0.3f", wr_rate);
    if (rd_in_flight_max < 8)
      fail($sformatf("only %0d read bursts in flight at most", rd_in_flight_max));
    if (wr_in_flight_max < 8)
      fail($sformatf("only %0d write bursts in flight at most", wr_in_flight_max));
    if (flush_mid == 0) fail("no flush in the middle of a command");
    $display("rewinds %0d %0d %0d, %0d with bursts in flight, %0d with a flush", rd_rewind_count[1],
             rd_rewind_count[2], rd_rewind_count[3], rewind_in_flight, rewind_with_flush);
    if (!no_rewind) begin
      for (int k = 1; k < RD_N; k++)
      if (rd_rewind_count[k] == 0) fail($sformatf("read client %0d never rewound", k));
      if (rewind_in_flight == 0) fail("no rewind with bursts in flight");
      if (rewind_with_flush == 0) fail("no rewind in the cycle of a flush");
    end
    if (flush_at_last == 0) fail("no flush together with a last beat");
    if (w_early_max == 0) fail("no W data ahead of its AW");
    if (rd_err_count == 0 || wr_err_count == 0) fail("no bus error reached a client");
    if (first_cycle_cmds == 0) fail("no command in the first cycle after reset");
    if (first_short == 0) fail("no write command started with a short burst");
    if (first_checked != 4 * WR_N) fail("first burst phase not finished");
    if (rd_rate < 0.9) fail("read stream below 0.9 beats per cycle");
    if (wr_rate < 0.9) fail("write stream below 0.9 beats per cycle");
    if (errors != 0) $display("TEST FAILED with %0d errors", errors);
    else $display("TEST PASSED");
  endtask

  initial begin
    while (now < TIMEOUT) @(posedge clk);
    fail("timeout");
    report();
    $finish;
  end

endmodule
