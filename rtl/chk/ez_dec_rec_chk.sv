// Assertions on the decode record emitter: MB slots, output framing and handshakes.
module ez_dec_rec_chk (
    input wire         clk,
    input wire         aresetn,
    input wire         start,
    input wire         read_stream,
    input wire [  1:0] jobs,
    input wire         rec_valid,
    input wire         rec_ready,
    input wire [  1:0] rec_kind,
    input wire         rec_hold,
    input wire [  6:0] write_count,
    input wire [  1:0] slot_full,
    input wire         held,
    input wire         held_slot,
    input wire         read_slot,
    input wire         ram_rd_en,
    input wire         out_in_valid,
    input wire         out_in_ready,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [127:0] m_axis_tdata,
    input wire [  3:0] m_axis_tid,
    input wire         m_axis_tlast,
    input wire         wr_valid,
    input wire         wr_ready,
    input wire [127:0] wr_data,
    input wire         wr_last,
    input wire [  4:0] wr_bytes,
    input wire         done_valid
);

  localparam [1:0] KIND_BODY = 2'd0;

  // SLOTS
  slot_not_overfilled :
  assert property (@(posedge clk) disable iff (!aresetn)
      rec_valid && rec_ready && rec_kind == KIND_BODY |-> write_count != 7'h7f)
  else $error("MB has more beats than a buffer slot");

  read_only_full_slots :
  assert property (@(posedge clk) disable iff (!aresetn) ram_rd_en |-> slot_full != 2'b00)
  else $error("buffer read with no MB released");

  // HELD MB
  held_slot_full :
  assert property (@(posedge clk) disable iff (!aresetn) held |-> slot_full[held_slot])
  else $error("held MB without a full slot");

  held_slot_not_read :
  assert property (@(posedge clk) disable iff (!aresetn)
      held && ram_rd_en |-> read_slot != held_slot)
  else $error("held MB read before its bottom MB");

  held_one_header :
  assert property (@(posedge clk) disable iff (!aresetn)
      held && rec_valid && rec_ready && rec_kind == 2'd1 |-> !rec_hold)
  else $error("second MB held before the first was released");

  queue_has_room :
  assert property (@(posedge clk) disable iff (!aresetn) out_in_valid |-> out_in_ready)
  else $error("output queue overfilled");

  // OUTPUT
  stream_port_only :
  assert property (@(posedge clk) disable iff (!aresetn) m_axis_tvalid |-> read_stream)
  else $error("m_axis used by a job that writes to memory");

  memory_port_only :
  assert property (@(posedge clk) disable iff (!aresetn) wr_valid |-> !read_stream)
  else $error("write client used by a stream job");

  full_beats_before_last :
  assert property (@(posedge clk) disable iff (!aresetn) wr_valid && !wr_last |-> wr_bytes == 5'd16)
  else $error("partial beat before the trailer");

  done_after_last :
  assert property (@(posedge clk) disable iff (!aresetn) done_valid |-> $past(
      (m_axis_tvalid && m_axis_tready && m_axis_tlast) || (wr_valid && wr_ready && wr_last)
  ))
  else $error("done without a trailer beat");

  // A job may start while the one before it drains, never behind two.
  one_job_draining :
  assert property (@(posedge clk) disable iff (!aresetn) start |-> jobs < 2'd2)
  else $error("job started behind two unfinished jobs");

  trailer_with_job :
  assert property (@(posedge clk) disable iff (!aresetn)
      (m_axis_tvalid || wr_valid) |-> jobs != 2'd0)
  else $error("output beat outside a job");

  ez_hs_chk #(
      .WIDTH(133)
  ) u_axis_hs (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (m_axis_tvalid),
      .ready  (m_axis_tready),
      .data   ({m_axis_tid, m_axis_tlast, m_axis_tdata})
  );

  ez_hs_chk #(
      .WIDTH(134)
  ) u_wr_hs (
      .clk    (clk),
      .aresetn(aresetn),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .data   ({wr_bytes, wr_last, wr_data})
  );

endmodule

bind ez_dec_rec ez_dec_rec_chk u_dec_rec_chk (
    .clk          (clk),
    .aresetn      (aresetn),
    .start        (start),
    .read_stream  (read_stream_reg),
    .jobs         (jobs_reg),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_kind     (rec_kind),
    .rec_hold     (hold_header),
    .write_count  (write_count_reg),
    .slot_full    (slot_full_reg),
    .held         (held_reg),
    .held_slot    (held_slot_reg),
    .read_slot    (read_slot_reg),
    .ram_rd_en    (ram_rd_en),
    .out_in_valid (out_in_valid),
    .out_in_ready (out_in_ready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tlast (m_axis_tlast),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (wr_last),
    .wr_bytes     (wr_bytes),
    .done_valid   (done_valid)
);
