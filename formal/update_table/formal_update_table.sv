module formal_update_table #(
    parameter bit RUN_JOBS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic offer,
    input logic offer_first,
    input logic offer_last,
    input logic offer_marker,
    input logic [2:0] offer_row,
    input logic row_ready,
    input logic close_ready,
    input logic step_done,
    input logic written,
    input logic written_pick,
    input logic port_idle,
    input logic abort,
    input logic park_free,
    input logic next_adagrad,
    input mk_pkg::dim_t next_dim,
    input mk_pkg::slot_t next_slot
);

  import mk_pkg::*;

  localparam int unsigned DESTINATION_COUNT = 4;
  localparam int unsigned CLOSING_COUNT = 2;
  localparam int unsigned STEP_DEPTH = 4;

  typedef logic [$clog2(DESTINATION_COUNT)-1:0] destination_index_t;
  typedef logic [$clog2(CLOSING_COUNT)-1:0] closing_index_t;
  typedef logic [$clog2(STEP_DEPTH)-1:0] step_index_t;
  typedef logic [$clog2(STEP_DEPTH):0] step_count_t;

  mk_job_if jobs ();
  mk_row_if row ();
  mk_close_if close ();
  mk_update_status_if status ();
  logic occurrence_ready;
  row_request_t occurrence;
  logic [JOB_SLOTS-1:0] port_done;
  logic busy;

  // the job in the table, one at a time as in a scatter-add job
  logic job_started;
  logic job_ending;
  logic job_aborted;
  slot_t job_slot;
  dim_t job_dim;
  logic job_adagrad;
  logic job_adagrad_chosen;
  logic [4:0] words;

  assign words = bag_words(job_dim);
  assign job_adagrad = RUN_JOBS && job_adagrad_chosen;

  assign jobs.active = '1;
  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_job
    assign jobs.aborted[slot] = job_aborted && job_slot == slot_t'(slot);

    always_comb begin
      jobs.job[slot] = '0;
      jobs.job[slot].scatter = 1'b1;
      jobs.job[slot].table_desc.dim = job_dim;
      jobs.job[slot].adagrad = job_adagrad;
    end
  end

  // Row addresses above bit 2, the gradient address, the weight, bytes and format are tied off,
  // because no property reads them. Eight rows are enough to fill the four destinations and both
  // closing entries and still offer a new one. The momentum of row r is word 8 + r, apart from
  // every row.
  address_t occurrence_momentum;

  assign occurrence_momentum = address_t'({1'b1, offer_row});

  always_comb begin
    occurrence = '0;
    occurrence.slot = job_slot;
    occurrence.first_row = offer_first;
    occurrence.last_row = offer_last;
    occurrence.marker = offer_marker;
    occurrence.address = address_t'(offer_row);
  end

  mk_update_table #(
      .DESTINATION_COUNT(DESTINATION_COUNT),
      .CLOSING_COUNT(CLOSING_COUNT)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .occurrence_valid(offer),
      .occurrence_ready(occurrence_ready),
      .occurrence(occurrence),
      .occurrence_gradient('0),
      .occurrence_momentum(occurrence_momentum),
      .row(row),
      .close(close),
      .status(status),
      .port_idle(port_idle),
      .port_done(port_done),
      .busy(busy)
  );

  // reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // job sequence: occurrences, the end-of-stream marker, then nothing until the table reports
  // the job done
  logic accepted;
  logic in_bag;

  assign accepted = rst_n && offer && occurrence_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_started <= 1'b0;
      job_ending <= 1'b0;
      job_aborted <= 1'b0;
      in_bag <= 1'b0;
    end else if (port_done != '0) begin
      job_started <= 1'b0;
      job_ending <= 1'b0;
      job_aborted <= 1'b0;
      in_bag <= 1'b0;
    end else begin
      if (accepted) job_started <= 1'b1;
      if (accepted && offer_marker) job_ending <= 1'b1;
      if (abort) job_aborted <= 1'b1;
      if (accepted && !offer_marker) in_bag <= !offer_last;
    end
  end

  // slot and dimension chosen freely while no occurrence is offered between jobs
  always_ff @(posedge clk) begin
    if (!rst_n || (!job_started && !offer)) begin
      job_slot <= next_slot;
      job_dim <= next_dim;
      job_adagrad_chosen <= next_adagrad;
    end
  end

  always_comb begin
    assume (32'(next_dim) >= MIN_DIM && 32'(next_dim) <= MAX_DIM);
  end

  // occurrences held until taken, bags opened by their first occurrence and ended by their last
  // one, and after an abort any subset of the stream
  logic offer_waiting;
  logic [5:0] offer_held;
  logic [2:0] run_row;

  always_ff @(posedge clk) begin
    if (accepted && !offer_marker && offer_first) run_row <= offer_row;
  end

  always_ff @(posedge clk) begin
    offer_waiting <= rst_n && offer && !occurrence_ready;
    offer_held <= {offer_first, offer_last, offer_marker, offer_row};
  end

  always_comb begin
    if (!initial_cycle && rst_n && offer_waiting) begin
      assume (offer && {offer_first, offer_last, offer_marker, offer_row} == offer_held);
    end
    if (rst_n && offer) begin
      assume (!job_ending);
      if (!job_aborted && !offer_marker) assume (offer_first == !in_bag);
      if (!job_aborted && offer_marker) assume (!in_bag);
      if (!job_aborted && !offer_marker && job_adagrad && in_bag) assume (offer_row == run_row);
    end
  end

  // steps issued to the reorder buffer and not yet written, in issue order
  logic step_issued;
  destination_index_t step_destination[STEP_DEPTH];
  logic step_bag_end[STEP_DEPTH];
  step_index_t step_read;
  step_count_t step_count;
  step_index_t step_write;

  assign row.ready = rst_n && row_ready && step_count != step_count_t'(STEP_DEPTH);
  assign row.entry = '0;
  assign row.follower = 1'b0;
  assign row.release_valid = 1'b0;
  assign row.release_entry = '0;
  assign step_issued = row.valid && row.ready &&
      (row.request.scatter.kind == ENTRY_OPEN || row.request.scatter.kind == ENTRY_JOIN ||
       row.request.scatter.kind == ENTRY_RUN_GRADIENT);
  assign step_write = step_read + step_index_t'(step_count);

  // a parking slot is freed at will in a run job while the ring holds one
  assign status.park_free = rst_n && park_free && job_adagrad && u_table.gradient_bags != '0;
  assign status.occurrence_valid = rst_n && step_done && step_count != '0;
  assign status.occurrence_destination = destination_t'(step_destination[step_read]);
  assign status.occurrence_bag_end = step_bag_end[step_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_read  <= '0;
      step_count <= '0;
    end else begin
      if (status.occurrence_valid) step_read <= step_read + 1'b1;
      step_count <= step_count + step_count_t'(step_issued) -
          step_count_t'(status.occurrence_valid);
    end
    if (step_issued) begin
      step_destination[step_write] <= destination_index_t'(row.request.scatter.destination);
      step_bag_end[step_write] <= row.request.last_row;
    end
  end

  // closes taken at will, and write responses in any order for rows whose close was taken
  logic [CLOSING_COUNT-1:0] write_pending;

  assign write_pending = u_table.u_mk_update_table_chk.write_pending;
  assign close.ready = rst_n && close_ready;
  assign status.written_valid = rst_n && written && write_pending[written_pick];
  assign status.written_closing = closing_t'(written_pick);

  // views of the table and its checker
  logic [DESTINATION_COUNT-1:0] valid;
  address_t destination_address[DESTINATION_COUNT];
  logic [9:0] count[DESTINATION_COUNT];
  logic [CLOSING_COUNT-1:0] closing_valid;
  address_t closing_address[CLOSING_COUNT];
  logic [9:0] issued[DESTINATION_COUNT];
  logic [DESTINATION_COUNT-1:0] owned;
  row_request_t queued[2];
  logic [1:0] queue_count;
  logic [DESTINATION_COUNT-1:0][DESTINATION_COUNT-1:0] older;

  assign valid = u_table.destination_valid;
  assign closing_valid = u_table.closing_valid;
  assign owned = u_table.u_mk_update_table_chk.owned;
  assign queue_count = u_table.u_queue.count;
  assign older = u_table.u_age.older;

  always_comb begin
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      destination_address[d] = u_table.destination_address[d];
      count[d] = u_table.destination_count[d];
      issued[d] = u_table.u_mk_update_table_chk.issued[d];
    end
    for (int c = 0; c < CLOSING_COUNT; c++) closing_address[c] = u_table.closing_address[c];
    for (int k = 0; k < 2; k++) queued[k] = u_table.u_mk_update_table_chk.queue_request[k];
  end

  function automatic logic row_closing(address_t address);
    logic found;
    found = 1'b0;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (closing_valid[c] && closing_address[c] == address) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic row_open(address_t address);
    logic found;
    found = 1'b0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (valid[d] && destination_address[d] == address) found = 1'b1;
    end
    return found;
  endfunction

  // the reorder buffer side: steps in flight against the checker's count of issued steps
  logic steps_bad;

  always_comb begin
    steps_bad = step_count > step_count_t'(STEP_DEPTH);
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      step_count_t here;
      here = '0;
      for (int k = 0; k < STEP_DEPTH; k++) begin
        step_index_t position;
        position = step_read + step_index_t'(k);
        if (step_count_t'(k) < step_count &&
            step_destination[position] == destination_index_t'(d)) begin
          here = here + 1'b1;
        end
      end
      if (issued[d] != 10'(here)) steps_bad = 1'b1;
    end
  end

  // the request queue: requests of the running job, each occurrence naming the destination that
  // holds its row, an open ahead of the joins of its destination
  logic queue_bad;

  always_comb begin
    queue_bad = queue_count > 2'd2 ||
        u_table.u_queue.write_pointer != (u_table.u_queue.read_pointer ^ queue_count[0]);
    for (int k = 0; k < 2; k++) begin
      destination_t d;
      destination_index_t index;
      logic holds_row;
      logic row_in_closing;
      d = queued[k].scatter.destination;
      index = destination_index_t'(d);
      holds_row = valid[index] ? destination_address[index] == queued[k].address : job_aborted;
      row_in_closing = row_closing(queued[k].address);
      if (2'(k) < queue_count) begin
        if (queued[k].slot != job_slot || !job_started || queued[k].marker ||
            queued[k].cacheable || queued[k].leader_valid ||
            !(queued[k].scatter.kind == ENTRY_GRADIENT || queued[k].scatter.kind == ENTRY_OPEN ||
              queued[k].scatter.kind == ENTRY_JOIN)) begin
          queue_bad = 1'b1;
        end
        if (queued[k].scatter.kind != ENTRY_GRADIENT) begin
          if (32'(d) >= DESTINATION_COUNT || 32'(queued[k].bag) != 32'(d) * 32'(words) ||
              (queued[k].scatter.kind == ENTRY_OPEN) != queued[k].first_row ||
              (queued[k].scatter.kind == ENTRY_JOIN) != queued[k].zero ||
              row_in_closing || !holds_row) begin
            queue_bad = 1'b1;
          end
          if (queued[k].scatter.kind == ENTRY_OPEN && owned[index]) queue_bad = 1'b1;
          if (queued[k].scatter.kind == ENTRY_JOIN && !owned[index] &&
              !(k == 1 && queued[0].scatter.kind == ENTRY_OPEN &&
                queued[0].scatter.destination == d)) begin
            queue_bad = 1'b1;
          end
        end
      end
    end
    if (queue_count == 2'd2 && queued[0].scatter.kind == ENTRY_OPEN &&
        queued[1].scatter.kind == ENTRY_OPEN &&
        queued[0].scatter.destination == queued[1].scatter.destination) begin
      queue_bad = 1'b1;
    end
  end

  // the compare and action stages against the table
  logic pipeline_bad;
  logic age_bad;

  always_comb begin
    logic joining;
    destination_t target;
    destination_index_t target_index;
    closing_index_t waiting_index;
    destination_index_t closed_index;
    closing_index_t closed_entry;
    address_t action_address;
    logic action_row_closing;
    logic waits_on_entry;
    joining = u_table.action_same || u_table.action_hit;
    target = u_table.action_same ? u_table.last_destination : u_table.action_destination;
    target_index = destination_index_t'(target);
    waiting_index = closing_index_t'(u_table.action_closing);
    closed_index = destination_index_t'(close.request.destination);
    closed_entry = closing_index_t'(close.request.closing);
    action_address = u_table.action_row.address;
    action_row_closing = row_closing(action_address);
    waits_on_entry = u_table.action_closing_hit && 32'(u_table.action_closing) < CLOSING_COUNT &&
        closing_valid[waiting_index] && closing_address[waiting_index] == action_address;
    pipeline_bad = 1'b0;

    if (u_table.compare_valid &&
        (u_table.compare_row.slot != job_slot || !job_started ||
         job_ending != u_table.compare_row.marker)) begin
      pipeline_bad = 1'b1;
    end
    if (u_table.action_valid && (u_table.action_row.slot != job_slot || !job_started)) begin
      pipeline_bad = 1'b1;
    end
    if (u_table.action_valid && u_table.action_row.marker &&
        (!job_ending || u_table.compare_valid)) begin
      pipeline_bad = 1'b1;
    end
    if (job_ending && port_done == '0 && !u_table.compare_valid &&
        !(u_table.action_valid && u_table.action_row.marker)) begin
      pipeline_bad = 1'b1;
    end

    // an occurrence in the action stage joins exactly when its row is open, and waits on the
    // closing entry that holds it
    if (u_table.action_valid && !u_table.action_row.marker && !job_aborted) begin
      if (joining && (32'(target) >= DESTINATION_COUNT || !valid[target_index] ||
                      destination_address[target_index] != action_address)) begin
        pipeline_bad = 1'b1;
      end
      if (!joining && row_open(action_address)) pipeline_bad = 1'b1;
      if (!joining && action_row_closing && !waits_on_entry) pipeline_bad = 1'b1;
    end
    if (u_table.action_valid && u_table.action_closing_hit &&
        (32'(u_table.action_closing) >= CLOSING_COUNT ||
         closing_valid[waiting_index] && closing_address[waiting_index] != action_address)) begin
      pipeline_bad = 1'b1;
    end

    // the held close, with the action stage behind it
    if (close.valid &&
        (!u_table.action_valid || 32'(close.request.destination) >= DESTINATION_COUNT ||
         32'(close.request.closing) >= CLOSING_COUNT || valid[closed_index] ||
         count[closed_index] != '0 || !owned[closed_index] || close.request.slot != job_slot ||
         32'(close.request.base) != 32'(close.request.destination) * 32'(words) ||
         close.request.words != words || !closing_valid[closed_entry] ||
         write_pending[closed_entry] || closing_address[closed_entry] != close.request.address)) begin
      pipeline_bad = 1'b1;
    end

    // the end of a job leaves the table empty, and so does the time between jobs, except for the
    // words of destinations an abort dropped, which the end of the job frees
    if (port_done != '0 || !job_started) begin
      if (u_table.compare_valid || u_table.action_valid || queue_count != '0 || close.valid ||
          valid != '0 || closing_valid != '0 || step_count != '0 ||
          (owned != '0 && !(port_done != '0 && job_aborted)) ||
          (port_done != '0 && (!job_ending || port_done != JOB_SLOTS'(1) << job_slot))) begin
        pipeline_bad = 1'b1;
      end
    end
    if (32'(job_dim) < MIN_DIM || 32'(job_dim) > MAX_DIM) pipeline_bad = 1'b1;

    // the harness runs scatter-add jobs only, so no run holds a destination or waits to close
    if (u_table.destination_held != '0 || u_table.u_ended.count != '0) pipeline_bad = 1'b1;
  end

  // the recency order is a total order
  always_comb begin
    age_bad = 1'b0;
    for (int i = 0; i < DESTINATION_COUNT; i++) begin
      for (int j = 0; j < DESTINATION_COUNT; j++) begin
        for (int k = 0; k < DESTINATION_COUNT; k++) begin
          if (i != j && j != k && i != k && older[i][j] && older[j][k] && !older[i][k]) begin
            age_bad = 1'b1;
          end
        end
      end
    end
  end

  // closing entries against the rows the checker keeps under write
  logic closing_bad;

  always_comb begin
    closing_bad = 1'b0;
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      logic close_held;
      close_held = close.valid && close.request.closing == closing_t'(c);
      if (closing_valid[c] != (write_pending[c] || close_held)) closing_bad = 1'b1;
      if (write_pending[c] &&
          u_table.u_mk_update_table_chk.write_row[c] != closing_address[c]) begin
        closing_bad = 1'b1;
      end
    end
  end

  // words owned by every open destination whose open has left the queue
  logic words_bad;

  always_comb begin
    words_bad = 1'b0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      logic open_queued;
      logic close_held;
      open_queued = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < queue_count && queued[k].scatter.kind == ENTRY_OPEN &&
            queued[k].scatter.destination == destination_t'(d)) begin
          open_queued = 1'b1;
        end
      end
      close_held = close.valid && close.request.destination == destination_t'(d);
      if (owned[d] && (open_queued ||
          32'(u_table.u_mk_update_table_chk.owned_base[d]) != d * 32'(words) ||
          u_table.u_mk_update_table_chk.owned_words[d] != words)) begin
        words_bad = 1'b1;
      end
      if (valid[d] && !open_queued && !owned[d]) words_bad = 1'b1;
      if (owned[d] && !valid[d] && !close_held && !job_aborted) words_bad = 1'b1;
    end
  end

  // reachability of the cases the properties are about
  logic [2:0] written_row;
  logic written_seen;
  logic [DESTINATION_COUNT-1:0] freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_seen <= 1'b0;
      freed <= '0;
    end else begin
      if (status.written_valid) begin
        written_seen <= 1'b1;
        written_row  <= closing_address[written_pick][2:0];
      end
      if (close.valid && close.ready)
        freed[destination_index_t'(close.request.destination)] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      all_destinations_open : cover (valid == '1);
      close_on_demand : cover (u_table.close_push && !u_table.action_row.marker);
      occurrence_waits_on_closing_row :
      cover (u_table.live && !u_table.need_gradient && u_table.waits);
      reopen_after_write :
      cover (u_table.open_push && written_seen && u_table.action_row.address == 48'(written_row));
      freed_words_claimed_again :
      cover (row.valid && row.ready && row.request.scatter.kind == ENTRY_OPEN &&
          freed[destination_index_t'(row.request.scatter.destination)]);
    end
  end

  // a row in two runs, the second opening after the first's closing entry is written
  logic [2:0] run_written_row;
  logic run_written_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_written_seen <= 1'b0;
    end else if (status.written_valid && u_table.closing_run[written_pick]) begin
      run_written_seen <= 1'b1;
      run_written_row  <= closing_address[written_pick][2:0];
    end
  end

  if (RUN_JOBS) begin : g_run_cover
    always_comb begin
      if (rst_n) begin
        row_in_two_runs :
        cover (u_table.run_claim && run_written_seen &&
            u_table.action_row.address == 48'(run_written_row));
        run_closed_behind_same_row : cover (u_table.close_forward);
        run_waits_on_closing_row :
        cover (u_table.live && u_table.run_mode && 2'(u_table.run_step) == 2'd0 &&
            u_table.closing_wait);
      end
    end
  end

  // Invariants of the cycle before, assumed by every task. A task proves its own group from all
  // of them, so the groups together close by induction on time.
  localparam int unsigned HELD = 18;

  logic [HELD-1:0] held;
  logic [HELD-1:0] held_before;

  assign held = ~{
    steps_bad,
    queue_bad,
    pipeline_bad,
    age_bad,
    closing_bad,
    words_bad,
    u_table.u_mk_update_table_chk.open_untouched,
    u_table.u_mk_update_table_chk.candidate_untouched,
    u_table.u_mk_update_table_chk.row_in_two_destinations,
    u_table.u_mk_update_table_chk.open_row_closing,
    u_table.u_mk_update_table_chk.row_in_two_closing,
    u_table.u_mk_update_table_chk.count_mismatch,
    u_table.u_mk_update_table_chk.closed_in_flight,
    u_table.u_mk_update_table_chk.closing_row_read,
    u_table.u_mk_update_table_chk.closing_row_opened,
    u_table.u_mk_update_table_chk.words_claimed_twice,
    u_table.u_mk_update_table_chk.words_used_unowned,
    u_table.u_mk_update_table_chk.words_freed_unowned
  };

  always_ff @(posedge clk) held_before <= rst_n ? held : '1;

  always_comb begin
    if (!initial_cycle) held_before_assumed : assume (&held_before);
  end

  always_comb begin
    if (rst_n) begin
      steps_consistent : assert (!steps_bad);
      queue_consistent : assert (!queue_bad);
      pipeline_consistent : assert (!pipeline_bad);
      age_ordered : assert (!age_bad);
      closing_consistent : assert (!closing_bad);
      words_consistent : assert (!words_bad);
    end
  end

  // Checked in reset cycles too, because the age order drives the close choice in every cycle
  // after the first reset edge.
  always_comb begin
    if (!initial_cycle) begin
      open_destinations_touched : assert (!u_table.u_mk_update_table_chk.open_untouched);
      idle_destinations_touched : assert (!u_table.u_mk_update_table_chk.candidate_untouched);
    end
  end

endmodule
