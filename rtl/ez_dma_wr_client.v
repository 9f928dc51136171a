// One DMA write client: data buffer, burst builder and response tracking.
module ez_dma_wr_client #(
    parameter integer BUF_DEPTH = 256,
    parameter integer TAG_DEPTH = 16
) (
    clk,
    aresetn,
    cmd_valid,
    cmd_ready,
    cmd_addr,
    wr_valid,
    wr_ready,
    wr_data,
    wr_last,
    wr_bytes,
    done_valid,
    done_err,
    done_bytes,
    req_valid,
    req_addr,
    req_beats,
    req_tail_bytes,
    req_grant,
    data_valid,
    data_pop,
    data_out,
    resp_valid,
    resp_err
);

  // Most shared definitions belong to other units.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  // client commands and data
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [EZ_ADDR_W-1:0] cmd_addr;
  input wire wr_valid;
  output wire wr_ready;
  input wire [EZ_DATA_W-1:0] wr_data;
  input wire wr_last;
  input wire [EZ_BYTES_W-1:0] wr_bytes;
  output wire done_valid;
  output wire done_err;
  output wire [EZ_LEN_W-1:0] done_bytes;

  // burst request to the AW arbiter, a zero-beat request carries no burst
  output wire req_valid;
  output wire [EZ_ADDR_W-1:0] req_addr;
  output wire [4:0] req_beats;
  output wire [EZ_BYTES_W-1:0] req_tail_bytes;
  input wire req_grant;

  // W data of this client
  output wire data_valid;
  input wire data_pop;
  output wire [EZ_DATA_W-1:0] data_out;

  // B responses of this client
  input wire resp_valid;
  input wire resp_err;

  localparam integer BEATS_W = EZ_LEN_W - 3;
  localparam integer AVAIL_W = $clog2(BUF_DEPTH) + 1;
  localparam integer BUF_COUNT_W = $clog2(BUF_DEPTH) + 1;
  localparam integer TAG_COUNT_W = $clog2(TAG_DEPTH) + 1;
  localparam integer END_W = BEATS_W + EZ_BYTES_W + EZ_LEN_W;
  localparam integer REC_W = 2 + EZ_LEN_W;
  localparam [4:0] BURST_BEATS = EZ_BURST_MAX[4:0];

  // INPUT SIDE
  wire buf_in_ready;
  wire cmd_out_valid;
  wire [EZ_ADDR_W-1:0] cmd_out_addr;
  wire cmd_pop;
  wire end_in_ready;
  wire end_out_valid;
  wire [END_W-1:0] end_out;
  wire end_pop;

  reg [BEATS_W-1:0] in_beats_reg;
  reg [EZ_LEN_W-1:0] in_bytes_reg;

  assign wr_ready = buf_in_ready && end_in_ready;
  wire wr_take = wr_valid && wr_ready;

  // A last beat with no bytes closes the command without being stored.
  wire wr_store = wr_take && !(wr_last && (wr_bytes == 5'd0));
  wire [BEATS_W-1:0] end_beats = in_beats_reg + {{(BEATS_W - 1) {1'b0}}, wr_store};
  wire [EZ_BYTES_W-1:0] end_tail_bytes = (wr_bytes == 5'd0) ? 5'd16 : wr_bytes;
  wire [EZ_LEN_W-1:0] end_bytes = in_bytes_reg + {{(EZ_LEN_W - EZ_BYTES_W) {1'b0}}, wr_bytes};

  always @(posedge clk) begin
    if (!aresetn) begin
      in_beats_reg <= {BEATS_W{1'b0}};
      in_bytes_reg <= {EZ_LEN_W{1'b0}};
    end else if (wr_take) begin
      if (wr_last) begin
        in_beats_reg <= {BEATS_W{1'b0}};
        in_bytes_reg <= {EZ_LEN_W{1'b0}};
      end else begin
        in_beats_reg <= end_beats;
        in_bytes_reg <= in_bytes_reg + 32'd16;
      end
    end
  end

  // FIFO occupancy that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUF_COUNT_W-1:0] buf_count;
  wire [1:0] cmd_count;
  wire [2:0] end_count;
  wire [TAG_COUNT_W-1:0] rec_count;
  wire [TAG_COUNT_W-1:0] resp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ez_fifo #(
      .WIDTH(EZ_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (wr_store),
      .in_ready (buf_in_ready),
      .in_data  (wr_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_out),
      .count    (buf_count)
  );

  ez_fifo #(
      .WIDTH(EZ_ADDR_W),
      .DEPTH(2)
  ) u_cmds (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd_addr),
      .out_valid(cmd_out_valid),
      .out_ready(cmd_pop),
      .out_data (cmd_out_addr),
      .count    (cmd_count)
  );

  // Stored beats, tail bytes and total bytes of every command whose last beat
  // has arrived.
  ez_fifo #(
      .WIDTH(END_W),
      .DEPTH(4)
  ) u_ends (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (wr_take && wr_last),
      .in_ready (end_in_ready),
      .in_data  ({end_bytes, end_tail_bytes, end_beats}),
      .out_valid(end_out_valid),
      .out_ready(end_pop),
      .out_data (end_out),
      .count    (end_count)
  );

  wire [BEATS_W-1:0] end_out_beats = end_out[BEATS_W-1:0];
  wire [EZ_BYTES_W-1:0] end_out_tail = end_out[BEATS_W+:EZ_BYTES_W];
  wire [EZ_LEN_W-1:0] end_out_bytes = end_out[BEATS_W+EZ_BYTES_W+:EZ_LEN_W];

  // BURST BUILDER
  reg active_reg;
  reg [EZ_ADDR_W-1:0] addr_reg;
  reg [BEATS_W-1:0] built_reg;
  reg first_reg;  // no burst of the active command formed yet
  reg rem_valid_reg;
  reg rem_learn_reg;  // rem_reg holds the end's beats, less built_reg next
  reg [BEATS_W-1:0] rem_reg;
  reg [AVAIL_W-1:0] avail_reg;

  reg cand_valid_reg;
  reg [EZ_ADDR_W-1:0] cand_addr_reg;
  reg [4:0] cand_beats_reg;
  reg [EZ_BYTES_W-1:0] cand_tail_reg;
  reg cand_last_reg;
  reg [EZ_LEN_W-1:0] cand_bytes_reg;

  wire [8:0] page_beats = 9'd256 - {1'b0, addr_reg[11:4]};
  wire [4:0] max_beats = (page_beats < 9'd16) ? page_beats[4:0] : BURST_BEATS;
  wire rem_small = (rem_reg < {{(BEATS_W - 5) {1'b0}}, max_beats});
  wire [4:0] end_burst = rem_small ? rem_reg[4:0] : max_beats;
  wire rem_zero = (rem_reg == {BEATS_W{1'b0}});
  wire rem_done = (rem_reg == {{(BEATS_W - 5) {1'b0}}, end_burst});

  // Before the end is known a later burst must leave a beat behind, so the
  // beat that ends the command always goes out in a burst marked as the last.
  wire avail_open = (avail_reg > {{(AVAIL_W - 5) {1'b0}}, max_beats});
  wire avail_end = (avail_reg >= {{(AVAIL_W - 5) {1'b0}}, end_burst});

  // The first burst takes whatever is buffered, to start the bus early. The
  // last beat can't be among them, because the end FIFO shows that beat in
  // the same cycle in which avail_reg first counts it.
  wire avail_any = (avail_reg != {AVAIL_W{1'b0}});
  wire avail_small = (avail_reg < {{(AVAIL_W - 5) {1'b0}}, max_beats});
  wire [4:0] first_burst = avail_small ? avail_reg[4:0] : max_beats;
  wire open_ready = first_reg ? avail_any : avail_open;
  wire [4:0] open_burst = first_reg ? first_burst : max_beats;

  // A first burst that took every stored beat before an empty last beat
  // arrived ends the command itself. It waits while the end is learned and
  // is marked as the last when it is granted, so no empty request follows.
  wire cand_open = !cand_last_reg;
  wire cand_hold = cand_valid_reg && cand_open && end_out_valid && !rem_valid_reg;
  wire cand_ends = cand_open && rem_valid_reg && rem_zero;
  wire grant_ends = req_grant && cand_ends;

  wire cand_free = !cand_valid_reg || req_grant;
  wire start_cmd = !active_reg && cmd_out_valid;
  wire learn_end = active_reg && !rem_valid_reg && !rem_learn_reg && end_out_valid;
  wire form_open = cand_free && active_reg && !rem_valid_reg && !end_out_valid && open_ready;
  wire form_end = cand_free && active_reg && rem_valid_reg && (rem_zero ? !cand_valid_reg : avail_end);
  wire form = form_open || form_end;
  wire [4:0] form_beats = form_open ? open_burst : (rem_zero ? 5'd0 : end_burst);
  wire form_last = form_end && (rem_zero || rem_done);

  assign cmd_pop = start_cmd;
  assign end_pop = form_last || grant_ends;

  // The end's beats are taken into rem_reg one cycle before built_reg is
  // subtracted, to keep the FIFO's read mux out of the subtraction. No burst
  // forms in between, because end_out_valid holds form_open off.
  wire [BEATS_W-1:0] learned_rem = rem_reg - built_reg;

  // A burst moves either count by at most 16, so the upper parts only step by
  // one, and those steps are taken from the registers alone.
  wire [BEATS_W-6:0] built_high = built_reg[BEATS_W-1:5];
  wire [BEATS_W-6:0] built_high_more = built_high + 1'b1;
  wire [5:0] built_low = {1'b0, built_reg[4:0]} + {1'b0, form_beats};
  wire [BEATS_W-1:0] built_after = {built_low[5] ? built_high_more : built_high, built_low[4:0]};
  wire [BEATS_W-6:0] rem_high = rem_reg[BEATS_W-1:5];
  wire [BEATS_W-6:0] rem_high_less = rem_high - 1'b1;
  wire [5:0] rem_low = {1'b0, rem_reg[4:0]} - {1'b0, form_beats};
  wire [BEATS_W-1:0] rem_after = {rem_low[5] ? rem_high_less : rem_high, rem_low[4:0]};

  always @(posedge clk) begin
    if (!aresetn) begin
      active_reg    <= 1'b0;
      first_reg     <= 1'b0;
      rem_valid_reg <= 1'b0;
      rem_learn_reg <= 1'b0;
      built_reg     <= {BEATS_W{1'b0}};
      rem_reg       <= {BEATS_W{1'b0}};
      avail_reg     <= {AVAIL_W{1'b0}};
    end else begin
      avail_reg <= avail_reg + {{(AVAIL_W - 1) {1'b0}}, wr_store} -
          (form ? {{(AVAIL_W - 5) {1'b0}}, form_beats} : {AVAIL_W{1'b0}});
      if (start_cmd) begin
        active_reg <= 1'b1;
        first_reg  <= 1'b1;
        built_reg  <= {BEATS_W{1'b0}};
      end
      rem_learn_reg <= learn_end;
      if (learn_end) rem_reg <= end_out_beats;
      if (rem_learn_reg) begin
        rem_valid_reg <= 1'b1;
        rem_reg <= learned_rem;
      end
      if (form) begin
        first_reg <= 1'b0;
        built_reg <= built_after;
        rem_reg   <= rem_after;
        if (form_last) begin
          active_reg    <= 1'b0;
          rem_valid_reg <= 1'b0;
        end
      end
      if (grant_ends) begin
        active_reg    <= 1'b0;
        rem_valid_reg <= 1'b0;
      end
    end
  end

  // A burst never crosses a 4 KB page, so the page number either stays or
  // steps by one. Its increment is taken from the register alone, to keep the
  // 28-bit carry out of the burst size logic.
  wire [EZ_ADDR_W-13:0] page_next = addr_reg[EZ_ADDR_W-1:12] + 1'b1;
  wire [8:0] offset_next = {1'b0, addr_reg[11:4]} + {4'd0, form_beats};
  wire [EZ_ADDR_W-13:0] page_after = offset_next[8] ? page_next : addr_reg[EZ_ADDR_W-1:12];

  always @(posedge clk) begin
    if (start_cmd) addr_reg <= cmd_out_addr;
    else if (form) addr_reg <= {page_after, offset_next[7:0], addr_reg[3:0]};
  end

  // CANDIDATE
  wire rec_in_ready;

  assign req_valid      = cand_valid_reg && rec_in_ready && !cand_hold;
  assign req_addr       = cand_addr_reg;
  assign req_beats      = cand_beats_reg;
  assign req_tail_bytes = cand_tail_reg;

  always @(posedge clk) begin
    if (!aresetn) cand_valid_reg <= 1'b0;
    else if (form) cand_valid_reg <= 1'b1;
    else if (req_grant) cand_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (form) begin
      cand_addr_reg  <= addr_reg;
      cand_beats_reg <= form_beats;
      cand_tail_reg  <= form_last ? end_out_tail : 5'd16;
      cand_last_reg  <= form_last;
      cand_bytes_reg <= end_out_bytes;
    end
  end

  // RESPONSES
  // Every granted request leaves a record. Records without a burst complete
  // as soon as they reach the head, the others wait for their B response.
  wire rec_out_valid;
  wire [REC_W-1:0] rec_out;
  wire rec_pop;
  wire resp_out_valid;
  wire resp_out_err;
  wire resp_pop;
  // At most TAG_DEPTH bursts are in flight, so a response always finds room.
  /* verilator lint_off UNUSEDSIGNAL */
  wire resp_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire cand_empty = (cand_beats_reg == 5'd0);
  wire [EZ_LEN_W-1:0] rec_bytes_in = cand_ends ? end_out_bytes : cand_bytes_reg;

  ez_fifo #(
      .WIDTH(REC_W),
      .DEPTH(TAG_DEPTH)
  ) u_recs (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (req_grant),
      .in_ready (rec_in_ready),
      .in_data  ({rec_bytes_in, cand_empty, cand_last_reg || cand_ends}),
      .out_valid(rec_out_valid),
      .out_ready(rec_pop),
      .out_data (rec_out),
      .count    (rec_count)
  );

  ez_fifo #(
      .WIDTH(1),
      .DEPTH(TAG_DEPTH)
  ) u_resps (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (resp_valid),
      .in_ready (resp_in_ready),
      .in_data  (resp_err),
      .out_valid(resp_out_valid),
      .out_ready(resp_pop),
      .out_data (resp_out_err),
      .count    (resp_count)
  );

  wire rec_last = rec_out[0];
  wire rec_empty = rec_out[1];
  wire [EZ_LEN_W-1:0] rec_bytes = rec_out[2+:EZ_LEN_W];

  assign resp_pop = rec_out_valid && !rec_empty && resp_out_valid;
  assign rec_pop  = rec_out_valid && (rec_empty || resp_out_valid);

  reg err_acc_reg;
  reg done_valid_reg;
  reg done_err_reg;
  reg [EZ_LEN_W-1:0] done_bytes_reg;

  wire err_now = err_acc_reg || resp_pop && resp_out_err;

  always @(posedge clk) begin
    if (!aresetn) begin
      err_acc_reg    <= 1'b0;
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= rec_pop && rec_last;
      if (rec_pop) err_acc_reg <= rec_last ? 1'b0 : err_now;
    end
  end

  always @(posedge clk) begin
    if (rec_pop && rec_last) begin
      done_err_reg   <= err_now;
      done_bytes_reg <= rec_bytes;
    end
  end

  assign done_valid = done_valid_reg;
  assign done_err   = done_err_reg;
  assign done_bytes = done_bytes_reg;

endmodule
