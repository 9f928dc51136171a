// Reset from unknown state of the gate netlist, with every control output checked for X.
module tb_gate_reset;
  localparam int RESET_CYCLES_DEFAULT = 1;
  localparam int IDLE_CYCLES = 32;
  localparam int CONTROL_W = 14;
  localparam int DATA_W = 658;

  logic clk = 1'b0;
  always #1.042 clk = ~clk;

  logic aresetn;

  // CONTROL OUTPUTS
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axis_tready;
  wire m_axis_tvalid;
  wire rate_resp_valid;
  wire irq;

  // DATA OUTPUTS
  wire [1:0] s_axil_bresp;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [127:0] m_axis_tdata;
  wire [3:0] m_axis_tid;
  wire m_axis_tlast;
  wire [191:0] rate_resp_cost;
  wire [3:0] rate_resp_queue;
  wire [17:0] rate_resp_mb_addr;

  ez_cabac_top dut (
      .clk              (clk),
      .aresetn          (aresetn),
      .s_axil_awaddr    (12'd0),
      .s_axil_awprot    (3'd0),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b0),
      .s_axil_araddr    (12'd0),
      .s_axil_arprot    (3'd0),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b0),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b0),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b0),
      .m_axi_bid        (4'd0),
      .m_axi_bresp      (2'd0),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (1'b0),
      .m_axi_rid        (4'd0),
      .m_axi_rdata      (128'd0),
      .m_axi_rresp      (2'd0),
      .m_axi_rlast      (1'b0),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .s_axis_tvalid    (1'b0),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (128'd0),
      .s_axis_tid       (4'd0),
      .s_axis_tlast     (1'b0),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b0),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tlast     (m_axis_tlast),
      .rate_query_valid (1'b0),
      .rate_query_ctx   (144'd0),
      .rate_query_bin   (16'd0),
      .rate_resp_valid  (rate_resp_valid),
      .rate_resp_cost   (rate_resp_cost),
      .rate_resp_queue  (rate_resp_queue),
      .rate_resp_mb_addr(rate_resp_mb_addr),
      .irq              (irq)
  );

  wire [CONTROL_W-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axis_tready,
    m_axis_tvalid,
    rate_resp_valid,
    irq
  };

  wire [DATA_W-1:0] data = {
    s_axil_bresp,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axis_tdata,
    m_axis_tid,
    m_axis_tlast,
    rate_resp_cost,
    rate_resp_queue,
    rate_resp_mb_addr
  };

  function automatic int unknown_bits(input logic [DATA_W-1:0] value, input int width);
    int count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++)
    if ($isunknown(value[bit_index])) count++;
    return count;
  endfunction

  int errors = 0;
  int reset_cycles = RESET_CYCLES_DEFAULT;
  int data_unknown;

  // Control outputs are sampled just before each rising edge.
  task automatic check_control(input string phase, input int cycle, input bit in_reset);
    @(negedge clk);
    if ($isunknown(control)) begin
      errors++;
      $display("ERROR %s cycle %0d: control outputs %b", phase, cycle, control);
    end else if (in_reset && control != '0) begin
      errors++;
      $display("ERROR %s cycle %0d: control outputs %b are not low under reset", phase, cycle,
               control);
    end
  endtask

  initial begin
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    aresetn = 1'b0;
    #0.5;
    $display("before the first edge: %0d of %0d control outputs unknown", unknown_bits(
             DATA_W'(control), CONTROL_W), CONTROL_W);
    @(posedge clk);
    for (int cycle = 1; cycle < reset_cycles; cycle++) begin
      check_control("reset", cycle, 1'b1);
      @(posedge clk);
    end
    check_control("reset", reset_cycles, 1'b1);
    aresetn = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) check_control("idle", cycle, 1'b0);

    data_unknown = unknown_bits(data, $bits(data));
    $display("after %0d reset cycles and %0d idle cycles: %0d of %0d data output bits unknown",
             reset_cycles, IDLE_CYCLES, data_unknown, $bits(data));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
