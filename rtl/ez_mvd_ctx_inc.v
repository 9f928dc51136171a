// ctxIdxInc of the first mvd prefix bin from the absolute mvd of the left and top 4x4 blocks, shared by the CABAC binarizer and decoder.
module ez_mvd_ctx_inc (
    abs_mvd,
    list,
    comp,
    unit_blk,
    left_avail,
    top_avail,
    left_mvd,
    top_mvd,
    inc
);

  // Only part of the shared definitions is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ez_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MVD_EDGE_W = 4 * 2 * 2 * EZ_N_MVD_W;

  input wire [64*EZ_N_MVD_W-1:0] abs_mvd;  // [list][comp][4x4 block] of this MB
  input wire list;
  input wire comp;
  input wire [3:0] unit_blk;  // top-left 4x4 block of the partition
  input wire left_avail;
  input wire top_avail;
  input wire [MVD_EDGE_W-1:0] left_mvd;
  input wire [MVD_EDGE_W-1:0] top_mvd;
  output wire [1:0] inc;

  // luma4x4BlkIdx of a 4x4 column and row
  function [3:0] blk_at;
    input [1:0] x;
    input [1:0] y;
    begin
      blk_at = {y[1], x[1], y[0], x[0]};
    end
  endfunction

  // ABSMVDCOMP OF THE NEIGHBORS
  wire [1:0] unit_x = {unit_blk[2], unit_blk[0]};
  wire [1:0] unit_y = {unit_blk[3], unit_blk[1]};
  wire [5:0] left_index = {list, comp, blk_at(unit_x - 2'd1, unit_y)};
  wire [5:0] top_index = {list, comp, blk_at(unit_x, unit_y - 2'd1)};
  wire [EZ_N_MVD_W-1:0] mvd_a = (unit_x != 2'd0) ?
      abs_mvd[EZ_N_MVD_W*left_index+:EZ_N_MVD_W] :
      left_avail ? left_mvd[EZ_N_MVD_W*{unit_y, list, comp}+:EZ_N_MVD_W] : {EZ_N_MVD_W{1'b0}};
  wire [EZ_N_MVD_W-1:0] mvd_b = (unit_y != 2'd0) ?
      abs_mvd[EZ_N_MVD_W*top_index+:EZ_N_MVD_W] :
      top_avail ? top_mvd[EZ_N_MVD_W*{unit_x, list, comp}+:EZ_N_MVD_W] : {EZ_N_MVD_W{1'b0}};

  // CTXIDXINC
  wire [EZ_N_MVD_W:0] sum = {1'b0, mvd_a} + {1'b0, mvd_b};
  assign inc = (sum < 8'd3) ? 2'd0 : (sum > 8'd32) ? 2'd2 : 2'd1;

endmodule
