// Exp-Golomb element at the head of the CAVLC decoder's bit window.
module ez_cavlc_dec_golomb (
    window,
    ue_fail,
    ue_len,
    ue_value,
    se_value,
    se_mvd_range,
    se_qp_range
);

  input wire [63:0] window;
  output wire ue_fail;  // 32 leading zeros
  output wire [6:0] ue_len;
  output wire [31:0] ue_value;
  output wire [15:0] se_value;
  output wire se_mvd_range;  // -32768 to 32767
  output wire se_qp_range;  // -26 to 25

  reg [5:0] zeros;
  integer i;
  always @(*) begin
    zeros = 6'd32;
    for (i = 0; i < 32; i = i + 1) if (window[32+i]) zeros = 6'd31 - i[5:0];
  end

  // UE(V)
  assign ue_fail = zeros[5];
  assign ue_len  = {zeros, 1'b1};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] ue_top = window >> (7'd63 - {zeros, 1'b0});
  /* verilator lint_on UNUSEDSIGNAL */
  assign ue_value = ue_top[31:0] - 32'd1;

  // SE(V)
  wire [31:0] se_mag = ue_value[0] ? (ue_value >> 1) + 32'd1 : ue_value >> 1;
  wire se_neg = !ue_value[0];
  assign se_value = se_neg ? 16'd0 - se_mag[15:0] : se_mag[15:0];
  assign se_mvd_range = se_neg ? se_mag <= 32'd32768 : se_mag <= 32'd32767;
  assign se_qp_range = se_neg ? se_mag <= 32'd26 : se_mag <= 32'd25;

endmodule
