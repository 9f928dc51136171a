// Gathers packer bytes into 128-bit write beats and stops writing at the output capacity.
module ez_packer_out (
    clk,
    aresetn,
    start,
    capacity,
    in_valid,
    in_ready,
    in_data,
    in_count,
    in_last,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes,
    done_valid,
    done_bytes,
    done_overflow
);

  // Most shared definitions belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IN_BYTES = 6;
  localparam integer COUNT_W = 3;
  localparam integer BUF_BYTES = 32;
  localparam integer BUF_COUNT_W = 6;
  localparam [BUF_COUNT_W-1:0] BEAT_BYTES = 6'd16;
  localparam [BUF_COUNT_W-1:0] ROOM_LIMIT = 6'd26;  // BUF_BYTES - IN_BYTES

  input wire clk;
  input wire aresetn;
  input wire start;
  input wire [EZ_LEN_W-1:0] capacity;
  input wire in_valid;
  output wire in_ready;
  input wire [8*IN_BYTES-1:0] in_data;  // first byte in the bottom lane
  input wire [COUNT_W-1:0] in_count;
  input wire in_last;
  output wire wr_valid;
  input wire wr_ready;
  output wire [EZ_DATA_W-1:0] wr_data;
  output wire wr_last;
  output wire [EZ_BYTES_W-1:0] wr_bytes;
  output wire done_valid;
  output wire [EZ_LEN_W-1:0] done_bytes;
  output wire done_overflow;

  reg [8*BUF_BYTES-1:0] buf_reg;
  reg [BUF_COUNT_W-1:0] count_reg;
  reg final_reg;  // the job's last bytes are in the buffer
  reg sent_reg;  // the last beat has gone to the output register
  reg [EZ_LEN_W-1:0] room_reg;
  reg [EZ_LEN_W-1:0] written_reg;
  reg overflow_reg;
  reg wr_valid_reg;
  reg [EZ_DATA_W-1:0] wr_data_reg;
  reg wr_last_reg;
  reg [EZ_BYTES_W-1:0] wr_bytes_reg;
  reg done_valid_reg;

  // BEAT OUT
  wire out_free = !wr_valid_reg || wr_ready;
  wire beat_last = final_reg && (count_reg <= BEAT_BYTES);
  wire beat_ready = !sent_reg && (final_reg || (count_reg > BEAT_BYTES));
  wire emit = out_free && beat_ready;
  wire finish = wr_valid_reg && wr_ready && wr_last_reg;

  wire [BUF_COUNT_W-1:0] count_kept = !emit ? count_reg : beat_last ? {BUF_COUNT_W{1'b0}} :
      count_reg - BEAT_BYTES;
  wire [8*BUF_BYTES-1:0] buf_kept = emit ? {{EZ_DATA_W{1'b0}}, buf_reg[8*BUF_BYTES-1:EZ_DATA_W]} :
      buf_reg;

  // BYTES IN, CUT AT THE CAPACITY
  assign in_ready = !final_reg && (count_reg <= ROOM_LIMIT);
  wire take = in_valid && in_ready;
  // The compare is split by hand, so that it shares no carry chain with the
  // byte counts below.
  wire room_short = room_reg[EZ_LEN_W-1:COUNT_W] == {(EZ_LEN_W - COUNT_W) {1'b0}};
  wire cut = room_short && (room_reg[COUNT_W-1:0] < in_count);
  wire [COUNT_W-1:0] take_count = !take ? {COUNT_W{1'b0}} : cut ? room_reg[COUNT_W-1:0] : in_count;
  wire [8*IN_BYTES-1:0] take_mask = ~({8 * IN_BYTES{1'b1}} << {take_count, 3'b000});
  wire [8*BUF_BYTES-1:0] take_placed = {{8 * (BUF_BYTES - IN_BYTES) {1'b0}}, in_data & take_mask} <<
      {count_kept, 3'b000};

  // BYTE COUNTS
  // A take moves the counts by at most six, so the upper bits step by one at
  // most and their step is formed from the register alone.
  localparam integer COUNT_LOW_W = 4;

  wire [COUNT_LOW_W:0] room_low = {1'b0, room_reg[COUNT_LOW_W-1:0]} - {2'b0, take_count};
  wire [COUNT_LOW_W:0] written_low = {1'b0, written_reg[COUNT_LOW_W-1:0]} + {2'b0, take_count};
  wire [EZ_LEN_W-COUNT_LOW_W-1:0] room_high_down = room_reg[EZ_LEN_W-1:COUNT_LOW_W] - 1'b1;
  wire [EZ_LEN_W-COUNT_LOW_W-1:0] written_high_up = written_reg[EZ_LEN_W-1:COUNT_LOW_W] + 1'b1;
  wire [EZ_LEN_W-1:0] room_next = {
    room_low[COUNT_LOW_W] ? room_high_down : room_reg[EZ_LEN_W-1:COUNT_LOW_W],
    room_low[COUNT_LOW_W-1:0]
  };
  wire [EZ_LEN_W-1:0] written_next = {
    written_low[COUNT_LOW_W] ? written_high_up : written_reg[EZ_LEN_W-1:COUNT_LOW_W],
    written_low[COUNT_LOW_W-1:0]
  };

  always @(posedge clk) begin
    if (!aresetn) begin
      buf_reg <= {8 * BUF_BYTES{1'b0}};
      count_reg <= {BUF_COUNT_W{1'b0}};
      final_reg <= 1'b0;
      sent_reg <= 1'b0;
      room_reg <= {EZ_LEN_W{1'b0}};
      written_reg <= {EZ_LEN_W{1'b0}};
      overflow_reg <= 1'b0;
    end else if (start) begin
      buf_reg <= {8 * BUF_BYTES{1'b0}};
      count_reg <= {BUF_COUNT_W{1'b0}};
      final_reg <= 1'b0;
      sent_reg <= 1'b0;
      room_reg <= capacity;
      written_reg <= {EZ_LEN_W{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      buf_reg <= buf_kept | take_placed;
      count_reg <= count_kept + {{(BUF_COUNT_W - COUNT_W) {1'b0}}, take_count};
      room_reg <= room_next;
      written_reg <= written_next;
      if (take && cut) overflow_reg <= 1'b1;
      if (take && in_last) final_reg <= 1'b1;
      if (emit && beat_last) sent_reg <= 1'b1;
      if (finish) begin
        final_reg <= 1'b0;
        sent_reg  <= 1'b0;
      end
    end
  end

  // WRITE BEAT REGISTER
  always @(posedge clk) begin
    if (!aresetn) begin
      wr_valid_reg <= 1'b0;
      wr_data_reg <= {EZ_DATA_W{1'b0}};
      wr_last_reg <= 1'b0;
      wr_bytes_reg <= {EZ_BYTES_W{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= finish;
      if (emit) begin
        wr_valid_reg <= 1'b1;
        wr_data_reg  <= buf_reg[EZ_DATA_W-1:0];
        wr_last_reg  <= beat_last;
        wr_bytes_reg <= beat_last ? count_reg[EZ_BYTES_W-1:0] : BEAT_BYTES[EZ_BYTES_W-1:0];
      end else if (wr_ready) begin
        wr_valid_reg <= 1'b0;
      end
    end
  end

  assign wr_valid = wr_valid_reg;
  assign wr_data = wr_data_reg;
  assign wr_last = wr_last_reg;
  assign wr_bytes = wr_bytes_reg;
  assign done_valid = done_valid_reg;
  assign done_bytes = written_reg;
  assign done_overflow = overflow_reg;

endmodule
