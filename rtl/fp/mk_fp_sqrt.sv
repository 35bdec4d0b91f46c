module mk_fp_sqrt
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] operand,
    output logic [31:0] result
);

  // The significand is normalized and, for an odd exponent, doubled, so the radicand lies in
  // [1, 4) and the 26-bit root of STEPS radix-4 digits holds the 24-bit significand, the guard bit
  // and one more bit for the sticky.
  localparam int SIG_WIDTH = FP32_SIG_WIDTH;
  localparam int STEPS = 13;
  localparam int ROOT_WIDTH = 2 * STEPS;
  localparam int REMAINDER_WIDTH = ROOT_WIDTH + 1;
  localparam int TRIPLE_WIDTH = ROOT_WIDTH + 2;
  localparam int RADICAND_WIDTH = SIG_WIDTH + 4;
  localparam int SHIFT_WIDTH = $clog2(SIG_WIDTH + 1);
  localparam int EXPONENT_WIDTH = FP32_EXP_WIDTH + 2;

  typedef struct packed {
    logic [REMAINDER_WIDTH-1:0] remainder;
    logic [ROOT_WIDTH-1:0] root;
    logic [TRIPLE_WIDTH-1:0] triple;
    logic [RADICAND_WIDTH-1:0] radicand;
    logic [FP32_EXP_WIDTH-1:0] exponent;
    logic sign;
    logic is_nan;
    logic is_inf;
    logic is_zero;
  } stage_t;

  // normalize
  fp32_unpacked_t unpacked;
  logic [SHIFT_WIDTH-1:0] shift;
  logic [SIG_WIDTH-1:0] normalized;
  logic signed [EXPONENT_WIDTH-1:0] exponent;
  logic [EXPONENT_WIDTH-1:0] halved;

  assign unpacked = fp32_unpack(operand);

  mk_fp_lzc #(
      .WIDTH(SIG_WIDTH)
  ) u_lzc (
      .value(unpacked.significand),
      .count(shift)
  );

  assign normalized = unpacked.significand << shift;
  assign exponent = EXPONENT_WIDTH'(unpacked.exponent) - EXPONENT_WIDTH'(shift);

  // The root's biased exponent is floor((exponent + bias) / 2). The sum is never negative, and an
  // even biased exponent means an odd unbiased one.
  assign halved = EXPONENT_WIDTH'(exponent + EXPONENT_WIDTH'(FP32_BIAS)) >> 1;

  // stage 0
  stage_t first;

  always_ff @(posedge clk) begin
    first.remainder <= '0;
    first.root <= '0;
    first.triple <= TRIPLE_WIDTH'(1);
    if (exponent[0]) begin
      first.radicand <= {1'b0, normalized, 3'b000};
    end else begin
      first.radicand <= {normalized, 4'b0000};
    end
    first.exponent <= FP32_EXP_WIDTH'(halved - 1'b1);
    first.sign <= unpacked.sign;
    first.is_nan <= unpacked.is_nan;
    first.is_inf <= unpacked.is_inf;
    first.is_zero <= unpacked.significand == '0;
  end

  // root digits, one stage each
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    stage_t current;
    stage_t advanced;
    stage_t next;

    if (step == 0) begin : g_first
      assign current = first;
    end else begin : g_chain
      assign current = g_step[step-1].next;
    end

    mk_fp_sqrt_step #(
        .ROOT_WIDTH(ROOT_WIDTH),
        .STEP(step)
    ) u_step (
        .remainder(current.remainder),
        .root(current.root),
        .root_triple(current.triple),
        .radicand(current.radicand[RADICAND_WIDTH-1-:4]),
        .next_remainder(advanced.remainder),
        .next_root(advanced.root),
        .next_triple(advanced.triple)
    );

    assign advanced.radicand = current.radicand << 4;
    assign advanced.exponent = current.exponent;
    assign advanced.sign = current.sign;
    assign advanced.is_nan = current.is_nan;
    assign advanced.is_inf = current.is_inf;
    assign advanced.is_zero = current.is_zero;

    always_ff @(posedge clk) begin
      next <= advanced;
    end
  end

  // round, where the root is never subnormal and never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] rounded;

  assign last = g_step[STEPS-1].next;

  mk_fp_round #(
      .EXP_WIDTH(FP32_EXP_WIDTH),
      .MAN_WIDTH(FP32_MAN_WIDTH),
      .EXPONENT_WIDTH(FP32_EXP_WIDTH)
  ) u_round (
      .sign(1'b0),
      .exponent(last.exponent),
      .significand(last.root[ROOT_WIDTH-1-:SIG_WIDTH]),
      .guard(last.root[ROOT_WIDTH-1-SIG_WIDTH]),
      .sticky(last.root[0] | (last.remainder != '0)),
      .result(rounded)
  );

  // stage STEPS + 1
  always_ff @(posedge clk) begin
    if (last.is_nan || (last.sign && !last.is_zero)) begin
      result <= FP32_CANONICAL_NAN;
    end else if (last.is_zero) begin
      result <= {last.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else if (last.is_inf) begin
      result <= {1'b0, FP32_EXP_MAX, {FP32_MAN_WIDTH{1'b0}}};
    end else begin
      result <= rounded;
    end
  end

endmodule
