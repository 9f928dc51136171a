// Register file stand-in for proofs, with two queues on fixed rings and one write a cycle.
module ez_sched_regs (
    input  wire         clk,
    input  wire         aresetn,
    input  wire         port_resetn,
    input  wire [ 11:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    output wire [  1:0] s_axil_bresp,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    input  wire [ 11:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire         irq,
    output wire [ 15:0] q_enable,
    output wire [ 15:0] q_decode,
    output wire [ 15:0] q_batch,
    output wire [ 15:0] q_stream,
    output wire [ 63:0] q_weight,
    output wire [639:0] q_desc_base,
    output wire [ 63:0] q_desc_size,
    output wire [255:0] q_desc_tail,
    output wire [639:0] q_cpl_base,
    output wire [ 63:0] q_cpl_size,
    output wire [255:0] q_cpl_head,
    output wire [ 15:0] q_abort,
    output wire [ 15:0] q_disable,
    output wire [ 15:0] q_desc_resize,
    output wire [ 15:0] q_cpl_resize,
    output wire [ 15:0] q_cpl_move,
    output wire [  3:0] resize_log2,
    input  wire [255:0] q_desc_head,
    input  wire [255:0] q_cpl_tail,
    input  wire [ 15:0] q_cached,
    input  wire [ 15:0] q_running,
    input  wire [ 15:0] q_lookahead,
    input  wire [  7:0] enc_status,
    input  wire [  7:0] dec_status,
    input  wire [ 15:0] drop_inc,
    input  wire         cpl_event_valid,
    input  wire [  3:0] cpl_event_queue,
    input  wire         cpl_event_fail,
    input  wire [  7:0] cpl_event_status,
    input  wire [ 17:0] cpl_event_err_mb
);

  `include "ez_defs.vh"

`ifndef EZ_FV_DESC_LOG2
  `define EZ_FV_DESC_LOG2 2
`endif
`ifndef EZ_FV_CPL_LOG2
  `define EZ_FV_CPL_LOG2 1
`endif

  localparam integer USED = 2;
  localparam [3:0] DESC_LOG2 = `EZ_FV_DESC_LOG2;
  localparam [3:0] CPL_LOG2 = `EZ_FV_CPL_LOG2;

  // The wrapper presents AW and W together, and the write takes effect in the
  // next cycle as in the register file. Only CFG, DESC_TAIL and CPL_HEAD of
  // queues 0 and 1 are written, with full strobes. The ring bases and sizes
  // are fixed and every other queue stays disabled.
  wire write = s_axil_awvalid && s_axil_wvalid;
  wire [3:0] write_queue = s_axil_awaddr[9:6] - 4'd4;
  wire [5:0] write_offset = {s_axil_awaddr[5:2], 2'b00};

  reg [USED-1:0] enable_reg;
  reg [USED-1:0] decode_reg;
  reg [USED-1:0] batch_reg;
  reg [USED-1:0] abort_reg;
  reg [USED-1:0] disable_reg;
  reg [3:0] weight_reg[0:USED-1];
  reg [15:0] tail_reg[0:USED-1];
  reg [15:0] head_reg[0:USED-1];

  genvar g;
  generate
    for (g = 0; g < USED; g = g + 1) begin : g_queue
      wire hit = write && write_queue == g;
      always @(posedge clk) begin
        if (!aresetn) begin
          enable_reg[g]  <= 1'b0;
          decode_reg[g]  <= 1'b0;
          batch_reg[g]   <= 1'b0;
          abort_reg[g]   <= 1'b0;
          disable_reg[g] <= 1'b0;
          weight_reg[g]  <= 4'd0;
          tail_reg[g]    <= 16'd0;
          head_reg[g]    <= 16'd0;
        end else begin
          abort_reg[g]   <= 1'b0;
          disable_reg[g] <= 1'b0;
          if (hit && write_offset == EZ_QREG_CFG) begin
            weight_reg[g] <= s_axil_wdata[EZ_CFG_WEIGHT+:4];
            if (!enable_reg[g]) begin
              decode_reg[g] <= s_axil_wdata[EZ_CFG_DECODE];
              batch_reg[g]  <= s_axil_wdata[EZ_CFG_BATCH];
            end
            if (s_axil_wdata[EZ_CFG_ABORT]) begin
              enable_reg[g]  <= 1'b0;
              abort_reg[g]   <= 1'b1;
              disable_reg[g] <= 1'b1;
            end else begin
              enable_reg[g]  <= s_axil_wdata[EZ_CFG_ENABLE];
              disable_reg[g] <= enable_reg[g] && !s_axil_wdata[EZ_CFG_ENABLE];
            end
          end
          if (hit && write_offset == EZ_QREG_DESC_TAIL) tail_reg[g] <= s_axil_wdata[15:0];
          if (hit && write_offset == EZ_QREG_CPL_HEAD) head_reg[g] <= s_axil_wdata[15:0];
        end
      end

      // Queue 1 has its rings 4 KB above queue 0's
      assign q_desc_base[40*g+:40] = {27'd0, g[0], 12'h000};
      assign q_cpl_base[40*g+:40] = {27'd1, g[0], 12'h000};
      assign q_desc_size[4*g+:4] = DESC_LOG2;
      assign q_cpl_size[4*g+:4] = CPL_LOG2;
      assign q_weight[4*g+:4] = weight_reg[g];
      assign q_desc_tail[16*g+:16] = tail_reg[g];
      assign q_cpl_head[16*g+:16] = head_reg[g];
    end
  endgenerate

  assign q_enable = {14'd0, enable_reg};
  assign q_decode = {14'd0, decode_reg};
  assign q_batch = {14'd0, batch_reg};
  assign q_stream = 16'd0;
  assign q_abort = {14'd0, abort_reg};
  assign q_disable = {14'd0, disable_reg};
  assign q_desc_resize = 16'd0;
  assign q_cpl_resize = 16'd0;
  assign q_cpl_move = 16'd0;
  assign resize_log2 = 4'd0;
  assign q_desc_base[639:40*USED] = {(640 - 40 * USED) {1'b0}};
  assign q_cpl_base[639:40*USED] = {(640 - 40 * USED) {1'b0}};
  assign q_desc_size[63:4*USED] = {(64 - 4 * USED) {1'b0}};
  assign q_cpl_size[63:4*USED] = {(64 - 4 * USED) {1'b0}};
  assign q_weight[63:4*USED] = {(64 - 4 * USED) {1'b0}};
  assign q_desc_tail[255:16*USED] = {(256 - 16 * USED) {1'b0}};
  assign q_cpl_head[255:16*USED] = {(256 - 16 * USED) {1'b0}};

  assign s_axil_awready = 1'b1;
  assign s_axil_wready = 1'b1;
  assign s_axil_bresp = 2'b00;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = 32'd0;
  assign s_axil_rresp = 2'b00;
  assign s_axil_rvalid = 1'b0;
  assign irq = 1'b0;

  wire unused_inputs = ^{port_resetn, s_axil_awprot, s_axil_wstrb, s_axil_bready, s_axil_araddr,
      s_axil_arprot, s_axil_arvalid, s_axil_rready, q_desc_head, q_cpl_tail, q_cached, q_running,
      q_lookahead, enc_status, dec_status, drop_inc, cpl_event_valid, cpl_event_queue,
      cpl_event_fail, cpl_event_status, cpl_event_err_mb};

endmodule
