// Bound checker of the context memory: busy timing, writes against init and snapshot events.
module ez_ctx_mem_chk (
    input wire                     clk,
    input wire                     aresetn,
    input wire                     enc_init_start,
    input wire                     enc_init_busy,
    input wire                     dec_init_start,
    input wire                     dec_init_busy,
    input wire [              1:0] enc_wr_en,
    input wire [ EZ_CTX_IDX_W-1:0] enc_wr_addr0,
    input wire [ EZ_CTX_IDX_W-1:0] enc_wr_addr1,
    input wire [              1:0] dec_wr_en,
    input wire [ EZ_CTX_IDX_W-1:0] dec_wr_addr0,
    input wire [ EZ_CTX_IDX_W-1:0] dec_wr_addr1,
    input wire                     init_wr_valid,
    input wire                     init_wr_dec,
    input wire                     snap_take,
    input wire                     snap_init,
    input wire                     snap_load,
    input wire [EZ_CTX_BANK_W-1:0] snap_bank,
    input wire [   EZ_QUEUE_W-1:0] snap_queue,
    input wire [ EZ_MB_ADDR_W-1:0] snap_mb_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAST_INDEX = EZ_CTX_COUNT - 1;
  localparam [EZ_CTX_IDX_W-1:0] LAST_CTX = LAST_INDEX[EZ_CTX_IDX_W-1:0];

  // BUSY
  enc_busy_follows :
  assert property (@(posedge clk) disable iff (!aresetn) enc_init_start |=> enc_init_busy)
  else $error("enc_init_busy not raised after enc_init_start");

  dec_busy_follows :
  assert property (@(posedge clk) disable iff (!aresetn) dec_init_start |=> dec_init_busy)
  else $error("dec_init_busy not raised after dec_init_start");

  enc_busy_covers_init :
  assert property (@(posedge clk) disable iff (!aresetn)
      init_wr_valid && !init_wr_dec |-> enc_init_busy)
  else $error("encode bank written by init while not busy");

  dec_busy_covers_init :
  assert property (@(posedge clk) disable iff (!aresetn)
      init_wr_valid && init_wr_dec |-> dec_init_busy)
  else $error("decode bank written by init while not busy");

  // PORT WRITES
  enc_no_write_in_init :
  assert property (@(posedge clk) disable iff (!aresetn)
      init_wr_valid && !init_wr_dec |-> enc_wr_en == 2'b00)
  else $error("encode port write during init");

  dec_no_write_in_init :
  assert property (@(posedge clk) disable iff (!aresetn)
      init_wr_valid && init_wr_dec |-> dec_wr_en == 2'b00)
  else $error("decode port write during init");

  enc_addr_legal :
  assert property (@(posedge clk) disable iff (!aresetn)
      (!enc_wr_en[0] || enc_wr_addr0 <= LAST_CTX) && (!enc_wr_en[1] || enc_wr_addr1 <= LAST_CTX))
  else $error("encode write beyond the last context");

  dec_addr_legal :
  assert property (@(posedge clk) disable iff (!aresetn)
      (!dec_wr_en[0] || dec_wr_addr0 <= LAST_CTX) && (!dec_wr_en[1] || dec_wr_addr1 <= LAST_CTX))
  else $error("decode write beyond the last context");

  // SNAPSHOT
  // The antecedent samples aresetn too, since a one-cycle reset can end
  // before disable iff sees it.
  snap_only_on_events :
  assert property (@(posedge clk) disable iff (!aresetn) aresetn && !snap_take && !snap_init |=> $stable(
      snap_bank
  ) && $stable(
      snap_queue
  ) && $stable(
      snap_mb_addr
  ))
  else $error("snapshot bank or tag changed with no MB end or init");

  snap_not_in_init :
  assert property (@(posedge clk) disable iff (!aresetn) snap_take |-> !enc_init_busy)
  else $error("MB-end snapshot while the encode bank is initialized");

  load_not_in_init :
  assert property (@(posedge clk) disable iff (!aresetn) snap_load |-> !enc_init_busy)
  else $error("job-start snapshot while the encode bank is initialized");

endmodule

bind ez_ctx_mem ez_ctx_mem_chk u_ez_ctx_mem_chk (
    .clk           (clk),
    .aresetn       (aresetn),
    .enc_init_start(enc_init_start),
    .enc_init_busy (enc_init_busy),
    .dec_init_start(dec_init_start),
    .dec_init_busy (dec_init_busy),
    .enc_wr_en     (enc_wr_en),
    .enc_wr_addr0  (enc_wr_addr0),
    .enc_wr_addr1  (enc_wr_addr1),
    .dec_wr_en     (dec_wr_en),
    .dec_wr_addr0  (dec_wr_addr0),
    .dec_wr_addr1  (dec_wr_addr1),
    .init_wr_valid (init_wr_valid),
    .init_wr_dec   (init_wr_dec),
    .snap_take     (snap_take),
    .snap_init     (snap_init),
    .snap_load     (snap_load),
    .snap_bank     (snap_bank_reg),
    .snap_queue    (snap_queue_reg),
    .snap_mb_addr  (snap_mb_addr_reg)
);
