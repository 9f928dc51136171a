// RAM wrapper stand-in for proofs that answers every read with free data.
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

  // Read data is held until the next read, as the wrapper holds it. Its value
  // is left to the solver, which covers every descriptor and header the
  // memory could hold.
  (* anyseq *)wire [WIDTH-1:0] any_data;
  reg  [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) if (rd_en) rd_data_reg <= any_data;

  assign rd_data = rd_data_reg;

  wire unused_inputs = ^{wr_en, wr_addr, wr_data, rd_addr};

endmodule
