module mk_fp_sqrt_step #(
    parameter int ROOT_WIDTH = 26,
    parameter int STEP = 0,
    localparam int REMAINDER_WIDTH = ROOT_WIDTH + 1,
    localparam int TRIPLE_WIDTH = ROOT_WIDTH + 2
) (
    // Before digit STEP the root has 2 * STEP bits, so the bits above the widths used below are
    // zero and are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [REMAINDER_WIDTH-1:0] remainder,
    input logic [ROOT_WIDTH-1:0] root,
    input logic [TRIPLE_WIDTH-1:0] root_triple,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] radicand,
    output logic [REMAINDER_WIDTH-1:0] next_remainder,
    output logic [ROOT_WIDTH-1:0] next_root,
    output logic [TRIPLE_WIDTH-1:0] next_triple
);

  // Restoring radix 4. With root q, the digit d costs 8qd + d^2, and the three costs are compared
  // at once. root_triple holds 3q + 1, so 24q + 9 needs no adder on the compare path. The widths
  // follow from q < 4^STEP and a remainder of at most 2q.
  localparam int ROOT_USED = 2 * STEP + 1;
  localparam int REMAINDER_USED = 2 * STEP + 1;
  localparam int TRIPLE_USED = 2 * STEP + 2;
  localparam int SHIFTED_WIDTH = REMAINDER_USED + 4;
  localparam int TRIAL_WIDTH = SHIFTED_WIDTH + 1;
  localparam int NEXT_USED = REMAINDER_USED + 2;

  logic [SHIFTED_WIDTH-1:0] shifted;

  // The kept difference is at most twice the new root, so its bits above NEXT_USED are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TRIAL_WIDTH-1:0] less_one;
  logic [  TRIAL_WIDTH-1:0] less_two;
  logic [  TRIAL_WIDTH-1:0] less_three;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = {remainder[REMAINDER_USED-1:0], radicand};
  assign less_one = TRIAL_WIDTH'(shifted) - TRIAL_WIDTH'({root[ROOT_USED-1:0], 3'b001});
  assign less_two = TRIAL_WIDTH'(shifted) - TRIAL_WIDTH'({root[ROOT_USED-1:0], 4'b0100});
  assign less_three = TRIAL_WIDTH'(shifted) - TRIAL_WIDTH'({root_triple[TRIPLE_USED-1:0], 3'b001});

  // next 3q + 1 for each digit
  logic [TRIPLE_USED-1:0] triple_less;
  logic [TRIPLE_USED-1:0] triple_more;

  assign triple_less = root_triple[TRIPLE_USED-1:0] - 1'b1;
  assign triple_more = root_triple[TRIPLE_USED-1:0] + 1'b1;

  always_comb begin
    if (!less_three[TRIAL_WIDTH-1]) begin
      next_remainder = REMAINDER_WIDTH'(less_three[NEXT_USED-1:0]);
      next_root = ROOT_WIDTH'({root[ROOT_USED-1:0], 2'd3});
      next_triple = TRIPLE_WIDTH'({triple_more, 2'b10});
    end else if (!less_two[TRIAL_WIDTH-1]) begin
      next_remainder = REMAINDER_WIDTH'(less_two[NEXT_USED-1:0]);
      next_root = ROOT_WIDTH'({root[ROOT_USED-1:0], 2'd2});
      next_triple = TRIPLE_WIDTH'({root_triple[TRIPLE_USED-1:0], 2'b11});
    end else if (!less_one[TRIAL_WIDTH-1]) begin
      next_remainder = REMAINDER_WIDTH'(less_one[NEXT_USED-1:0]);
      next_root = ROOT_WIDTH'({root[ROOT_USED-1:0], 2'd1});
      next_triple = TRIPLE_WIDTH'({root_triple[TRIPLE_USED-1:0], 2'b00});
    end else begin
      next_remainder = REMAINDER_WIDTH'(shifted[NEXT_USED-1:0]);
      next_root = ROOT_WIDTH'({root[ROOT_USED-1:0], 2'd0});
      next_triple = TRIPLE_WIDTH'({triple_less, 2'b01});
    end
  end

endmodule
