// Completion record writer on DMA write client 0, shared by both engines.
module ez_sched_cpl (
    clk,
    aresetn,
    enc_cpl_valid,
    enc_cpl_ready,
    enc_cpl_data,
    dec_cpl_valid,
    dec_cpl_ready,
    dec_cpl_data,
    q_cpl_base,
    q_cpl_size,
    q_cpl_tail,
    q_cpl_resize,
    q_cpl_move,
    resize_log2,
    wr0_cmd_valid,
    wr0_cmd_ready,
    wr0_cmd_addr,
    wr0_valid,
    wr0_ready,
    wr0_data,
    wr0_last,
    wr0_bytes,
    wr0_done_valid,
    wr0_done_err,
    wr0_done_bytes,
    event_valid,
    event_queue,
    event_fail,
    event_status,
    event_err_mb,
    q_cpl_issue
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire aresetn;

  input wire enc_cpl_valid;
  output wire enc_cpl_ready;
  input wire [EZ_CPL_W-1:0] enc_cpl_data;
  input wire dec_cpl_valid;
  output wire dec_cpl_ready;
  input wire [EZ_CPL_W-1:0] dec_cpl_data;

  input wire [639:0] q_cpl_base;
  input wire [63:0] q_cpl_size;
  input wire [255:0] q_cpl_tail;
  input wire [15:0] q_cpl_resize;
  input wire [15:0] q_cpl_move;
  input wire [3:0] resize_log2;

  output wire wr0_cmd_valid;
  input wire wr0_cmd_ready;
  output wire [39:0] wr0_cmd_addr;
  output wire wr0_valid;
  input wire wr0_ready;
  output wire [127:0] wr0_data;
  output wire wr0_last;
  output wire [4:0] wr0_bytes;
  input wire wr0_done_valid;
  input wire wr0_done_err;
  input wire [31:0] wr0_done_bytes;

  output wire event_valid;
  output wire [3:0] event_queue;
  output wire event_fail;
  output wire [7:0] event_status;
  output wire [17:0] event_err_mb;
  output wire [255:0] q_cpl_issue;  // next slot each queue's record goes to

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_CMD = 2'd1;
  localparam [1:0] S_LOW = 2'd2;
  localparam [1:0] S_HIGH = 2'd3;
  localparam integer OUT_W = 30;

  reg  [         1:0] state_reg;
  reg  [EZ_CPL_W-1:0] record_reg;
  reg  [        39:0] addr_reg;
  reg                 turn_reg;  // decode goes first when set
  reg  [        15:0] issue_reg                                                [0:15];

  wire [         3:0] record_queue = record_reg[EZ_C_QUEUE+:4];
  wire [         7:0] record_status = record_reg[EZ_C_STATUS+:8];

  // SOURCE CHOICE
  wire                out_ready_count;
  wire                take_dec = dec_cpl_valid && (turn_reg || !enc_cpl_valid);
  wire                take_enc = enc_cpl_valid && !take_dec;
  wire                idle_take = (state_reg == S_IDLE) && out_ready_count;

  assign enc_cpl_ready = idle_take && take_enc;
  assign dec_cpl_ready = idle_take && take_dec;

  wire [EZ_CPL_W-1:0] pick_data = take_dec ? dec_cpl_data : enc_cpl_data;
  wire [         3:0] pick_queue = pick_data[EZ_C_QUEUE+:4];
  wire [        15:0] pick_slot = issue_reg[pick_queue];
  wire [        39:0] pick_addr = q_cpl_base[40*pick_queue+:40] + {19'd0, pick_slot, 5'd0};

  // Ring mask from the log2 size
  function [15:0] ring_mask;
    input [3:0] size_log2;
    begin
      ring_mask = (16'd1 << size_log2) - 16'd1;
    end
  endfunction

  wire out_push = (state_reg == S_HIGH) && wr0_ready;
  wire [15:0] resize_mask = ring_mask(resize_log2);

  integer q;
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg  <= S_IDLE;
      record_reg <= {EZ_CPL_W{1'b0}};
      addr_reg   <= 40'd0;
      turn_reg   <= 1'b0;
      for (q = 0; q < 16; q = q + 1) issue_reg[q] <= 16'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (idle_take && (take_dec || take_enc)) begin
            state_reg  <= S_CMD;
            record_reg <= pick_data;
            addr_reg   <= pick_addr;
            turn_reg   <= take_enc;
          end
        end
        S_CMD:   if (wr0_cmd_ready) state_reg <= S_LOW;
        S_LOW:   if (wr0_ready) state_reg <= S_HIGH;
        S_HIGH: begin
          if (wr0_ready) begin
            state_reg <= S_IDLE;
            issue_reg[record_queue] <= (issue_reg[record_queue] + 16'd1) & ring_mask(
                q_cpl_size[4*record_queue+:4]
            );
          end
        end
        default: state_reg <= S_IDLE;
      endcase

      // A CPL_SIZE write restarts CPL_TAIL at 0. Records still to be written
      // keep their distance from it, so they go to the first slots of the new ring.
      for (q = 0; q < 16; q = q + 1) begin
        if (q_cpl_resize[q])
          issue_reg[q] <= (issue_reg[q] + {15'd0, out_push && record_queue == q[3:0]} -
              q_cpl_tail[16*q+:16] - {15'd0, event_valid && event_queue == q[3:0]}) & resize_mask;
      end
    end
  end

  assign wr0_cmd_valid = (state_reg == S_CMD);
  assign wr0_cmd_addr  = addr_reg;
  assign wr0_valid     = (state_reg == S_LOW) || (state_reg == S_HIGH);
  assign wr0_data      = (state_reg == S_HIGH) ? record_reg[255:128] : record_reg[127:0];
  assign wr0_last      = (state_reg == S_HIGH);
  assign wr0_bytes     = 5'd16;

  // RECORDS AWAITING THEIR WRITE RESPONSE
  wire [OUT_W-1:0] out_in_data = {record_queue, record_status, record_reg[EZ_C_ERR_MB+:18]};
  wire             out_valid;
  wire [OUT_W-1:0] out_data;
  wire             out_in_ready;
  wire [      2:0] out_count;

  ez_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4)
  ) u_outstanding (
      .clk      (clk),
      .aresetn  (aresetn),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(wr0_done_valid),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_ready_count = (out_count < 3'd4);

  assign event_valid = wr0_done_valid && out_valid;
  assign event_queue = out_data[29:26];
  assign event_status = wr0_done_err ? EZ_ST_BUS_ERR : out_data[25:18];
  assign event_fail = wr0_done_err || (out_data[25:18] != EZ_ST_OK);
  assign event_err_mb = out_data[17:0];

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_issue
      assign q_cpl_issue[16*g+:16] = issue_reg[g];
    end
  endgenerate

  // The write response byte count is always 32 here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_done = ^{wr0_done_bytes, out_in_ready, q_cpl_move};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
