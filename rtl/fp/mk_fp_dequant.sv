module mk_fp_dequant
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [ 7:0] code,
    input  logic [31:0] scale,
    input  logic [31:0] bias,
    output logic [31:0] result
);

  // Same sum layout as mk_fp_fma with an 8 x 24 product. The subtraction runs both ways in
  // parallel so that the count of leading zeros fits in the second stage.
  localparam int CODE_WIDTH = 8;
  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int PRODUCT_WIDTH = CODE_WIDTH + SIG_WIDTH;
  localparam int PRODUCT_OFFSET = 3;
  localparam int ADDEND_TOP = PRODUCT_WIDTH + PRODUCT_OFFSET + 2;
  localparam int FIELD_WIDTH = ADDEND_TOP + SIG_WIDTH;
  localparam int SUM_WIDTH = FIELD_WIDTH + 1;
  localparam int SHIFT_WIDTH = $clog2(FIELD_WIDTH + 1);
  localparam int EXPONENT_WIDTH = FP32_EXP_WIDTH + 1;
  localparam int TRAILING_WIDTH = $clog2(SIG_WIDTH + 1);
  localparam int DISTANCE_WIDTH = EXPONENT_WIDTH + 1;

  // the bias shifts right from ADDEND_TOP by its exponent below the scale's plus EXPONENT_OFFSET
  localparam int EXPONENT_OFFSET = ADDEND_TOP - PRODUCT_OFFSET;

  // unpack and classify
  fp32_unpacked_t unpack_scale;
  fp32_unpacked_t unpack_bias;

  assign unpack_scale = fp32_unpack(scale);
  assign unpack_bias  = fp32_unpack(bias);

  logic product_sign;
  logic product_zero;
  logic product_inf;
  logic invalid;

  assign product_sign = unpack_scale.sign;
  assign product_zero = code == '0 || unpack_scale.significand == '0;
  assign product_inf = unpack_scale.is_inf & (code != '0);
  assign invalid = unpack_scale.is_nan | unpack_bias.is_nan | (unpack_scale.is_inf & (code == '0)) |
      (product_inf & unpack_bias.is_inf & (product_sign ^ unpack_bias.sign));

  // bias alignment
  logic signed [DISTANCE_WIDTH-1:0] distance;
  logic pinned;
  logic saturated;
  logic [SHIFT_WIDTH-1:0] align_shift;
  logic [EXPONENT_WIDTH-1:0] exponent_base;
  logic [FIELD_WIDTH-1:0] addend_field;
  logic [TRAILING_WIDTH-1:0] addend_trailing;
  logic signed [DISTANCE_WIDTH-1:0] sticky_margin;
  logic addend_sticky;

  assign distance = DISTANCE_WIDTH'(unpack_scale.exponent) -
      DISTANCE_WIDTH'(unpack_bias.exponent) + DISTANCE_WIDTH'(EXPONENT_OFFSET);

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

  assign exponent_base = pinned ? EXPONENT_WIDTH'(unpack_bias.exponent) :
      EXPONENT_WIDTH'(unpack_scale.exponent) + EXPONENT_WIDTH'(EXPONENT_OFFSET);

  // An addend bit below the field sets the sticky bit. That happens once the distance reaches
  // the trailing zeros plus FIELD_WIDTH - SIG_WIDTH, checked by a sum of its own to keep the test
  // off the end of the shift.
  mk_fp_lzc #(
      .WIDTH(SIG_WIDTH)
  ) u_trailing (
      .value({<<{unpack_bias.significand}}),
      .count(addend_trailing)
  );

  assign sticky_margin = DISTANCE_WIDTH'(unpack_scale.exponent) -
      DISTANCE_WIDTH'(unpack_bias.exponent) -
      DISTANCE_WIDTH'(FIELD_WIDTH - SIG_WIDTH - EXPONENT_OFFSET) - DISTANCE_WIDTH'(addend_trailing);
  assign addend_sticky = !product_zero && unpack_bias.significand != '0 &&
      !sticky_margin[DISTANCE_WIDTH-1];

  mk_fp_align #(
      .FIELD_WIDTH(FIELD_WIDTH)
  ) u_align (
      .significand(unpack_bias.significand),
      .shift(align_shift),
      .sticky(addend_sticky),
      .field(addend_field)
  );

  // stage 1
  logic [PRODUCT_WIDTH-1:0] s1_product;
  logic [FIELD_WIDTH-1:0] s1_addend;
  logic [EXPONENT_WIDTH-1:0] s1_exponent_base;
  logic s1_product_sign;
  logic s1_addend_sign;
  logic s1_invalid;
  logic s1_infinite;
  logic s1_inf_sign;

  always_ff @(posedge clk) begin
    s1_product <= PRODUCT_WIDTH'(code) * PRODUCT_WIDTH'(unpack_scale.significand);
    s1_addend <= addend_field;
    s1_exponent_base <= exponent_base;
    s1_product_sign <= product_sign;
    s1_addend_sign <= unpack_bias.sign;
    s1_invalid <= invalid;
    s1_infinite <= product_inf | unpack_bias.is_inf;
    s1_inf_sign <= product_inf ? product_sign : unpack_bias.sign;
  end

  // sum and magnitude
  logic subtract;
  logic [SUM_WIDTH-1:0] product_term;
  logic [SUM_WIDTH:0] sum;
  logic [SUM_WIDTH-1:0] reverse;
  logic negative;
  logic [SUM_WIDTH-1:0] magnitude;
  logic sum_sign;
  logic zero_sign;

  assign subtract = s1_product_sign ^ s1_addend_sign;
  assign product_term = SUM_WIDTH'(s1_product) << PRODUCT_OFFSET;
  assign sum = (SUM_WIDTH + 1)'(product_term) +
      (subtract ? ~(SUM_WIDTH + 1)'(s1_addend) : (SUM_WIDTH + 1)'(s1_addend)) +
      (SUM_WIDTH + 1)'(subtract);
  assign reverse = SUM_WIDTH'(s1_addend) - product_term;
  assign negative = sum[SUM_WIDTH];
  assign magnitude = negative ? reverse : sum[SUM_WIDTH-1:0];
  assign sum_sign = negative ? s1_addend_sign : s1_product_sign;
  assign zero_sign = s1_product_sign & s1_addend_sign;

  // stages 2 and 3
  mk_fp_normalize #(
      .SUM_WIDTH(SUM_WIDTH),
      .EXPONENT_WIDTH(EXPONENT_WIDTH),
      .STAGES(2)
  ) u_normalize (
      .clk(clk),
      .magnitude(magnitude),
      .exponent_base(s1_exponent_base),
      .sign(sum_sign),
      .zero_sign(zero_sign),
      .invalid(s1_invalid),
      .infinite(s1_infinite),
      .inf_sign(s1_inf_sign),
      .result(result)
  );

endmodule
