module mk_unpack_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic emit,
    input row_format_e format,
    input logic zero_values,
    input logic [31:0] scale,
    input logic [31:0] bias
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

endmodule

bind mk_unpack mk_unpack_cov u_mk_unpack_cov (
    .clk(clk),
    .rst_n(rst_n),
    .emit(emit),
    .format(format),
    .zero_values(zero_values),
    .scale(scale),
    .bias(bias)
);
