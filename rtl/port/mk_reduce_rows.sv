module mk_reduce_rows
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_close_if.datapath close,
    mk_job_if.unit jobs,

    // destination state seen by steps
    input  destination_t step_destination,
    input  logic         open_valid,
    input  logic         open_failed,
    input  logic         update_valid,
    output logic         step_failed,
    output logic         step_hold,

    // row drain sequencing
    output logic        header_valid,
    input  logic        header_ready,
    output row_drain_t  header,
    output logic        read_request,
    output acc_word_t   read_address,
    output group_mask_t read_groups,
    output logic        read_last,
    input  logic        read_issue,

    output logic busy
);

  localparam int unsigned CLOSE_QUEUE_DEPTH = 8;
  localparam int unsigned WORDS_WIDTH = $clog2(MAX_BAG_WORDS + 1);

  typedef logic [WORDS_WIDTH-1:0] row_words_t;

  // close requests in arrival order
  logic queue_valid;
  logic queue_full;
  logic pop;
  close_request_t queue_head;

  assign close.ready = rst_n && !queue_full;

  mk_fifo #(
      .DEPTH(CLOSE_QUEUE_DEPTH),
      .WIDTH($bits(close_request_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(close.valid && close.ready),
      .push_data(close.request),
      .pop(pop),
      .pop_valid(queue_valid),
      .pop_data(queue_head),
      .full(queue_full)
  );

  // Steps of a destination wait from its close until the drain has read its last word, because
  // the row that takes the words next may already be on its way.
  logic [DESTINATIONS-1:0] draining;
  logic [DESTINATIONS-1:0] failed;
  logic [DESTINATIONS-1:0] updated;
  logic drained;
  destination_t current;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= '0;
      failed   <= '0;
      updated  <= '0;
    end else begin
      if (drained) draining[current] <= 1'b0;
      if (close.valid && close.ready) draining[close.request.destination] <= 1'b1;
      if (open_valid) failed[step_destination] <= open_failed;
      if (open_valid) updated[step_destination] <= update_valid;
      else if (update_valid) updated[step_destination] <= 1'b1;
    end
  end

  assign step_hold   = draining[step_destination];
  assign step_failed = failed[step_destination];

  // drain sequencer
  logic sending;
  logic header_valid_q;
  row_drain_t header_q;
  row_words_t words_left;
  acc_word_t next_word;
  group_mask_t last_groups;
  logic [5:0] head_remainder;
  logic [2:0] last_group;

  assign pop = !sending && queue_valid;
  assign drained = read_issue && read_last;
  assign head_remainder = jobs.job[queue_head.slot].table_desc.dim[5:0];
  assign last_group = 3'((head_remainder - 6'd1) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
      header_valid_q <= 1'b0;
      words_left <= '0;
    end else if (pop) begin
      sending <= 1'b1;
      header_valid_q <= 1'b1;
      words_left <= row_words_t'(queue_head.words);
    end else if (sending) begin
      if (header_valid_q && header_ready) header_valid_q <= 1'b0;
      if (read_issue) words_left <= words_left - row_words_t'(1);
      if (!header_valid_q && words_left == '0) sending <= 1'b0;
    end
  end

  // A row that no occurrence updated is reported failed and not written back, so its bytes stay
  // exactly as read, NaN payloads included.
  always_ff @(posedge clk) begin
    if (pop) begin
      current <= queue_head.destination;
      header_q <= '{
          slot: queue_head.slot,
          closing: queue_head.closing,
          address: queue_head.address,
          words: queue_head.words,
          failed: failed[queue_head.destination] || !updated[queue_head.destination],
          momentum_valid: 1'b0,
          momentum_address: '0,
          momentum: '0
      };
      next_word <= queue_head.base;
      last_groups <= group_mask_t'((2 * LANE_GROUPS)'(2) << last_group) - group_mask_t'(1);
    end else if (read_issue) begin
      next_word <= next_word + acc_word_t'(1);
    end
  end

  assign header_valid = header_valid_q;
  assign header = header_q;
  // words are read only once their row header has been taken, so no word runs ahead of its row
  assign read_request = sending && !header_valid_q && words_left != '0;
  assign read_address = next_word;
  assign read_last = words_left == row_words_t'(1);
  assign read_groups = read_last ? last_groups : '1;

  assign busy = queue_valid || sending;

endmodule
