// RAM wrapper stand-in for bounded proofs that keeps the low bits of the first 16 words of each half.
module ez_ram_1r1w #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer ROWS = 16;  // per half
  localparam integer KEEP = 2;  // low bits kept of each word

  // A bounded run of fewer than 16 writes never reaches a higher row.
  reg checking_reg = 1'b0;
  always @(posedge clk) checking_reg <= 1'b1;

  always @(*) begin
    if (checking_reg && wr_en) assert (wr_addr[ADDR_W-2:0] < ROWS);
    if (checking_reg && rd_en) assert (rd_addr[ADDR_W-2:0] < ROWS);
  end

  // Same read and write timing as the wrapper, old data on a collision.
  reg [KEEP-1:0] mem_reg[0:2*ROWS-1];
  reg [KEEP-1:0] rd_data_reg;

  wire [4:0] wr_row = {wr_addr[ADDR_W-1], wr_addr[3:0]};
  wire [4:0] rd_row = {rd_addr[ADDR_W-1], rd_addr[3:0]};

  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_row] <= wr_data[KEEP-1:0];
    if (rd_en) rd_data_reg <= mem_reg[rd_row];
  end

  assign rd_data = {{(WIDTH - KEEP) {1'b0}}, rd_data_reg};

endmodule
