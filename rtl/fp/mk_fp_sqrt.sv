module mk_fp_sqrt
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] operand,
    output logic [31:0] result
);

  logic [SQRT_LATENCY-1:0][31:0] delay;

  always_ff @(posedge clk) begin
    delay <= {delay[SQRT_LATENCY-2:0], operand};
  end

  assign result = delay[SQRT_LATENCY-1];

endmodule
