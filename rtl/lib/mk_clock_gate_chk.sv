module mk_clock_gate_chk (
    input logic clk,
    input logic gated_clk
);

  // The gate has no reset, and clk_before is known only once clk has changed, so this checker
  // alone keeps a flag set at time zero. $sampled(clk) cannot stand in for clk_before, because
  // the C++ testbench drives clk before it evaluates, so the sampled level is already the new one.
  logic armed;
  logic clk_before;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  always @(clk) clk_before <= clk;

  // immediate checks because the property is about the clocks themselves
  always @(posedge gated_clk) begin
    if (armed) rise_with_clk : assert (clk && !clk_before);
  end

  always @(negedge gated_clk) begin
    if (armed) fall_with_clk : assert (!clk && clk_before);
  end

endmodule

bind mk_clock_gate mk_clock_gate_chk u_mk_clock_gate_chk (
    .clk(clk),
    .gated_clk(gated_clk)
);
