// Directed testbench of the scheduler with a behavioural memory and fake engines.
module tb_sched;

  `include "ez_defs.vh"

  localparam int MEM_BYTES = 1 << 20;

  logic clk = 1'b0;
  logic aresetn = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic [11:0] awaddr, araddr;
  logic [2:0] awprot = 3'd0, arprot = 3'd0;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic irq;

  logic rd0_cmd_valid, rd0_cmd_ready, rd0_valid, rd0_ready, rd0_last, rd0_err, rd0_flush;
  logic [ 39:0] rd0_cmd_addr;
  logic [ 31:0] rd0_cmd_len;
  logic [127:0] rd0_data;
  logic [  4:0] rd0_bytes;
  logic rd3_cmd_valid, rd3_cmd_ready, rd3_valid, rd3_ready, rd3_last, rd3_err, rd3_flush;
  logic [ 39:0] rd3_cmd_addr;
  logic [ 31:0] rd3_cmd_len;
  logic [127:0] rd3_data;
  logic [  4:0] rd3_bytes;
  logic rd1_cmd_valid, rd1_cmd_ready, rd2_cmd_valid, rd2_cmd_ready;
  logic rd1_rewind, rd2_rewind, rd3_rewind;
  logic [39:0] rd1_cmd_addr, rd2_cmd_addr;
  logic [31:0] rd1_cmd_len, rd2_cmd_len;
  logic wr0_cmd_valid, wr0_cmd_ready, wr0_valid, wr0_ready, wr0_last;
  logic [ 39:0] wr0_cmd_addr;
  logic [127:0] wr0_data;
  logic [  4:0] wr0_bytes;
  logic wr0_done_valid, wr0_done_err;
  logic [31:0] wr0_done_bytes;
  logic wr1_cmd_valid, wr1_cmd_ready, wr1_done_valid, wr1_done_err;
  logic [39:0] wr1_cmd_addr;
  logic [31:0] wr1_done_bytes;
  logic wr2_cmd_valid, wr2_cmd_ready, wr2_done_valid, wr2_done_err;
  logic [39:0] wr2_cmd_addr;
  logic [31:0] wr2_done_bytes;

  logic enc_job_valid, enc_job_ready, enc_abort, enc_done_valid;
  logic [EZ_JOB_W-1:0] enc_job;
  logic [7:0] enc_done_status;
  logic [17:0] enc_done_mb_count, enc_done_err_mb;
  logic [31:0] enc_done_out_bytes, enc_done_bins, enc_done_cycles;
  logic [EZ_EST_W-1:0] enc_done_est;
  logic dec_job_valid, dec_job_ready, dec_abort, dec_done_valid;
  logic [EZ_JOB_W-1:0] dec_job;
  logic [7:0] dec_done_status;
  logic [17:0] dec_done_mb_count, dec_done_err_mb;
  logic [31:0] dec_done_out_bytes, dec_done_bins, dec_done_cycles;
  logic [EZ_EST_W-1:0] dec_done_est;
  logic enc_hdr_valid, enc_hdr_ready, enc_hdr_last;
  logic [127:0] enc_hdr_data;

  logic s_axis_tvalid, s_axis_tready, s_axis_tlast;
  logic [127:0] s_axis_tdata;
  logic [  3:0] s_axis_tid;
  logic sx_valid, sx_ready, sx_last, sx_cut, sx_active;
  logic [127:0] sx_data;
  logic sx_head_valid;
  logic [3:0] sx_head_tid;
  logic [15:0] sx_q_enabled, sx_purge, sx_drop_inc;
  logic sx_purge_keep;

  ez_sched dut (
      .clk               (clk),
      .aresetn           (aresetn),
      .port_resetn       (aresetn),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (awprot),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_bresp      (bresp),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (arprot),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .irq               (irq),
      .rd0_cmd_valid     (rd0_cmd_valid),
      .rd0_cmd_ready     (rd0_cmd_ready),
      .rd0_cmd_addr      (rd0_cmd_addr),
      .rd0_cmd_len       (rd0_cmd_len),
      .rd0_valid         (rd0_valid),
      .rd0_ready         (rd0_ready),
      .rd0_data          (rd0_data),
      .rd0_last          (rd0_last),
      .rd0_bytes         (rd0_bytes),
      .rd0_err           (rd0_err),
      .rd0_flush         (rd0_flush),
      .rd1_cmd_valid     (rd1_cmd_valid),
      .rd1_cmd_ready     (rd1_cmd_ready),
      .rd1_cmd_addr      (rd1_cmd_addr),
      .rd1_cmd_len       (rd1_cmd_len),
      .rd1_rewind        (rd1_rewind),
      .rd2_cmd_valid     (rd2_cmd_valid),
      .rd2_cmd_ready     (rd2_cmd_ready),
      .rd2_cmd_addr      (rd2_cmd_addr),
      .rd2_cmd_len       (rd2_cmd_len),
      .rd2_rewind        (rd2_rewind),
      .rd3_cmd_valid     (rd3_cmd_valid),
      .rd3_cmd_ready     (rd3_cmd_ready),
      .rd3_cmd_addr      (rd3_cmd_addr),
      .rd3_cmd_len       (rd3_cmd_len),
      .rd3_rewind        (rd3_rewind),
      .rd3_valid         (rd3_valid),
      .rd3_ready         (rd3_ready),
      .rd3_data          (rd3_data),
      .rd3_last          (rd3_last),
      .rd3_bytes         (rd3_bytes),
      .rd3_err           (rd3_err),
      .rd3_flush         (rd3_flush),
      .wr0_cmd_valid     (wr0_cmd_valid),
      .wr0_cmd_ready     (wr0_cmd_ready),
      .wr0_cmd_addr      (wr0_cmd_addr),
      .wr0_valid         (wr0_valid),
      .wr0_ready         (wr0_ready),
      .wr0_data          (wr0_data),
      .wr0_last          (wr0_last),
      .wr0_bytes         (wr0_bytes),
      .wr0_done_valid    (wr0_done_valid),
      .wr0_done_err      (wr0_done_err),
      .wr0_done_bytes    (wr0_done_bytes),
      .wr1_cmd_valid     (wr1_cmd_valid),
      .wr1_cmd_ready     (wr1_cmd_ready),
      .wr1_cmd_addr      (wr1_cmd_addr),
      .wr1_done_valid    (wr1_done_valid),
      .wr1_done_err      (wr1_done_err),
      .wr1_done_bytes    (wr1_done_bytes),
      .wr2_cmd_valid     (wr2_cmd_valid),
      .wr2_cmd_ready     (wr2_cmd_ready),
      .wr2_cmd_addr      (wr2_cmd_addr),
      .wr2_done_valid    (wr2_done_valid),
      .wr2_done_err      (wr2_done_err),
      .wr2_done_bytes    (wr2_done_bytes),
      .enc_job_valid     (enc_job_valid),
      .enc_job_ready     (enc_job_ready),
      .enc_job           (enc_job),
      .enc_abort         (enc_abort),
      .enc_done_valid    (enc_done_valid),
      .enc_done_status   (enc_done_status),
      .enc_done_mb_count (enc_done_mb_count),
      .enc_done_err_mb   (enc_done_err_mb),
      .enc_done_out_bytes(enc_done_out_bytes),
      .enc_done_est      (enc_done_est),
      .enc_done_bins     (enc_done_bins),
      .enc_done_cycles   (enc_done_cycles),
      .dec_job_valid     (dec_job_valid),
      .dec_job_ready     (dec_job_ready),
      .dec_job           (dec_job),
      .dec_abort         (dec_abort),
      .dec_done_valid    (dec_done_valid),
      .dec_done_status   (dec_done_status),
      .dec_done_mb_count (dec_done_mb_count),
      .dec_done_err_mb   (dec_done_err_mb),
      .dec_done_out_bytes(dec_done_out_bytes),
      .dec_done_est      (dec_done_est),
      .dec_done_bins     (dec_done_bins),
      .dec_done_cycles   (dec_done_cycles),
      .enc_hdr_valid     (enc_hdr_valid),
      .enc_hdr_ready     (enc_hdr_ready),
      .enc_hdr_data      (enc_hdr_data),
      .enc_hdr_last      (enc_hdr_last),
      .sx_head_valid     (sx_head_valid),
      .sx_head_tid       (sx_head_tid),
      .sx_q_enabled      (sx_q_enabled),
      .sx_purge          (sx_purge),
      .sx_purge_keep     (sx_purge_keep),
      .sx_drop_inc       (sx_drop_inc)
  );

  ez_axis_in u_axis_in (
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

  // MEMORY
  logic [7:0] mem[MEM_BYTES];
  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%t %s", $time, msg);
  endtask

  function automatic logic [127:0] mem_beat(input logic [39:0] addr);
    logic [127:0] beat;
    for (int i = 0; i < 16; i++) beat[8*i+:8] = mem[(addr+i)%MEM_BYTES];
    return beat;
  endfunction

  // READ CLIENTS 0 AND 3
  // Each answers its commands in order after a short latency.
  typedef struct {
    logic [39:0] addr;
    logic [31:0] len;
  } read_cmd_t;

  read_cmd_t rd0_q[$];
  int rd0_delay = 30;  // longest latency of a head-cache read
  read_cmd_t rd3_q[$];
  logic [39:0] rd0_err_addr = 40'hff_ffff_ffff;

  // Readies depend on counters that change only with nonblocking updates, so
  // the design and the testbench agree on every handshake at an edge.
  int rd0_held = 0;
  int rd3_held = 0;
  logic rd0_retire = 1'b0;
  logic rd3_retire = 1'b0;

  assign rd0_cmd_ready = aresetn && (rd0_held < 2);
  assign rd3_cmd_ready = aresetn && (rd3_held < 2);

  always @(posedge clk) begin
    rd0_held <= rd0_held + int'(rd0_cmd_valid && rd0_cmd_ready) - int'(rd0_retire);
    rd3_held <= rd3_held + int'(rd3_cmd_valid && rd3_cmd_ready) - int'(rd3_retire);
  end

  // A rewind takes back the newest command of client 3, which may be the one
  // offered but never taken, since its job was not handed over.
  int rd3_ids[$];
  int rd3_accepted = 0;
  bit rd3_cancel[int];

  always @(posedge clk) begin
    if (rd0_cmd_valid && rd0_cmd_ready) rd0_q.push_back('{rd0_cmd_addr, rd0_cmd_len});
    if (rd3_cmd_valid && rd3_cmd_ready) begin
      rd3_q.push_back('{rd3_cmd_addr, rd3_cmd_len});
      rd3_ids.push_back(rd3_accepted);
      rd3_accepted++;
    end
    if (rd3_rewind) begin
      if (rd3_accepted == 0 || rd3_cancel.exists(rd3_accepted - 1)) fail("rewind of client 3 with no command to take back");
      rd3_cancel[rd3_accepted-1] = 1;
    end
  end

  initial begin
    rd0_valid = 1'b0;
    rd0_last  = 1'b0;
    rd0_err   = 1'b0;
    rd0_bytes = 5'd0;
    rd0_data  = '0;
    forever begin
      @(posedge clk);
      if (rd0_q.size() != 0) begin
        read_cmd_t c;
        int beats;
        c = rd0_q[0];
        beats = (c.len + 15) / 16;
        repeat ($urandom_range(2, rd0_delay)) @(posedge clk);
        for (int b = 0; b < beats; b++) begin
          rd0_valid <= 1'b1;
          rd0_data  <= mem_beat(c.addr + 16 * b);
          rd0_last  <= (b == beats - 1);
          rd0_bytes <= (b == beats - 1) ? 5'(c.len - 16 * b) : 5'd16;
          rd0_err   <= (b == beats - 1) && (c.addr == rd0_err_addr);
          @(posedge clk);
          while (!rd0_ready) @(posedge clk);
        end
        rd0_valid <= 1'b0;
        rd0_last  <= 1'b0;
        rd0_err   <= 1'b0;
        void'(rd0_q.pop_front());
        rd0_retire <= 1'b1;
        @(posedge clk);
        rd0_retire <= 1'b0;
      end
    end
  end

  initial begin
    rd3_valid = 1'b0;
    rd3_last  = 1'b0;
    rd3_err   = 1'b0;
    rd3_bytes = 5'd0;
    rd3_data  = '0;
    forever begin
      @(posedge clk);
      if (rd3_q.size() != 0) begin
        read_cmd_t c;
        int beats;
        int id;
        c = rd3_q[0];
        id = rd3_ids[0];
        beats = (c.len + 15) / 16;
        repeat ($urandom_range(2, 30)) @(posedge clk);
        for (int b = 0; b < beats && !rd3_cancel.exists(id); b++) begin
          rd3_valid <= 1'b1;
          rd3_data  <= mem_beat(c.addr + 16 * b);
          rd3_last  <= (b == beats - 1);
          rd3_bytes <= (b == beats - 1) ? 5'(c.len - 16 * b) : 5'd16;
          @(posedge clk);
          while (!rd3_ready && !rd3_cancel.exists(id)) @(posedge clk);
          if (rd3_ready && rd3_cancel.exists(id)) fail("beat of a taken-back header tail was read");
        end
        void'(rd3_ids.pop_front());
        rd3_valid <= 1'b0;
        rd3_last  <= 1'b0;
        void'(rd3_q.pop_front());
        rd3_retire <= 1'b1;
        @(posedge clk);
        rd3_retire <= 1'b0;
      end
    end
  end

  // INPUT PREFETCH COMMANDS
  read_cmd_t rd0_log[$];
  logic [39:0] wr0_log[$];
  read_cmd_t rd1_log[$];
  read_cmd_t rd2_log[$];
  logic [39:0] wr1_log[$];
  logic [39:0] wr2_log[$];

  // Random stalls on every ready the testbench drives
  logic [5:0] stall = '0;
  always @(posedge clk) stall <= 6'($urandom_range(63));

  assign rd1_cmd_ready = aresetn && stall[0];
  assign rd2_cmd_ready = aresetn && stall[1];
  assign wr1_cmd_ready = aresetn && stall[2];
  assign wr2_cmd_ready = aresetn && stall[3];

  bit rd2_asked[$];  // the decoder was asking for a job when the command went out
  read_cmd_t rd3_log[$];
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rd3_cmd_valid && rd3_cmd_ready) rd3_log.push_back('{rd3_cmd_addr, rd3_cmd_len});
  end

  int rd1_rewinds = 0;
  int rd2_rewinds = 0;
  int rd3_rewinds = 0;

  always @(posedge clk) begin
    rd1_rewinds <= rd1_rewinds + int'(rd1_rewind);
    rd2_rewinds <= rd2_rewinds + int'(rd2_rewind);
    rd3_rewinds <= rd3_rewinds + int'(rd3_rewind);
  end

  always @(posedge clk) begin
    if (rd0_cmd_valid && rd0_cmd_ready) rd0_log.push_back('{rd0_cmd_addr, rd0_cmd_len});
    if (wr0_cmd_valid && wr0_cmd_ready) wr0_log.push_back(wr0_cmd_addr);
    if (rd1_cmd_valid && rd1_cmd_ready) rd1_log.push_back('{rd1_cmd_addr, rd1_cmd_len});
    if (rd2_cmd_valid && rd2_cmd_ready) rd2_log.push_back('{rd2_cmd_addr, rd2_cmd_len});
    if (rd2_cmd_valid && rd2_cmd_ready) rd2_asked.push_back(dec_job_ready);
    if (wr1_cmd_valid && wr1_cmd_ready) wr1_log.push_back(wr1_cmd_addr);
    if (wr2_cmd_valid && wr2_cmd_ready) wr2_log.push_back(wr2_cmd_addr);
  end

  // COMPLETION WRITES
  logic [39:0] wr0_addr_q[$];
  logic [39:0] wr0_cur;
  int wr0_beat = 0;
  int wr0_done_delay[$];
  logic wr0_err_next = 1'b0;
  bit wr0_done_hold = 1'b0;  // write responses wait while set

  assign wr0_cmd_ready = aresetn;
  int wr0_held = 0;

  assign wr0_ready = aresetn && (wr0_held != 0) && stall[4];

  always @(posedge clk) begin
    wr0_done_valid <= 1'b0;
    wr0_done_err <= 1'b0;
    wr0_done_bytes <= 32'd0;
    wr0_held <= wr0_held + int'(wr0_cmd_valid && wr0_cmd_ready) -
        int'(wr0_valid && wr0_ready && wr0_last);
    if (wr0_cmd_valid && wr0_cmd_ready) wr0_addr_q.push_back(wr0_cmd_addr);
    if (wr0_valid && wr0_ready) begin
      for (int i = 0; i < 16; i++) mem[(wr0_addr_q[0]+16*wr0_beat+i)%MEM_BYTES] = wr0_data[8*i+:8];
      if (wr0_bytes != 5'd16) fail("completion beat not full");
      wr0_beat++;
      if (wr0_last) begin
        if (wr0_beat != 2) fail("completion record not two beats");
        wr0_beat = 0;
        void'(wr0_addr_q.pop_front());
        wr0_done_delay.push_back(3);
      end
    end
    if (wr0_done_delay.size() != 0 && !wr0_done_hold) begin
      if (wr0_done_delay[0] == 0) begin
        void'(wr0_done_delay.pop_front());
        wr0_done_valid <= 1'b1;
        wr0_done_err   <= wr0_err_next;
        wr0_done_bytes <= 32'd32;
      end else begin
        wr0_done_delay[0]--;
      end
    end
  end

  // FAKE ENCODE ENGINE
  // Takes a job, reads its header, waits, reports the write done and then the engine done.
  logic [EZ_JOB_W-1:0] enc_jobs[$];
  logic [EZ_JOB_W-1:0] dec_jobs[$];
  int enc_run_cycles = 20;
  int dec_run_cycles = 20;
  int enc_hdr_beats;
  int enc_aborts = 0;
  int dec_aborts = 0;
  logic [31:0] wr_err_tag = 32'hffff_ffff;

  assign enc_hdr_ready = stall[5];
  logic sx_reading = 1'b0;
  logic [31:0] sx_tags[$];  // first-beat tag of every packet an encode job read
  int sx_cuts = 0;

  assign sx_ready  = sx_reading;
  assign sx_active = sx_reading;

  task automatic read_packet(input logic [EZ_JOB_W-1:0] j);
    bit done = 0;
    bit first = 1;
    sx_reading <= 1'b1;
    while (!done) begin
      @(posedge clk);
      if (sx_valid && sx_ready) begin
        if (first && !sx_cut) sx_tags.push_back(sx_data[127:96]);
        if (first && !sx_cut && !j[EZ_J_ABORT] && sx_data[127:96] != j[EZ_D_USER_TAG+:32])
          fail($sformatf(
               "job q%0d i%0d read packet %h", j[EZ_J_QUEUE+:4], j[EZ_J_INDEX+:16], sx_data[127:96]
               ));
        if (sx_cut) sx_cuts++;
        first = 0;
        done  = sx_last;
      end
    end
    sx_reading <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (enc_abort) enc_aborts++;
    if (dec_abort) dec_aborts++;
  end

  bit enc_hold = 1'b0;  // keeps the engine from taking a job
  int enc_done_at = 0;  // earliest cycle of the next done

  task automatic run_engine();
    logic [EZ_JOB_W-1:0] j;
    int hdr_expect;
    bit aborted;
    logic [7:0] status;
    forever begin
      // Ready changes at a falling edge and the job is taken at the rising
      // edge where both are high, so a hold set at any time stops the next offer.
      do begin
        @(negedge clk);
        enc_job_ready = !enc_hold;
        @(posedge clk);
      end while (!(enc_job_valid && enc_job_ready));
      j = enc_job;
      @(negedge clk);
      enc_job_ready = 1'b0;
      enc_jobs.push_back(j);
      aborted = j[EZ_J_ABORT];
      hdr_expect = (j[EZ_D_HDR_BITS+:13] + 127) / 128;

      // collect the header while running
      enc_hdr_beats = 0;
      while (enc_hdr_beats < hdr_expect) begin
        @(posedge clk);
        if (enc_abort) aborted = 1;
        if (enc_hdr_valid && enc_hdr_ready) begin
          if (enc_hdr_data !== mem_beat(j[EZ_D_HDR_ADDR+:40] + 16 * enc_hdr_beats)) begin
            fail($sformatf("header beat %0d of job %0d wrong", enc_hdr_beats, j[EZ_J_INDEX+:16]));
          end
          if (enc_hdr_last != (enc_hdr_beats == hdr_expect - 1)) fail("header last misplaced");
          enc_hdr_beats++;
        end
      end
      if (j[EZ_J_STREAM]) read_packet(j);
      for (int c = 0; c < enc_run_cycles && !aborted && enc_done_at == 0; c++) begin
        @(posedge clk);
        if (enc_abort) aborted = 1;
      end
      status = aborted ? EZ_ST_ABORTED : EZ_ST_OK;
      while (enc_done_at > cycle + 3) @(posedge clk);

      // write client done, then the engine done
      wr1_done_valid <= 1'b1;
      wr1_done_err   <= (j[EZ_D_USER_TAG+:32] == wr_err_tag);
      wr1_done_bytes <= 32'd100;
      @(posedge clk);
      wr1_done_valid <= 1'b0;
      wr1_done_err   <= 1'b0;
      repeat (2) @(posedge clk);
      enc_done_valid     <= 1'b1;
      enc_done_status    <= status;
      enc_done_mb_count  <= 18'd5;
      enc_done_err_mb    <= 18'd0;
      enc_done_out_bytes <= 32'd1000 + j[EZ_J_INDEX+:16];
      enc_done_est       <= est_of(j[EZ_J_INDEX+:16]);
      enc_done_bins      <= 32'd88;
      enc_done_cycles    <= 32'd99;
      @(posedge clk);
      enc_done_valid <= 1'b0;
    end
  endtask

  // FAKE DECODE ENGINE
  // Like the decoder, it takes its next job as soon as the running one has
  // decoded its last bin, and reports the earlier job done after its records
  // drain. An abort while a job only drains is not for that job.
  typedef struct {
    logic [EZ_JOB_W-1:0] job;
    bit aborted;
  } dec_finish_t;
  dec_finish_t dec_finishing[$];
  int dec_drain_cycles = 15;
  int dec_overlaps = 0;

  task automatic run_dec_front();
    logic [EZ_JOB_W-1:0] j;
    bit aborted;
    forever begin
      // Ready changes and valid is sampled at the falling edge, so the offer
      // seen here is the one the design takes at the next rising edge.
      @(negedge clk);
      dec_job_ready = 1'b1;
      while (!dec_job_valid) @(negedge clk);
      j = dec_job;
      @(negedge clk);
      dec_job_ready = 1'b0;
      dec_jobs.push_back(j);
      if (dec_finishing.size() != 0) dec_overlaps++;
      aborted = j[EZ_J_ABORT];
      for (int c = 0; c < dec_run_cycles && !aborted; c++) begin
        @(posedge clk);
        if (dec_abort) aborted = 1;
      end
      while (dec_finishing.size() != 0) @(posedge clk);
      dec_finishing.push_back('{j, aborted});
    end
  endtask

  task automatic run_dec_back();
    dec_finish_t f;
    forever begin
      while (dec_finishing.size() == 0) @(posedge clk);
      f = dec_finishing[0];
      repeat (dec_drain_cycles) @(posedge clk);
      if (!f.job[EZ_J_STREAM]) begin
        wr2_done_valid <= 1'b1;
        wr2_done_bytes <= 32'd100;
        @(posedge clk);
        wr2_done_valid <= 1'b0;
      end
      repeat (2) @(posedge clk);
      dec_done_valid     <= 1'b1;
      dec_done_status    <= f.aborted ? EZ_ST_ABORTED : EZ_ST_OK;
      dec_done_mb_count  <= 18'd6;
      dec_done_err_mb    <= 18'd0;
      dec_done_out_bytes <= 32'd2000 + f.job[EZ_J_INDEX+:16];
      dec_done_est       <= '0;
      dec_done_bins      <= 32'd55;
      dec_done_cycles    <= 32'd66;
      @(posedge clk);
      dec_done_valid <= 1'b0;
      void'(dec_finishing.pop_front());
    end
  endtask

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace) begin
      if (rd0_cmd_valid && rd0_cmd_ready)
        $display("%t rd0 cmd %h len %0d", $time, rd0_cmd_addr, rd0_cmd_len);
      if (enc_job_valid && enc_job_ready)
        $display(
            "%t enc job q%0d i%0d abort %0d",
            $time,
            enc_job[EZ_J_QUEUE+:4],
            enc_job[EZ_J_INDEX+:16],
            enc_job[EZ_J_ABORT]
        );
      if (dec_job_valid && dec_job_ready)
        $display("%t dec job q%0d i%0d", $time, dec_job[EZ_J_QUEUE+:4], dec_job[EZ_J_INDEX+:16]);
      if (wr0_cmd_valid && wr0_cmd_ready) $display("%t wr0 cmd %h", $time, wr0_cmd_addr);
      if (dut.q_take != 0) $display("%t take %b", $time, dut.q_take);
      if (awvalid && awready) $display("%t aw %h", $time, awaddr);
      if (rd1_cmd_valid && rd1_cmd_ready)
        $display("%t rd1 cmd %h len %0d", $time, rd1_cmd_addr, rd1_cmd_len);
    end
  end

  // STREAM PRODUCER
  // The driver changes its outputs just after an edge and learns from a
  // sampled flag whether the beat was taken at that edge.
  logic in_taken = 1'b0;
  always @(posedge clk) in_taken <= s_axis_tvalid && s_axis_tready;

  task automatic send_beats(input int q, input int n, input int from, input int to, input bit last);
    #0.1;
    for (int b = from; b < to; b++) begin
      s_axis_tvalid = 1'b1;
      s_axis_tid    = 4'(q);
      s_axis_tdata  = {tag_of(q, n), 64'd0, 32'(b)};
      s_axis_tlast  = last && (b == to - 1);
      do begin
        @(posedge clk);
        #0.1;
      end while (!in_taken);
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  task automatic send_packet(input int q, input int n, input int beats);
    send_beats(q, n, 0, beats, 1'b1);
  endtask

  // HOST
  // The host drives and samples at the falling edge like the fake engines, so a handshake seen
  // there is the one the design takes at the next rising edge. Each task still ends on the same
  // rising edge as before.
  logic write_taken = 1'b0;  // write address and data taken at the last edge
  logic [15:0] take_taken = 16'd0;  // picks at the last edge

  always @(posedge clk) begin
    write_taken <= awvalid && awready && wvalid && wready;
    take_taken  <= dut.q_take;
  end

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hf;
    wvalid  = 1'b1;
    bready  = 1'b1;
    fork
      begin
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    while (!bvalid) @(negedge clk);
    if (bresp != 2'b00) fail("write response not OKAY");
    repeat (2) @(posedge clk);
    bready <= 1'b0;
  endtask

  task automatic axil_write_strb(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strb;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (!(awready && wready)) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid) @(negedge clk);
    repeat (2) @(posedge clk);
    bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    repeat (2) @(posedge clk);
    rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== value) fail($sformatf("%s: read %h, expected %h", what, data, value));
  endtask

  function automatic logic [11:0] qreg(input int q, input logic [5:0] offset);
    return EZ_REG_Q_BASE + 12'(q * EZ_REG_Q_STRIDE) + {6'd0, offset};
  endfunction

  // Ring layout of the test, one 4 KB area per queue
  function automatic logic [39:0] desc_ring(input int q);
    return 40'h1000 + 40'(q) * 40'h1000;
  endfunction
  function automatic logic [39:0] cpl_ring(input int q);
    return 40'h20000 + 40'(q) * 40'h400;
  endfunction

  task automatic setup_queue(input int q, input bit decode, input bit batch, input bit stream,
                             input int weight, input int desc_log2, input int cpl_log2);
    axil_write(qreg(q, EZ_QREG_DESC_BASE_LO), desc_ring(q));
    axil_write(qreg(q, EZ_QREG_DESC_BASE_HI), 32'd0);
    axil_write(qreg(q, EZ_QREG_DESC_SIZE), desc_log2);
    axil_write(qreg(q, EZ_QREG_CPL_BASE_LO), cpl_ring(q));
    axil_write(qreg(q, EZ_QREG_CPL_BASE_HI), 32'd0);
    axil_write(qreg(q, EZ_QREG_CPL_SIZE), cpl_log2);
    axil_write(qreg(q, EZ_QREG_CFG), {20'd0, 4'(weight), 4'd0, stream, batch, decode, 1'b1});
  endtask

  function automatic logic [31:0] tag_of(input int q, input int n);
    return 32'hA000_0000 | (q << 16) | n;
  endfunction

  // Header bits of job n of queue q, placed in a 256-byte window
  function automatic logic [39:0] hdr_addr_of(input int q, input int slot);
    return 40'h40000 + 40'(q) * 40'h1000 + 40'(slot % 16) * 40'h100;
  endfunction

  task automatic put_desc(input int q, input int slot, input int n, input int hdr_bits,
                          input int bad);
    logic [511:0] d = '0;
    logic [ 39:0] addr = desc_ring(q) + 40'(slot) * 64;
    d[EZ_D_SLICE_TYPE+:2] = (bad == 1) ? 2'd3 : EZ_SLICE_I;
    d[EZ_D_CHROMA+:2] = 2'd1;
    d[EZ_D_SLICE_QP+:6] = 6'd26;
    d[EZ_D_WIDTH+:10] = 10'd11;
    d[EZ_D_PIC_SIZE+:18] = 18'd99;
    d[EZ_D_FIRST_MB+:18] = 18'd3;
    d[EZ_D_HDR_BITS+:13] = 13'(hdr_bits);
    d[EZ_D_HDR_ADDR+:40] = hdr_addr_of(q, slot);
    d[EZ_D_IN_ADDR+:40] = 40'h40_0000 + 40'(q) * 40'h1_0000 + 40'(n) * 40'h100;
    d[EZ_D_IN_LEN+:32] = 32'd64 + n;
    d[EZ_D_OUT_ADDR+:40] = 40'h80_0000 + 40'(q) * 40'h1_0000 + 40'(n) * 40'h100;
    d[EZ_D_OUT_CAP+:32] = 32'd4096;
    d[EZ_D_USER_TAG+:32] = tag_of(q, n);
    // Out-of-range kinds 2 to 7
    case (bad)
      2: d[EZ_D_DEPTH_LUMA+:EZ_DEPTH_W] = 3'd7;
      3: d[EZ_D_WIDTH+:10] = 10'd0;
      4: d[EZ_D_WIDTH+:10] = 10'd513;
      5: d[EZ_D_FIRST_MB+:18] = 18'd99;
      6: d[EZ_D_HDR_BITS+:13] = 13'd0;
      7: d[EZ_D_IN_LEN+:32] = 32'd0;
      default: ;
    endcase
    // Interlaced kinds: 8 to 13 out of range, 20 and 21 legal. The picture is 11 MBs wide, so an
    // MBAFF descriptor takes 88 MBs and its first pair below 44. Kind 9 keeps nine rows, or
    // takes 90 MBs, which is even but not whole pairs of rows.
    if (bad >= 8) begin
      d[EZ_D_DIRECT8X8] = 1'b1;
      d[EZ_D_NREF0+:5] = 5'd15;
      d[EZ_D_NREF1+:5] = 5'd15;
      if (bad != 11 && bad != 20 && bad != 21) d[EZ_D_MBAFF] = 1'b1;
      if (bad != 9) d[EZ_D_PIC_SIZE+:18] = 18'd88;
      d[EZ_D_FIRST_MB+:18] = 18'd43;
    end
    case (bad)
      8: d[EZ_D_FIELD_PIC] = 1'b1;
      9: if (n % 2 == 0) d[EZ_D_PIC_SIZE+:18] = 18'd90;
      10: d[EZ_D_FIRST_MB+:18] = 18'd44;
      11: begin
        d[EZ_D_FIELD_PIC] = 1'b1;
        d[EZ_D_DIRECT8X8] = 1'b0;
      end
      12: d[EZ_D_NREF0+:5] = 5'd16;
      13: d[EZ_D_NREF1+:5] = 5'd31;
      20: begin
        d[EZ_D_FIELD_PIC] = 1'b1;
        d[EZ_D_NREF0+:5] = 5'd31;
        d[EZ_D_NREF1+:5] = 5'd31;
        d[EZ_D_FIRST_MB+:18] = 18'd87;
      end
      21: d[EZ_D_MBAFF] = 1'b1;
      default: ;
    endcase
    for (int i = 0; i < 64; i++) mem[addr+i] = d[8*i+:8];
    for (int i = 0; i < 256; i++) mem[hdr_addr_of(q, slot)+i] = 8'((n * 7 + i * 13 + q) & 8'hff);
  endtask

  // Disables a queue and empties both rings where its indices stand
  task automatic empty_rings(input int q, output int head, output int cpl);
    logic [31:0] value;
    axil_write(qreg(q, EZ_QREG_CFG), 32'h0000_0000);
    axil_read(qreg(q, EZ_QREG_DESC_HEAD), value);
    head = value;
    axil_write(qreg(q, EZ_QREG_DESC_TAIL), head);
    axil_read(qreg(q, EZ_QREG_CPL_TAIL), value);
    cpl = value;
    axil_write(qreg(q, EZ_QREG_CPL_HEAD), cpl);
  endtask

  task automatic wait_lookahead(input int q);
    logic [31:0] value;
    for (int t = 0; t < 100; t++) begin
      axil_read(qreg(q, EZ_QREG_STATUS), value);
      if (value[3]) return;
      repeat (10) @(posedge clk);
    end
    fail($sformatf("q%0d job never became the lookahead job", q));
  endtask

  task automatic wait_cached(input int q);
    logic [31:0] value;
    for (int t = 0; t < 100; t++) begin
      axil_read(qreg(q, EZ_QREG_STATUS), value);
      if (value[1]) return;
      repeat (10) @(posedge clk);
    end
    fail($sformatf("q%0d head descriptor never cached", q));
  endtask

  task automatic set_in_len(input int q, input int slot, input logic [31:0] len);
    logic [39:0] addr = desc_ring(q) + 40'(slot) * 64 + EZ_D_IN_LEN / 8;
    for (int i = 0; i < 4; i++) mem[addr+i] = len[8*i+:8];
  endtask

  task automatic set_desc_field(input int q, input int slot, input int lsb, input int width,
                                input logic [31:0] value);
    logic [39:0] addr = desc_ring(q) + 40'(slot) * 64;
    for (int b = 0; b < width; b++) mem[addr+(lsb+b)/8][(lsb+b)%8] = value[b];
  endtask

  // Descriptor reads and completion writes of queue q from log positions on,
  // against rings of the given entries. Each queue owns a 4 KB descriptor area
  // and a 1 KB completion area, so any access there is to its rings.
  task automatic check_in_rings(input int q, input int rd_from, input int wr_from,
                                input int desc_entries, input int cpl_entries);
    for (int i = rd_from; i < rd0_log.size(); i++) begin
      if (rd0_log[i].addr >= desc_ring(q) && rd0_log[i].addr < desc_ring(q) + 40'h1000 &&
          rd0_log[i].addr >= desc_ring(q) + 40'(desc_entries) * 64)
        fail($sformatf("q%0d descriptor read at %h, outside its %0d-entry ring", q,
                       rd0_log[i].addr, desc_entries));
    end
    for (int i = wr_from; i < wr0_log.size(); i++) begin
      if (wr0_log[i] >= cpl_ring(q) && wr0_log[i] < cpl_ring(q) + 40'h400 &&
          wr0_log[i] >= cpl_ring(q) + 40'(cpl_entries) * 32)
        fail($sformatf("q%0d completion written at %h, outside its %0d-entry ring", q,
                       wr0_log[i], cpl_entries));
    end
  endtask

  task automatic expect_indices(input int q, input int desc_head, input int desc_tail,
                                input int cpl_tail, input int cpl_head, input string when);
    expect_reg(qreg(q, EZ_QREG_DESC_HEAD), desc_head, {"DESC_HEAD ", when});
    expect_reg(qreg(q, EZ_QREG_DESC_TAIL), desc_tail, {"DESC_TAIL ", when});
    expect_reg(qreg(q, EZ_QREG_CPL_TAIL), cpl_tail, {"CPL_TAIL ", when});
    expect_reg(qreg(q, EZ_QREG_CPL_HEAD), cpl_head, {"CPL_HEAD ", when});
  endtask

  // The fake encoder reports an estimate past 32 bits that names the job.
  function automatic logic [EZ_EST_W-1:0] est_of(input logic [15:0] index);
    return EZ_EST_W'(64'h2345_0000_0000 + 64'(index) * 64'h1_0000_0101);
  endfunction

  // COMPLETION CHECK
  task automatic check_cpl(input int q, input int slot, input logic [7:0] status, input int n,
                           input bit decode);
    logic [255:0] c;
    logic [ 39:0] addr = cpl_ring(q) + 40'(slot) * 32;
    for (int i = 0; i < 32; i++) c[8*i+:8] = mem[addr+i];
    if (c[EZ_C_STATUS+:8] !== status)
      fail($sformatf("q%0d cpl %0d status %h expected %h", q, slot, c[EZ_C_STATUS+:8], status));
    if (c[EZ_C_QUEUE+:4] !== 4'(q))
      fail($sformatf("q%0d cpl %0d queue %0d", q, slot, c[EZ_C_QUEUE+:4]));
    if (c[EZ_C_USER_TAG+:32] !== tag_of(q, n))
      fail($sformatf("q%0d cpl %0d tag %h expected %h", q, slot, c[EZ_C_USER_TAG+:32], tag_of(q, n)
           ));
    if (status == EZ_ST_OK && c[EZ_C_OUT_BYTES+:32] !== (decode ? 2000 : 1000) + c[EZ_C_INDEX+:16])
      fail($sformatf("q%0d cpl %0d out_bytes %0d", q, slot, c[EZ_C_OUT_BYTES+:32]));
    if (status == EZ_ST_OK && {c[EZ_C_EST_HIGH+:EZ_EST_W-32], c[EZ_C_EST_BITS+:32]} !==
        (decode ? '0 : est_of(c[EZ_C_INDEX+:16])))
      fail($sformatf("q%0d cpl %0d est_bits %h", q, slot,
                     {c[EZ_C_EST_HIGH+:EZ_EST_W-32], c[EZ_C_EST_BITS+:32]}));
  endtask

  task automatic wait_cpl_tail(input int q, input int value, input int limit);
    logic [31:0] data;
    for (int t = 0; t < limit; t++) begin
      axil_read(qreg(q, EZ_QREG_CPL_TAIL), data);
      if (data == value) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("q%0d CPL_TAIL stuck at %0d, expected %0d", q, data, value));
  endtask

  // RANDOM TRAFFIC
  // Every posted descriptor gets exactly one completion, in ring order, with
  // its own tag. Good ones end OK or, around an abort, ABORTED.
  typedef struct {
    int q;
    int desc_log2;
    int cpl_log2;
    int tail;
    int cpl_next;
    int serial;
    logic [31:0] tags[$];
    bit bad[$];
  } rand_queue_t;

  rand_queue_t rq[4];
  int rand_done = 0;
  int rand_aborted = 0;
  int rand_errors = 0;

  task automatic rand_drain(input int k);
    logic [ 31:0] tail;
    logic [255:0] c;
    axil_read(qreg(rq[k].q, EZ_QREG_CPL_TAIL), tail);
    while (rq[k].cpl_next != tail) begin
      logic [39:0] addr = cpl_ring(rq[k].q) + 40'(rq[k].cpl_next) * 32;
      for (int i = 0; i < 32; i++) c[8*i+:8] = mem[addr+i];
      if (rq[k].tags.size() == 0) begin
        fail($sformatf("q%0d completion without a posted descriptor", rq[k].q));
      end else begin
        logic [31:0] tag = rq[k].tags.pop_front();
        bit bad = rq[k].bad.pop_front();
        rand_done++;
        if (c[EZ_C_STATUS+:8] == EZ_ST_ABORTED) rand_aborted++;
        if (c[EZ_C_STATUS+:8] == EZ_ST_DESC_ERR) rand_errors++;
        if (c[EZ_C_USER_TAG+:32] !== tag)
          fail($sformatf("q%0d completion tag %h, expected %h", rq[k].q, c[EZ_C_USER_TAG+:32], tag
               ));
        if (bad && c[EZ_C_STATUS+:8] !== EZ_ST_DESC_ERR)
          fail($sformatf("q%0d bad descriptor ended %h", rq[k].q, c[EZ_C_STATUS+:8]));
        if (!bad && c[EZ_C_STATUS+:8] !== EZ_ST_OK && c[EZ_C_STATUS+:8] !== EZ_ST_ABORTED)
          fail($sformatf("q%0d good descriptor ended %h", rq[k].q, c[EZ_C_STATUS+:8]));
      end
      rq[k].cpl_next = (rq[k].cpl_next + 1) % (1 << rq[k].cpl_log2);
    end
    axil_write(qreg(rq[k].q, EZ_QREG_CPL_HEAD), rq[k].cpl_next);
  endtask

  // Header length zero is legal for decode
  function automatic int bad_kind(input bit decode);
    int kind = $urandom_range(1, 13);
    if (decode && kind == 6) kind = 7;
    return kind;
  endfunction

  // Progressive, or one of the legal interlaced kinds
  function automatic int good_kind();
    int pick = $urandom_range(3);
    return (pick == 0) ? 20 : (pick == 1) ? 21 : 0;
  endfunction

  task automatic random_phase(input int steps);
    int queues[4] = '{3, 15, 9, 1};
    logic [31:0] head;
    int in_flight;
    for (int k = 0; k < 4; k++) begin
      rq[k].q = queues[k];
      rq[k].desc_log2 = 3;
      rq[k].cpl_log2 = (k == 0) ? 2 : 3;
      rq[k].serial = 1000;
      if (queues[k] == 3 || queues[k] == 15) begin
        setup_queue(queues[k], queues[k] == 15, queues[k] == 15, 0, 2, rq[k].desc_log2,
                    rq[k].cpl_log2);
      end else begin
        axil_read(qreg(queues[k], EZ_QREG_DESC_SIZE), head);
        rq[k].desc_log2 = head;
        axil_read(qreg(queues[k], EZ_QREG_CPL_SIZE), head);
        rq[k].cpl_log2 = head;
      end
      axil_read(qreg(queues[k], EZ_QREG_DESC_HEAD), head);
      rq[k].tail = head;
      axil_read(qreg(queues[k], EZ_QREG_CPL_TAIL), head);
      rq[k].cpl_next = head;
      axil_write(qreg(queues[k], EZ_QREG_CPL_HEAD), head);
    end
    enc_run_cycles = 60;
    dec_run_cycles = 60;
    for (int step = 0; step < steps; step++) begin
      int k = $urandom_range(3);
      int size = 1 << rq[k].desc_log2;
      axil_read(qreg(rq[k].q, EZ_QREG_DESC_HEAD), head);
      in_flight = (rq[k].tail - int'(head) + size) % size;
      for (int n = 0; n < $urandom_range(1, 3) && in_flight < size - 1; n++) begin
        bit bad = ($urandom_range(9) == 0);
        int serial = rq[k].serial++;
        int kind = bad ? bad_kind(rq[k].q == 15 || rq[k].q == 1) : good_kind();
        put_desc(rq[k].q, rq[k].tail, serial, $urandom_range(1, 1500), kind);
        rq[k].tags.push_back(tag_of(rq[k].q, serial));
        rq[k].bad.push_back(bad);
        rq[k].tail = (rq[k].tail + 1) % size;
        in_flight++;
      end
      axil_write(qreg(rq[k].q, EZ_QREG_DESC_TAIL), rq[k].tail);
      if ($urandom_range(15) == 0) begin
        logic [31:0] cfg;
        axil_read(qreg(rq[k].q, EZ_QREG_CFG), cfg);
        repeat ($urandom_range(1, 200)) @(posedge clk);
        axil_write(qreg(rq[k].q, EZ_QREG_CFG), 32'h8000_0000);
        repeat ($urandom_range(1, 100)) @(posedge clk);
        axil_write(qreg(rq[k].q, EZ_QREG_CFG), cfg);
      end
      repeat ($urandom_range(0, 150)) @(posedge clk);
      for (int d = 0; d < 4; d++) rand_drain(d);
    end
    for (int t = 0; t < 400; t++) begin
      int left = 0;
      for (int d = 0; d < 4; d++) begin
        rand_drain(d);
        left += rq[d].tags.size();
      end
      if (left == 0) break;
      repeat (50) @(posedge clk);
    end
    for (int d = 0; d < 4; d++) begin
      if (rq[d].tags.size() != 0)
        fail($sformatf("q%0d: %0d descriptors never completed", rq[d].q, rq[d].tags.size()));
    end
    $display("random traffic: %0d completions, %0d aborted, %0d descriptor errors", rand_done,
             rand_aborted, rand_errors);
    enc_run_cycles = 20;
    dec_run_cycles = 20;
  endtask

  // QUALITY OF SERVICE
  typedef struct {
    int q;
    int head;  // DESC_HEAD when restarted
    int cpl;  // CPL_TAIL when restarted
    int posted;
  } qos_queue_t;

  // A queue restarted with empty rings. The size writes of the setup start
  // its ring indices again, so they are read after it.
  task automatic fresh_queue(inout qos_queue_t r, input bit decode, input bit batch,
                             input int weight, input bit stream = 1'b0);
    logic [31:0] value;
    axil_write(qreg(r.q, EZ_QREG_CFG), 32'd0);
    setup_queue(r.q, decode, batch, stream, weight, 6, 5);
    axil_read(qreg(r.q, EZ_QREG_DESC_HEAD), value);
    r.head = value;
    axil_write(qreg(r.q, EZ_QREG_DESC_TAIL), value);
    axil_read(qreg(r.q, EZ_QREG_CPL_TAIL), value);
    r.cpl = value;
    axil_write(qreg(r.q, EZ_QREG_CPL_HEAD), value);
    r.posted = 0;
  endtask

  task automatic post_jobs(inout qos_queue_t r, input int count);
    for (int n = r.posted; n < r.posted + count; n++) put_desc(r.q, (r.head + n) % 64, n, 64, 0);
    r.posted += count;
    axil_write(qreg(r.q, EZ_QREG_DESC_TAIL), (r.head + r.posted) % 64);
  endtask

  task automatic wait_all_done(input qos_queue_t r, input int limit);
    wait_cpl_tail(r.q, (r.cpl + r.posted) % 32, limit);
  endtask

  // Queues of the encode jobs handed over from a given position, of chosen queues only
  function automatic void enc_order(input int from, input int mine[$], ref int order[$]);
    order.delete();
    for (int i = from; i < enc_jobs.size(); i++) begin
      int q = enc_jobs[i][EZ_J_QUEUE+:4];
      foreach (mine[k]) if (mine[k] == q) order.push_back(q);
    end
  endfunction

  // Weighted round robin of always-eligible batch queues: turns in ascending
  // queue order from the first one, weight picks each (weight 0 counts as 1).
  function automatic void wrr_expect(input int queues[$], input int weights[$], input int first,
                                     input int picks, ref int order[$]);
    int k = 0;
    order.delete();
    foreach (queues[i]) if (queues[i] == first) k = i;
    while (order.size() < picks) begin
      for (int n = 0; n < (weights[k] == 0 ? 1 : weights[k]) && order.size() < picks; n++)
      order.push_back(queues[k]);
      k = (k + 1) % queues.size();
    end
  endfunction

  task automatic compare_order(input string what, input int got[$], input int want[$]);
    string got_text = "", want_text = "";
    foreach (want[i]) want_text = {want_text, $sformatf(" %0d", want[i])};
    for (int i = 0; i < want.size() && i < got.size(); i++)
      got_text = {got_text, $sformatf(" %0d", got[i])};
    if (got.size() < want.size() || got_text != want_text)
      fail($sformatf("%s: queues%s, expected%s", what, got_text, want_text));
    else $display("%s: queues%s", what, got_text);
  endtask

  // COMPLETION BASE IN TWO HALVES
  // Queue 6 runs n jobs on a completion ring at A, and the record of one more
  // is written at A + 32n. The host disables the queue, writes the low half of
  // a ring B whose high half differs, and writes the high half 200 to 1,000
  // cycles later. Kinds: 0) the record's write response is held and returns
  // between the two writes, 1) the same with a CPL_SIZE write of 2 after the
  // high half, 2) no response held, the job still runs at the low half and
  // ends between the two writes, 3) the response is still held at the high
  // half. The base takes effect whole at the high half, so the record is
  // counted at slot n of ring A in kinds 0 to 2 and written again at slot n
  // of ring B in kind 3. The next job's record goes to ring B. The memory
  // wraps at 1 MB, so the places written are taken from the write commands.
  function automatic logic [255:0] record_at(input logic [39:0] addr);
    logic [255:0] c;
    for (int i = 0; i < 32; i++) c[8*i+:8] = mem[(addr+i)%MEM_BYTES];
    return c;
  endfunction

  task automatic expect_record_at(input logic [39:0] addr, input int n, input string what);
    logic [255:0] c = record_at(addr);
    if (c[EZ_C_QUEUE+:4] !== 4'd6 || c[EZ_C_USER_TAG+:32] !== tag_of(6, n) ||
        c[EZ_C_STATUS+:8] !== EZ_ST_OK)
      fail($sformatf("%s: record at %h has queue %0d, tag %h, status %h, expected job %0d", what,
                     addr, c[EZ_C_QUEUE+:4], c[EZ_C_USER_TAG+:32], c[EZ_C_STATUS+:8], n));
  endtask

  task automatic cpl_base_halves(input int kind);
    automatic int n = 2 + kind;
    automatic logic [39:0] a = 40'h80_0007_0880 + 40'(kind) * 40'h4000;
    automatic logic [39:0] b = 40'h81_0007_2920 + 40'(kind) * 40'h4000;
    automatic int tail = (kind == 1) ? 0 : n + 1;
    automatic logic [39:0] want[$];
    automatic logic [39:0] got[$];
    automatic int wr_from;
    automatic int first;
    automatic int errors_before = errors;
    automatic string what = $sformatf("base halves kind %0d", kind);

    want.push_back(a + 40'(n) * 32);
    if (kind == 3) want.push_back(b + 40'(n) * 32);
    want.push_back(b + 40'(tail) * 32);
    for (int i = 0; i < 32 * 16; i++) begin
      mem[(a+i)%MEM_BYTES] = 8'hA5;
      mem[(b+i)%MEM_BYTES] = 8'hA5;
    end

    // Queue 6 on ring A with n jobs done and read
    axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(6, EZ_QREG_DESC_BASE_LO), desc_ring(6));
    axil_write(qreg(6, EZ_QREG_DESC_BASE_HI), 32'd0);
    axil_write(qreg(6, EZ_QREG_DESC_SIZE), 4);
    axil_write(qreg(6, EZ_QREG_CPL_BASE_LO), a[31:0]);
    axil_write(qreg(6, EZ_QREG_CPL_BASE_HI), {24'd0, a[39:32]});
    axil_write(qreg(6, EZ_QREG_CPL_SIZE), 4);
    axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0001);
    for (int j = 0; j < n; j++) put_desc(6, j, j, 64, 0);
    axil_write(qreg(6, EZ_QREG_DESC_TAIL), n);
    wait_cpl_tail(6, n, 400);
    axil_write(qreg(6, EZ_QREG_CPL_HEAD), n);

    // One more job, then the low half of B
    wr_from = wr0_log.size();
    first = enc_jobs.size();
    if (kind == 2) enc_run_cycles = 600;
    else wr0_done_hold = 1'b1;
    put_desc(6, n, n, 64, 0);
    axil_write(qreg(6, EZ_QREG_DESC_TAIL), n + 1);
    if (kind == 2) while (enc_jobs.size() == first) @(posedge clk);
    else while (wr0_done_delay.size() == 0) @(posedge clk);
    axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(6, EZ_QREG_CPL_BASE_LO), b[31:0]);
    expect_reg(qreg(6, EZ_QREG_CPL_BASE_LO), b[31:0], {what, " CPL_BASE_LO"});
    expect_reg(qreg(6, EZ_QREG_CPL_BASE_HI), a[39:32], {what, " CPL_BASE_HI before its write"});

    // The record is counted in ring A before the high half
    if (kind != 3) begin
      wr0_done_hold = 1'b0;
      wait_cpl_tail(6, n + 1, 200);
      enc_run_cycles = 20;
      repeat ($urandom_range(200, 1000)) @(posedge clk);
      expect_reg(qreg(6, EZ_QREG_CPL_TAIL), n + 1, {what, " CPL_TAIL between the halves"});
      expect_record_at(a + 40'(n) * 32, n, {what, " ring A"});
    end else begin
      repeat ($urandom_range(200, 1000)) @(posedge clk);
      expect_reg(qreg(6, EZ_QREG_CPL_TAIL), n, {what, " CPL_TAIL with the response held"});
    end

    axil_write(qreg(6, EZ_QREG_CPL_BASE_HI), {24'd0, b[39:32]});
    expect_reg(qreg(6, EZ_QREG_CPL_BASE_HI), b[39:32], {what, " CPL_BASE_HI"});
    if (kind == 1) axil_write(qreg(6, EZ_QREG_CPL_SIZE), 2);
    if (kind == 3) begin
      wr0_done_hold = 1'b0;
      wait_cpl_tail(6, n + 1, 200);
      expect_record_at(b + 40'(n) * 32, n, {what, " ring B"});
    end
    repeat (100) @(posedge clk);
    expect_reg(qreg(6, EZ_QREG_CPL_TAIL), tail, {what, " CPL_TAIL after the high half"});
    expect_reg(qreg(6, EZ_QREG_CPL_HEAD), (kind == 1) ? 0 : n, {what, " CPL_HEAD after the high half"});

    // The next job completes into ring B
    axil_write(qreg(6, EZ_QREG_CPL_HEAD), tail);
    axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0001);
    put_desc(6, n + 1, n + 1, 64, 0);
    axil_write(qreg(6, EZ_QREG_DESC_TAIL), n + 2);
    wait_cpl_tail(6, tail + 1, 200);
    expect_record_at(b + 40'(tail) * 32, n + 1, {what, " ring B"});
    axil_write(qreg(6, EZ_QREG_CFG), 32'd0);

    for (int i = wr_from; i < wr0_log.size(); i++) got.push_back(wr0_log[i]);
    if (got != want) fail($sformatf("%s: completions written at %p, expected %p", what, got, want));
    if (errors == errors_before)
      $display("completion base in two halves, kind %0d: record counted in one whole ring", kind);
  endtask

  // KEPT LOOKAHEAD JOBS
  // Batch queue 10 runs a long job with a short one picked behind it as the
  // lookahead job. The host disables the queue, then either turns it to the
  // other direction and posts two jobs or moves its descriptor ring to a
  // zeroed ring and posts one job there, and enables it again. A live job of
  // queue 11 then waits on the same engine. The lookahead job must run once,
  // on the engine that picked it and as the job it was picked as, before the
  // live job and before every job posted after the disable, with its input
  // read once and never taken back.
  function automatic logic [39:0] input_of(input int q, input int n);
    return 40'h40_0000 + 40'(q) * 40'h1_0000 + 40'(n) * 40'h100;
  endfunction

  // Queue and job number of a job handed over, as 16 q + n
  function automatic int job_key(input logic [EZ_JOB_W-1:0] j);
    return 16 * int'(j[EZ_J_QUEUE+:4]) + int'(j[EZ_D_USER_TAG+:16]);
  endfunction

  // Disables a queue and gives it empty 8-entry and 16-entry rings
  task automatic kept_rings(input int q);
    axil_write(qreg(q, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(q, EZ_QREG_DESC_BASE_LO), desc_ring(q));
    axil_write(qreg(q, EZ_QREG_DESC_BASE_HI), 32'd0);
    axil_write(qreg(q, EZ_QREG_DESC_SIZE), 3);
    axil_write(qreg(q, EZ_QREG_CPL_BASE_LO), cpl_ring(q));
    axil_write(qreg(q, EZ_QREG_CPL_BASE_HI), 32'd0);
    axil_write(qreg(q, EZ_QREG_CPL_SIZE), 4);
  endtask

  task automatic kept_lookahead_case(input bit old_decode, input bit new_ring);
    int batch = 10;
    int live = 11;
    int posts = new_ring ? 1 : 2;
    bit new_decode = new_ring ? old_decode : !old_decode;
    logic [39:0] second_ring = desc_ring(batch) + 40'h200;  // slots 8 to 15 of put_desc
    int enc_first = enc_jobs.size();
    int dec_first = dec_jobs.size();
    int rd1_first = rd1_log.size();
    int rd2_first = rd2_log.size();
    int rewinds = rd1_rewinds + rd2_rewinds + rd3_rewinds;
    int errors_before = errors;
    int fetches = 0;
    int old_order[$];
    int new_order[$];
    int want_old[$];
    int want_new[$];
    string what = $sformatf("%s lookahead job kept over a %s", old_decode ? "decode" : "encode",
                            new_ring ? "ring move" : "direction change");

    kept_rings(batch);
    kept_rings(live);

    // A long running job and the lookahead job behind it
    enc_run_cycles = 100000;
    dec_run_cycles = 100000;
    put_desc(batch, 0, 0, 64, 0);
    put_desc(batch, 1, 1, 64, 0);
    axil_write(qreg(batch, EZ_QREG_CFG), {29'd0, 1'b1, old_decode, 1'b1});
    axil_write(qreg(batch, EZ_QREG_DESC_TAIL), 2);
    begin
      automatic logic [31:0] status = 32'd0;
      for (int t = 0; t < 100 && status != 32'h0000_000d; t++) begin
        axil_read(qreg(batch, EZ_QREG_STATUS), status);
        if (status != 32'h0000_000d) repeat (10) @(posedge clk);
      end
      if (status != 32'h0000_000d)
        fail($sformatf("%s: q10 STATUS %h, expected running and lookahead jobs", what, status));
    end
    for (int t = 0; t < 200 && fetches == 0; t++) begin
      if (old_decode) begin
        for (int i = rd2_first; i < rd2_log.size(); i++)
        if (rd2_log[i].addr == input_of(batch, 1)) fetches++;
      end else begin
        for (int i = rd1_first; i < rd1_log.size(); i++)
        if (rd1_log[i].addr == input_of(batch, 1)) fetches++;
      end
      @(posedge clk);
    end
    if (fetches == 0) fail({what, ": lookahead job's input never read"});

    // Disable, change the queue, enable it again
    axil_write(qreg(batch, EZ_QREG_CFG), {29'd0, 1'b1, old_decode, 1'b0});
    if (new_ring) begin
      for (int i = 0; i < 8 * 64; i++) mem[second_ring+i] = 8'h00;
      put_desc(batch, 8 + 2, 2, 64, 0);
      axil_write(qreg(batch, EZ_QREG_DESC_BASE_LO), second_ring[31:0]);
      axil_write(qreg(batch, EZ_QREG_DESC_BASE_HI), 32'd0);
    end else begin
      axil_write(qreg(batch, EZ_QREG_CFG), {29'd0, 1'b1, new_decode, 1'b0});
      put_desc(batch, 2, 2, 64, 0);
      put_desc(batch, 3, 3, 64, 0);
    end
    axil_write(qreg(batch, EZ_QREG_DESC_TAIL), 2 + posts);
    axil_write(qreg(batch, EZ_QREG_CFG), {29'd0, 1'b1, new_decode, 1'b1});

    // The live job while the long job still runs
    put_desc(live, 0, 0, 64, 0);
    axil_write(qreg(live, EZ_QREG_DESC_TAIL), 1);
    axil_write(qreg(live, EZ_QREG_CFG), {30'd0, old_decode, 1'b1});
    repeat (400) @(posedge clk);
    enc_run_cycles = 20;
    dec_run_cycles = 20;

    // Completions in pick order, each job on its picking engine
    wait_cpl_tail(batch, 2 + posts, 400);
    wait_cpl_tail(live, 1, 400);
    repeat (100) @(posedge clk);
    expect_reg(qreg(batch, EZ_QREG_CPL_TAIL), 2 + posts, {what, ": q10 CPL_TAIL"});
    expect_reg(qreg(batch, EZ_QREG_DESC_HEAD), 2 + posts, {what, ": q10 DESC_HEAD"});
    for (int n = 0; n < 2 + posts; n++)
      check_cpl(batch, n, EZ_ST_OK, n, (n < 2) ? old_decode : new_decode);
    check_cpl(live, 0, EZ_ST_OK, 0, old_decode);

    for (int i = enc_first; i < enc_jobs.size(); i++) begin
      automatic int key = job_key(enc_jobs[i]);
      if (old_decode) new_order.push_back(key);
      else old_order.push_back(key);
    end
    for (int i = dec_first; i < dec_jobs.size(); i++) begin
      automatic int key = job_key(dec_jobs[i]);
      if (old_decode) old_order.push_back(key);
      else new_order.push_back(key);
    end
    want_old = '{16 * batch, 16 * batch + 1, 16 * live};
    if (new_ring) want_old.push_back(16 * batch + 2);
    else want_new = '{16 * batch + 2, 16 * batch + 3};
    compare_order({what, ": jobs on the old engine"}, old_order, want_old);
    compare_order({what, ": jobs on the other engine"}, new_order, want_new);
    if (old_order.size() != want_old.size() || new_order.size() != want_new.size())
      fail($sformatf("%s: %0d and %0d jobs, expected %0d and %0d", what, old_order.size(),
                     new_order.size(), want_old.size(), want_new.size()));

    fetches = 0;
    for (int i = rd1_first; i < rd1_log.size(); i++)
    if (rd1_log[i].addr == input_of(batch, 1)) fetches++;
    for (int i = rd2_first; i < rd2_log.size(); i++)
    if (rd2_log[i].addr == input_of(batch, 1)) fetches++;
    if (fetches != 1) fail($sformatf("%s: lookahead job's input read %0d times", what, fetches));
    if (rd1_rewinds + rd2_rewinds + rd3_rewinds != rewinds)
      fail($sformatf("%s: %0d reads taken back", what,
                     rd1_rewinds + rd2_rewinds + rd3_rewinds - rewinds));

    axil_write(qreg(batch, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(live, EZ_QREG_CFG), 32'd0);
    if (errors == errors_before) $display("%s: runs once on its engine before the live job", what);
  endtask

  // The disable write is swept from the running job's pick over the
  // lookahead job's pick on the encode engine, with the queue enabled again
  // unchanged. A job picked up to the write's own cycle is kept and runs
  // before the live job, with nothing taken back. One not picked by then
  // waits in the ring and runs after the live job.
  task automatic kept_pick_sweep();
    int batch = 10;
    int live = 11;
    int saved_delay = rd0_delay;
    int errors_before = errors;
    bit seen[int];
    bit missed = 0;
    rd0_delay = 2;
    for (int delay = 0; delay < 80 && !(seen.exists(0) && seen.exists(1) && missed); delay++) begin
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds + rd3_rewinds;
      automatic int write_at = -1;
      automatic int pick_at = -1;
      automatic bit tail_done = 0;
      automatic int takes = 0;
      automatic int got[$];
      automatic int want[$];
      kept_rings(batch);
      kept_rings(live);
      put_desc(batch, 0, 0, 64, 0);
      put_desc(batch, 1, 1, 64, 0);
      put_desc(live, 0, 0, 64, 0);
      axil_write(qreg(live, EZ_QREG_DESC_TAIL), 1);
      enc_run_cycles = 100000;
      axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_0005);
      fork
        begin
          axil_write(qreg(batch, EZ_QREG_DESC_TAIL), 2);
          tail_done = 1;
          while (takes == 0) @(posedge clk);
          repeat (delay) @(posedge clk);
          axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_0004);
        end
        begin
          while (write_at < 0 || cycle < write_at + 4) begin
            @(negedge clk);
            if (take_taken[batch]) begin
              takes++;
              if (takes == 2) pick_at = cycle - 1;
            end
            if (tail_done && write_taken && write_at < 0) write_at = cycle - 1;
          end
        end
      join
      axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_0005);
      axil_write(qreg(live, EZ_QREG_CFG), 32'h0000_0001);
      repeat (300) @(posedge clk);
      enc_run_cycles = 20;
      wait_cpl_tail(batch, 2, 400);
      wait_cpl_tail(live, 1, 400);
      check_cpl(batch, 0, EZ_ST_OK, 0, 0);
      check_cpl(batch, 1, EZ_ST_OK, 1, 0);
      check_cpl(live, 0, EZ_ST_OK, 0, 0);

      for (int i = first; i < enc_jobs.size(); i++) got.push_back(job_key(enc_jobs[i]));
      if (pick_at >= 0) begin
        if (pick_at > write_at)
          fail($sformatf("lookahead job picked %0d cycles after the disable write",
                         pick_at - write_at));
        seen[write_at-pick_at] = 1;
        want = '{16 * batch, 16 * batch + 1, 16 * live};
        if (rd1_rewinds + rd3_rewinds != rewinds)
          fail($sformatf("job picked %0d cycles before the disable write was taken back",
                         write_at - pick_at));
      end else begin
        missed = 1;
        want = '{16 * batch, 16 * live, 16 * batch + 1};
      end
      compare_order((pick_at >= 0) ? $sformatf("disable write %0d cycles after the lookahead pick",
                                               write_at - pick_at) :
                                     $sformatf("disable write %0d cycles after the running pick",
                                               delay), got, want);
      axil_write(qreg(batch, EZ_QREG_CFG), 32'd0);
      axil_write(qreg(live, EZ_QREG_CFG), 32'd0);
    end
    rd0_delay = saved_delay;
    if (!(seen.exists(0) && seen.exists(1) && missed))
      fail("disable write never met the lookahead pick");
    else if (errors == errors_before)
      $display("disable write against the lookahead pick: cycles 0 and 1 seen, pick kept");
  endtask

  // A stream-fed batch lookahead job owns the packet at the head of the
  // stream when its queue is disabled, made DRAM-fed and enabled again, and a
  // live job arrives. The job must still run as a stream-fed job and read
  // its own packet, so that a later packet of another stream-fed queue gets
  // through.
  task automatic kept_stream_case();
    int batch = 10;
    int live = 11;
    int stream = 12;
    int first = enc_jobs.size();
    int tags = sx_tags.size();
    int rewinds = rd1_rewinds + rd3_rewinds;
    int errors_before = errors;
    int mine[$] = '{batch, live};
    int got[$];
    int want[$] = '{16 * batch, 16 * batch + 1, 16 * live};
    logic [31:0] status = 32'd0;
    kept_rings(batch);
    kept_rings(live);
    kept_rings(stream);

    enc_run_cycles = 100000;
    put_desc(batch, 0, 0, 64, 0);
    put_desc(batch, 1, 1, 64, 0);
    axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_000d);
    axil_write(qreg(batch, EZ_QREG_DESC_TAIL), 2);
    send_packet(batch, 0, 2);
    send_packet(batch, 1, 2);
    for (int t = 0; t < 100 && status != 32'h0000_000d; t++) begin
      axil_read(qreg(batch, EZ_QREG_STATUS), status);
      if (status != 32'h0000_000d) repeat (10) @(posedge clk);
    end
    if (status != 32'h0000_000d)
      fail($sformatf("stream lookahead job: q10 STATUS %h, expected running and lookahead jobs",
                     status));

    axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_000c);
    axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_0004);
    axil_write(qreg(batch, EZ_QREG_CFG), 32'h0000_0005);
    put_desc(live, 0, 0, 64, 0);
    axil_write(qreg(live, EZ_QREG_DESC_TAIL), 1);
    axil_write(qreg(live, EZ_QREG_CFG), 32'h0000_0001);
    repeat (400) @(posedge clk);
    enc_run_cycles = 20;

    // A packet of another stream-fed queue after them
    put_desc(stream, 0, 0, 64, 0);
    axil_write(qreg(stream, EZ_QREG_CFG), 32'h0000_0009);
    axil_write(qreg(stream, EZ_QREG_DESC_TAIL), 1);
    send_packet(stream, 0, 2);

    wait_cpl_tail(batch, 2, 400);
    wait_cpl_tail(live, 1, 400);
    wait_cpl_tail(stream, 1, 400);
    check_cpl(batch, 0, EZ_ST_OK, 0, 0);
    check_cpl(batch, 1, EZ_ST_OK, 1, 0);
    check_cpl(live, 0, EZ_ST_OK, 0, 0);
    check_cpl(stream, 0, EZ_ST_OK, 0, 0);
    got.delete();
    for (int i = first; i < enc_jobs.size(); i++) begin
      automatic int q = enc_jobs[i][EZ_J_QUEUE+:4];
      if (q == batch || q == live) got.push_back(job_key(enc_jobs[i]));
      if (q == batch && !enc_jobs[i][EZ_J_STREAM])
        fail($sformatf("stream lookahead job: q10 job %0d handed over as DRAM-fed",
                       enc_jobs[i][EZ_D_USER_TAG+:16]));
    end
    compare_order("stream lookahead job kept over a change to DRAM-fed", got, want);
    if (sx_tags.size() != tags + 3 || sx_tags[tags] != tag_of(batch, 0) ||
        sx_tags[tags+1] != tag_of(batch, 1) || sx_tags[tags+2] != tag_of(stream, 0))
      fail($sformatf("stream lookahead job: %0d packets read, expected q10 0, q10 1, q12 0",
                     sx_tags.size() - tags));
    if (rd1_rewinds + rd3_rewinds != rewinds) fail("stream lookahead job: reads taken back");

    foreach (mine[k]) axil_write(qreg(mine[k], EZ_QREG_CFG), 32'd0);
    axil_write(qreg(stream, EZ_QREG_CFG), 32'd0);
    if (errors == errors_before)
      $display("stream lookahead job kept over a change to DRAM-fed: reads its own packet");
  endtask

  // A running job of queue run, and one of queue batch held as the lookahead job
  task automatic start_batch_lookahead(inout qos_queue_t run, inout qos_queue_t batch);
    int first = enc_jobs.size();
    post_jobs(run, 1);
    while (enc_jobs.size() == first) @(posedge clk);
    post_jobs(batch, 1);
    wait_lookahead(batch.q);
  endtask

  // After a running, a batch lookahead and a stream-fed job: the packet of
  // queue q reached the head in cycle head_at, and should have replaced the
  // lookahead job, before cycle mark_at of the event named by what, only when
  // want is set.
  task automatic judge_stream_replace(input string what, input qos_queue_t run,
                                      input qos_queue_t batch, input int q, input int first,
                                      input int rewinds, input int head_at, input int mark_at,
                                      input int replace_at, input bit want);
    int got[$];
    bit replaced;
    for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
    replaced = (got.size() == 3 && got[1] == q);
    if (trace)
      $display("packet of queue %0d at the head %0d cycles after %s, replaced %0d", q,
               head_at - mark_at, what, replaced);
    if (got.size() != 3 || got[0] != run.q || got[1] == got[2] ||
        !(got[1] inside {batch.q, q}) || !(got[2] inside {batch.q, q}))
      fail($sformatf("packet against %s: jobs of queues %p handed over", what, got));
    else if (replaced != want)
      fail($sformatf("packet at the head %0d cycles after %s, replaced %0d", head_at - mark_at,
                     what, replaced));
    if (rd1_rewinds != rewinds + int'(want))
      fail($sformatf("packet at the head %0d cycles after %s: %0d input rewinds",
                     head_at - mark_at, what, rd1_rewinds - rewinds));
    if (replace_at >= 0 && (replace_at <= head_at || replace_at >= mark_at))
      fail($sformatf("replacement %0d cycles after the packet reached the head, %0d after %s",
                     replace_at - head_at, replace_at - mark_at, what));
  endtask

  // STREAM HEAD AGAINST THE DONE
  // The replacement sees the head of the stream a cycle late, so a live
  // stream-fed queue whose packet reaches the head two cycles before the
  // running job's done replaces the batch lookahead job. One that reaches it
  // a cycle before the done or later leaves the lookahead job to be handed
  // over, and the live job runs next. The packet is swept around the done.
  task automatic stream_done_sweep();
    qos_queue_t run, batch, live;
    bit seen[int];
    int checks = 0;
    int errors_before = errors;
    run.q   = 9;
    batch.q = 8;
    live.q  = 3;
    for (int delay = 0; delay < 12; delay++) begin
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds;
      automatic int head_at = -1;
      automatic int done_at = -1;
      automatic int replace_at = -1;
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      fresh_queue(live, 0, 0, 1, 1);
      enc_done_at = cycle + 1000;
      start_batch_lookahead(run, batch);
      put_desc(live.q, live.head, delay, 64, 0);
      live.posted = 1;
      axil_write(qreg(live.q, EZ_QREG_DESC_TAIL), (live.head + 1) % 64);
      wait_cached(live.q);
      fork
        begin
          while (cycle < enc_done_at - 9 + delay) @(posedge clk);
          send_packet(live.q, delay, 2);
        end
        while (head_at < 0 || done_at < 0 || cycle < head_at + 4 || cycle < done_at + 4) begin
          @(posedge clk);
          if (sx_head_valid && sx_head_tid == 4'(live.q) && head_at < 0) head_at = cycle;
          if (enc_done_valid && done_at < 0) done_at = cycle;
          if (dut.enc_replace && replace_at < 0) replace_at = cycle;
        end
      join
      enc_done_at = 0;
      wait_all_done(batch, 400);
      wait_all_done(live, 400);
      wait_all_done(run, 400);
      check_cpl(batch.q, batch.cpl, EZ_ST_OK, 0, 0);
      check_cpl(live.q, live.cpl, EZ_ST_OK, delay, 0);
      seen[head_at-done_at] = 1;
      checks++;
      judge_stream_replace("the done", run, batch, live.q, first, rewinds, head_at, done_at,
                           replace_at, head_at <= done_at - 2);
    end
    axil_write(qreg(live.q, EZ_QREG_CFG), 32'd0);
    if (checks == 0) fail("stream head against the done: no case ran");
    else if (!seen.exists(-2) || !seen.exists(-1) || !seen.exists(0))
      fail("stream head against the done: cycles -2, -1 and 0 not all seen");
    else if (errors == errors_before)
      $display("stream head against the done: cycles -2, -1 and 0 seen, replaced at -2 only");
  endtask

  // CLASS IN THE ENABLE CYCLE
  // A disabled queue set up as live, with a descriptor posted, is enabled by
  // one CFG write while a batch lookahead job can be replaced. When the write
  // also sets batch, the queue must replace nothing, and its own pick, held
  // as the lookahead job after that job, must be replaced by a live queue like
  // any batch pick. Enabled as live, it replaces the batch lookahead job.
  task automatic enable_class_case(input bit decode, input bit as_batch);
    qos_queue_t run, batch, moved, live;
    int errors_before = errors;
    int first;
    int rewinds;
    int replacements = 0;
    int checks = 0;
    bit cached = 0;
    bit done = 0;
    int got[$];
    int want[$];
    logic [31:0] value;
    logic [31:0] cfg = 32'h0000_0101 | (32'(as_batch) << 2) | (32'(decode) << 1);
    string what = $sformatf("class in the enable cycle (decode %0d, enabled as %s)", decode,
                            as_batch ? "batch" : "live");
    run.q   = decode ? 14 : 9;
    batch.q = decode ? 15 : 8;
    moved.q = decode ? 7 : 1;
    live.q  = decode ? 3 : 2;
    enc_run_cycles = 1500;
    dec_run_cycles = 1500;
    fresh_queue(run, decode, 1, 1);
    fresh_queue(batch, decode, 1, 1);
    fresh_queue(live, decode, 0, 1);
    fresh_queue(moved, decode, 0, 1);
    axil_write(qreg(moved.q, EZ_QREG_CFG), 32'h0000_0100 | (32'(decode) << 1));
    put_desc(moved.q, moved.head, 0, 64, 0);
    moved.posted = 1;
    axil_write(qreg(moved.q, EZ_QREG_DESC_TAIL), (moved.head + 1) % 64);

    first = decode ? dec_jobs.size() : enc_jobs.size();
    post_jobs(run, 1);
    while ((decode ? dec_jobs.size() : enc_jobs.size()) == first) @(posedge clk);
    post_jobs(batch, 1);
    wait_lookahead(batch.q);
    rewinds = rd1_rewinds + rd2_rewinds + rd3_rewinds;

    // Enable, and watch while the engine still runs its job
    fork
      begin
        axil_write(qreg(moved.q, EZ_QREG_CFG), cfg);
        if (as_batch) wait_cached(moved.q);
        else wait_lookahead(moved.q);
        cached = 1;
        repeat (100) @(posedge clk);
        axil_read(qreg(batch.q, EZ_QREG_STATUS), value);
        if (as_batch && !value[3])
          fail({what, ": batch lookahead job gone before the engine asked"});
        done = 1;
      end
      while (!done) begin
        @(posedge clk);
        if (rd1_rewind || rd2_rewind || rd3_rewind || (!decode && dut.enc_replace)) replacements++;
        if (cached) checks++;
      end
    join
    if (as_batch && replacements != 0)
      fail($sformatf("%s: the queue replaced the batch lookahead job", what));
    if (!as_batch && replacements == 0)
      fail($sformatf("%s: the queue did not replace the batch lookahead job", what));
    expect_reg(qreg(moved.q, EZ_QREG_CFG), cfg, {what, ": CFG"});

    // Its own pick is a batch lookahead job
    if (as_batch) begin
      wait_lookahead(moved.q);
      post_jobs(live, 1);
      for (int t = 0; t < 400 && rd1_rewinds + rd2_rewinds + rd3_rewinds == rewinds; t++)
        @(posedge clk);
      repeat (5) @(posedge clk);
      expect_reg(qreg(moved.q, EZ_QREG_DESC_HEAD), moved.head,
                 {what, ": DESC_HEAD after the live post"});
      want = '{run.q, batch.q, live.q, moved.q};
    end else begin
      want = '{run.q, moved.q, batch.q};
    end
    enc_run_cycles = 20;
    dec_run_cycles = 20;
    wait_all_done(run, 400);
    wait_all_done(batch, 400);
    wait_all_done(moved, 400);
    wait_all_done(live, 400);
    check_cpl(batch.q, batch.cpl, EZ_ST_OK, 0, decode);
    check_cpl(moved.q, moved.cpl, EZ_ST_OK, 0, decode);
    if (as_batch) check_cpl(live.q, live.cpl, EZ_ST_OK, 0, decode);
    if (decode) begin
      for (int i = first; i < dec_jobs.size(); i++) got.push_back(dec_jobs[i][EZ_J_QUEUE+:4]);
    end else begin
      for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
    end
    if (got != want)
      fail($sformatf("%s: jobs of queues %p handed over, expected %p", what, got, want));
    if (rd1_rewinds + rd2_rewinds + rd3_rewinds - rewinds != 1)
      fail($sformatf("%s: %0d reads taken back, expected 1", what,
                     rd1_rewinds + rd2_rewinds + rd3_rewinds - rewinds));
    foreach (want[i]) axil_write(qreg(want[i], EZ_QREG_CFG), 32'd0);
    axil_write(qreg(live.q, EZ_QREG_CFG), 32'd0);
    if (checks == 0) fail({what, ": queue never eligible beside the batch lookahead job"});
    else if (errors == errors_before)
      $display("%s: %s", what, as_batch ?
               $sformatf("no replacement over %0d cycles, its own pick replaced as batch", checks) :
               "replaced the batch lookahead job");
  endtask

  // STREAM CLASS AFTER A DISABLE
  // While live stream-fed queue 3 has a descriptor posted, the packet of batch
  // stream-fed queue 5 at the head of the stream competes as live and
  // replaces the batch lookahead job from the cycle after it reaches the
  // head. Queue 3 is disabled at swept offsets around the packet's arrival.
  // From the cycle of the disable on, which is the first one after the CFG
  // write's handshakes, the packet competes as batch and replaces nothing.
  task automatic stream_class_sweep();
    qos_queue_t run, batch, live, other;
    bit seen[int];
    int checks = 0;
    int errors_before = errors;
    run.q   = 9;
    batch.q = 8;
    live.q  = 3;
    other.q = 5;
    for (int delay = 0; delay < 14; delay++) begin
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds;
      automatic int head_at = -1;
      automatic int write_at = -1;
      automatic int replace_at = -1;
      automatic int disabled_at;
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      fresh_queue(live, 0, 0, 1, 1);
      fresh_queue(other, 0, 1, 1, 1);
      put_desc(live.q, live.head, 0, 64, 0);
      live.posted = 1;
      axil_write(qreg(live.q, EZ_QREG_DESC_TAIL), (live.head + 1) % 64);
      put_desc(other.q, other.head, delay, 64, 0);
      other.posted = 1;
      axil_write(qreg(other.q, EZ_QREG_DESC_TAIL), (other.head + 1) % 64);
      wait_cached(live.q);
      wait_cached(other.q);
      enc_run_cycles = 1500;
      start_batch_lookahead(run, batch);
      fork
        begin
          repeat (delay) @(posedge clk);
          axil_write(qreg(live.q, EZ_QREG_CFG), 32'h0000_0108);
        end
        begin
          repeat (2) @(posedge clk);
          send_packet(other.q, delay, 2);
        end
        while (head_at < 0 || write_at < 0 || cycle < head_at + 4 || cycle < write_at + 4) begin
          @(posedge clk);
          if (awvalid && awready && wvalid && wready && write_at < 0) write_at = cycle;
          if (sx_head_valid && sx_head_tid == 4'(other.q) && head_at < 0) head_at = cycle;
          if (dut.enc_replace && replace_at < 0) replace_at = cycle;
        end
      join
      disabled_at = write_at + 1;
      repeat (20) @(posedge clk);
      enc_run_cycles = 20;
      wait_all_done(run, 400);
      wait_all_done(batch, 400);
      wait_all_done(other, 400);
      check_cpl(batch.q, batch.cpl, EZ_ST_OK, 0, 0);
      check_cpl(other.q, other.cpl, EZ_ST_OK, delay, 0);
      seen[head_at+1-disabled_at] = 1;
      checks++;
      judge_stream_replace("queue 3's disable", run, batch, other.q, first, rewinds, head_at,
                           disabled_at, replace_at, head_at + 1 < disabled_at);
    end
    axil_write(qreg(live.q, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(other.q, EZ_QREG_CFG), 32'd0);
    if (checks == 0) fail("stream class after a disable: no case ran");
    else if (!seen.exists(-1) || !seen.exists(0) || !seen.exists(1))
      fail("stream class after a disable: the disable never met the first replacement cycle");
    else if (errors == errors_before)
      $display("stream class after a disable: cycles -1, 0 and +1 seen, batch from the disable");
  endtask

  // PURGE THEN ENABLE AGAIN
  // Batch stream-fed queue 5 has a descriptor posted and a packet at the
  // head of the stream beside a batch lookahead job. The host disables the
  // queue and enables it again as live with 0 to 4 idle cycles between the
  // two CFG writes. The head flag drops only a few cycles after the purge
  // starts, so the enable can meet a head that still names the queue. The
  // purged packet must neither make the queue eligible nor replace the
  // lookahead job, and the queue's job must run on its next packet. The
  // purged packet carries a tag that no job of the queue has.
  task automatic cfg_write_pair(input int q, input logic [31:0] first, input logic [31:0] second,
                                input int gap);
    @(negedge clk);
    awaddr  = qreg(q, EZ_QREG_CFG);
    wdata   = first;
    wstrb   = 4'hf;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (!(awready && wready)) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (gap) @(negedge clk);
    wdata   = second;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    while (!(awready && wready)) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (bvalid) @(negedge clk);
    repeat (2) @(posedge clk);
    bready <= 1'b0;
  endtask

  task automatic purge_enable_sweep();
    qos_queue_t run, batch, other;
    bit seen[int];
    int checks = 0;
    int errors_before = errors;
    run.q   = 9;
    batch.q = 8;
    other.q = 5;
    for (int gap = 0; gap < 5; gap++) begin
      automatic int first = enc_jobs.size();
      automatic int tags = sx_tags.size();
      automatic int rewinds = rd1_rewinds + rd3_rewinds;
      automatic int writes[$];
      automatic int disable_at = -1;
      automatic int offset = -1;
      automatic int replacements = 0;
      automatic bit done = 0;
      automatic int got[$];
      automatic int want[$] = '{run.q, batch.q, other.q};
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      fresh_queue(other, 0, 1, 1, 1);
      enc_run_cycles = 100000;
      start_batch_lookahead(run, batch);
      post_jobs(other, 1);
      send_packet(other.q, 1, 2);
      for (int t = 0; t < 100 && !(sx_head_valid && sx_head_tid == 4'(other.q)); t++)
        @(posedge clk);
      if (!(sx_head_valid && sx_head_tid == 4'(other.q)))
        fail("purge then enable: packet never at the head of the stream");
      repeat (20) @(posedge clk);

      // Disable and enable, and watch until the batch jobs are done
      fork
        begin
          cfg_write_pair(other.q, 32'h0000_010c, 32'h0000_0109, gap);
          repeat (40) @(posedge clk);
          enc_run_cycles = 20;
          wait_all_done(run, 400);
          wait_all_done(batch, 400);
          done = 1;
        end
        while (!done) begin
          @(posedge clk);
          if (awvalid && awready && wvalid && wready && writes.size() < 2) writes.push_back(cycle);
          if (dut.q_disable[other.q] && disable_at < 0) disable_at = cycle;
          if (dut.enc_replace) replacements++;
        end
      join
      if (writes.size() != 2 || disable_at < 0)
        fail($sformatf("purge then enable, gap %0d: %0d CFG writes and %s seen", gap,
                       writes.size(), disable_at < 0 ? "no disable" : "the disable"));
      else offset = writes[1] + 1 - disable_at;
      repeat (20) @(posedge clk);

      // The queue's next packet
      send_packet(other.q, 0, 2);
      wait_all_done(other, 400);
      check_cpl(run.q, run.cpl, EZ_ST_OK, 0, 0);
      check_cpl(batch.q, batch.cpl, EZ_ST_OK, 0, 0);
      check_cpl(other.q, other.cpl, EZ_ST_OK, 0, 0);
      expect_indices(batch.q, (batch.head + 1) % 64, (batch.head + 1) % 64, (batch.cpl + 1) % 32,
                     batch.cpl, "after the purge of queue 5");
      for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
      seen[offset] = 1;
      checks++;
      if (trace)
        $display("purge then enable, gap %0d: enabled %0d cycles after the disable, %0d %s",
                 gap, offset, replacements, "replacement cycles");
      if (replacements != 0 || rd1_rewinds + rd3_rewinds != rewinds)
        fail($sformatf("enable %0d cycles after the disable: %0d replacement cycles, %0d %s",
                       offset, replacements, rd1_rewinds + rd3_rewinds - rewinds,
                       "reads taken back"));
      if (got != want)
        fail($sformatf("enable %0d cycles after the disable: jobs of queues %p, expected %p",
                       offset, got, want));
      if (sx_tags.size() != tags + 1 || sx_tags[tags] != tag_of(other.q, 0))
        fail($sformatf("enable %0d cycles after the disable: %0d packets read, expected %s",
                       offset, sx_tags.size() - tags, "the queue's next one only"));
    end
    axil_write(qreg(other.q, EZ_QREG_CFG), 32'd0);
    if (checks == 0) fail("purge then enable: no case ran");
    else if (!seen.exists(2) || !seen.exists(3))
      fail("purge then enable: the enable never took effect 2 and 3 cycles after the disable");
    else if (errors == errors_before)
      $display("purge then enable: enabled 2 and 3 cycles after the disable, nothing replaced");
  endtask

  // BATCH STREAM PACKET AS LIVE
  // Live stream-fed queue 3 has a descriptor posted and no packet, so the
  // packet of batch stream-fed queue 5 competes as live. It replaces the
  // batch lookahead job, and its job is held as the live lookahead job for
  // 100 cycles before the engine asks. It must be handed over next, ahead of
  // the replaced job.
  task automatic stream_live_case();
    qos_queue_t run, batch, live, other;
    int errors_before = errors;
    int first = enc_jobs.size();
    int tags = sx_tags.size();
    int rewinds;
    int replacements = 0;
    bit done = 0;
    int got[$];
    int want[$];
    run.q   = 9;
    batch.q = 8;
    live.q  = 3;
    other.q = 5;
    fresh_queue(run, 0, 1, 1);
    fresh_queue(batch, 0, 1, 1);
    fresh_queue(live, 0, 0, 1, 1);
    fresh_queue(other, 0, 1, 1, 1);
    post_jobs(live, 1);
    post_jobs(other, 1);
    wait_cached(live.q);
    wait_cached(other.q);
    enc_run_cycles = 100000;
    start_batch_lookahead(run, batch);
    rewinds = rd1_rewinds + rd3_rewinds;
    fork
      begin
        send_packet(other.q, 0, 2);
        wait_lookahead(other.q);
        repeat (100) @(posedge clk);
        enc_run_cycles = 20;
        wait_all_done(run, 400);
        wait_all_done(other, 400);
        wait_all_done(batch, 400);
        done = 1;
      end
      while (!done) begin
        @(posedge clk);
        if (dut.enc_replace) replacements++;
      end
    join

    // The live queue's own packet after them
    send_packet(live.q, 0, 2);
    wait_all_done(live, 400);
    check_cpl(batch.q, batch.cpl, EZ_ST_OK, 0, 0);
    check_cpl(other.q, other.cpl, EZ_ST_OK, 0, 0);
    check_cpl(live.q, live.cpl, EZ_ST_OK, 0, 0);
    for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
    want = '{run.q, other.q, batch.q, live.q};
    if (got != want)
      fail($sformatf("batch stream packet as live: jobs of queues %p handed over, expected %p",
                     got, want));
    if (replacements == 0 || rd1_rewinds + rd3_rewinds != rewinds + 1)
      fail($sformatf("batch stream packet as live: %0d replacement cycles, %0d reads taken back",
                     replacements, rd1_rewinds + rd3_rewinds - rewinds));
    if (sx_tags.size() != tags + 2 || sx_tags[tags] != tag_of(other.q, 0) ||
        sx_tags[tags+1] != tag_of(live.q, 0))
      fail($sformatf("batch stream packet as live: %0d packets read, expected q5 0, q3 0",
                     sx_tags.size() - tags));
    axil_write(qreg(live.q, EZ_QREG_CFG), 32'd0);
    axil_write(qreg(other.q, EZ_QREG_CFG), 32'd0);
    if (errors == errors_before)
      $display("batch stream packet as live: replaces the lookahead job and is handed over next");
  endtask

  // TEST SEQUENCE
  logic [31:0] data;
  int jobs_before;
  int live_at;
  int writes_before;
  int rewinds_before;
  int tags_before;
  int cuts_before;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;
    enc_job_ready = 0;
    dec_job_ready = 0;
    enc_done_valid = 0;
    dec_done_valid = 0;
    wr1_done_valid = 0;
    wr1_done_err = 0;
    wr1_done_bytes = 0;
    wr2_done_valid = 0;
    wr2_done_err = 0;
    wr2_done_bytes = 0;
    s_axis_tvalid = 0;
    s_axis_tdata = 0;
    s_axis_tid = 0;
    s_axis_tlast = 0;
    for (int i = 0; i < MEM_BYTES; i++) mem[i] = 8'h00;

    repeat (4) @(posedge clk);
    if (awready || wready || arready || rd0_cmd_valid || enc_job_valid || s_axis_tready)
      fail("ready or valid during reset");
    aresetn <= 1'b1;
    @(posedge clk);

    // Reset values
    expect_reg(EZ_REG_ID, EZ_ID_VALUE, "ID");
    expect_reg(EZ_REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(qreg(3, EZ_QREG_CFG), 0, "CFG");
    expect_reg(qreg(3, EZ_QREG_STATUS), 0, "STATUS");
    expect_reg(12'h0fc, 0, "unmapped");

    fork
      run_engine();
      run_dec_front();
      run_dec_back();
    join_none

    // Two queues, three encode jobs and two decode jobs
    setup_queue(0, 0, 0, 0, 1, 3, 3);
    setup_queue(1, 1, 0, 0, 1, 3, 3);
    axil_write(EZ_REG_IRQ_ENABLE, 32'h0000_0003);
    put_desc(0, 0, 0, 300, 0);
    put_desc(0, 1, 1, 1024, 0);
    put_desc(0, 2, 2, 1500, 0);
    put_desc(1, 0, 0, 40, 0);
    put_desc(1, 1, 1, 40, 0);
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), 3);
    axil_write(qreg(1, EZ_QREG_DESC_TAIL), 2);
    wait_cpl_tail(0, 3, 200);
    wait_cpl_tail(1, 2, 200);

    if (enc_jobs.size() != 3) fail($sformatf("%0d encode jobs", enc_jobs.size()));
    if (dec_jobs.size() != 2) fail($sformatf("%0d decode jobs", dec_jobs.size()));
    foreach (enc_jobs[i]) begin
      if (enc_jobs[i][EZ_J_INDEX+:16] != i) fail("encode job out of order");
      if (enc_jobs[i][EZ_J_QUEUE+:4] != 0) fail("encode job queue");
      if (enc_jobs[i][EZ_D_USER_TAG+:32] != tag_of(0, i)) fail("encode job descriptor");
      if (enc_jobs[i][EZ_J_ABORT] || enc_jobs[i][EZ_J_STREAM]) fail("encode job flags");
    end
    foreach (dec_jobs[i]) begin
      if (dec_jobs[i][EZ_J_INDEX+:16] != i || dec_jobs[i][EZ_J_QUEUE+:4] != 1) fail("decode job");
    end
    if (rd1_log.size() != 3 || rd2_log.size() != 2) fail("prefetch command count");
    foreach (rd1_log[i]) begin
      if (rd1_log[i].addr != 40'h40_0000 + 40'(i) * 40'h100 || rd1_log[i].len != 64 + i)
        fail("rd1 command");
    end
    if (wr1_log.size() != 3 || wr2_log.size() != 2) fail("write command count");
    for (int i = 0; i < 3; i++) check_cpl(0, i, EZ_ST_OK, i, 0);
    for (int i = 0; i < 2; i++) check_cpl(1, i, EZ_ST_OK, i, 1);
    expect_reg(qreg(0, EZ_QREG_DESC_HEAD), 3, "q0 DESC_HEAD");
    if (!irq) fail("irq not raised");
    expect_reg(EZ_REG_IRQ_STATUS, 32'h0000_0003, "IRQ_STATUS after jobs");
    axil_write(EZ_REG_IRQ_STATUS, 32'h0000_0003);
    repeat (2) @(posedge clk);
    if (irq) fail("irq not cleared");

    // Ring wrap with a four-entry completion ring drained by the host
    axil_write(qreg(0, EZ_QREG_CPL_HEAD), 3);
    for (int n = 3; n < 14; n++) begin
      put_desc(0, n % 8, n, 200, 0);
      axil_write(qreg(0, EZ_QREG_DESC_TAIL), (n + 1) % 8);
      wait_cpl_tail(0, (n + 1) % 8, 200);
      check_cpl(0, n % 8, EZ_ST_OK, n, 0);
      if (n < 12) axil_write(qreg(0, EZ_QREG_CPL_HEAD), (n + 1) % 8);
    end
    expect_reg(qreg(0, EZ_QREG_DESC_HEAD), 14 % 8, "q0 DESC_HEAD after wrap");

    // Completion ring nearly full: two unread, seven posted, five fit
    for (int n = 14; n < 21; n++) put_desc(0, n % 8, n, 100, 0);
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), 21 % 8);
    wait_cpl_tail(0, 19 % 8, 200);
    repeat (400) @(posedge clk);
    expect_reg(qreg(0, EZ_QREG_CPL_TAIL), 19 % 8, "q0 CPL_TAIL while full");
    axil_write(qreg(0, EZ_QREG_CPL_HEAD), 14 % 8);
    wait_cpl_tail(0, 21 % 8, 200);
    for (int n = 14; n < 21; n++) check_cpl(0, n % 8, EZ_ST_OK, n, 0);
    axil_write(qreg(0, EZ_QREG_CPL_HEAD), 21 % 8);

    // Descriptor error
    put_desc(1, 2, 2, 40, 1);
    put_desc(1, 3, 3, 40, 0);
    axil_write(qreg(1, EZ_QREG_DESC_TAIL), 4);
    wait_cpl_tail(1, 4, 200);
    check_cpl(1, 2, EZ_ST_DESC_ERR, 2, 1);
    check_cpl(1, 3, EZ_ST_OK, 3, 1);
    if (dec_jobs.size() != 3) fail("descriptor error job was run");
    expect_reg(qreg(1, EZ_QREG_ERR), {18'd0, EZ_ST_DESC_ERR}, "q1 ERR");

    // Abort of a queue with a running and a lookahead job. The lookahead job's
    // input was fetched at its pick, and the abort takes it back and ends the
    // job without a hand-over.
    enc_run_cycles = 2000;
    jobs_before = enc_jobs.size();
    rewinds_before = rd1_rewinds;
    setup_queue(2, 0, 1, 0, 2, 4, 4);
    for (int n = 0; n < 4; n++) put_desc(2, n, n, 64, 0);
    axil_write(qreg(2, EZ_QREG_DESC_TAIL), 4);
    repeat (300) @(posedge clk);
    axil_read(qreg(2, EZ_QREG_STATUS), data);
    if (data[3:0] != 4'b1111) fail($sformatf("q2 STATUS %h before abort", data));
    axil_write(qreg(2, EZ_QREG_CFG), 32'h8000_0000);
    wait_cpl_tail(2, 2, 200);
    check_cpl(2, 0, EZ_ST_ABORTED, 0, 0);
    check_cpl(2, 1, EZ_ST_ABORTED, 1, 0);
    if (enc_aborts != 1) fail($sformatf("%0d encode abort pulses", enc_aborts));
    if (enc_jobs.size() != jobs_before + 1) fail("aborted lookahead job handed over");
    if (rd1_rewinds != rewinds_before + 1) fail("aborted lookahead job's input not taken back");
    expect_reg(qreg(2, EZ_QREG_DESC_HEAD), 2, "q2 DESC_HEAD after abort");
    expect_reg(qreg(2, EZ_QREG_STATUS), 0, "q2 STATUS after abort");
    enc_run_cycles = 20;
    axil_write(qreg(2, EZ_QREG_CFG), 32'h0000_0005);
    wait_cpl_tail(2, 4, 200);
    check_cpl(2, 2, EZ_ST_OK, 2, 0);
    check_cpl(2, 3, EZ_ST_OK, 3, 0);

    // Decode abort: the running job ends through an abort pulse and the
    // lookahead job, not yet offered, is dropped with its input taken back.
    dec_run_cycles = 2000;
    setup_queue(6, 1, 0, 0, 1, 4, 4);
    for (int n = 0; n < 4; n++) put_desc(6, n, n, 64, 0);
    axil_write(qreg(6, EZ_QREG_DESC_TAIL), 4);
    repeat (300) @(posedge clk);
    axil_read(qreg(6, EZ_QREG_STATUS), data);
    if (data[3:0] != 4'b1111) fail($sformatf("q6 STATUS %h before abort", data));
    // The lookahead job may still be replaced until the decoder asks, so it is
    // not offered before.
    if (dec_job_valid) fail("decode lookahead job offered before the decoder asked");
    begin
      automatic int pulses = dec_aborts;
      automatic int first = dec_jobs.size();
      automatic int rewinds = rd2_rewinds;
      axil_write(qreg(6, EZ_QREG_CFG), 32'h8000_0000);
      wait_cpl_tail(6, 2, 200);
      check_cpl(6, 0, EZ_ST_ABORTED, 0, 1);
      check_cpl(6, 1, EZ_ST_ABORTED, 1, 1);
      if (dec_aborts - pulses != 1) fail($sformatf("%0d decode abort pulses", dec_aborts - pulses));
      if (dec_jobs.size() != first) fail("aborted decode lookahead job handed over");
      if (rd2_rewinds != rewinds + 1) fail("aborted decode lookahead job's input not taken back");
    end
    expect_reg(qreg(6, EZ_QREG_DESC_HEAD), 2, "q6 DESC_HEAD after abort");
    expect_reg(qreg(6, EZ_QREG_STATUS), 0, "q6 STATUS after abort");
    dec_run_cycles = 20;
    axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0103);
    wait_cpl_tail(6, 4, 200);
    check_cpl(6, 2, EZ_ST_OK, 2, 1);
    check_cpl(6, 3, EZ_ST_OK, 3, 1);
    axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0000);

    // Stream-fed queues: packets A0 B0 A1 on s_axis, a DRAM-fed queue beside them
    setup_queue(4, 0, 0, 1, 1, 3, 3);
    setup_queue(5, 0, 1, 1, 1, 3, 3);
    for (int n = 0; n < 2; n++) put_desc(4, n, n, 64, 0);
    put_desc(5, 0, 0, 64, 0);
    put_desc(0, 21 % 8, 21, 64, 0);
    axil_write(qreg(4, EZ_QREG_DESC_TAIL), 2);
    axil_write(qreg(5, EZ_QREG_DESC_TAIL), 1);
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), 22 % 8);
    send_packet(4, 0, 5);
    send_packet(5, 0, 3);
    send_packet(4, 1, 1);
    wait_cpl_tail(4, 2, 200);
    wait_cpl_tail(5, 1, 200);
    wait_cpl_tail(0, 22 % 8, 200);
    check_cpl(4, 0, EZ_ST_OK, 0, 0);
    check_cpl(4, 1, EZ_ST_OK, 1, 0);
    check_cpl(5, 0, EZ_ST_OK, 0, 0);
    check_cpl(0, 21 % 8, EZ_ST_OK, 21, 0);
    if (sx_tags.size() != 3) fail($sformatf("%0d packets read", sx_tags.size()));
    foreach (enc_jobs[i]) begin
      if (enc_jobs[i][EZ_J_STREAM] != (enc_jobs[i][EZ_J_QUEUE+:4] >= 4))
        fail("stream flag of a job");
    end

    // Port filter: beats of a disabled queue are dropped and counted
    send_packet(6, 0, 3);
    repeat (4) @(posedge clk);
    expect_reg(qreg(6, EZ_QREG_DROP_COUNT), 3, "q6 DROP_COUNT");
    axil_write(qreg(6, EZ_QREG_DROP_COUNT), 0);
    expect_reg(qreg(6, EZ_QREG_DROP_COUNT), 0, "q6 DROP_COUNT cleared");

    // Purge: buffered packets of a disabled queue go, the next queue's packet stays
    send_packet(5, 1, 4);
    send_packet(5, 2, 2);
    send_packet(4, 2, 2);
    repeat (20) @(posedge clk);
    axil_write(qreg(5, EZ_QREG_CFG), 32'h0000_0000);
    put_desc(4, 2, 2, 64, 0);
    axil_write(qreg(4, EZ_QREG_DESC_TAIL), 3);
    wait_cpl_tail(4, 3, 200);
    check_cpl(4, 2, EZ_ST_OK, 2, 0);
    if (sx_tags.size() != 4 || sx_tags[$] != tag_of(4, 2)) fail("purge kept the wrong packets");

    // Re-enable after the purge: a new packet for queue 5 runs
    axil_write(qreg(5, EZ_QREG_CFG), 32'h0000_000d);
    put_desc(5, 1, 3, 64, 0);
    axil_write(qreg(5, EZ_QREG_DESC_TAIL), 2);
    send_packet(5, 3, 2);
    wait_cpl_tail(5, 2, 200);
    check_cpl(5, 1, EZ_ST_OK, 3, 0);

    // Every out-of-range field on the encode queue, then a good one
    axil_write(qreg(0, EZ_QREG_CPL_HEAD), 22 % 8);
    for (int k = 1; k <= 7; k++) put_desc(0, (21 + k) % 8, 21 + k, 64, k);
    jobs_before = enc_jobs.size();
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), (21 + 7 + 1) % 8);
    wait_cpl_tail(0, (21 + 7 + 1) % 8, 300);
    for (int k = 1; k <= 7; k++) check_cpl(0, (21 + k) % 8, EZ_ST_DESC_ERR, 21 + k, 0);
    axil_write(qreg(0, EZ_QREG_CPL_HEAD), (21 + 7 + 1) % 8);
    put_desc(0, (21 + 8) % 8, 21 + 8, 64, 0);
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), (21 + 8 + 1) % 8);
    wait_cpl_tail(0, (21 + 8 + 1) % 8, 300);
    check_cpl(0, (21 + 8) % 8, EZ_ST_OK, 21 + 8, 0);
    if (enc_jobs.size() != jobs_before + 1) fail("a descriptor error job was run");

    // Register access: read-back, byte strobes, ring registers locked while enabled
    axil_write(qreg(7, EZ_QREG_DESC_BASE_LO), 32'h1234_567f);
    axil_write(qreg(7, EZ_QREG_DESC_BASE_HI), 32'hffff_ffab);
    axil_write(qreg(7, EZ_QREG_DESC_SIZE), 32'h0000_000c);
    axil_write(qreg(7, EZ_QREG_CPL_BASE_LO), 32'h89ab_cdef);
    axil_write(qreg(7, EZ_QREG_CPL_BASE_HI), 32'h0000_00cd);
    axil_write(qreg(7, EZ_QREG_CPL_SIZE), 32'h0000_0005);
    axil_write(qreg(7, EZ_QREG_CPL_HEAD), 32'h0001_0003);
    axil_write_strb(qreg(7, EZ_QREG_DESC_TAIL), 32'hffff_0201, 4'b0010);
    expect_reg(qreg(7, EZ_QREG_DESC_BASE_LO), 32'h1234_5670, "DESC_BASE_LO");
    expect_reg(qreg(7, EZ_QREG_DESC_BASE_HI), 32'h0000_00ab, "DESC_BASE_HI");
    expect_reg(qreg(7, EZ_QREG_DESC_SIZE), 32'h0000_000c, "DESC_SIZE");
    expect_reg(qreg(7, EZ_QREG_CPL_BASE_LO), 32'h89ab_cde0, "CPL_BASE_LO");
    expect_reg(qreg(7, EZ_QREG_CPL_BASE_HI), 32'h0000_00cd, "CPL_BASE_HI");
    expect_reg(qreg(7, EZ_QREG_CPL_SIZE), 32'h0000_0005, "CPL_SIZE");
    expect_reg(qreg(7, EZ_QREG_CPL_HEAD), 32'h0000_0003, "CPL_HEAD");
    expect_reg(qreg(7, EZ_QREG_DESC_TAIL), 32'h0000_0200, "DESC_TAIL byte strobe");
    expect_reg(qreg(7, 6'h38), 32'd0, "unmapped queue offset");
    axil_write(qreg(7, EZ_QREG_DESC_TAIL), 32'h0);
    axil_write(qreg(7, EZ_QREG_CFG), 32'h8000_0a0e);
    expect_reg(qreg(7, EZ_QREG_CFG), 32'h0000_0a0e, "CFG with abort");
    axil_write(qreg(7, EZ_QREG_CFG), 32'h0000_0a0f);
    axil_write(qreg(7, EZ_QREG_DESC_BASE_LO), 32'h0);
    axil_write(qreg(7, EZ_QREG_CPL_SIZE), 32'h1);
    axil_write(qreg(7, EZ_QREG_CFG), 32'h0000_0301);
    expect_reg(qreg(7, EZ_QREG_DESC_BASE_LO), 32'h1234_5670, "DESC_BASE_LO locked");
    expect_reg(qreg(7, EZ_QREG_CPL_SIZE), 32'h0000_0005, "CPL_SIZE locked");
    expect_reg(qreg(7, EZ_QREG_CFG), 32'h0000_030f, "CFG class bits locked, weight written");
    expect_reg(qreg(7, EZ_QREG_DESC_HEAD), 32'h0, "DESC_HEAD");
    axil_write(qreg(7, EZ_QREG_DESC_HEAD), 32'h5);
    expect_reg(qreg(7, EZ_QREG_DESC_HEAD), 32'h0, "DESC_HEAD is read-only");
    axil_write(qreg(7, EZ_QREG_CFG), 32'h0);
    expect_reg(EZ_REG_IRQ_ENABLE, 32'h0000_0003, "IRQ_ENABLE");
    axil_write(EZ_REG_ID, 32'h0);
    expect_reg(EZ_REG_ID, EZ_ID_VALUE, "ID is read-only");

    // Weighted round robin between batch queues, then a live job
    enc_run_cycles = 150;
    setup_queue(8, 0, 1, 0, 2, 4, 4);
    setup_queue(9, 0, 1, 0, 1, 4, 4);
    setup_queue(10, 0, 0, 0, 0, 4, 4);
    for (int n = 0; n < 6; n++) put_desc(8, n, n, 64, 0);
    for (int n = 0; n < 4; n++) put_desc(9, n, n, 64, 0);
    put_desc(10, 0, 0, 64, 0);
    jobs_before = enc_jobs.size();
    axil_write(qreg(8, EZ_QREG_DESC_TAIL), 6);
    axil_write(qreg(9, EZ_QREG_DESC_TAIL), 4);
    while (enc_jobs.size() < jobs_before + 4) @(posedge clk);
    live_at = enc_jobs.size();
    axil_write(qreg(10, EZ_QREG_DESC_TAIL), 1);
    wait_cpl_tail(8, 6, 400);
    wait_cpl_tail(9, 4, 400);
    wait_cpl_tail(10, 1, 400);
    begin
      // Weight 2 against weight 1, a replaced batch pick keeps its place in the turn
      automatic int batch_order[10] = '{8, 8, 9, 8, 8, 9, 8, 8, 9, 9};
      automatic int k = 0;
      automatic int live_pos = -1;
      for (int i = jobs_before; i < enc_jobs.size(); i++) begin
        automatic int q = enc_jobs[i][EZ_J_QUEUE+:4];
        if (q == 10) begin
          live_pos = i;
        end else begin
          if (k < 10 && q != batch_order[k])
            fail($sformatf("batch job %0d from queue %0d, expected %0d", k, q, batch_order[k]));
          k++;
        end
      end
      // The live job waits for the running job only
      if (live_pos < 0 || live_pos > live_at)
        fail($sformatf("live job at %0d, posted when %0d jobs had started", live_pos, live_at));
    end
    enc_run_cycles = 20;

    // Bus errors: a descriptor read error and a write error of a job
    setup_queue(11, 0, 0, 0, 0, 3, 3);
    put_desc(11, 0, 0, 64, 0);
    put_desc(11, 1, 1, 64, 0);
    rd0_err_addr = desc_ring(11);
    wr_err_tag   = tag_of(11, 1);
    jobs_before  = enc_jobs.size();
    axil_write(qreg(11, EZ_QREG_DESC_TAIL), 2);
    wait_cpl_tail(11, 2, 200);
    check_cpl(11, 0, EZ_ST_BUS_ERR, 0, 0);
    check_cpl(11, 1, EZ_ST_BUS_ERR, 1, 0);
    if (enc_jobs.size() != jobs_before + 1) fail("job with a descriptor read error was run");
    expect_reg(qreg(11, EZ_QREG_ERR), {18'd0, EZ_ST_BUS_ERR}, "q11 ERR");
    axil_read(EZ_REG_IRQ_STATUS, data);
    if (data[16+11] !== 1'b1) fail("failure interrupt bit not set");
    rd0_err_addr = 40'hff_ffff_ffff;

    // Stream-sink decode queue issues no record write command
    setup_queue(12, 1, 0, 1, 0, 3, 3);
    put_desc(12, 0, 0, 40, 0);
    writes_before = wr2_log.size();
    axil_write(qreg(12, EZ_QREG_DESC_TAIL), 1);
    wait_cpl_tail(12, 1, 200);
    check_cpl(12, 0, EZ_ST_OK, 0, 1);
    if (wr2_log.size() != writes_before) fail("write command for a stream-sink decode job");
    if (!dec_jobs[$][EZ_J_STREAM]) fail("decode job stream flag");

    // Abort of a stream queue whose lookahead job owns the next packet
    enc_run_cycles = 1500;
    for (int n = 3; n < 5; n++) put_desc(4, n, n, 64, 0);
    axil_write(qreg(4, EZ_QREG_DESC_TAIL), 5);
    send_packet(4, 3, 3);
    send_packet(4, 4, 2);
    send_packet(4, 5, 2);
    repeat (300) @(posedge clk);
    axil_read(qreg(4, EZ_QREG_STATUS), data);
    if (data[3:2] != 2'b11) fail($sformatf("q4 STATUS %h before abort", data));
    tags_before = sx_tags.size();
    axil_write(qreg(4, EZ_QREG_CFG), 32'h8000_0000);
    wait_cpl_tail(4, 5, 200);
    check_cpl(4, 3, EZ_ST_ABORTED, 3, 0);
    check_cpl(4, 4, EZ_ST_ABORTED, 4, 0);
    if (sx_tags.size() != tags_before + 1 || sx_tags[$] != tag_of(4, 4))
      fail("aborted lookahead job did not drain its own packet");
    if (!enc_jobs[$][EZ_J_ABORT]) fail("stream lookahead job not handed over as aborted");
    enc_run_cycles = 20;
    put_desc(5, 2, 4, 64, 0);
    axil_write(qreg(5, EZ_QREG_DESC_TAIL), 3);
    send_packet(5, 4, 2);
    wait_cpl_tail(5, 3, 200);
    check_cpl(5, 2, EZ_ST_OK, 4, 0);
    if (sx_tags[$] != tag_of(5, 4)) fail("packet after a purge went to the wrong job");

    // Queue disabled in the middle of its packet: the engine sees a cut
    put_desc(5, 3, 5, 64, 0);
    axil_write(qreg(5, EZ_QREG_DESC_TAIL), 4);
    send_beats(5, 5, 0, 2, 0);
    repeat (100) @(posedge clk);
    cuts_before = sx_cuts;
    axil_write(qreg(5, EZ_QREG_CFG), 32'h0000_000c);
    send_beats(5, 5, 2, 4, 1);
    wait_cpl_tail(5, 4, 200);
    if (sx_cuts != cuts_before + 1) fail("no cut marker after a disable inside a packet");
    expect_reg(qreg(5, EZ_QREG_DROP_COUNT), 2, "q5 DROP_COUNT after the cut");

    // A stream-fed descriptor error leaves the packet to the next job
    axil_write(qreg(5, EZ_QREG_CFG), 32'h0000_000d);
    put_desc(5, 4, 6, 64, 1);
    put_desc(5, 5, 7, 64, 0);
    send_packet(5, 7, 2);
    axil_write(qreg(5, EZ_QREG_DESC_TAIL), 6);
    wait_cpl_tail(5, 6, 200);
    check_cpl(5, 4, EZ_ST_DESC_ERR, 6, 0);
    check_cpl(5, 5, EZ_ST_OK, 7, 0);

    // Quick re-enable while the lookahead job owns the head packet: that job
    // drains its packet and the packets sent after the enable all run
    axil_write(qreg(4, EZ_QREG_CPL_HEAD), 5);
    axil_write(qreg(4, EZ_QREG_CFG), 32'h0000_0009);
    enc_run_cycles = 1500;
    put_desc(11, 2, 2, 64, 0);
    jobs_before = enc_jobs.size();
    axil_write(qreg(11, EZ_QREG_DESC_TAIL), 3);
    while (enc_jobs.size() < jobs_before + 1) @(posedge clk);
    put_desc(4, 5, 5, 64, 0);
    axil_write(qreg(4, EZ_QREG_DESC_TAIL), 6);
    send_packet(4, 5, 2);
    repeat (100) @(posedge clk);
    axil_read(qreg(4, EZ_QREG_STATUS), data);
    if (!data[3]) fail($sformatf("q4 STATUS %h without the lookahead job", data));
    tags_before = sx_tags.size();
    axil_write(qreg(4, EZ_QREG_CFG), 32'h0000_0008);
    axil_write(qreg(4, EZ_QREG_CFG), 32'h0000_0009);
    for (int n = 6; n < 9; n++) put_desc(4, n % 8, n, 64, 0);
    axil_write(qreg(4, EZ_QREG_DESC_TAIL), 1);
    for (int n = 6; n < 9; n++) send_packet(4, n, 3);
    repeat (20) @(posedge clk);
    enc_run_cycles = 20;
    wait_cpl_tail(11, 3, 300);
    wait_cpl_tail(4, 1, 300);
    check_cpl(11, 2, EZ_ST_OK, 2, 0);
    for (int n = 6; n < 9; n++) check_cpl(4, n % 8, EZ_ST_OK, n, 0);
    if (sx_tags.size() != tags_before + 4 || sx_tags[tags_before] != tag_of(4, 5))
      fail("lookahead job of the re-enabled queue did not drain its own packet");
    axil_write(qreg(4, EZ_QREG_CFG), 32'h0000_0008);

    // A live job replaces a batch lookahead job whose input was fetched at its
    // pick, the read client takes that input back, and the job reads it again
    // when it is picked again
    enc_run_cycles = 500;
    rewinds_before = rd1_rewinds;
    setup_queue(13, 0, 0, 0, 0, 3, 3);
    setup_queue(14, 0, 1, 0, 4, 3, 3);
    for (int n = 0; n < 3; n++) put_desc(14, n, n, 64, 0);
    put_desc(13, 0, 0, 64, 0);
    jobs_before = enc_jobs.size();
    axil_write(qreg(14, EZ_QREG_DESC_TAIL), 3);
    while (enc_jobs.size() < jobs_before + 1) @(posedge clk);
    repeat (250) @(posedge clk);
    expect_reg(qreg(14, EZ_QREG_STATUS), 32'h0000_000f, "q14 STATUS with a lookahead job");
    axil_write(qreg(13, EZ_QREG_DESC_TAIL), 1);
    repeat (20) @(posedge clk);
    expect_reg(qreg(14, EZ_QREG_DESC_HEAD), 1, "q14 DESC_HEAD after the replacement");
    wait_cpl_tail(14, 3, 400);
    wait_cpl_tail(13, 1, 400);
    for (int n = 0; n < 3; n++) check_cpl(14, n, EZ_ST_OK, n, 0);
    check_cpl(13, 0, EZ_ST_OK, 0, 0);
    if (enc_jobs.size() != jobs_before + 4) fail("replaced job ran twice or not at all");
    else begin
      if (enc_jobs[jobs_before+1][EZ_J_QUEUE+:4] != 13)
        fail("live job did not follow the running job");
      if (enc_jobs[jobs_before+2][EZ_J_QUEUE+:4] != 14 || enc_jobs[jobs_before+2][EZ_J_INDEX+:16] != 1)
        fail("replaced job did not run after the live job");
    end
    writes_before = 0;
    foreach (rd1_log[i])
    if (rd1_log[i].addr == 40'h40_0000 + 40'd14 * 40'h1_0000 + 40'h100) writes_before++;
    if (writes_before != 2) fail($sformatf("replaced job input fetched %0d times", writes_before));
    if (rd1_rewinds != rewinds_before + 1)
      fail($sformatf("%0d input rewinds for one replacement", rd1_rewinds - rewinds_before));
    enc_run_cycles = 20;

    // Random traffic: posts, descriptor errors and aborts on four queues
    random_phase(120);

    // Status registers while a job runs
    enc_run_cycles = 600;
    put_desc(0, 30 % 8, 30, 64, 0);
    axil_write(qreg(0, EZ_QREG_DESC_TAIL), 31 % 8);
    repeat (200) @(posedge clk);
    expect_reg(EZ_REG_ENC_STATUS, 32'h0000_0001, "ENC_STATUS");
    expect_reg(qreg(0, EZ_QREG_STATUS), 32'h0000_0005, "q0 STATUS while running");
    wait_cpl_tail(0, 31 % 8, 200);
    enc_run_cycles = 20;

    // Quality of service on clean queues
    for (int q = 0; q < 16; q++) axil_write(qreg(q, EZ_QREG_CFG), 32'd0);
    repeat (100) @(posedge clk);

    // Weighted round robin: three rounds of weights 3, 0 and 2 are exact
    begin
      automatic qos_queue_t r[3];
      automatic int queues[$] = '{2, 7, 12};
      automatic int weights[$] = '{3, 0, 2};
      automatic int posts[3] = '{12, 5, 9};
      automatic int got[$], want[$];
      enc_run_cycles = 100;
      enc_hold = 1'b1;
      foreach (r[k]) begin
        r[k].q = queues[k];
        fresh_queue(r[k], 0, 1, weights[k]);
      end
      jobs_before = enc_jobs.size();
      foreach (r[k]) post_jobs(r[k], posts[k]);
      repeat (200) @(posedge clk);
      enc_hold = 1'b0;
      foreach (r[k]) wait_all_done(r[k], 400);
      enc_order(jobs_before, queues, got);
      if (got.size() != 26) fail($sformatf("%0d weighted jobs", got.size()));
      else wrr_expect(queues, weights, got[0], 18, want);
      compare_order("three weighted rounds", got, want);
    end

    // A weight written during the queue's turn takes effect at its next turn
    begin
      automatic qos_queue_t r[2];
      automatic int queues[$] = '{2, 7};
      automatic int got[$], want[$];
      automatic int marker;
      foreach (r[k]) begin
        r[k].q = queues[k];
        fresh_queue(r[k], 0, 1, 2 - k);
      end
      jobs_before = enc_jobs.size();
      foreach (r[k]) post_jobs(r[k], 14);
      // the first job of a turn of queue 2
      do begin
        marker = enc_jobs.size();
        while (enc_jobs.size() == marker) @(posedge clk);
      end while (marker == jobs_before || enc_jobs[marker][EZ_J_QUEUE+:4] != 2 ||
                 enc_jobs[marker-1][EZ_J_QUEUE+:4] != 7);
      repeat (60) @(posedge clk);
      axil_write(qreg(2, EZ_QREG_CFG), 32'h0000_0405);
      axil_write(qreg(7, EZ_QREG_CFG), 32'h0000_0205);
      foreach (r[k]) wait_all_done(r[k], 600);
      enc_order(marker, queues, got);
      want = '{2, 2, 7, 7, 2, 2, 2, 2, 7, 7, 2, 2, 2, 2, 7, 7};
      compare_order("weights written during a turn", got, want);
    end

    // A queue that stops being eligible loses the rest of its turn
    begin
      automatic qos_queue_t r[2];
      automatic int queues[$] = '{2, 7};
      automatic int got[$], want[$];
      foreach (r[k]) begin
        r[k].q = queues[k];
        fresh_queue(r[k], 0, 1, (k == 0) ? 3 : 1);
      end
      jobs_before = enc_jobs.size();
      post_jobs(r[0], 1);
      wait_all_done(r[0], 200);
      post_jobs(r[1], 4);
      post_jobs(r[0], 4);
      foreach (r[k]) wait_all_done(r[k], 400);
      enc_order(jobs_before, queues, got);
      want = '{2, 7, 2, 2, 2, 7, 2, 7, 7};
      compare_order("turn ended by an empty ring", got, want);
    end

    // Live queues alternate whatever their weights and all go before the batch
    // queue, whose lookahead job was fetched before they were enabled and is
    // replaced
    begin
      automatic qos_queue_t r[3];
      automatic int queues[$] = '{2, 7, 12};
      automatic int got[$], want[$];
      automatic int leading = 0;
      enc_run_cycles = 300;
      foreach (r[k]) r[k].q = queues[k];
      fresh_queue(r[2], 0, 1, 1);
      jobs_before = enc_jobs.size();
      post_jobs(r[2], 6);
      while (enc_jobs.size() == jobs_before) @(posedge clk);
      jobs_before = enc_jobs.size();
      repeat (150) @(posedge clk);
      fresh_queue(r[0], 0, 0, 3);
      fresh_queue(r[1], 0, 0, 1);
      post_jobs(r[0], 3);
      post_jobs(r[1], 3);
      foreach (r[k]) wait_all_done(r[k], 800);
      enc_order(jobs_before, queues, got);
      while (got.size() != 0 && got[0] == 12) begin
        void'(got.pop_front());
        leading++;
      end
      if (leading != 0) fail($sformatf("%0d batch jobs went before the live jobs", leading));
      if (got.size() != 0) begin
        automatic int other = (got[0] == 2) ? 7 : 2;
        want = '{got[0], other, got[0], other, got[0], other, 12, 12, 12, 12, 12};
      end
      compare_order("live round robin", got, want);
    end
    enc_run_cycles = 20;

    // Decode: a batch job picked while a live queue is enabled overlaps the
    // drain of the job before, and a live job replaces it after its fetch
    begin
      automatic qos_queue_t live, batch;
      automatic int overlaps;
      automatic int first_job;
      automatic int first_fetch = rd2_log.size();
      automatic int fetches = 0;
      automatic int rewinds = rd2_rewinds;
      dec_run_cycles = 200;
      live.q = 3;
      batch.q = 15;
      fresh_queue(live, 1, 0, 1);
      fresh_queue(batch, 1, 1, 1);
      overlaps = dec_overlaps;
      post_jobs(batch, 4);
      wait_all_done(batch, 400);
      if (dec_overlaps - overlaps != 3)
        fail($sformatf("%0d of 3 batch jobs overlapped the drain", dec_overlaps - overlaps));
      else $display("batch decode jobs beside a live queue: 3 of 3 taken while the job before drained");

      dec_run_cycles = 600;
      first_job = dec_jobs.size();
      post_jobs(batch, 3);
      while (dec_jobs.size() == first_job) @(posedge clk);
      repeat (300) @(posedge clk);
      expect_reg(qreg(15, EZ_QREG_STATUS), 32'h0000_000f, "q15 STATUS with a lookahead job");
      post_jobs(live, 1);
      repeat (20) @(posedge clk);
      expect_reg(qreg(15, EZ_QREG_DESC_HEAD), (batch.head + 5) % 64,
                 "q15 DESC_HEAD after the replacement");
      wait_all_done(batch, 600);
      wait_all_done(live, 600);
      if (dec_jobs.size() != first_job + 4) begin
        fail("replaced decode job ran twice or not at all");
      end else begin
        if (dec_jobs[first_job+1][EZ_J_QUEUE+:4] != 3)
          fail("live decode job did not follow the running job");
        if (dec_jobs[first_job+2][EZ_J_QUEUE+:4] != 15 ||
            dec_jobs[first_job+2][EZ_J_INDEX+:16] != (batch.head + 5) % 64)
          fail("replaced decode job did not run after the live job");
      end
      for (int i = first_fetch; i < rd2_log.size(); i++) begin
        if (rd2_log[i].addr == 40'h40_0000 + 40'd15 * 40'h1_0000 + 40'h500) fetches++;
      end
      if (fetches != 2) fail($sformatf("replaced decode job input fetched %0d times", fetches));
      if (rd2_rewinds != rewinds + 1)
        fail($sformatf("%0d decode input rewinds for one replacement", rd2_rewinds - rewinds));
      dec_run_cycles = 20;
    end

    // DEFERRED JOBS AROUND ABORTS, REPLACEMENTS AND WEIGHTS
    for (int q = 0; q < 16; q++) axil_write(qreg(q, EZ_QREG_CFG), 32'd0);
    repeat (100) @(posedge clk);

    // An aborted batch lookahead job with a long input has its reads taken
    // back, completes ABORTED without a hand-over, and a live job posted after
    // the abort finds the lookahead free
    begin
      automatic qos_queue_t live, run, batch;
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds;
      live.q  = 1;
      run.q   = 9;
      batch.q = 8;
      enc_run_cycles = 400;
      fresh_queue(live, 0, 0, 1);
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      post_jobs(run, 1);
      while (enc_jobs.size() == first) @(posedge clk);
      put_desc(8, batch.head, 0, 64, 0);
      set_in_len(8, batch.head, 32'h40_0000);
      batch.posted = 1;
      axil_write(qreg(8, EZ_QREG_DESC_TAIL), (batch.head + 1) % 64);
      wait_lookahead(8);
      axil_write(qreg(8, EZ_QREG_CFG), 32'h8000_0000);
      repeat (10) @(posedge clk);
      expect_reg(qreg(8, EZ_QREG_STATUS), 32'h0000_0000, "q8 STATUS after the abort");
      post_jobs(live, 1);
      wait_all_done(batch, 200);
      wait_all_done(live, 200);
      wait_all_done(run, 200);
      check_cpl(8, batch.cpl, EZ_ST_ABORTED, 0, 0);
      check_cpl(1, live.cpl, EZ_ST_OK, 0, 0);
      check_cpl(9, run.cpl, EZ_ST_OK, 0, 0);
      expect_reg(qreg(8, EZ_QREG_DESC_HEAD), (batch.head + 1) % 64, "q8 DESC_HEAD after the abort");
      if (enc_jobs.size() != first + 2 || enc_jobs[first+1][EZ_J_QUEUE+:4] != 1)
        fail("aborted encode lookahead job was handed over or the live job did not follow");
      if (rd1_rewinds != rewinds + 1) fail("aborted lookahead job's long input not taken back");
      enc_run_cycles = 20;

      // Decode, with no live job: the engine asks and finds nothing
      live.q  = 3;
      run.q   = 14;
      batch.q = 15;
      first   = dec_jobs.size();
      rewinds = rd2_rewinds;
      dec_run_cycles = 400;
      fresh_queue(live, 1, 0, 1);
      fresh_queue(run, 1, 1, 1);
      fresh_queue(batch, 1, 1, 1);
      post_jobs(run, 1);
      while (dec_jobs.size() == first) @(posedge clk);
      put_desc(15, batch.head, 0, 64, 0);
      set_in_len(15, batch.head, 32'h40_0000);
      batch.posted = 1;
      axil_write(qreg(15, EZ_QREG_DESC_TAIL), (batch.head + 1) % 64);
      wait_lookahead(15);
      axil_write(qreg(15, EZ_QREG_CFG), 32'h8000_0000);
      wait_all_done(batch, 200);
      wait_all_done(run, 200);
      check_cpl(15, batch.cpl, EZ_ST_ABORTED, 0, 1);
      check_cpl(14, run.cpl, EZ_ST_OK, 0, 1);
      post_jobs(run, 1);
      wait_all_done(run, 200);
      if (dec_jobs.size() != first + 2 || dec_jobs[first+1][EZ_J_QUEUE+:4] != 14)
        fail("aborted decode lookahead job was handed over");
      if (rd2_rewinds != rewinds + 1) fail("aborted decode lookahead job's input not taken back");
      dec_run_cycles = 20;
    end

    // ABORT DURING A LOAD
    // The abort write is swept from the pick of a DRAM-fed job for an idle
    // engine to past the end of its load. A load that sees the abort makes no
    // read and the job completes ABORTED without a hand-over. The encode
    // header is longer than the 1,024 cached bits, so a job handed over
    // without its tail would stall the header stream.
    enc_run_cycles = 200;
    dec_run_cycles = 200;
    for (int decode = 0; decode < 2; decode++) begin
      automatic qos_queue_t run;
      automatic int marked = 0;
      automatic int late = 0;
      run.q = decode ? 14 : 9;
      for (int delay = 0; delay < (decode ? 10 : 18); delay++) begin
        automatic int first = decode ? dec_jobs.size() : enc_jobs.size();
        automatic int reads = decode ? rd2_log.size() : rd1_log.size() + rd3_log.size();
        automatic int take_at = -1;
        automatic int load_at = -1;
        automatic bit load_marked = 0;
        automatic int handed;
        fresh_queue(run, decode, 1, 1);
        put_desc(run.q, run.head, 0, 1100, 0);
        run.posted = 1;
        axil_write(qreg(run.q, EZ_QREG_DESC_TAIL), (run.head + 1) % 64);
        while (!dut.q_take[run.q]) @(posedge clk);
        take_at = cycle;
        fork
          begin
            repeat (delay) @(posedge clk);
            axil_write(qreg(run.q, EZ_QREG_CFG), 32'h8000_0000);
          end
          while (load_at < 0) begin
            @(posedge clk);
            if (dut.loader_done && dut.loader_decode == decode && dut.loader_queue == run.q) begin
              load_at = cycle;
              load_marked = dut.loader_abort || dut.q_abort[run.q];
            end
          end
        join
        wait_all_done(run, 400);
        check_cpl(run.q, run.cpl, EZ_ST_ABORTED, 0, decode);
        handed = (decode ? dec_jobs.size() : enc_jobs.size()) - first;
        if (load_marked) begin
          marked++;
          if (handed != 0)
            fail($sformatf("job aborted during its load handed over (decode %0d)", decode));
          if ((decode ? rd2_log.size() : rd1_log.size() + rd3_log.size()) != reads)
            fail($sformatf("job aborted during its load read its input (decode %0d)", decode));
        end else begin
          late++;
        end
        if (trace)
          $display("load abort sweep %0d: load %0d cycles after the pick, marked %0d, handed %0d",
                   delay, load_at - take_at, load_marked, handed);
      end
      if (marked < 3 || late == 0)
        fail($sformatf("abort sweep: %0d loads saw the abort, %0d did not (decode %0d)", marked,
                       late, decode));
      fresh_queue(run, decode, 1, 1);
      post_jobs(run, 1);
      wait_all_done(run, 400);
      check_cpl(run.q, run.cpl, EZ_ST_OK, 0, decode);
      axil_write(qreg(run.q, EZ_QREG_CFG), 32'd0);
      $display("abort during a load (decode %0d): %0d loads saw the abort, %0d did not", decode,
               marked, late);
    end
    enc_run_cycles = 20;
    dec_run_cycles = 20;

    // A replaced job's header tail is read at its pick, taken back at the
    // replacement and read again at its next pick, after the live job's
    begin
      automatic qos_queue_t live, run, batch;
      automatic int first = enc_jobs.size();
      automatic int tails = rd3_log.size();
      automatic int rewinds = rd3_rewinds;
      enc_run_cycles = 400;
      live.q  = 1;
      run.q   = 9;
      batch.q = 8;
      fresh_queue(live, 0, 0, 1);
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      post_jobs(run, 1);
      while (enc_jobs.size() == first) @(posedge clk);
      put_desc(8, batch.head, 0, 1500, 0);
      batch.posted = 1;
      axil_write(qreg(8, EZ_QREG_DESC_TAIL), (batch.head + 1) % 64);
      wait_lookahead(8);
      put_desc(1, live.head, 0, 1200, 0);
      live.posted = 1;
      axil_write(qreg(1, EZ_QREG_DESC_TAIL), (live.head + 1) % 64);
      wait_all_done(batch, 400);
      wait_all_done(live, 400);
      check_cpl(8, batch.cpl, EZ_ST_OK, 0, 0);
      check_cpl(1, live.cpl, EZ_ST_OK, 0, 0);
      if (enc_jobs.size() != first + 3 || enc_jobs[first+1][EZ_J_QUEUE+:4] != 1)
        fail("long-header live job did not replace the batch job");
      if (rd3_rewinds != rewinds + 1)
        fail($sformatf("%0d header tail rewinds for one replacement", rd3_rewinds - rewinds));
      if (rd3_log.size() != tails + 3) begin
        fail($sformatf("%0d header tail reads for two jobs and one replacement",
                       rd3_log.size() - tails));
      end else begin
        if (rd3_log[tails].addr != hdr_addr_of(8, batch.head) + 128 || rd3_log[tails].len != 60)
          fail("first header tail read is not the batch job's at its pick");
        if (rd3_log[tails+1].addr != hdr_addr_of(1, live.head) + 128 || rd3_log[tails+1].len != 22)
          fail("second header tail read is not the live job's");
        if (rd3_log[tails+2].addr != hdr_addr_of(8, batch.head) + 128 || rd3_log[tails+2].len != 60)
          fail("third header tail read is not the replaced job's again");
      end
      enc_run_cycles = 20;
    end

    // A live DRAM-fed queue that becomes eligible in the cycle of the running
    // job's done, or later, leaves the deferred job to be handed over first.
    // One eligible a cycle before the done still replaces it.
    begin
      automatic qos_queue_t live, run, batch;
      automatic bit seen[int];
      automatic int errors_before = errors;
      for (int delay = 0; delay < 9; delay++) begin
        automatic int first = enc_jobs.size();
        automatic int eligible_at = -1;
        automatic int done_at = -1;
        automatic bit replaced;
        live.q  = 1;
        run.q   = 9;
        batch.q = 8;
        fresh_queue(live, 0, 0, 1);
        fresh_queue(run, 0, 1, 1);
        fresh_queue(batch, 0, 1, 1);
        enc_done_at = cycle + 1000;
        post_jobs(run, 1);
        while (enc_jobs.size() == first) @(posedge clk);
        post_jobs(batch, 1);
        wait_lookahead(8);
        put_desc(1, live.head, 0, 64, 0);
        live.posted = 1;
        fork
          begin
            while (cycle < enc_done_at - 6 + delay) @(posedge clk);
            axil_write(qreg(1, EZ_QREG_DESC_TAIL), (live.head + 1) % 64);
          end
          while (eligible_at < 0 || done_at < 0) begin
            @(posedge clk);
            if (dut.elig_enc[1] && eligible_at < 0) eligible_at = cycle;
            if (enc_done_valid && done_at < 0) done_at = cycle;
          end
        join
        enc_done_at = 0;
        wait_all_done(batch, 200);
        wait_all_done(live, 200);
        replaced = (enc_jobs[first+1][EZ_J_QUEUE+:4] == 1);
        seen[eligible_at-done_at] = 1;
        if (replaced != (eligible_at < done_at))
          fail($sformatf("DRAM-fed live queue eligible %0d cycles after the done, replaced %0d",
                         eligible_at - done_at, replaced));
      end
      if (!seen.exists(0) || !seen.exists(-1) || !seen.exists(1))
        fail("replacement and done never met in one cycle");
      else if (errors == errors_before)
        $display("DRAM-fed replacement against the done: cycles -1, 0 and +1 seen, %s",
                 "replaced up to -1");
    end

    // REPLACEMENTS AROUND THE HEAD CACHE, A SMALL COMPLETION RING AND ABORTS
    for (int q = 0; q < 16; q++) axil_write(qreg(q, EZ_QREG_CFG), 32'd0);
    repeat (100) @(posedge clk);

    // A replacement while the head cache still refills the replaced job's
    // queue, and one after it has refilled the entry with the next
    // descriptor. Either way the replaced job runs once, right after the live
    // job, and its queue's next job after it.
    for (int refilled = 0; refilled < 2; refilled++) begin
      automatic qos_queue_t live, run, batch;
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds;
      automatic int got[$];
      enc_run_cycles = 3000;
      live.q  = 1;
      run.q   = 9;
      batch.q = 8;
      fresh_queue(live, 0, 0, 1);
      fresh_queue(run, 0, 1, 1);
      fresh_queue(batch, 0, 1, 1);
      post_jobs(run, 1);
      while (enc_jobs.size() == first) @(posedge clk);
      post_jobs(batch, 2);
      while (!(dut.u_enc.look_valid_reg && dut.u_enc.look_queue_reg == 4'd8)) @(posedge clk);
      if (refilled) begin
        while (!dut.q_cached[8]) @(posedge clk);
      end else begin
        // a slow memory keeps the refill in flight past the replacement
        rd0_delay = 400;
      end
      if (dut.q_cached[8] != refilled[0])
        fail($sformatf("q8 entry cached %b at the replacement", dut.q_cached[8]));
      post_jobs(live, 1);
      repeat (100) @(posedge clk);
      rd0_delay = 30;
      enc_run_cycles = 100;
      wait_all_done(batch, 4000);
      wait_all_done(live, 4000);
      wait_all_done(run, 4000);
      check_cpl(1, live.cpl, EZ_ST_OK, 0, 0);
      check_cpl(8, batch.cpl, EZ_ST_OK, 0, 0);
      check_cpl(8, (batch.cpl + 1) % 32, EZ_ST_OK, 1, 0);
      expect_reg(qreg(8, EZ_QREG_DESC_HEAD), (batch.head + 2) % 64, "q8 DESC_HEAD after both jobs");
      for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
      compare_order(refilled ? "replacement after the refill" : "replacement during the refill",
                    got, '{9, 1, 8, 8});
      if (got.size() == 4 && (enc_jobs[first+2][EZ_J_INDEX+:16] != batch.head ||
          enc_jobs[first+3][EZ_J_INDEX+:16] != (batch.head + 1) % 64))
        fail("replaced job and the one behind it ran out of ring order");
      if (rd1_rewinds != rewinds + 1)
        fail($sformatf("%0d input rewinds for one replacement", rd1_rewinds - rewinds));
    end

    // Four replacements in a row of the same job on a four-entry completion
    // ring. Each one releases the job's completion slot, so the queue's three
    // jobs still fit the ring afterwards.
    begin
      automatic qos_queue_t live, run;
      automatic int ring4 = -1;
      automatic logic [3:0] ring_queue;
      automatic int head;
      automatic int first = enc_jobs.size();
      automatic int rewinds = rd1_rewinds;
      automatic int got[$];
      logic [31:0] value;
      // Quick jobs bring queue 10's completion ring round to slot 0 first
      begin
        automatic qos_queue_t wrap;
        wrap.q = 10;
        enc_run_cycles = 20;
        fresh_queue(wrap, 0, 1, 1);
        if (wrap.cpl != 0) begin
          post_jobs(wrap, 32 - wrap.cpl);
          wait_all_done(wrap, 8000);
        end
        axil_read(qreg(10, EZ_QREG_CPL_TAIL), value);
        if (value == 0) ring4 = 10;
        first   = enc_jobs.size();
        rewinds = rd1_rewinds;
      end
      if (ring4 < 0) begin
        fail("queue 10's completion ring did not come round to slot 0");
      end else begin
        ring_queue = ring4;
        enc_run_cycles = 600;
        live.q = 1;
        run.q  = 9;
        fresh_queue(live, 0, 0, 1);
        fresh_queue(run, 0, 1, 1);
        axil_write(qreg(ring4, EZ_QREG_CFG), 32'd0);
        setup_queue(ring4, 0, 1, 0, 1, 6, 2);
        axil_read(qreg(ring4, EZ_QREG_DESC_HEAD), value);
        head = value;
        axil_write(qreg(ring4, EZ_QREG_DESC_TAIL), head);
        axil_write(qreg(ring4, EZ_QREG_CPL_HEAD), 0);
        post_jobs(run, 1);
        while (enc_jobs.size() == first) @(posedge clk);
        for (int n = 0; n < 3; n++) put_desc(ring4, (head + n) % 64, n, 64, 0);
        axil_write(qreg(ring4, EZ_QREG_DESC_TAIL), (head + 3) % 64);
        for (int r = 0; r < 4; r++) begin
          automatic int jobs = enc_jobs.size();
          while (!(dut.u_enc.look_valid_reg && dut.u_enc.look_queue_reg == ring_queue)) @(posedge clk);
          post_jobs(live, 1);
          while (enc_jobs.size() == jobs) @(posedge clk);
          if (enc_jobs[jobs][EZ_J_QUEUE+:4] != 1) fail($sformatf("replacement %0d did not happen", r));
        end
        enc_run_cycles = 100;
        wait_all_done(live, 4000);
        wait_cpl_tail(ring4, 3, 4000);
        for (int n = 0; n < 3; n++) check_cpl(ring4, n, EZ_ST_OK, n, 0);
        expect_reg(qreg(ring4, EZ_QREG_DESC_HEAD), (head + 3) % 64, "DESC_HEAD of the ring4 ring");
        for (int i = first; i < enc_jobs.size(); i++) got.push_back(enc_jobs[i][EZ_J_QUEUE+:4]);
        compare_order("four replacements in a row", got, '{9, 1, 1, 1, 1, ring4, ring4, ring4});
        if (rd1_rewinds != rewinds + 4)
          fail($sformatf("%0d input rewinds for four replacements", rd1_rewinds - rewinds));
        axil_write(qreg(ring4, EZ_QREG_CFG), 32'd0);
      end
    end

    // Abort of the lookahead job's queue against a live stream-fed queue
    // becoming eligible. The queue's packet makes it eligible, so it can
    // replace from the cycle after the packet reaches the head of the stream.
    // The abort is swept around that first cycle, and wins when they meet: the
    // job is not replaced and completes ABORTED. A job replaced before the
    // abort gets no completion and stays in its ring.
    begin
      automatic qos_queue_t run, batch;
      automatic bit seen[int];
      automatic int same_cycle = 0;
      logic [31:0] value;
      enc_run_cycles = 800;
      for (int delay = 0; delay < 12; delay++) begin
        automatic int first = enc_jobs.size();
        automatic int rewinds = rd1_rewinds;
        automatic int abort_at = -1;
        automatic int head_at = -1;
        automatic int elig_at = -1;
        automatic int replace_at = -1;
        automatic bit replaced = 0;
        automatic bit met = 0;
        automatic int live_head;
        run.q   = 9;
        batch.q = 8;
        fresh_queue(run, 0, 1, 1);
        fresh_queue(batch, 0, 1, 1);
        axil_write(qreg(3, EZ_QREG_CFG), 32'd0);
        setup_queue(3, 0, 0, 1, 1, 6, 5);
        axil_read(qreg(3, EZ_QREG_DESC_HEAD), value);
        live_head = value;
        axil_write(qreg(3, EZ_QREG_DESC_TAIL), live_head);
        axil_read(qreg(3, EZ_QREG_CPL_TAIL), value);
        axil_write(qreg(3, EZ_QREG_CPL_HEAD), value);
        post_jobs(run, 1);
        while (enc_jobs.size() == first) @(posedge clk);
        post_jobs(batch, 1);
        while (!(dut.u_enc.look_valid_reg && dut.u_enc.look_queue_reg == 4'd8)) @(posedge clk);
        put_desc(3, live_head, delay, 64, 0);
        axil_write(qreg(3, EZ_QREG_DESC_TAIL), (live_head + 1) % 64);
        wait_cached(3);
        fork
          begin
            repeat (delay) @(posedge clk);
            axil_write(qreg(8, EZ_QREG_CFG), 32'h8000_0000);
          end
          send_packet(3, delay, 2);
          while (abort_at < 0 || head_at < 0 || cycle < abort_at + 4 || cycle < head_at + 4) begin
            @(posedge clk);
            if (dut.q_abort[8] && abort_at < 0) abort_at = cycle;
            if (sx_head_valid && sx_head_tid == 4'd3 && head_at < 0) head_at = cycle;
            if ((dut.elig_enc[3] && dut.live_enc[3]) && elig_at < 0) elig_at = cycle;
            if (dut.enc_replace) begin
              replaced = 1;
              if (replace_at < 0) replace_at = cycle;
            end
            // the first cycle the job could be replaced but for the abort in it
            if (dut.q_abort[8] && head_at >= 0 && cycle == head_at + 1 && dut.elig_enc[3] &&
                dut.live_enc[3] && dut.u_enc.look_valid_reg && !dut.u_enc.look_abort_reg &&
                !dut.u_enc.asking && !dut.u_enc.job_valid)
              met = 1;
          end
        join
        enc_run_cycles = 100;
        wait_cpl_tail(3, (value + 1) % 32, 3000);
        wait_all_done(run, 3000);
        repeat (100) @(posedge clk);
        enc_run_cycles = 800;
        seen[head_at+1-abort_at] = 1;
        if (trace)
          $display("abort sweep %0d: packet at the head %0d and eligible %0d cycles after %s %0d",
                   delay, head_at - abort_at, elig_at - abort_at, "the abort, replaced", replaced);
        if (met) begin
          same_cycle++;
          if (replaced) fail("replacement won over an abort in the same cycle");
        end
        if (replaced) begin
          expect_reg(qreg(8, EZ_QREG_DESC_HEAD), batch.head, "q8 DESC_HEAD after a replacement");
          expect_reg(qreg(8, EZ_QREG_CPL_TAIL), batch.cpl, "q8 CPL_TAIL after a replacement");
          if (rd1_rewinds != rewinds + 1) fail("replaced job's input not taken back once");
        end else begin
          wait_all_done(batch, 1000);
          check_cpl(8, batch.cpl, EZ_ST_ABORTED, 0, 0);
          expect_reg(qreg(8, EZ_QREG_DESC_HEAD), (batch.head + 1) % 64, "q8 DESC_HEAD after the abort");
          if (rd1_rewinds != rewinds + 1) fail("aborted lookahead job's input not taken back once");
        end
        if (head_at + 1 < abort_at && !replaced)
          fail($sformatf("packet at the head %0d cycles before the abort did not replace",
                         abort_at - head_at));
        if (replaced && replace_at <= head_at)
          fail($sformatf("replacement %0d cycles after the packet reached the head",
                         replace_at - head_at));
        if (replaced && replace_at >= abort_at)
          fail($sformatf("replacement %0d cycles after the abort", replace_at - abort_at));
      end
      axil_write(qreg(3, EZ_QREG_CFG), 32'd0);
      if (!seen.exists(0) || !seen.exists(-1) || !seen.exists(1) || same_cycle == 0)
        fail("abort and the first possible replacement never met in one cycle");
      else $display("replacement against an abort: cycles -1, 0 and +1 seen, %0d in one cycle",
                    same_cycle);
      enc_run_cycles = 20;
    end

    // STREAM HEAD AND CLASS AGAINST THE ASK AND THE ENABLE
    stream_done_sweep();
    for (int decode = 0; decode < 2; decode++) begin
      enable_class_case(decode, 1);
      enable_class_case(decode, 0);
    end
    stream_class_sweep();
    purge_enable_sweep();
    stream_live_case();

    // A replaced pick that began a turn keeps the turn and the weight it read
    begin
      automatic qos_queue_t live, heavy, light;
      automatic int got[$], want[$];
      automatic int mark;
      automatic int mine[$] = '{1, 5, 9};
      enc_run_cycles = 300;
      live.q  = 1;
      heavy.q = 5;
      light.q = 9;
      fresh_queue(live, 0, 0, 1);
      fresh_queue(heavy, 0, 1, 3);
      fresh_queue(light, 0, 1, 1);
      post_jobs(heavy, 8);
      post_jobs(light, 8);
      do begin
        mark = enc_jobs.size();
        while (enc_jobs.size() == mark) @(posedge clk);
      end while (enc_jobs[mark][EZ_J_QUEUE+:4] != 9);
      wait_lookahead(5);
      axil_write(qreg(5, EZ_QREG_CFG), 32'h0000_0105);
      post_jobs(live, 1);
      wait_all_done(live, 400);
      wait_all_done(heavy, 800);
      wait_all_done(light, 800);
      enc_order(mark, mine, got);
      want = '{9, 1, 5, 5, 5, 9, 5, 9};
      compare_order("weight written before a replaced first pick", got, want);

      // The replaced pick had emptied its ring, and the turn still holds
      mark = enc_jobs.size();
      fresh_queue(heavy, 0, 1, 2);
      fresh_queue(light, 0, 1, 1);
      post_jobs(light, 4);
      while (enc_jobs.size() == mark) @(posedge clk);
      wait_lookahead(9);
      post_jobs(heavy, 1);
      while (enc_jobs.size() == mark + 1) @(posedge clk);
      wait_lookahead(5);
      post_jobs(live, 1);
      wait_all_done(live, 400);
      wait_all_done(heavy, 800);
      wait_all_done(light, 800);
      enc_order(mark + 1, mine, got);
      want = '{9, 1, 5, 9, 9};
      compare_order("replaced pick that emptied its ring", got, want);
      enc_run_cycles = 20;
    end

    // A weight written in the cycle of a turn's first pick applies from the
    // next turn, and one written the cycle before applies to this turn
    begin
      automatic qos_queue_t heavy, light;
      automatic bit seen[int];
      for (int delay = 0; delay < 9; delay++) begin
        automatic int first = enc_jobs.size();
        automatic int write_at = -1;
        automatic int pick_at = -1;
        automatic int turn;
        automatic int got[$];
        automatic int mine[$] = '{2, 7};
        enc_run_cycles = 100;
        heavy.q = 2;
        light.q = 7;
        enc_hold = 1'b1;
        fresh_queue(heavy, 0, 1, 3);
        fresh_queue(light, 0, 1, 1);
        post_jobs(light, 2);
        repeat (100) @(posedge clk);
        post_jobs(heavy, 4);
        repeat (100) @(posedge clk);
        fork
          begin
            enc_hold = 1'b0;
            repeat (delay) @(posedge clk);
            axil_write(qreg(2, EZ_QREG_CFG), 32'h0000_0105);
          end
          begin
            @(posedge clk);
            while (write_at < 0 || pick_at < 0) begin
              @(negedge clk);
              if (write_taken && write_at < 0) write_at = cycle - 1;
              if (take_taken[2] && pick_at < 0) pick_at = cycle - 1;
            end
          end
        join
        wait_all_done(heavy, 400);
        wait_all_done(light, 400);
        enc_order(first, mine, got);
        turn = 0;
        for (int i = 1; i < got.size() && got[i] == 2; i++) turn++;
        seen[write_at-pick_at] = 1;
        if (turn != ((write_at < pick_at) ? 1 : 3))
          fail($sformatf("weight written %0d cycles after the turn's first pick, turn of %0d",
                         write_at - pick_at, turn));
      end
      if (!seen.exists(0) || !seen.exists(-1)) fail("weight write and first pick never met");
      else $display("weight write against the first pick: cycles -1 and 0 seen");
      enc_run_cycles = 20;
    end

    // DIRECTION CHANGED UNDER A RUNNING JOB
    // A live encode queue turned into a decode queue while the encoder still
    // runs its job must not reach the decoder before that job completes. Queue
    // 13 keeps the rings it was given before its first use, so that the bound
    // order checkers still follow it.
    begin
      automatic int first_enc = enc_jobs.size();
      automatic int first_dec = dec_jobs.size();
      automatic int enc_done_cycle = -1;
      automatic int dec_take_cycle = -1;
      automatic int errors_before = errors;
      automatic int head;
      automatic int cpl;
      enc_run_cycles = 600;
      empty_rings(13, head, cpl);
      axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0001);
      put_desc(13, head, 0, 64, 0);
      put_desc(13, (head + 1) % 8, 1, 64, 0);
      axil_write(qreg(13, EZ_QREG_DESC_TAIL), (head + 1) % 8);
      while (enc_jobs.size() == first_enc) @(posedge clk);
      axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0000);
      axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0002);
      axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0003);
      axil_write(qreg(13, EZ_QREG_DESC_TAIL), (head + 2) % 8);
      fork
        begin
          while (!enc_done_valid) @(posedge clk);
          enc_done_cycle = cycle;
        end
        begin
          while (dec_jobs.size() == first_dec) @(posedge clk);
          dec_take_cycle = cycle;
        end
      join
      wait_cpl_tail(13, (cpl + 2) % 8, 400);
      if (dec_take_cycle < enc_done_cycle)
        fail($sformatf("decode job of q13 taken at cycle %0d, encode job done at %0d",
                       dec_take_cycle, enc_done_cycle));
      check_cpl(13, cpl, EZ_ST_OK, 0, 0);
      check_cpl(13, (cpl + 1) % 8, EZ_ST_OK, 1, 1);
      if (enc_jobs[first_enc][EZ_J_INDEX+:16] != head ||
          dec_jobs[first_dec][EZ_J_INDEX+:16] != (head + 1) % 8)
        fail("q13 jobs on the wrong engines after the direction change");
      if (errors == errors_before)
        $display("direction changed under a running job: completions in pick order");
      axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0000);
      enc_run_cycles = 20;
    end

    // DIRECTION CHANGED UNDER A LOOKAHEAD JOB
    // A job picked as the lookahead before the direction changes still runs
    // on the engine that picked it, and the jobs posted after the change run
    // on the other engine once it completes. Both directions are tried.
    if ($test$plusargs("direction_lookahead"))
      for (int old_decode = 0; old_decode < 2; old_decode++) begin
        automatic int first_enc = enc_jobs.size();
        automatic int first_dec = dec_jobs.size();
        automatic int errors_before = errors;
        automatic int head;
        automatic int cpl;
        enc_run_cycles = 600;
        dec_run_cycles = 600;
        empty_rings(13, head, cpl);
        axil_write(qreg(13, EZ_QREG_CFG), {30'd0, 1'(old_decode), 1'b0});
        axil_write(qreg(13, EZ_QREG_CFG), {30'd0, 1'(old_decode), 1'b1});
        for (int k = 0; k < 2; k++) put_desc(13, (head + k) % 8, k, 64, 0);
        axil_write(qreg(13, EZ_QREG_DESC_TAIL), (head + 2) % 8);
        while (enc_jobs.size() == first_enc && dec_jobs.size() == first_dec) @(posedge clk);
        wait_lookahead(13);

        axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0000);
        axil_write(qreg(13, EZ_QREG_CFG), {30'd0, 1'(!old_decode), 1'b0});
        axil_write(qreg(13, EZ_QREG_CFG), {30'd0, 1'(!old_decode), 1'b1});
        for (int k = 2; k < 4; k++) put_desc(13, (head + k) % 8, k, 64, 0);
        axil_write(qreg(13, EZ_QREG_DESC_TAIL), (head + 4) % 8);
        wait_cpl_tail(13, (cpl + 4) % 8, 1000);
        for (int k = 0; k < 4; k++) check_cpl(13, (cpl + k) % 8, EZ_ST_OK, k, (k < 2) == old_decode);
        if (old_decode ? (dec_jobs.size() != first_dec + 2 || enc_jobs.size() != first_enc + 2)
                       : (enc_jobs.size() != first_enc + 2 || dec_jobs.size() != first_dec + 2))
          fail("q13 jobs on the wrong engines after the direction change");
        if (errors == errors_before)
          $display("direction changed under a %s lookahead job: each job on its picking engine",
                   old_decode ? "decode" : "encode");
        axil_write(qreg(13, EZ_QREG_CFG), 32'h0000_0000);
        enc_run_cycles = 20;
        dec_run_cycles = 20;
      end
    // RING RESIZE
    // Queue 6 runs twelve jobs on 16-entry rings and is cut to 4-entry rings
    // while its next job waits as the lookahead job. Writing a ring size sets
    // both indices of that ring to 0, so the held job completes into slot 0,
    // the empty ring stays empty and nothing is read or written outside the
    // new rings.
    begin
      automatic qos_queue_t live, run;
      automatic int rd_from, wr_from, first;
      automatic int errors_before = errors;
      automatic int mine[$] = '{6};
      automatic int got[$];
      enc_run_cycles = 20;
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      setup_queue(6, 0, 1, 0, 1, 4, 4);
      expect_indices(6, 0, 0, 0, 0, "after the first size writes");
      for (int n = 0; n < 12; n++) put_desc(6, n, n, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), 12);
      wait_cpl_tail(6, 12, 400);
      for (int n = 0; n < 12; n++) check_cpl(6, n, EZ_ST_OK, n, 0);
      axil_write(qreg(6, EZ_QREG_CPL_HEAD), 12);

      // Job 12 waits behind a long job of queue 9
      live.q = 1;
      run.q  = 9;
      fresh_queue(live, 0, 0, 1);
      fresh_queue(run, 0, 1, 1);
      enc_run_cycles = 1500;
      first = enc_jobs.size();
      post_jobs(run, 1);
      while (enc_jobs.size() == first) @(posedge clk);
      first = enc_jobs.size();
      put_desc(6, 12, 12, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), 13);
      while (!(dut.u_enc.look_valid_reg && dut.u_enc.look_queue_reg == 4'd6)) @(posedge clk);
      rd_from = rd0_log.size();
      wr_from = wr0_log.size();

      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      axil_write(qreg(6, EZ_QREG_DESC_SIZE), 2);
      axil_write(qreg(6, EZ_QREG_CPL_SIZE), 2);
      expect_indices(6, 0, 0, 0, 0, "after the size writes");
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), 12 % 4);
      axil_write(qreg(6, EZ_QREG_CPL_HEAD), 12 % 4);
      axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0005);
      post_jobs(live, 1);
      enc_run_cycles = 20;
      wait_all_done(live, 400);
      wait_all_done(run, 400);
      wait_cpl_tail(6, 1, 400);
      repeat (300) @(posedge clk);
      check_cpl(6, 0, EZ_ST_OK, 12, 0);
      expect_indices(6, 0, 0, 1, 0, "with the held job completed");
      enc_order(first, mine, got);
      if (got.size() != 1)
        fail($sformatf("%0d jobs of queue 6 after the resize, one expected", got.size()));
      check_in_rings(6, rd_from, wr_from, 4, 4);

      // Six jobs round the new rings
      axil_write(qreg(6, EZ_QREG_CPL_HEAD), 1);
      for (int n = 0; n < 6; n++) begin
        put_desc(6, n % 4, 20 + n, 64, 0);
        axil_write(qreg(6, EZ_QREG_DESC_TAIL), (n + 1) % 4);
        wait_cpl_tail(6, (n + 2) % 4, 200);
        check_cpl(6, (n + 1) % 4, EZ_ST_OK, 20 + n, 0);
        axil_write(qreg(6, EZ_QREG_CPL_HEAD), (n + 2) % 4);
      end
      expect_indices(6, 6 % 4, 6 % 4, 7 % 4, 7 % 4, "after six jobs");
      check_in_rings(6, rd_from, wr_from, 4, 4);

      // A CPL_SIZE write under a running job. The job completes into slot 0
      // of the new completion ring, and the ring keeps its reserved slot.
      enc_run_cycles = 600;
      first = enc_jobs.size();
      put_desc(6, 6 % 4, 26, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), 7 % 4);
      while (enc_jobs.size() == first) @(posedge clk);
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      rd_from = rd0_log.size();
      wr_from = wr0_log.size();
      axil_write(qreg(6, EZ_QREG_CPL_SIZE), 3);
      expect_indices(6, 7 % 4, 7 % 4, 0, 0, "after a CPL_SIZE write under a running job");
      enc_run_cycles = 20;
      wait_cpl_tail(6, 1, 400);
      check_cpl(6, 0, EZ_ST_OK, 26, 0);
      axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0005);
      for (int n = 0; n < 7; n++) begin
        put_desc(6, (7 + n) % 4, 27 + n, 64, 0);
        axil_write(qreg(6, EZ_QREG_DESC_TAIL), (8 + n) % 4);
        wait_cpl_tail(6, (n + 2) % 8, 200);
        check_cpl(6, (n + 1) % 8, EZ_ST_OK, 27 + n, 0);
        axil_write(qreg(6, EZ_QREG_CPL_HEAD), (n + 2) % 8);
      end
      check_in_rings(6, rd_from, wr_from, 4, 8);
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      if (errors == errors_before)
        $display("ring resize: indices start at 0, accesses inside the new rings");
    end

    // COMPLETION RING MOVED UNDER A HELD RESPONSE
    // Queue 6 completes n jobs on 16-entry rings. The record of one more job
    // is written and its write response held while the host disables the
    // queue and moves the completion ring to the upper half of the queue's
    // area, filled with 0xA5, then writes CPL_SIZE 2 in the first pass only.
    // The record must be written again at slot 0 of the new ring after the
    // size write, at slot n otherwise, and counted once. The next job of the
    // queue takes the slot after it.
    for (int resize = 1; resize >= 0; resize--) begin
      automatic int n = resize ? 3 : 5;
      automatic int entries = resize ? 4 : 16;
      automatic int slot = resize ? 0 : n;
      automatic logic [39:0] base = cpl_ring(6) + 40'h200;
      automatic logic [39:0] want[$] = '{
          cpl_ring(6) + 40'(n) * 32, base + 40'(slot) * 32, base + 40'(slot + 1) * 32
      };
      automatic logic [39:0] got[$];
      automatic int wr_from;
      automatic int errors_before = errors;
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      setup_queue(6, 0, 0, 0, 1, 4, 4);
      for (int k = 0; k < n; k++) put_desc(6, k, k, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), n);
      wait_cpl_tail(6, n, 400);
      axil_write(qreg(6, EZ_QREG_CPL_HEAD), n);

      wr0_done_hold = 1'b1;
      wr_from = wr0_log.size();
      put_desc(6, n, n, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), n + 1);
      while (wr0_done_delay.size() == 0) @(posedge clk);
      expect_reg(qreg(6, EZ_QREG_STATUS), 32'h1, "q6 STATUS with the write response held");
      expect_reg(qreg(6, EZ_QREG_CPL_TAIL), n, "q6 CPL_TAIL with the write response held");
      for (int i = 0; i < 32 * entries; i++) mem[base+i] = 8'hA5;
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      axil_write(qreg(6, EZ_QREG_CPL_BASE_LO), base[31:0]);
      axil_write(qreg(6, EZ_QREG_CPL_BASE_HI), 32'd0);
      if (resize) axil_write(qreg(6, EZ_QREG_CPL_SIZE), 2);
      wr0_done_hold = 1'b0;
      wait_cpl_tail(6, slot + 1, 200);
      repeat (100) @(posedge clk);
      expect_reg(qreg(6, EZ_QREG_CPL_TAIL), slot + 1, "q6 CPL_TAIL after the held response");
      check_cpl(6, 16 + slot, EZ_ST_OK, n, 0);

      axil_write(qreg(6, EZ_QREG_CFG), 32'h0000_0001);
      put_desc(6, n + 1, n + 1, 64, 0);
      axil_write(qreg(6, EZ_QREG_DESC_TAIL), n + 2);
      wait_cpl_tail(6, slot + 2, 200);
      check_cpl(6, 16 + slot + 1, EZ_ST_OK, n + 1, 0);
      for (int i = wr_from; i < wr0_log.size(); i++)
        if (wr0_log[i] >= cpl_ring(6) && wr0_log[i] < cpl_ring(6) + 40'h400)
          got.push_back(wr0_log[i]);
      if (got != want)
        fail($sformatf("q6 completions written at %p, expected %p", got, want));
      axil_write(qreg(6, EZ_QREG_CFG), 32'd0);
      if (errors == errors_before)
        $display("completion ring %s under a held response: record written again and counted once",
                 resize ? "resized" : "moved");
    end

    for (int kind = 0; kind < 4; kind++) cpl_base_halves(kind);

    // CABAC_INIT_IDC 3
    // Out of range in CABAC P and B slices, on both engines. It is ignored in
    // I slices and in CAVLC slices.
    begin
      automatic qos_queue_t enc_queue, dec_queue;
      automatic int enc_first = enc_jobs.size();
      automatic int dec_first = dec_jobs.size();
      automatic int errors_before = errors;
      automatic logic [1:0] types[6] = '{
          EZ_SLICE_P, EZ_SLICE_B, EZ_SLICE_I, EZ_SLICE_P, EZ_SLICE_B, EZ_SLICE_P
      };
      automatic bit cavlc[6] = '{0, 0, 0, 1, 1, 0};
      automatic logic [1:0] idc[6] = '{3, 3, 3, 3, 3, 2};
      automatic bit refused[6] = '{1, 1, 0, 0, 0, 0};
      enc_queue.q = 2;
      dec_queue.q = 7;
      fresh_queue(enc_queue, 0, 0, 1);
      fresh_queue(dec_queue, 1, 0, 1);
      for (int k = 0; k < 6; k++) begin
        for (int decode = 0; decode < 2; decode++) begin
          automatic int q = decode ? dec_queue.q : enc_queue.q;
          automatic int slot = ((decode ? dec_queue.head : enc_queue.head) + k) % 64;
          put_desc(q, slot, k, 64, 0);
          set_desc_field(q, slot, EZ_D_SLICE_TYPE, 2, types[k]);
          set_desc_field(q, slot, EZ_D_ENTROPY, 1, cavlc[k]);
          set_desc_field(q, slot, EZ_D_INIT_IDC, 2, idc[k]);
        end
      end
      enc_queue.posted = 6;
      dec_queue.posted = 6;
      axil_write(qreg(enc_queue.q, EZ_QREG_DESC_TAIL), (enc_queue.head + 6) % 64);
      axil_write(qreg(dec_queue.q, EZ_QREG_DESC_TAIL), (dec_queue.head + 6) % 64);
      wait_all_done(enc_queue, 400);
      wait_all_done(dec_queue, 400);
      for (int k = 0; k < 6; k++) begin
        automatic logic [7:0] status = refused[k] ? EZ_ST_DESC_ERR : EZ_ST_OK;
        check_cpl(enc_queue.q, (enc_queue.cpl + k) % 32, status, k, 0);
        check_cpl(dec_queue.q, (dec_queue.cpl + k) % 32, status, k, 1);
      end
      if (enc_jobs.size() != enc_first + 4 || dec_jobs.size() != dec_first + 4)
        fail($sformatf("%0d encode and %0d decode jobs ran, 4 of each expected",
                       enc_jobs.size() - enc_first, dec_jobs.size() - dec_first));
      axil_write(qreg(enc_queue.q, EZ_QREG_CFG), 32'd0);
      axil_write(qreg(dec_queue.q, EZ_QREG_CFG), 32'd0);
      if (errors == errors_before)
        $display("cabac_init_idc 3: refused in CABAC P and B slices only");
    end

    // KEPT LOOKAHEAD JOBS
    for (int old_decode = 0; old_decode < 2; old_decode++)
      for (int new_ring = 0; new_ring < 2; new_ring++) kept_lookahead_case(old_decode, new_ring);
    kept_pick_sweep();
    kept_stream_case();

    repeat (50) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $display("tb_sched: 1 passed, 0 failed");
    end else begin
      $display("TEST FAILED");
      $display("tb_sched: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("timeout");
    $finish;
  end

endmodule
