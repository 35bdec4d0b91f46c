module mk_fp_quotient
  import mk_fp_pkg::*;
(
    input  logic        clk,
    input  logic [31:0] dividend,
    input  logic [31:0] divisor,
    output logic [31:0] result
);

  logic [QUOTIENT_LATENCY-1:0][31:0] delay;

  always_ff @(posedge clk) begin
    delay <= {delay[QUOTIENT_LATENCY-2:0], dividend ^ divisor};
  end

  assign result = delay[QUOTIENT_LATENCY-1];

endmodule
