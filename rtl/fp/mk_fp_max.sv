module mk_fp_max
  import mk_fp_pkg::*;
(
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] result
);

  fp32_t fields_a;
  fp32_t fields_b;
  logic  nan;
  logic  magnitude_greater;
  logic  a_wins;

  assign fields_a = fp32_t'(a);
  assign fields_b = fp32_t'(b);

  assign nan = (fields_a.exponent == FP32_EXP_MAX && fields_a.mantissa != '0) ||
      (fields_b.exponent == FP32_EXP_MAX && fields_b.mantissa != '0);

  // sign-magnitude order, with +0 above -0
  assign magnitude_greater = {fields_a.exponent, fields_a.mantissa} >
      {fields_b.exponent, fields_b.mantissa};

  always_comb begin
    if (fields_a.sign != fields_b.sign) begin
      a_wins = ~fields_a.sign;
    end else begin
      a_wins = magnitude_greater ^ fields_a.sign;
    end
  end

  assign result = nan ? FP32_CANONICAL_NAN : a_wins ? a : b;

endmodule
