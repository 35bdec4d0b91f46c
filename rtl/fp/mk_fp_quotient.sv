module mk_fp_quotient
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] dividend,
    input  logic [31:0] divisor,
    output logic [31:0] result
);

  // Both significands are normalized and the divisor's is doubled, so the remainder starts below
  // the divisor and the 26 quotient bits of STEPS radix-4 steps always hold the 24-bit significand
  // and its guard bit.
  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int DIVISOR_WIDTH = SIG_WIDTH + 1;
  localparam int STEPS = 13;
  localparam int QUOTIENT_WIDTH = 2 * STEPS;
  localparam int SHIFT_WIDTH = $clog2(SIG_WIDTH + 1);
  localparam int EXPONENT_WIDTH = FP32_EXP_WIDTH + 2;

  // from this right shift on, every quotient bit lies below the guard bit
  localparam int RIGHT_LIMIT = QUOTIENT_WIDTH - 1;
  localparam int RIGHT_WIDTH = $clog2(RIGHT_LIMIT + 1);
  localparam int ALIGNED_WIDTH = QUOTIENT_WIDTH + RIGHT_LIMIT;
  localparam logic signed [EXPONENT_WIDTH-1:0] RIGHT_LIMIT_EXPONENT =
      EXPONENT_WIDTH'(1 - RIGHT_LIMIT);

  // exponent is one below the biased exponent of the quotient msb
  typedef struct packed {
    logic [DIVISOR_WIDTH-1:0] remainder;
    logic [QUOTIENT_WIDTH-1:0] quotient;
    logic normal;
    logic may_shift_left;
    logic [FP32_EXP_WIDTH:0] exponent;
    logic [RIGHT_WIDTH-1:0] right_shift;
    logic sign;
    logic is_nan;
    logic is_inf;
    logic is_zero;
  } stage_t;

  // normalize both significands
  fp32_unpacked_t unpack_dividend;
  fp32_unpacked_t unpack_divisor;
  logic [SHIFT_WIDTH-1:0] dividend_shift;
  logic [SHIFT_WIDTH-1:0] divisor_shift;
  logic [SIG_WIDTH+1:0] triple;

  assign unpack_dividend = fp32_unpack(dividend);
  assign unpack_divisor  = fp32_unpack(divisor);

  mk_fp_lzc #(
      .WIDTH(SIG_WIDTH)
  ) u_dividend_lzc (
      .value(unpack_dividend.significand),
      .count(dividend_shift)
  );

  mk_fp_lzc #(
      .WIDTH(SIG_WIDTH)
  ) u_divisor_lzc (
      .value(unpack_divisor.significand),
      .count(divisor_shift)
  );

  assign triple = (SIG_WIDTH + 2)'(unpack_divisor.significand) +
      (SIG_WIDTH + 2)'({unpack_divisor.significand, 1'b0});

  // the quotient msb weighs 2^(top_exponent - bias)
  logic signed [EXPONENT_WIDTH-1:0] top_exponent;
  logic [RIGHT_WIDTH-1:0] right_shift;

  assign top_exponent = EXPONENT_WIDTH'(unpack_dividend.exponent) -
      EXPONENT_WIDTH'(dividend_shift) - EXPONENT_WIDTH'(unpack_divisor.exponent) +
      EXPONENT_WIDTH'(divisor_shift) + EXPONENT_WIDTH'(FP32_BIAS);

  // a subnormal quotient is shifted right by 1 - top_exponent
  always_comb begin
    if (top_exponent <= RIGHT_LIMIT_EXPONENT) begin
      right_shift = RIGHT_WIDTH'(RIGHT_LIMIT);
    end else begin
      right_shift = RIGHT_WIDTH'(1 - top_exponent);
    end
  end

  // special operands
  logic dividend_zero;
  logic divisor_zero;
  logic invalid;

  assign dividend_zero = unpack_dividend.significand == '0;
  assign divisor_zero = unpack_divisor.significand == '0;
  assign invalid = unpack_dividend.is_nan | unpack_divisor.is_nan |
      (unpack_dividend.is_inf & unpack_divisor.is_inf) | (dividend_zero & divisor_zero);

  // stage 0
  stage_t first;
  logic [DIVISOR_WIDTH-1:0] first_divisor;
  logic [DIVISOR_WIDTH+1:0] first_triple;

  always_ff @(posedge clk) begin
    first_divisor <= {unpack_divisor.significand << divisor_shift, 1'b0};
    first_triple <= {triple << divisor_shift, 1'b0};
    first.remainder <= DIVISOR_WIDTH'(unpack_dividend.significand << dividend_shift);
    first.quotient <= '0;
    first.normal <= top_exponent > 0;
    first.may_shift_left <= top_exponent > 1;
    first.exponent <= (FP32_EXP_WIDTH + 1)'(top_exponent - 1'b1);
    first.right_shift <= right_shift;
    first.sign <= unpack_dividend.sign ^ unpack_divisor.sign;
    first.is_nan <= invalid;
    first.is_inf <= unpack_dividend.is_inf | divisor_zero;
    first.is_zero <= dividend_zero | unpack_divisor.is_inf;
  end

  // quotient digits, one stage each
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    stage_t current;
    stage_t advanced;
    stage_t next;
    logic [DIVISOR_WIDTH-1:0] divisor_current;
    logic [DIVISOR_WIDTH+1:0] triple_current;
    logic [1:0] digit;
    logic [DIVISOR_WIDTH-1:0] next_remainder;

    if (step == 0) begin : g_first
      assign current = first;
      assign divisor_current = first_divisor;
      assign triple_current = first_triple;
    end else begin : g_chain
      assign current = g_step[step-1].next;
      assign divisor_current = g_step[step-1].g_carry.divisor_next;
      assign triple_current = g_step[step-1].g_carry.triple_next;
    end

    mk_fp_divide_step #(
        .WIDTH(DIVISOR_WIDTH)
    ) u_step (
        .remainder(current.remainder),
        .divisor(divisor_current),
        .divisor_triple(triple_current),
        .digit(digit),
        .next_remainder(next_remainder)
    );

    always_comb begin
      advanced = current;
      advanced.remainder = next_remainder;
      advanced.quotient = {current.quotient[QUOTIENT_WIDTH-3:0], digit};
    end

    always_ff @(posedge clk) begin
      next <= advanced;
    end

    // the last step has no use for the divisor
    if (step < STEPS - 1) begin : g_carry
      logic [DIVISOR_WIDTH-1:0] divisor_next;
      logic [DIVISOR_WIDTH+1:0] triple_next;

      always_ff @(posedge clk) begin
        divisor_next <= divisor_current;
        triple_next  <= triple_current;
      end
    end
  end

  // align for a normal or subnormal result
  stage_t last;
  logic shift_left;
  logic [ALIGNED_WIDTH-1:0] aligned;
  logic [FP32_EXP_WIDTH:0] exponent;
  logic [31:0] rounded;

  assign last = g_step[STEPS-1].next;
  assign shift_left = ~last.quotient[QUOTIENT_WIDTH-1] & last.may_shift_left;

  always_comb begin
    if (last.normal) begin
      aligned  = {last.quotient, {RIGHT_LIMIT{1'b0}}} << shift_left;
      exponent = last.exponent - (FP32_EXP_WIDTH + 1)'(shift_left);
    end else begin
      aligned  = {last.quotient, {RIGHT_LIMIT{1'b0}}} >> last.right_shift;
      exponent = '0;
    end
  end

  mk_fp_round #(
      .EXP_WIDTH(FP32_EXP_WIDTH),
      .MAN_WIDTH(FP32_MAN_WIDTH),
      .EXPONENT_WIDTH(FP32_EXP_WIDTH + 1)
  ) u_round (
      .sign(last.sign),
      .exponent(exponent),
      .significand(aligned[ALIGNED_WIDTH-1-:SIG_WIDTH]),
      .guard(aligned[ALIGNED_WIDTH-1-SIG_WIDTH]),
      .sticky(|aligned[ALIGNED_WIDTH-2-SIG_WIDTH:0] | (last.remainder != '0)),
      .result(rounded)
  );

  // stage STEPS + 1
  always_ff @(posedge clk) begin
    if (last.is_nan) begin
      result <= FP32_CANONICAL_NAN;
    end else if (last.is_inf) begin
      result <= {last.sign, FP32_EXP_MAX, {FP32_MAN_WIDTH{1'b0}}};
    end else if (last.is_zero) begin
      result <= {last.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else begin
      result <= rounded;
    end
  end

endmodule
