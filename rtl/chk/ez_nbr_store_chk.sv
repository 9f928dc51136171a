// Checker bound onto every ez_nbr_store.
module ez_nbr_store_chk (
    clk,
    aresetn,
    slice_start,
    slice_first_mb,
    slice_width_mbs,
    slice_mbaff,
    slice_chroma,
    req_valid,
    req_ready,
    req_mb_addr,
    req_field,
    req_infer,
    rsp_valid,
    rsp_ready,
    rsp_left_avail,
    rsp_top_avail,
    rsp_left,
    rsp_top,
    rsp_field,
    rsp_left_pair_field,
    rsp_top_pair_field,
    rsp_inferred_field,
    upd_valid,
    upd_ready,
    upd_mb_addr,
    upd_right,
    upd_bottom,
    upd_field
);

  `include "ez_defs.vh"

  input wire clk;
  input wire aresetn;
  input wire slice_start;
  input wire [17:0] slice_first_mb;
  input wire [9:0] slice_width_mbs;
  input wire slice_mbaff;
  input wire [1:0] slice_chroma;
  input wire req_valid;
  input wire req_ready;
  input wire [17:0] req_mb_addr;
  input wire req_field;
  input wire req_infer;
  input wire rsp_valid;
  input wire rsp_ready;
  input wire rsp_left_avail;
  input wire rsp_top_avail;
  input wire [EZ_NBR_W-1:0] rsp_left;
  input wire [EZ_NBR_W-1:0] rsp_top;
  input wire rsp_field;
  input wire rsp_left_pair_field;
  input wire rsp_top_pair_field;
  input wire rsp_inferred_field;
  input wire upd_valid;
  input wire upd_ready;
  input wire [17:0] upd_mb_addr;
  input wire [EZ_NBR_W-1:0] upd_right;
  input wire [EZ_NBR_W-1:0] upd_bottom;
  input wire upd_field;

  wire         req_fire = req_valid && req_ready;
  wire         rsp_fire = rsp_valid && rsp_ready;
  wire         upd_fire = upd_valid && upd_ready;

  // SLICE TRACKING
  logic [17:0] first_mb;
  logic [ 9:0] width_mbs;
  logic [17:0] req_expect;
  logic [17:0] upd_expect;
  logic [17:0] rsp_addr;
  logic        in_slice;
  logic        mbaff;
  logic [ 1:0] req_count;  // requests of the last requested MB
  logic        first_field;  // interpretation of its first response
  logic        rsp_second;  // the pending response answers a second request
  logic        rsp_infer;  // interpretation asked by the pending request
  logic        rsp_want_field;
  logic [ 1:0] chroma;

  // A second request names the MB of the last one.
  wire         repeat_req = mbaff && req_count != 2'd0 && req_mb_addr + 1'b1 == req_expect;
  wire  [16:0] rsp_pair = rsp_addr[17:1];
  wire  [16:0] first_pair = first_mb[17:1];

  // The first MB or pair of the row below the slice start. It is one bit
  // wider than an address, since the sum passes 2^18 MBs (2^17 pairs) in the
  // last row of the largest pictures.
  wire  [18:0] below_first = {1'b0, first_mb} + {9'd0, width_mbs};
  wire  [17:0] below_first_pair = {1'b0, first_pair} + {8'd0, width_mbs};

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      in_slice       <= 1'b0;
      req_expect     <= '0;
      upd_expect     <= '0;
      rsp_addr       <= '0;
      first_mb       <= '0;
      width_mbs      <= '0;
      mbaff          <= 1'b0;
      req_count      <= '0;
      first_field    <= 1'b0;
      rsp_second     <= 1'b0;
      rsp_infer      <= 1'b0;
      rsp_want_field <= 1'b0;
      chroma         <= EZ_CHROMA_420;
    end else if (slice_start) begin
      in_slice   <= 1'b1;
      first_mb   <= slice_first_mb;
      width_mbs  <= slice_width_mbs;
      req_expect <= slice_first_mb;
      upd_expect <= slice_first_mb;
      mbaff      <= slice_mbaff;
      chroma     <= slice_chroma;
      req_count  <= '0;
      rsp_second <= 1'b0;
    end else begin
      if (req_fire) begin
        req_expect <= req_mb_addr + 1'b1;
        rsp_addr <= req_mb_addr;
        rsp_second <= repeat_req;
        rsp_infer <= req_infer;
        rsp_want_field <= req_field;
        req_count <= repeat_req ? 2'd2 : 2'd1;
      end
      if (rsp_fire && !rsp_second) first_field <= rsp_field;
      if (upd_fire) upd_expect <= upd_mb_addr + 1'b1;
    end
  end

  // USER ORDER
  req_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire |-> in_slice && (req_mb_addr == req_expect || repeat_req))
  else $error("neighbor request out of MB order: %0d, expected %0d", req_mb_addr, req_expect);

  req_at_most_two :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire && repeat_req |-> req_count == 2'd1)
  else $error("third neighbor request for MB %0d", req_mb_addr);

  req_second_before_update :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire && repeat_req |-> upd_expect <= req_mb_addr)
  else $error("second neighbor request after the MB's update");

  rsp_second_other_field :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && rsp_second |-> rsp_field != first_field)
  else $error("second neighbor request with the same interpretation");

  rsp_interpretation :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff |->
      rsp_field == (rsp_infer ? rsp_inferred_field : rsp_want_field))
  else $error("neighbor response for another interpretation than the one asked");

  mbaff_first_even :
  assert property (@(posedge clk) disable iff (!aresetn) slice_start && slice_mbaff |-> !slice_first_mb[0])
  else $error("MBAFF slice starting on a bottom MB");

  req_interpretation_known :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire && mbaff |-> !$isunknown(
      {req_field, req_infer}
  ))
  else $error("neighbor request interpretation is unknown");

  upd_field_with_bottom :
  assert property (@(posedge clk) disable iff (!aresetn) upd_fire && mbaff && upd_mb_addr[0] |-> !$isunknown(
      upd_field
  ))
  else $error("pair flag unknown at the bottom MB's update");

  upd_in_order :
  assert property (@(posedge clk) disable iff (!aresetn) upd_fire |-> in_slice && upd_mb_addr == upd_expect)
  else $error("neighbor update out of MB order");

  upd_after_req :
  assert property (@(posedge clk) disable iff (!aresetn) upd_fire |-> upd_mb_addr < req_expect)
  else $error("neighbor update for an MB not yet requested");

  // RESPONSE
  rsp_after_updates :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid |-> upd_expect == rsp_addr)
  else $error("neighbor response before the left update was taken");

  rsp_left_rule :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && !mbaff |-> rsp_left_avail == ((rsp_addr % width_mbs) != 0 && rsp_addr > first_mb))
  else $error("left availability wrong");

  rsp_left_pair_rule :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff |-> rsp_left_avail == ((rsp_pair % width_mbs) != 0 && rsp_pair > first_pair))
  else $error("left pair availability wrong");

  rsp_top_rule :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && !mbaff |-> rsp_top_avail == ({1'b0, rsp_addr} >= below_first))
  else $error("top availability wrong");

  rsp_top_pair_rule :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff |->
      rsp_top_avail == ({1'b0, rsp_pair} >= below_first_pair || (rsp_addr[0] && !rsp_field)))
  else $error("top pair availability wrong");

  rsp_pair_flags_zero :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && !mbaff |->
      !rsp_field && !rsp_left_pair_field && !rsp_top_pair_field && !rsp_inferred_field)
  else $error("pair flags set outside MBAFF");

  rsp_pair_flags_avail :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff |->
      (!rsp_left_pair_field || rsp_left_avail) && (!rsp_top_pair_field || {1'b0, rsp_pair} >= below_first_pair))
  else $error("pair flag of a pair outside the slice");

  // A new slice drops the pending response.
  rsp_held :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && !rsp_ready && !slice_start |=>
      slice_start || (rsp_valid && $stable(
      {rsp_left_avail, rsp_top_avail, rsp_left, rsp_top, rsp_field, rsp_left_pair_field,
       rsp_top_pair_field, rsp_inferred_field}
  )))
  else $error("neighbor response changed before it was taken");

  rsp_data_known :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid |-> !$isunknown(
      {
        rsp_left_avail,
        rsp_top_avail,
        rsp_left,
        rsp_top,
        rsp_field,
        rsp_left_pair_field,
        rsp_top_pair_field,
        rsp_inferred_field
      }
  ))
  else $error("neighbor response carries unknown bits");

  one_outstanding :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire |-> req_mb_addr <= upd_expect + 1)
  else $error("request more than one MB ahead of the updates");

  // EDGE CONTENTS
  // The right edges of the last update and of the left pair, and the bottom
  // edge of the pair's top MB, give the expected rows of a response.
  logic [EZ_NBR_W-1:0] last_right;
  logic [EZ_NBR_W-1:0] left_upper;
  logic [EZ_NBR_W-1:0] left_lower;
  logic                left_field;
  logic [EZ_NBR_W-1:0] own_bottom;

  always_ff @(posedge clk) begin
    if (upd_fire) last_right <= upd_right;
    if (upd_fire && mbaff && !upd_mb_addr[0]) own_bottom <= upd_bottom;
    if (upd_fire && mbaff && upd_mb_addr[0]) begin
      left_upper <= last_right;
      left_lower <= upd_right;
      left_field <= upd_field;
    end
  end

  // Table 6-4 for xN below 0 and yN in 0 to maxH - 1: the MB of the left pair
  // (0 top, 1 bottom) and the row yM in it.
  function automatic void location_a(input bit cur_field, input bit cur_bottom, input bit nbr_field,
                                     input int y, input int max_h, output bit from_bottom,
                                     output int y_m);
    if (!cur_field && nbr_field) begin
      from_bottom = y[0];
      y_m = (cur_bottom ? y + max_h : y) >> 1;
    end else if (!cur_field || nbr_field) begin
      from_bottom = cur_bottom;
      y_m = y;
    end else begin
      from_bottom = (y >= max_h / 2);
      y_m = 2 * y + (cur_bottom ? 1 : 0) - (from_bottom ? max_h : 0);
    end
  endfunction

  // Chroma entries and 8x8 flags of the left edge that the MBAFF remap gives
  logic [EZ_NBR_W-1:0] left_rows_want;
  logic [EZ_NBR_W-1:0] left_rows_mask;

  always_comb begin
    bit from_bottom;
    int y_m;
    int rows;
    int height;
    logic [EZ_NBR_W-1:0] source;
    left_rows_want = '0;
    left_rows_mask = '0;
    rows = (chroma == EZ_CHROMA_422 || chroma == EZ_CHROMA_444) ? 4 : 2;
    height = 4 * rows;
    for (int r = 0; r < 2; r++) begin
      location_a(rsp_field, rsp_addr[0], left_field, 8 * r, 16, from_bottom, y_m);
      source = from_bottom ? left_lower : left_upper;
      for (int c = 0; c < 3; c++) begin
        left_rows_want[EZ_N_CBF_8X8+2*c+r] = source[EZ_N_CBF_8X8+2*c+y_m/8];
        left_rows_mask[EZ_N_CBF_8X8+2*c+r] = 1'b1;
      end
    end
    if (chroma != EZ_CHROMA_400) begin
      for (int r = 0; r < rows; r++) begin
        location_a(rsp_field, rsp_addr[0], left_field, 4 * r, height, from_bottom, y_m);
        source = from_bottom ? left_lower : left_upper;
        left_rows_want[EZ_N_CBF_CB_AC+r] = source[EZ_N_CBF_CB_AC+y_m/4];
        left_rows_want[EZ_N_CBF_CR_AC+r] = source[EZ_N_CBF_CR_AC+y_m/4];
        left_rows_want[EZ_N_TC_CB+EZ_N_TC_W*r+:EZ_N_TC_W] =
            source[EZ_N_TC_CB+EZ_N_TC_W*(y_m/4)+:EZ_N_TC_W];
        left_rows_want[EZ_N_TC_CR+EZ_N_TC_W*r+:EZ_N_TC_W] =
            source[EZ_N_TC_CR+EZ_N_TC_W*(y_m/4)+:EZ_N_TC_W];
        left_rows_mask[EZ_N_CBF_CB_AC+r] = 1'b1;
        left_rows_mask[EZ_N_CBF_CR_AC+r] = 1'b1;
        left_rows_mask[EZ_N_TC_CB+EZ_N_TC_W*r+:EZ_N_TC_W] = '1;
        left_rows_mask[EZ_N_TC_CR+EZ_N_TC_W*r+:EZ_N_TC_W] = '1;
      end
    end
  end

  // Chroma entries and 8x8 flags of the top edge, which no scaling touches
  logic [EZ_NBR_W-1:0] top_rows_mask;

  always_comb begin
    top_rows_mask = '0;
    top_rows_mask[EZ_N_CBF_CB_AC+:EZ_N_CHROMA_ENTRIES] = '1;
    top_rows_mask[EZ_N_CBF_CR_AC+:EZ_N_CHROMA_ENTRIES] = '1;
    top_rows_mask[EZ_N_TC_CB+:EZ_N_CHROMA_ENTRIES*EZ_N_TC_W] = '1;
    top_rows_mask[EZ_N_TC_CR+:EZ_N_CHROMA_ENTRIES*EZ_N_TC_W] = '1;
    top_rows_mask[EZ_N_CBF_8X8+:6] = '1;
  end

  slice_chroma_known :
  assert property (@(posedge clk) disable iff (!aresetn) slice_start |-> !$isunknown(slice_chroma))
  else $error("ChromaArrayType unknown at slice start");

  rsp_left_whole :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && !mbaff && rsp_left_avail |->
      rsp_left == last_right)
  else $error("left edge of MB %0d is not the right edge of MB %0d", rsp_addr, rsp_addr - 1);

  rsp_left_rows :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff && rsp_left_avail |->
      (rsp_left & left_rows_mask) == left_rows_want)
  else
    $error(
        "MBAFF left chroma or 8x8 rows of MB %0d differ from Table 6-4 (ChromaArrayType %0d)",
        rsp_addr,
        chroma
    );

  rsp_top_own_rows :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid && mbaff && rsp_addr[0] && !rsp_field |->
      (rsp_top & top_rows_mask) == (own_bottom & top_rows_mask))
  else $error("top chroma or 8x8 rows of frame MB %0d are not its top MB's", rsp_addr);

  // KNOWN CONTROL
  control_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(
      {slice_start, req_valid, req_ready, rsp_valid, rsp_ready, upd_valid, upd_ready}
  ))
  else $error("neighbor store control is unknown");

endmodule

bind ez_nbr_store ez_nbr_store_chk u_nbr_store_chk (
    .clk                (clk),
    .aresetn            (aresetn),
    .slice_start        (slice_start),
    .slice_first_mb     (slice_first_mb),
    .slice_width_mbs    (slice_width_mbs),
    .slice_mbaff        (slice_mbaff),
    .slice_chroma       (slice_chroma),
    .req_valid          (req_valid),
    .req_ready          (req_ready),
    .req_mb_addr        (req_mb_addr),
    .req_field          (req_field),
    .req_infer          (req_infer),
    .rsp_valid          (rsp_valid),
    .rsp_ready          (rsp_ready),
    .rsp_left_avail     (rsp_left_avail),
    .rsp_top_avail      (rsp_top_avail),
    .rsp_left           (rsp_left),
    .rsp_top            (rsp_top),
    .rsp_field          (rsp_field),
    .rsp_left_pair_field(rsp_left_pair_field),
    .rsp_top_pair_field (rsp_top_pair_field),
    .rsp_inferred_field (rsp_inferred_field),
    .upd_valid          (upd_valid),
    .upd_ready          (upd_ready),
    .upd_mb_addr        (upd_mb_addr),
    .upd_right          (upd_right),
    .upd_bottom         (upd_bottom),
    .upd_field          (upd_field)
);
