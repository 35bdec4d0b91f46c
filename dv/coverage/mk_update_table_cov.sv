module mk_update_table_cov
  import mk_pkg::*;
#(
    parameter int unsigned DESTINATION_COUNT = DESTINATIONS,
    parameter int unsigned LIMIT_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // action stage decisions
    input logic act,
    input logic live,
    input logic marker,
    input logic aborted,
    input logic need_gradient,
    input logic gradient_room,
    input logic joining,
    input logic same,
    input logic waits,
    input logic free_any,
    input logic victim_any,
    input logic idle_any,
    input logic queue_full,
    input logic closing_free_any,
    input logic join_push,
    input logic open_push,
    input logic close_push,
    input logic drop,
    input logic drop_all,
    input logic finish,
    input logic leave,

    // table state
    input logic [LIMIT_WIDTH-1:0] limit,
    input logic [DESTINATION_COUNT-1:0] destination_valid,
    input logic [DESTINATION_COUNT-1:0] destination_idle,
    input destination_t victim_index,
    input destination_t idle_index,
    input logic compare_valid,
    input logic compare_marker,
    input address_t compare_address,
    input address_t close_address
);

  logic demand;
  logic waited;
  logic several_idle;

  assign demand = live && !need_gradient && !joining && !waits && !free_any;
  assign several_idle = $countones(destination_idle) > 1;

  // an occurrence that waited on a closing row, until it leaves the action stage
  always_ff @(posedge clk) begin
    if (!rst_n) waited <= 1'b0;
    else if (leave) waited <= 1'b0;
    else if (live && !need_gradient && waits) waited <= 1'b1;
  end

  // occurrences
  c_join_open_destination :
  cover property (@(posedge clk) disable iff (!rst_n) join_push && !same);

  c_join_row_in_action_stage :
  cover property (@(posedge clk) disable iff (!rst_n) join_push && same);

  c_open_destination :
  cover property (@(posedge clk) disable iff (!rst_n) open_push);

  c_wait_on_closing_row :
  cover property (@(posedge clk) disable iff (!rst_n) live && !need_gradient && waits);

  c_open_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) open_push && waited);

  // closes
  c_close_table_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_push && !marker && 32'(limit) == DESTINATION_COUNT);

  c_close_accumulator_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_push && !marker && 32'(limit) < DESTINATION_COUNT);

  c_close_end_of_stream :
  cover property (@(posedge clk) disable iff (!rst_n) close_push && marker);

  c_close_oldest_of_several :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_push && !marker && several_idle && victim_index != idle_index);

  c_close_meets_compare :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_push && compare_valid && !compare_marker && compare_address == close_address);

  c_demand_without_idle_destination :
  cover property (@(posedge clk) disable iff (!rst_n) demand && !victim_any);

  // queues
  c_request_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) live && queue_full);

  c_gradient_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) live && need_gradient && !gradient_room);

  c_closing_rows_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      !closing_free_any && (act && marker && !aborted && idle_any || demand && victim_any));

  // abort
  c_occurrence_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

  c_destinations_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop_all && destination_valid != '0);

  c_end_of_stream_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) finish && aborted);

endmodule

bind mk_update_table mk_update_table_cov #(
    .DESTINATION_COUNT(DESTINATION_COUNT),
    .LIMIT_WIDTH(LIMIT_WIDTH)
) u_mk_update_table_cov (
    .clk(clk),
    .rst_n(rst_n),
    .act(act),
    .live(live),
    .marker(action_row.marker),
    .aborted(action_aborted),
    .need_gradient(need_gradient),
    .gradient_room(gradient_room),
    .joining(joining),
    .same(action_same),
    .waits(waits),
    .free_any(free_any),
    .victim_any(victim_any),
    .idle_any(idle_any),
    .queue_full(queue_full),
    .closing_free_any(closing_free_any),
    .join_push(join_push),
    .open_push(open_push),
    .close_push(close_push),
    .drop(drop),
    .drop_all(drop_all),
    .finish(finish),
    .leave(action_leave),
    .limit(limit),
    .destination_valid(destination_valid),
    .destination_idle(destination_idle),
    .victim_index(victim_index),
    .idle_index(idle_index),
    .compare_valid(compare_valid),
    .compare_marker(compare_row.marker),
    .compare_address(compare_row.address),
    .close_address(destination_address[close_destination])
);
