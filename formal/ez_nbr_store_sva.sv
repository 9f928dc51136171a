// Response and line buffer checker bound onto every ez_nbr_store.
module ez_nbr_store_sva #(
    parameter integer NBR_W = 188,
    parameter integer RSP_BOUND = 3  // cycles from the last update below to the response
) (
    input wire             clk,
    input wire             aresetn,
    input wire             slice_start,
    input wire [     17:0] slice_first_mb,
    input wire [      9:0] slice_width_mbs,
    input wire             slice_mbaff,
    input wire             req_valid,
    input wire             req_ready,
    input wire [     17:0] req_mb_addr,
    input wire             rsp_valid,
    input wire             rsp_ready,
    input wire             upd_valid,
    input wire             upd_ready,
    input wire [     17:0] upd_mb_addr,
    input wire [NBR_W-1:0] upd_bottom,
    input wire             upd_field,
    input wire             line_wr_en,
    input wire [      8:0] line_wr_addr,
    input wire [2*NBR_W:0] line_wr_data,
    input wire             line_rd_en,
    input wire [      8:0] line_rd_addr
);

  wire req_fire = req_valid && req_ready;
  wire rsp_fire = rsp_valid && rsp_ready;
  wire upd_fire = upd_valid && upd_ready;

  // SLICE TRACKING
  // Columns count pairs in MBAFF and MBs otherwise.
  logic mbaff;
  logic [9:0] width_mbs;
  logic req_seen;
  logic [16:0] last_pair;
  logic [9:0] req_col;  // column of the last request
  logic [9:0] upd_col;  // column of the next unit updated
  logic [NBR_W-1:0] top_bottom;  // bottom edge of the pair's top MB
  logic owed;
  logic [17:0] owed_addr;
  logic [17:0] upd_expect;
  int wait_count;

  wire req_new_unit = !req_seen || (mbaff ? req_mb_addr[17:1] != last_pair : 1'b1);
  wire [9:0] req_col_next = !req_seen ? req_col : (req_col == width_mbs - 1'b1) ? 10'd0 : req_col + 1'b1;
  wire upd_unit_end = !mbaff || upd_mb_addr[0];
  wire [17:0] first_unit = slice_mbaff ? {1'b0, slice_first_mb[17:1]} : slice_first_mb;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      req_seen   <= 1'b0;
      owed       <= 1'b0;
      wait_count <= 0;
      mbaff      <= 1'b0;
      width_mbs  <= 10'd1;
    end else if (slice_start) begin
      mbaff      <= slice_mbaff;
      width_mbs  <= slice_width_mbs;
      req_seen   <= 1'b0;
      req_col    <= 10'(first_unit % slice_width_mbs);
      upd_col    <= 10'(first_unit % slice_width_mbs);
      upd_expect <= slice_first_mb;
      owed       <= 1'b0;
      wait_count <= 0;
    end else begin
      if (req_fire) begin
        req_seen  <= 1'b1;
        last_pair <= req_mb_addr[17:1];
        owed      <= 1'b1;
        owed_addr <= req_mb_addr;
        if (req_new_unit) req_col <= req_col_next;
      end else if (rsp_fire) begin
        owed <= 1'b0;
      end

      if (upd_fire) begin
        upd_expect <= upd_mb_addr + 1'b1;
        if (!upd_mb_addr[0]) top_bottom <= upd_bottom;
        if (upd_unit_end) upd_col <= (upd_col == width_mbs - 1'b1) ? 10'd0 : upd_col + 1'b1;
      end

      if (owed && upd_expect == owed_addr && !rsp_valid) wait_count <= wait_count + 1;
      else wait_count <= 0;
    end
  end

  // ONE RESPONSE PER REQUEST
  rsp_only_owed :
  assert property (@(posedge clk) disable iff (!aresetn) rsp_valid |-> owed)
  else $error("neighbor response without a request");

  req_not_while_owed :
  assert property (@(posedge clk) disable iff (!aresetn) req_fire |-> !owed)
  else $error("neighbor request taken while a response is owed");

  rsp_given :
  assert property (@(posedge clk) disable iff (!aresetn) wait_count < RSP_BOUND)
  else
    $error(
        "no neighbor response %0d cycles after the updates below MB %0d",
        RSP_BOUND,
        $sampled(
            owed_addr
        )
    );

  // LINE BUFFER
  line_read_once :
  assert property (@(posedge clk) disable iff (!aresetn) !slice_start |-> line_rd_en == (req_fire && req_new_unit))
  else
    $error(
        "line buffer read %b for request of MB %0d", $sampled(line_rd_en), $sampled(req_mb_addr)
    );

  line_read_column :
  assert property (@(posedge clk) disable iff (!aresetn) line_rd_en && !slice_start |-> line_rd_addr == 9'(req_col_next))
  else
    $error(
        "line buffer read at column %0d, expected %0d",
        $sampled(
            line_rd_addr
        ),
        $sampled(
            req_col_next
        )
    );

  line_write_once :
  assert property (@(posedge clk) disable iff (!aresetn) !slice_start |-> line_wr_en == (upd_fire && upd_unit_end))
  else
    $error(
        "line buffer write %b for update of MB %0d", $sampled(line_wr_en), $sampled(upd_mb_addr)
    );

  line_write_column :
  assert property (@(posedge clk) disable iff (!aresetn) line_wr_en && !slice_start |-> line_wr_addr == 9'(upd_col))
  else
    $error(
        "line buffer written at column %0d, expected %0d", $sampled(line_wr_addr), $sampled(upd_col)
    );

  line_write_entry :
  assert property (@(posedge clk) disable iff (!aresetn) line_wr_en && !slice_start |->
      line_wr_data === (mbaff ? {upd_field, upd_bottom, top_bottom} : {{(NBR_W + 1) {1'b0}}, upd_bottom}))
  else
    $error(
        "line buffer entry for MB %0d is not the pair's bottom edges and flag",
        $sampled(
            upd_mb_addr
        )
    );

endmodule

bind ez_nbr_store ez_nbr_store_sva #(
    .NBR_W(EZ_NBR_W)
) u_nbr_store_sva (
    .clk            (clk),
    .aresetn        (aresetn),
    .slice_start    (slice_start),
    .slice_first_mb (slice_first_mb),
    .slice_width_mbs(slice_width_mbs),
    .slice_mbaff    (slice_mbaff),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .req_mb_addr    (req_mb_addr),
    .rsp_valid      (rsp_valid),
    .rsp_ready      (rsp_ready),
    .upd_valid      (upd_valid),
    .upd_ready      (upd_ready),
    .upd_mb_addr    (upd_mb_addr),
    .upd_bottom     (upd_bottom),
    .upd_field      (upd_field),
    .line_wr_en     (u_line.wr_en),
    .line_wr_addr   (u_line.wr_addr),
    .line_wr_data   (u_line.wr_data),
    .line_rd_en     (u_line.rd_en),
    .line_rd_addr   (u_line.rd_addr)
);
