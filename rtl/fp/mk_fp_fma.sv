module mk_fp_fma
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    input  logic [31:0] c,
    output logic [31:0] result
);

  // The sum keeps two exact addend bits and a sticky bit below the product, enough for the guard
  // bit of any result whose addend lost bits off the bottom. An addend more than two bits above
  // the product is pinned at ADDEND_TOP, where the product lies below a quarter of the addend ulp
  // and its exact size no longer changes the rounding.
  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int PRODUCT_WIDTH = 2 * SIG_WIDTH;
  localparam int HALF_WIDTH = SIG_WIDTH / 2;
  localparam int PARTIAL_WIDTH = SIG_WIDTH + HALF_WIDTH;
  localparam int PRODUCT_OFFSET = 3;
  localparam int ADDEND_TOP = PRODUCT_WIDTH + PRODUCT_OFFSET + 2;
  localparam int FIELD_WIDTH = ADDEND_TOP + SIG_WIDTH;
  localparam int SUM_WIDTH = FIELD_WIDTH + 1;
  localparam int SHIFT_WIDTH = $clog2(FIELD_WIDTH + 1);
  localparam int EXPONENT_WIDTH = FP32_EXP_WIDTH + 1;
  localparam int TRAILING_WIDTH = $clog2(SIG_WIDTH + 1);
  localparam int DISTANCE_WIDTH = EXPONENT_WIDTH + 2;

  // Exponents are biased. The addend is shifted right from ADDEND_TOP by the amount the exponent
  // sum exceeds its own exponent plus EXPONENT_OFFSET. exponent_base is the left shift that brings
  // the sum to the smallest normal exponent, so it caps the normalize shift, and the result
  // exponent is exponent_base less the shift, plus the hidden bit.
  localparam int EXPONENT_OFFSET = FP32_BIAS + (SIG_WIDTH - 1) + PRODUCT_OFFSET - ADDEND_TOP;

  // unpack and classify
  fp32_unpacked_t unpack_a;
  fp32_unpacked_t unpack_b;
  fp32_unpacked_t unpack_c;

  assign unpack_a = fp32_unpack(a);
  assign unpack_b = fp32_unpack(b);
  assign unpack_c = fp32_unpack(c);

  logic product_sign;
  logic product_zero;
  logic product_inf;
  logic invalid;

  assign product_sign = unpack_a.sign ^ unpack_b.sign;
  assign product_zero = unpack_a.significand == '0 || unpack_b.significand == '0;
  assign product_inf = unpack_a.is_inf | unpack_b.is_inf;
  assign invalid = unpack_a.is_nan | unpack_b.is_nan | unpack_c.is_nan |
      (product_inf & product_zero) |
      (product_inf & unpack_c.is_inf & (product_sign ^ unpack_c.sign));

  // addend alignment
  logic [EXPONENT_WIDTH-1:0] exponent_sum;
  logic signed [DISTANCE_WIDTH-1:0] distance;
  logic pinned;
  logic saturated;
  logic [SHIFT_WIDTH-1:0] align_shift;
  logic [EXPONENT_WIDTH-1:0] exponent_base;
  logic [FIELD_WIDTH-1:0] addend_field;
  logic [TRAILING_WIDTH-1:0] addend_trailing;
  logic signed [DISTANCE_WIDTH-1:0] sticky_margin;
  logic addend_sticky;

  assign exponent_sum = EXPONENT_WIDTH'(unpack_a.exponent) + EXPONENT_WIDTH'(unpack_b.exponent);
  assign distance = DISTANCE_WIDTH'(unpack_a.exponent) + DISTANCE_WIDTH'(unpack_b.exponent) -
      DISTANCE_WIDTH'(unpack_c.exponent) - DISTANCE_WIDTH'(EXPONENT_OFFSET);

  // a zero distance aligns the same either way, so the sign bit alone decides pinning
  assign pinned = product_zero | distance[DISTANCE_WIDTH-1];
  assign saturated = distance[DISTANCE_WIDTH-2:SHIFT_WIDTH] != '0;

  always_comb begin
    if (pinned) begin
      align_shift = '0;
    end else if (saturated) begin
      align_shift = '1;
    end else begin
      align_shift = distance[SHIFT_WIDTH-1:0];
    end
  end

  // exponent_base never drops below one when the addend is not pinned
  assign exponent_base = pinned ? EXPONENT_WIDTH'(unpack_c.exponent) :
      exponent_sum - EXPONENT_WIDTH'(EXPONENT_OFFSET);

  // An addend bit below the field sets the sticky bit. That happens once the distance reaches
  // the trailing zeros plus FIELD_WIDTH - SIG_WIDTH, checked by a sum of its own to keep the test
  // off the end of the shift.
  mk_fp_lzc #(
      .WIDTH(SIG_WIDTH)
  ) u_trailing (
      .value({<<{unpack_c.significand}}),
      .count(addend_trailing)
  );

  assign sticky_margin = DISTANCE_WIDTH'(unpack_a.exponent) + DISTANCE_WIDTH'(unpack_b.exponent) -
      DISTANCE_WIDTH'(unpack_c.exponent) -
      DISTANCE_WIDTH'(EXPONENT_OFFSET + FIELD_WIDTH - SIG_WIDTH) - DISTANCE_WIDTH'(addend_trailing);
  assign addend_sticky = !product_zero && unpack_c.significand != '0 &&
      !sticky_margin[DISTANCE_WIDTH-1];

  mk_fp_align #(
      .FIELD_WIDTH(FIELD_WIDTH)
  ) u_align (
      .significand(unpack_c.significand),
      .shift(align_shift),
      .sticky(addend_sticky),
      .field(addend_field)
  );

  // 24 x 12 partial products, summed in stage 2
  logic [PARTIAL_WIDTH-1:0] partial_low;
  logic [PARTIAL_WIDTH-1:0] partial_high;

  assign partial_low = PARTIAL_WIDTH'(unpack_a.significand) *
      PARTIAL_WIDTH'(unpack_b.significand[HALF_WIDTH-1:0]);
  assign partial_high = PARTIAL_WIDTH'(unpack_a.significand) *
      PARTIAL_WIDTH'(unpack_b.significand[SIG_WIDTH-1:HALF_WIDTH]);

  // stage 1
  logic [PARTIAL_WIDTH-1:0] s1_partial_low;
  logic [PARTIAL_WIDTH-1:0] s1_partial_high;
  logic [FIELD_WIDTH-1:0] s1_addend;
  logic [EXPONENT_WIDTH-1:0] s1_exponent_base;
  logic s1_product_sign;
  logic s1_addend_sign;
  logic s1_invalid;
  logic s1_infinite;
  logic s1_inf_sign;

  always_ff @(posedge clk) begin
    s1_partial_low <= partial_low;
    s1_partial_high <= partial_high;
    s1_addend <= addend_field;
    s1_exponent_base <= exponent_base;
    s1_product_sign <= product_sign;
    s1_addend_sign <= unpack_c.sign;
    s1_invalid <= invalid;
    s1_infinite <= product_inf | unpack_c.is_inf;
    s1_inf_sign <= product_inf ? product_sign : unpack_c.sign;
  end

  // product and addend sum
  logic subtract;
  logic [SUM_WIDTH:0] addend_term;
  logic [SUM_WIDTH:0] sum;

  assign subtract = s1_product_sign ^ s1_addend_sign;
  assign addend_term = subtract ? ~(SUM_WIDTH + 1)'(s1_addend) : (SUM_WIDTH + 1)'(s1_addend);
  assign sum = ((SUM_WIDTH + 1)'(s1_partial_low) << PRODUCT_OFFSET) +
      ((SUM_WIDTH + 1)'(s1_partial_high) << (PRODUCT_OFFSET + HALF_WIDTH)) + addend_term +
      (SUM_WIDTH + 1)'(subtract);

  // stage 2
  logic [SUM_WIDTH:0] s2_sum;
  logic [EXPONENT_WIDTH-1:0] s2_exponent_base;
  logic s2_product_sign;
  logic s2_addend_sign;
  logic s2_invalid;
  logic s2_infinite;
  logic s2_inf_sign;

  always_ff @(posedge clk) begin
    s2_sum <= sum;
    s2_exponent_base <= s1_exponent_base;
    s2_product_sign <= s1_product_sign;
    s2_addend_sign <= s1_addend_sign;
    s2_invalid <= s1_invalid;
    s2_infinite <= s1_infinite;
    s2_inf_sign <= s1_inf_sign;
  end

  // magnitude
  logic negative;
  logic [SUM_WIDTH-1:0] magnitude;
  logic sum_sign;
  logic zero_sign;

  assign negative  = s2_sum[SUM_WIDTH];
  assign magnitude = negative ? SUM_WIDTH'(-s2_sum) : s2_sum[SUM_WIDTH-1:0];
  assign sum_sign  = negative ? s2_addend_sign : s2_product_sign;
  assign zero_sign = s2_product_sign & s2_addend_sign;

  // stages 3 to 5
  mk_fp_normalize #(
      .SUM_WIDTH(SUM_WIDTH),
      .EXPONENT_WIDTH(EXPONENT_WIDTH),
      .STAGES(3)
  ) u_normalize (
      .clk(clk),
      .magnitude(magnitude),
      .exponent_base(s2_exponent_base),
      .sign(sum_sign),
      .zero_sign(zero_sign),
      .invalid(s2_invalid),
      .infinite(s2_infinite),
      .inf_sign(s2_inf_sign),
      .result(result)
  );

endmodule
