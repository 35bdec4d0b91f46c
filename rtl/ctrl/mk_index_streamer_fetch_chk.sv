module mk_index_streamer_fetch_chk #(
    parameter int unsigned BURSTS = 16,
    parameter int unsigned CREDIT_WIDTH = 9,
    localparam int unsigned BURST_POINTER_WIDTH = $clog2(BURSTS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         request_valid,
    input logic                         request_ready,
    input logic [                  7:0] request_length,
    input logic [     CREDIT_WIDTH-1:0] credits,
    input logic                         push,
    input logic                         pop,
    input logic [BURST_POINTER_WIDTH:0] burst_count,
    input logic                         beat_valid,
    input logic                         beat_last,
    input logic [                  3:0] beat_index,
    input logic [                  3:0] head_last_beat,
    input logic [                  2:0] beat_first,
    input logic [                  3:0] beat_end,
    input logic                         job_done,
    input logic                         job_valid
);

  request_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> request_length <= 8'd15 && 32'(request_length) < 32'(credits));

  bursts_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(burst_count) < BURSTS || pop);

  beat_of_known_burst :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> burst_count != '0);

  last_beat_where_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_last == (beat_index == head_last_beat));

  beat_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> {1'b0, beat_first} < beat_end && beat_end <= 4'd8);

  done_with_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> job_valid);

  request_with_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> job_valid);

  granted_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_ready && request_valid |-> !job_done);

endmodule

bind mk_index_streamer_fetch mk_index_streamer_fetch_chk #(
    .BURSTS(BURSTS),
    .CREDIT_WIDTH(CREDIT_WIDTH)
) u_mk_index_streamer_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .request_length(request_length),
    .credits(credits),
    .push(push),
    .pop(pop),
    .burst_count(burst_count),
    .beat_valid(beat_valid),
    .beat_last(beat_last),
    .beat_index(beat_index),
    .head_last_beat(head.last_beat),
    .beat_first(beat_first),
    .beat_end(beat_end),
    .job_done(job_done),
    .job_valid(job_valid)
);
