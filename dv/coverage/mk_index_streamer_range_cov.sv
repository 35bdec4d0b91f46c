module mk_index_streamer_range_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] take,
    input logic [1:0] flagged,
    input logic finished,
    input bag_count_t remaining,
    input logic range_valid,
    input logic range_stop
);

  // an index of the current bag has gone before
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (finished) started <= 1'b0;
    else if (take != '0) started <= 1'b1;
  end

  // the flagged index has an index of its own bag before it and after it
  logic zero_middle;
  logic abort_middle;

  assign zero_middle = range_valid && !range_stop
      && (flagged == 2'b10 ? remaining > bag_count_t'(2) : started && remaining > bag_count_t'(1));
  assign abort_middle = range_valid && range_stop
      && (take == 2'd1 ? remaining > bag_count_t'(2) : started && remaining > bag_count_t'(1));

  c_range_zero_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) zero_middle);

  c_range_abort_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) abort_middle);

endmodule

bind mk_index_streamer_range mk_index_streamer_range_cov u_mk_index_streamer_range_cov (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .flagged(flagged),
    .finished(finished),
    .remaining(remaining),
    .range_valid(range_valid),
    .range_stop(range_stop)
);
