// Register writes seen at an AXI4-Lite slave port, for the checkers that follow the queue registers.
module ez_axil_write_tap (
    input wire clk,
    input wire aresetn,

    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,

    output wire        write_now,  // both halves of a write have been taken
    output wire        write_queue_hit,
    output wire [ 3:0] write_queue,
    output wire [ 5:0] write_offset,
    output wire [31:0] write_data,
    output wire [ 3:0] write_strb,
    output wire [31:0] write_mask
);

  logic        aw_seen;
  logic [11:0] aw_addr;
  logic        w_seen;
  logic [31:0] w_data;
  logic [ 3:0] w_strb;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire [11:0] write_addr = aw_seen ? aw_addr : s_axil_awaddr;

  assign write_now = (aw_seen || aw_fire) && (w_seen || w_fire);
  assign write_data = w_seen ? w_data : s_axil_wdata;
  assign write_strb = w_seen ? w_strb : s_axil_wstrb;
  assign write_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  assign write_queue_hit = write_addr >= 12'h100 && write_addr < 12'h500;
  assign write_queue = 4'(({20'd0, write_addr} - 32'h100) >> 6);
  assign write_offset = {write_addr[5:2], 2'b00};

  always @(posedge clk) begin
    if (!aresetn) begin
      aw_seen <= 1'b0;
      w_seen  <= 1'b0;
    end else begin
      if (write_now) begin
        aw_seen <= 1'b0;
        w_seen  <= 1'b0;
      end else begin
        if (aw_fire) aw_seen <= 1'b1;
        if (w_fire) w_seen <= 1'b1;
      end
      if (aw_fire) aw_addr <= s_axil_awaddr;
      if (w_fire) begin
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
    end
  end

endmodule
