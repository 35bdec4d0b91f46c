module mk_update_table_chk
  import mk_pkg::*;
#(
    parameter  int unsigned DESTINATION_COUNT   = DESTINATIONS,
    parameter  int unsigned CLOSING_COUNT       = CLOSING_ROWS,
    parameter  int unsigned COUNT_WIDTH         = 10,
    parameter  int unsigned QUEUE_DEPTH         = 2,
    localparam int unsigned RING_WIDTH          = GRADIENT_WORD_WIDTH + 1,
    localparam int unsigned AGE_INDEX_WIDTH     = $clog2(DESTINATION_COUNT),
    localparam int unsigned QUEUE_POINTER_WIDTH = QUEUE_DEPTH > 1 ? $clog2(QUEUE_DEPTH) : 1,
    localparam int unsigned REQUEST_WIDTH       = $bits(row_request_t)
) (
    input logic clk,
    input logic rst_n,
    input logic occurrence_valid,
    input logic occurrence_ready,
    input row_request_t occurrence,
    input address_t occurrence_gradient,
    input logic row_valid,
    input logic row_ready,
    input row_request_t request,
    input dim_t request_dim,
    input logic close_valid,
    input logic close_ready,
    input close_request_t close_request,
    input logic occurrence_done,
    input destination_t done_destination,
    input logic written_valid,
    input closing_t written_closing,
    input logic [JOB_SLOTS-1:0] port_done,
    input logic [DESTINATION_COUNT-1:0] destination_valid,
    input address_t destination_address[DESTINATION_COUNT],
    input logic [COUNT_WIDTH-1:0] destination_count[DESTINATION_COUNT],
    input logic [CLOSING_COUNT-1:0] closing_valid,
    input address_t closing_address[CLOSING_COUNT],
    input logic [QUEUE_DEPTH-1:0][REQUEST_WIDTH-1:0] queue_entries,
    input logic [QUEUE_POINTER_WIDTH-1:0] queue_read,
    input logic [QUEUE_POINTER_WIDTH:0] queue_count,
    input logic close_push,
    input logic action_leave,
    input logic [RING_WIDTH-1:0] gradient_bags,
    input logic age_touch,
    input logic [AGE_INDEX_WIDTH-1:0] age_touch_index,
    input logic [DESTINATION_COUNT-1:0] age_candidates,
    input logic request_adagrad,
    input logic queue_push,
    input entry_kind_e queue_push_kind,
    input destination_t queue_push_destination,
    input logic queue_push_last,
    input address_t queue_push_address,
    input logic [DESTINATION_COUNT-1:0] destination_held
);

  typedef logic [COUNT_WIDTH:0] steps_t;

  logic step_issued;
  logic open_issued;
  logic close_taken;
  logic job_done;

  assign step_issued = row_valid && row_ready &&
      (request.scatter.kind == ENTRY_OPEN || request.scatter.kind == ENTRY_JOIN ||
       request.scatter.kind == ENTRY_RUN_GRADIENT);
  assign open_issued = row_valid && row_ready &&
      (request.scatter.kind == ENTRY_OPEN || request.scatter.kind == ENTRY_MOMENTUM);
  assign close_taken = close_valid && close_ready;
  assign job_done = port_done != '0;

  // steps per destination, waiting in the request queue or issued and not yet written
  logic [QUEUE_POINTER_WIDTH:0] queued[DESTINATION_COUNT];
  logic [COUNT_WIDTH-1:0] issued[DESTINATION_COUNT];

  // only the scatter fields of a queued request are read
  /* verilator lint_off UNUSEDSIGNAL */
  row_request_t queue_request[QUEUE_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int d = 0; d < DESTINATION_COUNT; d++) queued[d] = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      int unsigned index;
      index = 32'(queue_read) + 32'(k);
      if (index >= QUEUE_DEPTH) index = index - QUEUE_DEPTH;
      queue_request[k] = row_request_t'(queue_entries[index]);
      for (int d = 0; d < DESTINATION_COUNT; d++) begin
        if (32'(k) < 32'(queue_count) &&
            queue_request[k].scatter.destination == destination_t'(d) &&
            (queue_request[k].scatter.kind == ENTRY_OPEN ||
             queue_request[k].scatter.kind == ENTRY_JOIN ||
             queue_request[k].scatter.kind == ENTRY_RUN_GRADIENT)) begin
          queued[d] = queued[d] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (!rst_n) begin
        issued[d] <= '0;
      end else begin
        issued[d] <= issued[d] +
            COUNT_WIDTH'(step_issued && request.scatter.destination == destination_t'(d)) -
            COUNT_WIDTH'(occurrence_done && done_destination == destination_t'(d));
      end
    end
  end

  // rows whose close is pending or whose last write response has not come
  logic [CLOSING_COUNT-1:0] write_pending;
  address_t write_row[CLOSING_COUNT];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (!rst_n) begin
        write_pending[c] <= 1'b0;
      end else if (close_taken && close_request.closing == closing_t'(c)) begin
        write_pending[c] <= 1'b1;
      end else if (written_valid && written_closing == closing_t'(c)) begin
        write_pending[c] <= 1'b0;
      end
      if (close_taken && close_request.closing == closing_t'(c)) begin
        write_row[c] <= close_request.address;
      end
    end
  end

  function automatic logic under_write(address_t address);
    logic found;
    found = close_valid && close_request.address == address;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (write_pending[c] && write_row[c] == address) found = 1'b1;
    end
    return found;
  endfunction

  // accumulator words claimed by an open and freed by the close of the destination or the end
  // of the job
  logic [DESTINATION_COUNT-1:0] owned;
  acc_word_t owned_base[DESTINATION_COUNT];
  logic [4:0] owned_words[DESTINATION_COUNT];
  logic [4:0] request_words;

  assign request_words = bag_words(request_dim);

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (!rst_n || job_done) begin
        owned[d] <= 1'b0;
      end else if (open_issued && request.scatter.destination == destination_t'(d)) begin
        owned[d] <= 1'b1;
      end else if (close_taken && close_request.destination == destination_t'(d)) begin
        owned[d] <= 1'b0;
      end
      if (open_issued && request.scatter.destination == destination_t'(d)) begin
        owned_base[d]  <= request.bag;
        owned_words[d] <= request_words;
      end
    end
  end

  // Destinations touched since reset, as the age order sees its touches. The reset value of the
  // age bits is never read while the order ranks only these.
  logic [DESTINATION_COUNT-1:0] touched;

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (!rst_n) touched[d] <= 1'b0;
      else if (age_touch && age_touch_index == AGE_INDEX_WIDTH'(d)) touched[d] <= 1'b1;
    end
  end

  // violations, one flag per property
  logic row_in_two_destinations;
  logic open_row_closing;
  logic row_in_two_closing;
  logic count_mismatch;
  logic closed_in_flight;
  logic closing_row_read;
  logic closing_row_opened;
  logic words_claimed_twice;
  logic words_used_unowned;
  logic words_freed_unowned;
  logic open_untouched;
  logic candidate_untouched;

  always_comb begin
    row_in_two_destinations = 1'b0;
    open_row_closing = 1'b0;
    row_in_two_closing = 1'b0;
    closing_row_opened = 1'b0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      for (int j = d + 1; j < DESTINATION_COUNT; j++) begin
        if (destination_valid[d] && destination_valid[j] &&
            destination_address[d] == destination_address[j]) begin
          row_in_two_destinations = 1'b1;
        end
      end
      for (int c = 0; c < CLOSING_COUNT; c++) begin
        if (destination_valid[d] && closing_valid[c] &&
            destination_address[d] == closing_address[c]) begin
          open_row_closing = 1'b1;
        end
      end
      if (destination_valid[d] && under_write(destination_address[d])) closing_row_opened = 1'b1;
    end
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      for (int k = c + 1; k < CLOSING_COUNT; k++) begin
        if (closing_valid[c] && closing_valid[k] && closing_address[c] == closing_address[k]) begin
          row_in_two_closing = 1'b1;
        end
      end
    end
  end

  always_comb begin
    count_mismatch   = 1'b0;
    closed_in_flight = 1'b0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (steps_t'(destination_count[d]) != steps_t'(issued[d]) + steps_t'(queued[d])) begin
        count_mismatch = 1'b1;
      end
      if (close_valid && close_request.destination == destination_t'(d) &&
          (issued[d] != '0 || queued[d] != '0)) begin
        closed_in_flight = 1'b1;
      end
    end
  end

  assign open_untouched = |(destination_valid & ~touched);
  assign candidate_untouched = |(age_candidates & ~touched);

  assign closing_row_read = row_valid && request.scatter.kind == ENTRY_OPEN && under_write(
      request.address
  );

  always_comb begin
    words_claimed_twice = open_issued && 32'(request.bag) + 32'(request_words) > ACC_WORDS;
    words_used_unowned  = 1'b0;
    words_freed_unowned = 1'b0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (open_issued && owned[d] &&
          32'(request.bag) < 32'(owned_base[d]) + 32'(owned_words[d]) &&
          32'(owned_base[d]) < 32'(request.bag) + 32'(request_words)) begin
        words_claimed_twice = 1'b1;
      end
      if (row_valid && (request.scatter.kind == ENTRY_JOIN ||
                        request.scatter.kind == ENTRY_PARK) &&
          request.scatter.destination == destination_t'(d) &&
          (!owned[d] || request.bag != owned_base[d])) begin
        words_used_unowned = 1'b1;
      end
      if (close_taken && close_request.destination == destination_t'(d) &&
          (!owned[d] || close_request.base != owned_base[d] ||
           close_request.words != owned_words[d])) begin
        words_freed_unowned = 1'b1;
      end
    end
    if (row_valid && request.scatter.kind == ENTRY_JOIN &&
        32'(request.scatter.destination) >= DESTINATION_COUNT) begin
      words_used_unowned = 1'b1;
    end
    if (close_taken && 32'(close_request.destination) >= DESTINATION_COUNT) begin
      words_freed_unowned = 1'b1;
    end
  end

  // run mode
  logic run_open;
  logic expect_park;
  destination_t run_destination;
  logic [DESTINATION_COUNT-1:0] run_ended;
  logic [DESTINATION_COUNT-1:0] held;
  logic [CLOSING_COUNT-1:0] run_writing;
  address_t write_momentum[CLOSING_COUNT];
  logic [CLOSING_COUNT-1:0] closing_before;
  logic [CLOSING_COUNT-1:0] written_before;
  address_t run_row[DESTINATION_COUNT];
  address_t run_momentum[DESTINATION_COUNT];
  destination_t push_destination;
  entry_kind_e push_kind;

  destination_t closing_destination[CLOSING_COUNT];

  function automatic destination_t held_destination(closing_t closing);
    return closing_destination[closing];
  endfunction

  assign push_destination = queue_push_destination;
  assign push_kind = queue_push_kind;

  always_ff @(posedge clk) begin
    if (!rst_n || job_done) begin
      run_open <= 1'b0;
      expect_park <= 1'b0;
    end else if (queue_push && push_kind == ENTRY_MOMENTUM) begin
      run_open <= 1'b1;
      expect_park <= 1'b1;
      run_destination <= push_destination;
    end else if (queue_push && push_kind == ENTRY_PARK) begin
      expect_park <= 1'b0;
    end else if (queue_push && push_kind == ENTRY_RUN_GRADIENT && queue_push_last) begin
      run_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (!rst_n) begin
        run_ended[d] <= 1'b0;
        held[d] <= 1'b0;
      end else begin
        if (queue_push && push_destination == destination_t'(d)) begin
          if (push_kind == ENTRY_MOMENTUM) run_ended[d] <= 1'b0;
          if (push_kind == ENTRY_RUN_GRADIENT && queue_push_last) run_ended[d] <= 1'b1;
        end
        if (queue_push && push_kind == ENTRY_RUN_GRADIENT && queue_push_last &&
            push_destination == destination_t'(d)) begin
          held[d] <= 1'b1;
        end else if (written_valid && run_writing[written_closing] &&
                     destination_t'(d) == held_destination(
                written_closing
            )) begin
          held[d] <= 1'b0;
        end
      end
    end
  end

  // the row and momentum of each run, as its momentum and row reads are queued
  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (queue_push && push_destination == destination_t'(d)) begin
        if (push_kind == ENTRY_MOMENTUM) run_momentum[d] <= queue_push_address;
        if (push_kind == ENTRY_PARK) run_row[d] <= queue_push_address;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (!rst_n) begin
        run_writing[c] <= 1'b0;
      end else if (close_taken && close_request.closing == closing_t'(c)) begin
        run_writing[c] <= close_request.adagrad;
      end else if (written_valid && written_closing == closing_t'(c)) begin
        run_writing[c] <= 1'b0;
      end
      if (close_taken && close_request.closing == closing_t'(c)) begin
        write_momentum[c] <= close_request.momentum_address;
        closing_destination[c] <= close_request.destination;
      end
    end
    closing_before <= rst_n ? closing_valid : '0;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      written_before[c] <= rst_n && written_valid && written_closing == closing_t'(c);
    end
  end

  function automatic logic momentum_under_write(address_t address);
    logic found;
    found = close_valid && close_request.adagrad && close_request.momentum_address == address;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (run_writing[c] && write_momentum[c] == address) found = 1'b1;
    end
    return found;
  endfunction

  // Rows and momenta of ended runs count as closing from the last position on, before the close
  // request. The read of a run's own row or momentum may still wait in the queue then, so a
  // read is matched only against the other destinations.
  function automatic logic run_row_closing(address_t address, destination_t own);
    logic found;
    found = under_write(address);
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (held[d] && destination_t'(d) != own && run_row[d] == address) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic run_momentum_closing(address_t address, destination_t own);
    logic found;
    found = momentum_under_write(address);
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (held[d] && destination_t'(d) != own && run_momentum[d] == address) found = 1'b1;
    end
    return found;
  endfunction

  logic run_joined;
  logic run_started_open;
  logic run_out_of_order;
  logic run_claimed_busy;
  logic held_mismatch;
  logic run_closed_early;
  logic run_row_read;
  logic run_momentum_read;
  logic closing_left_early;

  assign run_joined = row_valid && request_adagrad &&
      !(request.scatter.kind == ENTRY_MOMENTUM || request.scatter.kind == ENTRY_PARK ||
        request.scatter.kind == ENTRY_RUN_GRADIENT);
  assign run_started_open = queue_push && push_kind == ENTRY_MOMENTUM && run_open;
  assign run_out_of_order = queue_push &&
      (push_kind == ENTRY_PARK || push_kind == ENTRY_RUN_GRADIENT) &&
      !(run_open && push_destination == run_destination &&
        (push_kind == ENTRY_PARK) == expect_park);
  assign run_claimed_busy = queue_push && push_kind == ENTRY_MOMENTUM &&
      (destination_valid[push_destination] || held[push_destination] ||
       destination_held[push_destination]);
  assign held_mismatch = held != destination_held;
  assign run_closed_early = close_valid && close_request.adagrad &&
      !run_ended[close_request.destination];
  assign run_row_read = row_valid && request.scatter.kind == ENTRY_PARK && run_row_closing(
      request.address, request.scatter.destination
  );
  assign run_momentum_read = row_valid && request.scatter.kind == ENTRY_MOMENTUM &&
      run_momentum_closing(
      request.address, request.scatter.destination
  );
  assign closing_left_early = |(closing_before & ~closing_valid & ~written_before);

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      destination_rows_unique : assert (!row_in_two_destinations);
      open_row_not_closing : assert (!open_row_closing);
      closing_rows_unique : assert (!row_in_two_closing);
      counts_match_steps : assert (!count_mismatch);
      close_only_without_steps : assert (!closed_in_flight);
      open_never_reads_closing_row : assert (!closing_row_read);
      closing_row_not_opened : assert (!closing_row_opened);
      words_claimed_once : assert (!words_claimed_twice);
      join_uses_owned_words : assert (!words_used_unowned);
      words_freed_once : assert (!words_freed_unowned);
      runs_never_join : assert (!run_joined);
      run_starts_after_last : assert (!run_started_open);
      run_row_after_momentum : assert (!run_out_of_order);
      run_claims_free_destination : assert (!run_claimed_busy);
      held_matches : assert (!held_mismatch);
      run_closes_at_last : assert (!run_closed_early);
      closing_run_not_read : assert (!run_row_read);
      closing_momentum_not_read : assert (!run_momentum_read);
      closing_left_by_written : assert (!closing_left_early);
    end
  end

`else

  // handshakes
  occurrence_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_valid && !occurrence_ready |=> occurrence_valid && $stable(
      occurrence
  ) && $stable(
      occurrence_gradient
  ));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !occurrence_ready);

  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready |=> row_valid && $stable(
      request
  ));

  close_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_ready |=> close_valid && $stable(
      close_request
  ));

  // a row in at most one entry
  destination_rows_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !row_in_two_destinations);

  open_row_not_closing :
  assert property (@(posedge clk) disable iff (!rst_n) !open_row_closing);

  closing_rows_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !row_in_two_closing);

  // steps in flight
  counts_match_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !count_mismatch);

  done_has_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      occurrence_done |-> destination_count[done_destination] != '0);

  close_only_without_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !closed_in_flight);

  close_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> destination_count[close_request.destination] == '0);

  close_holds_action :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> !action_leave);

  // closing rows
  open_never_reads_closing_row :
  assert property (@(posedge clk) disable iff (!rst_n) !closing_row_read);

  closing_row_not_opened :
  assert property (@(posedge clk) disable iff (!rst_n) !closing_row_opened);

  written_only_when_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid |-> closing_valid[written_closing] && write_pending[written_closing]);

  // accumulator and gradient words
  words_claimed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !words_claimed_twice);

  join_uses_owned_words :
  assert property (@(posedge clk) disable iff (!rst_n) !words_used_unowned);

  words_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !words_freed_unowned);

  close_words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> 32'(close_request.base) + 32'(close_request.words) <= ACC_WORDS);

  destination_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind != ENTRY_GRADIENT |->
      32'(request.bag) == 32'(request.scatter.destination) * 32'(request_words) &&
      (32'(request.scatter.destination) + 1) * 32'(request_words) <= ACC_WORDS);

  gradient_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind == ENTRY_GRADIENT |->
      32'(request.bag) + 32'(request_words) <= GRADIENT_WORDS &&
      request.bag == acc_word_t'(request.scatter.gradient));

  gradient_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gradient_bags) <= GRADIENT_WORDS);

  // age order
  open_destinations_touched :
  assert property (@(posedge clk) disable iff (!rst_n) !open_untouched);

  idle_destinations_touched :
  assert property (@(posedge clk) disable iff (!rst_n) !candidate_untouched);

  scatter_requests_uncached :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> !request.cacheable && !request.leader_valid && !request.marker &&
      request.scatter.kind != ENTRY_GATHER);

  // a position that starts a run never joins: an adagrad job issues no join, open or bag
  // gradient, and a run's entries are its momentum, its row and then its positions
  runs_never_join :
  assert property (@(posedge clk) disable iff (!rst_n) !run_joined);

  run_starts_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) !run_started_open);

  run_row_after_momentum :
  assert property (@(posedge clk) disable iff (!rst_n) !run_out_of_order);

  // a run claims a destination that no open or closing run holds
  run_claims_free_destination :
  assert property (@(posedge clk) disable iff (!rst_n) !run_claimed_busy);

  // held from the run's last position until its written pulse
  held_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !held_mismatch);

  // a destination closes only at its run's last position
  run_closes_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) !run_closed_early);

  // a closing row and its momentum are never read
  closing_run_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) !run_row_read);

  closing_momentum_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) !run_momentum_read);

  // once a run is closed its entry leaves only with the written pulse, after both of its writes
  closing_left_by_written :
  assert property (@(posedge clk) disable iff (!rst_n) !closing_left_early);

  // the gradient entry of a run's last position may leave the queue after the close
  run_gradient_uses_owned_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind == ENTRY_RUN_GRADIENT |->
      owned[request.scatter.destination] &&
      request.bag == owned_base[request.scatter.destination]);

  park_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && request.scatter.kind == ENTRY_MOMENTUM |->
      32'(request.scatter.gradient) + 32'(request_words) <= GRADIENT_WORDS);

`endif

endmodule

bind mk_update_table mk_update_table_chk #(
    .DESTINATION_COUNT(DESTINATION_COUNT),
    .CLOSING_COUNT(CLOSING_COUNT),
    .COUNT_WIDTH(COUNT_WIDTH),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_mk_update_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .occurrence_valid(occurrence_valid),
    .occurrence_ready(occurrence_ready),
    .occurrence(occurrence),
    .occurrence_gradient(occurrence_gradient),
    .row_valid(row.valid),
    .row_ready(row.ready),
    .request(row.request),
    .request_dim(jobs.job[row.request.slot].table_desc.dim),
    .close_valid(close.valid),
    .close_ready(close.ready),
    .close_request(close.request),
    .occurrence_done(status.occurrence_valid),
    .done_destination(status.occurrence_destination),
    .written_valid(status.written_valid),
    .written_closing(status.written_closing),
    .port_done(port_done),
    .destination_valid(destination_valid),
    .destination_address(destination_address),
    .destination_count(destination_count),
    .closing_valid(closing_valid),
    .closing_address(closing_address),
    .queue_entries(u_queue.entries),
    .queue_read(u_queue.read_pointer),
    .queue_count(u_queue.count),
    .close_push(close_push),
    .action_leave(action_leave),
    .gradient_bags(gradient_bags),
    .age_touch(u_age.touch),
    .age_touch_index(u_age.touch_index),
    .age_candidates(u_age.candidates),
    .request_adagrad(jobs.job[row.request.slot].adagrad),
    .queue_push(u_queue.push),
    .queue_push_kind(push_request.scatter.kind),
    .queue_push_destination(push_request.scatter.destination),
    .queue_push_last(push_request.last_row),
    .queue_push_address(push_request.address),
    .destination_held(destination_held)
);
