// Header bit stream of the running encode job, from the head cache slot and DMA read client 3.
module ez_sched_hdr (
    input wire clk,
    input wire aresetn,

    input wire        start,
    input wire [12:0] start_bits,
    input wire        start_slot,

    output wire         rd_request,
    input  wire         rd_grant,
    output wire [  7:0] rd_addr,
    input  wire [127:0] rd_data,

    input  wire         rd3_valid,
    output wire         rd3_ready,
    input  wire [127:0] rd3_data,
    input  wire         rd3_last,
    input  wire [  4:0] rd3_bytes,
    input  wire         rd3_err,
    output wire         rd3_flush,

    output wire         enc_hdr_valid,
    input  wire         enc_hdr_ready,
    output wire [127:0] enc_hdr_data,
    output wire         enc_hdr_last,

    output wire busy,
    output wire err
);

  localparam [7:0] SLOT_BASE = 8'd192;
  localparam integer SLOT_ROWS = 8;

  reg        busy_reg;
  reg        slot_reg;
  reg  [6:0] total_reg;  // beats of the whole header, 1 to 64
  reg  [3:0] cached_reg;  // beats taken from the slot, 1 to 8
  reg  [3:0] issued_reg;
  reg  [3:0] pushed_reg;
  reg        inflight_reg;
  reg        tail_done_reg;  // the tail's last beat was taken

  // LENGTHS
  wire [6:0] start_total = start_bits[12:7] + {5'd0, |start_bits[6:0]};
  wire       start_tail = (start_total > 7'd8);

  // SLOT READS
  wire       fifo_in_ready;
  wire [2:0] fifo_count;
  wire       slot_phase = busy_reg && (pushed_reg != cached_reg || issued_reg != cached_reg);
  // The next job's tail is read ahead on the same client, so the tail phase
  // ends at this job's last tail beat, not when the header has left.
  wire       tail_phase = busy_reg && !slot_phase && (total_reg > 7'd8) && !tail_done_reg;

  assign rd_request = busy_reg && (issued_reg != cached_reg) &&
      (({1'b0, fifo_count} + {3'd0, inflight_reg}) < 4'd3);
  assign rd_addr = SLOT_BASE + {4'd0, slot_reg, 3'd0} + {4'd0, issued_reg[2:0]};

  wire         slot_push = inflight_reg;
  wire         slot_last = ({3'd0, pushed_reg} + 7'd1 == total_reg);

  wire         fifo_in_valid = slot_push || (tail_phase && rd3_valid);
  wire [128:0] fifo_in_data = slot_push ? {slot_last, rd_data} : {rd3_last, rd3_data};

  assign rd3_ready = tail_phase && fifo_in_ready && !slot_push;

  always @(posedge clk) begin
    if (!aresetn) begin
      busy_reg      <= 1'b0;
      slot_reg      <= 1'b0;
      total_reg     <= 7'd0;
      cached_reg    <= 4'd0;
      issued_reg    <= 4'd0;
      pushed_reg    <= 4'd0;
      inflight_reg  <= 1'b0;
      tail_done_reg <= 1'b0;
    end else begin
      if (rd3_valid && rd3_ready && rd3_last) tail_done_reg <= 1'b1;
      inflight_reg <= rd_request && rd_grant;
      if (rd_request && rd_grant) issued_reg <= issued_reg + 4'd1;
      if (slot_push) pushed_reg <= pushed_reg + 4'd1;
      if (enc_hdr_valid && enc_hdr_ready && enc_hdr_last) busy_reg <= 1'b0;

      if (start) begin
        busy_reg <= 1'b1;
        slot_reg <= start_slot;
        total_reg <= start_total;
        cached_reg <= start_tail ? SLOT_ROWS[3:0] : start_total[3:0];
        issued_reg <= 4'd0;
        pushed_reg <= 4'd0;
        tail_done_reg <= 1'b0;
      end
    end
  end

  // OUTPUT BUFFER
  wire [128:0] fifo_out_data;

  ez_fifo #(
      .WIDTH(129),
      .DEPTH(4)
  ) u_beats (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(enc_hdr_valid),
      .out_ready(enc_hdr_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign enc_hdr_data = fifo_out_data[127:0];
  assign enc_hdr_last = fifo_out_data[128];

  assign rd3_flush    = 1'b0;

  assign busy         = busy_reg;
  assign err          = rd3_valid && rd3_ready && rd3_last && rd3_err;

  // The byte count of the last tail beat is implied by header_bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bytes = ^rd3_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
