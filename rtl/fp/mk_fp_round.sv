module mk_fp_round #(
    parameter int EXP_WIDTH = 8,
    parameter int MAN_WIDTH = 23,
    parameter int EXPONENT_WIDTH = 9,
    localparam int WIDTH = 1 + EXP_WIDTH + MAN_WIDTH
) (
    input  logic                      sign,
    input  logic [EXPONENT_WIDTH-1:0] exponent,
    input  logic [       MAN_WIDTH:0] significand,
    input  logic                      guard,
    input  logic                      sticky,
    output logic [         WIDTH-1:0] result
);

  localparam int SUM_WIDTH = EXPONENT_WIDTH + MAN_WIDTH;
  localparam logic [EXPONENT_WIDTH-1:0] EXPONENT_MAX = EXPONENT_WIDTH'((1 << EXP_WIDTH) - 1);
  localparam logic [EXPONENT_WIDTH-1:0] EXPONENT_MAX_LESS_ONE = EXPONENT_WIDTH'((1 << EXP_WIDTH) - 2);

  logic round_up;
  logic [WIDTH-2:0] sum;
  logic overflow;

  // The hidden bit carries into the exponent, so exponent is one below the biased value and must
  // be zero whenever the hidden bit is clear.
  assign round_up = guard & (sticky | significand[0]);
  assign sum = (WIDTH - 1)'({exponent, {MAN_WIDTH{1'b0}}} + SUM_WIDTH'(significand) +
                            SUM_WIDTH'(round_up));

  // A rounding carry out of the top binade already gives the infinity pattern, so overflow is
  // decided from the inputs beside the adder.
  assign overflow = exponent >= EXPONENT_MAX ||
      (exponent == EXPONENT_MAX_LESS_ONE && significand[MAN_WIDTH]);

  assign result = overflow ? {sign, {EXP_WIDTH{1'b1}}, {MAN_WIDTH{1'b0}}} : {sign, sum};

endmodule
