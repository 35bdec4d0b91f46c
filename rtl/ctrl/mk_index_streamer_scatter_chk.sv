module mk_index_streamer_scatter_chk #(
    parameter int unsigned BAG_DEPTH = 16,
    parameter int unsigned RECORD_DEPTH = 4,
    parameter int unsigned DIVIDE_LATENCY = 15
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 loaded,
    input logic                                                 ended,
    input logic                                                 job_done,
    input logic [  $clog2(BAG_DEPTH):0]                         bag_used,
    input logic                                                 bag_pop,
    input logic                                                 bag_push,
    input logic [        BAG_DEPTH-1:0]                         bag_ready,
    input logic [$clog2(BAG_DEPTH)-1:0]                         bag_read,
    input logic [     DIVIDE_LATENCY:0]                         divide_valid,
    input logic [$clog2(BAG_DEPTH)-1:0]                         divided_entry,
    input logic                                                 count_pop,
    input logic                                                 count_valid,
    input logic                                                 stage_load,
    input logic                                                 stage_free,
    input logic                                                 stage_consume,
    input logic                                                 stage_bag_end,
    input logic [                  1:0]                         seen,
    input logic [                  1:0][                   1:0] incoming,
    input logic [                  1:0][$clog2(RECORD_DEPTH):0] queue_used,
    input logic [                  1:0][                   1:0] queue_pop,
    input logic [                  1:0]                         first_popped,
    input logic [                  1:0][                   2:0] headers_ahead,
    input logic [                  1:0]                         header_accept
);

  // bag queue and divider
  bag_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(bag_used) <= BAG_DEPTH && (!bag_push || bag_pop || 32'(bag_used) < BAG_DEPTH));

  bag_leaves_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      bag_pop |-> bag_used != '0 && bag_ready[bag_read]);

  reciprocal_for_waiting_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      divide_valid[DIVIDE_LATENCY] |-> !bag_ready[divided_entry]);

  job_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> loaded && ended && !bag_push);

  // index intake
  counts_available :
  assert property (@(posedge clk) disable iff (!rst_n) count_pop |-> count_valid);

  group_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) stage_load |-> stage_free);

  for (genvar port = 0; port < 2; port++) begin : g_port
    port_queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_used[port]) <= RECORD_DEPTH && 32'(queue_pop[port]) <= 32'(queue_used[port]));

    // a bag that ends without a new record for a port marks the record held there
    held_record_at_bag_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_consume && stage_bag_end && seen[port] && incoming[port] == '0 |->
        queue_used[port] != '0);

    header_before_first_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_popped[port] |-> headers_ahead[port] != '0 || header_accept[port]);

    headers_ahead_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(headers_ahead[port]) <= RECORD_DEPTH + 1);
  end

endmodule

bind mk_index_streamer_scatter mk_index_streamer_scatter_chk #(
    .BAG_DEPTH(BAG_DEPTH),
    .RECORD_DEPTH(RECORD_DEPTH),
    .DIVIDE_LATENCY(mk_fp_pkg::DIVIDE_LATENCY)
) u_mk_index_streamer_scatter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .loaded(loaded),
    .ended(ended),
    .job_done(job_done),
    .bag_used(bag_used),
    .bag_pop(bag_pop),
    .bag_push(bag_push),
    .bag_ready(bag_ready),
    .bag_read(bag_read),
    .divide_valid(divide_valid),
    .divided_entry(divide_entry[mk_fp_pkg::DIVIDE_LATENCY]),
    .count_pop(count_pop),
    .count_valid(count_valid),
    .stage_load(stage_load),
    .stage_free(stage_free),
    .stage_consume(stage_consume),
    .stage_bag_end(stage_q.bag_end),
    .seen(seen),
    .incoming(incoming),
    .queue_used(queue_used),
    .queue_pop(queue_pop),
    .first_popped({g_port[1].first_popped, g_port[0].first_popped}),
    .headers_ahead(headers_ahead),
    .header_accept(header_accept)
);
