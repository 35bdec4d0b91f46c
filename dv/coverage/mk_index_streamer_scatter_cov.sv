module mk_index_streamer_scatter_cov
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic range_valid,
    input logic range_stop,
    input logic stop_taken,
    input logic stage_valid,
    input logic [1:0] stage_lanes,
    input logic [1:0] stage_ports,
    input logic stage_consume,
    input logic reciprocal_valid
);

  // out-of-range indices
  c_range_zero :
  cover property (@(posedge clk) disable iff (!rst_n) range_valid && !range_stop);

  c_range_abort :
  cover property (@(posedge clk) disable iff (!rst_n) range_valid && range_stop);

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
    .stop_taken(current_valid && stage_free && !current.stream_end && stop[job_slot]),
    .stage_valid(stage_valid),
    .stage_lanes(stage_q.valid),
    .stage_ports(stage_q.port),
    .stage_consume(stage_consume),
    .reciprocal_valid(divide_valid[mk_fp_pkg::DIVIDE_LATENCY])
);
