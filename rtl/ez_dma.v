// DMA engine: AXI4 master for four read and three write clients.
module ez_dma (
    clk,
    aresetn,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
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
    rd1_valid,
    rd1_ready,
    rd1_data,
    rd1_last,
    rd1_bytes,
    rd1_err,
    rd1_flush,
    rd1_rewind,
    rd2_cmd_valid,
    rd2_cmd_ready,
    rd2_cmd_addr,
    rd2_cmd_len,
    rd2_valid,
    rd2_ready,
    rd2_data,
    rd2_last,
    rd2_bytes,
    rd2_err,
    rd2_flush,
    rd2_rewind,
    rd3_cmd_valid,
    rd3_cmd_ready,
    rd3_cmd_addr,
    rd3_cmd_len,
    rd3_valid,
    rd3_ready,
    rd3_data,
    rd3_last,
    rd3_bytes,
    rd3_err,
    rd3_flush,
    rd3_rewind,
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
    wr1_valid,
    wr1_ready,
    wr1_data,
    wr1_last,
    wr1_bytes,
    wr1_done_valid,
    wr1_done_err,
    wr1_done_bytes,
    wr2_cmd_valid,
    wr2_cmd_ready,
    wr2_cmd_addr,
    wr2_valid,
    wr2_ready,
    wr2_data,
    wr2_last,
    wr2_bytes,
    wr2_done_valid,
    wr2_done_err,
    wr2_done_bytes
);

  // Most shared definitions belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  // AXI4 read address
  output wire [EZ_ID_W-1:0] m_axi_arid;
  output wire [EZ_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  // AXI4 read data
  input wire [EZ_ID_W-1:0] m_axi_rid;
  input wire [EZ_DATA_W-1:0] m_axi_rdata;
  // Only the error bit of a response matters, SLVERR and DECERR alike.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // AXI4 write address
  output wire [EZ_ID_W-1:0] m_axi_awid;
  output wire [EZ_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;

  // AXI4 write data
  output wire [EZ_DATA_W-1:0] m_axi_wdata;
  output wire [EZ_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;

  // AXI4 write response
  input wire [EZ_ID_W-1:0] m_axi_bid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // read client 0
  input wire rd0_cmd_valid;
  output wire rd0_cmd_ready;
  input wire [EZ_ADDR_W-1:0] rd0_cmd_addr;
  input wire [EZ_LEN_W-1:0] rd0_cmd_len;
  output wire rd0_valid;
  input wire rd0_ready;
  output wire [EZ_DATA_W-1:0] rd0_data;
  output wire rd0_last;
  output wire [EZ_BYTES_W-1:0] rd0_bytes;
  output wire rd0_err;
  input wire rd0_flush;

  // read client 1
  input wire rd1_cmd_valid;
  output wire rd1_cmd_ready;
  input wire [EZ_ADDR_W-1:0] rd1_cmd_addr;
  input wire [EZ_LEN_W-1:0] rd1_cmd_len;
  output wire rd1_valid;
  input wire rd1_ready;
  output wire [EZ_DATA_W-1:0] rd1_data;
  output wire rd1_last;
  output wire [EZ_BYTES_W-1:0] rd1_bytes;
  output wire rd1_err;
  input wire rd1_flush;
  input wire rd1_rewind;  // take back the newest command

  // read client 2
  input wire rd2_cmd_valid;
  output wire rd2_cmd_ready;
  input wire [EZ_ADDR_W-1:0] rd2_cmd_addr;
  input wire [EZ_LEN_W-1:0] rd2_cmd_len;
  output wire rd2_valid;
  input wire rd2_ready;
  output wire [EZ_DATA_W-1:0] rd2_data;
  output wire rd2_last;
  output wire [EZ_BYTES_W-1:0] rd2_bytes;
  output wire rd2_err;
  input wire rd2_flush;
  input wire rd2_rewind;  // take back the newest command

  // read client 3
  input wire rd3_cmd_valid;
  output wire rd3_cmd_ready;
  input wire [EZ_ADDR_W-1:0] rd3_cmd_addr;
  input wire [EZ_LEN_W-1:0] rd3_cmd_len;
  output wire rd3_valid;
  input wire rd3_ready;
  output wire [EZ_DATA_W-1:0] rd3_data;
  output wire rd3_last;
  output wire [EZ_BYTES_W-1:0] rd3_bytes;
  output wire rd3_err;
  input wire rd3_flush;
  input wire rd3_rewind;  // take back the newest command

  // write client 0
  input wire wr0_cmd_valid;
  output wire wr0_cmd_ready;
  input wire [EZ_ADDR_W-1:0] wr0_cmd_addr;
  input wire wr0_valid;
  output wire wr0_ready;
  input wire [EZ_DATA_W-1:0] wr0_data;
  input wire wr0_last;
  input wire [EZ_BYTES_W-1:0] wr0_bytes;
  output wire wr0_done_valid;
  output wire wr0_done_err;
  output wire [EZ_LEN_W-1:0] wr0_done_bytes;

  // write client 1
  input wire wr1_cmd_valid;
  output wire wr1_cmd_ready;
  input wire [EZ_ADDR_W-1:0] wr1_cmd_addr;
  input wire wr1_valid;
  output wire wr1_ready;
  input wire [EZ_DATA_W-1:0] wr1_data;
  input wire wr1_last;
  input wire [EZ_BYTES_W-1:0] wr1_bytes;
  output wire wr1_done_valid;
  output wire wr1_done_err;
  output wire [EZ_LEN_W-1:0] wr1_done_bytes;

  // write client 2
  input wire wr2_cmd_valid;
  output wire wr2_cmd_ready;
  input wire [EZ_ADDR_W-1:0] wr2_cmd_addr;
  input wire wr2_valid;
  output wire wr2_ready;
  input wire [EZ_DATA_W-1:0] wr2_data;
  input wire wr2_last;
  input wire [EZ_BYTES_W-1:0] wr2_bytes;
  output wire wr2_done_valid;
  output wire wr2_done_err;
  output wire [EZ_LEN_W-1:0] wr2_done_bytes;

  // CLIENT BUSES
  localparam integer RD_CLIENTS = 4;
  localparam integer WR_CLIENTS = 3;
  localparam [RD_CLIENTS*EZ_ID_W-1:0] RD_IDS = {
    EZ_ARID_HDR, EZ_ARID_DEC_BS, EZ_ARID_ENC_REC, EZ_ARID_DESC
  };
  localparam [WR_CLIENTS*EZ_ID_W-1:0] WR_IDS = {EZ_AWID_DEC_REC, EZ_AWID_ENC_BS, EZ_AWID_CPL};
  localparam integer AR_W = EZ_ID_W + EZ_ADDR_W + 8;
  localparam integer W_W = 1 + EZ_STRB_W + EZ_DATA_W;
  localparam integer ORDER_W = 2 + 5 + EZ_BYTES_W;
  localparam integer ORDER_DEPTH = 16;

  wire [RD_CLIENTS-1:0] rd_cmd_valid = {rd3_cmd_valid, rd2_cmd_valid, rd1_cmd_valid, rd0_cmd_valid};
  wire [RD_CLIENTS-1:0] rd_cmd_ready;
  wire [RD_CLIENTS*EZ_ADDR_W-1:0] rd_cmd_addr = {
    rd3_cmd_addr, rd2_cmd_addr, rd1_cmd_addr, rd0_cmd_addr
  };
  wire [RD_CLIENTS*EZ_LEN_W-1:0] rd_cmd_len = {rd3_cmd_len, rd2_cmd_len, rd1_cmd_len, rd0_cmd_len};
  wire [RD_CLIENTS-1:0] rd_valid;
  wire [RD_CLIENTS-1:0] rd_ready = {rd3_ready, rd2_ready, rd1_ready, rd0_ready};
  wire [RD_CLIENTS*EZ_DATA_W-1:0] rd_data;
  wire [RD_CLIENTS-1:0] rd_last;
  wire [RD_CLIENTS*EZ_BYTES_W-1:0] rd_bytes;
  wire [RD_CLIENTS-1:0] rd_err;
  wire [RD_CLIENTS-1:0] rd_flush = {rd3_flush, rd2_flush, rd1_flush, rd0_flush};
  wire [RD_CLIENTS-1:0] rd_rewind = {rd3_rewind, rd2_rewind, rd1_rewind, 1'b0};

  assign {rd3_cmd_ready, rd2_cmd_ready, rd1_cmd_ready, rd0_cmd_ready} = rd_cmd_ready;
  assign {rd3_valid, rd2_valid, rd1_valid, rd0_valid} = rd_valid;
  assign {rd3_data, rd2_data, rd1_data, rd0_data} = rd_data;
  assign {rd3_last, rd2_last, rd1_last, rd0_last} = rd_last;
  assign {rd3_bytes, rd2_bytes, rd1_bytes, rd0_bytes} = rd_bytes;
  assign {rd3_err, rd2_err, rd1_err, rd0_err} = rd_err;

  wire [WR_CLIENTS-1:0] wr_cmd_valid = {wr2_cmd_valid, wr1_cmd_valid, wr0_cmd_valid};
  wire [WR_CLIENTS-1:0] wr_cmd_ready;
  wire [WR_CLIENTS*EZ_ADDR_W-1:0] wr_cmd_addr = {wr2_cmd_addr, wr1_cmd_addr, wr0_cmd_addr};
  wire [WR_CLIENTS-1:0] wr_valid = {wr2_valid, wr1_valid, wr0_valid};
  wire [WR_CLIENTS-1:0] wr_ready;
  wire [WR_CLIENTS*EZ_DATA_W-1:0] wr_data = {wr2_data, wr1_data, wr0_data};
  wire [WR_CLIENTS-1:0] wr_last = {wr2_last, wr1_last, wr0_last};
  wire [WR_CLIENTS*EZ_BYTES_W-1:0] wr_bytes = {wr2_bytes, wr1_bytes, wr0_bytes};
  wire [WR_CLIENTS-1:0] wr_done_valid;
  wire [WR_CLIENTS-1:0] wr_done_err;
  wire [WR_CLIENTS*EZ_LEN_W-1:0] wr_done_bytes;

  assign {wr2_cmd_ready, wr1_cmd_ready, wr0_cmd_ready} = wr_cmd_ready;
  assign {wr2_ready, wr1_ready, wr0_ready} = wr_ready;
  assign {wr2_done_valid, wr1_done_valid, wr0_done_valid} = wr_done_valid;
  assign {wr2_done_err, wr1_done_err, wr0_done_err} = wr_done_err;
  assign {wr2_done_bytes, wr1_done_bytes, wr0_done_bytes} = wr_done_bytes;

  // READ CLIENTS
  wire [RD_CLIENTS-1:0] ar_req;
  wire [RD_CLIENTS*EZ_ADDR_W-1:0] ar_req_addr;
  wire [RD_CLIENTS*5-1:0] ar_req_beats;
  wire [RD_CLIENTS-1:0] ar_grant;
  wire [RD_CLIENTS-1:0] ar_grant_raw;
  wire [RD_CLIENTS-1:0] r_beat_valid;

  reg r_valid_reg;
  reg [EZ_ID_W-1:0] r_id_reg;
  reg [EZ_DATA_W-1:0] r_data_reg;
  reg r_err_reg;
  reg r_last_reg;

  genvar k;
  generate
    for (k = 0; k < RD_CLIENTS; k = k + 1) begin : g_rd
      // Clients 1 and 2 stream through 4 KB buffers. The others get 2 KB,
      // which on two register-file macros is smaller than 512 B of flops.
      localparam integer DEPTH = (k == 1 || k == 2) ? 256 : 128;

      assign r_beat_valid[k] = r_valid_reg && (r_id_reg == RD_IDS[k*EZ_ID_W+:EZ_ID_W]);

      ez_dma_rd_client #(
          .BUF_DEPTH(DEPTH),
          .TAG_DEPTH(16),
          .REWIND   ((k == 0) ? 0 : 1)
      ) u_client (
          .clk       (clk),
          .aresetn   (aresetn),
          .cmd_valid (rd_cmd_valid[k]),
          .cmd_ready (rd_cmd_ready[k]),
          .cmd_addr  (rd_cmd_addr[k*EZ_ADDR_W+:EZ_ADDR_W]),
          .cmd_len   (rd_cmd_len[k*EZ_LEN_W+:EZ_LEN_W]),
          .rd_valid  (rd_valid[k]),
          .rd_ready  (rd_ready[k]),
          .rd_data   (rd_data[k*EZ_DATA_W+:EZ_DATA_W]),
          .rd_last   (rd_last[k]),
          .rd_bytes  (rd_bytes[k*EZ_BYTES_W+:EZ_BYTES_W]),
          .rd_err    (rd_err[k]),
          .rd_flush  (rd_flush[k]),
          .rewind    (rd_rewind[k]),
          .req_valid (ar_req[k]),
          .req_addr  (ar_req_addr[k*EZ_ADDR_W+:EZ_ADDR_W]),
          .req_beats (ar_req_beats[k*5+:5]),
          .req_grant (ar_grant[k]),
          .beat_valid(r_beat_valid[k]),
          .beat_data (r_data_reg),
          .beat_err  (r_err_reg),
          .beat_last (r_last_reg)
      );
    end
  endgenerate

  // AR ARBITRATION
  wire ar_in_ready;
  wire ar_out_valid;
  wire [AR_W-1:0] ar_out;
  reg [AR_W-1:0] ar_in;

  ez_rr_arb #(
      .N(RD_CLIENTS)
  ) u_ar_arb (
      .clk    (clk),
      .aresetn(aresetn),
      .req    (ar_req),
      .advance(ar_in_ready),
      .grant  (ar_grant_raw)
  );

  assign ar_grant = ar_grant_raw & {RD_CLIENTS{ar_in_ready}};

  integer i;
  always @(*) begin
    ar_in = {AR_W{1'b0}};
    for (i = 0; i < RD_CLIENTS; i = i + 1) begin
      if (ar_grant_raw[i]) begin
        ar_in = {
          RD_IDS[i*EZ_ID_W+:EZ_ID_W],
          ar_req_addr[i*EZ_ADDR_W+:EZ_ADDR_W],
          3'd0,
          ar_req_beats[i*5+:5] - 5'd1
        };
      end
    end
  end

  ez_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (|ar_req),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arvalid = ar_out_valid;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = ar_out;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;

  // R INPUT
  // Every burst has its buffer space reserved, so R is never held.
  reg rready_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    r_id_reg   <= m_axi_rid;
    r_data_reg <= m_axi_rdata;
    r_err_reg  <= m_axi_rresp[1];
    r_last_reg <= m_axi_rlast;
  end

  assign m_axi_rready = rready_reg;

  // WRITE CLIENTS
  wire [WR_CLIENTS-1:0] aw_req;
  wire [WR_CLIENTS*EZ_ADDR_W-1:0] aw_req_addr;
  wire [WR_CLIENTS*5-1:0] aw_req_beats;
  wire [WR_CLIENTS*EZ_BYTES_W-1:0] aw_req_tail;
  wire [WR_CLIENTS-1:0] aw_grant;
  wire [WR_CLIENTS-1:0] aw_grant_raw;
  wire [WR_CLIENTS-1:0] w_data_valid;
  wire [WR_CLIENTS-1:0] w_data_pop;
  wire [WR_CLIENTS*EZ_DATA_W-1:0] w_data;
  wire [WR_CLIENTS-1:0] b_resp_valid;

  reg b_valid_reg;
  reg [EZ_ID_W-1:0] b_id_reg;
  reg b_err_reg;

  generate
    for (k = 0; k < WR_CLIENTS; k = k + 1) begin : g_wr
      localparam integer DEPTH = (k == 1 || k == 2) ? 256 : 128;

      assign b_resp_valid[k] = b_valid_reg && (b_id_reg == WR_IDS[k*EZ_ID_W+:EZ_ID_W]);

      ez_dma_wr_client #(
          .BUF_DEPTH(DEPTH),
          .TAG_DEPTH(16)
      ) u_client (
          .clk           (clk),
          .aresetn       (aresetn),
          .cmd_valid     (wr_cmd_valid[k]),
          .cmd_ready     (wr_cmd_ready[k]),
          .cmd_addr      (wr_cmd_addr[k*EZ_ADDR_W+:EZ_ADDR_W]),
          .wr_valid      (wr_valid[k]),
          .wr_ready      (wr_ready[k]),
          .wr_data       (wr_data[k*EZ_DATA_W+:EZ_DATA_W]),
          .wr_last       (wr_last[k]),
          .wr_bytes      (wr_bytes[k*EZ_BYTES_W+:EZ_BYTES_W]),
          .done_valid    (wr_done_valid[k]),
          .done_err      (wr_done_err[k]),
          .done_bytes    (wr_done_bytes[k*EZ_LEN_W+:EZ_LEN_W]),
          .req_valid     (aw_req[k]),
          .req_addr      (aw_req_addr[k*EZ_ADDR_W+:EZ_ADDR_W]),
          .req_beats     (aw_req_beats[k*5+:5]),
          .req_tail_bytes(aw_req_tail[k*EZ_BYTES_W+:EZ_BYTES_W]),
          .req_grant     (aw_grant[k]),
          .data_valid    (w_data_valid[k]),
          .data_pop      (w_data_pop[k]),
          .data_out      (w_data[k*EZ_DATA_W+:EZ_DATA_W]),
          .resp_valid    (b_resp_valid[k]),
          .resp_err      (b_err_reg)
      );
    end
  endgenerate

  // AW ARBITRATION
  wire aw_in_ready;
  wire aw_out_valid;
  wire [AR_W-1:0] aw_out;
  reg [AR_W-1:0] aw_in;
  reg [ORDER_W-1:0] order_in;
  reg aw_in_empty;
  wire order_in_ready;
  wire aw_path_ready = aw_in_ready && order_in_ready;

  ez_rr_arb #(
      .N(WR_CLIENTS)
  ) u_aw_arb (
      .clk    (clk),
      .aresetn(aresetn),
      .req    (aw_req),
      .advance(aw_path_ready),
      .grant  (aw_grant_raw)
  );

  assign aw_grant = aw_grant_raw & {WR_CLIENTS{aw_path_ready}};

  always @(*) begin
    aw_in = {AR_W{1'b0}};
    order_in = {ORDER_W{1'b0}};
    aw_in_empty = 1'b1;
    for (i = 0; i < WR_CLIENTS; i = i + 1) begin
      if (aw_grant_raw[i]) begin
        aw_in = {
          WR_IDS[i*EZ_ID_W+:EZ_ID_W],
          aw_req_addr[i*EZ_ADDR_W+:EZ_ADDR_W],
          3'd0,
          aw_req_beats[i*5+:5] - 5'd1
        };
        order_in = {i[1:0], aw_req_beats[i*5+:5], aw_req_tail[i*EZ_BYTES_W+:EZ_BYTES_W]};
        aw_in_empty = (aw_req_beats[i*5+:5] == 5'd0);
      end
    end
  end

  // Requests without beats only close a command and never reach the bus.
  wire aw_push = (|aw_req) && aw_path_ready && !aw_in_empty;

  ez_skid #(
      .WIDTH(AR_W)
  ) u_aw_skid (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awvalid = aw_out_valid;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_out;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;

  // W ORDER
  wire order_valid;
  wire [ORDER_W-1:0] order_out;
  wire order_pop;

  // FIFO occupancy that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ORDER_DEPTH):0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ez_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (aw_push),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_out),
      .count    (order_count)
  );

  wire [1:0] order_client = order_out[ORDER_W-1-:2];
  wire [4:0] order_beats = order_out[EZ_BYTES_W+:5];
  wire [EZ_BYTES_W-1:0] order_tail = order_out[EZ_BYTES_W-1:0];

  // W BEATS
  // A burst starts once its AW is on the bus, accepted or still offered. A
  // slave may hold AWREADY until it sees the data, so W must not wait for it.
  reg [5:0] aw_ahead_reg;  // AW handshakes less W bursts started, -1 at least
  reg [4:0] w_count_reg;
  wire w_in_ready;

  wire aw_done = m_axi_awvalid && m_axi_awready;
  wire w_first = (w_count_reg == 5'd0);
  wire w_last = (w_count_reg == order_beats - 5'd1);
  // one-hot select of the client that owns the head burst
  wire [WR_CLIENTS-1:0] w_sel = {order_client == 2'd2, order_client == 2'd1, order_client == 2'd0};
  wire w_data_ok = |(w_data_valid & w_sel);
  reg [EZ_DATA_W-1:0] w_beat;

  always @(*) begin
    w_beat = {EZ_DATA_W{1'b0}};
    for (i = 0; i < WR_CLIENTS; i = i + 1) begin
      if (w_sel[i]) w_beat = w_beat | w_data[i*EZ_DATA_W+:EZ_DATA_W];
    end
  end

  wire aw_shown = !aw_ahead_reg[5] && ((aw_ahead_reg != 6'd0) || m_axi_awvalid);
  wire w_go = order_valid && w_in_ready && w_data_ok && (!w_first || aw_shown);
  wire w_start = w_go && w_first;

  assign order_pop  = w_go && w_last;
  assign w_data_pop = {WR_CLIENTS{w_go}} & w_sel;

  always @(posedge clk) begin
    if (!aresetn) begin
      aw_ahead_reg <= 6'd0;
      w_count_reg  <= 5'd0;
    end else begin
      aw_ahead_reg <= aw_ahead_reg + {5'd0, aw_done} - {5'd0, w_start};
      if (w_go) w_count_reg <= w_last ? 5'd0 : w_count_reg + 5'd1;
    end
  end

  wire partial_tail = (order_tail != 5'd16);
  wire [EZ_STRB_W-1:0] tail_strb = (16'd1 << order_tail[3:0]) - 16'd1;
  wire [EZ_STRB_W-1:0] w_strb = (w_last && partial_tail) ? tail_strb : {EZ_STRB_W{1'b1}};

  wire w_out_valid;
  wire [W_W-1:0] w_out;

  ez_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (w_go),
      .in_ready (w_in_ready),
      .in_data  ({w_last, w_strb, w_beat}),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wvalid = w_out_valid;
  assign {m_axi_wlast, m_axi_wstrb, m_axi_wdata} = w_out;

  // B INPUT
  reg bready_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      bready_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      b_valid_reg <= m_axi_bvalid && bready_reg;
    end
  end

  always @(posedge clk) begin
    b_id_reg  <= m_axi_bid;
    b_err_reg <= m_axi_bresp[1];
  end

  assign m_axi_bready = bready_reg;

endmodule
