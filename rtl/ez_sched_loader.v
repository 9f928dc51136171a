// Pick between the two engines' grants and load the picked descriptor into its engine.
module ez_sched_loader (
    clk,
    aresetn,
    enc_grant_valid,
    enc_grant_queue,
    dec_grant_valid,
    dec_grant_queue,
    enc_look_free,
    enc_ticket_room,
    dec_look_free,
    dec_ticket_room,
    q_cached,
    q_desc_err,
    q_fetch_err,
    q_abort,
    q_stream,
    q_desc_head,
    live_enc,
    live_dec,
    enc_handover,
    enc_take,
    dec_take,
    pick_queue,
    q_take,
    stream_claim,
    busy,
    read,
    read_addr,
    copy_en,
    copy_addr,
    look_slot,
    load_decode,
    load_beat,
    load_row,
    load_done,
    load_queue,
    load_index,
    load_abort,
    load_stream,
    load_live,
    load_bad_status
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  input wire enc_grant_valid;
  input wire [3:0] enc_grant_queue;
  input wire dec_grant_valid;
  input wire [3:0] dec_grant_queue;
  input wire enc_look_free;
  input wire enc_ticket_room;
  input wire dec_look_free;
  input wire dec_ticket_room;
  input wire [15:0] q_cached;
  input wire [15:0] q_desc_err;
  input wire [15:0] q_fetch_err;
  input wire [15:0] q_abort;
  input wire [15:0] q_stream;
  input wire [255:0] q_desc_head;
  input wire [15:0] live_enc;
  input wire [15:0] live_dec;
  input wire enc_handover;

  output wire enc_take;
  output wire dec_take;
  output wire [3:0] pick_queue;
  output wire [15:0] q_take;
  output wire stream_claim;

  output wire busy;
  output wire read;
  output wire [7:0] read_addr;
  output wire copy_en;
  output wire [7:0] copy_addr;
  output wire look_slot;

  output wire load_decode;
  output wire load_beat;
  output wire [1:0] load_row;
  output wire load_done;
  output wire [3:0] load_queue;
  output wire [15:0] load_index;
  output wire load_abort;
  output wire load_stream;
  output wire load_live;
  output wire [7:0] load_bad_status;

  localparam [7:0] SLOT_BASE = 8'd192;

  // PICK
  reg busy_reg;
  reg pick_turn_reg;  // decode first when set

  wire enc_can = !busy_reg && enc_look_free && enc_ticket_room && enc_grant_valid &&
      q_cached[enc_grant_queue];
  wire dec_can = !busy_reg && dec_look_free && dec_ticket_room && dec_grant_valid &&
      q_cached[dec_grant_queue];
  wire pick = enc_take || dec_take;
  wire [7:0] pick_bad = q_fetch_err[pick_queue] ? EZ_ST_BUS_ERR :
      (q_desc_err[pick_queue] ? EZ_ST_DESC_ERR : EZ_ST_OK);

  assign dec_take = dec_can && (pick_turn_reg || !enc_can);
  assign enc_take = enc_can && !dec_take;
  assign pick_queue = dec_take ? dec_grant_queue : enc_grant_queue;
  assign q_take = pick ? (16'd1 << pick_queue) : 16'd0;

  // LOAD
  // A pick reads the descriptor rows into the engine's lookahead register and,
  // for encode, copies the cached header rows into the lookahead header slot,
  // so the queue's entry can be refilled at once.
  reg decode_reg;
  reg [3:0] queue_reg;
  reg [15:0] index_reg;
  reg abort_reg;
  reg stream_reg;
  reg live_reg;
  reg [7:0] bad_reg;
  reg [3:0] rows_reg;
  reg [3:0] issue_reg;
  reg data_reg;
  reg [3:0] data_row_reg;
  reg done_reg;
  reg look_slot_reg;
  reg picked_reg;

  wire [7:0] queue_row = {queue_reg, 3'd0} + {1'b0, queue_reg, 2'd0};
  wire last = data_reg && (data_row_reg + 4'd1 == rows_reg);

  assign read = busy_reg && (issue_reg != rows_reg);
  assign read_addr = queue_row + {4'd0, issue_reg};

  always @(posedge clk) begin
    if (!aresetn) begin
      busy_reg      <= 1'b0;
      decode_reg    <= 1'b0;
      queue_reg     <= 4'd0;
      index_reg     <= 16'd0;
      abort_reg     <= 1'b0;
      stream_reg    <= 1'b0;
      live_reg      <= 1'b0;
      bad_reg       <= 8'd0;
      rows_reg      <= 4'd0;
      issue_reg     <= 4'd0;
      data_reg      <= 1'b0;
      data_row_reg  <= 4'd0;
      done_reg      <= 1'b0;
      pick_turn_reg <= 1'b0;
      picked_reg    <= 1'b0;
    end else begin
      picked_reg   <= pick;
      data_reg     <= read;
      data_row_reg <= issue_reg;
      done_reg     <= last;
      if (read) issue_reg <= issue_reg + 4'd1;
      if (busy_reg && q_abort[queue_reg]) abort_reg <= 1'b1;
      if (done_reg) busy_reg <= 1'b0;

      if (pick) begin
        busy_reg      <= 1'b1;
        decode_reg    <= dec_take;
        queue_reg     <= pick_queue;
        index_reg     <= q_desc_head[16*pick_queue+:16];
        abort_reg     <= q_abort[pick_queue];
        stream_reg    <= q_stream[pick_queue];
        live_reg      <= dec_take ? live_dec[pick_queue] : live_enc[pick_queue];
        bad_reg       <= pick_bad;
        rows_reg      <= (dec_take || pick_bad != EZ_ST_OK) ? 4'd4 : 4'd12;
        issue_reg     <= 4'd0;
        pick_turn_reg <= enc_take;
      end
    end
  end

  // HEADER SLOT
  // The encode engine's two header slots alternate at each hand-over.
  wire [2:0] copy_row = data_row_reg[2:0] - 3'd4;

  always @(posedge clk) begin
    if (!aresetn) look_slot_reg <= 1'b0;
    else if (enc_handover) look_slot_reg <= ~look_slot_reg;
  end

  assign copy_en = data_reg && (data_row_reg >= 4'd4);
  assign copy_addr = SLOT_BASE + {4'd0, look_slot_reg, 3'd0} + {5'd0, copy_row};
  assign look_slot = look_slot_reg;

  // A good stream-fed encode pick claims the packet at the head of the
  // stream in the cycle after the pick, from the registered pick. Nothing is
  // picked or replaced in that cycle, because the loader is busy.
  assign stream_claim = picked_reg && !decode_reg && stream_reg && (bad_reg == EZ_ST_OK);

  assign busy = busy_reg;
  assign load_decode = decode_reg;
  assign load_beat = data_reg && (data_row_reg < 4'd4);
  assign load_row = data_row_reg[1:0];
  assign load_done = done_reg;
  assign load_queue = queue_reg;
  assign load_index = index_reg;
  assign load_abort = abort_reg;
  assign load_stream = stream_reg;
  assign load_live = live_reg;
  assign load_bad_status = bad_reg;

endmodule
