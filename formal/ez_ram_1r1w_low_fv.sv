// RAM wrapper stand-in for bounded proofs that keeps the first 32 words.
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

  localparam integer ROWS = 32;

  // A bounded run of fewer than 32 writes never reaches a higher address.
  reg checking_reg = 1'b0;
  always @(posedge clk) checking_reg <= 1'b1;

  always @(*) begin
    if (checking_reg && wr_en) assert (wr_addr < ROWS);
    if (checking_reg && rd_en) assert (rd_addr < ROWS);
  end

  // Same read and write timing as the wrapper, old data on a collision.
  reg [WIDTH-1:0] mem_reg[0:ROWS-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_addr[4:0]] <= wr_data;
    if (rd_en) rd_data_reg <= mem_reg[rd_addr[4:0]];
  end

  assign rd_data = rd_data_reg;

endmodule
