module mk_update_table
  import mk_pkg::*;
#(
    parameter int unsigned DESTINATION_COUNT = DESTINATIONS,
    parameter int unsigned CLOSING_COUNT = CLOSING_ROWS
) (
    input logic clk,
    input logic rst_n,
    mk_job_if.unit jobs,
    input logic occurrence_valid,
    output logic occurrence_ready,
    input row_request_t occurrence,
    input address_t occurrence_gradient,
    input address_t occurrence_momentum,
    mk_row_if.requester row,
    mk_close_if.table_side close,
    mk_update_status_if.table_side status,
    input logic port_idle,
    output logic [JOB_SLOTS-1:0] port_done,
    output logic busy
);

  // occurrences in flight per destination, the reorder buffer plus the unpack and fma pipelines
  localparam int unsigned COUNT_WIDTH = $clog2(ROB_ENTRIES) + 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned LIMIT_WIDTH = $clog2(ACC_WORDS) + 1;
  localparam int unsigned RING_WIDTH = GRADIENT_WORD_WIDTH + 1;

  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [LIMIT_WIDTH-1:0] limit_t;
  typedef logic [RING_WIDTH-1:0] ring_t;

  typedef struct packed {
    slot_t slot;
    logic first;
    logic last;
    logic marker;
    address_t address;
    row_bytes_t bytes;
    row_format_e format;
    logic [31:0] weight;
    logic drop;
    address_t gradient;
    address_t momentum;
  } occurrence_t;

  // destinations a row of this many words can have, min(64, 128 / words)
  function automatic limit_t destination_limit(word_count_t words);
    limit_t limit;
    case (words)
      5'd1, 5'd2: limit = limit_t'(64);
      5'd3: limit = limit_t'(42);
      5'd4: limit = limit_t'(32);
      5'd5: limit = limit_t'(25);
      5'd6: limit = limit_t'(21);
      5'd7: limit = limit_t'(18);
      5'd8: limit = limit_t'(16);
      5'd9: limit = limit_t'(14);
      5'd10: limit = limit_t'(12);
      5'd11: limit = limit_t'(11);
      5'd12: limit = limit_t'(10);
      5'd13, 5'd14: limit = limit_t'(9);
      default: limit = limit_t'(8);
    endcase
    return limit < limit_t'(DESTINATION_COUNT) ? limit : limit_t'(DESTINATION_COUNT);
  endfunction

  // a gradient slot never wraps past the last word of the buffer
  function automatic gradient_word_t next_slot(gradient_word_t base, word_count_t words);
    ring_t end_of_next;
    end_of_next = ring_t'(base) + ring_t'(words) + ring_t'(words);
    return end_of_next <= ring_t'(GRADIENT_WORDS) ? base + gradient_word_t'(words) : '0;
  endfunction

  function automatic destination_t encode_destination(logic [DESTINATION_COUNT-1:0] match);
    destination_t index;
    index = '0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (match[d]) index = index | destination_t'(d);
    end
    return index;
  endfunction

  function automatic closing_t encode_closing(logic [CLOSING_COUNT-1:0] match);
    closing_t index;
    index = '0;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (match[c]) index = index | closing_t'(c);
    end
    return index;
  endfunction

  // table state
  logic [DESTINATION_COUNT-1:0] destination_valid;
  address_t destination_address[DESTINATION_COUNT];
  count_t destination_count[DESTINATION_COUNT];
  logic [CLOSING_COUNT-1:0] closing_valid;
  address_t closing_address[CLOSING_COUNT];

  // Run mode: an ended run keeps its destination until both of its writes are answered, and its
  // closing entry holds what the close request needs once the run's steps are written.
  logic [DESTINATION_COUNT-1:0] destination_held;
  logic [CLOSING_COUNT-1:0] closing_run;
  destination_t closing_destination[CLOSING_COUNT];
  slot_t closing_slot[CLOSING_COUNT];
  gradient_word_t closing_park[CLOSING_COUNT];
  address_t closing_momentum[CLOSING_COUNT];

  // compare stage
  occurrence_t incoming;
  logic compare_valid;
  occurrence_t compare_row;
  logic compare_move;
  logic [DESTINATION_COUNT-1:0] destination_match;
  logic [CLOSING_COUNT-1:0] closing_match;
  logic compare_same;

  // action stage
  logic action_valid;
  occurrence_t action_row;
  logic action_hit;
  destination_t action_destination;
  logic action_closing_hit;
  closing_t action_closing;
  logic action_same;
  logic gradient_sent;
  destination_t last_destination;
  logic action_leave;

  assign occurrence_ready = rst_n && (!compare_valid || compare_move);
  assign compare_move = !action_valid || action_leave;

  always_ff @(posedge clk) begin
    if (!rst_n) compare_valid <= 1'b0;
    else if (!compare_valid || compare_move) compare_valid <= occurrence_valid;
  end

  always_comb begin
    incoming.slot = occurrence.slot;
    incoming.first = occurrence.first_row;
    incoming.last = occurrence.last_row;
    incoming.marker = occurrence.marker;
    incoming.address = occurrence.address;
    incoming.bytes = occurrence.bytes;
    incoming.format = occurrence.format;
    incoming.weight = occurrence.weight;
    incoming.drop = occurrence.zero;
    incoming.gradient = occurrence_gradient;
    incoming.momentum = occurrence_momentum;
  end

  // the accumulator, window and cache fields of a row have no meaning for an occurrence
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_occurrence;
  assign unused_occurrence = ^{occurrence.bag, occurrence.cacheable,
      occurrence.leader_valid, occurrence.leader, occurrence.scatter};
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (occurrence_valid && occurrence_ready) compare_row <= incoming;
  end

  // compare against the table before this edge, and against the occurrence leaving the action
  // stage, whose open or join the table shows only after the edge
  always_comb begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      destination_match[d] = destination_valid[d] && destination_address[d] == compare_row.address;
    end
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      closing_match[c] = closing_valid[c] && closing_address[c] == compare_row.address;
    end
  end

  assign compare_same = action_valid && !action_row.marker &&
      action_row.address == compare_row.address;

  // action stage inputs
  dim_t dim;
  output_format_e gradient_format;
  word_count_t words;
  logic action_aborted;
  logic run_mode;
  limit_t limit;
  logic [DESTINATION_COUNT-1:0] destination_idle;
  logic [DESTINATION_COUNT-1:0] destination_free;
  logic free_any;
  destination_t free_index;
  logic idle_any;
  destination_t idle_index;
  logic victim_any;
  destination_t victim_index;
  logic closing_free_any;
  closing_t closing_free_index;
  logic counts_zero;

  assign dim = jobs.job[action_row.slot].table_desc.dim;
  assign gradient_format = jobs.job[action_row.slot].output_format;
  assign words = bag_words(dim);
  assign action_aborted = jobs.aborted[action_row.slot];
  assign run_mode = jobs.job[action_row.slot].adagrad;
  assign limit = destination_limit(words);

  always_comb begin
    counts_zero = 1'b1;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      destination_idle[d] = destination_valid[d] && destination_count[d] == '0;
      destination_free[d] = !destination_valid[d] && !destination_held[d] && limit_t'(d) < limit;
      if (destination_count[d] != '0) counts_zero = 1'b0;
    end
  end

  always_comb begin
    free_any   = |destination_free;
    free_index = '0;
    idle_any   = |destination_idle;
    idle_index = '0;
    for (int d = DESTINATION_COUNT - 1; d >= 0; d--) begin
      if (destination_free[d]) free_index = destination_t'(d);
      if (destination_idle[d]) idle_index = destination_t'(d);
    end
  end

  always_comb begin
    closing_free_any   = !(&closing_valid);
    closing_free_index = '0;
    for (int c = CLOSING_COUNT - 1; c >= 0; c--) begin
      if (!closing_valid[c]) closing_free_index = closing_t'(c);
    end
  end

  logic touch;
  destination_t touch_index;
  logic [$clog2(DESTINATION_COUNT)-1:0] victim_short;

  mk_update_table_age #(
      .COUNT(DESTINATION_COUNT)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .touch(touch),
      .touch_index(touch_index[$clog2(DESTINATION_COUNT)-1:0]),
      .candidates(destination_idle),
      .oldest_valid(victim_any),
      .oldest_index(victim_short)
  );

  assign victim_index = destination_t'(victim_short);

  // gradient ring, bags in a scatter-add job and parking slots in an adagrad job
  gradient_word_t gradient_head;
  gradient_word_t gradient_tail;
  logic [RING_WIDTH-1:0] gradient_bags;
  word_count_t gradient_words;
  gradient_word_t current_gradient;
  logic gradient_room;

  assign gradient_room = gradient_bags == '0 || gradient_head != gradient_tail;

  // decisions
  logic queue_full;
  logic queue_valid;
  logic act;
  logic live;
  logic need_gradient;
  logic joining;
  destination_t target;
  logic closing_wait;
  logic waits;
  logic drop;
  logic drop_all;
  logic finish;
  logic gradient_push;
  logic join_push;
  logic open_push;
  logic close_push;
  destination_t close_destination;

  assign act = action_valid && !close.valid;
  assign live = act && !action_row.marker && !action_aborted;
  assign need_gradient = action_row.first && !gradient_sent;
  assign joining = !run_mode && (action_same || action_hit);
  assign target = action_same ? last_destination : action_destination;
  assign closing_wait = action_closing_hit && closing_valid[action_closing];
  assign waits = !joining && closing_wait;

  assign gradient_push = live && !run_mode && need_gradient && !queue_full && gradient_room;
  assign join_push = live && !run_mode && !need_gradient && joining && !queue_full;
  assign open_push = live && !run_mode && !need_gradient && !joining && !waits && free_any &&
      !queue_full;

  // A run issues its momentum read, its row read and then one gradient entry per position. The
  // run's last position takes a closing entry in the cycle of its gradient entry and leaves, so
  // the closing row is forwarded to the occurrence behind it in the compare stage. The close
  // request itself waits until every gradient step of the run is written.
  typedef enum logic [1:0] {
    RUN_MOMENTUM,
    RUN_PARK,
    RUN_GRADIENT
  } run_step_e;

  run_step_e run_step;
  destination_t run_destination;
  logic run_claim;
  logic park_push;
  logic run_push;
  logic run_end;
  logic close_forward;

  assign run_claim = live && run_mode && run_step == RUN_MOMENTUM && !closing_wait && free_any &&
      gradient_room && !queue_full;
  assign park_push = live && run_mode && run_step == RUN_PARK && !queue_full;
  assign run_push = live && run_mode && run_step == RUN_GRADIENT && !queue_full &&
      (!action_row.last || closing_free_any);
  assign run_end = run_push && action_row.last;
  assign close_forward = run_end && compare_valid && compare_same;

  // a close never moves the action stage on, so the next compare always sees it
  always_comb begin
    close_push = 1'b0;
    close_destination = victim_index;
    if (act && !run_mode && action_row.marker && !action_aborted) begin
      close_push = idle_any && closing_free_any;
      close_destination = idle_index;
    end else if (live && !run_mode && !need_gradient && !joining && !waits && !free_any) begin
      close_push = victim_any && closing_free_any;
    end
  end

  // the end of stream waits for every row to be written and for the rest of the port
  assign drop = act && !action_row.marker && action_aborted;
  assign drop_all = act && action_row.marker && action_aborted;
  assign finish = act && action_row.marker && (action_aborted || !(|destination_valid)) &&
      !(|closing_valid) && !queue_valid && counts_zero && port_idle;

  assign action_leave = drop || finish || join_push || open_push || run_push;
  assign touch = join_push || open_push || run_claim;
  assign touch_index = joining ? target : free_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      action_valid <= 1'b0;
      action_hit <= 1'b0;
      action_closing_hit <= 1'b0;
      action_same <= 1'b0;
      gradient_sent <= 1'b0;
      run_step <= RUN_MOMENTUM;
    end else if (compare_move) begin
      action_valid <= compare_valid;
      action_hit <= |destination_match;
      action_closing_hit <= |closing_match || close_forward;
      action_same <= compare_same;
      gradient_sent <= 1'b0;
      run_step <= compare_row.first ? RUN_MOMENTUM : RUN_GRADIENT;
    end else begin
      if (gradient_push) gradient_sent <= 1'b1;
      if (action_closing_hit && !closing_valid[action_closing]) action_closing_hit <= 1'b0;
      if (run_claim) run_step <= RUN_PARK;
      if (park_push) run_step <= RUN_GRADIENT;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_move && compare_valid) begin
      action_row <= compare_row;
      action_destination <= encode_destination(destination_match);
      action_closing <= close_forward ? closing_free_index : encode_closing(closing_match);
    end
    if (touch) last_destination <= touch_index;
    if (run_claim) run_destination <= free_index;
  end

  // requests to the reorder buffer
  row_request_t push_request;
  acc_word_t run_base;

  assign run_base = acc_word_t'(run_destination) * acc_word_t'(words);

  always_comb begin
    push_request = '0;
    push_request.slot = action_row.slot;
    push_request.weight = action_row.weight;
    push_request.last_row = action_row.last;
    push_request.address = action_row.address;
    push_request.bytes = action_row.bytes;
    push_request.format = action_row.format;
    push_request.scatter.gradient = current_gradient;
    if (run_mode) begin
      push_request.bag = run_base;
      push_request.scatter.destination = run_destination;
      if (run_step == RUN_MOMENTUM) begin
        push_request.weight = '0;
        push_request.last_row = 1'b0;
        push_request.address = action_row.momentum;
        push_request.bytes = row_bytes_t'(4);
        push_request.format = FORMAT_FP32;
        push_request.bag = acc_word_t'(free_index) * acc_word_t'(words);
        push_request.scatter.kind = ENTRY_MOMENTUM;
        push_request.scatter.destination = free_index;
        push_request.scatter.gradient = gradient_head;
      end else if (run_step == RUN_PARK) begin
        push_request.weight = '0;
        push_request.last_row = 1'b0;
        push_request.scatter.kind = ENTRY_PARK;
      end else begin
        push_request.first_row = action_row.first;
        push_request.zero = action_row.drop;
        push_request.address = action_row.gradient;
        push_request.format = row_format_e'({1'b0, gradient_format});
        push_request.bytes = row_bytes(dim, push_request.format);
        push_request.scatter.kind = ENTRY_RUN_GRADIENT;
      end
    end else if (gradient_push) begin
      push_request.weight = '0;
      push_request.last_row = 1'b0;
      push_request.address = action_row.gradient;
      push_request.format = row_format_e'({1'b0, gradient_format});
      push_request.bytes = row_bytes(dim, push_request.format);
      push_request.bag = acc_word_t'(gradient_head);
      push_request.scatter.kind = ENTRY_GRADIENT;
      push_request.scatter.gradient = gradient_head;
    end else if (joining) begin
      push_request.zero = 1'b1;
      push_request.bag = acc_word_t'(target) * acc_word_t'(words);
      push_request.scatter.kind = ENTRY_JOIN;
      push_request.scatter.destination = target;
    end else begin
      push_request.first_row = 1'b1;
      push_request.bag = acc_word_t'(free_index) * acc_word_t'(words);
      push_request.scatter.kind = ENTRY_OPEN;
      push_request.scatter.destination = free_index;
    end
  end

  mk_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(row_request_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(gradient_push || join_push || open_push || run_claim || park_push || run_push),
      .push_data(push_request),
      .pop(row.valid && row.ready),
      .pop_valid(queue_valid),
      .pop_data(row.request),
      .full(queue_full)
  );

  assign row.valid = queue_valid;

  // ended runs in run order, each closed once its destination has no step in flight
  logic ended_valid;
  logic ended_full;
  closing_t ended_closing;
  logic run_close;

  mk_fifo #(
      .DEPTH(CLOSING_COUNT),
      .WIDTH(CLOSING_WIDTH)
  ) u_ended (
      .clk(clk),
      .rst_n(rst_n),
      .push(run_end),
      .push_data(closing_free_index),
      .pop(run_close),
      .pop_valid(ended_valid),
      .pop_data(ended_closing),
      .full(ended_full)
  );

  assign run_close = ended_valid && (!close.valid || close.ready) &&
      destination_count[closing_destination[ended_closing]] == '0;

  // a closing entry is free for every run that has none, so the queue never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ended;
  assign unused_ended = ended_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // entry and release information is for the window of gather rows
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_row;
  assign unused_row = ^{row.entry, row.follower, row.release_valid, row.release_entry};
  /* verilator lint_on UNUSEDSIGNAL */

  // close request, held until the datapath takes it
  always_ff @(posedge clk) begin
    if (!rst_n) close.valid <= 1'b0;
    else if (close_push || run_close) close.valid <= 1'b1;
    else if (close.ready) close.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (close_push) begin
      close.request.slot <= action_row.slot;
      close.request.destination <= close_destination;
      close.request.closing <= closing_free_index;
      close.request.base <= acc_word_t'(close_destination) * acc_word_t'(words);
      close.request.words <= words;
      close.request.address <= destination_address[close_destination];
      close.request.adagrad <= 1'b0;
      close.request.park <= '0;
      close.request.momentum_address <= '0;
    end else if (run_close) begin
      close.request.slot <= closing_slot[ended_closing];
      close.request.destination <= closing_destination[ended_closing];
      close.request.closing <= ended_closing;
      close.request.base <= acc_word_t'(closing_destination[ended_closing]) * acc_word_t'(words);
      close.request.words <= words;
      close.request.address <= closing_address[ended_closing];
      close.request.adagrad <= 1'b1;
      close.request.park <= closing_park[ended_closing];
      close.request.momentum_address <= closing_momentum[ended_closing];
    end
  end

  // destinations
  logic written_run;
  destination_t written_destination;

  assign written_run = status.written_valid && closing_run[status.written_closing];
  assign written_destination = closing_destination[status.written_closing];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      destination_valid <= '0;
      destination_held  <= '0;
      for (int d = 0; d < DESTINATION_COUNT; d++) destination_count[d] <= '0;
    end else begin
      for (int d = 0; d < DESTINATION_COUNT; d++) begin
        if (drop_all || (close_push && close_destination == destination_t'(d)) ||
            (run_end && run_destination == destination_t'(d))) begin
          destination_valid[d] <= 1'b0;
        end else if ((open_push || run_claim) && free_index == destination_t'(d)) begin
          destination_valid[d] <= 1'b1;
        end
        if (run_end && run_destination == destination_t'(d)) begin
          destination_held[d] <= 1'b1;
        end else if (written_run && written_destination == destination_t'(d)) begin
          destination_held[d] <= 1'b0;
        end
        destination_count[d] <= destination_count[d] +
            count_t'((join_push || open_push) && touch_index == destination_t'(d) ||
                     run_push && run_destination == destination_t'(d)) -
            count_t'(status.occurrence_valid && status.occurrence_destination == destination_t'(d));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if ((open_push || run_claim) && free_index == destination_t'(d)) begin
        destination_address[d] <= action_row.address;
      end
    end
  end

  // closing entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing_valid <= '0;
    end else begin
      for (int c = 0; c < CLOSING_COUNT; c++) begin
        if ((close_push || run_end) && closing_free_index == closing_t'(c)) begin
          closing_valid[c] <= 1'b1;
        end else if (status.written_valid && status.written_closing == closing_t'(c)) begin
          closing_valid[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (close_push && closing_free_index == closing_t'(c)) begin
        closing_address[c] <= destination_address[close_destination];
        closing_run[c] <= 1'b0;
      end else if (run_end && closing_free_index == closing_t'(c)) begin
        closing_address[c] <= action_row.address;
        closing_run[c] <= 1'b1;
        closing_destination[c] <= run_destination;
        closing_slot[c] <= action_row.slot;
        closing_park[c] <= current_gradient;
        closing_momentum[c] <= action_row.momentum;
      end
    end
  end

  // gradient slots, freed with the last occurrence of each bag or by the datapath once a run's
  // parked row is applied, and cleared at the end of the job
  logic gradient_free;

  assign gradient_free = run_mode ? status.park_free :
      status.occurrence_valid && status.occurrence_bag_end;

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      gradient_head <= '0;
      gradient_tail <= '0;
      gradient_bags <= '0;
    end else begin
      if (gradient_push || run_claim) gradient_head <= next_slot(gradient_head, words);
      if (gradient_free) gradient_tail <= next_slot(gradient_tail, gradient_words);
      gradient_bags <= gradient_bags + RING_WIDTH'(gradient_push || run_claim) -
          RING_WIDTH'(gradient_free);
    end
  end

  always_ff @(posedge clk) begin
    if (gradient_push || run_claim) begin
      current_gradient <= gradient_head;
      gradient_words   <= words;
    end
  end

  // end of stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_done <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) port_done[s] <= finish && action_row.slot == slot_t'(s);
    end
  end

  assign busy = compare_valid || action_valid || queue_valid || close.valid ||
      |destination_valid || |destination_held || |closing_valid || !counts_zero ||
      gradient_bags != '0;

endmodule
