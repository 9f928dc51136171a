// Random slices through the neighbor store against a reference of every edge.
module tb_nbr_store;

  `include "ez_defs.vh"

  localparam integer SLICES = 60;
  localparam integer MBAFF_SLICES = 40;

  `include "nbr_store_harness.svh"

  function automatic logic [EZ_NBR_W-1:0] edge_word(int mb, int side);
    logic [EZ_NBR_W-1:0] word;
    for (int k = 0; k < EZ_NBR_W; k += 32)
    word[k+:32] = (mb * 32'h9e37_79b1) ^ (k * 977) ^ (side << 31);
    return word;
  endfunction

  // USER SIDE
  int first;
  int width;
  int count;
  int rsp_done;
  int mbs_checked = 0;
  int stall_max;
  int mbaff_checked = 0;

  task automatic idle(int max);
    repeat ($urandom_range(max, 0)) @(posedge clk);
  endtask

  // Runs one progressive slice of count MBs from first, width MBs wide
  task automatic progressive_slice(input int s);
    rsp_done = first - 1;
    slice_chroma <= 2'(s % 4);
    slice_start <= 1'b1;
    slice_first_mb <= first;
    slice_width_mbs <= width[9:0];
    @(posedge clk);
    slice_start <= 1'b0;
    fork
      requests();
      responses();
    join
    idle(5);
  endtask

  task automatic requests();
    for (int n = first; n < first + count; n++) begin
      idle(stall_max);
      req_valid   <= 1'b1;
      req_mb_addr <= n;
      do @(posedge clk); while (!req_take);
      req_valid <= 1'b0;
      // The next request waits for this MB's response, as a real user does.
      while (rsp_done < n) @(posedge clk);
    end
  endtask

  task automatic responses();
    logic [EZ_NBR_W-1:0] want_left;
    logic [EZ_NBR_W-1:0] want_top;
    bit want_left_avail;
    bit want_top_avail;
    for (int n = first; n < first + count; n++) begin
      idle(stall_max);
      rsp_ready <= 1'b1;
      do @(posedge clk); while (!rsp_take);
      rsp_ready <= 1'b0;
      want_left_avail = (n % width != 0) && (n > first);
      want_top_avail = (n - width >= first);
      want_left = want_left_avail ? edge_word(n - 1, 0) : '0;
      want_top = want_top_avail ? edge_word(n - width, 1) : '0;
      if (seen_left_avail !== want_left_avail || seen_top_avail !== want_top_avail ||
          seen_left !== want_left || seen_top !== want_top) begin
        errors++;
        $error("MB %0d width %0d first %0d: avail %b%b want %b%b, data match %b%b", n, width,
               first, seen_left_avail, seen_top_avail, want_left_avail, want_top_avail,
               seen_left === want_left, seen_top === want_top);
      end
      mbs_checked++;
      rsp_done = n;
      idle(stall_max);
      upd_valid   <= 1'b1;
      upd_mb_addr <= n;
      upd_right   <= edge_word(n, 0);
      upd_bottom  <= edge_word(n, 1);
      do @(posedge clk); while (!upd_take);
      upd_valid <= 1'b0;
    end
  endtask


  // MBAFF REFERENCE
  // Neighbor locations of ITU-T Rec. H.264, Table 6-4, for luma or chroma
  // location (-1, yN): whether the left pair's bottom MB holds it, and yM.
  function automatic void table_left(input bit cur_frame, input bit cur_top, input bit left_frame,
                                     input int y, input int max_h, output bit lower,
                                     output int y_m);
    if (cur_frame && left_frame) begin
      lower = !cur_top;
      y_m   = y;
    end else if (cur_frame) begin
      lower = y % 2;
      y_m   = cur_top ? y >> 1 : (y + max_h) >> 1;
    end else if (!left_frame) begin
      lower = !cur_top;
      y_m   = y;
    end else begin
      lower = (y >= max_h / 2);
      y_m   = (y << 1) + (cur_top ? 0 : 1) - (lower ? max_h : 0);
    end
  endfunction

  function automatic logic [EZ_NBR_W-1:0] scaled(logic [EZ_NBR_W-1:0] word, bit cur_field,
                                                 bit nbr_field);
    int v;
    for (int k = 0; k < 8; k++) begin
      v = word[EZ_N_MVD+(2*k+1)*EZ_N_MVD_W+:EZ_N_MVD_W];
      if (!cur_field && nbr_field) v = (2 * v > EZ_N_MVD_MAX) ? EZ_N_MVD_MAX : 2 * v;
      else if (cur_field && !nbr_field) v = v / 2;
      word[EZ_N_MVD+(2*k+1)*EZ_N_MVD_W+:EZ_N_MVD_W] = v;
    end
    if (!cur_field && nbr_field) begin
      word[EZ_N_REF_GT0_L0+:2] = word[EZ_N_REF_GT1_L0+:2];
      word[EZ_N_REF_GT0_L1+:2] = word[EZ_N_REF_GT1_L1+:2];
    end
    word[EZ_N_REF_GT1_L0+:2] = '0;
    word[EZ_N_REF_GT1_L1+:2] = '0;
    return word;
  endfunction

  // Chroma entries follow the luma 4x4 rows when MbHeightC is 16. In 4:2:0
  // the two used entries are rows of an 8-row MB and the other two come with
  // the MB-level fields. In 4:0:0 the chroma fields are only required to be
  // known, so chroma_care masks them.
  function automatic logic [EZ_NBR_W-1:0] left_want(int pair, bit cur_field, bit left_field,
                                                    bit cur_bottom, logic [1:0] chroma);
    logic [EZ_NBR_W-1:0] word;
    logic [EZ_NBR_W-1:0] src;
    bit lower;
    int y_m;
    int q;
    bit tall = (chroma == EZ_CHROMA_422 || chroma == EZ_CHROMA_444);
    table_left(!cur_field, !cur_bottom, !left_field, 0, 16, lower, y_m);
    word = edge_word(2 * pair + lower, 0);
    for (int r = 0; r < 4; r++) begin
      table_left(!cur_field, !cur_bottom, !left_field, 4 * r, 16, lower, y_m);
      src = edge_word(2 * pair + lower, 0);
      q = y_m / 4;
      word[EZ_N_CBF_LUMA+r] = src[EZ_N_CBF_LUMA+q];
      word[EZ_N_MVD+28*r+:28] = src[EZ_N_MVD+28*q+:28];
      word[EZ_N_TOTAL_COEFF+5*r+:5] = src[EZ_N_TOTAL_COEFF+5*q+:5];
    end
    for (int r = 0; r < 2; r++) begin
      table_left(!cur_field, !cur_bottom, !left_field, 8 * r, 16, lower, y_m);
      src = edge_word(2 * pair + lower, 0);
      q = y_m / 8;
      word[EZ_N_CBP_LUMA+2*r+:2] = src[EZ_N_CBP_LUMA+2*q+:2];
      word[EZ_N_REF_GT0_L0+r] = src[EZ_N_REF_GT0_L0+q];
      word[EZ_N_REF_GT0_L1+r] = src[EZ_N_REF_GT0_L1+q];
      word[EZ_N_REF_GT1_L0+r] = src[EZ_N_REF_GT1_L0+q];
      word[EZ_N_REF_GT1_L1+r] = src[EZ_N_REF_GT1_L1+q];
      for (int c = 0; c < 3; c++) word[EZ_N_CBF_8X8+2*c+r] = src[EZ_N_CBF_8X8+2*c+q];
    end
    for (int r = 0; r < (tall ? 4 : 2); r++) begin
      table_left(!cur_field, !cur_bottom, !left_field, 4 * r, tall ? 16 : 8, lower, y_m);
      src = edge_word(2 * pair + lower, 0);
      q = y_m / 4;
      word[EZ_N_CBF_CB_AC+r] = src[EZ_N_CBF_CB_AC+q];
      word[EZ_N_CBF_CR_AC+r] = src[EZ_N_CBF_CR_AC+q];
      word[EZ_N_TC_CB+5*r+:5] = src[EZ_N_TC_CB+5*q+:5];
      word[EZ_N_TC_CR+5*r+:5] = src[EZ_N_TC_CR+5*q+:5];
    end
    return scaled(word, cur_field, left_field);
  endfunction

  function automatic logic [EZ_NBR_W-1:0] chroma_care(logic [1:0] chroma);
    logic [EZ_NBR_W-1:0] mask = '1;
    if (chroma == EZ_CHROMA_400) begin
      mask[EZ_N_CBF_CB_AC+:4] = '0;
      mask[EZ_N_CBF_CR_AC+:4] = '0;
      mask[EZ_N_TC_CB+:20] = '0;
      mask[EZ_N_TC_CR+:20] = '0;
      mask[EZ_N_CBF_8X8+2+:4] = '0;
    end
    return mask;
  endfunction

  // One MBAFF slice, each MB requested once or twice and updated while the
  // next MB's first request is already waiting.
  bit pair_field  [int];
  int upd_pending;

  task automatic mbaff_update(int n, bit field);
    idle(stall_max);
    upd_valid   <= 1'b1;
    upd_mb_addr <= n;
    upd_right   <= edge_word(n, 0);
    upd_bottom  <= edge_word(n, 1);
    // The top MB's flag is ignored, so it is sent inverted.
    upd_field   <= (n % 2) ? field : !field;
    do @(posedge clk); while (!upd_take);
    upd_valid <= 1'b0;
    upd_pending = 0;
  endtask

  task automatic mbaff_check(input int n, input bit infer, input bit field, output bit used);
    int pair = n / 2;
    int col = pair % width;
    bit bottom = n % 2;
    bit left_avail = (col != 0) && (pair - 1 >= first);
    bit top_avail = (pair - width >= first);
    bit left_f = left_avail && pair_field[pair-1];
    bit top_f = top_avail && pair_field[pair-width];
    bit inferred = left_avail ? left_f : top_f;
    bit cur = infer ? inferred : field;
    bit want_top_avail = top_avail || (bottom && !cur);
    logic [EZ_NBR_W-1:0] want_left;
    logic [EZ_NBR_W-1:0] want_top;
    logic [EZ_NBR_W-1:0] care = chroma_care(slice_chroma);
    bit left_ok;
    bit top_ok;

    idle(stall_max);
    req_valid   <= 1'b1;
    req_mb_addr <= n;
    req_infer   <= infer;
    req_field   <= infer ? $urandom_range(1, 0) : field;
    do @(posedge clk); while (!req_take);
    req_valid <= 1'b0;
    idle(stall_max);
    rsp_ready <= 1'b1;
    do @(posedge clk); while (!rsp_take);
    rsp_ready <= 1'b0;

    want_left = left_avail ? left_want(pair - 1, cur, left_f, bottom, slice_chroma) : '0;
    if (bottom && !cur) want_top = scaled(edge_word(n - 1, 1), 1'b0, 1'b0);
    else if (!top_avail) want_top = '0;
    else if (cur && !bottom && top_f)
      want_top = scaled(edge_word(2 * (pair - width), 1), cur, 1'b1);
    else want_top = scaled(edge_word(2 * (pair - width) + 1, 1), cur, top_f);
    left_ok = (seen_left & care) === (want_left & care) && !$isunknown(seen_left);
    top_ok  = (seen_top & care) === (want_top & care) && !$isunknown(seen_top);
    if (seen_left_avail !== left_avail || seen_top_avail !== want_top_avail || !left_ok ||
        !top_ok || seen_field !== cur ||
        seen_left_pair_field !== left_f || seen_top_pair_field !== top_f ||
        seen_inferred !== inferred) begin
      errors++;
      $error(
          "MBAFF MB %0d width %0d first pair %0d ChromaArrayType %0d %s%0d: avail %b%b want %b%b, field %b%b%b%b want %b%b%b%b, data match %b%b",
          n, width, first, slice_chroma, infer ? "infer " : "field ", field, seen_left_avail,
          seen_top_avail, left_avail, want_top_avail, seen_field, seen_left_pair_field,
          seen_top_pair_field, seen_inferred, cur, left_f, top_f, inferred, left_ok, top_ok);
    end
    used = cur;
    mbaff_checked++;
  endtask

  task automatic mbaff_slice(int pairs, bit alternate);
    for (int p = first; p < first + pairs; p++) begin
      bit field = alternate ? (p / width) % 2 : $urandom_range(1, 0);
      for (int n = 2 * p; n < 2 * p + 2; n++) begin
        bit first_infer = $urandom_range(1, 0);
        bit used;
        mbaff_check(n, first_infer, field, used);
        // A requester asks again when the inferred flag was wrong, and at
        // random with the other flag to reach the second request's path.
        if (used != field) mbaff_check(n, 1'b0, field, used);
        else if ($urandom_range(2, 0) == 0) mbaff_check(n, 1'b0, !used, used);
        pair_field[p] = field;
        while (upd_pending) @(posedge clk);
        upd_pending = 1;
        fork
          automatic int mb = n;
          automatic bit mb_field = field;
          mbaff_update(mb, mb_field);
        join_none
      end
    end
    while (upd_pending) @(posedge clk);
  endtask

  initial begin
    static int widths[8] = '{1, 2, 3, 5, 11, 120, 511, 512};
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;
    @(posedge clk);

    // IDLE FROM RESET
    // Before its first slice the store has nothing to initialize, so both
    // inputs are ready and no response is offered for longer than a slice
    // initialization takes.
    repeat (16) begin
      @(negedge clk);
      if (req_ready !== 1'b1 || upd_ready !== 1'b1 || rsp_valid !== 1'b0) begin
        errors++;
        $error("not idle after reset: req_ready %b upd_ready %b rsp_valid %b", req_ready,
               upd_ready, rsp_valid);
      end
    end
    @(posedge clk);

    // LAST ROWS OF THE LARGEST PICTURES
    // Short slices end at the last MB of a 511 x 513 picture and at the last
    // pair of a 140 x 1,872 MBAFF frame, where an address plus the width runs
    // past 18 bits (17 for pairs).
    if ($test$plusargs("last_rows")) begin
      for (int s = 0; s < 12; s++) begin
        width = 511;
        count = (s % 6) + 1;
        first = 511 * 513 - count;
        stall_max = (s % 3 == 0) ? 0 : 3;
        progressive_slice(s);
      end
      for (int s = 0; s < 8; s++) begin
        width = 140;
        first = 140 * 936 - 2;
        stall_max = (s % 3 == 0) ? 0 : 3;
        pair_field.delete();
        slice_chroma <= 2'(s % 4);
        slice_start <= 1'b1;
        slice_mbaff <= 1'b1;
        slice_first_mb <= 2 * first;
        slice_width_mbs <= width[9:0];
        @(posedge clk);
        slice_start <= 1'b0;
        mbaff_slice(2, 1'b0);
        idle(5);
      end
      $display("METRIC nbr_store_mbs %0d", mbs_checked);
      $display("METRIC nbr_store_mbaff_requests %0d", mbaff_checked);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    for (int s = 0; s < SLICES; s++) begin
      width = widths[$urandom_range(7, 0)];
      first = $urandom_range(3 * width, 0);
      count = (width > 100) ? $urandom_range(2 * width + 20, 1) : $urandom_range(40, 1);
      stall_max = (s % 3 == 0) ? 0 : 3;
      if ($test$plusargs("verbose"))
        $display("slice %0d width %0d first %0d count %0d", s, width, first, count);
      progressive_slice(s);
    end

    // MBAFF SLICES
    // first counts pairs here. The last slice is a picture 8,192 pixels wide
    // whose pair rows alternate between field and frame.
    for (int s = 0; s <= MBAFF_SLICES; s++) begin
      automatic bit alternate = (s == MBAFF_SLICES);
      width = alternate ? 512 : widths[$urandom_range(7, 0)];
      first = alternate ? 0 : $urandom_range(2 * width, 0);
      stall_max = (s % 3 == 0) ? 0 : 3;
      pair_field.delete();
      slice_chroma <= alternate ? EZ_CHROMA_422 : 2'(s % 4);
      slice_start <= 1'b1;
      slice_mbaff <= 1'b1;
      slice_first_mb <= 2 * first;
      slice_width_mbs <= width[9:0];
      @(posedge clk);
      slice_start <= 1'b0;
      if (alternate) mbaff_slice(4 * width, 1'b1);
      else mbaff_slice((width > 100) ? $urandom_range(width + 10, 1) : $urandom_range(30, 1), 1'b0);
      idle(5);
    end

    $display("METRIC nbr_store_mbs %0d", mbs_checked);
    $display("METRIC nbr_store_mbaff_requests %0d", mbaff_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED on timeout");
    $finish;
  end

endmodule
