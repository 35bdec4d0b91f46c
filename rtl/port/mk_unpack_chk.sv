module mk_unpack_chk
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_ready,
    input logic [ROW_DATA_WIDTH-1:0] beat_data,
    input logic beat_first,
    input logic beat_last,
    input row_info_t beat_info,
    input dim_t beat_dim,
    input logic step_valid,
    input logic step_ready,
    input lane_data_t step_value,
    input group_mask_t step_groups,
    input acc_word_t step_word,
    input acc_word_t step_bag,
    input logic step_first_row,
    input logic step_row_end,
    input logic step_bag_end,
    input logic step_discard,
    input scatter_tag_t step_scatter,
    input logic step_error,
    input logic head_pop,
    input logic head_last,
    input logic rows_left
);

  // beat framing as the reorder buffer releases it
  logic row_open;

  always_ff @(posedge clk) begin
    if (!rst_n) row_open <= 1'b0;
    else if (beat_valid && beat_ready) row_open <= !beat_last;
  end

  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=>
      beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_first
  ) && $stable(
      beat_last
  ) && $stable(
      beat_info
  ));

  beat_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_first == !row_open);

  beat_without_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && (beat_info.zero || beat_info.marker) |-> beat_first && beat_last);

  beat_row_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_info.bytes == (beat_info.scatter.kind == ENTRY_MOMENTUM ?
      row_bytes_t'(4) : row_bytes(
      beat_dim, beat_info.format
  )));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_ready);

  // every step of a row leaves before the row's last beat is released
  row_steps_done :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop && head_last |-> !rows_left);

  // step handshake and form
  step_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && !step_ready |=>
      step_valid && $stable(
      step_groups
  ) && $stable(
      step_word
  ) && $stable(
      step_first_row
  ) && $stable(
      step_row_end
  ) && $stable(
      step_bag_end
  ) && $stable(
      step_discard
  ) && $stable(
      step_scatter
  ) && $stable(
      step_error
  ));

  step_value_stable :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && !step_ready |=> $stable(
      step_value
  ));

  step_groups_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> (step_discard ? step_groups == '0 :
      step_groups != '0 || step_scatter.kind == ENTRY_RUN_GRADIENT) &&
      ((step_groups + (step_groups & (~step_groups + 1'b1))) & step_groups) == '0);

  // adagrad entries: the momentum is lane 0 alone, a dropped position one step without lanes
  momentum_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step_scatter.kind == ENTRY_MOMENTUM && !step_discard |->
      step_groups == group_mask_t'(1) && step_word == step_bag && step_row_end);

  dropped_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step_scatter.kind == ENTRY_RUN_GRADIENT && step_groups == '0 |-> step_row_end);

  bag_end_closes_row :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && step_bag_end |-> step_row_end);

endmodule

bind mk_unpack mk_unpack_chk u_mk_unpack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beat.valid),
    .beat_ready(beat.ready),
    .beat_data(beat.data),
    .beat_first(beat.first),
    .beat_last(beat.last),
    .beat_info(beat.info),
    .beat_dim(incoming.dim),
    .step_valid(step.valid),
    .step_ready(step.ready),
    .step_value(step.value),
    .step_groups(step.groups),
    .step_word(step.word),
    .step_bag(step.bag),
    .step_first_row(step.first_row),
    .step_row_end(step.row_end),
    .step_bag_end(step.bag_end),
    .step_discard(step.discard),
    .step_scatter(step.scatter),
    .step_error(step.error),
    .head_pop(head_pop),
    .head_last(head.last),
    .rows_left(next_remaining != '0)
);
