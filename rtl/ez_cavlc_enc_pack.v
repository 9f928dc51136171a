// CAVLC bit accumulator, left-aligned codes in and bit tokens out.
module ez_cavlc_enc_pack (
    clk,
    aresetn,
    job_start,
    header_phase,
    first_beat,
    cd_valid,
    cd_ready,
    cd_kind,
    cd_value,
    cd_length,
    tok_valid,
    tok_ready,
    tok,
    done_valid,
    done_bits,
    done_cycles
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] CD_ALIGN = 2'd1;
  localparam [1:0] CD_END = 2'd2;

  localparam integer CODE_W = 96;
  localparam integer LEN_W = 7;
  localparam integer COUNT_W = 8;  // 0 to 128 bits held
  localparam integer ACC_W = 128;
  localparam integer TOKEN_BITS = 32;

  input wire clk;
  input wire aresetn;
  input wire job_start;
  input wire [2:0] header_phase;  // header_bits modulo 8
  input wire first_beat;
  input wire cd_valid;
  output wire cd_ready;
  input wire [1:0] cd_kind;
  input wire [CODE_W-1:0] cd_value;
  input wire [LEN_W-1:0] cd_length;
  output wire tok_valid;
  input wire tok_ready;
  output wire [EZ_TOK_W-1:0] tok;
  output reg done_valid;
  output reg [31:0] done_bits;
  output wire [31:0] done_cycles;

  reg  [   ACC_W-1:0] acc_reg;  // first bit in the MSB
  reg  [ COUNT_W-1:0] count_reg;
  reg  [        31:0] total_reg;
  reg                 ending_reg;
  reg                 stop_reg;
  reg                 running_reg;
  reg  [        31:0] cycles_reg;

  // TOKEN OUT
  // Tokens leave through a skid buffer, so the packer's ready never reaches the
  // accumulator's shift.
  wire                out_ready;
  wire                out_valid;
  reg  [EZ_TOK_W-1:0] out_tok;
  wire                full_token = (count_reg >= 8'd32);
  wire                last_token = ending_reg && !full_token && (count_reg != 8'd0);
  wire                end_token = ending_reg && (count_reg == 8'd0);
  wire [        31:0] head = acc_reg[ACC_W-1-:TOKEN_BITS];
  wire [         5:0] last_length = count_reg[5:0];
  wire [         5:0] last_shift = 6'd32 - last_length;

  assign out_valid = full_token || last_token || end_token;

  always @(*) begin
    out_tok = {EZ_TOK_W{1'b0}};
    if (end_token) begin
      out_tok[EZ_TOK_KIND+:3] = EZ_TOK_END;
      out_tok[0] = stop_reg;
    end else begin
      out_tok[EZ_TOK_KIND+:3] = EZ_TOK_BITS;
      out_tok[EZ_T_LEN+:6] = full_token ? 6'd32 : last_length;
      out_tok[31:0] = full_token ? head : head >> last_shift;
    end
  end

  // Two token registers behind a read pointer. The packer's ready arrives
  // late, so it moves only the pointer and the count and enables no data
  // register.
  reg [EZ_TOK_W-1:0] token_reg[0:1];
  reg [1:0] token_count_reg;
  reg write_ptr_reg;
  reg read_ptr_reg;
  wire token_in = out_valid && out_ready;
  wire token_out = tok_valid && tok_ready;

  assign out_ready = token_count_reg != 2'd2;
  assign tok_valid = token_count_reg != 2'd0;
  assign tok = token_reg[read_ptr_reg];

  always @(posedge clk) begin
    if (!aresetn) begin
      token_count_reg <= 2'd0;
      write_ptr_reg <= 1'b0;
      read_ptr_reg <= 1'b0;
    end else begin
      if (token_in) write_ptr_reg <= !write_ptr_reg;
      if (token_out) read_ptr_reg <= !read_ptr_reg;
      if (token_in && !token_out) token_count_reg <= token_count_reg + 2'd1;
      else if (token_out && !token_in) token_count_reg <= token_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (token_in) token_reg[write_ptr_reg] <= out_tok;
  end

  wire               out_take = out_valid && out_ready;
  wire               bits_out = out_take && !end_token;
  wire [  ACC_W-1:0] acc_after = bits_out ? acc_reg << TOKEN_BITS : acc_reg;
  wire [COUNT_W-1:0] count_after = !bits_out ? count_reg : full_token ? count_reg - 8'd32 : 8'd0;

  // CODE IN
  // An align code keeps as many of its bits as bring the RBSP, which starts
  // after the NAL header byte, to a byte boundary.
  wire [        2:0] position = header_phase + total_reg[2:0];
  wire [        2:0] align_length = 3'd0 - position;
  wire [ CODE_W-1:0] align_mask = ~({CODE_W{1'b1}} >> align_length);
  wire [  LEN_W-1:0] code_length = (cd_kind == CD_ALIGN) ? {4'd0, align_length} : cd_length;
  wire [ CODE_W-1:0] code_value = (cd_kind == CD_ALIGN) ? cd_value & align_mask : cd_value;

  // The code's length reaches only the low seven bits of the total, and
  // their carry picks the upper bits or their increment.
  wire [        7:0] total_low_sum = {1'b0, total_reg[6:0]} + {1'b0, code_length};
  wire [       24:0] total_high_plus_one = total_reg[31:7] + 25'd1;
  wire [       24:0] total_high_next = total_low_sum[7] ? total_high_plus_one : total_reg[31:7];

  assign cd_ready = !ending_reg && (count_after <= 8'd32);
  wire                    take = cd_valid && cd_ready;
  // The low bits of the shifted code fall past the accumulator and are zero.
  // A code is taken only with at most 32 bits held, so six bits of the count
  // place it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W+CODE_W-1:0] placed = {code_value, {ACC_W{1'b0}}} >> count_after[5:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      acc_reg <= {ACC_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      total_reg <= 32'd0;
      ending_reg <= 1'b0;
      stop_reg <= 1'b0;
    end else begin
      acc_reg   <= acc_after;
      count_reg <= count_after;
      if (take) begin
        if (cd_kind == CD_END) begin
          ending_reg <= 1'b1;
          stop_reg   <= cd_value[0];
        end else begin
          acc_reg   <= acc_after | placed[ACC_W+CODE_W-1-:ACC_W];
          count_reg <= count_after + {1'b0, code_length};
          total_reg <= {total_high_next, total_low_sum[6:0]};
        end
      end
      if (out_take && end_token) ending_reg <= 1'b0;
    end
  end

  // DONE
  // The packer's ready reaches only the done pulse. The bit count and the
  // cycle count are still from the end code on, and are read with the pulse.
  wire end_sent = tok_valid && tok_ready && tok[EZ_TOK_KIND+:3] == EZ_TOK_END;
  assign done_cycles = cycles_reg;

  always @(posedge clk) begin
    if (!aresetn || job_start) begin
      running_reg <= 1'b0;
      cycles_reg  <= 32'd0;
      done_valid  <= 1'b0;
      done_bits   <= 32'd0;
    end else begin
      done_valid <= 1'b0;
      done_bits  <= total_reg + {31'd0, stop_reg};
      if (first_beat && !running_reg) begin
        running_reg <= 1'b1;
        cycles_reg  <= 32'd1;
      end else if (running_reg) begin
        cycles_reg <= cycles_reg + 32'd1;
      end
      if (end_sent) begin
        running_reg <= 1'b0;
        done_valid  <= 1'b1;
      end
    end
  end

endmodule
