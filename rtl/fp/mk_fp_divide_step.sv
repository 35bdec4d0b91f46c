module mk_fp_divide_step #(
    parameter int WIDTH = 25
) (
    input  logic [WIDTH-1:0] remainder,
    input  logic [WIDTH-1:0] divisor,
    input  logic [WIDTH+1:0] divisor_triple,
    output logic [      1:0] digit,
    output logic [WIDTH-1:0] next_remainder
);

  // restoring radix 4, the three multiples compared at once
  logic [WIDTH+2:0] shifted;

  // The kept difference is below the divisor, so its bits above WIDTH are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH+2:0] less_one;
  logic [WIDTH+2:0] less_two;
  logic [WIDTH+2:0] less_three;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted = {1'b0, remainder, 2'b00};
  assign less_one = shifted - (WIDTH + 3)'(divisor);
  assign less_two = shifted - (WIDTH + 3)'({divisor, 1'b0});
  assign less_three = shifted - (WIDTH + 3)'(divisor_triple);

  always_comb begin
    if (!less_three[WIDTH+2]) begin
      digit = 2'd3;
      next_remainder = less_three[WIDTH-1:0];
    end else if (!less_two[WIDTH+2]) begin
      digit = 2'd2;
      next_remainder = less_two[WIDTH-1:0];
    end else if (!less_one[WIDTH+2]) begin
      digit = 2'd1;
      next_remainder = less_one[WIDTH-1:0];
    end else begin
      digit = 2'd0;
      next_remainder = shifted[WIDTH-1:0];
    end
  end

endmodule
