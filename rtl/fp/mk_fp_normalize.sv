module mk_fp_normalize
  import mk_fp_pkg::*;
#(
    parameter int SUM_WIDTH = 78,
    parameter int EXPONENT_WIDTH = FP32_EXP_WIDTH + 1,
    parameter int STAGES = 2
) (
    input  logic                      clk,
    input  logic [     SUM_WIDTH-1:0] magnitude,
    input  logic [EXPONENT_WIDTH-1:0] exponent_base,
    input  logic                      sign,
    input  logic                      zero_sign,
    input  logic                      invalid,
    input  logic                      infinite,
    input  logic                      inf_sign,
    output logic [    FP32_WIDTH-1:0] result
);

  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int COUNT_WIDTH = $clog2(SUM_WIDTH + 1);

  typedef struct packed {
    logic [SIG_WIDTH-1:0]      significand;
    logic                      guard;
    logic                      sticky;
    logic [EXPONENT_WIDTH-1:0] exponent;
    logic                      sign;
    logic                      zero;
    logic                      invalid;
    logic                      is_inf;
    logic                      inf_sign;
  } round_t;

  if (STAGES != 2 && STAGES != 3) begin : g_stages_check
    $error("mk_fp_normalize: STAGES must be 2 or 3");
  end

  // leading zeros, where a marker bit at the subnormal limit stops the count
  logic [  SUM_WIDTH-1:0] limit_marker;
  logic [COUNT_WIDTH-1:0] normalize_shift;

  assign limit_marker = exponent_base < EXPONENT_WIDTH'(SUM_WIDTH) ?
      {1'b1, {(SUM_WIDTH - 1) {1'b0}}} >> exponent_base : '0;

  mk_fp_lzc #(
      .WIDTH(SUM_WIDTH)
  ) u_lzc (
      .value(magnitude | limit_marker),
      .count(normalize_shift)
  );

  // count stage, where an exact zero is negative only if both terms are
  logic [SUM_WIDTH-1:0] s1_magnitude;
  logic [COUNT_WIDTH-1:0] s1_shift;
  logic [EXPONENT_WIDTH-1:0] s1_exponent_base;
  logic s1_sign;
  logic s1_zero_sign;
  logic s1_zero;
  logic s1_invalid;
  logic s1_infinite;
  logic s1_inf_sign;

  always_ff @(posedge clk) begin
    s1_magnitude <= magnitude;
    s1_shift <= normalize_shift;
    s1_exponent_base <= exponent_base;
    s1_sign <= sign;
    s1_zero_sign <= zero_sign;
    s1_zero <= magnitude == '0;
    s1_invalid <= invalid;
    s1_infinite <= infinite;
    s1_inf_sign <= inf_sign;
  end

  // normalize
  logic [SUM_WIDTH-1:0] normalized;
  round_t round_input;
  round_t round_stage;

  assign normalized = s1_magnitude << s1_shift;

  assign round_input = '{
          significand: normalized[SUM_WIDTH-1-:SIG_WIDTH],
          guard: normalized[SUM_WIDTH-1-SIG_WIDTH],
          sticky: |normalized[SUM_WIDTH-2-SIG_WIDTH:0],
          exponent: s1_exponent_base - EXPONENT_WIDTH'(s1_shift),
          sign: s1_zero ? s1_zero_sign : s1_sign,
          zero: s1_zero,
          invalid: s1_invalid,
          is_inf: s1_infinite,
          inf_sign: s1_inf_sign
      };

  // the three-stage build registers the normalized value ahead of the rounding adder
  if (STAGES == 3) begin : g_round_stage
    always_ff @(posedge clk) begin
      round_stage <= round_input;
    end
  end else begin : g_round_direct
    assign round_stage = round_input;
  end

  // round and select
  logic [FP32_WIDTH-1:0] rounded;

  mk_fp_round #(
      .EXP_WIDTH(FP32_EXP_WIDTH),
      .MAN_WIDTH(FP32_MAN_WIDTH),
      .EXPONENT_WIDTH(EXPONENT_WIDTH)
  ) u_round (
      .sign(round_stage.sign),
      .exponent(round_stage.exponent),
      .significand(round_stage.significand),
      .guard(round_stage.guard),
      .sticky(round_stage.sticky),
      .result(rounded)
  );

  always_ff @(posedge clk) begin
    if (round_stage.invalid) begin
      result <= FP32_CANONICAL_NAN;
    end else if (round_stage.is_inf) begin
      result <= {round_stage.inf_sign, FP32_EXP_MAX, {FP32_MAN_WIDTH{1'b0}}};
    end else if (round_stage.zero) begin
      result <= {round_stage.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else begin
      result <= rounded;
    end
  end

endmodule
