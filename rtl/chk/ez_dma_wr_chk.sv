// Checker bound onto every DMA write client.
module ez_dma_wr_chk #(
    parameter integer BUF_DEPTH = 256
) (
    input wire       clk,
    input wire       aresetn,
    input wire       resp_valid,
    input wire       resp_in_ready,
    input wire       rec_in_ready,
    input wire       req_valid,
    input wire       req_grant,
    input wire [4:0] req_beats,
    input wire [4:0] req_tail_bytes,
    input wire [8:0] avail,
    input wire       data_valid,
    input wire       data_pop,
    input wire       cand_hold
);

  // RESPONSES
  resp_has_room :
  assert property (@(posedge clk) disable iff (!aresetn) resp_valid |-> resp_in_ready)
  else $error("B response arrived at a full response queue");

  // BURSTS
  burst_size :
  assert property (@(posedge clk) disable iff (!aresetn) req_valid |->
      req_beats <= 16 && req_tail_bytes >= 1 && req_tail_bytes <= 16)
  else $error("burst of %0d beats with a %0d-byte tail", req_beats, req_tail_bytes);

  grant_has_record :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant |-> rec_in_ready)
  else $error("burst granted with the response records full");

  grant_when_asked :
  assert property (@(posedge clk) disable iff (!aresetn) req_grant |-> req_valid)
  else $error("grant without a request");

  // A first burst waits only while its command's end is learned.
  hold_short :
  assert property (@(posedge clk) disable iff (!aresetn) cand_hold ##1 cand_hold |=> !cand_hold)
  else $error("first burst held back for more than two cycles");

  avail_bound :
  assert property (@(posedge clk) disable iff (!aresetn) avail <= BUF_DEPTH)
  else $error("%0d beats counted in a buffer of %0d", avail, BUF_DEPTH);

  pop_with_data :
  assert property (@(posedge clk) disable iff (!aresetn) data_pop |-> data_valid)
  else $error("W data taken from an empty client buffer");

endmodule

bind ez_dma_wr_client ez_dma_wr_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_wr_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .resp_valid    (resp_valid),
    .resp_in_ready (resp_in_ready),
    .rec_in_ready  (rec_in_ready),
    .req_valid     (req_valid),
    .req_grant     (req_grant),
    .req_beats     (req_beats),
    .req_tail_bytes(req_tail_bytes),
    .avail         (9'(avail_reg)),
    .data_valid    (data_valid),
    .data_pop      (data_pop),
    .cand_hold     (cand_hold)
);
