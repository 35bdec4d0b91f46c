module mk_index_streamer_adagrad_chk
  import mk_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 8,
    parameter int unsigned RECORD_DEPTH = 4
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             loaded,
    input logic                                                             ended,
    input logic                                                             job_done,
    input logic                                                             group_load,
    input logic                                                             group_free,
    input logic                                                             end_taken,
    input logic          [$clog2(FIFO_DEPTH+1)-1:0]                         reserved,
    input logic          [    $clog2(FIFO_DEPTH):0]                         fifo_count,
    input logic                                                             fifo_pop,
    input logic                                                             head_stream_end,
    input logic                                                             held_valid,
    input logic                                                             held_terminate,
    input logic                                                             held_out_of_range,
    input logic                                                             lanes_done,
    input logic          [                     1:0]                         release_valid,
    input logic          [                     1:0][$clog2(RECORD_DEPTH):0] queue_used,
    input logic          [                     1:0][                   1:0] queue_pop,
    input logic          [                     1:0]                         first_popped,
    input logic          [                     1:0][                   2:0] headers_ahead,
    input logic          [                     1:0]                         header_accept,
    input logic          [                     1:0]                         header_valid,
    input logic          [                     1:0]                         header_ready,
    input bag_header_t   [                     1:0]                         header,
    input logic          [                     1:0][                   1:0] record_valid,
    input logic          [                     1:0]                         record_ready,
    input index_record_t [                     1:0][                   1:0] record
);

  // group pipeline and fifo
  group_space_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) group_load |-> group_free);

  fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) <= 32'(reserved) && 32'(reserved) <= FIFO_DEPTH);

  fifo_pop_of_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0);

  one_end_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) end_taken |-> loaded && !ended);

  job_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done |-> loaded && ended && head_stream_end && fifo_pop && !held_valid);

  // look-ahead
  held_position_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid |-> !held_terminate && !held_out_of_range);

  lanes_done_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_done |-> fifo_count != '0
      && head_stream_end);

  releases_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid != 2'b10);

  for (genvar port = 0; port < 2; port++) begin : g_port
    port_queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_used[port]) <= RECORD_DEPTH && 32'(queue_pop[port]) <= 32'(queue_used[port]));

    header_before_terminate :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_popped[port] |-> headers_ahead[port] != '0 || header_accept[port]);

    headers_ahead_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) headers_ahead[port] <= 3'd1);

    // the only header is the end-of-stream marker
    header_is_stream_end :
    assert property (@(posedge clk) disable iff (!rst_n) header_valid[port]
        |-> header[port].stream_end);

    header_stable :
    assert property (@(posedge clk) disable iff (!rst_n) header_valid[port] && !header_ready[port]
        |=> header_valid[port] && $stable(
        header[port]
    ));

    records_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_valid[port] != 2'b00 && !record_ready[port] |=> $stable(
        record_valid[port]
    ) && $stable(
        record[port][0]
    ) && $stable(
        record[port][1]
    ));

    lane_one_with_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n) record_valid[port] != 2'b10);

    // every position goes to the port of its row, and the end-of-stream record goes alone
    record_on_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_valid[port][0] && !record[port][0].terminate
        |-> row_port(
        INDEX_WIDTH'(record[port][0].row)
    ) == 1'(port) && !record[port][0].out_of_range);

    second_record_on_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_valid[port][1] |-> !record[port][1].terminate && !record[port][0].last
        && row_port(
        INDEX_WIDTH'(record[port][1].row)
    ) == 1'(port) && !record[port][1].out_of_range);
  end

endmodule

bind mk_index_streamer_adagrad mk_index_streamer_adagrad_chk #(
    .FIFO_DEPTH  (FIFO_DEPTH),
    .RECORD_DEPTH(RECORD_DEPTH)
) u_mk_index_streamer_adagrad_chk (
    .clk(clk),
    .rst_n(rst_n),
    .loaded(loaded),
    .ended(ended),
    .job_done(job_done),
    .group_load(group_load),
    .group_free(group_free),
    .end_taken(end_taken),
    .reserved(reserved),
    .fifo_count(fifo_count),
    .fifo_pop(fifo_pop),
    .head_stream_end(head.group.stream_end),
    .held_valid(held_valid),
    .held_terminate(held.terminate),
    .held_out_of_range(held.out_of_range),
    .lanes_done(lanes_done),
    .release_valid(release_valid),
    .queue_used(queue_used),
    .queue_pop(queue_pop),
    .first_popped({g_port[1].first_popped, g_port[0].first_popped}),
    .headers_ahead(headers_ahead),
    .header_accept(header_accept),
    .header_valid(header_valid_q),
    .header_ready(header_ready),
    .header({header_q[1], header_q[0]}),
    .record_valid(record_valid_q),
    .record_ready(record_ready),
    .record({record_q[1][1], record_q[1][0], record_q[0][1], record_q[0][0]})
);
