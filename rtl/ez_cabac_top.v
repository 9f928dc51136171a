// Top level of the entropy codec subsystem.
module ez_cabac_top (
    input wire clk,
    input wire aresetn,

    // REGISTERS
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // MEMORY
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // ENCODE RECORDS IN
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire [  3:0] s_axis_tid,
    input  wire         s_axis_tlast,

    // DECODE RECORDS OUT
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [127:0] m_axis_tdata,
    output wire [  3:0] m_axis_tid,
    output wire         m_axis_tlast,

    // RATE QUERIES
    input  wire         rate_query_valid,
    input  wire [159:0] rate_query_ctx,
    input  wire [ 15:0] rate_query_bin,
    output wire         rate_resp_valid,
    output wire [191:0] rate_resp_cost,
    output wire [  3:0] rate_resp_queue,
    output wire [ 17:0] rate_resp_mb_addr,

    output wire irq
);

  `include "ez_defs.vh"

  // DMA CLIENT WIRES
  wire rd0_cmd_valid;
  wire rd0_cmd_ready;
  wire [EZ_ADDR_W-1:0] rd0_cmd_addr;
  wire [EZ_LEN_W-1:0] rd0_cmd_len;
  wire rd0_valid;
  wire rd0_ready;
  wire [EZ_DATA_W-1:0] rd0_data;
  wire rd0_last;
  wire [EZ_BYTES_W-1:0] rd0_bytes;
  wire rd0_err;
  wire rd0_flush;

  wire rd1_cmd_valid;
  wire rd1_cmd_ready;
  wire [EZ_ADDR_W-1:0] rd1_cmd_addr;
  wire [EZ_LEN_W-1:0] rd1_cmd_len;
  wire rd1_valid;
  wire rd1_ready;
  wire [EZ_DATA_W-1:0] rd1_data;
  wire rd1_last;
  wire [EZ_BYTES_W-1:0] rd1_bytes;
  wire rd1_err;
  wire rd1_flush;
  wire rd1_rewind;

  wire rd2_cmd_valid;
  wire rd2_cmd_ready;
  wire [EZ_ADDR_W-1:0] rd2_cmd_addr;
  wire [EZ_LEN_W-1:0] rd2_cmd_len;
  wire rd2_valid;
  wire rd2_ready;
  wire [EZ_DATA_W-1:0] rd2_data;
  wire rd2_last;
  wire [EZ_BYTES_W-1:0] rd2_bytes;
  wire rd2_err;
  wire rd2_flush;
  wire rd2_rewind;

  wire rd3_cmd_valid;
  wire rd3_cmd_ready;
  wire [EZ_ADDR_W-1:0] rd3_cmd_addr;
  wire [EZ_LEN_W-1:0] rd3_cmd_len;
  wire rd3_valid;
  wire rd3_ready;
  wire [EZ_DATA_W-1:0] rd3_data;
  wire rd3_last;
  wire [EZ_BYTES_W-1:0] rd3_bytes;
  wire rd3_err;
  wire rd3_flush;
  wire rd3_rewind;

  wire wr0_cmd_valid;
  wire wr0_cmd_ready;
  wire [EZ_ADDR_W-1:0] wr0_cmd_addr;
  wire wr0_valid;
  wire wr0_ready;
  wire [EZ_DATA_W-1:0] wr0_data;
  wire wr0_last;
  wire [EZ_BYTES_W-1:0] wr0_bytes;
  wire wr0_done_valid;
  wire wr0_done_err;
  wire [EZ_LEN_W-1:0] wr0_done_bytes;

  wire wr1_cmd_valid;
  wire wr1_cmd_ready;
  wire [EZ_ADDR_W-1:0] wr1_cmd_addr;
  wire wr1_valid;
  wire wr1_ready;
  wire [EZ_DATA_W-1:0] wr1_data;
  wire wr1_last;
  wire [EZ_BYTES_W-1:0] wr1_bytes;
  wire wr1_done_valid;
  wire wr1_done_err;
  wire [EZ_LEN_W-1:0] wr1_done_bytes;

  wire wr2_cmd_valid;
  wire wr2_cmd_ready;
  wire [EZ_ADDR_W-1:0] wr2_cmd_addr;
  wire wr2_valid;
  wire wr2_ready;
  wire [EZ_DATA_W-1:0] wr2_data;
  wire wr2_last;
  wire [EZ_BYTES_W-1:0] wr2_bytes;
  wire wr2_done_valid;
  wire wr2_done_err;
  wire [EZ_LEN_W-1:0] wr2_done_bytes;

  // ENGINE WIRES
  wire enc_job_valid;
  wire enc_job_ready;
  wire [EZ_JOB_W-1:0] enc_job;
  wire enc_look_valid;
  wire enc_abort;
  wire enc_done_valid;
  wire [7:0] enc_done_status;
  wire [EZ_MB_ADDR_W-1:0] enc_done_mb_count;
  wire [EZ_MB_ADDR_W-1:0] enc_done_err_mb;
  wire [31:0] enc_done_out_bytes;
  wire [31:0] enc_done_est;
  wire [EZ_EST_W-1:0] enc_done_est_wide;
  wire [31:0] enc_done_bins;
  wire [31:0] enc_done_cycles;
  wire enc_hdr_valid;
  wire enc_hdr_ready;
  wire [EZ_DATA_W-1:0] enc_hdr_data;
  wire enc_hdr_last;

  wire dec_job_valid;
  wire dec_job_ready;
  wire [EZ_JOB_W-1:0] dec_job;
  wire dec_abort;
  wire dec_done_valid;
  wire [7:0] dec_done_status;
  wire [EZ_MB_ADDR_W-1:0] dec_done_mb_count;
  wire [EZ_MB_ADDR_W-1:0] dec_done_err_mb;
  wire [31:0] dec_done_out_bytes;
  wire [31:0] dec_done_bins;
  wire [31:0] dec_done_cycles;

  // STREAM INPUT WIRES
  wire sx_valid;
  wire sx_ready;
  wire [EZ_DATA_W-1:0] sx_data;
  wire sx_last;
  wire sx_cut;
  wire sx_active;
  wire sx_head_valid;
  wire [EZ_QUEUE_W-1:0] sx_head_tid;
  wire [EZ_QUEUES-1:0] sx_q_enabled;
  wire [EZ_QUEUES-1:0] sx_purge;
  wire sx_purge_keep;
  wire [EZ_QUEUES-1:0] sx_drop_inc;

  // SCHEDULER
  ez_sched u_sched (
      .clk               (clk),
      .aresetn           (aresetn),
      .port_resetn       (aresetn),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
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
      .enc_look_valid    (enc_look_valid),
      .enc_abort         (enc_abort),
      .enc_done_valid    (enc_done_valid),
      .enc_done_status   (enc_done_status),
      .enc_done_mb_count (enc_done_mb_count),
      .enc_done_err_mb   (enc_done_err_mb),
      .enc_done_out_bytes(enc_done_out_bytes),
      .enc_done_est      (enc_done_est_wide),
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
      .dec_done_est      ({EZ_EST_W{1'b0}}),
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

  // STREAM INPUT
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

  // ENCODE PATH WIRES
  wire ej_start;
  wire [EZ_JOB_W-1:0] ej_job;
  wire [EZ_MB_ADDR_W-1:0] ej_first_mb;
  wire enc_init_start;
  wire enc_init_islice;
  wire [1:0] enc_init_idc;
  wire [5:0] enc_init_qp;
  wire enc_init_busy;
  wire enc_ctx_free;
  wire enc_snap_hold;
  wire enc_snap_load;
  wire pk_done_valid;
  wire [EZ_LEN_W-1:0] pk_done_bytes;
  wire pk_done_overflow;
  wire bae_done_valid;
  wire [31:0] bae_done_bins;
  wire [31:0] bae_done_cycles;
  wire rb_valid;
  wire rb_ready;
  wire [EZ_DATA_W-1:0] rb_data;
  wire [2:0] rb_kind;
  wire rb_mb_last;
  wire rb_slice_last;
  wire bnd_valid;
  wire bnd_ready;
  wire [EZ_BND_W-1:0] bnd;
  wire tok_valid;
  wire tok_ready;
  wire [EZ_TOK_W-1:0] tok;
  wire [EZ_CTX_BANK_W-1:0] enc_state;
  wire [1:0] enc_wr_en;
  wire [EZ_CTX_IDX_W-1:0] enc_wr_addr0;
  wire [EZ_CTX_IDX_W-1:0] enc_wr_addr1;
  wire [EZ_CTX_STATE_W-1:0] enc_wr_data0;
  wire [EZ_CTX_STATE_W-1:0] enc_wr_data1;
  wire snap_take;
  wire [EZ_MB_ADDR_W-1:0] snap_take_mb_addr;
  wire [EZ_CTX_BANK_W-1:0] snap_state;
  wire [EZ_QUEUE_W-1:0] snap_queue;
  wire [EZ_MB_ADDR_W-1:0] snap_mb_addr;
  wire est_valid;
  wire [1:0] est_bins;
  wire [5:0] est_state0;
  wire est_lps0;
  wire [5:0] est_state1;
  wire est_lps1;
  wire [1:0] est_flushes;
  wire [4:0] est_bypass;
  wire [4:0] est_raw_bytes;
  wire est_align_valid;
  wire [2:0] est_align_bits;
  wire est_done_valid;
  wire [EZ_EST_W-1:0] est_done_bits;
  wire cv_done_valid;
  wire [31:0] cv_done_bits;
  wire [31:0] cv_done_cycles;
  wire bin_rb_ready;
  wire cv_rb_ready;
  wire bae_tok_valid;
  wire [EZ_TOK_W-1:0] bae_tok;
  wire cv_tok_valid;
  wire [EZ_TOK_W-1:0] cv_tok;
  wire cv_nbr_req_valid;
  wire cv_nbr_req_ready;
  wire [EZ_MB_ADDR_W-1:0] cv_nbr_req_mb_addr;
  wire cv_nbr_rsp_valid;
  wire cv_nbr_rsp_ready;
  wire cv_nbr_rsp_left_avail;
  wire cv_nbr_rsp_top_avail;
  wire [EZ_NBR_W-1:0] cv_nbr_rsp_left;
  wire [EZ_NBR_W-1:0] cv_nbr_rsp_top;
  wire cv_nbr_upd_valid;
  wire cv_nbr_upd_ready;
  wire [EZ_MB_ADDR_W-1:0] cv_nbr_upd_mb_addr;
  wire [EZ_NBR_W-1:0] cv_nbr_upd_right;
  wire [EZ_NBR_W-1:0] cv_nbr_upd_bottom;
  wire cv_nbr_req_field;
  wire cv_nbr_req_infer;
  wire cv_nbr_rsp_field;
  wire cv_nbr_rsp_left_pair_field;
  wire cv_nbr_rsp_top_pair_field;
  wire cv_nbr_rsp_inferred_field;
  wire cv_nbr_upd_field;

  // The arithmetic encoder and the estimate see only CABAC jobs, the CAVLC
  // encoder only CAVLC jobs. ej_job is held for the length of the job.
  wire job_cavlc = ej_job[EZ_J_DESC+EZ_D_ENTROPY];
  wire cabac_start = ej_start && !job_cavlc;
  wire cavlc_start = ej_start && job_cavlc;

  assign rb_ready = job_cavlc ? cv_rb_ready : bin_rb_ready;
  assign tok_valid = job_cavlc ? cv_tok_valid : bae_tok_valid;
  assign tok = job_cavlc ? cv_tok : bae_tok;

  // WIDE ESTIMATE
  // The record reader carries only the low 32 bits of the estimate. The full
  // value is taken from the coders' own done registers, which hold until the
  // next job starts and so still hold when the reader reports the job done.
  assign enc_done_est_wide = job_cavlc ? {6'd0, cv_done_bits, 8'd0} :
      {est_done_bits[EZ_EST_W-1:32], enc_done_est};

  // ENCODE JOB CONTROL AND RECORD READER
  ez_enc_rec u_enc_rec (
      .clk               (clk),
      .aresetn           (aresetn),
      .job_valid         (enc_job_valid),
      .job_ready         (enc_job_ready),
      .job               (enc_job),
      .look_valid        (enc_look_valid),
      .abort             (enc_abort),
      .done_valid        (enc_done_valid),
      .done_status       (enc_done_status),
      .done_mb_count     (enc_done_mb_count),
      .done_err_mb       (enc_done_err_mb),
      .done_out_bytes    (enc_done_out_bytes),
      .done_est          (enc_done_est),
      .done_bins         (enc_done_bins),
      .done_cycles       (enc_done_cycles),
      .sx_valid          (sx_valid),
      .sx_ready          (sx_ready),
      .sx_data           (sx_data),
      .sx_last           (sx_last),
      .sx_cut            (sx_cut),
      .sx_active         (sx_active),
      .rd_valid          (rd1_valid),
      .rd_ready          (rd1_ready),
      .rd_data           (rd1_data),
      .rd_last           (rd1_last),
      .rd_bytes          (rd1_bytes),
      .rd_err            (rd1_err),
      .rd_flush          (rd1_flush),
      .ej_start          (ej_start),
      .ej_job            (ej_job),
      .ej_first_mb       (ej_first_mb),
      .ej_ctx_init_start (enc_init_start),
      .ej_ctx_init_islice(enc_init_islice),
      .ej_ctx_init_idc   (enc_init_idc),
      .ej_ctx_init_qp    (enc_init_qp),
      .ej_ctx_init_busy  (enc_init_busy),
      .ej_ctx_free       (enc_ctx_free),
      .ej_snap_hold      (enc_snap_hold),
      .ej_snap_load      (enc_snap_load),
      .pk_done_valid     (pk_done_valid),
      .pk_done_bytes     (pk_done_bytes),
      .pk_done_overflow  (pk_done_overflow),
      .bae_done_valid    (bae_done_valid),
      .bae_done_bins     (bae_done_bins),
      .bae_done_cycles   (bae_done_cycles),
      .est_done_valid    (est_done_valid),
      .est_done_bits     (est_done_bits[31:0]),
      .cv_done_valid     (cv_done_valid),
      .cv_done_bits      (cv_done_bits),
      .cv_done_cycles    (cv_done_cycles),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_data           (rb_data),
      .rb_kind           (rb_kind),
      .rb_mb_last        (rb_mb_last),
      .rb_slice_last     (rb_slice_last)
  );

  // BINARIZER AND CONTEXT SELECTOR
  ez_enc_bin u_enc_bin (
      .clk                       (clk),
      .aresetn                   (aresetn),
      .ej_start                  (ej_start),
      .ej_job                    (ej_job),
      .rb_valid                  (rb_valid && !job_cavlc),
      .rb_ready                  (bin_rb_ready),
      .rb_data                   (rb_data),
      .rb_kind                   (rb_kind),
      .rb_mb_last                (rb_mb_last),
      .rb_slice_last             (rb_slice_last),
      .bnd_valid                 (bnd_valid),
      .bnd_ready                 (bnd_ready),
      .bnd                       (bnd),
      .cv_nbr_req_valid          (cv_nbr_req_valid),
      .cv_nbr_req_ready          (cv_nbr_req_ready),
      .cv_nbr_req_mb_addr        (cv_nbr_req_mb_addr),
      .cv_nbr_rsp_valid          (cv_nbr_rsp_valid),
      .cv_nbr_rsp_ready          (cv_nbr_rsp_ready),
      .cv_nbr_rsp_left_avail     (cv_nbr_rsp_left_avail),
      .cv_nbr_rsp_top_avail      (cv_nbr_rsp_top_avail),
      .cv_nbr_rsp_left           (cv_nbr_rsp_left),
      .cv_nbr_rsp_top            (cv_nbr_rsp_top),
      .cv_nbr_upd_valid          (cv_nbr_upd_valid),
      .cv_nbr_upd_ready          (cv_nbr_upd_ready),
      .cv_nbr_upd_mb_addr        (cv_nbr_upd_mb_addr),
      .cv_nbr_upd_right          (cv_nbr_upd_right),
      .cv_nbr_upd_bottom         (cv_nbr_upd_bottom),
      .cv_nbr_req_field          (cv_nbr_req_field),
      .cv_nbr_req_infer          (cv_nbr_req_infer),
      .cv_nbr_rsp_field          (cv_nbr_rsp_field),
      .cv_nbr_rsp_left_pair_field(cv_nbr_rsp_left_pair_field),
      .cv_nbr_rsp_top_pair_field (cv_nbr_rsp_top_pair_field),
      .cv_nbr_rsp_inferred_field (cv_nbr_rsp_inferred_field),
      .cv_nbr_upd_field          (cv_nbr_upd_field)
  );

  // ARITHMETIC ENCODER
  ez_enc_bae u_enc_bae (
      .clk            (clk),
      .aresetn        (aresetn),
      .job_start      (cabac_start),
      .ctx_busy       (enc_init_busy),
      .bnd_valid      (bnd_valid),
      .bnd_ready      (bnd_ready),
      .bnd            (bnd),
      .tok_valid      (bae_tok_valid),
      .tok_ready      (tok_ready && !job_cavlc),
      .tok            (bae_tok),
      .enc_state      (enc_state),
      .enc_wr_en      (enc_wr_en),
      .enc_wr_addr0   (enc_wr_addr0),
      .enc_wr_addr1   (enc_wr_addr1),
      .enc_wr_data0   (enc_wr_data0),
      .enc_wr_data1   (enc_wr_data1),
      .snap_take      (snap_take),
      .snap_mb_addr   (snap_take_mb_addr),
      .ctx_free       (enc_ctx_free),
      .est_valid      (est_valid),
      .est_bins       (est_bins),
      .est_state0     (est_state0),
      .est_lps0       (est_lps0),
      .est_state1     (est_state1),
      .est_lps1       (est_lps1),
      .est_flushes    (est_flushes),
      .est_bypass     (est_bypass),
      .est_raw_bytes  (est_raw_bytes),
      .est_align_valid(est_align_valid),
      .est_align_bits (est_align_bits),
      .done_valid     (bae_done_valid),
      .done_bins      (bae_done_bins),
      .done_cycles    (bae_done_cycles)
  );

  // PACKER
  ez_packer u_packer (
      .clk          (clk),
      .aresetn      (aresetn),
      .job_start    (ej_start),
      .job          (ej_job),
      .hdr_valid    (enc_hdr_valid),
      .hdr_ready    (enc_hdr_ready),
      .hdr_data     (enc_hdr_data),
      .hdr_last     (enc_hdr_last),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok          (tok),
      .wr_valid     (wr1_valid),
      .wr_ready     (wr1_ready),
      .wr_data      (wr1_data),
      .wr_last      (wr1_last),
      .wr_bytes     (wr1_bytes),
      .done_valid   (pk_done_valid),
      .done_bytes   (pk_done_bytes),
      .done_overflow(pk_done_overflow)
  );

  // DECODE PATH WIRES
  wire fe_job_start;
  wire [EZ_JOB_W-1:0] fe_job;
  wire rbsp_valid;
  wire rbsp_ready;
  wire [31:0] rbsp_data;
  wire rbsp_last;
  wire [5:0] rbsp_bits;
  wire fe_drain;
  wire fe_err_valid;
  wire [7:0] fe_err_code;
  wire fe_done;
  wire dec_init_start;
  wire dec_init_islice;
  wire [1:0] dec_init_idc;
  wire [5:0] dec_init_qp;
  wire dec_init_busy;
  wire [EZ_CTX_BANK_W-1:0] dec_state;
  wire [1:0] dec_wr_en;
  wire [EZ_CTX_IDX_W-1:0] dec_wr_addr0;
  wire [EZ_CTX_IDX_W-1:0] dec_wr_addr1;
  wire [EZ_CTX_STATE_W-1:0] dec_wr_data0;
  wire [EZ_CTX_STATE_W-1:0] dec_wr_data1;
  wire nbr_slice_start;
  wire [EZ_MB_ADDR_W-1:0] nbr_slice_first_mb;
  wire [EZ_WIDTH_MBS_W-1:0] nbr_slice_width_mbs;
  wire nbr_req_valid;
  wire nbr_req_ready;
  wire [EZ_MB_ADDR_W-1:0] nbr_req_mb_addr;
  wire nbr_rsp_valid;
  wire nbr_rsp_ready;
  wire nbr_rsp_left_avail;
  wire nbr_rsp_top_avail;
  wire [EZ_NBR_W-1:0] nbr_rsp_left;
  wire [EZ_NBR_W-1:0] nbr_rsp_top;
  wire nbr_upd_valid;
  wire nbr_upd_ready;
  wire [EZ_MB_ADDR_W-1:0] nbr_upd_mb_addr;
  wire [EZ_NBR_W-1:0] nbr_upd_right;
  wire [EZ_NBR_W-1:0] nbr_upd_bottom;
  wire nbr_slice_mbaff;
  wire nbr_req_field;
  wire nbr_req_infer;
  wire nbr_rsp_field;
  wire nbr_rsp_left_pair_field;
  wire nbr_rsp_top_pair_field;
  wire nbr_rsp_inferred_field;
  wire nbr_upd_field;
  wire rec_start;
  wire rec_stream;
  wire [EZ_LEN_W-1:0] rec_out_cap;
  wire [EZ_QUEUE_W-1:0] rec_queue;
  wire rec_valid;
  wire rec_ready;
  wire [EZ_DATA_W-1:0] rec_data;
  wire [1:0] rec_kind;
  wire rec_overflow;
  wire [EZ_MB_ADDR_W-1:0] rec_overflow_mb;
  wire rec_done_valid;
  wire [EZ_LEN_W-1:0] rec_done_bytes;
  wire [EZ_MB_ADDR_W-1:0] rec_done_mb_count;

  // DECODER FRONT END
  ez_dec_front u_dec_front (
      .clk         (clk),
      .aresetn     (aresetn),
      .job_start   (fe_job_start),
      .job         (fe_job),
      .rd_valid    (rd2_valid),
      .rd_ready    (rd2_ready),
      .rd_data     (rd2_data),
      .rd_last     (rd2_last),
      .rd_bytes    (rd2_bytes),
      .rd_err      (rd2_err),
      .rd_flush    (rd2_flush),
      .rbsp_valid  (rbsp_valid),
      .rbsp_ready  (rbsp_ready),
      .rbsp_data   (rbsp_data),
      .rbsp_last   (rbsp_last),
      .rbsp_bits   (rbsp_bits),
      .fe_drain    (fe_drain),
      .fe_err_valid(fe_err_valid),
      .fe_err_code (fe_err_code),
      .fe_done     (fe_done)
  );

  // TWO-BIN DECODER AND PARSER
  ez_dec_cabac u_dec_cabac (
      .clk                    (clk),
      .aresetn                (aresetn),
      .job_valid              (dec_job_valid),
      .job_ready              (dec_job_ready),
      .job                    (dec_job),
      .abort                  (dec_abort),
      .done_valid             (dec_done_valid),
      .done_status            (dec_done_status),
      .done_mb_count          (dec_done_mb_count),
      .done_err_mb            (dec_done_err_mb),
      .done_out_bytes         (dec_done_out_bytes),
      .done_bins              (dec_done_bins),
      .done_cycles            (dec_done_cycles),
      .fe_job_start           (fe_job_start),
      .fe_job                 (fe_job),
      .rbsp_valid             (rbsp_valid),
      .rbsp_ready             (rbsp_ready),
      .rbsp_data              (rbsp_data),
      .rbsp_last              (rbsp_last),
      .rbsp_bits              (rbsp_bits),
      .fe_drain               (fe_drain),
      .fe_err_valid           (fe_err_valid),
      .fe_err_code            (fe_err_code),
      .fe_done                (fe_done),
      .dec_init_start         (dec_init_start),
      .dec_init_islice        (dec_init_islice),
      .dec_init_idc           (dec_init_idc),
      .dec_init_qp            (dec_init_qp),
      .dec_init_busy          (dec_init_busy),
      .dec_state              (dec_state),
      .dec_wr_en              (dec_wr_en),
      .dec_wr_addr0           (dec_wr_addr0),
      .dec_wr_data0           (dec_wr_data0),
      .dec_wr_addr1           (dec_wr_addr1),
      .dec_wr_data1           (dec_wr_data1),
      .nbr_slice_start        (nbr_slice_start),
      .nbr_slice_first_mb     (nbr_slice_first_mb),
      .nbr_slice_width_mbs    (nbr_slice_width_mbs),
      .nbr_req_valid          (nbr_req_valid),
      .nbr_req_ready          (nbr_req_ready),
      .nbr_req_mb_addr        (nbr_req_mb_addr),
      .nbr_rsp_valid          (nbr_rsp_valid),
      .nbr_rsp_ready          (nbr_rsp_ready),
      .nbr_rsp_left_avail     (nbr_rsp_left_avail),
      .nbr_rsp_top_avail      (nbr_rsp_top_avail),
      .nbr_rsp_left           (nbr_rsp_left),
      .nbr_rsp_top            (nbr_rsp_top),
      .nbr_upd_valid          (nbr_upd_valid),
      .nbr_upd_ready          (nbr_upd_ready),
      .nbr_upd_mb_addr        (nbr_upd_mb_addr),
      .nbr_upd_right          (nbr_upd_right),
      .nbr_upd_bottom         (nbr_upd_bottom),
      .nbr_slice_mbaff        (nbr_slice_mbaff),
      .nbr_req_field          (nbr_req_field),
      .nbr_req_infer          (nbr_req_infer),
      .nbr_rsp_field          (nbr_rsp_field),
      .nbr_rsp_left_pair_field(nbr_rsp_left_pair_field),
      .nbr_rsp_top_pair_field (nbr_rsp_top_pair_field),
      .nbr_rsp_inferred_field (nbr_rsp_inferred_field),
      .nbr_upd_field          (nbr_upd_field),
      .rec_start              (rec_start),
      .rec_stream             (rec_stream),
      .rec_out_cap            (rec_out_cap),
      .rec_queue              (rec_queue),
      .rec_valid              (rec_valid),
      .rec_ready              (rec_ready),
      .rec_data               (rec_data),
      .rec_kind               (rec_kind),
      .rec_overflow           (rec_overflow),
      .rec_overflow_mb        (rec_overflow_mb),
      .rec_done_valid         (rec_done_valid),
      .rec_done_bytes         (rec_done_bytes),
      .rec_done_mb_count      (rec_done_mb_count)
  );

  // DECODE NEIGHBOR STORE
  ez_nbr_store u_dec_nbr (
      .clk                (clk),
      .aresetn            (aresetn),
      .slice_start        (nbr_slice_start),
      .slice_first_mb     (nbr_slice_first_mb),
      .slice_width_mbs    (nbr_slice_width_mbs),
      .req_valid          (nbr_req_valid),
      .req_ready          (nbr_req_ready),
      .req_mb_addr        (nbr_req_mb_addr),
      .rsp_valid          (nbr_rsp_valid),
      .rsp_ready          (nbr_rsp_ready),
      .rsp_left_avail     (nbr_rsp_left_avail),
      .rsp_top_avail      (nbr_rsp_top_avail),
      .rsp_left           (nbr_rsp_left),
      .rsp_top            (nbr_rsp_top),
      .upd_valid          (nbr_upd_valid),
      .upd_ready          (nbr_upd_ready),
      .upd_mb_addr        (nbr_upd_mb_addr),
      .upd_right          (nbr_upd_right),
      .upd_bottom         (nbr_upd_bottom),
      .slice_mbaff        (nbr_slice_mbaff),
      .slice_chroma       (fe_job[EZ_J_DESC+EZ_D_CHROMA+:2]),
      .req_field          (nbr_req_field),
      .req_infer          (nbr_req_infer),
      .rsp_field          (nbr_rsp_field),
      .rsp_left_pair_field(nbr_rsp_left_pair_field),
      .rsp_top_pair_field (nbr_rsp_top_pair_field),
      .rsp_inferred_field (nbr_rsp_inferred_field),
      .upd_field          (nbr_upd_field)
  );

  // DECODE RECORD EMITTER
  ez_dec_rec u_dec_rec (
      .clk          (clk),
      .aresetn      (aresetn),
      .start        (rec_start),
      .stream       (rec_stream),
      .out_cap      (rec_out_cap),
      .job_queue    (rec_queue),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_data     (rec_data),
      .rec_kind     (rec_kind),
      .overflow     (rec_overflow),
      .overflow_mb  (rec_overflow_mb),
      .done_valid   (rec_done_valid),
      .done_bytes   (rec_done_bytes),
      .done_mb_count(rec_done_mb_count),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tlast (m_axis_tlast),
      .wr_valid     (wr2_valid),
      .wr_ready     (wr2_ready),
      .wr_data      (wr2_data),
      .wr_last      (wr2_last),
      .wr_bytes     (wr2_bytes)
  );

  // CONTEXT MEMORY
  ez_ctx_mem u_ctx_mem (
      .clk              (clk),
      .aresetn          (aresetn),
      .enc_init_start   (enc_init_start),
      .enc_init_islice  (enc_init_islice),
      .enc_init_idc     (enc_init_idc),
      .enc_init_qp      (enc_init_qp),
      .enc_init_busy    (enc_init_busy),
      .dec_init_start   (dec_init_start),
      .dec_init_islice  (dec_init_islice),
      .dec_init_idc     (dec_init_idc),
      .dec_init_qp      (dec_init_qp),
      .dec_init_busy    (dec_init_busy),
      .enc_state        (enc_state),
      .enc_wr_en        (enc_wr_en),
      .enc_wr_addr0     (enc_wr_addr0),
      .enc_wr_addr1     (enc_wr_addr1),
      .enc_wr_data0     (enc_wr_data0),
      .enc_wr_data1     (enc_wr_data1),
      .snap_take        (snap_take),
      .snap_take_mb_addr(snap_take_mb_addr),
      .snap_job_queue   (ej_job[EZ_J_QUEUE+:EZ_QUEUE_W]),
      .snap_job_first_mb(ej_first_mb),
      .snap_hold        (enc_snap_hold),
      .snap_load        (enc_snap_load),
      .snap_state       (snap_state),
      .snap_queue       (snap_queue),
      .snap_mb_addr     (snap_mb_addr),
      .dec_state        (dec_state),
      .dec_wr_en        (dec_wr_en),
      .dec_wr_addr0     (dec_wr_addr0),
      .dec_wr_addr1     (dec_wr_addr1),
      .dec_wr_data0     (dec_wr_data0),
      .dec_wr_data1     (dec_wr_data1)
  );

  // DMA
  ez_dma u_dma (
      .clk           (clk),
      .aresetn       (aresetn),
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
      .rd0_cmd_valid (rd0_cmd_valid),
      .rd0_cmd_ready (rd0_cmd_ready),
      .rd0_cmd_addr  (rd0_cmd_addr),
      .rd0_cmd_len   (rd0_cmd_len),
      .rd0_valid     (rd0_valid),
      .rd0_ready     (rd0_ready),
      .rd0_data      (rd0_data),
      .rd0_last      (rd0_last),
      .rd0_bytes     (rd0_bytes),
      .rd0_err       (rd0_err),
      .rd0_flush     (rd0_flush),
      .rd1_cmd_valid (rd1_cmd_valid),
      .rd1_cmd_ready (rd1_cmd_ready),
      .rd1_cmd_addr  (rd1_cmd_addr),
      .rd1_cmd_len   (rd1_cmd_len),
      .rd1_valid     (rd1_valid),
      .rd1_ready     (rd1_ready),
      .rd1_data      (rd1_data),
      .rd1_last      (rd1_last),
      .rd1_bytes     (rd1_bytes),
      .rd1_err       (rd1_err),
      .rd1_flush     (rd1_flush),
      .rd1_rewind    (rd1_rewind),
      .rd2_cmd_valid (rd2_cmd_valid),
      .rd2_cmd_ready (rd2_cmd_ready),
      .rd2_cmd_addr  (rd2_cmd_addr),
      .rd2_cmd_len   (rd2_cmd_len),
      .rd2_valid     (rd2_valid),
      .rd2_ready     (rd2_ready),
      .rd2_data      (rd2_data),
      .rd2_last      (rd2_last),
      .rd2_bytes     (rd2_bytes),
      .rd2_err       (rd2_err),
      .rd2_flush     (rd2_flush),
      .rd2_rewind    (rd2_rewind),
      .rd3_cmd_valid (rd3_cmd_valid),
      .rd3_cmd_ready (rd3_cmd_ready),
      .rd3_cmd_addr  (rd3_cmd_addr),
      .rd3_cmd_len   (rd3_cmd_len),
      .rd3_valid     (rd3_valid),
      .rd3_ready     (rd3_ready),
      .rd3_data      (rd3_data),
      .rd3_last      (rd3_last),
      .rd3_bytes     (rd3_bytes),
      .rd3_err       (rd3_err),
      .rd3_flush     (rd3_flush),
      .rd3_rewind    (rd3_rewind),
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
      .wr1_cmd_valid (wr1_cmd_valid),
      .wr1_cmd_ready (wr1_cmd_ready),
      .wr1_cmd_addr  (wr1_cmd_addr),
      .wr1_valid     (wr1_valid),
      .wr1_ready     (wr1_ready),
      .wr1_data      (wr1_data),
      .wr1_last      (wr1_last),
      .wr1_bytes     (wr1_bytes),
      .wr1_done_valid(wr1_done_valid),
      .wr1_done_err  (wr1_done_err),
      .wr1_done_bytes(wr1_done_bytes),
      .wr2_cmd_valid (wr2_cmd_valid),
      .wr2_cmd_ready (wr2_cmd_ready),
      .wr2_cmd_addr  (wr2_cmd_addr),
      .wr2_valid     (wr2_valid),
      .wr2_ready     (wr2_ready),
      .wr2_data      (wr2_data),
      .wr2_last      (wr2_last),
      .wr2_bytes     (wr2_bytes),
      .wr2_done_valid(wr2_done_valid),
      .wr2_done_err  (wr2_done_err),
      .wr2_done_bytes(wr2_done_bytes)
  );

  // CAVLC ENCODER
  ez_cavlc_enc u_cavlc_enc (
      .clk                    (clk),
      .aresetn                (aresetn),
      .ej_start               (cavlc_start),
      .ej_job                 (ej_job),
      .rb_valid               (rb_valid && job_cavlc),
      .rb_ready               (cv_rb_ready),
      .rb_data                (rb_data),
      .rb_kind                (rb_kind),
      .rb_mb_last             (rb_mb_last),
      .rb_slice_last          (rb_slice_last),
      .nbr_req_valid          (cv_nbr_req_valid),
      .nbr_req_ready          (cv_nbr_req_ready),
      .nbr_req_mb_addr        (cv_nbr_req_mb_addr),
      .nbr_rsp_valid          (cv_nbr_rsp_valid),
      .nbr_rsp_ready          (cv_nbr_rsp_ready),
      .nbr_rsp_left_avail     (cv_nbr_rsp_left_avail),
      .nbr_rsp_top_avail      (cv_nbr_rsp_top_avail),
      .nbr_rsp_left           (cv_nbr_rsp_left),
      .nbr_rsp_top            (cv_nbr_rsp_top),
      .nbr_upd_valid          (cv_nbr_upd_valid),
      .nbr_upd_ready          (cv_nbr_upd_ready),
      .nbr_upd_mb_addr        (cv_nbr_upd_mb_addr),
      .nbr_upd_right          (cv_nbr_upd_right),
      .nbr_upd_bottom         (cv_nbr_upd_bottom),
      .nbr_req_field          (cv_nbr_req_field),
      .nbr_req_infer          (cv_nbr_req_infer),
      .nbr_rsp_field          (cv_nbr_rsp_field),
      .nbr_rsp_left_pair_field(cv_nbr_rsp_left_pair_field),
      .nbr_rsp_top_pair_field (cv_nbr_rsp_top_pair_field),
      .nbr_rsp_inferred_field (cv_nbr_rsp_inferred_field),
      .nbr_upd_field          (cv_nbr_upd_field),
      .tok_valid              (cv_tok_valid),
      .tok_ready              (tok_ready && job_cavlc),
      .tok                    (cv_tok),
      .done_valid             (cv_done_valid),
      .done_bits              (cv_done_bits),
      .done_cycles            (cv_done_cycles)
  );

  // RATE ESTIMATOR
  ez_rate_est u_rate_est (
      .clk             (clk),
      .aresetn         (aresetn),
      .query_valid     (rate_query_valid),
      .query_ctx       (rate_query_ctx),
      .query_bin       (rate_query_bin),
      .resp_valid      (rate_resp_valid),
      .resp_cost       (rate_resp_cost),
      .resp_queue      (rate_resp_queue),
      .resp_mb_addr    (rate_resp_mb_addr),
      .snap_state      (snap_state),
      .snap_queue      (snap_queue),
      .snap_mb_addr    (snap_mb_addr),
      .job_start       (cabac_start),
      .job_header_phase(ej_job[EZ_J_DESC+EZ_D_HDR_BITS+:3]),
      .tap_valid       (est_valid),
      .tap_bins        (est_bins),
      .tap_state0      (est_state0),
      .tap_lps0        (est_lps0),
      .tap_state1      (est_state1),
      .tap_lps1        (est_lps1),
      .tap_flushes     (est_flushes),
      .tap_bypass      (est_bypass),
      .tap_raw_bytes   (est_raw_bytes),
      .tap_align_valid (est_align_valid),
      .tap_align_bits  (est_align_bits),
      .tap_end         (bae_done_valid),
      .done_valid      (est_done_valid),
      .done_est        (est_done_bits)
  );

endmodule
