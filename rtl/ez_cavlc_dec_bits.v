// RBSP bit window of the CAVLC decoder and the search for the stop bit.
module ez_cavlc_dec_bits (
    clk,
    aresetn,
    clear,
    halt,
    scan,
    rbsp_valid,
    rbsp_ready,
    rbsp_data,
    rbsp_last,
    rbsp_bits,
    take_len,
    window,
    window_ok,
    pos,
    one_valid,
    one_pos,
    stop_known
);

  input wire clk;
  input wire aresetn;
  input wire clear;
  input wire halt;
  input wire scan;
  input wire rbsp_valid;
  output wire rbsp_ready;
  input wire [31:0] rbsp_data;
  input wire rbsp_last;
  input wire [5:0] rbsp_bits;
  // No element is longer than 63 bits, so bit 6 of the take is always clear
  // and the shifter has six stages.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [6:0] take_len;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [63:0] window;
  output wire window_ok;
  output wire [31:0] pos;
  output reg one_valid;
  output reg [31:0] one_pos;
  output reg stop_known;

  // A word is dropped only when more than 128 bits are buffered. From a lone
  // one bit, the longest read that fails on zeros is 98 bits (I_NxN with 16
  // modes, then a chroma mode of 32 zeros), so a dropped word is never read.
  localparam integer ACC_W = 160;
  localparam [7:0] ROOM_LIMIT = 8'd128;
  localparam [31:0] BASE_LAST = 32'hffff_ffe0;
  localparam [7:0] WINDOW_BITS = 8'd64;

  // ACCUMULATOR
  reg [ACC_W-1:0] acc_reg;
  reg [7:0] fill_reg;
  reg [31:0] pos_reg;
  reg active_reg;
  reg all_in_reg;  // the last word was taken
  reg gap_reg;  // a word was dropped while scanning
  reg [31:0] base_reg;  // stream position of the next word

  wire room = fill_reg <= ROOM_LIMIT;
  // A word that finds no room while the decoder waits for the stop bit is
  // only scanned, and only once the search below has seen every earlier
  // word. Every later word is scanned too, so bits never shift.
  wire settled;
  assign rbsp_ready = active_reg && !all_in_reg && ((room && !gap_reg) || (scan && settled));
  wire word_take = rbsp_valid && rbsp_ready;
  wire append = word_take && room && !gap_reg;

  wire [31:0] word_mask = rbsp_last ? ~(32'hffff_ffff >> rbsp_bits) : 32'hffff_ffff;
  wire [31:0] word_bits = rbsp_data & word_mask;
  wire [7:0] word_len = rbsp_last ? {2'b00, rbsp_bits} : 8'd32;
  wire [ACC_W-1:0] placed = {word_bits, {(ACC_W - 32) {1'b0}}} >> fill_reg;
  wire [ACC_W-1:0] merged = append ? (acc_reg | placed) : acc_reg;
  wire [7:0] fill_sum = fill_reg + (append ? word_len : 8'd0);
  wire [5:0] take = take_len[5:0];
  wire [7:0] take_ext = {2'b00, take};

  // POSITION
  // The take reaches only the low seven bits' adder, and its carry picks the
  // upper bits or their increment, which are ready from the register.
  wire [7:0] pos_low_sum = {1'b0, pos_reg[6:0]} + {2'b00, take};
  wire [24:0] pos_high_plus_one = pos_reg[31:7] + 25'd1;
  wire [24:0] pos_high_next = pos_low_sum[7] ? pos_high_plus_one : pos_reg[31:7];

  assign window = acc_reg[ACC_W-1-:64];
  assign window_ok = fill_reg >= WINDOW_BITS || all_in_reg || gap_reg;
  assign pos = pos_reg;

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      acc_reg <= {ACC_W{1'b0}};
      fill_reg <= 8'd0;
      pos_reg <= 32'd0;
      active_reg <= clear;
      all_in_reg <= 1'b0;
      gap_reg <= 1'b0;
      base_reg <= 32'd0;
    end else if (halt) begin
      active_reg <= 1'b0;
    end else begin
      acc_reg  <= merged << take;
      fill_reg <= (fill_sum > take_ext) ? fill_sum - take_ext : 8'd0;
      pos_reg  <= {pos_high_next, pos_low_sum[6:0]};
      if (word_take) begin
        if (base_reg != BASE_LAST) base_reg <= base_reg + 32'd32;
        if (rbsp_last) all_in_reg <= 1'b1;
        if (!append) gap_reg <= 1'b1;
      end
    end
  end

  // STOP BIT SEARCH
  // The last one bit seen so far is a lower bound of the stop bit's
  // position, and equals it once the last word has passed these stages.
  reg seen_valid_reg;
  reg seen_last_reg;
  reg [31:0] seen_bits_reg;
  reg [31:0] seen_base_reg;
  reg low_valid_reg;
  reg low_last_reg;
  reg low_one_reg;
  reg [4:0] low_offset_reg;
  reg [31:0] low_base_reg;

  assign settled = !seen_valid_reg && !low_valid_reg;

  reg [4:0] lowest;
  integer i;
  always @(*) begin
    lowest = 5'd0;
    for (i = 31; i >= 0; i = i - 1) if (seen_bits_reg[i]) lowest = i[4:0];
  end

  always @(posedge clk) begin
    if (!aresetn || clear) begin
      seen_valid_reg <= 1'b0;
      seen_last_reg <= 1'b0;
      seen_bits_reg <= 32'd0;
      seen_base_reg <= 32'd0;
      low_valid_reg <= 1'b0;
      low_last_reg <= 1'b0;
      low_one_reg <= 1'b0;
      low_offset_reg <= 5'd0;
      low_base_reg <= 32'd0;
      one_valid <= 1'b0;
      one_pos <= 32'd0;
      stop_known <= 1'b0;
    end else begin
      seen_valid_reg <= word_take;
      seen_last_reg <= word_take && rbsp_last;
      seen_bits_reg <= word_bits;
      seen_base_reg <= base_reg;

      low_valid_reg <= seen_valid_reg;
      low_last_reg <= seen_last_reg;
      low_one_reg <= seen_valid_reg && seen_bits_reg != 32'd0;
      low_offset_reg <= 5'd31 - lowest;
      low_base_reg <= seen_base_reg;

      if (low_one_reg) begin
        one_valid <= 1'b1;
        one_pos   <= low_base_reg + {27'd0, low_offset_reg};
      end
      if (low_valid_reg && low_last_reg) stop_known <= 1'b1;
    end
  end

endmodule
