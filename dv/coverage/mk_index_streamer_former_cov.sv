module mk_index_streamer_former_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic range_valid,
    input logic range_stop,
    input logic [1:0] load,
    input logic lane0_flagged,
    input logic lane1_flagged,
    input logic [1:0] take,
    input logic finished,
    input bag_count_t remaining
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
      && (lane1_flagged && !lane0_flagged ? remaining > bag_count_t'(2)
                                          : started && remaining > bag_count_t'(1));
  assign abort_middle = range_valid && range_stop
      && (load == 2'b11 ? remaining > bag_count_t'(2) : started && remaining > bag_count_t'(1));

  c_range_zero_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) zero_middle);

  c_range_abort_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) abort_middle);

endmodule

bind mk_index_streamer_former mk_index_streamer_former_cov u_mk_index_streamer_former_cov (
    .clk(clk),
    .rst_n(rst_n),
    .range_valid(range_valid),
    .range_stop(range_stop),
    .load(load),
    .lane0_flagged(lane0.out_of_range),
    .lane1_flagged(lane1.out_of_range),
    .take(take),
    .finished(finished),
    .remaining(current.remaining)
);
