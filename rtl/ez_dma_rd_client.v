// One DMA read client: command slots, burst splitter, credits and data buffer.
module ez_dma_rd_client #(
    parameter integer BUF_DEPTH = 256,
    parameter integer TAG_DEPTH = 16,
    parameter integer REWIND = 0  // the newest command can be taken back
) (
    clk,
    aresetn,
    cmd_valid,
    cmd_ready,
    cmd_addr,
    cmd_len,
    rd_valid,
    rd_ready,
    rd_data,
    rd_last,
    rd_bytes,
    rd_err,
    rd_flush,
    rewind,
    req_valid,
    req_addr,
    req_beats,
    req_grant,
    beat_valid,
    beat_data,
    beat_err,
    beat_last
);

  // Most shared definitions belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  // client commands
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [EZ_ADDR_W-1:0] cmd_addr;
  input wire [EZ_LEN_W-1:0] cmd_len;

  // client data
  output wire rd_valid;
  input wire rd_ready;
  output wire [EZ_DATA_W-1:0] rd_data;
  output wire rd_last;
  output wire [EZ_BYTES_W-1:0] rd_bytes;
  output wire rd_err;
  input wire rd_flush;
  input wire rewind;  // take back the newest command, which nothing has consumed

  // burst request to the AR arbiter
  output wire req_valid;
  output wire [EZ_ADDR_W-1:0] req_addr;
  output wire [4:0] req_beats;
  input wire req_grant;

  // R beats of this client
  input wire beat_valid;
  input wire [EZ_DATA_W-1:0] beat_data;
  input wire beat_err;
  input wire beat_last;

  localparam integer BEATS_W = EZ_LEN_W - 3;  // ceil(len / 16) fits with a carry
  localparam integer CREDIT_W = $clog2(BUF_DEPTH) + 1;
  localparam integer BUF_COUNT_W = $clog2(BUF_DEPTH) + 1;
  localparam integer TAG_COUNT_W = $clog2(TAG_DEPTH) + 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = BUF_DEPTH[CREDIT_W-1:0];
  localparam [4:0] BURST_BEATS = EZ_BURST_MAX[4:0];
  localparam [BEATS_W-1:0] ONE = 1;
  localparam [BEATS_W-1:0] TWO = 2;

  // COMMAND SLOTS
  reg [1:0] slot_valid_reg;
  reg [1:0] slot_flushed_reg;
  reg [1:0] slot_err_reg;
  reg [EZ_BYTES_W-1:0] slot_last_bytes_reg[0:1];
  reg [EZ_ADDR_W-1:0] slot_addr_reg[0:1];
  reg [BEATS_W-1:0] slot_issue_left_reg[0:1];
  reg [BEATS_W-1:0] slot_cons_left_reg[0:1];
  reg [BEATS_W-1:0] slot_owed_reg[0:1];  // requested and not yet taken, cons less issue left
  reg [1:0] slot_one_reg;  // slot_cons_left_reg is 1
  reg [1:0] slot_zero_reg;  // slot_cons_left_reg is 0
  reg accept_ptr_reg;
  reg issue_ptr_reg;
  reg cons_ptr_reg;

  // burst candidate
  reg cand_valid_reg;
  reg cand_slot_reg;
  reg [EZ_ADDR_W-1:0] cand_addr_reg;
  reg [4:0] cand_beats_reg;

  reg [CREDIT_W-1:0] credit_reg;

  // REWIND
  // A rewind takes effect one cycle after the request. The newest command is
  // then the one in the slot before the accept pointer. Its bursts still in
  // flight are counted, and that many bursts of the slot are dropped as they
  // return, which works because bursts of one client return in order. The
  // buffer space it held is given back at once.
  reg rewind_reg;
  reg [TAG_COUNT_W-1:0] slot_flight_reg[0:1];  // bursts granted and not yet returned
  reg [TAG_COUNT_W-1:0] slot_drop_reg[0:1];  // returning bursts to drop
  reg [CREDIT_W-1:0] slot_held_reg[0:1];  // buffer space of each slot, granted and not popped
  wire rewind_slot = ~accept_ptr_reg;
  // The space of the rewound slot is all buffered or in flight, since nothing
  // of it has been consumed.
  wire [CREDIT_W-1:0] rewind_credit = rewind_reg ? slot_held_reg[rewind_slot] : {CREDIT_W{1'b0}};

  // BUFFERS
  wire buf_out_valid;
  wire [EZ_DATA_W-1:0] buf_out_data;
  wire buf_pop;
  wire buf_in_valid;
  // Space is reserved before a burst is issued, so a beat always finds room.
  /* verilator lint_off UNUSEDSIGNAL */
  wire buf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire tag_in_ready;
  wire tag_out_valid;
  wire tag_out_slot;

  // FIFO occupancy that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUF_COUNT_W-1:0] buf_count;
  wire [TAG_COUNT_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (REWIND != 0) begin : g_rewind_buf
      ez_dma_rd_buf #(
          .WIDTH(EZ_DATA_W),
          .DEPTH(BUF_DEPTH)
      ) u_buf (
          .clk        (clk),
          .aresetn    (aresetn),
          .in_valid   (buf_in_valid),
          .in_slot    (tag_out_slot),
          .in_data    (beat_data),
          .out_valid  (buf_out_valid),
          .out_ready  (buf_pop),
          .out_data   (buf_out_data),
          .cons_slot  (cons_ptr_reg),
          .rewind     (rewind_reg),
          .rewind_slot(rewind_slot),
          .count      (buf_count)
      );
      assign buf_in_ready = 1'b1;
      assign buf_in_valid = beat_valid && (slot_drop_reg[tag_out_slot] == {TAG_COUNT_W{1'b0}}) &&
          !(rewind_reg && (tag_out_slot == rewind_slot));
    end else begin : g_fifo_buf
      ez_fifo #(
          .WIDTH(EZ_DATA_W),
          .DEPTH(BUF_DEPTH)
      ) u_buf (
          .clk      (clk),
          .aresetn  (aresetn),
          .in_valid (buf_in_valid),
          .in_ready (buf_in_ready),
          .in_data  (beat_data),
          .out_valid(buf_out_valid),
          .out_ready(buf_pop),
          .out_data (buf_out_data),
          .count    (buf_count)
      );
      assign buf_in_valid = beat_valid;
    end
  endgenerate

  // Slot of every burst in flight, in issue order.
  ez_fifo #(
      .WIDTH(1),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (req_grant),
      .in_ready (tag_in_ready),
      .in_data  (cand_slot_reg),
      .out_valid(tag_out_valid),
      .out_ready(beat_valid && beat_last),
      .out_data (tag_out_slot),
      .count    (tag_count)
  );

  // CONSUMER SIDE
  wire cons_slot = cons_ptr_reg;
  wire cons_valid = slot_valid_reg[cons_slot];
  wire cons_flushed = slot_flushed_reg[cons_slot];
  wire [BEATS_W-1:0] cons_left = slot_cons_left_reg[cons_slot];
  // The counts of 1 and 0 are kept as flags, because the consumer's last,
  // valid and pop all hang on them.
  wire cons_is_last = slot_one_reg[cons_slot];
  wire cons_empty = slot_zero_reg[cons_slot];

  assign rd_valid = buf_out_valid && cons_valid && !cons_flushed;
  assign rd_data  = buf_out_data;
  assign rd_last  = cons_is_last;
  assign rd_bytes = cons_is_last ? slot_last_bytes_reg[cons_slot] : 5'd16;
  assign rd_err   = cons_is_last && slot_err_reg[cons_slot];

  wire rd_take = rd_valid && rd_ready;
  wire drain = buf_out_valid && cons_valid && cons_flushed && !cons_empty;
  assign buf_pop = rd_take || drain;

  wire cons_done = (rd_take && cons_is_last) || (cons_valid && cons_flushed && cons_empty);

  // A flush goes to the oldest command not yet flushed. One in the cycle that
  // takes the last beat marks a slot that is freed in the same cycle, so it
  // does nothing.
  wire flush_slot = cons_flushed ? ~cons_slot : cons_slot;
  wire flush_hit = rd_flush && slot_valid_reg[flush_slot] && !slot_flushed_reg[flush_slot];

  // ISSUE SIDE
  // The next burst of each slot is sized from that slot's own registers, and
  // the issue pointer only picks between the two results, so that its fan-out
  // stays out of the size, address and count arithmetic.
  wire issue_slot = issue_ptr_reg;
  wire [BEATS_W-1:0] issue_left = slot_issue_left_reg[issue_slot];
  wire issue_blocked = flush_hit && (flush_slot == issue_slot);
  wire issue_has_beats = slot_valid_reg[issue_slot] && (issue_left != {BEATS_W{1'b0}});

  wire [4:0] slot_beats[0:1];
  wire [1:0] slot_issue_done;
  wire [EZ_ADDR_W-1:0] slot_addr_next[0:1];
  wire [BEATS_W-1:0] slot_left_next[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_issue
      wire [EZ_ADDR_W-1:0] addr = slot_addr_reg[b];
      wire [BEATS_W-1:0] left = slot_issue_left_reg[b];

      // Beats up to the 4 KB boundary, 1 to 256.
      wire [8:0] page_beats = 9'd256 - {1'b0, addr[11:4]};
      wire left_is_small = (left < {{(BEATS_W - 5) {1'b0}}, BURST_BEATS});
      wire [4:0] burst_cap = left_is_small ? left[4:0] : BURST_BEATS;
      wire [4:0] beats = (page_beats < {4'd0, burst_cap}) ? page_beats[4:0] : burst_cap;
      assign slot_beats[b] = beats;
      assign slot_issue_done[b] = (left == {{(BEATS_W - 5) {1'b0}}, beats});

      // A burst never crosses a 4 KB page, so the page number either stays or
      // steps by one, and its increment is taken from the register alone.
      wire [EZ_ADDR_W-13:0] page = addr[EZ_ADDR_W-1:12];
      wire [EZ_ADDR_W-13:0] page_next = page + 1'b1;
      wire [8:0] offset_next = {1'b0, addr[11:4]} + {4'd0, beats};
      assign slot_addr_next[b] = {offset_next[8] ? page_next : page, offset_next[7:0], addr[3:0]};

      // The same split for the count: the upper part only ever steps down by one.
      wire [BEATS_W-6:0] left_high = left[BEATS_W-1:5];
      wire [BEATS_W-6:0] left_high_less = left_high - 1'b1;
      wire [5:0] left_low_next = {1'b0, left[4:0]} - {1'b0, beats};
      assign slot_left_next[b] = {
        left_low_next[5] ? left_high_less : left_high, left_low_next[4:0]
      };
    end
  endgenerate

  wire [EZ_ADDR_W-1:0] issue_addr = slot_addr_reg[issue_slot];
  wire [4:0] new_beats = slot_beats[issue_slot];

  wire cand_free = !cand_valid_reg || req_grant;
  wire cand_load = cand_free && issue_has_beats && !issue_blocked && !rewind_reg;
  wire cand_flushed = flush_hit && cand_valid_reg && (cand_slot_reg == flush_slot) && !req_grant;

  wire credit_ok = (credit_reg >= {{(CREDIT_W - 5) {1'b0}}, cand_beats_reg});
  wire cand_rewound = rewind_reg && (cand_slot_reg == rewind_slot);
  assign req_valid = cand_valid_reg && credit_ok && tag_in_ready && !cand_rewound;
  assign req_addr  = cand_addr_reg;
  assign req_beats = cand_beats_reg;

  // Beats that a flush leaves to drain: those requested and not yet taken
  // (owed), less a candidate that goes unrequested and a beat taken in the
  // same cycle. Every case is worked out from registers for both slots, and
  // the grant, the pop and the slot choice only select among them, because
  // they arrive late from the arbiter and the consumer.
  wire [BEATS_W-1:0] flush_keep[0:1];
  wire [1:0] flush_one;
  wire [1:0] flush_zero;
  wire [1:0] cons_two;
  wire [BEATS_W-1:0] owed_next[0:1];

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_flush
      wire cand_here = cand_valid_reg && (cand_slot_reg == k) && !req_grant;
      wire pop_here = buf_pop && (cons_slot == k);
      wire [BEATS_W-1:0] owed = slot_owed_reg[k];

      // The low five bits take the candidate and the pop, which arrive late,
      // and only borrow from or carry into the upper part, whose values are
      // ready early.
      wire [BEATS_W-6:0] owed_high = owed[BEATS_W-1:5];
      wire [BEATS_W-6:0] owed_high_less = owed_high - 1'b1;
      wire [BEATS_W-6:0] owed_high_more = owed_high + 1'b1;
      wire owed_high_zero = (owed_high == {(BEATS_W - 5) {1'b0}});
      wire owed_high_one = (owed_high == {{(BEATS_W - 6) {1'b0}}, 1'b1});
      wire [4:0] owed_sub = cand_here ? cand_beats_reg : 5'd0;
      wire [5:0] keep_low = {1'b0, owed[4:0]} + {1'b0, ~owed_sub} + {5'd0, !pop_here};
      wire keep_borrow = !keep_low[5];
      wire keep_high_zero = keep_borrow ? owed_high_one : owed_high_zero;
      assign flush_keep[k] = {keep_borrow ? owed_high_less : owed_high, keep_low[4:0]};
      assign flush_one[k]  = keep_high_zero && (keep_low[4:0] == 5'd1);
      assign flush_zero[k] = keep_high_zero && (keep_low[4:0] == 5'd0);
      assign cons_two[k]   = (slot_cons_left_reg[k] == TWO);

      // A burst formed for this slot adds to what is owed, a beat taken
      // removes one.
      wire [4:0] owed_add = (cand_load && (issue_slot == k)) ? slot_beats[k] : 5'd0;
      wire [6:0] owed_low = {2'b00, owed[4:0]} + {2'b00, owed_add} - {6'd0, pop_here};
      assign owed_next[k] = {
        owed_low[6] ? owed_high_less : (owed_low[5] ? owed_high_more : owed_high), owed_low[4:0]
      };
    end
  endgenerate

  // COMMAND ACCEPT
  assign cmd_ready = !slot_valid_reg[accept_ptr_reg] && !rewind_reg;
  wire cmd_take = cmd_valid && cmd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EZ_LEN_W:0] cmd_len_round = {1'b0, cmd_len} + 33'd15;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_W-1:0] cmd_beats = cmd_len_round[EZ_LEN_W:4];
  wire [EZ_BYTES_W-1:0] cmd_last_bytes = (cmd_len[3:0] == 4'd0) ? 5'd16 : {1'b0, cmd_len[3:0]};

  // SLOT STATE
  integer s;
  always @(posedge clk) begin
    if (!aresetn) begin
      slot_valid_reg   <= 2'b00;
      slot_flushed_reg <= 2'b00;
      slot_err_reg     <= 2'b00;
      accept_ptr_reg   <= 1'b0;
      issue_ptr_reg    <= 1'b0;
      cons_ptr_reg     <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        slot_issue_left_reg[s] <= {BEATS_W{1'b0}};
        slot_cons_left_reg[s]  <= {BEATS_W{1'b0}};
      end
      slot_one_reg  <= 2'b00;
      slot_zero_reg <= 2'b11;
    end else begin

      // accept
      if (cmd_take) begin
        slot_valid_reg[accept_ptr_reg]      <= 1'b1;
        slot_flushed_reg[accept_ptr_reg]    <= 1'b0;
        slot_err_reg[accept_ptr_reg]        <= 1'b0;
        slot_last_bytes_reg[accept_ptr_reg] <= cmd_last_bytes;
        slot_addr_reg[accept_ptr_reg]       <= cmd_addr;
        slot_issue_left_reg[accept_ptr_reg] <= cmd_beats;
        slot_cons_left_reg[accept_ptr_reg]  <= cmd_beats;
        slot_one_reg[accept_ptr_reg]        <= (cmd_beats == ONE);
        slot_zero_reg[accept_ptr_reg]       <= (cmd_beats == {BEATS_W{1'b0}});
        accept_ptr_reg                      <= ~accept_ptr_reg;
      end

      // issue
      if (cand_load) begin
        slot_addr_reg[issue_slot] <= slot_addr_next[issue_slot];
        slot_issue_left_reg[issue_slot] <= slot_left_next[issue_slot];
        if (slot_issue_done[issue_slot]) issue_ptr_reg <= ~issue_ptr_reg;
      end

      // A flush of the command being issued hands the issue side to the next.
      // With nothing left to issue the pointer already waits on the next one.
      if (flush_hit && (flush_slot == issue_slot) && (issue_left != {BEATS_W{1'b0}})) begin
        issue_ptr_reg <= ~issue_ptr_reg;
      end

      // bus errors of the burst at the head of the tags
      if (buf_in_valid && beat_err && tag_out_valid) slot_err_reg[tag_out_slot] <= 1'b1;

      // consume, flush
      if (buf_pop) begin
        slot_cons_left_reg[cons_slot] <= cons_left - {{(BEATS_W - 1) {1'b0}}, 1'b1};
        slot_one_reg[cons_slot] <= cons_two[cons_slot];
        slot_zero_reg[cons_slot] <= cons_is_last;
      end
      if (flush_hit) begin
        slot_flushed_reg[flush_slot] <= 1'b1;
        slot_issue_left_reg[flush_slot] <= {BEATS_W{1'b0}};
        slot_cons_left_reg[flush_slot] <= flush_keep[flush_slot];
        slot_one_reg[flush_slot] <= flush_one[flush_slot];
        slot_zero_reg[flush_slot] <= flush_zero[flush_slot];
      end

      if (cons_done) begin
        slot_valid_reg[cons_slot] <= 1'b0;
        cons_ptr_reg <= ~cons_ptr_reg;
      end

      // rewind, with no accept and no candidate load in its cycle
      if (rewind_reg) begin
        slot_valid_reg[rewind_slot] <= 1'b0;
        slot_issue_left_reg[rewind_slot] <= {BEATS_W{1'b0}};
        accept_ptr_reg <= rewind_slot;
        // The older command keeps the issue side only while it has bursts
        // left, and a flush in this cycle leaves it none.
        issue_ptr_reg <= (slot_valid_reg[accept_ptr_reg] &&
            (slot_issue_left_reg[accept_ptr_reg] != {BEATS_W{1'b0}}) &&
            !(flush_hit && (flush_slot == accept_ptr_reg))) ? accept_ptr_reg : rewind_slot;
      end

    end
  end

  // OWED BEATS
  always @(posedge clk) begin
    if (!aresetn) begin
      slot_owed_reg[0] <= {BEATS_W{1'b0}};
      slot_owed_reg[1] <= {BEATS_W{1'b0}};
    end else begin
      for (s = 0; s < 2; s = s + 1) begin
        if (cmd_take && accept_ptr_reg == s[0]) slot_owed_reg[s] <= {BEATS_W{1'b0}};
        else if (flush_hit && flush_slot == s[0]) slot_owed_reg[s] <= flush_keep[s];
        else slot_owed_reg[s] <= owed_next[s];
      end
    end
  end

  // CANDIDATE AND CREDITS
  always @(posedge clk) begin
    if (!aresetn) begin
      cand_valid_reg <= 1'b0;
      credit_reg     <= CREDIT_FULL;
    end else begin
      if (cand_load) cand_valid_reg <= 1'b1;
      else if (req_grant || cand_flushed || cand_rewound) cand_valid_reg <= 1'b0;
      credit_reg <= credit_reg - (req_grant ? {{(CREDIT_W - 5) {1'b0}}, cand_beats_reg} : {CREDIT_W{1'b0}})
          + {{(CREDIT_W - 1) {1'b0}}, buf_pop} + rewind_credit;
    end
  end

  // REWIND STATE
  wire burst_end = beat_valid && beat_last;

  always @(posedge clk) begin
    if (!aresetn) begin
      rewind_reg <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        slot_held_reg[s]   <= {CREDIT_W{1'b0}};
        slot_flight_reg[s] <= {TAG_COUNT_W{1'b0}};
        slot_drop_reg[s]   <= {TAG_COUNT_W{1'b0}};
      end
    end else begin
      rewind_reg <= rewind && (REWIND != 0);
      for (s = 0; s < 2; s = s + 1) begin
        slot_flight_reg[s] <= slot_flight_reg[s] + {{(TAG_COUNT_W - 1) {1'b0}}, req_grant && cand_slot_reg == s[0]} -
            {{(TAG_COUNT_W - 1) {1'b0}}, burst_end && tag_out_slot == s[0]};
        if (rewind_reg && rewind_slot == s[0]) begin
          slot_held_reg[s] <= {CREDIT_W{1'b0}};
          // Every burst of the slot still in flight is dropped, less one that
          // ends in this cycle.
          slot_drop_reg[s] <= slot_flight_reg[s] -
              {{(TAG_COUNT_W - 1) {1'b0}}, burst_end && tag_out_slot == s[0]};
        end else begin
          slot_held_reg[s] <= slot_held_reg[s] +
              ((req_grant && cand_slot_reg == s[0]) ? {{(CREDIT_W - 5) {1'b0}}, cand_beats_reg} :
              {CREDIT_W{1'b0}}) - {{(CREDIT_W - 1) {1'b0}}, buf_pop && cons_slot == s[0]};
          if (burst_end && tag_out_slot == s[0] && slot_drop_reg[s] != {TAG_COUNT_W{1'b0}})
            slot_drop_reg[s] <= slot_drop_reg[s] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cand_load) begin
      cand_slot_reg  <= issue_slot;
      cand_addr_reg  <= issue_addr;
      cand_beats_reg <= new_beats;
    end
  end

endmodule
