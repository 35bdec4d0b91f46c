module mk_index_streamer_scatter_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic range_valid,
    input logic range_stop,
    input logic [1:0] index_flag,
    input logic [1:0] take,
    input logic finished,
    input bag_count_t remaining,
    input logic stop_taken,
    input logic stage_valid,
    input logic [1:0] stage_lanes,
    input logic [1:0] stage_ports,
    input logic stage_consume,
    input logic reciprocal_valid
);

  // an index of the current bag has gone before
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (finished) started <= 1'b0;
    else if (take != '0) started <= 1'b1;
  end

  // the flagged index has an index of its own bag before it and after it
  logic lane0_flagged;
  logic lane1_flagged;
  logic zero_middle;
  logic abort_middle;

  assign lane0_flagged = index_flag[0] && take != '0;
  assign lane1_flagged = index_flag[1] && take == 2'd2;
  assign zero_middle = range_valid && !range_stop &&
      (started || lane1_flagged && !lane0_flagged) &&
      (remaining > bag_count_t'(take) || lane0_flagged && take == 2'd2);
  assign abort_middle = range_valid && range_stop &&
      (started || take == 2'd1) && remaining > bag_count_t'(take) + bag_count_t'(1);

  // out-of-range indices
  c_range_zero :
  cover property (@(posedge clk) disable iff (!rst_n) range_valid && !range_stop);

  c_range_abort :
  cover property (@(posedge clk) disable iff (!rst_n) range_valid && range_stop);

  c_range_zero_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) zero_middle);

  c_range_abort_mid_bag :
  cover property (@(posedge clk) disable iff (!rst_n) abort_middle);

  // bags
  c_stop_ends_stream :
  cover property (@(posedge clk) disable iff (!rst_n) stop_taken);

  c_pair_to_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_lanes == 2'b11 && stage_ports[0] != stage_ports[1]);

  c_record_queues_full :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid && !stage_consume);

  c_mean_reciprocal :
  cover property (@(posedge clk) disable iff (!rst_n) reciprocal_valid);

endmodule

bind mk_index_streamer_scatter mk_index_streamer_scatter_cov u_mk_index_streamer_scatter_cov (
    .clk(clk),
    .rst_n(rst_n),
    .range_valid(range_valid),
    .range_stop(range_stop),
    .index_flag(index_flag),
    .take(take),
    .finished(finished),
    .remaining(remaining),
    .stop_taken(current_valid && stage_free && !current.stream_end && stop[job_slot]),
    .stage_valid(stage_valid),
    .stage_lanes(stage_q.valid),
    .stage_ports(stage_q.port),
    .stage_consume(stage_consume),
    .reciprocal_valid(divide_valid[mk_fp_pkg::DIVIDE_LATENCY])
);
