// Checker bound onto every DMA read client.
module ez_dma_rd_chk #(
    parameter integer BUF_DEPTH = 256
) (
    input wire       clk,
    input wire       aresetn,
    input wire       beat_valid,
    input wire       beat_last,
    input wire       buf_in_ready,
    input wire       tag_out_valid,
    input wire       req_grant,
    input wire       req_valid,
    input wire [4:0] req_beats,
    input wire [8:0] credit,
    input wire       rd_valid,
    input wire       rd_ready,
    input wire       rd_last,
    input wire [4:0] rd_bytes,
    input wire       rd_err,
    input wire       rd_flush,
    input wire       rewind,  // the client takes its newest command back
    input wire [1:0] slot_one,
    input wire [1:0] slot_zero,
    input wire [28:0] slot0_left,
    input wire [28:0] slot1_left,
    input wire        owed_kept  // the owed count of each valid slot agrees with its counts
);

  // BUFFER SPACE
  beat_has_room :
  assert property (@(posedge clk) disable iff (!aresetn) beat_valid |-> buf_in_ready)
  else $error("R beat arrived at a full client buffer");

  beat_has_burst :
  assert property (@(posedge clk) disable iff (!aresetn) beat_valid |-> tag_out_valid)
  else $error("R beat with no burst in flight for this client");

  credit_bound :
  assert property (@(posedge clk) disable iff (!aresetn) credit <= BUF_DEPTH)
  else $error("credit %0d above the buffer depth", credit);

  grant_has_credit :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant |-> req_valid && credit >= req_beats)
  else $error("burst granted without buffer space");

  burst_size :
  assert property (@(posedge clk) disable iff (!aresetn) req_valid |-> req_beats >= 1 && req_beats <= 16)
  else $error("burst of %0d beats", req_beats);

  // CLIENT DATA
  client_bytes :
  assert property (@(posedge clk) disable iff (!aresetn) rd_valid |->
      (rd_last ? (rd_bytes >= 1 && rd_bytes <= 16) : (rd_bytes == 16 && !rd_err)))
  else $error("beat with %0d bytes, last %b, err %b", rd_bytes, rd_last, rd_err);

  // A flush or a rewind may drop the beat on offer, so only a beat kept by
  // both must stay.
  client_held :
  assert property (@(posedge clk) disable iff (!aresetn)
      aresetn && rd_valid && !rd_ready && !rd_flush && !rewind |=> rd_valid)
  else $error("client beat dropped before it was taken");

  owed_count :
  assert property (@(posedge clk) disable iff (!aresetn) owed_kept)
  else $error("owed beats disagree with the slot counts");

  // SLOT COUNT FLAGS
  slot_flags :
  assert property (@(posedge clk) disable iff (!aresetn)
      slot_one == {slot1_left == 29'd1, slot0_left == 29'd1} &&
      slot_zero == {slot1_left == 29'd0, slot0_left == 29'd0})
  else $error("slot flags one %b zero %b disagree with counts %0d %0d", slot_one, slot_zero,
              slot0_left, slot1_left);

endmodule

bind ez_dma_rd_client ez_dma_rd_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_rd_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .beat_valid   (beat_valid),
    .beat_last    (beat_last),
    .buf_in_ready (buf_in_ready),
    .tag_out_valid(tag_out_valid),
    .req_grant    (req_grant),
    .req_valid    (req_valid),
    .req_beats    (req_beats),
    .credit       (9'(credit_reg)),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_last      (rd_last),
    .rd_bytes     (rd_bytes),
    .rd_err       (rd_err),
    .rd_flush     (rd_flush),
    .rewind       (rewind_reg),
    .slot_one     (slot_one_reg),
    .slot_zero    (slot_zero_reg),
    .slot0_left   (slot_cons_left_reg[0]),
    .slot1_left   (slot_cons_left_reg[1]),
    .owed_kept    ((!slot_valid_reg[0] ||
        slot_owed_reg[0] == slot_cons_left_reg[0] - slot_issue_left_reg[0]) &&
        (!slot_valid_reg[1] || slot_owed_reg[1] == slot_cons_left_reg[1] - slot_issue_left_reg[1]))
);
