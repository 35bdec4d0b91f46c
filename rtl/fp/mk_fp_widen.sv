module mk_fp_widen
  import mk_fp_pkg::*;
(
    input  logic [15:0] value,
    input  logic        is_bf16,
    output logic [31:0] result
);

  localparam int SHIFT_WIDTH = $clog2(FP16_MAN_WIDTH + 1);
  localparam int EXPONENT_SHIFT = FP32_BIAS - FP16_BIAS;

  // fp16 fields
  logic sign;
  logic [FP16_EXP_WIDTH-1:0] exponent;
  logic [FP16_MAN_WIDTH-1:0] mantissa;

  assign sign = value[FP16_WIDTH-1];
  assign exponent = value[FP16_WIDTH-2-:FP16_EXP_WIDTH];
  assign mantissa = value[FP16_MAN_WIDTH-1:0];

  // subnormal fp16 normalizes into the fp32 range
  logic [SHIFT_WIDTH-1:0] leading_zeros;
  logic [FP16_MAN_WIDTH-1:0] subnormal_mantissa;
  logic [FP32_EXP_WIDTH-1:0] subnormal_exponent;

  mk_fp_lzc #(
      .WIDTH(FP16_MAN_WIDTH)
  ) u_lzc (
      .value(mantissa),
      .count(leading_zeros)
  );

  assign subnormal_mantissa = mantissa << (leading_zeros + 1'b1);
  assign subnormal_exponent = FP32_EXP_WIDTH'(EXPONENT_SHIFT) - FP32_EXP_WIDTH'(leading_zeros);

  logic [31:0] half;

  always_comb begin
    if (exponent == '1) begin
      half = mantissa != '0 ? FP32_CANONICAL_NAN : {sign, FP32_EXP_MAX, {FP32_MAN_WIDTH{1'b0}}};
    end else if (exponent != '0) begin
      half = {
        sign,
        FP32_EXP_WIDTH'(exponent) + FP32_EXP_WIDTH'(EXPONENT_SHIFT),
        mantissa,
        {(FP32_MAN_WIDTH - FP16_MAN_WIDTH) {1'b0}}
      };
    end else if (mantissa != '0) begin
      half = {
        sign, subnormal_exponent, subnormal_mantissa, {(FP32_MAN_WIDTH - FP16_MAN_WIDTH) {1'b0}}
      };
    end else begin
      half = {sign, {(FP32_WIDTH - 1) {1'b0}}};
    end
  end

  // bf16 is the top half of fp32
  logic [31:0] brain;

  assign brain = value[BF16_WIDTH-2-:BF16_EXP_WIDTH] == '1 && value[BF16_MAN_WIDTH-1:0] != '0 ?
      FP32_CANONICAL_NAN : {value, {(FP32_WIDTH - BF16_WIDTH) {1'b0}}};

  assign result = is_bf16 ? brain : half;

endmodule
