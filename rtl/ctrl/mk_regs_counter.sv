module mk_regs_counter #(
    parameter int unsigned INCREMENT_WIDTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [INCREMENT_WIDTH-1:0] increment,
    input  logic                       clear,
    output logic [               31:0] low,
    output logic [               31:0] high
);

  logic [31:0] high_base;
  logic        carry;
  logic [32:0] low_sum;

  assign low_sum = {1'b0, low} + 33'(increment);

  // the carry into the high word lands one cycle late to keep each add at 32 bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low       <= '0;
      high_base <= '0;
      carry     <= 1'b0;
    end else if (clear) begin
      low       <= '0;
      high_base <= '0;
      carry     <= 1'b0;
    end else begin
      low       <= low_sum[31:0];
      carry     <= low_sum[32];
      high_base <= high_base + 32'(carry);
    end
  end

  assign high = high_base + 32'(carry);

endmodule
