// Read client data buffer whose newest command's beats can be taken back at once.
module ez_dma_rd_buf #(
    parameter integer WIDTH = 128,
    parameter integer DEPTH = 256
) (
    clk,
    aresetn,
    in_valid,
    in_slot,
    in_data,
    out_valid,
    out_ready,
    out_data,
    cons_slot,
    rewind,
    rewind_slot,
    count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH) + 1;

  input wire clk;
  input wire aresetn;

  input wire in_valid;
  input wire in_slot;  // command slot of the beat
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  input wire cons_slot;  // slot of the oldest command
  input wire rewind;  // drop every beat of rewind_slot, which are the newest
  input wire rewind_slot;
  output wire [COUNT_W-1:0] count;

  // RAM POINTERS
  // Beats of the oldest command lie ahead of the other command's in the RAM,
  // so the slot of the next word read is known from the per-slot counts.
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] ram_left_reg[0:1];
  reg rd_pending_reg;
  reg pending_slot_reg;
  reg [1:0] out_count_reg;
  reg out_head_reg;
  reg [WIDTH-1:0] out_data_reg[0:1];
  reg [1:0] out_slot_reg;

  wire pop = out_valid && out_ready;
  wire [COUNT_W-1:0] ram_count = ram_left_reg[0] + ram_left_reg[1];
  wire read_slot = (ram_left_reg[cons_slot] != {COUNT_W{1'b0}}) ? cons_slot : ~cons_slot;
  wire [2:0] out_claimed = {1'b0, out_count_reg} + {2'b00, rd_pending_reg} - {2'b00, pop};
  wire ram_rd = (ram_count != {COUNT_W{1'b0}}) && (out_claimed < 3'd2) && !rewind;
  wire [WIDTH-1:0] ram_rd_data;

  ez_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(in_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // REWIND
  // The rewound slot's beats are the newest in the RAM, behind them the word
  // in flight from the RAM and then the tail of the output registers.
  wire [PTR_W-1:0] rewind_beats = ram_left_reg[rewind_slot][PTR_W-1:0];
  wire pending_dropped = rewind && (pending_slot_reg == rewind_slot);
  wire out_tail = out_head_reg ^ out_count_reg[0];
  wire tail_last = out_head_reg ^ (out_count_reg == 2'd2);
  wire tail_dropped = (out_count_reg != 2'd0) && (out_slot_reg[tail_last] == rewind_slot);
  wire head_dropped = (out_count_reg == 2'd2) && (out_slot_reg[out_head_reg] == rewind_slot);
  wire [1:0] out_dropped = rewind ? ({1'b0, tail_dropped} + {1'b0, head_dropped && tail_dropped}) :
      2'd0;
  wire store = rd_pending_reg && !pending_dropped;

  integer s;
  always @(posedge clk) begin
    if (!aresetn) begin
      wr_ptr_reg       <= {PTR_W{1'b0}};
      rd_ptr_reg       <= {PTR_W{1'b0}};
      rd_pending_reg   <= 1'b0;
      pending_slot_reg <= 1'b0;
      for (s = 0; s < 2; s = s + 1) ram_left_reg[s] <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, in_valid} - (rewind ? rewind_beats : {PTR_W{1'b0}});
      if (ram_rd) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      rd_pending_reg <= ram_rd;
      if (ram_rd) pending_slot_reg <= read_slot;
      for (s = 0; s < 2; s = s + 1) begin
        if (rewind && rewind_slot == s[0]) begin
          ram_left_reg[s] <= {COUNT_W{1'b0}};
        end else begin
          ram_left_reg[s] <= ram_left_reg[s] + {{(COUNT_W - 1) {1'b0}}, in_valid && in_slot == s[0]} -
              {{(COUNT_W - 1) {1'b0}}, ram_rd && read_slot == s[0]};
        end
      end
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    if (!aresetn) begin
      out_count_reg <= 2'd0;
      out_head_reg  <= 1'b0;
      out_slot_reg  <= 2'b00;
    end else begin
      out_count_reg <= out_count_reg + {1'b0, store} - {1'b0, pop} - out_dropped;
      if (pop) out_head_reg <= ~out_head_reg;
      if (store) out_slot_reg[out_tail] <= pending_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (store) out_data_reg[out_tail] <= ram_rd_data;
  end

  assign out_valid = (out_count_reg != 2'd0);
  assign out_data = out_data_reg[out_head_reg];
  assign count = ram_count + {{(COUNT_W - 2) {1'b0}}, out_count_reg} +
      {{(COUNT_W - 1) {1'b0}}, rd_pending_reg};

endmodule
