module mk_index_streamer_range_chk
  import mk_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = BAG_COUNT_WIDTH
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              bag_valid,
    input logic      [COUNT_WIDTH-1:0]       remaining,
    input logic                              weighted,
    input logic                              range_abort,
    input logic                              stop,
    input logic                              output_free,
    input logic      [            1:0]       index_count,
    input logic      [            1:0][63:0] index_entry,
    input logic      [            1:0]       index_flag,
    input logic      [            1:0]       extra_flag,
    input logic      [            1:0][63:0] extra_detail,
    input logic      [            1:0]       weight_count,
    input logic      [            1:0]       take,
    input logic      [            1:0]       weight_pop,
    input logic      [            1:0]       flagged,
    input logic                              finished,
    input logic      [  JOB_SLOTS-1:0][ 1:0] rows_flagged,
    input logic                              log_free,
    input logic                              range_valid,
    input logic                              range_stop,
    input logic      [           63:0]       range_index,
    input log_code_e                         range_code
);

  logic active;
  logic [1:0] taken_flags;
  int unsigned flagged_total;

  assign active = bag_valid && output_free;
  assign taken_flags = (index_flag | extra_flag) & {take == 2'd2, take != '0};

  always_comb begin
    flagged_total = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      flagged_total += 32'(rows_flagged[slot]);
    end
  end

  // queue pops
  entries_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      take <= index_count && weight_pop <= weight_count);

  weights_with_indices :
  assert property (@(posedge clk) disable iff (!rst_n) weight_pop == (weighted ? take : 2'd0));

  takes_within_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      take != '0 |-> active && !stop && COUNT_WIDTH'(take) <= remaining);

  // an index at the head moves unless its report waits for the log
  takes_when_possible :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !stop && index_count != '0 && (!weighted || weight_count != '0) &&
      (log_free || !(index_flag[0] || extra_flag[0])) |-> take != '0 || finished);

  // flags and log entries
  every_taken_flag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) flagged == taken_flags);

  one_flag_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) flagged != 2'b11);

  no_flag_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n) range_abort |-> flagged == '0);

  flags_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n) flagged_total == 32'(flagged != '0));

  report_with_log_entry :
  assert property (@(posedge clk) disable iff (!rst_n) range_valid |-> log_free && active && !stop);

  report_of_each_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (range_valid && !range_stop) == (flagged != '0));

  first_flagged_index_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_valid && range_code == LOG_INDEX_RANGE |-> index_flag != '0 &&
      range_index == (index_flag[0] || extra_flag[0] ? index_entry[0] : index_entry[1]));

  first_flagged_bag_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_valid && range_code == LOG_BAG_RANGE |-> extra_flag != '0 &&
      range_index == (index_flag[0] || extra_flag[0] ? extra_detail[0] : extra_detail[1]));

  index_check_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_valid |-> range_code == (index_flag[0] || (!extra_flag[0] && index_flag[1]) ?
      LOG_INDEX_RANGE : LOG_BAG_RANGE));

  // bag ends
  stop_under_abort_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_stop |-> range_valid && range_abort && finished &&
      take == (index_flag[0] || extra_flag[0] ? 2'd0 : 2'd1));

  stop_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && stop |-> finished && take == '0 && !range_valid);

  finish_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> active && (stop || range_stop || COUNT_WIDTH'(take) == remaining));

endmodule

bind mk_index_streamer_range mk_index_streamer_range_chk #(
    .COUNT_WIDTH(COUNT_WIDTH)
) u_mk_index_streamer_range_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bag_valid(bag_valid),
    .remaining(remaining),
    .weighted(weighted),
    .range_abort(range_abort),
    .stop(stop),
    .output_free(output_free),
    .index_count(index_count),
    .index_entry(index_entry),
    .index_flag(index_flag),
    .extra_flag(extra_flag),
    .extra_detail(extra_detail),
    .weight_count(weight_count),
    .take(take),
    .weight_pop(weight_pop),
    .flagged(flagged),
    .finished(finished),
    .rows_flagged(rows_flagged),
    .log_free(log_free),
    .range_valid(range_valid),
    .range_stop(range_stop),
    .range_index(range_index),
    .range_code(range_code)
);
