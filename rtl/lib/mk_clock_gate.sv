module mk_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef MK_ASAP7

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );

`else

  logic enable_latched;

  // transparent while clk is low, so the enable is stable through the high phase
  always_latch begin
    if (!clk) enable_latched = enable || test_enable;
  end

  assign gated_clk = clk && enable_latched;

`endif

endmodule
