// AXI4-Lite register file of the scheduler and its sixteen queues.
module ez_sched_regs (
    input  wire        clk,
    input  wire        aresetn,
    input  wire        port_resetn,     // aresetn, for the readies alone
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    output wire [ 15:0] q_enable,
    output wire [ 15:0] q_decode,
    output wire [ 15:0] q_batch,
    output wire [ 15:0] q_stream,
    output wire [ 63:0] q_weight,
    output wire [639:0] q_desc_base,
    output wire [ 63:0] q_desc_size,
    output wire [255:0] q_desc_tail,
    output wire [639:0] q_cpl_base,
    output wire [ 63:0] q_cpl_size,
    output wire [255:0] q_cpl_head,
    output wire [ 15:0] q_abort,        // pulse, the queue is disabled with it
    output wire [ 15:0] q_disable,      // pulse on any 1 to 0 change of enable
    output wire [ 15:0] q_desc_resize,  // DESC_SIZE written, in the write cycle
    output wire [ 15:0] q_cpl_resize,   // CPL_SIZE written, in the write cycle
    output wire [ 15:0] q_cpl_move,     // CPL_BASE_HI written, in the write cycle
    output wire [  3:0] resize_log2,    // the size being written

    input wire [255:0] q_desc_head,
    input wire [255:0] q_cpl_tail,
    input wire [ 15:0] q_cached,
    input wire [ 15:0] q_running,
    input wire [ 15:0] q_lookahead,
    input wire [  7:0] enc_status,
    input wire [  7:0] dec_status,
    input wire [ 15:0] drop_inc,

    input wire        cpl_event_valid,
    input wire [ 3:0] cpl_event_queue,
    input wire        cpl_event_fail,
    input wire [ 7:0] cpl_event_status,
    input wire [17:0] cpl_event_err_mb
);

  // The shared include defines more names than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUEUES = EZ_QUEUES;

  // WRITE CHANNELS
  reg aw_held_reg;
  reg [11:0] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire aw_have = aw_held_reg || aw_fire;
  wire w_have = w_held_reg || w_fire;
  wire write_fire = aw_have && w_have;

  // Byte lane bits of the addresses are ignored, strobes select the bytes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] write_addr = aw_held_reg ? aw_addr_reg : s_axil_awaddr;
  reg [11:0] ar_addr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] write_data = w_held_reg ? w_data_reg : s_axil_wdata;
  wire [3:0] write_strb = w_held_reg ? w_strb_reg : s_axil_wstrb;
  wire [31:0] write_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  assign s_axil_awready = port_resetn && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready  = port_resetn && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = 2'b00;

  always @(posedge clk) begin
    if (!aresetn) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (write_fire) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
      end else begin
        if (aw_fire) aw_held_reg <= 1'b1;
        if (w_fire) w_held_reg <= 1'b1;
      end

      if (write_fire) bvalid_reg <= 1'b1;
      else if (s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) aw_addr_reg <= s_axil_awaddr;
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  // A size write needs the strobe of its low byte, so the new size is here
  assign resize_log2 = write_data[3:0];

  wire       write_in_queues = (write_addr[11:6] >= 6'd4) && (write_addr[11:6] < 6'd20);
  wire [3:0] write_queue = write_addr[9:6] - 4'd4;
  wire [5:0] write_offset = {write_addr[5:2], 2'b00};
  wire       write_global = (write_addr[11:8] == 4'd0);

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // GLOBAL REGISTERS
  reg [31:0] irq_status_reg;
  reg [31:0] irq_enable_reg;
  reg irq_reg;

  wire [31:0] irq_clear = (write_fire && write_global && {write_addr[7:2], 2'b00} == EZ_REG_IRQ_STATUS[7:0]) ?
      (write_data & write_mask) : 32'd0;
  wire [31:0] irq_set = cpl_event_valid ?
      (({31'd0, 1'b1} << cpl_event_queue) | ({31'd0, cpl_event_fail} << (5'd16 + {1'b0, cpl_event_queue}))) :
      32'd0;

  always @(posedge clk) begin
    if (!aresetn) begin
      irq_status_reg <= 32'd0;
      irq_enable_reg <= 32'd0;
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (write_fire && write_global && {write_addr[7:2], 2'b00} == EZ_REG_IRQ_ENABLE[7:0])
        irq_enable_reg <= merge(irq_enable_reg, write_data, write_mask);
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // QUEUE REGISTERS
  reg  [15:0] enable_reg;
  reg  [15:0] decode_reg;
  reg  [15:0] batch_reg;
  reg  [15:0] stream_reg;
  reg  [ 3:0] weight_reg    [0:QUEUES-1];
  reg  [39:0] desc_base_reg [0:QUEUES-1];
  reg  [ 3:0] desc_size_reg [0:QUEUES-1];
  reg  [15:0] desc_tail_reg [0:QUEUES-1];
  reg  [39:0] cpl_base_reg  [0:QUEUES-1];
  reg  [27:0] cpl_low_reg   [0:QUEUES-1];  // CPL_BASE_LO [31:4], held for CPL_BASE_HI
  reg  [ 3:0] cpl_size_reg  [0:QUEUES-1];
  reg  [15:0] cpl_head_reg  [0:QUEUES-1];
  reg  [25:0] err_reg       [0:QUEUES-1];
  reg  [31:0] drop_count_reg[0:QUEUES-1];
  reg  [15:0] abort_reg;
  reg  [15:0] disable_reg;

  wire [31:0] cfg_old       [0:QUEUES-1];
  wire [31:0] cfg_new       [0:QUEUES-1];

  genvar g;
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_queue
      wire        hit = write_fire && write_in_queues && (write_queue == g);
      wire        hit_cfg = hit && (write_offset == EZ_QREG_CFG);
      wire        hit_ring = hit && !enable_reg[g];
      // Only the implemented bits of each merged word are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] base_lo_new = merge(desc_base_reg[g][31:0], write_data, write_mask);
      wire [31:0] base_hi_new = merge({24'd0, desc_base_reg[g][39:32]}, write_data, write_mask);
      wire [31:0] size_new = merge({28'd0, desc_size_reg[g]}, write_data, write_mask);
      wire [31:0] cpl_lo_new = merge({cpl_low_reg[g], 4'd0}, write_data, write_mask);
      wire [31:0] cpl_hi_new = merge({24'd0, cpl_base_reg[g][39:32]}, write_data, write_mask);
      wire [31:0] cpl_size_new = merge({28'd0, cpl_size_reg[g]}, write_data, write_mask);
      wire [31:0] tail_new = merge({16'd0, desc_tail_reg[g]}, write_data, write_mask);
      wire [31:0] head_new = merge({16'd0, cpl_head_reg[g]}, write_data, write_mask);
      /* verilator lint_on UNUSEDSIGNAL */

      // Size and completion base writes that reach the register. A size write
      // restarts the ring's indices. The completion base changes only at the
      // CPL_BASE_HI write, whole, so the writer never forms an address from
      // the halves of two bases.
      wire        desc_resize = hit_ring && (write_offset == EZ_QREG_DESC_SIZE) && write_strb[0];
      wire        cpl_resize = hit_ring && (write_offset == EZ_QREG_CPL_SIZE) && write_strb[0];
      wire        cpl_base_low = hit_ring && (write_offset == EZ_QREG_CPL_BASE_LO);
      wire        cpl_base_high = hit_ring && (write_offset == EZ_QREG_CPL_BASE_HI);

      assign q_desc_resize[g] = desc_resize;
      assign q_cpl_resize[g] = cpl_resize;
      assign q_cpl_move[g] = cpl_base_high;

      assign cfg_old[g] = {
        20'd0, weight_reg[g], 4'd0, stream_reg[g], batch_reg[g], decode_reg[g], enable_reg[g]
      };
      assign cfg_new[g] = merge(cfg_old[g], write_data, write_mask);

      always @(posedge clk) begin
        if (!aresetn) begin
          enable_reg[g]     <= 1'b0;
          decode_reg[g]     <= 1'b0;
          batch_reg[g]      <= 1'b0;
          stream_reg[g]     <= 1'b0;
          abort_reg[g]      <= 1'b0;
          disable_reg[g]    <= 1'b0;
          weight_reg[g]     <= 4'd0;
          desc_base_reg[g]  <= 40'd0;
          desc_size_reg[g]  <= 4'd0;
          desc_tail_reg[g]  <= 16'd0;
          cpl_base_reg[g]   <= 40'd0;
          cpl_low_reg[g]    <= 28'd0;
          cpl_size_reg[g]   <= 4'd0;
          cpl_head_reg[g]   <= 16'd0;
          err_reg[g]        <= 26'd0;
          drop_count_reg[g] <= 32'd0;
        end else begin
          abort_reg[g]   <= 1'b0;
          disable_reg[g] <= 1'b0;

          // Configuration, abort disables the queue whatever the enable bit says
          if (hit_cfg) begin
            weight_reg[g] <= cfg_new[g][EZ_CFG_WEIGHT+:4];
            if (!enable_reg[g]) begin
              decode_reg[g] <= cfg_new[g][EZ_CFG_DECODE];
              batch_reg[g]  <= cfg_new[g][EZ_CFG_BATCH];
              stream_reg[g] <= cfg_new[g][EZ_CFG_STREAM];
            end
            if (cfg_new[g][EZ_CFG_ABORT]) begin
              enable_reg[g]  <= 1'b0;
              abort_reg[g]   <= 1'b1;
              disable_reg[g] <= 1'b1;
            end else begin
              enable_reg[g]  <= cfg_new[g][EZ_CFG_ENABLE];
              disable_reg[g] <= enable_reg[g] && !cfg_new[g][EZ_CFG_ENABLE];
            end
          end

          // Ring registers, written only while disabled
          if (hit_ring && write_offset == EZ_QREG_DESC_BASE_LO)
            desc_base_reg[g][31:0] <= {base_lo_new[31:4], 4'd0};
          if (hit_ring && write_offset == EZ_QREG_DESC_BASE_HI)
            desc_base_reg[g][39:32] <= base_hi_new[7:0];
          if (desc_resize) desc_size_reg[g] <= size_new[3:0];
          if (cpl_base_low) cpl_low_reg[g] <= cpl_lo_new[31:4];
          if (cpl_base_high) cpl_base_reg[g] <= {cpl_hi_new[7:0], cpl_low_reg[g], 4'd0};
          if (cpl_resize) cpl_size_reg[g] <= cpl_size_new[3:0];

          // A size write restarts both indices of its ring at slot 0
          if (desc_resize) desc_tail_reg[g] <= 16'd0;
          else if (hit && write_offset == EZ_QREG_DESC_TAIL) desc_tail_reg[g] <= tail_new[15:0];
          if (cpl_resize) cpl_head_reg[g] <= 16'd0;
          else if (hit && write_offset == EZ_QREG_CPL_HEAD) cpl_head_reg[g] <= head_new[15:0];

          // Error and drop counters, a write clears them
          if (cpl_event_valid && cpl_event_fail && cpl_event_queue == g)
            err_reg[g] <= {cpl_event_err_mb, cpl_event_status};
          else if (hit && write_offset == EZ_QREG_ERR) err_reg[g] <= 26'd0;

          if (hit && write_offset == EZ_QREG_DROP_COUNT) drop_count_reg[g] <= {31'd0, drop_inc[g]};
          else if (drop_inc[g] && drop_count_reg[g] != 32'hffff_ffff)
            drop_count_reg[g] <= drop_count_reg[g] + 32'd1;
        end
      end
    end
  endgenerate

  // READ CHANNEL
  reg         ar_pending_reg;
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;

  wire        ar_fire = s_axil_arvalid && s_axil_arready;
  wire        read_in_queues = (ar_addr_reg[11:6] >= 6'd4) && (ar_addr_reg[11:6] < 6'd20);
  wire [ 3:0] rq = ar_addr_reg[9:6] - 4'd4;
  wire [ 5:0] read_offset = {ar_addr_reg[5:2], 2'b00};
  wire [11:0] read_word = {ar_addr_reg[11:2], 2'b00};

  assign s_axil_arready = port_resetn && !ar_pending_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = 2'b00;

  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (read_in_queues) begin
      case (read_offset)
        EZ_QREG_CFG:
        read_value = {
          20'd0, weight_reg[rq], 4'd0, stream_reg[rq], batch_reg[rq], decode_reg[rq], enable_reg[rq]
        };
        EZ_QREG_DESC_BASE_LO: read_value = desc_base_reg[rq][31:0];
        EZ_QREG_DESC_BASE_HI: read_value = {24'd0, desc_base_reg[rq][39:32]};
        EZ_QREG_DESC_SIZE: read_value = {28'd0, desc_size_reg[rq]};
        EZ_QREG_DESC_TAIL: read_value = {16'd0, desc_tail_reg[rq]};
        EZ_QREG_DESC_HEAD: read_value = {16'd0, q_desc_head[16*rq+:16]};
        EZ_QREG_CPL_BASE_LO: read_value = {cpl_low_reg[rq], 4'd0};
        EZ_QREG_CPL_BASE_HI: read_value = {24'd0, cpl_base_reg[rq][39:32]};
        EZ_QREG_CPL_SIZE: read_value = {28'd0, cpl_size_reg[rq]};
        EZ_QREG_CPL_TAIL: read_value = {16'd0, q_cpl_tail[16*rq+:16]};
        EZ_QREG_CPL_HEAD: read_value = {16'd0, cpl_head_reg[rq]};
        EZ_QREG_ERR: read_value = {6'd0, err_reg[rq]};
        EZ_QREG_DROP_COUNT: read_value = drop_count_reg[rq];
        EZ_QREG_STATUS:
        read_value = {28'd0, q_lookahead[rq], q_running[rq], q_cached[rq], enable_reg[rq]};
        default: read_value = 32'd0;
      endcase
    end else begin
      case (read_word)
        EZ_REG_ID: read_value = EZ_ID_VALUE;
        EZ_REG_IRQ_STATUS: read_value = irq_status_reg;
        EZ_REG_IRQ_ENABLE: read_value = irq_enable_reg;
        EZ_REG_ENC_STATUS: read_value = {24'd0, enc_status};
        EZ_REG_DEC_STATUS: read_value = {24'd0, dec_status};
        default: read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      ar_pending_reg <= 1'b0;
      rvalid_reg     <= 1'b0;
      rdata_reg      <= 32'd0;
    end else begin
      if (ar_fire) ar_pending_reg <= 1'b1;
      else if (ar_pending_reg) ar_pending_reg <= 1'b0;

      if (ar_pending_reg) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_value;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) ar_addr_reg <= s_axil_araddr;
  end

  // OUTPUTS
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_out
      assign q_weight[4*g+:4]      = weight_reg[g];
      assign q_desc_base[40*g+:40] = desc_base_reg[g];
      assign q_desc_size[4*g+:4]   = desc_size_reg[g];
      assign q_desc_tail[16*g+:16] = desc_tail_reg[g];
      assign q_cpl_base[40*g+:40]  = cpl_base_reg[g];
      assign q_cpl_size[4*g+:4]    = cpl_size_reg[g];
      assign q_cpl_head[16*g+:16]  = cpl_head_reg[g];
    end
  endgenerate

  assign q_enable  = enable_reg;
  assign q_decode  = decode_reg;
  assign q_batch   = batch_reg;
  assign q_stream  = stream_reg;
  assign q_abort   = abort_reg;
  assign q_disable = disable_reg;

  // The protection bits carry nothing for this register file.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
