module mk_regs_cov #(
    parameter int unsigned COUNTERS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic log_overflow,
    input logic [COUNTERS-1:0][31:0] count_low,
    input logic [COUNTERS-1:0][31:0] count_high,
    input logic apb_hold
);

  logic [COUNTERS-1:0] counted;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counted
    assign counted[counter] = (count_low[counter] | count_high[counter]) != '0;
  end

  c_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) !log_overflow ##1 log_overflow);

  // the last counter counts rows written, which only scatter-add jobs do
  c_counters_above_zero_at_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      !apb_hold ##1 apb_hold && counted[COUNTERS-2:0] == '1);

  c_rows_written_above_zero_at_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      !apb_hold ##1 apb_hold && counted[COUNTERS-1]);

endmodule

bind mk_regs mk_regs_cov #(
    .COUNTERS(COUNTERS)
) u_mk_regs_cov (
    .clk(clk),
    .rst_n(rst_n),
    .log_overflow(log_overflow),
    .count_low(count_low),
    .count_high(count_high),
    .apb_hold(apb_hold)
);
