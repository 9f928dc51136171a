// Completion record writer on DMA write client 0, shared by both engines.
module ez_sched_cpl (
    clk,
    aresetn,
    enc_cpl_valid,
    enc_cpl_ready,
    enc_cpl_data,
    dec_cpl_valid,
    dec_cpl_ready,
    dec_cpl_data,
    q_cpl_base,
    q_cpl_size,
    q_cpl_tail,
    q_cpl_resize,
    q_cpl_move,
    wr0_cmd_valid,
    wr0_cmd_ready,
    wr0_cmd_addr,
    wr0_valid,
    wr0_ready,
    wr0_data,
    wr0_last,
    wr0_bytes,
    wr0_done_valid,
    wr0_done_err,
    wr0_done_bytes,
    event_valid,
    event_queue,
    event_fail,
    event_status,
    event_err_mb,
    q_cpl_issue
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  input wire enc_cpl_valid;
  output wire enc_cpl_ready;
  input wire [EZ_CPL_W-1:0] enc_cpl_data;
  input wire dec_cpl_valid;
  output wire dec_cpl_ready;
  input wire [EZ_CPL_W-1:0] dec_cpl_data;

  input wire [639:0] q_cpl_base;
  input wire [63:0] q_cpl_size;
  input wire [255:0] q_cpl_tail;
  input wire [15:0] q_cpl_resize;
  input wire [15:0] q_cpl_move;

  output wire wr0_cmd_valid;
  input wire wr0_cmd_ready;
  output wire [39:0] wr0_cmd_addr;
  output wire wr0_valid;
  input wire wr0_ready;
  output wire [127:0] wr0_data;
  output wire wr0_last;
  output wire [4:0] wr0_bytes;
  input wire wr0_done_valid;
  input wire wr0_done_err;
  input wire [31:0] wr0_done_bytes;

  output wire event_valid;
  output wire [3:0] event_queue;
  output wire event_fail;
  output wire [7:0] event_status;
  output wire [17:0] event_err_mb;
  output wire [255:0] q_cpl_issue;  // next slot each queue's record goes to

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_CMD = 2'd1;
  localparam [1:0] S_LOW = 2'd2;
  localparam [1:0] S_HIGH = 2'd3;
  localparam integer SLOTS = 4;

  reg [1:0] state_reg;
  reg [EZ_CPL_W-1:0] slot_record_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_busy_reg;  // taken from an engine and not yet counted
  reg [SLOTS-1:0] slot_formed_reg;  // address formed, response not yet back
  reg [SLOTS-1:0] slot_stale_reg;  // address formed before a move of its ring
  reg [SLOTS-1:0] slot_older_reg[0:SLOTS-1];  // slots picked before this one
  reg [1:0] write_slot_reg;  // record in S_CMD, S_LOW and S_HIGH
  reg [127:0] beat_reg;
  reg [39:0] addr_reg;
  reg turn_reg;  // decode goes first when set
  reg [15:0] issue_reg[0:15];

  // RECORD SLOTS
  // A record keeps its slot from its pick to its counted write response, so
  // that it can be written again after a CPL_BASE_HI or CPL_SIZE write.
  wire [15:0] ring_change = q_cpl_resize | q_cpl_move;
  wire [3:0] slot_queue[0:SLOTS-1];
  wire [SLOTS-1:0] slot_changed;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_queue[g]   = slot_record_reg[g][EZ_C_QUEUE+:4];
      assign slot_changed[g] = ring_change[slot_queue[g]];
    end
  endgenerate

  wire [3:0] record_queue = slot_queue[write_slot_reg];
  wire [1:0] free_slot = !slot_busy_reg[0] ? 2'd0 : !slot_busy_reg[1] ? 2'd1 :
      !slot_busy_reg[2] ? 2'd2 : 2'd3;

  // Records owed a write again go oldest first
  wire [SLOTS-1:0] slot_owed = slot_busy_reg & ~slot_formed_reg;
  wire [SLOTS-1:0] slot_oldest;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_oldest
      assign slot_oldest[g] = slot_owed[g] && ((slot_older_reg[g] & slot_owed) == {SLOTS{1'b0}});
    end
  endgenerate

  wire rewrite_valid = (slot_owed != {SLOTS{1'b0}});
  reg [1:0] rewrite_slot;

  integer o;
  always @(*) begin
    rewrite_slot = 2'd0;
    for (o = 0; o < SLOTS; o = o + 1) if (slot_oldest[o]) rewrite_slot = o[1:0];
  end

  // SOURCE CHOICE
  // Records owed a write go before engine records. Nothing starts while a
  // stale record waits for its response, because that record comes back owed
  // and may be older than the records owed before it.
  wire no_stale = (slot_stale_reg == {SLOTS{1'b0}});
  wire engine_open = (state_reg == S_IDLE) && no_stale && !rewrite_valid &&
      (slot_busy_reg != {SLOTS{1'b1}});
  wire take_dec = dec_cpl_valid && (turn_reg || !enc_cpl_valid);
  wire take_enc = enc_cpl_valid && !take_dec;
  wire engine_take = engine_open && (take_dec || take_enc);
  wire rewrite_take = (state_reg == S_IDLE) && no_stale && rewrite_valid;
  wire start = engine_take || rewrite_take;

  assign enc_cpl_ready = engine_open && take_enc;
  assign dec_cpl_ready = engine_open && take_dec;

  wire [EZ_CPL_W-1:0] pick_data = take_dec ? dec_cpl_data : enc_cpl_data;
  wire [1:0] start_slot = rewrite_valid ? rewrite_slot : free_slot;
  wire [3:0] start_queue = rewrite_valid ? slot_queue[rewrite_slot] : pick_data[EZ_C_QUEUE+:4];
  wire [127:0] start_beat = rewrite_valid ? slot_record_reg[rewrite_slot][127:0] : pick_data[127:0];
  wire [15:0] start_index = issue_reg[start_queue];
  wire [39:0] start_addr = q_cpl_base[40*start_queue+:40] + {19'd0, start_index, 5'd0};

  // Ring mask from the log2 size
  function [15:0] ring_mask;
    input [3:0] size_log2;
    begin
      ring_mask = (16'd1 << size_log2) - 16'd1;
    end
  endfunction

  wire out_push = (state_reg == S_HIGH) && wr0_ready;

  integer q;
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg      <= S_IDLE;
      write_slot_reg <= 2'd0;
      beat_reg       <= 128'd0;
      addr_reg       <= 40'd0;
      turn_reg       <= 1'b0;
      for (q = 0; q < 16; q = q + 1) issue_reg[q] <= 16'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg      <= S_CMD;
            write_slot_reg <= start_slot;
            beat_reg       <= start_beat;
            addr_reg       <= start_addr;
          end
          if (engine_take) turn_reg <= take_enc;
        end
        S_CMD:   if (wr0_cmd_ready) state_reg <= S_LOW;
        S_LOW: begin
          if (wr0_ready) begin
            state_reg <= S_HIGH;
            beat_reg  <= slot_record_reg[write_slot_reg][255:128];
          end
        end
        S_HIGH: begin
          if (wr0_ready) begin
            state_reg <= S_IDLE;
            if (!slot_stale_reg[write_slot_reg])
              issue_reg[record_queue] <= (issue_reg[record_queue] + 16'd1) & ring_mask(
                  q_cpl_size[4*record_queue+:4]
              );
          end
        end
        default: state_reg <= S_IDLE;
      endcase

      // A CPL_SIZE write restarts the ring at slot 0 and a CPL_BASE_HI write at
      // CPL_TAIL, past a response counted in the same cycle. Every record of
      // the queue not yet counted is written again from there.
      for (q = 0; q < 16; q = q + 1) begin
        if (q_cpl_resize[q]) issue_reg[q] <= 16'd0;
        else if (q_cpl_move[q])
          issue_reg[q] <= (q_cpl_tail[16*q+:16] + {15'd0, event_valid && event_queue == q[3:0]}) &
              ring_mask(q_cpl_size[4*q+:4]);
      end
    end
  end

  assign wr0_cmd_valid = (state_reg == S_CMD);
  assign wr0_cmd_addr  = addr_reg;
  assign wr0_valid     = (state_reg == S_LOW) || (state_reg == S_HIGH);
  assign wr0_data      = beat_reg;
  assign wr0_last      = (state_reg == S_HIGH);
  assign wr0_bytes     = 5'd16;

  // RECORDS AWAITING THEIR WRITE RESPONSE
  wire       out_valid;
  wire [1:0] done_slot;
  wire       out_in_ready;
  wire [2:0] out_count;

  ez_fifo #(
      .WIDTH(2),
      .DEPTH(SLOTS)
  ) u_outstanding (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (write_slot_reg),
      .out_valid(out_valid),
      .out_ready(wr0_done_valid),
      .out_data (done_slot),
      .count    (out_count)
  );

  // The response of a stale record is dropped with its error, and the record
  // is owed a write again. A response in the cycle of a move of its ring is
  // counted before the move, so the register write reaches no count.
  wire done = wr0_done_valid && out_valid;
  wire done_again = slot_stale_reg[done_slot];

  // SLOT STATE
  always @(posedge clk) begin
    if (engine_take) slot_record_reg[free_slot] <= pick_data;
  end

  integer s;
  always @(posedge clk) begin
    if (!aresetn) begin
      slot_busy_reg   <= {SLOTS{1'b0}};
      slot_formed_reg <= {SLOTS{1'b0}};
      slot_stale_reg  <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) slot_older_reg[s] <= {SLOTS{1'b0}};
    end else begin
      // A record started in the cycle of a move of its ring turns stale too.
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (start && start_slot == s[1:0]) slot_stale_reg[s] <= ring_change[start_queue];
        else if (slot_formed_reg[s] && slot_changed[s]) slot_stale_reg[s] <= 1'b1;
        if (engine_take) begin
          if (free_slot == s[1:0]) slot_older_reg[s] <= slot_busy_reg;
          else slot_older_reg[s][free_slot] <= 1'b0;
        end
      end
      if (start) slot_formed_reg[start_slot] <= 1'b1;
      if (engine_take) slot_busy_reg[free_slot] <= 1'b1;
      if (done) begin
        slot_formed_reg[done_slot] <= 1'b0;
        slot_stale_reg[done_slot]  <= 1'b0;
      end
      if (event_valid) slot_busy_reg[done_slot] <= 1'b0;
    end
  end

  assign event_valid = done && !done_again;
  assign event_queue = slot_queue[done_slot];
  wire [7:0] done_status = slot_record_reg[done_slot][EZ_C_STATUS+:8];
  assign event_status = wr0_done_err ? EZ_ST_BUS_ERR : done_status;
  assign event_fail   = wr0_done_err || (done_status != EZ_ST_OK);
  assign event_err_mb = wr0_done_err ? 18'd0 : slot_record_reg[done_slot][EZ_C_ERR_MB+:18];

  generate
    for (g = 0; g < 16; g = g + 1) begin : g_issue
      assign q_cpl_issue[16*g+:16] = issue_reg[g];
    end
  endgenerate

  // The write response byte count is always 32 here, and the slots bound the
  // FIFO, so it never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_done = ^{wr0_done_bytes, out_in_ready, out_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
