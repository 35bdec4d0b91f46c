module mk_fp_add
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] sum
);

  // The larger magnitude keeps its significand, the smaller is aligned below it with guard,
  // round and sticky bits, and one carry bit sits on top.
  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int EXTRA_BITS = 3;
  localparam int FIELD_WIDTH = SIG_WIDTH + EXTRA_BITS;
  localparam int SUM_WIDTH = FIELD_WIDTH + 1;
  localparam int EXPONENT_WIDTH = FP32_EXP_WIDTH + 1;
  localparam int SHIFT_WIDTH = $clog2(FIELD_WIDTH + 1);

  // order by magnitude
  fp32_unpacked_t unpack_a;
  fp32_unpacked_t unpack_b;
  logic swap;
  logic [FP32_EXP_WIDTH-1:0] greater_exponent;
  logic [FP32_EXP_WIDTH-1:0] difference;
  logic invalid;

  assign unpack_a = fp32_unpack(a);
  assign unpack_b = fp32_unpack(b);
  assign swap = b[30:0] > a[30:0];
  assign greater_exponent = swap ? unpack_b.exponent : unpack_a.exponent;
  assign difference = swap ? unpack_b.exponent - unpack_a.exponent :
      unpack_a.exponent - unpack_b.exponent;

  assign invalid = unpack_a.is_nan | unpack_b.is_nan |
      (unpack_a.is_inf & unpack_b.is_inf & (unpack_a.sign ^ unpack_b.sign));

  // stage 1
  logic [SIG_WIDTH-1:0] s1_greater;
  logic [SIG_WIDTH-1:0] s1_lesser;
  logic [SHIFT_WIDTH-1:0] s1_shift;
  logic [EXPONENT_WIDTH-1:0] s1_exponent;
  logic s1_sign;
  logic s1_subtract;
  logic s1_zero_sign;
  logic s1_invalid;
  logic s1_infinite;

  always_ff @(posedge clk) begin
    s1_greater <= swap ? unpack_b.significand : unpack_a.significand;
    s1_lesser <= swap ? unpack_a.significand : unpack_b.significand;
    s1_shift <= difference > FP32_EXP_WIDTH'(FIELD_WIDTH) ? SHIFT_WIDTH'(FIELD_WIDTH) :
        SHIFT_WIDTH'(difference);
    s1_exponent <= EXPONENT_WIDTH'(greater_exponent);
    s1_sign <= swap ? unpack_b.sign : unpack_a.sign;
    s1_subtract <= unpack_a.sign ^ unpack_b.sign;
    s1_zero_sign <= unpack_a.sign & unpack_b.sign;
    s1_invalid <= invalid;
    s1_infinite <= unpack_a.is_inf | unpack_b.is_inf;
  end

  // align and add, with every bit shifted out of the field folded into its lowest bit
  logic [FIELD_WIDTH+SIG_WIDTH-1:0] shifted;
  logic [FIELD_WIDTH-1:0] aligned;
  logic [SUM_WIDTH-1:0] total;

  assign shifted = {s1_lesser, {FIELD_WIDTH{1'b0}}} >> s1_shift;
  assign aligned = {shifted[FIELD_WIDTH+SIG_WIDTH-1-:FIELD_WIDTH-1], |shifted[SIG_WIDTH:0]};

  always_comb begin
    if (s1_subtract) begin
      total = {1'b0, s1_greater, {EXTRA_BITS{1'b0}}} - SUM_WIDTH'(aligned);
    end else begin
      total = {1'b0, s1_greater, {EXTRA_BITS{1'b0}}} + SUM_WIDTH'(aligned);
    end
  end

  // stage 2
  logic [SUM_WIDTH-1:0] s2_total;
  logic [EXPONENT_WIDTH-1:0] s2_exponent;
  logic s2_sign;
  logic s2_zero_sign;
  logic s2_invalid;
  logic s2_infinite;

  always_ff @(posedge clk) begin
    s2_total <= total;
    s2_exponent <= s1_exponent;
    s2_sign <= s1_sign;
    s2_zero_sign <= s1_zero_sign;
    s2_invalid <= s1_invalid;
    s2_infinite <= s1_infinite;
  end

  // stages 3 and 4
  mk_fp_normalize #(
      .SUM_WIDTH(SUM_WIDTH),
      .EXPONENT_WIDTH(EXPONENT_WIDTH),
      .STAGES(2)
  ) u_normalize (
      .clk(clk),
      .magnitude(s2_total),
      .exponent_base(s2_exponent),
      .sign(s2_sign),
      .zero_sign(s2_zero_sign),
      .invalid(s2_invalid),
      .infinite(s2_infinite),
      .inf_sign(s2_sign),
      .result(sum)
  );

endmodule
