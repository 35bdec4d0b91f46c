module mk_fp_narrow
  import mk_fp_pkg::*;
(
    input  logic [31:0] value,
    input  logic        is_bf16,
    output logic [15:0] result
);

  localparam int EXPONENT_SHIFT = FP32_BIAS - FP16_BIAS;
  localparam int HALF_SIG_WIDTH = FP16_MAN_WIDTH + 1;
  localparam int BRAIN_SIG_WIDTH = BF16_MAN_WIDTH + 1;

  // from this shift on, every significand bit lies below the guard bit
  localparam int SHIFT_LIMIT = HALF_SIG_WIDTH + 1;
  localparam int SHIFT_WIDTH = $clog2(SHIFT_LIMIT + 1);
  localparam int WIDE_WIDTH = FP32_SIG_WIDTH + SHIFT_LIMIT;

  fp32_unpacked_t unpacked;
  logic normal;

  assign unpacked = fp32_unpack(value);
  assign normal   = unpacked.significand[FP32_SIG_WIDTH-1];

  // fp16, denormalized below exponent 1 of the narrow format
  logic half_subnormal;
  logic half_underflow;
  logic [SHIFT_WIDTH-1:0] half_shift;
  logic [SHIFT_WIDTH-1:0] clamped_shift;
  logic [WIDE_WIDTH-1:0] denormalized;
  logic [FP32_EXP_WIDTH-1:0] half_exponent;
  logic [15:0] half_rounded;

  // both limits compare the exponent with constants, in parallel with the subtraction
  assign half_subnormal = unpacked.exponent <= FP32_EXP_WIDTH'(EXPONENT_SHIFT);
  assign half_underflow = unpacked.exponent <= FP32_EXP_WIDTH'(EXPONENT_SHIFT + 1 - SHIFT_LIMIT);
  assign half_shift = SHIFT_WIDTH'(EXPONENT_SHIFT + 1) - unpacked.exponent[SHIFT_WIDTH-1:0];

  always_comb begin
    if (!half_subnormal) begin
      clamped_shift = '0;
    end else if (half_underflow) begin
      clamped_shift = SHIFT_WIDTH'(SHIFT_LIMIT);
    end else begin
      clamped_shift = half_shift;
    end
  end

  assign denormalized = {unpacked.significand, {SHIFT_LIMIT{1'b0}}} >> clamped_shift;
  assign half_exponent = half_subnormal ? '0 : unpacked.exponent - FP32_EXP_WIDTH'(EXPONENT_SHIFT + 1);

  mk_fp_round #(
      .EXP_WIDTH(FP16_EXP_WIDTH),
      .MAN_WIDTH(FP16_MAN_WIDTH),
      .EXPONENT_WIDTH(FP32_EXP_WIDTH)
  ) u_round_half (
      .sign(unpacked.sign),
      .exponent(half_exponent),
      .significand(denormalized[WIDE_WIDTH-1-:HALF_SIG_WIDTH]),
      .guard(denormalized[WIDE_WIDTH-1-HALF_SIG_WIDTH]),
      .sticky(|denormalized[WIDE_WIDTH-2-HALF_SIG_WIDTH:0]),
      .result(half_rounded)
  );

  // bf16 keeps the exponent range
  logic [FP32_EXP_WIDTH-1:0] brain_exponent;
  logic [15:0] brain_rounded;

  assign brain_exponent = value[FP32_WIDTH-2-:FP32_EXP_WIDTH] - FP32_EXP_WIDTH'(normal);

  mk_fp_round #(
      .EXP_WIDTH(BF16_EXP_WIDTH),
      .MAN_WIDTH(BF16_MAN_WIDTH),
      .EXPONENT_WIDTH(FP32_EXP_WIDTH)
  ) u_round_brain (
      .sign(unpacked.sign),
      .exponent(brain_exponent),
      .significand(unpacked.significand[FP32_SIG_WIDTH-1-:BRAIN_SIG_WIDTH]),
      .guard(unpacked.significand[FP32_SIG_WIDTH-1-BRAIN_SIG_WIDTH]),
      .sticky(|unpacked.significand[FP32_SIG_WIDTH-2-BRAIN_SIG_WIDTH:0]),
      .result(brain_rounded)
  );

  // select
  always_comb begin
    if (unpacked.is_nan) begin
      result = is_bf16 ? BF16_CANONICAL_NAN : FP16_CANONICAL_NAN;
    end else if (unpacked.is_inf) begin
      result = is_bf16 ? {unpacked.sign, {BF16_EXP_WIDTH{1'b1}}, {BF16_MAN_WIDTH{1'b0}}} :
          {unpacked.sign, {FP16_EXP_WIDTH{1'b1}}, {FP16_MAN_WIDTH{1'b0}}};
    end else begin
      result = is_bf16 ? brain_rounded : half_rounded;
    end
  end

endmodule
