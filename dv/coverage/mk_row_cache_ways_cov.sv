module mk_row_cache_ways_cov #(
    parameter int unsigned WAYS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state,
    input logic [WAYS-1:0] pending_ways,
    input logic [WAYS-1:0] retiring
);

  localparam logic [1:0] STATE_WAIT_FILLS = 2'd1;

  c_way_off_with_fill_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == STATE_WAIT_FILLS && (pending_ways & retiring) != '0);

endmodule

bind mk_row_cache_ways mk_row_cache_ways_cov #(
    .WAYS(WAYS)
) u_mk_row_cache_ways_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .pending_ways(pending_ways),
    .retiring(retiring)
);
