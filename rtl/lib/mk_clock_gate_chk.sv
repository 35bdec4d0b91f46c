module mk_clock_gate_chk (
    input logic clk,
    input logic gated_clk
);

  // Immediate checks because the property is about the clocks themselves. $sampled gives each
  // level from before this time step. A fall is checked only from a level held before it, so the
  // settling of the initial values is no edge and no flag set at time zero is needed.
  always @(posedge gated_clk) begin
    rise_with_clk : assert (clk && !$sampled(clk));
  end

  always @(gated_clk) begin
    if (!gated_clk && $sampled(gated_clk)) fall_with_clk : assert (!clk && $sampled(clk));
  end

endmodule

bind mk_clock_gate mk_clock_gate_chk u_mk_clock_gate_chk (
    .clk(clk),
    .gated_clk(gated_clk)
);
