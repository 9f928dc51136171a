// Checker bound onto ez_sched.
module ez_sched_chk (
    input wire clk,
    input wire aresetn,

    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,

    input wire         rd0_cmd_valid,
    input wire         rd0_cmd_ready,
    input wire [ 71:0] rd0_cmd,
    input wire         rd1_cmd_valid,
    input wire         rd1_cmd_ready,
    input wire [ 71:0] rd1_cmd,
    input wire         rd2_cmd_valid,
    input wire         rd2_cmd_ready,
    input wire [ 71:0] rd2_cmd,
    input wire         rd3_cmd_valid,
    input wire         rd3_cmd_ready,
    input wire [ 71:0] rd3_cmd,
    input wire         wr0_cmd_valid,
    input wire         wr0_cmd_ready,
    input wire [ 39:0] wr0_cmd_addr,
    input wire         wr0_valid,
    input wire         wr0_ready,
    input wire [133:0] wr0_beat,
    input wire         wr1_cmd_valid,
    input wire         wr1_cmd_ready,
    input wire [ 39:0] wr1_cmd_addr,
    input wire         wr2_cmd_valid,
    input wire         wr2_cmd_ready,
    input wire [ 39:0] wr2_cmd_addr,
    input wire         enc_job_valid,
    input wire         enc_job_ready,
    input wire [533:0] enc_job,
    input wire         dec_job_valid,
    input wire         dec_job_ready,
    input wire [533:0] dec_job,
    input wire         enc_hdr_valid,
    input wire         enc_hdr_ready,
    input wire [128:0] enc_hdr,

    input wire [ 15:0] q_take,
    input wire [ 15:0] q_unpick,
    input wire [ 15:0] posted,
    input wire [ 15:0] room,
    input wire [ 15:0] q_enable,
    input wire [ 15:0] q_cached,
    input wire         cpl_event_valid,
    input wire [  3:0] cpl_event_queue,
    input wire [255:0] q_desc_head,
    input wire [255:0] q_desc_tail,
    input wire [ 63:0] q_desc_size,
    input wire [255:0] q_cpl_head,
    input wire [ 63:0] q_cpl_size,
    input wire [255:0] q_cpl_tail,
    input wire [255:0] q_cpl_issue,
    input wire [ 15:0] q_desc_resize,
    input wire [ 15:0] q_cpl_resize,
    input wire         record_issue,
    input wire [  3:0] record_queue,
    input wire [ 15:0] record_index,
    input wire [  1:0] record_slot,      // writer slot of the record issued
    input wire [  1:0] event_slot,       // writer slot of the record counted
    input wire         enc_running,
    input wire         enc_lookahead,
    input wire         dec_running,
    input wire         dec_lookahead,
    input wire         enc_done_valid,
    input wire         dec_done_valid,
    input wire         enc_abort,
    input wire         dec_abort,
    input wire [ 15:0] q_disable,
    input wire [ 15:0] sx_purge,
    input wire         sx_purge_keep,
    input wire         enc_take,
    input wire         dec_take,
    input wire [ 15:0] elig_enc,
    input wire [ 15:0] elig_dec,
    input wire [ 15:0] live_enc,
    input wire [ 15:0] live_dec,
    input wire         enc_replace,
    input wire         dec_replace,
    input wire         enc_fetched,
    input wire         dec_fetched,
    input wire         enc_asking,
    input wire         dec_asking,
    input wire         enc_marked,
    input wire         dec_marked,
    input wire         enc_in_rewind,
    input wire         dec_in_rewind,
    input wire         enc_tail_rewind,
    input wire         enc_orphan,
    input wire         dec_orphan,
    input wire         enc_drop,
    input wire         dec_drop
);

  `include "ez_defs.vh"

  // HANDSHAKES
  ez_hs_chk #(
      .WIDTH(2)
  ) u_b_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .data   (s_axil_bresp)
  );
  ez_hs_chk #(
      .WIDTH(34)
  ) u_r_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .data   ({s_axil_rresp, s_axil_rdata})
  );
  ez_hs_chk #(
      .WIDTH(72)
  ) u_rd0_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (rd0_cmd_valid),
      .ready  (rd0_cmd_ready),
      .data   (rd0_cmd)
  );
  ez_hs_chk #(
      .WIDTH(72)
  ) u_rd1_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (rd1_cmd_valid),
      .ready  (rd1_cmd_ready),
      .data   (rd1_cmd)
  );
  ez_hs_chk #(
      .WIDTH(72)
  ) u_rd2_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (rd2_cmd_valid),
      .ready  (rd2_cmd_ready),
      .data   (rd2_cmd)
  );
  ez_hs_chk #(
      .WIDTH(72)
  ) u_rd3_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (rd3_cmd_valid),
      .ready  (rd3_cmd_ready),
      .data   (rd3_cmd)
  );
  ez_hs_chk #(
      .WIDTH(40)
  ) u_wr0_cmd_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr0_cmd_valid),
      .ready  (wr0_cmd_ready),
      .data   (wr0_cmd_addr)
  );
  ez_hs_chk #(
      .WIDTH(134)
  ) u_wr0_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr0_valid),
      .ready  (wr0_ready),
      .data   (wr0_beat)
  );
  ez_hs_chk #(
      .WIDTH(40)
  ) u_wr1_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr1_cmd_valid),
      .ready  (wr1_cmd_ready),
      .data   (wr1_cmd_addr)
  );
  ez_hs_chk #(
      .WIDTH(40)
  ) u_wr2_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr2_cmd_valid),
      .ready  (wr2_cmd_ready),
      .data   (wr2_cmd_addr)
  );
  ez_hs_chk #(
      .WIDTH(534)
  ) u_enc_job_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (enc_job_valid),
      .ready  (enc_job_ready),
      .data   (enc_job)
  );
  ez_hs_chk #(
      .WIDTH(534)
  ) u_dec_job_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (dec_job_valid),
      .ready  (dec_job_ready),
      .data   (dec_job)
  );
  ez_hs_chk #(
      .WIDTH(129)
  ) u_hdr_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (enc_hdr_valid),
      .ready  (enc_hdr_ready),
      .data   (enc_hdr)
  );

  // AXI-LITE RESPONSES
  b_okay :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else $error("write response not OKAY");

  r_okay :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("read response not OKAY");

  write_answered :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready |=> s_axil_bvalid)
  else $error("write not answered in the cycle after its handshakes");

  read_answered :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_arvalid && s_axil_arready |=> ##1 s_axil_rvalid)
  else $error("read not answered two cycles after its handshake");

  one_write_at_a_time :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("write accepted while a response is pending");

  one_read_at_a_time :
  assert property (@(posedge clk) disable iff (!aresetn) s_axil_rvalid |-> !s_axil_arready)
  else $error("read accepted while data is pending");

  quiet_in_reset :
  assert property (@(posedge clk) !aresetn ##1 !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !rd0_cmd_valid && !wr0_cmd_valid && !wr0_valid &&
      !enc_job_valid && !dec_job_valid && !enc_hdr_valid)
  else $error("valid or ready high during reset");

  // RING INVARIANTS
  function automatic logic [15:0] mask_of(input logic [3:0] size_log2);
    return (16'd1 << size_log2) - 16'd1;
  endfunction

  logic [15:0] picked[16];  // picked jobs without a written completion

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_queue
      wire [15:0] desc_mask = mask_of(q_desc_size[4*g+:4]);
      wire [15:0] cpl_mask = mask_of(q_cpl_size[4*g+:4]);

      take_only_posted :
      assert property (@(posedge clk) disable iff (!aresetn) q_take[g] |-> posted[g] && q_enable[g] && q_cached[g])
      else $error("queue %0d picked past its tail or while disabled", g);

      take_only_with_room :
      assert property (@(posedge clk) disable iff (!aresetn) q_take[g] |-> room[g])
      else $error("queue %0d picked without a free completion slot", g);

      head_in_ring :
      assert property (@(posedge clk) disable iff (!aresetn) (q_desc_head[16*g+:16] & ~desc_mask) == 16'd0)
      else $error("queue %0d DESC_HEAD outside its ring", g);

      cpl_tail_in_ring :
      assert property (@(posedge clk) disable iff (!aresetn) (q_cpl_tail[16*g+:16] & ~cpl_mask) == 16'd0)
      else $error("queue %0d CPL_TAIL outside its ring", g);

      record_slot_in_ring :
      assert property (@(posedge clk) disable iff (!aresetn) (q_cpl_issue[16*g+:16] & ~cpl_mask) == 16'd0)
      else $error("queue %0d next completion slot outside its ring", g);

      // A size write restarts both indices of the ring at 0
      desc_indices_restart_on_resize :
      assert property (@(posedge clk) disable iff (!aresetn) q_desc_resize[g] |=> q_desc_head[16*g+:16] == 16'd0 &&
          q_desc_tail[16*g+:16] == 16'd0)
      else $error("queue %0d DESC_HEAD or DESC_TAIL kept across a DESC_SIZE write", g);

      cpl_indices_restart_on_resize :
      assert property (@(posedge clk) disable iff (!aresetn) q_cpl_resize[g] |=> q_cpl_head[16*g+:16] == 16'd0 &&
          q_cpl_tail[16*g+:16] == 16'd0)
      else $error("queue %0d CPL_HEAD or CPL_TAIL kept across a CPL_SIZE write", g);

      wire [16:0] held = {1'b0, picked[g]} + {1'b0, (q_cpl_tail[16*g+:16] - q_cpl_head[16*g+:16]) & cpl_mask};

      cpl_within_capacity :
      assert property (@(posedge clk) disable iff (!aresetn) held <= {1'b0, cpl_mask})
      else $error("queue %0d holds more completions than its ring", g);

      cpl_only_for_picks :
      assert property (@(posedge clk) disable iff (!aresetn) cpl_event_valid && cpl_event_queue == g |-> picked[g] != 16'd0)
      else $error("queue %0d completion without a picked job", g);

      always @(posedge clk) begin
        if (!aresetn) picked[g] <= 16'd0;
        else
          picked[g] <= picked[g] + {15'd0, q_take[g]} - {15'd0, q_unpick[g]} -
              {15'd0, cpl_event_valid && cpl_event_queue == g};
      end
    end
  endgenerate

  // COMPLETION RINGS SEEN FROM THE HOST
  // Each queue's completion ring follows the register writes at the AXI4-Lite
  // port. CPL_BASE_LO is held until a CPL_BASE_HI write sets the whole base,
  // and ring registers change only while the queue is disabled. A CPL_BASE_HI
  // or CPL_SIZE write is a move. The writer forms one record address at a
  // time, after the previous record's write command, so a record may land in
  // a ring left since that command: the one in effect then, or the one before
  // the last move.
  logic [15:0] host_enabled;
  logic [27:0] host_low    [16];  // CPL_BASE_LO [31:4] until CPL_BASE_HI
  logic [39:0] host_base   [16];
  logic [ 3:0] host_log2   [16];
  logic [39:0] prior_base  [16];  // before the last move
  logic [ 3:0] prior_log2  [16];
  logic [39:0] issued_base [16];  // at the first move since the last record command
  logic [ 3:0] issued_log2 [16];
  logic [15:0] moved;  // a move since the last record command

  wire        write_now;
  wire        write_queue_hit;
  wire [ 3:0] write_queue;
  wire [ 5:0] write_offset;
  wire [31:0] write_data;
  wire [ 3:0] write_strb;
  wire [31:0] write_mask;

  ez_axil_write_tap u_write_tap (
      .clk            (clk),
      .aresetn        (aresetn),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .write_now      (write_now),
      .write_queue_hit(write_queue_hit),
      .write_queue    (write_queue),
      .write_offset   (write_offset),
      .write_data     (write_data),
      .write_strb     (write_strb),
      .write_mask     (write_mask)
  );

  function automatic logic [31:0] merged(input logic [31:0] old_value);
    return (old_value & ~write_mask) | (write_data & write_mask);
  endfunction

  function automatic logic in_ring(input logic [39:0] addr, input logic [39:0] base,
                                   input logic [3:0] size_log2);
    logic [39:0] offset = addr - base;
    return offset[4:0] == 5'd0 && (offset >> 5) < (40'd1 << size_log2);
  endfunction

  always @(posedge clk) begin
    if (!aresetn) begin
      host_enabled <= 16'd0;
      moved        <= 16'd0;
      for (int q = 0; q < 16; q++) begin
        host_low[q]    <= 28'd0;
        host_base[q]   <= 40'd0;
        host_log2[q]   <= 4'd0;
        prior_base[q]  <= 40'd0;
        prior_log2[q]  <= 4'd0;
        issued_base[q] <= 40'd0;
        issued_log2[q] <= 4'd0;
      end
    end else begin
      if (record_issue) moved <= 16'd0;
      if (write_now && write_queue_hit) begin
        automatic int q = write_queue;
        automatic logic [31:0] value;
        automatic logic move = 1'b0;
        case (write_offset)
          EZ_QREG_CFG: begin
            value = merged({31'd0, host_enabled[q]});
            host_enabled[q] <= value[EZ_CFG_ENABLE] && !value[EZ_CFG_ABORT];
          end
          EZ_QREG_CPL_BASE_LO:
          if (!host_enabled[q]) begin
            value = merged({host_low[q], 4'd0});
            host_low[q] <= value[31:4];
          end
          EZ_QREG_CPL_BASE_HI:
          if (!host_enabled[q]) begin
            value = merged({24'd0, host_base[q][39:32]});
            host_base[q] <= {value[7:0], host_low[q], 4'd0};
            move = 1'b1;
          end
          EZ_QREG_CPL_SIZE:
          if (!host_enabled[q] && write_strb[0]) begin
            value = merged({28'd0, host_log2[q]});
            host_log2[q] <= value[3:0];
            move = 1'b1;
          end
          default: ;
        endcase
        if (move) begin
          prior_base[q] <= host_base[q];
          prior_log2[q] <= host_log2[q];
          if (!moved[q] || record_issue) begin
            issued_base[q] <= host_base[q];
            issued_log2[q] <= host_log2[q];
          end
          moved[q] <= 1'b1;
        end
      end
    end
  end

  // A record's write command goes to a slot of a ring whose base a
  // CPL_BASE_HI write set whole, never to one made of two bases' halves.
  wire record_in_ring = in_ring(wr0_cmd_addr, host_base[record_queue], host_log2[record_queue]);
  wire record_in_old_ring = moved[record_queue] &&
      (in_ring(wr0_cmd_addr, prior_base[record_queue], prior_log2[record_queue]) ||
       in_ring(wr0_cmd_addr, issued_base[record_queue], issued_log2[record_queue]));

  record_in_whole_ring :
  assert property (@(posedge clk) disable iff (!aresetn) record_issue |-> record_in_ring || record_in_old_ring)
  else
    $error(
        "queue %0d completion record written at %h, outside its ring at %h",
        $sampled(
            record_queue
        ),
        $sampled(
            wr0_cmd_addr
        ),
        $sampled(
            host_base[record_queue]
        )
    );

  // COUNTED AT CPL_TAIL
  // The address of each writer slot's last record write is kept. A record is
  // counted only after a write to the slot CPL_TAIL names in the ring at
  // CPL_BASE, whatever moves or resizes came between.
  logic [39:0] slot_addr[4];
  logic [3:0] slot_written;  // the slot's record was issued since its pick

  wire record_first = record_issue && !slot_written[record_slot];
  wire [39:0] counted_addr = host_base[cpl_event_queue] +
      {19'd0, q_cpl_tail[16*cpl_event_queue+:16], 5'd0};

  always @(posedge clk) begin
    if (!aresetn) slot_written <= 4'd0;
    else begin
      if (cpl_event_valid) slot_written[event_slot] <= 1'b0;
      if (record_issue) begin
        slot_addr[record_slot]    <= wr0_cmd_addr;
        slot_written[record_slot] <= 1'b1;
      end
    end
  end

  cpl_counted_at_tail :
  assert property (@(posedge clk) disable iff (!aresetn) cpl_event_valid |-> slot_written[event_slot] &&
      slot_addr[event_slot] == counted_addr)
  else
    $error(
        "queue %0d completion counted at %h, last written at %h",
        $sampled(
            cpl_event_queue
        ),
        $sampled(
            counted_addr
        ),
        $sampled(
            slot_addr[event_slot]
        )
    );

  // ONE COMPLETION PER PICK, IN PICK ORDER
  // Every pick gets a record, so a queue's records follow its ring order. A
  // DESC_SIZE write starts the order again at slot 0 once the records of the
  // jobs picked from the old ring are out. Those follow the old ring's mask.
  // A record written again after a completion ring move is left out.
  logic [15:0] expect_index[16];
  logic [15:0] unissued[16];  // picks whose record is not issued yet
  logic [15:0] old_left[16];  // of those, picked before the last DESC_SIZE write
  logic [15:0] old_mask[16];

  always @(posedge clk) begin
    if (!aresetn) begin
      for (int q = 0; q < 16; q++) begin
        expect_index[q] <= 16'd0;
        unissued[q]     <= 16'd0;
        old_left[q]     <= 16'd0;
        old_mask[q]     <= 16'd0;
      end
    end else begin
      for (int q = 0; q < 16; q++) begin
        automatic logic issued = record_first && record_queue == q;
        automatic logic [15:0] mask = (old_left[q] != 16'd0) ? old_mask[q] : mask_of(q_desc_size[4*q+:4]);
        unissued[q] <= unissued[q] + {15'd0, q_take[q]} - {15'd0, q_unpick[q]} - {15'd0, issued};
        if (issued) begin
          expect_index[q] <= (old_left[q] == 16'd1) ? 16'd0 : (record_index + 16'd1) & mask;
          if (old_left[q] != 16'd0) old_left[q] <= old_left[q] - 16'd1;
        end
        if (q_desc_resize[q]) begin
          automatic logic [15:0] left = unissued[q] - {15'd0, issued};
          if (left == 16'd0) expect_index[q] <= 16'd0;
          old_left[q] <= left;
          if (old_left[q] == 16'd0) old_mask[q] <= mask_of(q_desc_size[4*q+:4]);
        end
      end
    end
  end

  record_in_ring_order :
  assert property (@(posedge clk) disable iff (!aresetn) record_first |-> record_index == expect_index[record_queue])
  else
    $error(
        "queue %0d record for slot %0d, expected %0d",
        record_queue,
        record_index,
        expect_index[record_queue]
    );

  record_follows_pick :
  assert property (@(posedge clk) disable iff (!aresetn) record_issue |-> picked[record_queue] != 16'd0)
  else $error("completion record for queue %0d without a pick", record_queue);

  // ENGINE SLOTS
  lookahead_needs_room :
  assert property (@(posedge clk) disable iff (!aresetn) enc_job_valid |-> enc_lookahead)
  else $error("encode job offered without a lookahead job");

  dec_lookahead_needs_room :
  assert property (@(posedge clk) disable iff (!aresetn) dec_job_valid |-> dec_lookahead)
  else $error("decode job offered without a lookahead job");

  input_before_job :
  assert property (@(posedge clk) disable iff (!aresetn) rd1_cmd_valid |-> (enc_lookahead || enc_orphan) && !enc_job_valid)
  else $error("encode input command outside its lookahead job");

  dec_input_before_job :
  assert property (@(posedge clk) disable iff (!aresetn) rd2_cmd_valid |-> (dec_lookahead || dec_orphan) && !dec_job_valid)
  else $error("decode input command outside its lookahead job");

  // A DRAM-fed job aborted before its offer has no input read, so it must be
  // dropped. Only a stream job reaches the engine with the abort bit.
  enc_aborted_job_is_stream :
  assert property (@(posedge clk) disable iff (!aresetn) enc_job_valid && enc_job[EZ_J_ABORT] |-> enc_job[EZ_J_STREAM])
  else $error("aborted DRAM-fed encode job offered");

  dec_aborted_job_is_stream :
  assert property (@(posedge clk) disable iff (!aresetn) dec_job_valid && dec_job[EZ_J_ABORT] |-> dec_job[EZ_J_STREAM])
  else $error("aborted DRAM-fed decode job offered");

  // ENGINE PROTOCOL
  // These catch an engine that reports a job it was never given.
  enc_done_while_running :
  assert property (@(posedge clk) disable iff (!aresetn) enc_done_valid |-> enc_running)
  else $error("encode done without a running job");

  dec_done_while_running :
  assert property (@(posedge clk) disable iff (!aresetn) dec_done_valid |-> dec_running)
  else $error("decode done without a running job");

  enc_abort_while_running :
  assert property (@(posedge clk) disable iff (!aresetn) enc_abort |-> enc_running || $past(
      enc_running
  ))
  else $error("encode abort without a running job");

  dec_abort_while_running :
  assert property (@(posedge clk) disable iff (!aresetn) dec_abort |-> dec_running || $past(
      dec_running
  ))
  else $error("decode abort without a running job");

  // STREAM PURGE
  purge_follows_disable :
  assert property (@(posedge clk) disable iff (!aresetn) q_disable != 16'd0 |=> sx_purge == $past(
      q_disable
  ))
  else $error("purge did not follow a disable in the next cycle");

  purge_only_after_disable :
  assert property (@(posedge clk) disable iff (!aresetn) sx_purge != 16'd0 |-> $past(
      q_disable
  ) == sx_purge)
  else $error("purge without a disable");

  keep_with_purge :
  assert property (@(posedge clk) disable iff (!aresetn) sx_purge_keep |-> sx_purge != 16'd0)
  else $error("keep flag without a purge");

  // QUALITY OF SERVICE
  enc_live_first :
  assert property (@(posedge clk) disable iff (!aresetn) enc_take && (elig_enc & live_enc) != 16'd0 |-> (q_take & live_enc) != 16'd0)
  else $error("encode batch pick while a live queue was eligible");

  dec_live_first :
  assert property (@(posedge clk) disable iff (!aresetn) dec_take && (elig_dec & live_dec) != 16'd0 |-> (q_take & live_dec) != 16'd0)
  else $error("decode batch pick while a live queue was eligible");

  // REPLACEMENT
  // A replaced job whose input command the read client has taken is taken
  // back, and so is an aborted lookahead job that is dropped. Nothing else
  // is. A command that was still offered then is taken back when the client
  // takes it.
  enc_rewind_on_replace :
  assert property (@(posedge clk) disable iff (!aresetn) enc_replace && enc_fetched |-> enc_in_rewind)
  else $error("encode lookahead job replaced without taking back its input");

  dec_rewind_on_replace :
  assert property (@(posedge clk) disable iff (!aresetn) dec_replace && dec_fetched |-> dec_in_rewind)
  else $error("decode lookahead job replaced without taking back its input");

  enc_rewind_only_on_replace :
  assert property (@(posedge clk) disable iff (!aresetn) (enc_in_rewind || enc_tail_rewind) |-> enc_replace || enc_orphan || enc_drop)
  else $error("encode read client rewound with no replacement");

  dec_rewind_only_on_replace :
  assert property (@(posedge clk) disable iff (!aresetn) dec_in_rewind |-> dec_replace || dec_orphan || dec_drop)
  else $error("decode read client rewound with no replacement");

  enc_replaced_before_ask :
  assert property (@(posedge clk) disable iff (!aresetn) enc_replace |-> !enc_asking && !enc_marked)
  else $error("encode lookahead job replaced after the engine asked or while aborted");

  dec_replaced_before_ask :
  assert property (@(posedge clk) disable iff (!aresetn) dec_replace |-> !dec_asking && !dec_marked)
  else $error("decode lookahead job replaced after the engine asked or while aborted");

  control_known :
  assert property (@(posedge clk) disable iff (!aresetn) !$isunknown(
      {
        q_take,
        cpl_event_valid,
        record_issue,
        enc_running,
        dec_running,
        enc_job_valid,
        dec_job_valid
      }
  ))
  else $error("scheduler control is unknown");

  // The descriptor tail is kept for debugging.
  wire unused_chk = ^q_desc_tail;

endmodule

bind ez_sched ez_sched_chk u_sched_chk (
    .clk                (clk),
    .aresetn            (aresetn),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .rd0_cmd_valid      (rd0_cmd_valid),
    .rd0_cmd_ready      (rd0_cmd_ready),
    .rd0_cmd            ({rd0_cmd_len, rd0_cmd_addr}),
    .rd1_cmd_valid      (rd1_cmd_valid),
    .rd1_cmd_ready      (rd1_cmd_ready),
    .rd1_cmd            ({rd1_cmd_len, rd1_cmd_addr}),
    .rd2_cmd_valid      (rd2_cmd_valid),
    .rd2_cmd_ready      (rd2_cmd_ready),
    .rd2_cmd            ({rd2_cmd_len, rd2_cmd_addr}),
    .rd3_cmd_valid      (rd3_cmd_valid),
    .rd3_cmd_ready      (rd3_cmd_ready),
    .rd3_cmd            ({rd3_cmd_len, rd3_cmd_addr}),
    .wr0_cmd_valid      (wr0_cmd_valid),
    .wr0_cmd_ready      (wr0_cmd_ready),
    .wr0_cmd_addr       (wr0_cmd_addr),
    .wr0_valid          (wr0_valid),
    .wr0_ready          (wr0_ready),
    .wr0_beat           ({wr0_last, wr0_bytes, wr0_data}),
    .wr1_cmd_valid      (wr1_cmd_valid),
    .wr1_cmd_ready      (wr1_cmd_ready),
    .wr1_cmd_addr       (wr1_cmd_addr),
    .wr2_cmd_valid      (wr2_cmd_valid),
    .wr2_cmd_ready      (wr2_cmd_ready),
    .wr2_cmd_addr       (wr2_cmd_addr),
    .enc_job_valid      (enc_job_valid),
    .enc_job_ready      (enc_job_ready),
    .enc_job            (enc_job),
    .dec_job_valid      (dec_job_valid),
    .dec_job_ready      (dec_job_ready),
    .dec_job            (dec_job),
    .enc_hdr_valid      (enc_hdr_valid),
    .enc_hdr_ready      (enc_hdr_ready),
    .enc_hdr            ({enc_hdr_last, enc_hdr_data}),
    .q_take             (q_take),
    .q_unpick           (q_unpick),
    .posted             (posted),
    .room               (room),
    .q_enable           (q_enable),
    .q_cached           (q_cached),
    .cpl_event_valid    (cpl_event_valid),
    .cpl_event_queue    (cpl_event_queue),
    .q_desc_head        (q_desc_head),
    .q_desc_tail        (q_desc_tail),
    .q_desc_size        (q_desc_size),
    .q_cpl_head         (q_cpl_head),
    .q_cpl_size         (q_cpl_size),
    .q_cpl_tail         (q_cpl_tail),
    .q_cpl_issue        (q_cpl_issue),
    .q_desc_resize      (q_desc_resize),
    .q_cpl_resize       (q_cpl_resize),
    .record_issue       (wr0_cmd_valid && wr0_cmd_ready),
    .record_queue       (u_cpl.record_queue),
    .record_index       (u_cpl.beat_reg[31:16]),
    .record_slot        (u_cpl.write_slot_reg),
    .event_slot         (u_cpl.done_slot),
    .enc_running        (enc_running),
    .enc_lookahead      (enc_lookahead),
    .dec_running        (dec_running),
    .dec_lookahead      (dec_lookahead),
    .enc_done_valid     (enc_done_valid),
    .dec_done_valid     (dec_done_valid),
    .enc_abort          (enc_abort),
    .dec_abort          (dec_abort),
    .q_disable          (q_disable),
    .sx_purge           (sx_purge),
    .sx_purge_keep      (sx_purge_keep),
    .enc_take           (enc_take),
    .dec_take           (dec_take),
    .elig_enc           (elig_enc),
    .elig_dec           (elig_dec),
    .live_enc           (live_enc),
    .live_dec           (live_dec),
    .enc_replace        (enc_replace),
    .dec_replace        (dec_replace),
    .enc_fetched        (u_enc.in_cmd_sent_reg || u_enc.in_cmd_taken),
    .dec_fetched        (u_dec.in_cmd_sent_reg || u_dec.in_cmd_taken),
    .enc_asking         (u_enc.asking),
    .dec_asking         (u_dec.asking),
    .enc_marked         (u_enc.look_marked),
    .dec_marked         (u_dec.look_marked),
    .enc_in_rewind      (u_enc.in_rewind),
    .dec_in_rewind      (u_dec.in_rewind),
    .enc_tail_rewind    (u_enc.tail_rewind),
    .enc_orphan         (u_enc.in_orphan_reg || u_enc.tail_orphan_reg),
    .dec_orphan         (u_dec.in_orphan_reg),
    .enc_drop           (u_enc.drop_marked),
    .dec_drop           (u_dec.drop_marked)
);
