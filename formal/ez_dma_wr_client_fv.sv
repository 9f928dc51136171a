// Formal wrapper of a DMA write client with an in-order bus and a watched beat.
module ez_dma_wr_client_fv #(
    parameter integer BUF_DEPTH = 16,
    parameter integer TAG_DEPTH = 2
) (
    input wire        clk,
    input wire        aresetn,
    input wire        cmd_valid,
    input wire [39:0] cmd_addr,
    input wire        wr_valid,
    input wire        wr_last,
    input wire [ 4:0] wr_bytes,
    input wire        req_grant,
    input wire        w_go,       // bus takes the next W beat
    input wire        b_go,       // bus returns the next B response
    input wire        b_err
);

  localparam integer BURSTS = 4;

  wire         cmd_ready;
  wire         wr_ready;
  wire [127:0] wr_data;
  wire         done_valid;
  wire         done_err;
  wire [ 31:0] done_bytes;
  wire         req_valid;
  wire [ 39:0] req_addr;
  wire [  4:0] req_beats;
  wire [  4:0] req_tail_bytes;
  wire         data_valid;
  wire         data_pop;
  wire [127:0] data_out;
  wire         resp_valid;
  wire         resp_err;

  ez_dma_wr_client #(
      .BUF_DEPTH(BUF_DEPTH),
      .TAG_DEPTH(TAG_DEPTH)
  ) u_dut (
      .clk           (clk),
      .aresetn       (aresetn),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_addr      (cmd_addr),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_data       (wr_data),
      .wr_last       (wr_last),
      .wr_bytes      (wr_bytes),
      .done_valid    (done_valid),
      .done_err      (done_err),
      .done_bytes    (done_bytes),
      .req_valid     (req_valid),
      .req_addr      (req_addr),
      .req_beats     (req_beats),
      .req_tail_bytes(req_tail_bytes),
      .req_grant     (req_grant),
      .data_valid    (data_valid),
      .data_pop      (data_pop),
      .data_out      (data_out),
      .resp_valid    (resp_valid),
      .resp_err      (resp_err)
  );

  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire settled = started_reg && aresetn;

  // SHADOW COMMANDS
  // Commands are numbered modulo 4 on the address side, the data side and
  // the done side. The inputs keep at most three of them open.
  reg [1:0] addr_seq_reg;
  reg [1:0] data_seq_reg;
  reg [1:0] issue_seq_reg;
  reg [1:0] done_seq_reg;
  reg [4:0] data_index_reg;
  reg [4:0] issue_beats_reg;
  reg [3:0][39:0] cmd_addr_reg;
  reg [3:0][4:0] cmd_stored_reg;
  reg [3:0][7:0] cmd_bytes_reg;
  reg [3:0][4:0] cmd_tail_reg;
  reg [3:0] cmd_ended_reg;
  reg [3:0] cmd_err_reg;
  reg [3:0][2:0] cmd_bursts_reg;  // granted bursts with data
  reg [3:0][2:0] cmd_resps_reg;  // their B responses

  wire [1:0] addr_open = addr_seq_reg - done_seq_reg;
  wire [1:0] data_open = data_seq_reg - done_seq_reg;
  wire wr_take = wr_valid && wr_ready;
  wire wr_store = wr_take && !(wr_last && (wr_bytes == 5'd0));
  wire cmd_take = cmd_valid && cmd_ready;

  // INPUT RULES
  always @(*) begin
    if (!started_reg) assume (!aresetn);
    assume (cmd_addr[3:0] == 4'd0);
    assume (cmd_addr[39:16] == 24'd0);
    if (!wr_last)
      assume (wr_bytes == 5'd16);
      else assume (wr_bytes <= 5'd16);
    if (wr_valid && !wr_last) assume (data_index_reg < 5'd3);
    if (cmd_valid) assume (addr_open != 2'd3);
    if (wr_valid) assume (data_open != 2'd3);
    if (req_grant) assume (req_valid);
  end

  // WATCHED BEAT
  // The watch registers keep their unknown start values, so the solver picks
  // one command and beat for the whole run.
  reg [1:0] watch_cmd;
  reg [4:0] watch_index;
  always @(posedge clk) begin
    watch_cmd   <= watch_cmd;
    watch_index <= watch_index;
  end
  assign wr_data = {127'd0, (data_seq_reg == watch_cmd) && (data_index_reg == watch_index)};

  // BUS
  // Bursts with data go out on W in grant order and come back on B in the
  // same order.
  reg [BURSTS-1:0][1:0] burst_cmd_reg;
  reg [BURSTS-1:0][4:0] burst_start_reg;
  reg [BURSTS-1:0][4:0] burst_beats_reg;
  reg [1:0] burst_tail_reg;
  reg [1:0] w_head_reg;
  reg [1:0] b_head_reg;
  reg [2:0] w_count_reg;
  reg [2:0] b_count_reg;
  reg [4:0] w_sent_reg;

  wire [1:0] w_cmd = burst_cmd_reg[w_head_reg];
  wire [4:0] w_index = burst_start_reg[w_head_reg] + w_sent_reg;
  wire w_end = (w_sent_reg + 5'd1 == burst_beats_reg[w_head_reg]);
  wire [1:0] b_cmd = burst_cmd_reg[b_head_reg];
  assign data_pop   = w_go && (w_count_reg != 3'd0);
  assign resp_valid = b_go && (b_count_reg != 3'd0);
  assign resp_err   = b_err;

  // ISSUE SIDE
  wire [39:0] issue_addr = cmd_addr_reg[issue_seq_reg] + {31'd0, issue_beats_reg, 4'd0};
  wire [4:0] issue_stored = cmd_stored_reg[issue_seq_reg];
  wire [4:0] issue_tail = cmd_tail_reg[issue_seq_reg];
  wire issue_ended = cmd_ended_reg[issue_seq_reg];
  wire grant_last = issue_ended && (issue_beats_reg + req_beats == issue_stored);
  wire issue_has_addr = (issue_seq_reg != addr_seq_reg);
  wire [8:0] grant_room = 9'd256 - {1'b0, req_addr[11:4]};
  wire [4:0] grant_full = (grant_room < 9'd16) ? grant_room[4:0] : 5'd16;

  // DONE SIDE
  wire [7:0] done_expect_bytes = cmd_bytes_reg[done_seq_reg];
  wire done_expect_err = cmd_err_reg[done_seq_reg];
  wire [2:0] done_bursts = cmd_bursts_reg[done_seq_reg];
  wire [2:0] done_resps = cmd_resps_reg[done_seq_reg];
  wire done_issued = (done_seq_reg != issue_seq_reg);

  always @(posedge clk) begin
    if (!aresetn) begin
      addr_seq_reg    <= 2'd0;
      data_seq_reg    <= 2'd0;
      issue_seq_reg   <= 2'd0;
      done_seq_reg    <= 2'd0;
      data_index_reg  <= 5'd0;
      issue_beats_reg <= 5'd0;
      cmd_stored_reg  <= '0;
      cmd_bytes_reg   <= '0;
      cmd_ended_reg   <= 4'd0;
      cmd_err_reg     <= 4'd0;
      cmd_bursts_reg  <= '0;
      cmd_resps_reg   <= '0;
      burst_tail_reg  <= 2'd0;
      w_head_reg      <= 2'd0;
      b_head_reg      <= 2'd0;
      w_count_reg     <= 3'd0;
      b_count_reg     <= 3'd0;
      w_sent_reg      <= 5'd0;
    end else begin
      if (cmd_take) begin
        cmd_addr_reg[addr_seq_reg] <= cmd_addr;
        addr_seq_reg <= addr_seq_reg + 2'd1;
      end

      if (wr_take) begin
        cmd_bytes_reg[data_seq_reg] <= cmd_bytes_reg[data_seq_reg] + {3'd0, wr_bytes};
        if (wr_store) cmd_stored_reg[data_seq_reg] <= data_index_reg + 5'd1;
        if (wr_last) begin
          cmd_ended_reg[data_seq_reg] <= 1'b1;
          cmd_tail_reg[data_seq_reg] <= (wr_bytes == 5'd0) ? 5'd16 : wr_bytes;
          data_seq_reg <= data_seq_reg + 2'd1;
          data_index_reg <= 5'd0;
        end else begin
          data_index_reg <= data_index_reg + 5'd1;
        end
      end

      if (req_grant) begin
        if (req_beats != 5'd0) begin
          burst_cmd_reg[burst_tail_reg] <= issue_seq_reg;
          burst_start_reg[burst_tail_reg] <= issue_beats_reg;
          burst_beats_reg[burst_tail_reg] <= req_beats;
          burst_tail_reg <= burst_tail_reg + 2'd1;
          cmd_bursts_reg[issue_seq_reg] <= cmd_bursts_reg[issue_seq_reg] + 3'd1;
        end
        if (grant_last) begin
          issue_seq_reg   <= issue_seq_reg + 2'd1;
          issue_beats_reg <= 5'd0;
        end else begin
          issue_beats_reg <= issue_beats_reg + req_beats;
        end
      end

      if (data_pop) begin
        if (w_end) begin
          w_sent_reg <= 5'd0;
          w_head_reg <= w_head_reg + 2'd1;
        end else begin
          w_sent_reg <= w_sent_reg + 5'd1;
        end
      end
      w_count_reg <= w_count_reg + (req_grant && (req_beats != 5'd0)) - (data_pop && w_end);
      b_count_reg <= b_count_reg + (data_pop && w_end) - resp_valid;

      if (resp_valid) begin
        b_head_reg <= b_head_reg + 2'd1;
        cmd_resps_reg[b_cmd] <= cmd_resps_reg[b_cmd] + 3'd1;
        if (b_err) cmd_err_reg[b_cmd] <= 1'b1;
      end

      if (done_valid) begin
        done_seq_reg <= done_seq_reg + 2'd1;
        cmd_stored_reg[done_seq_reg] <= 5'd0;
        cmd_bytes_reg[done_seq_reg] <= 8'd0;
        cmd_ended_reg[done_seq_reg] <= 1'b0;
        cmd_err_reg[done_seq_reg] <= 1'b0;
        cmd_bursts_reg[done_seq_reg] <= 3'd0;
        cmd_resps_reg[done_seq_reg] <= 3'd0;
      end
    end
  end

  // PROPERTIES
  // Bursts: in command order at the command's address, inside the data that
  // has arrived and the 4 KB page, full unless first or last, and the last
  // one of a command carries its tail.
  grant_has_command :
  assert property (@(posedge clk) !settled || !req_grant || issue_has_addr);
  burst_in_order :
  assert property (@(posedge clk) !settled || !req_grant || (req_addr == issue_addr));
  burst_has_data :
  assert property (@(posedge clk) !settled || !req_valid || ((req_beats <= 5'd16) && (issue_beats_reg + req_beats <= issue_stored)));
  burst_inside_page :
  assert property (@(posedge clk) !settled || !req_valid || (req_beats == 5'd0) || ({1'b0, req_addr[11:4]} + req_beats <= 9'd256));
  empty_only_last :
  assert property (@(posedge clk) !settled || !req_grant || (req_beats != 5'd0) || grant_last);
  burst_full_inside :
  assert property (@(posedge clk) !settled || !req_grant || (issue_beats_reg == 5'd0) || grant_last || (req_beats == grant_full));
  tail_bytes :
  assert property (@(posedge clk) !settled || !req_grant || (req_tail_bytes == ((grant_last && (req_beats != 5'd0)) ? issue_tail : 5'd16)) || (req_beats == 5'd0));
  bursts_bounded :
  assert property (@(posedge clk) !settled || (w_count_reg + b_count_reg <= TAG_DEPTH));

  // W data: present whenever the bus asks, and every beat in order.
  w_has_data :
  assert property (@(posedge clk) !settled || (w_count_reg == 3'd0) || data_valid);
  w_in_order :
  assert property (@(posedge clk) !settled || !data_pop || (data_out[0] == ((w_cmd == watch_cmd) && (w_index == watch_index))));

  // Done: once per command in order, after all its responses, with its byte
  // count and error.
  done_after_issue :
  assert property (@(posedge clk) !settled || !done_valid || done_issued);
  done_after_responses :
  assert property (@(posedge clk) !settled || !done_valid || (done_resps == done_bursts));
  done_bytes_match :
  assert property (@(posedge clk) !settled || !done_valid || (done_bytes == {24'd0, done_expect_bytes}));
  done_err_match :
  assert property (@(posedge clk) !settled || !done_valid || (done_err == done_expect_err));

  // REACH
  reach_done_with_bursts :
  cover property (@(posedge clk) settled && done_valid && (done_bursts == 3'd2));
  reach_empty_command :
  cover property (@(posedge clk) settled && req_grant && (req_beats == 5'd0));
  reach_two_done :
  cover property (@(posedge clk) settled && done_valid && (done_seq_reg == 2'd1));
  reach_early_first :
  cover property (@(posedge clk) settled && req_grant && (req_beats != 5'd0) && !issue_ended && (issue_beats_reg == 5'd0));

endmodule
