// Head cache holding every queue's head descriptor and first 1,024 header bits.
module ez_head_cache (
    input wire clk,
    input wire aresetn,

    input wire [ 15:0] q_enable,
    input wire [ 15:0] q_decode,
    input wire [ 15:0] q_stream,
    input wire [639:0] q_desc_base,
    input wire [255:0] q_desc_head,
    input wire [ 15:0] q_posted,
    input wire [ 15:0] q_take,       // head descriptor picked
    input wire [ 15:0] q_drop,       // queue disabled or its head moved back
    input wire [ 15:0] q_block,      // rows still being read by the loader

    output wire         rd0_cmd_valid,
    input  wire         rd0_cmd_ready,
    output wire [ 39:0] rd0_cmd_addr,
    output wire [ 31:0] rd0_cmd_len,
    input  wire         rd0_valid,
    output wire         rd0_ready,
    input  wire [127:0] rd0_data,
    input  wire         rd0_last,
    input  wire [  4:0] rd0_bytes,
    input  wire         rd0_err,
    output wire         rd0_flush,

    input  wire         rd_en,
    input  wire [  7:0] rd_addr,
    output wire [127:0] rd_data,
    input  wire         copy_en,
    input  wire [  7:0] copy_addr,
    input  wire [127:0] copy_data,

    output wire [15:0] q_cached,
    output wire [15:0] q_desc_err,
    output wire [15:0] q_fetch_err
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CACHE_DEPTH = 208;  // 16 x 12 queue rows and two 8-row header slots
  localparam integer FILLS = 2;  // the read client holds two commands

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ADDR = 3'd1;
  localparam [2:0] S_DESC_CMD = 3'd2;
  localparam [2:0] S_DESC_DATA = 3'd3;
  localparam [2:0] S_HDR_CMD = 3'd4;
  localparam [2:0] S_HDR_DATA = 3'd5;
  localparam [2:0] S_ADDR_SUM = 3'd6;

  function [3:0] encode16;
    input [15:0] onehot;
    integer i;
    begin
      encode16 = 4'd0;
      for (i = 0; i < 16; i = i + 1) if (onehot[i]) encode16 = i[3:0];
    end
  endfunction

  // FILL STATE
  reg  [ 2:0] state_reg        [0:FILLS-1];
  reg  [ 3:0] queue_reg        [0:FILLS-1];
  reg  [ 3:0] beat_reg         [0:FILLS-1];
  reg         cancel_reg       [0:FILLS-1];
  reg         error_reg        [0:FILLS-1];
  reg         desc_bad_reg     [0:FILLS-1];
  reg  [39:0] cmd_addr_reg     [0:FILLS-1];
  reg  [15:0] head_reg         [0:FILLS-1];
  reg  [31:0] cmd_len_reg      [0:FILLS-1];
  reg  [12:0] hdr_bits_reg     [0:FILLS-1];
  reg  [39:0] hdr_addr_reg     [0:FILLS-1];
  reg  [15:0] cached_reg;
  reg  [15:0] desc_err_reg;
  reg  [15:0] fetch_err_reg;

  wire [ 1:0] fill_idle;
  wire [ 1:0] fill_cmd;
  wire [ 1:0] fill_header;
  wire [ 7:0] hdr_len          [0:FILLS-1];
  wire [15:0] fill_busy_queues;

  genvar f;
  generate
    for (f = 0; f < FILLS; f = f + 1) begin : g_fill_state
      assign fill_idle[f] = (state_reg[f] == S_IDLE);
      assign fill_cmd[f] = (state_reg[f] == S_DESC_CMD) || (state_reg[f] == S_HDR_CMD);
      assign fill_header[f] = (state_reg[f] == S_HDR_CMD);
    end
  endgenerate

  assign fill_busy_queues = (fill_idle[0] ? 16'd0 : (16'd1 << queue_reg[0])) |
      (fill_idle[1] ? 16'd0 : (16'd1 << queue_reg[1]));

  // QUEUE CHOICE
  wire [15:0] need = q_enable & q_posted & ~cached_reg & ~q_block & ~q_drop & ~fill_busy_queues;
  wire [15:0] need_grant;
  wire        start = (fill_idle != 2'b00) && (need != 16'd0);
  wire        start_fill = !fill_idle[0];
  wire [ 3:0] start_queue = encode16(need_grant);

  ez_rr_arb #(
      .N(16)
  ) u_fill_arb (
      .clk    (clk),
      .aresetn(aresetn),
      .req    (need),
      .advance(start),
      .grant  (need_grant)
  );

  // COMMANDS
  // A command offered on the client stays with its fill until it is taken.
  reg  cmd_lock_reg;
  reg  cmd_lock_fill_reg;
  wire order_in_ready;
  wire cmd_fill = cmd_lock_reg ? cmd_lock_fill_reg : !fill_cmd[0];
  wire cmd_fire = rd0_cmd_valid && rd0_cmd_ready;

  assign rd0_cmd_valid = (cmd_lock_reg || fill_cmd != 2'b00) && order_in_ready;
  // The header command's address and length are taken from the fields of the
  // descriptor as they were captured, so that no register waits on the last
  // descriptor beat.
  assign rd0_cmd_addr  = fill_header[cmd_fill] ? hdr_addr_reg[cmd_fill] : cmd_addr_reg[cmd_fill];
  assign rd0_cmd_len   = fill_header[cmd_fill] ? {24'd0, hdr_len[cmd_fill]} : cmd_len_reg[cmd_fill];
  assign rd0_flush     = 1'b0;

  always @(posedge clk) begin
    if (!aresetn) begin
      cmd_lock_reg      <= 1'b0;
      cmd_lock_fill_reg <= 1'b0;
    end else begin
      cmd_lock_reg      <= rd0_cmd_valid && !rd0_cmd_ready;
      cmd_lock_fill_reg <= cmd_fill;
    end
  end

  // Data returns in command order, so the oldest command names its fill
  wire owner_valid;
  wire owner;
  wire [1:0] order_count;

  ez_fifo #(
      .WIDTH(1),
      .DEPTH(FILLS)
  ) u_order (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (cmd_fire),
      .in_ready (order_in_ready),
      .in_data  (cmd_fill),
      .out_valid(owner_valid),
      .out_ready(rd0_valid && rd0_ready && rd0_last),
      .out_data (owner),
      .count    (order_count)
  );

  // DATA BEATS
  wire [2:0] owner_state = state_reg[owner];
  wire [3:0] owner_queue = queue_reg[owner];
  wire [3:0] owner_beat = beat_reg[owner];
  wire owner_in_data = owner_valid && ((owner_state == S_DESC_DATA) || (owner_state == S_HDR_DATA));
  wire owner_header = (owner_state == S_HDR_DATA);
  wire beat = rd0_valid && rd0_ready;
  wire beat_decode = q_decode[owner_queue];
  wire beat_stream = q_stream[owner_queue];
  wire [7:0] queue_row = {owner_queue, 3'd0} + {1'b0, owner_queue, 2'd0};
  wire [7:0] fill_row = queue_row + {4'd0, owner_beat} + (owner_header ? 8'd4 : 8'd0);

  // MBAFF ROW COUNT
  // An MBAFF picture needs pic_size_in_mbs to be a multiple of twice
  // pic_width_in_mbs. The first beat starts a long division of three steps a
  // cycle, and the last descriptor beat waits for its result.
  wire first_beat = beat && !owner_header && (owner_beat == 4'd0);
  reg rows_busy_reg;
  reg rows_mbaff_reg;
  reg rows_odd_reg;
  reg [2:0] rows_steps_reg;
  reg [17:0] rows_bits_reg;
  reg [8:0] rows_rem_reg;
  reg [9:0] rows_width_reg;
  reg [8:0] rows_rem;
  reg [9:0] rows_trial;
  integer rows_step;

  always @(*) begin
    rows_rem = rows_rem_reg;
    for (rows_step = 0; rows_step < 3; rows_step = rows_step + 1) begin
      rows_trial = {rows_rem, rows_bits_reg[17-rows_step]};
      rows_rem = (rows_trial >= rows_width_reg) ? rows_trial[8:0] - rows_width_reg[8:0] :
          rows_trial[8:0];
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      rows_busy_reg  <= 1'b0;
      rows_mbaff_reg <= 1'b0;
      rows_odd_reg   <= 1'b0;
      rows_steps_reg <= 3'd0;
      rows_bits_reg  <= 18'd0;
      rows_rem_reg   <= 9'd0;
      rows_width_reg <= 10'd0;
    end else if (first_beat) begin
      rows_busy_reg  <= rd0_data[EZ_D_MBAFF];
      rows_mbaff_reg <= rd0_data[EZ_D_MBAFF];
      rows_odd_reg   <= rd0_data[EZ_D_PIC_SIZE];
      rows_steps_reg <= 3'd5;
      rows_bits_reg  <= {1'b0, rd0_data[EZ_D_PIC_SIZE+1+:17]};
      rows_rem_reg   <= 9'd0;
      rows_width_reg <= rd0_data[EZ_D_WIDTH+:10];
    end else if (rows_busy_reg) begin
      rows_rem_reg   <= rows_rem;
      rows_bits_reg  <= {rows_bits_reg[14:0], 3'd0};
      rows_steps_reg <= rows_steps_reg - 3'd1;
      if (rows_steps_reg == 3'd0) rows_busy_reg <= 1'b0;
    end
  end

  wire rows_bad = rows_mbaff_reg && (rows_odd_reg || rows_rem_reg != 9'd0);
  wire rows_wait = rows_busy_reg && !owner_header && (owner_beat == 4'd3);

  assign rd0_ready = owner_in_data && !copy_en && !rows_wait;

  // Range checks on the beat holding each field
  wire field_pic = rd0_data[EZ_D_FIELD_PIC];
  wire mbaff = rd0_data[EZ_D_MBAFF];
  wire [EZ_DEPTH_W-1:0] depth_luma = rd0_data[EZ_D_DEPTH_LUMA+:EZ_DEPTH_W];
  wire [EZ_DEPTH_W-1:0] depth_chroma = rd0_data[EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W];
  wire [EZ_SLICE_QP_W-1:0] slice_qp = {rd0_data[EZ_D_SLICE_QP_SIGN], rd0_data[EZ_D_SLICE_QP+:6]};

  // SliceQPY from -QpBdOffsetY to 51, QpBdOffsetY = 6 * bit_depth_luma_minus8
  wire [EZ_SLICE_QP_W-1:0] qp_bd_offset = {1'b0, depth_luma, 2'b00} + {2'b00, depth_luma, 1'b0};
  wire [EZ_SLICE_QP_W-1:0] qp_magnitude = {EZ_SLICE_QP_W{1'b0}} - slice_qp;
  wire qp_bad = slice_qp[EZ_SLICE_QP_W-1] ? (qp_magnitude > qp_bd_offset) : (slice_qp > 7'd51);
  wire depth_bad = (depth_luma > EZ_DEPTH_MAX_MINUS8[EZ_DEPTH_W-1:0]) ||
      (depth_chroma > EZ_DEPTH_MAX_MINUS8[EZ_DEPTH_W-1:0]);

  reg beat_bad;
  always @(*) begin
    beat_bad = 1'b0;
    case (owner_beat[1:0])
      2'd0: begin
        if (rd0_data[EZ_D_SLICE_TYPE+:2] == 2'd3) beat_bad = 1'b1;
        if (!rd0_data[EZ_D_ENTROPY] && rd0_data[EZ_D_SLICE_TYPE+:2] != EZ_SLICE_I &&
            rd0_data[EZ_D_INIT_IDC+:2] == 2'd3)
          beat_bad = 1'b1;
        if (depth_bad || qp_bad) beat_bad = 1'b1;
        if (rd0_data[EZ_D_WIDTH+:10] == 10'd0 || rd0_data[EZ_D_WIDTH+:10] > 10'd512)
          beat_bad = 1'b1;
        if (rd0_data[EZ_D_FIRST_MB+:18] >= rd0_data[EZ_D_PIC_SIZE+:18]) beat_bad = 1'b1;
        // first_mb_in_slice counts pairs in MBAFF
        if (mbaff && ({rd0_data[EZ_D_FIRST_MB+:18], 1'b0} >= {1'b0, rd0_data[EZ_D_PIC_SIZE+:18]}))
          beat_bad = 1'b1;
        if (field_pic && mbaff) beat_bad = 1'b1;
        if (!rd0_data[EZ_D_DIRECT8X8] && (field_pic || mbaff)) beat_bad = 1'b1;
        if (!field_pic && (rd0_data[EZ_D_NREF0+4] || rd0_data[EZ_D_NREF1+4])) beat_bad = 1'b1;
      end
      2'd1: begin
        if (!beat_decode && rd0_data[EZ_D_HDR_BITS-128+:13] == 13'd0) beat_bad = 1'b1;
      end
      2'd2: begin
        if ((beat_decode || !beat_stream) && rd0_data[EZ_D_IN_LEN-256+:32] == 32'd0)
          beat_bad = 1'b1;
      end
      default: beat_bad = rows_bad;
    endcase
  end

  wire want_header = !beat_decode && !desc_bad_reg[owner] && !beat_bad && !error_reg[owner] &&
      !rd0_err && !cancel_reg[owner] && !q_drop[owner_queue];

  // FILL SEQUENCES
  generate
    for (f = 0; f < FILLS; f = f + 1) begin : g_fill
      wire mine = beat && (owner == f);
      wire [10:0] hdr_bytes = {1'b0, hdr_bits_reg[f][12:3]} + {10'd0, |hdr_bits_reg[f][2:0]};
      wire [7:0] hdr_cached_bytes = (hdr_bytes > 11'd128) ? 8'd128 : hdr_bytes[7:0];
      assign hdr_len[f] = hdr_cached_bytes;
      wire [39:0] desc_addr = cmd_addr_reg[f] + {18'd0, head_reg[f], 6'd0};

      always @(posedge clk) begin
        if (!aresetn) begin
          state_reg[f]    <= S_IDLE;
          queue_reg[f]    <= 4'd0;
          beat_reg[f]     <= 4'd0;
          cancel_reg[f]   <= 1'b0;
          error_reg[f]    <= 1'b0;
          desc_bad_reg[f] <= 1'b0;
          cmd_addr_reg[f] <= 40'd0;
          head_reg[f]     <= 16'd0;
          cmd_len_reg[f]  <= 32'd0;
          hdr_bits_reg[f] <= 13'd0;
          hdr_addr_reg[f] <= 40'd0;
        end else begin
          if (!fill_idle[f] && q_drop[queue_reg[f]]) cancel_reg[f] <= 1'b1;

          case (state_reg[f])
            S_IDLE: begin
              if (start && start_fill == f) begin
                state_reg[f]    <= S_ADDR;
                queue_reg[f]    <= start_queue;
                cmd_len_reg[f]  <= EZ_DESC_BYTES;
                cancel_reg[f]   <= 1'b0;
                error_reg[f]    <= 1'b0;
                desc_bad_reg[f] <= 1'b0;
                beat_reg[f]     <= 4'd0;
              end
            end

            // The ring base and head are selected in one cycle and added in
            // the next, to keep the 16-way choice out of the adder. A fill
            // dropped before its command is offered ends here, because the
            // ring it would read may already have been moved or resized.
            S_ADDR: begin
              cmd_addr_reg[f] <= q_desc_base[40*queue_reg[f]+:40];
              head_reg[f]     <= q_desc_head[16*queue_reg[f]+:16];
              state_reg[f]    <= q_drop[queue_reg[f]] ? S_IDLE : S_ADDR_SUM;
            end

            S_ADDR_SUM: begin
              cmd_addr_reg[f] <= desc_addr;
              state_reg[f]    <= q_drop[queue_reg[f]] ? S_IDLE : S_DESC_CMD;
            end

            S_DESC_CMD: if (cmd_fire && cmd_fill == f) state_reg[f] <= S_DESC_DATA;

            S_DESC_DATA: begin
              if (mine) begin
                beat_reg[f] <= beat_reg[f] + 4'd1;
                if (beat_bad) desc_bad_reg[f] <= 1'b1;
                if (rd0_err) error_reg[f] <= 1'b1;
                if (beat_reg[f] == 4'd1) begin
                  hdr_bits_reg[f] <= rd0_data[EZ_D_HDR_BITS-128+:13];
                  hdr_addr_reg[f] <= rd0_data[EZ_D_HDR_ADDR-128+:40];
                end
                if (rd0_last) begin
                  beat_reg[f]  <= 4'd0;
                  state_reg[f] <= want_header ? S_HDR_CMD : S_IDLE;
                end
              end
            end

            S_HDR_CMD: if (cmd_fire && cmd_fill == f) state_reg[f] <= S_HDR_DATA;

            S_HDR_DATA: begin
              if (mine) begin
                beat_reg[f] <= beat_reg[f] + 4'd1;
                if (rd0_err) error_reg[f] <= 1'b1;
                if (rd0_last) state_reg[f] <= S_IDLE;
              end
            end

            default: state_reg[f] <= S_IDLE;
          endcase
        end
      end
    end
  endgenerate

  // ENTRY FLAGS
  wire fill_end = beat && rd0_last && (owner_header || !want_header);
  wire fill_keep = fill_end && !cancel_reg[owner] && !q_drop[owner_queue];

  integer q;
  always @(posedge clk) begin
    if (!aresetn) begin
      cached_reg    <= 16'd0;
      desc_err_reg  <= 16'd0;
      fetch_err_reg <= 16'd0;
    end else begin
      for (q = 0; q < 16; q = q + 1) begin
        if (q_take[q] || q_drop[q]) cached_reg[q] <= 1'b0;
        else if (fill_keep && owner_queue == q[3:0]) begin
          cached_reg[q]    <= 1'b1;
          desc_err_reg[q]  <= desc_bad_reg[owner] || (!owner_header && beat_bad);
          fetch_err_reg[q] <= error_reg[owner] || rd0_err;
        end
      end
    end
  end

  // SRAM
  // Header slot copies from the loader win the write port, so fill beats wait.
  wire         wr_en = copy_en || beat;
  wire [  7:0] wr_addr = copy_en ? copy_addr : fill_row;
  wire [127:0] wr_data = copy_en ? copy_data : rd0_data;

  ez_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(CACHE_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // OUTPUTS
  assign q_cached    = cached_reg;
  assign q_desc_err  = desc_err_reg;
  assign q_fetch_err = fetch_err_reg;

  // Beat byte counts are implied by the command lengths.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bytes = ^{rd0_bytes, order_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
