// Decoder front end that turns a slice NAL unit into 32-bit RBSP words from slice_data() on.
module ez_dec_front (
    clk,
    aresetn,
    job_start,
    job,
    rd_valid,
    rd_ready,
    rd_data,
    rd_last,
    rd_bytes,
    rd_err,
    rd_flush,
    rbsp_valid,
    rbsp_ready,
    rbsp_data,
    rbsp_last,
    rbsp_bits,
    fe_drain,
    fe_err_valid,
    fe_err_code,
    fe_done
);

  // Most shared definitions belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;
  input wire job_start;
  input wire [EZ_JOB_W-1:0] job;
  input wire rd_valid;
  output wire rd_ready;
  input wire [EZ_DATA_W-1:0] rd_data;
  input wire rd_last;
  input wire [EZ_BYTES_W-1:0] rd_bytes;
  input wire rd_err;
  output wire rd_flush;
  output wire rbsp_valid;
  input wire rbsp_ready;
  output wire [31:0] rbsp_data;
  output wire rbsp_last;
  output wire [5:0] rbsp_bits;
  input wire fe_drain;
  output wire fe_err_valid;
  output wire [7:0] fe_err_code;
  output wire fe_done;

  // SIZES
  localparam integer WORD_W = 32;
  localparam integer WORD_BYTES = 4;
  localparam integer COUNT_W = 3;
  localparam integer CHUNK_SEL_W = 2;
  localparam integer ACC_W = 64;
  localparam integer FILL_W = 7;
  localparam integer SKIP_W = EZ_HDR_BITS_W - 2;  // whole bytes up to 1,024
  localparam [CHUNK_SEL_W-1:0] LAST_CHUNK = 2'd3;
  localparam [FILL_W-1:0] FILL_WORD = 7'd32;
  localparam [COUNT_W-1:0] FULL_COUNT = 3'd4;

  // PARSE PHASES
  localparam integer PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_SEARCH = 2'd0;  // zero bytes and the start code
  localparam [PHASE_W-1:0] PH_NAL = 2'd1;  // NAL header byte
  localparam [PHASE_W-1:0] PH_PAYLOAD = 2'd2;
  localparam [PHASE_W-1:0] PH_STOP = 2'd3;

  localparam integer ZEROS_W = 2;
  localparam [ZEROS_W-1:0] ZEROS_PAIR = 2'd2;
  localparam [4:0] NAL_NON_IDR = 5'd1;
  localparam [4:0] NAL_IDR = 5'd5;

  // JOB FIELDS
  wire job_abort = job[EZ_J_ABORT];
  wire job_cabac = !job[EZ_J_DESC+EZ_D_ENTROPY];
  wire [EZ_HDR_BITS_W-1:0] job_hdr_bits = job[EZ_J_DESC+EZ_D_HDR_BITS+:EZ_HDR_BITS_W];
  wire [2:0] job_bit_offset = job_hdr_bits[2:0];
  wire [SKIP_W-1:0] job_hdr_bytes = {1'b0, job_hdr_bits[EZ_HDR_BITS_W-1:3]};
  wire job_partial = (job_bit_offset != 3'd0);

  reg active_reg;
  reg in_done_reg;  // the job's last beat was taken or flushed
  reg discard_reg;
  reg err_seen_reg;
  reg err_valid_reg;
  reg [7:0] err_code_reg;
  reg done_reg;

  wire start = job_start && !active_reg;

  // BEAT STAGE
  reg beat_valid_reg;
  reg [EZ_DATA_W-1:0] beat_data_reg;
  reg [EZ_BYTES_W-1:0] beat_bytes_reg;
  reg beat_last_reg;
  reg beat_err_reg;
  reg [CHUNK_SEL_W-1:0] chunk_reg;

  wire parse_accept;
  wire [CHUNK_SEL_W-1:0] last_byte_chunk = beat_bytes_reg[3:2] -
      {1'b0, beat_bytes_reg[1:0] == 2'b00};
  wire [CHUNK_SEL_W-1:0] final_chunk = !beat_last_reg ? LAST_CHUNK :
      (beat_bytes_reg == {EZ_BYTES_W{1'b0}}) ? {CHUNK_SEL_W{1'b0}} : last_byte_chunk;
  wire chunk_final = (chunk_reg == final_chunk);
  // The word of the current chunk is registered with its byte classes below,
  // so the parse loop starts from flops instead of the chunk select.
  reg [WORD_W-1:0] chunk_data_reg;
  wire [WORD_W-1:0] chunk_data = chunk_data_reg;

  wire [CHUNK_SEL_W-1:0] chunk_after = chunk_reg + 1'b1;
  wire [EZ_BYTES_W-1:0] after_base = {1'b0, chunk_after, 2'b00};
  wire [EZ_BYTES_W-1:0] after_left = beat_bytes_reg - after_base;
  wire [COUNT_W-1:0] after_count = !beat_last_reg ? FULL_COUNT :
      (beat_bytes_reg <= after_base) ? {COUNT_W{1'b0}} :
      (after_left >= {2'b00, FULL_COUNT}) ? FULL_COUNT : after_left[COUNT_W-1:0];
  wire [COUNT_W-1:0] first_count = !rd_last ? FULL_COUNT :
      (rd_bytes >= {2'b00, FULL_COUNT}) ? FULL_COUNT : rd_bytes[COUNT_W-1:0];

  wire job_end_chunk = beat_last_reg && chunk_final;

  wire chunk_take = beat_valid_reg && !discard_reg && parse_accept;
  wire beat_free = !beat_valid_reg || (chunk_take && chunk_final);
  // A drain flushes in its own cycle and ends the job, so fe_done follows at once.
  assign rd_ready = active_reg && !in_done_reg && !discard_reg && !fe_drain && beat_free;
  assign rd_flush = active_reg && !in_done_reg && (discard_reg || fe_drain);
  wire rd_take = rd_valid && rd_ready;

  // BYTE CLASSES OF THE NEXT CHUNK
  // The compares of each byte are registered with the chunk, so the parse
  // loop below only chains the flags.
  wire [WORD_W-1:0] next_word = rd_take ? rd_data[WORD_W-1:0] : beat_data_reg[WORD_W*chunk_after+:WORD_W];
  wire [COUNT_W-1:0] next_count = rd_take ? first_count : after_count;
  reg [WORD_BYTES-1:0] next_zero;
  reg [WORD_BYTES-1:0] next_one;
  reg [WORD_BYTES-1:0] next_three;
  reg [WORD_BYTES-1:0] next_nal;
  reg [WORD_BYTES-1:0] next_valid;
  integer b;

  always @(*) begin
    for (b = 0; b < WORD_BYTES; b = b + 1) begin
      next_zero[b] = (next_word[8*b+:8] == 8'h00);
      next_one[b] = (next_word[8*b+:8] == 8'h01);
      next_three[b] = (next_word[8*b+:8] == 8'h03);
      next_nal[b]   = !next_word[8*b+7] &&
          ((next_word[8*b+:5] == NAL_NON_IDR) || (next_word[8*b+:5] == NAL_IDR));
      next_valid[b] = (b < next_count);
    end
  end

  reg [WORD_BYTES-1:0] chunk_zero_reg;
  reg [WORD_BYTES-1:0] chunk_one_reg;
  reg [WORD_BYTES-1:0] chunk_three_reg;
  reg [WORD_BYTES-1:0] chunk_nal_reg;
  reg [WORD_BYTES-1:0] chunk_valid_reg;

  // START CODE, NAL HEADER AND EMULATION PREVENTION REMOVAL
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [ZEROS_W-1:0] zeros_reg;
  reg [ZEROS_W-1:0] zeros_next;
  reg [WORD_W-1:0] kept_data;  // first byte in the top lane
  reg [COUNT_W-1:0] kept_count;
  reg parse_err;
  reg [7:0] parse_code;
  reg [7:0] byte_value;
  integer i;

  always @(*) begin
    phase_next = phase_reg;
    zeros_next = zeros_reg;
    kept_data  = {WORD_W{1'b0}};
    kept_count = {COUNT_W{1'b0}};
    parse_err  = 1'b0;
    parse_code = EZ_ST_OK;
    byte_value = 8'd0;
    if (beat_err_reg) begin
      parse_err  = 1'b1;
      parse_code = EZ_ST_BUS_ERR;
    end else begin
      for (i = 0; i < WORD_BYTES; i = i + 1) begin
        byte_value = chunk_data[8*i+:8];
        if (chunk_valid_reg[i] && !parse_err) begin
          case (phase_next)
            PH_SEARCH: begin
              if (chunk_zero_reg[i]) begin
                if (zeros_next != ZEROS_PAIR) zeros_next = zeros_next + 1'b1;
              end else if (chunk_one_reg[i] && (zeros_next == ZEROS_PAIR)) begin
                phase_next = PH_NAL;
              end else begin
                parse_err  = 1'b1;
                parse_code = EZ_ST_DEC_START_CODE;
              end
            end
            PH_NAL: begin
              if (!chunk_nal_reg[i]) begin
                parse_err  = 1'b1;
                parse_code = EZ_ST_DEC_NAL_HDR;
              end else begin
                phase_next = PH_PAYLOAD;
                zeros_next = {ZEROS_W{1'b0}};
              end
            end
            PH_PAYLOAD: begin
              if ((zeros_next == ZEROS_PAIR) && chunk_three_reg[i]) begin
                zeros_next = {ZEROS_W{1'b0}};
              end else begin
                kept_data[WORD_W-1-8*kept_count[1:0]-:8] = byte_value;
                kept_count = kept_count + 1'b1;
                if (!chunk_zero_reg[i]) zeros_next = {ZEROS_W{1'b0}};
                else if (zeros_next != ZEROS_PAIR) zeros_next = zeros_next + 1'b1;
              end
            end
            default: begin
              kept_count = kept_count;
            end
          endcase
        end
      end
      if (job_end_chunk && !parse_err) begin
        if (phase_next == PH_SEARCH) begin
          parse_err  = 1'b1;
          parse_code = EZ_ST_DEC_START_CODE;
        end else if (phase_next == PH_NAL) begin
          parse_err  = 1'b1;
          parse_code = EZ_ST_DEC_TRUNC;
        end
      end
    end
    if (parse_err) begin
      kept_count = {COUNT_W{1'b0}};
      phase_next = PH_STOP;
    end else if (job_end_chunk) begin
      phase_next = PH_STOP;
    end
  end

  // PAYLOAD BYTE REGISTER
  reg pay_valid_reg;
  reg [WORD_W-1:0] pay_data_reg;
  reg [COUNT_W-1:0] pay_count_reg;
  reg pay_last_reg;
  wire bits_accept;
  assign parse_accept = !pay_valid_reg || bits_accept;
  wire pay_load = chunk_take && ((kept_count != {COUNT_W{1'b0}}) || job_end_chunk || parse_err);
  wire pay_take = pay_valid_reg && bits_accept;

  // HEADER SKIP AND ALIGNMENT CHECK
  reg [SKIP_W-1:0] skip_reg;
  reg check_reg;  // cabac_alignment_one_bits end the last skipped byte
  reg [2:0] offset_reg;
  reg offset_pending_reg;  // CAVLC slice_data() starts inside a byte

  wire [COUNT_W-1:0] skip_now = (skip_reg >= {{(SKIP_W - COUNT_W) {1'b0}}, pay_count_reg}) ?
      pay_count_reg : skip_reg[COUNT_W-1:0];
  wire [COUNT_W-1:0] pay_kept = pay_count_reg - skip_now;
  wire check_here = check_reg && (skip_reg != {SKIP_W{1'b0}}) &&
      (skip_reg <= {{(SKIP_W - COUNT_W) {1'b0}}, pay_count_reg});
  wire [1:0] check_index = skip_reg[1:0] - 1'b1;  // skip_reg is 1 to 4 here
  wire [7:0] check_byte = pay_data_reg[WORD_W-1-8*check_index-:8];
  wire [7:0] align_mask = 8'hff >> offset_reg;
  wire align_err = pay_take && check_here && ((check_byte & align_mask) != align_mask);
  wire [2:0] bit_drop = (offset_pending_reg && (pay_kept != {COUNT_W{1'b0}})) ? offset_reg : 3'd0;
  wire [5:0] drop_shift = {skip_now, 3'b000} + {3'b000, bit_drop};
  wire [WORD_W-1:0] pay_bits = pay_data_reg << drop_shift;
  wire [FILL_W-1:0] pay_len = {1'b0, pay_kept, 3'b000} - {4'd0, bit_drop};

  // RBSP WORDS
  reg [ACC_W-1:0] acc_reg;
  reg [FILL_W-1:0] fill_reg;
  reg final_reg;  // the job's last bits are in the accumulator
  reg closed_reg;  // the last word was taken or dropped

  wire word_full = (fill_reg > FILL_WORD);
  assign rbsp_valid = active_reg && !closed_reg && (word_full || final_reg);
  assign rbsp_last  = final_reg && !word_full;
  assign rbsp_bits  = rbsp_last ? fill_reg[5:0] : 6'd32;
  assign rbsp_data  = acc_reg[ACC_W-1-:WORD_W];
  wire word_take = rbsp_valid && rbsp_ready;

  assign bits_accept = active_reg && !final_reg && !closed_reg && (!word_full || rbsp_ready);

  wire [FILL_W-1:0] fill_kept = !word_take ? fill_reg : rbsp_last ? {FILL_W{1'b0}} :
      fill_reg - FILL_WORD;
  wire [ACC_W-1:0] acc_kept = !word_take ? acc_reg : rbsp_last ? {ACC_W{1'b0}} :
      {acc_reg[ACC_W-WORD_W-1:0], {WORD_W{1'b0}}};
  wire [ACC_W-1:0] pay_placed = {pay_bits, {(ACC_W - WORD_W) {1'b0}}} >> fill_kept;

  // ERRORS AND DISCARD
  wire err_now = align_err || (pay_load && parse_err);
  wire [7:0] err_code_now = align_err ? EZ_ST_DEC_SYNTAX : parse_code;
  wire report = err_now && !err_seen_reg && !discard_reg && !fe_drain;
  wire job_finished = active_reg && in_done_reg && !beat_valid_reg && !pay_valid_reg && closed_reg;

  always @(posedge clk) begin
    if (!aresetn) begin
      active_reg <= 1'b0;
      in_done_reg <= 1'b0;
      discard_reg <= 1'b0;
      err_seen_reg <= 1'b0;
      err_valid_reg <= 1'b0;
      err_code_reg <= EZ_ST_OK;
      done_reg <= 1'b0;
    end else begin
      err_valid_reg <= report;
      if (report) err_code_reg <= err_code_now;
      done_reg <= job_finished || fe_drain;
      if (start) begin
        active_reg   <= 1'b1;
        in_done_reg  <= 1'b0;
        discard_reg  <= job_abort;
        err_seen_reg <= 1'b0;
      end else if (active_reg) begin
        if (job_finished || fe_drain) active_reg <= 1'b0;
        if ((rd_take && rd_last) || rd_flush) in_done_reg <= 1'b1;
        if (report) err_seen_reg <= 1'b1;
        if (err_now || fe_drain) discard_reg <= 1'b1;
      end
    end
  end

  // BEAT REGISTER
  always @(posedge clk) begin
    if (!aresetn) begin
      beat_valid_reg <= 1'b0;
      beat_data_reg <= {EZ_DATA_W{1'b0}};
      beat_bytes_reg <= {EZ_BYTES_W{1'b0}};
      beat_last_reg <= 1'b0;
      beat_err_reg <= 1'b0;
      chunk_reg <= {CHUNK_SEL_W{1'b0}};
    end else if (start || err_now || fe_drain || discard_reg) begin
      beat_valid_reg <= 1'b0;
      chunk_reg <= {CHUNK_SEL_W{1'b0}};
    end else if (rd_take) begin
      beat_valid_reg <= 1'b1;
      beat_data_reg <= rd_data;
      beat_bytes_reg <= rd_bytes;
      beat_last_reg <= rd_last;
      beat_err_reg <= rd_err;
      chunk_reg <= {CHUNK_SEL_W{1'b0}};
    end else if (chunk_take) begin
      if (chunk_final) beat_valid_reg <= 1'b0;
      chunk_reg <= chunk_after;
    end
  end

  // CHUNK REGISTER
  always @(posedge clk) begin
    if (!aresetn) begin
      chunk_data_reg  <= {WORD_W{1'b0}};
      chunk_zero_reg  <= {WORD_BYTES{1'b0}};
      chunk_one_reg   <= {WORD_BYTES{1'b0}};
      chunk_three_reg <= {WORD_BYTES{1'b0}};
      chunk_nal_reg   <= {WORD_BYTES{1'b0}};
      chunk_valid_reg <= {WORD_BYTES{1'b0}};
    end else if (rd_take || chunk_take) begin
      chunk_data_reg  <= next_word;
      chunk_zero_reg  <= next_zero;
      chunk_one_reg   <= next_one;
      chunk_three_reg <= next_three;
      chunk_nal_reg   <= next_nal;
      chunk_valid_reg <= next_valid;
    end
  end

  // PARSE STATE AND PAYLOAD REGISTER
  always @(posedge clk) begin
    if (!aresetn) begin
      phase_reg <= PH_SEARCH;
      zeros_reg <= {ZEROS_W{1'b0}};
      pay_valid_reg <= 1'b0;
      pay_data_reg <= {WORD_W{1'b0}};
      pay_count_reg <= {COUNT_W{1'b0}};
      pay_last_reg <= 1'b0;
    end else if (start) begin
      phase_reg <= PH_SEARCH;
      zeros_reg <= {ZEROS_W{1'b0}};
      pay_valid_reg <= 1'b0;
    end else begin
      if (chunk_take) begin
        phase_reg <= phase_next;
        zeros_reg <= zeros_next;
      end
      if (align_err || fe_drain) begin
        pay_valid_reg <= 1'b0;
      end else if (pay_load) begin
        pay_valid_reg <= 1'b1;
        pay_data_reg  <= kept_data;
        pay_count_reg <= kept_count;
        pay_last_reg  <= job_end_chunk || parse_err;
      end else if (pay_take) begin
        pay_valid_reg <= 1'b0;
      end
    end
  end

  // SKIP STATE AND ACCUMULATOR
  always @(posedge clk) begin
    if (!aresetn) begin
      skip_reg <= {SKIP_W{1'b0}};
      check_reg <= 1'b0;
      offset_reg <= 3'd0;
      offset_pending_reg <= 1'b0;
      acc_reg <= {ACC_W{1'b0}};
      fill_reg <= {FILL_W{1'b0}};
      final_reg <= 1'b0;
      closed_reg <= 1'b1;
    end else if (start) begin
      skip_reg <= job_hdr_bytes + {{(SKIP_W - 1) {1'b0}}, job_cabac && job_partial};
      check_reg <= job_cabac && job_partial;
      offset_reg <= job_bit_offset;
      offset_pending_reg <= !job_cabac && job_partial;
      acc_reg <= {ACC_W{1'b0}};
      fill_reg <= {FILL_W{1'b0}};
      final_reg <= 1'b0;
      closed_reg <= job_abort;
    end else if (fe_drain) begin
      acc_reg <= {ACC_W{1'b0}};
      fill_reg <= {FILL_W{1'b0}};
      final_reg <= 1'b0;
      closed_reg <= 1'b1;
    end else begin
      acc_reg  <= acc_kept;
      fill_reg <= fill_kept;
      if (word_take && rbsp_last) closed_reg <= 1'b1;
      if (align_err) begin
        final_reg <= 1'b1;
      end else if (pay_take) begin
        skip_reg <= skip_reg - {{(SKIP_W - COUNT_W) {1'b0}}, skip_now};
        if (pay_kept != {COUNT_W{1'b0}}) offset_pending_reg <= 1'b0;
        acc_reg  <= acc_kept | pay_placed;
        fill_reg <= fill_kept + pay_len;
        if (pay_last_reg) final_reg <= 1'b1;
      end
    end
  end

  assign fe_err_valid = err_valid_reg;
  assign fe_err_code  = err_code_reg;
  assign fe_done      = done_reg;

endmodule
