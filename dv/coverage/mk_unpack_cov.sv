module mk_unpack_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic emit,
    input row_format_e format,
    input logic zero_values,
    input logic [31:0] scale,
    input logic [31:0] bias,
    input entry_kind_e kind,
    input logic blank
);

  logic quantized;

  assign quantized = emit && !zero_values && (format == FORMAT_INT8 || format == FORMAT_INT4);

  // scale
  c_scale_nan :
  cover property (@(posedge clk) disable iff (!rst_n)
      quantized && scale[30:23] == 8'hFF && scale[22:0] != '0);

  c_scale_positive_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) quantized && scale == 32'h7F80_0000);

  c_scale_negative_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) quantized && scale == 32'hFF80_0000);

  c_scale_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n)
      quantized && scale[30:23] == 8'h00 && scale[22:0] != '0);

  // bias
  c_bias_nan :
  cover property (@(posedge clk) disable iff (!rst_n)
      quantized && bias[30:23] == 8'hFF && bias[22:0] != '0);

  c_bias_positive_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) quantized && bias == 32'h7F80_0000);

  c_bias_negative_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) quantized && bias == 32'hFF80_0000);

  c_bias_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n)
      quantized && bias[30:23] == 8'h00 && bias[22:0] != '0);

  // scatter-add entries
  c_join_steps :
  cover property (@(posedge clk) disable iff (!rst_n) emit && blank && kind == ENTRY_JOIN);

  c_gradient_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      emit && kind == ENTRY_GRADIENT && format == FORMAT_FP16);

  c_gradient_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      emit && kind == ENTRY_GRADIENT && format == FORMAT_BF16);

  c_gradient_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      emit && kind == ENTRY_GRADIENT && format == FORMAT_FP32);

endmodule

bind mk_unpack mk_unpack_cov u_mk_unpack_cov (
    .clk(clk),
    .rst_n(rst_n),
    .emit(emit),
    .format(format),
    .zero_values(zero_values),
    .scale(scale),
    .bias(bias),
    .kind(head.scatter.kind),
    .blank(blank)
);
