package mk_fp_pkg;

  // formats
  localparam int FP32_WIDTH = 32;
  localparam int FP32_EXP_WIDTH = 8;
  localparam int FP32_MAN_WIDTH = 23;
  localparam int FP32_BIAS = 127;

  localparam int FP16_WIDTH = 16;
  localparam int FP16_EXP_WIDTH = 5;
  localparam int FP16_MAN_WIDTH = 10;
  localparam int FP16_BIAS = 15;

  localparam int BF16_WIDTH = 16;
  localparam int BF16_EXP_WIDTH = 8;
  localparam int BF16_MAN_WIDTH = 7;

  // significand with hidden bit
  localparam int FP32_SIG_WIDTH = FP32_MAN_WIDTH + 1;

  // constants
  localparam logic [FP32_WIDTH-1:0] FP32_CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [FP16_WIDTH-1:0] FP16_CANONICAL_NAN = 16'h7E00;
  localparam logic [BF16_WIDTH-1:0] BF16_CANONICAL_NAN = 16'h7FC0;
  localparam logic [FP32_EXP_WIDTH-1:0] FP32_EXP_MAX = '1;

  // pipeline depths in clock edges from operand capture to result
  localparam int FMA_LATENCY = 5;
  localparam int DEQUANT_LATENCY = 3;
  localparam int DIVIDE_LATENCY = 15;
  localparam int NARROW_LATENCY = 0;
  localparam int ADD_LATENCY = 4;
  localparam int SQRT_LATENCY = 15;
  localparam int QUOTIENT_LATENCY = 15;

  // Fold tree and scalar path, from the accepting cycle to result_valid. The top level does not
  // hold the optimizer unit yet, so its lint sees these unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int FOLD_LATENCY = 9 + 6 * ADD_LATENCY;
  localparam int SCALAR_LATENCY = DIVIDE_LATENCY + ADD_LATENCY + SQRT_LATENCY + ADD_LATENCY +
      QUOTIENT_LATENCY;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic sign;
    logic [FP32_EXP_WIDTH-1:0] exponent;
    logic [FP32_MAN_WIDTH-1:0] mantissa;
  } fp32_t;

  // exponent is 1 for subnormals and zero, significand holds the hidden bit
  typedef struct packed {
    logic sign;
    logic [FP32_EXP_WIDTH-1:0] exponent;
    logic [FP32_SIG_WIDTH-1:0] significand;
    logic is_inf;
    logic is_nan;
  } fp32_unpacked_t;

  function automatic fp32_unpacked_t fp32_unpack(logic [FP32_WIDTH-1:0] value);
    fp32_t fields;
    fp32_unpacked_t unpacked;
    logic exponent_zero;
    logic exponent_max;
    logic mantissa_zero;

    fields = fp32_t'(value);
    exponent_zero = fields.exponent == '0;
    exponent_max = fields.exponent == FP32_EXP_MAX;
    mantissa_zero = fields.mantissa == '0;

    unpacked.sign = fields.sign;
    unpacked.exponent = exponent_zero ? FP32_EXP_WIDTH'(1) : fields.exponent;
    unpacked.significand = {~exponent_zero, fields.mantissa};
    unpacked.is_inf = exponent_max & mantissa_zero;
    unpacked.is_nan = exponent_max & ~mantissa_zero;
    return unpacked;
  endfunction

endpackage
