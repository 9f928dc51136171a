// Burst, W order and done checker bound onto every DMA write client.
module ez_dma_wr_client_sva #(
    parameter integer TAG_DEPTH = 16
) (
    input wire         clk,
    input wire         aresetn,
    input wire         cmd_valid,
    input wire         cmd_ready,
    input wire [ 39:0] cmd_addr,
    input wire         wr_valid,
    input wire         wr_ready,
    input wire [127:0] wr_data,
    input wire         wr_last,
    input wire [  4:0] wr_bytes,
    input wire         done_valid,
    input wire         done_err,
    input wire [ 31:0] done_bytes,
    input wire         req_valid,
    input wire [ 39:0] req_addr,
    input wire [  4:0] req_beats,
    input wire [  4:0] req_tail_bytes,
    input wire         req_grant,
    input wire         data_valid,
    input wire         data_pop,
    input wire [127:0] data_out,
    input wire         resp_valid,
    input wire         resp_err
);

  // REFERENCE STATE
  // Commands are numbered in order on the address side, the data side, the
  // issue side and the done side.
  logic [39:0] cmd_addr_of[int];
  int cmd_stored[int];
  longint cmd_bytes[int];
  int cmd_tail[int];
  bit cmd_ended[int];
  bit cmd_err[int];
  int cmd_bursts[int];
  int cmd_resps[int];
  logic [127:0] beats[int][$];
  int addr_seq;
  int data_seq;
  int issue_seq;
  int done_seq;
  int issue_beats;
  int w_burst_cmd[$];
  int w_burst_beats[$];
  int w_sent;
  int b_cmds[$];

  // Derived in one place so that every assertion samples the same values.
  bit issue_has_addr;
  logic [39:0] issue_addr;
  int issue_stored;
  int issue_tail;
  bit issue_ended;
  bit w_found;
  logic [127:0] w_expect;
  bit done_issued;
  int done_bursts;
  int done_resps;
  longint done_expect_bytes;
  bit done_expect_err;
  int bursts_out;

  function automatic void derive();
    issue_has_addr = issue_seq < addr_seq;
    issue_addr = cmd_addr_of.exists(issue_seq) ? cmd_addr_of[issue_seq] + 40'(issue_beats * 16) :
        '0;
    issue_stored = cmd_stored.exists(issue_seq) ? cmd_stored[issue_seq] : 0;
    issue_tail = cmd_tail.exists(issue_seq) ? cmd_tail[issue_seq] : 0;
    issue_ended = cmd_ended.exists(issue_seq) && cmd_ended[issue_seq];
    w_found = 1'b0;
    w_expect = '0;
    if (w_burst_cmd.size() != 0 && beats.exists(
            w_burst_cmd[0]
        ) && beats[w_burst_cmd[0]].size() != 0) begin
      w_found  = 1'b1;
      w_expect = beats[w_burst_cmd[0]][0];
    end
    done_issued = done_seq < issue_seq;
    done_bursts = cmd_bursts.exists(done_seq) ? cmd_bursts[done_seq] : 0;
    done_resps = cmd_resps.exists(done_seq) ? cmd_resps[done_seq] : 0;
    done_expect_bytes = cmd_bytes.exists(done_seq) ? cmd_bytes[done_seq] : 0;
    done_expect_err = cmd_err.exists(done_seq) && cmd_err[done_seq];
    bursts_out = w_burst_cmd.size() + b_cmds.size();
  endfunction

  wire cmd_take = cmd_valid && cmd_ready;
  wire wr_take = wr_valid && wr_ready;
  wire wr_store = wr_take && !(wr_last && (wr_bytes == 5'd0));

  // The model steps through one edge in order, so it uses blocking updates.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!aresetn) begin
      cmd_addr_of.delete();
      cmd_stored.delete();
      cmd_bytes.delete();
      cmd_tail.delete();
      cmd_ended.delete();
      cmd_err.delete();
      cmd_bursts.delete();
      cmd_resps.delete();
      beats.delete();
      w_burst_cmd.delete();
      w_burst_beats.delete();
      b_cmds.delete();
      addr_seq = 0;
      data_seq = 0;
      issue_seq = 0;
      done_seq = 0;
      issue_beats = 0;
      w_sent = 0;
    end else begin
      if (cmd_take) begin
        cmd_addr_of[addr_seq] = cmd_addr;
        addr_seq++;
      end
      if (wr_take) begin
        cmd_bytes[data_seq] += longint'(wr_bytes);
        if (wr_store) begin
          cmd_stored[data_seq]++;
          beats[data_seq].push_back(wr_data);
        end
        if (wr_last) begin
          cmd_ended[data_seq] = 1'b1;
          cmd_tail[data_seq]  = (wr_bytes == 5'd0) ? 16 : int'(wr_bytes);
          data_seq++;
        end
      end
      if (req_grant) begin
        if (req_beats != 5'd0) begin
          w_burst_cmd.push_back(issue_seq);
          w_burst_beats.push_back(int'(req_beats));
          cmd_bursts[issue_seq]++;
        end
        if (issue_ended && issue_beats + int'(req_beats) == issue_stored) begin
          issue_seq++;
          issue_beats = 0;
        end else begin
          issue_beats += int'(req_beats);
        end
      end
      if (data_pop && w_burst_cmd.size() != 0) begin
        if (beats.exists(w_burst_cmd[0]) && beats[w_burst_cmd[0]].size() != 0)
          void'(beats[w_burst_cmd[0]].pop_front());
        w_sent++;
        if (w_sent == w_burst_beats[0]) begin
          b_cmds.push_back(w_burst_cmd[0]);
          void'(w_burst_cmd.pop_front());
          void'(w_burst_beats.pop_front());
          w_sent = 0;
        end
      end
      if (resp_valid && b_cmds.size() != 0) begin
        cmd_resps[b_cmds[0]] = cmd_resps.exists(b_cmds[0]) ? cmd_resps[b_cmds[0]] + 1 : 1;
        if (resp_err) cmd_err[b_cmds[0]] = 1'b1;
        void'(b_cmds.pop_front());
      end
      if (done_valid) begin
        cmd_addr_of.delete(done_seq);
        cmd_stored.delete(done_seq);
        cmd_bytes.delete(done_seq);
        cmd_tail.delete(done_seq);
        cmd_ended.delete(done_seq);
        cmd_err.delete(done_seq);
        cmd_bursts.delete(done_seq);
        cmd_resps.delete(done_seq);
        beats.delete(done_seq);
        done_seq++;
      end
    end
    derive();
  end
  /* verilator lint_on BLKSEQ */

  // BURSTS
  grant_has_command :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant |-> issue_has_addr)
  else $error("burst granted before its command address");

  burst_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant |-> req_addr == issue_addr)
  else $error("burst at %h, expected %h", $sampled(req_addr), $sampled(issue_addr));

  burst_has_data :
  assert property (@(posedge clk) disable iff (!aresetn)
      req_valid |-> issue_beats + int'(req_beats) <= issue_stored)
  else
    $error(
        "burst of %0d beats with %0d of %0d stored beats left",
        $sampled(
            req_beats
        ),
        $sampled(
            issue_stored - issue_beats
        ),
        $sampled(
            issue_stored
        )
    );

  burst_inside_page :
  assert property (@(posedge clk) disable iff (!aresetn)
      req_valid && req_beats != 0 |-> int'(req_addr[11:4]) + int'(req_beats) <= 256)
  else $error("burst at %h of %0d beats crosses 4 KB", $sampled(req_addr), $sampled(req_beats));

  // Only the first and the last burst of a command may be short of the page.
  burst_full_inside :
  assert property (@(posedge clk) disable iff (!aresetn)
      req_grant && issue_beats != 0 && !(issue_ended && issue_beats + int'(req_beats) == issue_stored)
      |-> int'(req_beats) == ((int'(req_addr[11:4]) > 240) ? 256 - int'(req_addr[11:4]) : 16))
  else $error("burst at %h of %0d beats inside a command", $sampled(req_addr), $sampled(req_beats));

  empty_only_last :
  assert property (@(posedge clk) disable iff (!aresetn)
      req_grant && req_beats == 0 |-> issue_ended && issue_beats == issue_stored)
  else $error("empty request before the end of its command");

  tail_bytes :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant && req_beats != 0 |->
      int'(req_tail_bytes) == ((issue_ended && issue_beats + int'(req_beats) == issue_stored) ?
      issue_tail : 16))
  else $error("tail of %0d bytes", $sampled(req_tail_bytes));

  bursts_bounded :
  assert property (@(posedge clk) disable iff (!aresetn) bursts_out <= TAG_DEPTH)
  else $error("%0d bursts in flight", $sampled(bursts_out));

  // W DATA
  w_has_data :
  assert property (@(posedge clk) disable iff (!aresetn) w_burst_cmd.size() != 0 |-> data_valid)
  else $error("granted burst with no data in the buffer");

  w_in_order :
  assert property (@(posedge clk) disable iff (!aresetn)
      data_pop |-> w_found && data_out === w_expect)
  else $error("W beat %h, expected %h", $sampled(data_out), $sampled(w_expect));

  // DONE
  done_after_issue :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> done_issued)
  else $error("done before the last request of the command");

  done_after_responses :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> done_resps == done_bursts)
  else $error("done with %0d of %0d responses", $sampled(done_resps), $sampled(done_bursts));

  done_bytes_match :
  assert property (@(posedge clk) disable iff (!aresetn)
      done_valid |-> longint'(done_bytes) == done_expect_bytes)
  else
    $error("done with %0d bytes, expected %0d", $sampled(done_bytes), $sampled(done_expect_bytes));

  done_err_match :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> done_err == done_expect_err)
  else $error("done error %b, expected %b", $sampled(done_err), $sampled(done_expect_err));

endmodule

bind ez_dma_wr_client ez_dma_wr_client_sva #(
    .TAG_DEPTH(TAG_DEPTH)
) u_wr_client_sva (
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
