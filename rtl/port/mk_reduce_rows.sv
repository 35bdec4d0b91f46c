module mk_reduce_rows
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_close_if.datapath close,
    mk_job_if.unit jobs,

    // destination state seen by steps
    input  destination_t        step_destination,
    input  logic                open_valid,
    input  logic                open_failed,
    input  logic                update_valid,
    input  logic                fail_valid,
    input  logic                momentum_valid,
    input  logic         [31:0] momentum_value,
    output logic                step_failed,
    output logic                step_updated,
    output logic                step_hold,

    // adagrad runs through the optimizer
    output logic                  intake_valid,
    input  logic                  intake_ready,
    output close_request_t        intake_request,
    output logic                  intake_skip,
    output logic           [31:0] intake_momentum,
    input  logic                  done_valid,
    output logic                  done_ready,
    input  close_request_t        done_request,
    input  logic                  done_skip,
    input  logic           [31:0] done_momentum,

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
      else if (fail_valid) failed[step_destination] <= 1'b1;
      if (open_valid) updated[step_destination] <= update_valid;
      else if (update_valid) updated[step_destination] <= 1'b1;
    end
  end

  assign step_hold = draining[step_destination];
  assign step_failed = failed[step_destination];
  assign step_updated = updated[step_destination];

  // momentum of each adagrad run as read
  logic [31:0] momentum[DESTINATIONS];

  always_ff @(posedge clk) begin
    if (momentum_valid) momentum[step_destination] <= momentum_value;
  end

  // An adagrad run goes to the optimizer unless it failed, has no contributing position or
  // belongs to an aborted job, and even then it passes through in order to free its parking slot.
  logic head_adagrad;

  assign head_adagrad = queue_valid && queue_head.adagrad;
  assign intake_valid = head_adagrad;
  assign intake_request = queue_head;
  assign intake_skip = failed[queue_head.destination] || !updated[queue_head.destination] ||
      jobs.aborted[queue_head.slot];
  assign intake_momentum = momentum[queue_head.destination];

  // drain sequencer
  logic sending;
  logic header_valid_q;
  row_drain_t header_q;
  row_words_t words_left;
  acc_word_t next_word;
  group_mask_t last_groups;
  logic [5:0] head_remainder;
  logic [2:0] last_group;

  // runs back from the optimizer go first, other rows wait for it to empty
  logic plain_start;
  logic start;
  logic start_failed;
  close_request_t start_request;

  assign plain_start = !sending && queue_valid && !head_adagrad && !done_valid;
  assign done_ready = !sending && done_valid;
  assign start = plain_start || done_ready;
  assign start_request = done_ready ? done_request : queue_head;
  assign start_failed = done_ready ? done_skip :
      failed[queue_head.destination] || !updated[queue_head.destination];
  assign pop = plain_start || (intake_valid && intake_ready);
  assign drained = read_issue && read_last;
  assign head_remainder = jobs.job[start_request.slot].table_desc.dim[5:0];
  assign last_group = 3'((head_remainder - 6'd1) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
      header_valid_q <= 1'b0;
      words_left <= '0;
    end else if (start) begin
      sending <= 1'b1;
      header_valid_q <= 1'b1;
      words_left <= row_words_t'(start_request.words);
    end else if (sending) begin
      if (header_valid_q && header_ready) header_valid_q <= 1'b0;
      if (read_issue) words_left <= words_left - row_words_t'(1);
      if (!header_valid_q && words_left == '0) sending <= 1'b0;
    end
  end

  // A row that no occurrence updated is reported failed and not written back, so its bytes stay
  // exactly as read, NaN payloads included.
  always_ff @(posedge clk) begin
    if (start) begin
      current <= start_request.destination;
      header_q <= '{
          slot: start_request.slot,
          closing: start_request.closing,
          address: start_request.address,
          words: start_request.words,
          failed: start_failed,
          momentum_valid: done_ready && !done_skip,
          momentum_address: done_ready ? done_request.momentum_address : '0,
          momentum: done_ready ? done_momentum : '0
      };
      next_word <= start_request.base;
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

  // the optimizer keeps the adagrad fields of a run
  logic unused_request;
  assign unused_request = ^{start_request.adagrad, start_request.park,
      start_request.momentum_address};

endmodule
