// Job scheduler: registers, queue rings, head cache, arbiters, lookahead and completions.
module ez_sched (
    clk,
    aresetn,
    port_resetn,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    rd0_cmd_valid,
    rd0_cmd_ready,
    rd0_cmd_addr,
    rd0_cmd_len,
    rd0_valid,
    rd0_ready,
    rd0_data,
    rd0_last,
    rd0_bytes,
    rd0_err,
    rd0_flush,
    rd1_cmd_valid,
    rd1_cmd_ready,
    rd1_cmd_addr,
    rd1_cmd_len,
    rd1_rewind,
    rd2_cmd_valid,
    rd2_cmd_ready,
    rd2_cmd_addr,
    rd2_cmd_len,
    rd2_rewind,
    rd3_cmd_valid,
    rd3_cmd_ready,
    rd3_cmd_addr,
    rd3_cmd_len,
    rd3_rewind,
    rd3_valid,
    rd3_ready,
    rd3_data,
    rd3_last,
    rd3_bytes,
    rd3_err,
    rd3_flush,
    wr0_cmd_valid,
    wr0_cmd_ready,
    wr0_cmd_addr,
    wr0_valid,
    wr0_ready,
    wr0_data,
    wr0_last,
    wr0_bytes,
    wr0_done_valid,
    wr0_done_err,
    wr0_done_bytes,
    wr1_cmd_valid,
    wr1_cmd_ready,
    wr1_cmd_addr,
    wr1_done_valid,
    wr1_done_err,
    wr1_done_bytes,
    wr2_cmd_valid,
    wr2_cmd_ready,
    wr2_cmd_addr,
    wr2_done_valid,
    wr2_done_err,
    wr2_done_bytes,
    enc_job_valid,
    enc_job_ready,
    enc_job,
    enc_look_valid,
    enc_abort,
    enc_done_valid,
    enc_done_status,
    enc_done_mb_count,
    enc_done_err_mb,
    enc_done_out_bytes,
    enc_done_est,
    enc_done_bins,
    enc_done_cycles,
    dec_job_valid,
    dec_job_ready,
    dec_job,
    dec_abort,
    dec_done_valid,
    dec_done_status,
    dec_done_mb_count,
    dec_done_err_mb,
    dec_done_out_bytes,
    dec_done_est,
    dec_done_bins,
    dec_done_cycles,
    enc_hdr_valid,
    enc_hdr_ready,
    enc_hdr_data,
    enc_hdr_last,
    sx_head_valid,
    sx_head_tid,
    sx_q_enabled,
    sx_purge,
    sx_purge_keep,
    sx_drop_inc
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  // The same reset for the register port's readies alone, whose path from reset to the port
  // would otherwise pass the buffer tree that reaches every register of the unit.
  input wire port_resetn;

  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  output wire rd0_cmd_valid;
  input wire rd0_cmd_ready;
  output wire [39:0] rd0_cmd_addr;
  output wire [31:0] rd0_cmd_len;
  input wire rd0_valid;
  output wire rd0_ready;
  input wire [127:0] rd0_data;
  input wire rd0_last;
  input wire [4:0] rd0_bytes;
  input wire rd0_err;
  output wire rd0_flush;

  output wire rd1_cmd_valid;
  input wire rd1_cmd_ready;
  output wire [39:0] rd1_cmd_addr;
  output wire [31:0] rd1_cmd_len;
  output wire rd1_rewind;

  output wire rd2_cmd_valid;
  input wire rd2_cmd_ready;
  output wire [39:0] rd2_cmd_addr;
  output wire [31:0] rd2_cmd_len;
  output wire rd2_rewind;

  output wire rd3_cmd_valid;
  input wire rd3_cmd_ready;
  output wire [39:0] rd3_cmd_addr;
  output wire [31:0] rd3_cmd_len;
  output wire rd3_rewind;
  input wire rd3_valid;
  output wire rd3_ready;
  input wire [127:0] rd3_data;
  input wire rd3_last;
  input wire [4:0] rd3_bytes;
  input wire rd3_err;
  output wire rd3_flush;

  output wire wr0_cmd_valid;
  input wire wr0_cmd_ready;
  output wire [39:0] wr0_cmd_addr;
  output wire wr0_valid;
  input wire wr0_ready;
  output wire [127:0] wr0_data;
  output wire wr0_last;
  output wire [4:0] wr0_bytes;
  input wire wr0_done_valid;
  input wire wr0_done_err;
  input wire [31:0] wr0_done_bytes;

  output wire wr1_cmd_valid;
  input wire wr1_cmd_ready;
  output wire [39:0] wr1_cmd_addr;
  input wire wr1_done_valid;
  input wire wr1_done_err;
  input wire [31:0] wr1_done_bytes;

  output wire wr2_cmd_valid;
  input wire wr2_cmd_ready;
  output wire [39:0] wr2_cmd_addr;
  input wire wr2_done_valid;
  input wire wr2_done_err;
  input wire [31:0] wr2_done_bytes;

  output wire enc_job_valid;
  input wire enc_job_ready;
  output wire [EZ_JOB_W-1:0] enc_job;
  output wire enc_look_valid;  // enc_job holds the picked job before it is offered
  output wire enc_abort;
  input wire enc_done_valid;
  input wire [7:0] enc_done_status;
  input wire [17:0] enc_done_mb_count;
  input wire [17:0] enc_done_err_mb;
  input wire [31:0] enc_done_out_bytes;
  input wire [EZ_EST_W-1:0] enc_done_est;
  input wire [31:0] enc_done_bins;
  input wire [31:0] enc_done_cycles;

  output wire dec_job_valid;
  input wire dec_job_ready;
  output wire [EZ_JOB_W-1:0] dec_job;
  output wire dec_abort;
  input wire dec_done_valid;
  input wire [7:0] dec_done_status;
  input wire [17:0] dec_done_mb_count;
  input wire [17:0] dec_done_err_mb;
  input wire [31:0] dec_done_out_bytes;
  input wire [EZ_EST_W-1:0] dec_done_est;
  input wire [31:0] dec_done_bins;
  input wire [31:0] dec_done_cycles;

  output wire enc_hdr_valid;
  input wire enc_hdr_ready;
  output wire [127:0] enc_hdr_data;
  output wire enc_hdr_last;

  input wire sx_head_valid;
  input wire [3:0] sx_head_tid;
  output wire [15:0] sx_q_enabled;
  output wire [15:0] sx_purge;
  output wire sx_purge_keep;
  input wire [15:0] sx_drop_inc;

  // REGISTER FILE
  wire [ 15:0] q_enable;
  wire [ 15:0] q_decode;
  wire [ 15:0] q_batch;
  wire [ 15:0] q_stream;
  wire [ 63:0] q_weight;
  wire [639:0] q_desc_base;
  wire [ 63:0] q_desc_size;
  wire [255:0] q_desc_tail;
  wire [639:0] q_cpl_base;
  wire [ 63:0] q_cpl_size;
  wire [255:0] q_cpl_head;
  wire [ 15:0] q_abort;
  wire [ 15:0] q_disable;
  wire [ 15:0] q_desc_resize;
  wire [ 15:0] q_cpl_resize;
  wire [ 15:0] q_cpl_move;
  wire [  3:0] resize_log2;
  wire [255:0] q_desc_head;
  wire [255:0] q_cpl_tail;
  wire [ 15:0] q_cached;
  wire [ 15:0] q_running;
  wire [ 15:0] q_lookahead;
  wire [  7:0] enc_status;
  wire [  7:0] dec_status;
  wire         cpl_event_valid;
  wire [  3:0] cpl_event_queue;
  wire         cpl_event_fail;
  wire [  7:0] cpl_event_status;
  wire [ 17:0] cpl_event_err_mb;

  ez_sched_regs u_regs (
      .clk             (clk),
      .aresetn         (aresetn),
      .port_resetn     (port_resetn),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .q_enable        (q_enable),
      .q_decode        (q_decode),
      .q_batch         (q_batch),
      .q_stream        (q_stream),
      .q_weight        (q_weight),
      .q_desc_base     (q_desc_base),
      .q_desc_size     (q_desc_size),
      .q_desc_tail     (q_desc_tail),
      .q_cpl_base      (q_cpl_base),
      .q_cpl_size      (q_cpl_size),
      .q_cpl_head      (q_cpl_head),
      .q_abort         (q_abort),
      .q_disable       (q_disable),
      .q_desc_resize   (q_desc_resize),
      .q_cpl_resize    (q_cpl_resize),
      .q_cpl_move      (q_cpl_move),
      .resize_log2     (resize_log2),
      .q_desc_head     (q_desc_head),
      .q_cpl_tail      (q_cpl_tail),
      .q_cached        (q_cached),
      .q_running       (q_running),
      .q_lookahead     (q_lookahead),
      .enc_status      (enc_status),
      .dec_status      (dec_status),
      .drop_inc        (sx_drop_inc),
      .cpl_event_valid (cpl_event_valid),
      .cpl_event_queue (cpl_event_queue),
      .cpl_event_fail  (cpl_event_fail),
      .cpl_event_status(cpl_event_status),
      .cpl_event_err_mb(cpl_event_err_mb)
  );

  // QUEUES
  wire [15:0] q_take;
  wire [15:0] q_unpick;
  wire [15:0] posted;
  wire [15:0] room;
  wire [15:0] elig_enc;
  wire [15:0] elig_dec;
  wire [15:0] live_enc;
  wire [15:0] live_dec;
  wire enc_replace;
  wire dec_replace;
  wire stream_claim;
  wire [3:0] pick_queue;
  wire loader_busy;
  wire [3:0] loader_queue;
  wire enc_replaceable;
  wire [3:0] enc_lookahead_queue;
  wire [15:0] enc_lookahead_index;
  wire dec_replaceable;
  wire [3:0] dec_lookahead_queue;
  wire [15:0] dec_lookahead_index;

  ez_sched_queues u_queues (
      .clk                (clk),
      .aresetn            (aresetn),
      .q_enable           (q_enable),
      .q_decode           (q_decode),
      .q_batch            (q_batch),
      .q_stream           (q_stream),
      .q_desc_size        (q_desc_size),
      .q_desc_tail        (q_desc_tail),
      .q_cpl_size         (q_cpl_size),
      .q_cpl_head         (q_cpl_head),
      .q_disable          (q_disable),
      .q_desc_resize      (q_desc_resize),
      .q_cpl_resize       (q_cpl_resize),
      .resize_log2        (resize_log2),
      .q_take             (q_take),
      .stream_claim       (stream_claim),
      .claim_queue        (loader_queue),
      .loader_busy        (loader_busy),
      .cpl_event_valid    (cpl_event_valid),
      .cpl_event_queue    (cpl_event_queue),
      .enc_replaceable    (enc_replaceable),
      .enc_lookahead_queue(enc_lookahead_queue),
      .enc_lookahead_index(enc_lookahead_index),
      .dec_replaceable    (dec_replaceable),
      .dec_lookahead_queue(dec_lookahead_queue),
      .dec_lookahead_index(dec_lookahead_index),
      .sx_head_valid      (sx_head_valid),
      .sx_head_tid        (sx_head_tid),
      .q_desc_head        (q_desc_head),
      .q_cpl_tail         (q_cpl_tail),
      .posted             (posted),
      .room               (room),
      .elig_enc           (elig_enc),
      .elig_dec           (elig_dec),
      .live_enc           (live_enc),
      .live_dec           (live_dec),
      .enc_replace        (enc_replace),
      .dec_replace        (dec_replace),
      .q_unpick           (q_unpick),
      .sx_q_enabled       (sx_q_enabled),
      .sx_purge           (sx_purge),
      .sx_purge_keep      (sx_purge_keep)
  );

  // ARBITERS
  wire enc_take;
  wire dec_take;
  wire enc_grant_valid;
  wire [3:0] enc_grant_queue;
  wire dec_grant_valid;
  wire [3:0] dec_grant_queue;

  ez_sched_arb u_enc_arb (
      .clk         (clk),
      .aresetn     (aresetn),
      .eligible    (elig_enc),
      .live        (live_enc),
      .weight      (q_weight),
      .take        (enc_take),
      .refund      (enc_replace),
      .refund_queue(enc_lookahead_queue),
      .grant_valid (enc_grant_valid),
      .grant_queue (enc_grant_queue)
  );

  ez_sched_arb u_dec_arb (
      .clk         (clk),
      .aresetn     (aresetn),
      .eligible    (elig_dec),
      .live        (live_dec),
      .weight      (q_weight),
      .take        (dec_take),
      .refund      (dec_replace),
      .refund_queue(dec_lookahead_queue),
      .grant_valid (dec_grant_valid),
      .grant_queue (dec_grant_queue)
  );

  // LOADER
  wire enc_look_free;
  wire enc_ticket_room;
  wire dec_look_free;
  wire dec_ticket_room;
  wire [15:0] q_desc_err;
  wire [15:0] q_fetch_err;
  wire enc_handover;
  wire loader_read;
  wire [7:0] loader_addr;
  wire copy_en;
  wire [7:0] copy_addr;
  wire look_slot;
  wire loader_decode;
  wire loader_beat;
  wire [1:0] loader_row;
  wire loader_done;
  wire [15:0] loader_index;
  wire loader_abort;
  wire loader_stream;
  wire loader_live;
  wire [7:0] loader_bad;

  ez_sched_loader u_loader (
      .clk            (clk),
      .aresetn        (aresetn),
      .enc_grant_valid(enc_grant_valid),
      .enc_grant_queue(enc_grant_queue),
      .dec_grant_valid(dec_grant_valid),
      .dec_grant_queue(dec_grant_queue),
      .enc_look_free  (enc_look_free),
      .enc_ticket_room(enc_ticket_room),
      .dec_look_free  (dec_look_free),
      .dec_ticket_room(dec_ticket_room),
      .q_cached       (q_cached),
      .q_desc_err     (q_desc_err),
      .q_fetch_err    (q_fetch_err),
      .q_abort        (q_abort),
      .q_stream       (q_stream),
      .q_desc_head    (q_desc_head),
      .live_enc       (live_enc),
      .live_dec       (live_dec),
      .enc_handover   (enc_handover),
      .enc_take       (enc_take),
      .dec_take       (dec_take),
      .pick_queue     (pick_queue),
      .q_take         (q_take),
      .stream_claim   (stream_claim),
      .busy           (loader_busy),
      .read           (loader_read),
      .read_addr      (loader_addr),
      .copy_en        (copy_en),
      .copy_addr      (copy_addr),
      .look_slot      (look_slot),
      .load_decode    (loader_decode),
      .load_beat      (loader_beat),
      .load_row       (loader_row),
      .load_done      (loader_done),
      .load_queue     (loader_queue),
      .load_index     (loader_index),
      .load_abort     (loader_abort),
      .load_stream    (loader_stream),
      .load_live      (loader_live),
      .load_bad_status(loader_bad)
  );

  // HEAD CACHE
  wire         hdr_request;
  wire [  7:0] hdr_addr;
  wire [127:0] cache_rd_data;
  wire         hdr_grant = hdr_request && !loader_read;

  ez_head_cache u_cache (
      .clk          (clk),
      .aresetn      (aresetn),
      .q_enable     (q_enable),
      .q_decode     (q_decode),
      .q_stream     (q_stream),
      .q_desc_base  (q_desc_base),
      .q_desc_head  (q_desc_head),
      .q_posted     (posted),
      .q_take       (q_take),
      .q_drop       (q_disable | q_unpick | q_desc_resize),
      .q_block      (loader_busy ? (16'd1 << loader_queue) : 16'd0),
      .rd0_cmd_valid(rd0_cmd_valid),
      .rd0_cmd_ready(rd0_cmd_ready),
      .rd0_cmd_addr (rd0_cmd_addr),
      .rd0_cmd_len  (rd0_cmd_len),
      .rd0_valid    (rd0_valid),
      .rd0_ready    (rd0_ready),
      .rd0_data     (rd0_data),
      .rd0_last     (rd0_last),
      .rd0_bytes    (rd0_bytes),
      .rd0_err      (rd0_err),
      .rd0_flush    (rd0_flush),
      .rd_en        (loader_read || hdr_grant),
      .rd_addr      (loader_read ? loader_addr : hdr_addr),
      .rd_data      (cache_rd_data),
      .copy_en      (copy_en),
      .copy_addr    (copy_addr),
      .copy_data    (cache_rd_data),
      .q_cached     (q_cached),
      .q_desc_err   (q_desc_err),
      .q_fetch_err  (q_fetch_err)
  );

  // ENGINES
  wire hdr_busy;
  wire hdr_err;
  wire enc_cpl_valid;
  wire enc_cpl_ready;
  wire [EZ_CPL_W-1:0] enc_cpl_data;
  wire dec_cpl_valid;
  wire dec_cpl_ready;
  wire [EZ_CPL_W-1:0] dec_cpl_data;
  wire enc_running;
  wire [3:0] enc_running_queue;
  wire enc_lookahead;
  wire dec_running;
  wire [3:0] dec_running_queue;
  wire dec_lookahead;
  wire dec_handover;
  wire dec_tail_cmd_valid;
  wire [39:0] dec_tail_cmd_addr;
  wire [31:0] dec_tail_cmd_len;
  wire dec_tail_rewind;

  ez_sched_engine #(
      .DECODE(0)
  ) u_enc (
      .clk            (clk),
      .aresetn        (aresetn),
      .load_beat_valid(loader_beat && !loader_decode),
      .load_beat_row  (loader_row),
      .load_beat_data (cache_rd_data),
      .load_done      (loader_done && !loader_decode),
      .load_queue     (loader_queue),
      .load_index     (loader_index),
      .load_abort     (loader_abort),
      .load_stream    (loader_stream),
      .load_bad_status(loader_bad),
      .load_live      (loader_live),
      .replace        (enc_replace),
      .q_abort        (q_abort),
      .look_free      (enc_look_free),
      .ticket_room    (enc_ticket_room),
      .in_cmd_valid   (rd1_cmd_valid),
      .in_cmd_ready   (rd1_cmd_ready),
      .in_cmd_addr    (rd1_cmd_addr),
      .in_cmd_len     (rd1_cmd_len),
      .in_rewind      (rd1_rewind),
      .tail_cmd_valid (rd3_cmd_valid),
      .tail_cmd_ready (rd3_cmd_ready),
      .tail_cmd_addr  (rd3_cmd_addr),
      .tail_cmd_len   (rd3_cmd_len),
      .tail_rewind    (rd3_rewind),
      .out_cmd_valid  (wr1_cmd_valid),
      .out_cmd_ready  (wr1_cmd_ready),
      .out_cmd_addr   (wr1_cmd_addr),
      .out_done_valid (wr1_done_valid),
      .out_done_err   (wr1_done_err),
      .job_valid      (enc_job_valid),
      .job_ready      (enc_job_ready),
      .job            (enc_job),
      .abort          (enc_abort),
      .done_valid     (enc_done_valid),
      .done_status    (enc_done_status),
      .done_mb_count  (enc_done_mb_count),
      .done_err_mb    (enc_done_err_mb),
      .done_out_bytes (enc_done_out_bytes),
      .done_est       (enc_done_est),
      .done_bins      (enc_done_bins),
      .done_cycles    (enc_done_cycles),
      .hold           (hdr_busy),
      .extra_err      (hdr_err),
      .handover       (enc_handover),
      .cpl_valid      (enc_cpl_valid),
      .cpl_ready      (enc_cpl_ready),
      .cpl_data       (enc_cpl_data),
      .running        (enc_running),
      .running_queue  (enc_running_queue),
      .lookahead      (enc_lookahead),
      .lookahead_queue(enc_lookahead_queue),
      .lookahead_index(enc_lookahead_index),
      .replaceable    (enc_replaceable)
  );

  ez_sched_engine #(
      .DECODE(1)
  ) u_dec (
      .clk            (clk),
      .aresetn        (aresetn),
      .load_beat_valid(loader_beat && loader_decode),
      .load_beat_row  (loader_row),
      .load_beat_data (cache_rd_data),
      .load_done      (loader_done && loader_decode),
      .load_queue     (loader_queue),
      .load_index     (loader_index),
      .load_abort     (loader_abort),
      .load_stream    (loader_stream),
      .load_bad_status(loader_bad),
      .load_live      (loader_live),
      .replace        (dec_replace),
      .q_abort        (q_abort),
      .look_free      (dec_look_free),
      .ticket_room    (dec_ticket_room),
      .in_cmd_valid   (rd2_cmd_valid),
      .in_cmd_ready   (rd2_cmd_ready),
      .in_cmd_addr    (rd2_cmd_addr),
      .in_cmd_len     (rd2_cmd_len),
      .in_rewind      (rd2_rewind),
      .tail_cmd_valid (dec_tail_cmd_valid),
      .tail_cmd_ready (1'b0),
      .tail_cmd_addr  (dec_tail_cmd_addr),
      .tail_cmd_len   (dec_tail_cmd_len),
      .tail_rewind    (dec_tail_rewind),
      .out_cmd_valid  (wr2_cmd_valid),
      .out_cmd_ready  (wr2_cmd_ready),
      .out_cmd_addr   (wr2_cmd_addr),
      .out_done_valid (wr2_done_valid),
      .out_done_err   (wr2_done_err),
      .job_valid      (dec_job_valid),
      .job_ready      (dec_job_ready),
      .job            (dec_job),
      .abort          (dec_abort),
      .done_valid     (dec_done_valid),
      .done_status    (dec_done_status),
      .done_mb_count  (dec_done_mb_count),
      .done_err_mb    (dec_done_err_mb),
      .done_out_bytes (dec_done_out_bytes),
      .done_est       ({EZ_EST_W{1'b0}}),
      .done_bins      (dec_done_bins),
      .done_cycles    (dec_done_cycles),
      .hold           (1'b0),
      .extra_err      (1'b0),
      .handover       (dec_handover),
      .cpl_valid      (dec_cpl_valid),
      .cpl_ready      (dec_cpl_ready),
      .cpl_data       (dec_cpl_data),
      .running        (dec_running),
      .running_queue  (dec_running_queue),
      .lookahead      (dec_lookahead),
      .lookahead_queue(dec_lookahead_queue),
      .lookahead_index(dec_lookahead_index),
      .replaceable    (dec_replaceable)
  );

  // HEADER STREAM
  ez_sched_hdr u_hdr (
      .clk          (clk),
      .aresetn      (aresetn),
      .start        (enc_handover),
      .start_bits   (enc_job[EZ_D_HDR_BITS+:13]),
      .start_slot   (look_slot),
      .rd_request   (hdr_request),
      .rd_grant     (hdr_grant),
      .rd_addr      (hdr_addr),
      .rd_data      (cache_rd_data),
      .rd3_valid    (rd3_valid),
      .rd3_ready    (rd3_ready),
      .rd3_data     (rd3_data),
      .rd3_last     (rd3_last),
      .rd3_bytes    (rd3_bytes),
      .rd3_err      (rd3_err),
      .rd3_flush    (rd3_flush),
      .enc_hdr_valid(enc_hdr_valid),
      .enc_hdr_ready(enc_hdr_ready),
      .enc_hdr_data (enc_hdr_data),
      .enc_hdr_last (enc_hdr_last),
      .busy         (hdr_busy),
      .err          (hdr_err)
  );

  // COMPLETIONS
  wire [255:0] q_cpl_issue;

  ez_sched_cpl u_cpl (
      .clk           (clk),
      .aresetn       (aresetn),
      .enc_cpl_valid (enc_cpl_valid),
      .enc_cpl_ready (enc_cpl_ready),
      .enc_cpl_data  (enc_cpl_data),
      .dec_cpl_valid (dec_cpl_valid),
      .dec_cpl_ready (dec_cpl_ready),
      .dec_cpl_data  (dec_cpl_data),
      .q_cpl_base    (q_cpl_base),
      .q_cpl_size    (q_cpl_size),
      .q_cpl_tail    (q_cpl_tail),
      .q_cpl_resize  (q_cpl_resize),
      .q_cpl_move    (q_cpl_move),
      .wr0_cmd_valid (wr0_cmd_valid),
      .wr0_cmd_ready (wr0_cmd_ready),
      .wr0_cmd_addr  (wr0_cmd_addr),
      .wr0_valid     (wr0_valid),
      .wr0_ready     (wr0_ready),
      .wr0_data      (wr0_data),
      .wr0_last      (wr0_last),
      .wr0_bytes     (wr0_bytes),
      .wr0_done_valid(wr0_done_valid),
      .wr0_done_err  (wr0_done_err),
      .wr0_done_bytes(wr0_done_bytes),
      .event_valid   (cpl_event_valid),
      .event_queue   (cpl_event_queue),
      .event_fail    (cpl_event_fail),
      .event_status  (cpl_event_status),
      .event_err_mb  (cpl_event_err_mb),
      .q_cpl_issue   (q_cpl_issue)
  );

  // STATUS
  assign q_running = (enc_running ? (16'd1 << enc_running_queue) : 16'd0) |
      (dec_running ? (16'd1 << dec_running_queue) : 16'd0);
  assign q_lookahead = (enc_lookahead ? (16'd1 << enc_lookahead_queue) : 16'd0) |
      (dec_lookahead ? (16'd1 << dec_lookahead_queue) : 16'd0);
  assign enc_status = {enc_running_queue, 2'd0, enc_lookahead, enc_running};
  assign enc_look_valid = enc_lookahead;
  assign dec_status = {dec_running_queue, 2'd0, dec_lookahead, dec_running};

  // Byte counts of the write clients are reported by the engines instead, and
  // the room flags are kept for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top = ^{
    wr1_done_bytes,
    wr2_done_bytes,
    dec_done_est,
    q_cpl_issue,
    dec_handover,
    room,
    dec_tail_cmd_valid,
    dec_tail_cmd_addr,
    dec_tail_cmd_len,
    dec_tail_rewind,
    pick_queue
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
