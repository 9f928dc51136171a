// Checker bound onto the CAVLC encoder.
module ez_cavlc_enc_chk (
    clk,
    aresetn,
    ej_start,
    rb_valid,
    rb_ready,
    nbr_req_valid,
    nbr_req_ready,
    nbr_req_mb_addr,
    nbr_rsp_valid,
    nbr_rsp_ready,
    nbr_upd_valid,
    nbr_upd_ready,
    nbr_upd_mb_addr,
    nbr_req_field,
    nbr_req_infer,
    nbr_rsp_field,
    nbr_upd_field,
    mbaff,
    tok_valid,
    tok_ready,
    tok,
    done_valid,
    it_valid,
    it_ready,
    cd_valid,
    cd_ready,
    map_wr_en,
    map_wr_slot,
    slot_free,
    acc_count,
    chroma_422,
    chroma_444,
    beat_pos,
    mb_it_valid,
    mb_it_kind,
    mb_it_class
);

  `include "ez_defs.vh"

  input wire clk;
  input wire aresetn;
  input wire ej_start;
  input wire rb_valid;
  input wire rb_ready;
  input wire nbr_req_valid;
  input wire nbr_req_ready;
  input wire [EZ_MB_ADDR_W-1:0] nbr_req_mb_addr;
  input wire nbr_rsp_valid;
  input wire nbr_rsp_ready;
  input wire nbr_upd_valid;
  input wire nbr_upd_ready;
  input wire [EZ_MB_ADDR_W-1:0] nbr_upd_mb_addr;
  input wire nbr_req_field;
  input wire nbr_req_infer;
  input wire nbr_rsp_field;
  input wire nbr_upd_field;
  input wire mbaff;
  input wire tok_valid;
  input wire tok_ready;
  input wire [EZ_TOK_W-1:0] tok;
  input wire done_valid;
  input wire chroma_422;
  input wire chroma_444;
  input wire [5:0] beat_pos;  // block position of a block beat
  input wire mb_it_valid;
  input wire [2:0] mb_it_kind;
  input wire [2:0] mb_it_class;
  input wire it_valid;
  input wire it_ready;
  input wire cd_valid;
  input wire cd_ready;
  input wire map_wr_en;
  input wire [1:0] map_wr_slot;
  input wire [3:0] slot_free;
  input wire [7:0] acc_count;

  wire tok_take = tok_valid && tok_ready;
  wire end_take = tok_take && (tok[EZ_TOK_KIND+:3] == EZ_TOK_END);
  wire [5:0] tok_length = tok[EZ_T_LEN+:6];

  // HANDSHAKES
  ez_hs_chk #(
      .WIDTH(EZ_TOK_W)
  ) u_tok_hs (
      .clk    (clk),
      .aresetn(aresetn && !ej_start),
      .valid  (tok_valid),
      .ready  (tok_ready),
      .data   (tok)
  );

  ez_hs_chk #(
      .WIDTH(EZ_MB_ADDR_W + 2)
  ) u_req_hs (
      .clk    (clk),
      .aresetn(aresetn && !ej_start),
      .valid  (nbr_req_valid),
      .ready  (nbr_req_ready),
      .data   ({nbr_req_infer, nbr_req_field, nbr_req_mb_addr})
  );

  ez_hs_chk #(
      .WIDTH(EZ_MB_ADDR_W + 1)
  ) u_upd_hs (
      .clk    (clk),
      .aresetn(aresetn && !ej_start),
      .valid  (nbr_upd_valid),
      .ready  (nbr_upd_ready),
      .data   ({nbr_upd_field, nbr_upd_mb_addr})
  );

  // TOKENS
  bits_only :
  assert property (@(posedge clk) disable iff (!aresetn) tok_valid |->
      tok[EZ_TOK_KIND+:3] == EZ_TOK_BITS || tok[EZ_TOK_KIND+:3] == EZ_TOK_END)
  else $error("CAVLC token of kind %0d", tok[EZ_TOK_KIND+:3]);

  bit_token_length :
  assert property (@(posedge clk) disable iff (!aresetn)
      tok_valid && tok[EZ_TOK_KIND+:3] == EZ_TOK_BITS |->
      tok_length >= 6'd1 && tok_length <= 6'd32 && (tok[31:0] >> tok_length) == 32'd0)
  else $error("bit token of %0d bits with value %h", tok_length, tok[31:0]);

  // JOB END
  logic ended;
  logic started;

  // A job's first beat can pass in the cycle of its ej_start, so that
  // handshake counts for the new job.
  always_ff @(posedge clk) begin
    if (!aresetn) begin
      ended   <= 1'b0;
      started <= 1'b0;
    end else if (ej_start) begin
      ended   <= 1'b0;
      started <= rb_valid && rb_ready;
    end else begin
      if (end_take) ended <= 1'b1;
      if (rb_valid && rb_ready) started <= 1'b1;
    end
  end

  one_end_token :
  assert property (@(posedge clk) disable iff (!aresetn) ended |-> !tok_valid)
  else $error("token after the job's end token");

  end_after_beats :
  assert property (@(posedge clk) disable iff (!aresetn) tok_valid |-> started)
  else $error("token before the job's first record beat");

  done_after_end :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid == $past(end_take && !ej_start))
  else $error("done without an end token just before it");

  // NEIGHBOR ORDER
  // The store answers a request only after the previous MB's update, so an
  // update of the requested MB must wait for its response.
  logic rsp_taken;

  always_ff @(posedge clk) begin
    if (!aresetn || ej_start) rsp_taken <= 1'b0;
    else if (nbr_upd_valid && nbr_upd_ready) rsp_taken <= 1'b0;
    else if (nbr_rsp_valid && nbr_rsp_ready) rsp_taken <= 1'b1;
  end

  update_after_response :
  assert property (@(posedge clk) disable iff (!aresetn) nbr_upd_valid |-> rsp_taken)
  else $error("neighbor update before the response of its MB");

  update_of_request :
  assert property (@(posedge clk) disable iff (!aresetn) nbr_upd_valid |->
      nbr_upd_mb_addr == nbr_req_mb_addr)
  else
    $error("neighbor update of MB %0d after a request for %0d", nbr_upd_mb_addr, nbr_req_mb_addr);

  // PAIR INTERPRETATION
  // Every request names the pair's own flag, which the top MB's record sets
  // and the bottom MB's request and update repeat.
  logic top_field;

  always_ff @(posedge clk) begin
    if (!aresetn || ej_start) top_field <= 1'b0;
    else if (nbr_req_valid && nbr_req_ready && !nbr_req_mb_addr[0]) top_field <= nbr_req_field;
  end

  no_inferred_request :
  assert property (@(posedge clk) disable iff (!aresetn) nbr_req_valid |-> !nbr_req_infer)
  else $error("CAVLC request for the inferred interpretation");

  frame_request_outside_mbaff :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start)
      nbr_req_valid && !mbaff |-> !nbr_req_field)
  else $error("field interpretation requested outside MBAFF");

  bottom_request_of_pair :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start)
      nbr_req_valid && mbaff && nbr_req_mb_addr[0] |-> nbr_req_field == top_field)
  else $error("bottom MB %0d requested with a flag other than its top MB's", nbr_req_mb_addr);

  bottom_update_of_pair :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start)
      nbr_upd_valid && mbaff && nbr_upd_mb_addr[0] |-> nbr_upd_field == top_field)
  else $error("bottom MB %0d updated with a flag other than its pair's", nbr_upd_mb_addr);

  // The field flag of a request is held until its update.
  response_interpretation :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start)
      nbr_rsp_valid && nbr_rsp_ready && mbaff |-> nbr_rsp_field == nbr_req_field)
  else $error("response with interpretation %b for a request of %b", nbr_rsp_field, nbr_req_field);

  // LEVEL BUFFER SLOTS
  logic [3:0] busy;

  always_ff @(posedge clk) begin
    if (!aresetn || ej_start) busy <= 4'b0000;
    else busy <= (busy & ~slot_free) | (map_wr_en ? 4'b0001 << map_wr_slot : 4'b0000);
  end

  slot_free_when_written :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start) map_wr_en |-> !busy[map_wr_slot])
  else $error("level buffer slot %0d written while the walker holds it", map_wr_slot);

  slot_released_once :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start) (slot_free & ~busy) == 4'b0000)
  else $error("level buffer slot released that was not held");

  // ACCUMULATOR
  accumulator_bound :
  assert property (@(posedge clk) disable iff (!aresetn) acc_count <= 8'd128)
  else $error("bit accumulator holds %0d bits", acc_count);

  // KNOWN CONTROL
  control_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(
      {
        rb_ready,
        nbr_req_valid,
        nbr_rsp_ready,
        nbr_upd_valid,
        tok_valid,
        done_valid,
        it_valid,
        cd_valid
      }
  ))
  else $error("CAVLC encoder control is unknown");

  // internal streams hold their valid until taken
  item_held :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start) it_valid && !it_ready |=> it_valid)
  else $error("item dropped before the walker took it");

  code_held :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start) cd_valid && !cd_ready |=> cd_valid)
  else $error("code dropped before the accumulator took it");

  // BLOCK POSITIONS
  // Positions 0-16 are luma, 17-50 the 4:4:4 planes or 17-34 chroma, of
  // which 4:2:0 leaves chroma AC blocks 4-7 of each component unused.
  block_position_legal :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start) map_wr_en |->
      (chroma_444 ? beat_pos <= 6'd50 : beat_pos <= 6'd34) &&
      (chroma_444 || chroma_422 || beat_pos < 6'd19 || beat_pos - 6'd19 < 6'd4 ||
       (beat_pos >= 6'd27 && beat_pos < 6'd31)))
  else $error("block beat at position %0d outside its chroma format", beat_pos);

  // coeff_token with nC -2 only codes 4:2:2 chroma DC
  dc_422_class :
  assert property (@(posedge clk) disable iff (!aresetn || ej_start)
      mb_it_valid && mb_it_kind == 3'd4 && mb_it_class == 3'd5 |-> chroma_422)
  else $error("nC -2 outside 4:2:2");

endmodule

bind ez_cavlc_enc ez_cavlc_enc_chk u_cavlc_enc_chk (
    .clk            (clk),
    .aresetn        (aresetn),
    .ej_start       (ej_start),
    .rb_valid       (rb_valid),
    .rb_ready       (rb_ready),
    .nbr_req_valid  (nbr_req_valid),
    .nbr_req_ready  (nbr_req_ready),
    .nbr_req_mb_addr(nbr_req_mb_addr),
    .nbr_rsp_valid  (nbr_rsp_valid),
    .nbr_rsp_ready  (nbr_rsp_ready),
    .nbr_upd_valid  (nbr_upd_valid),
    .nbr_upd_ready  (nbr_upd_ready),
    .nbr_upd_mb_addr(nbr_upd_mb_addr),
    .nbr_req_field  (nbr_req_field),
    .nbr_req_infer  (nbr_req_infer),
    .nbr_rsp_field  (nbr_rsp_field),
    .nbr_upd_field  (nbr_upd_field),
    .mbaff          (mbaff_reg),
    .tok_valid      (tok_valid),
    .tok_ready      (tok_ready),
    .tok            (tok),
    .done_valid     (done_valid),
    .it_valid       (it_valid),
    .it_ready       (it_ready),
    .cd_valid       (cd_valid),
    .cd_ready       (cd_ready),
    .map_wr_en      (map_wr_en),
    .map_wr_slot    (map_wr_slot),
    .slot_free      (slot_free),
    .acc_count      (u_pack.count_reg),
    .chroma_422     (chroma_422_reg),
    .chroma_444     (chroma_444_reg),
    .beat_pos       (u_mb.beat_pos),
    .mb_it_valid    (mb_it_valid),
    .mb_it_kind     (mb_it_kind),
    .mb_it_class    (mb_it_class)
);
