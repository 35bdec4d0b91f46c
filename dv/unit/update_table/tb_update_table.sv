module tb_update_table #(
    parameter int unsigned DESTINATION_COUNT = mk_pkg::DESTINATIONS,
    parameter int unsigned CLOSING_COUNT = mk_pkg::CLOSING_ROWS
);
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int PHASE_CYCLES = 300_000;
  localparam int RESET_CYCLES = 4;
  // requests the table may still issue once it sees an abort: its queue and the action stage
  localparam int AFTER_ABORT = 3;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // design under test
  mk_job_if jobs ();
  mk_row_if row ();
  mk_close_if close ();
  mk_update_status_if status ();
  logic occurrence_valid;
  logic occurrence_ready;
  row_request_t occurrence;
  address_t occurrence_gradient;
  address_t occurrence_momentum;
  logic port_idle;
  logic [JOB_SLOTS-1:0] port_done;
  logic busy;

  mk_update_table #(
      .DESTINATION_COUNT(DESTINATION_COUNT),
      .CLOSING_COUNT(CLOSING_COUNT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .occurrence_valid(occurrence_valid),
      .occurrence_ready(occurrence_ready),
      .occurrence(occurrence),
      .occurrence_gradient(occurrence_gradient),
      .occurrence_momentum(occurrence_momentum),
      .row(row),
      .close(close),
      .status(status),
      .port_idle(port_idle),
      .port_done(port_done),
      .busy(busy)
  );

  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;
  assign row.entry = '0;
  assign row.follower = 1'b0;
  assign row.release_valid = 1'b0;
  assign row.release_entry = '0;

  // random numbers
  longint unsigned rng;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[47:16];
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  // figures of the specification, written out here
  function automatic int spec_words(int dim);
    return (dim + 63) / 64;
  endfunction

  function automatic int spec_destinations(int dim);
    int limit = 128 / spec_words(dim);
    if (limit > 64) limit = 64;
    return limit < int'(DESTINATION_COUNT) ? limit : int'(DESTINATION_COUNT);
  endfunction

  function automatic int element_bytes(int format);
    return format == 0 ? 4 : 2;
  endfunction

  // the job, one at a time as in a scatter-add job
  typedef struct {
    int slot;
    int dim;
    int table_format;
    int gradient_format;
    longint unsigned base;
    int pitch;
    bit adagrad;
    longint unsigned momentum_base;
  } job_info_t;

  typedef struct {
    longint unsigned row;
    int bag;
    bit first;
    bit last;
    bit marker;
    int ordinal;
    longint unsigned gradient;
    logic [31:0] weight;
    bit drop;
  } item_t;

  job_info_t job;
  item_t items[$];
  int presented;
  bit presenting;
  bit aborted;
  longint abort_cycle;
  int total_of[longint unsigned];

  // run mode: the run being issued, destinations held until their writes are answered, and the
  // parking slots freed by the datapath in close order
  int run_expect;
  int run_destination;
  int run_park;
  typedef struct {
    int destination;
    int park;
    longint unsigned row;
  } ended_run_t;

  ended_run_t ended_runs[$];
  bit destination_held[DESTINATION_COUNT];
  int closing_destination[CLOSING_COUNT];
  int park_queue[$];
  longint park_due[$];
  bit hold_park;
  int runs;
  int parks_freed;
  int runs_total;
  int run_waits_total;

  function automatic longint unsigned address_of(longint unsigned row_index);
    return (job.base + row_index * longint'(job.pitch)) & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  function automatic longint unsigned row_from(address_t address);
    return (longint'(address) - job.base) / longint'(job.pitch);
  endfunction

  // bench model of the table, the datapath and the row writer
  typedef struct {
    entry_kind_e kind;
    int destination;
    longint unsigned row;
    int ordinal;
    int read;
    bit bag_end;
    longint accepted;
  } step_t;

  typedef struct {
    longint unsigned row;
    int value;
    longint due;
  } write_t;

  int memory[longint unsigned];
  bit destination_open[DESTINATION_COUNT];
  longint unsigned destination_row[DESTINATION_COUNT];
  int destination_in_flight[DESTINATION_COUNT];
  longint destination_touched[DESTINATION_COUNT];
  int destination_value[DESTINATION_COUNT];
  bit destination_releasing[DESTINATION_COUNT];
  bit closing_busy[CLOSING_COUNT];
  longint unsigned closing_row[CLOSING_COUNT];
  bit closing_taken[CLOSING_COUNT];
  step_t steps[$];
  write_t writes[CLOSING_COUNT];
  bit write_pending[CLOSING_COUNT];
  int expected_item;
  int gradient_bag;
  int gradient_slot;
  int live_slots[$];
  int live_bags[$];
  int requests_after_abort;
  bit done_seen;
  bit close_seen;
  int pulse_previous;
  int ready_run;
  bit slot_aborted[JOB_SLOTS];
  bit waiting_before;

  // knobs
  int source_percent;
  int row_percent;
  int close_percent;
  int step_percent;
  int idle_percent;
  int write_low;
  int write_high;
  bit hold_written;
  bit check_lru;
  bit launch_in_reset;

  // figures
  int opens;
  int joins;
  int gradients;
  int victim_closes;
  int end_closes;
  int waits_on_closing;
  int lru_checked;
  int opens_total;
  int joins_total;
  int closes_total;
  int waits_total;
  int drops_total;

  task automatic clear_models();
    items.delete();
    total_of.delete();
    memory.delete();
    steps.delete();
    live_slots.delete();
    live_bags.delete();
    presented = 0;
    presenting = 1'b0;
    aborted = 1'b0;
    abort_cycle = -1;
    expected_item = 0;
    gradient_bag = -1;
    gradient_slot = -1;
    requests_after_abort = 0;
    done_seen = 1'b0;
    close_seen = 1'b0;
    pulse_previous = -1;
    ready_run = 0;
    opens = 0;
    joins = 0;
    gradients = 0;
    victim_closes = 0;
    end_closes = 0;
    waits_on_closing = 0;
    run_expect = 0;
    run_destination = -1;
    run_park = -1;
    ended_runs.delete();
    park_queue.delete();
    park_due.delete();
    runs = 0;
    parks_freed = 0;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      destination_held[d] = 1'b0;
      destination_open[d] = 1'b0;
      destination_in_flight[d] = 0;
      destination_touched[d] = -1;
      destination_releasing[d] = 1'b0;
    end
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      closing_busy[c]  = 1'b0;
      closing_taken[c] = 1'b0;
      write_pending[c] = 1'b0;
    end
  endtask

  task automatic set_knobs(int source, int row_chance, int close_chance, int step_chance,
                           int idle_chance, int low, int high);
    source_percent = source;
    row_percent = row_chance;
    close_percent = close_chance;
    step_percent = step_chance;
    idle_percent = idle_chance;
    write_low = low;
    write_high = high;
  endtask

  task automatic set_job(int slot, int dim);
    job.slot = slot;
    job.dim = dim;
    job.table_format = pick(0, 2);
    job.gradient_format = pick(0, 2);
    job.base = {next_random(), next_random()} & 48'h7FFF_FFFF_FF00;
    job.pitch = 4 * pick(
        (element_bytes(
            job.table_format
        ) * dim + 3) / 4,
        (element_bytes(
            job.table_format) * dim + 3) / 4 + 32
    );
    for (int s = 0; s < JOB_SLOTS; s++) begin
      jobs.job[s] = '0;
      jobs.active[s] = 1'b0;
    end
    jobs.job[slot].scatter = 1'b1;
    jobs.job[slot].table_desc.dim = dim_t'(dim);
    jobs.job[slot].table_desc.format = row_format_e'(job.table_format);
    jobs.job[slot].table_desc.pitch = PITCH_WIDTH'(job.pitch);
    jobs.job[slot].table_desc.base = address_t'(job.base);
    jobs.job[slot].output_format = output_format_e'(job.gradient_format);
    jobs.active[slot] = 1'b1;
    job.adagrad = 1'b0;
    job.momentum_base = 0;
  endtask

  // an adagrad job: FP32, FP16 or BF16 rows and a momentum array of one FP32 word per row
  task automatic set_run_job(int slot, int dim);
    set_job(slot, dim);
    job.adagrad = 1'b1;
    job.momentum_base = {next_random(), next_random()} & 48'h3FFF_FFFF_FFFC;
    jobs.job[slot].scatter = 1'b0;
    jobs.job[slot].adagrad = 1'b1;
    jobs.job[slot].table_desc.momentum_base = address_t'(job.momentum_base);
  endtask

  function automatic longint unsigned momentum_of(longint unsigned row_index);
    return (job.momentum_base + 4 * row_index) & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  // one run of a row, each position with its own gradient vector and weight
  task automatic add_run(longint unsigned row_index, int positions, int drop_percent);
    if (!total_of.exists(row_index)) total_of[row_index] = 0;
    total_of[row_index]++;
    for (int i = 0; i < positions; i++) begin
      item_t item;
      item.row = row_index;
      item.bag = pick(0, 1000);
      item.first = i == 0;
      item.last = i == positions - 1;
      item.marker = 1'b0;
      item.ordinal = total_of[row_index];
      item.gradient = {next_random(), next_random()} & 48'h7FFF_FFFF_FFC0;
      item.weight = chance(50) ? 32'h3F80_0000 : next_random();
      item.drop = chance(drop_percent);
      items.push_back(item);
    end
  endtask

  // one bag of the given rows, appended to the stream
  task automatic add_bag(longint unsigned rows[$]);
    int bag = items.size() == 0 ? 0 : items[$].bag + 1;
    longint unsigned gradient = {next_random(), next_random()} & 48'h7FFF_FFFF_FFC0;
    foreach (rows[i]) begin
      item_t item;
      if (!total_of.exists(rows[i])) total_of[rows[i]] = 0;
      total_of[rows[i]]++;
      item.row = rows[i];
      item.bag = bag;
      item.first = i == 0;
      item.last = i == rows.size() - 1;
      item.marker = 1'b0;
      item.ordinal = total_of[rows[i]];
      item.gradient = gradient;
      item.weight = chance(50) ? 32'h3F80_0000 : next_random();
      item.drop = 1'b0;
      items.push_back(item);
    end
  endtask

  task automatic add_end();
    item_t item;
    item = '{
        row: 0,
        bag: -1,
        first: 1'b1,
        last: 1'b1,
        marker: 1'b1,
        ordinal: 0,
        gradient: 0,
        weight: 32'h3F80_0000,
        drop: 1'b0
    };
    items.push_back(item);
  endtask

  function automatic row_request_t item_request(item_t item);
    row_request_t request;
    request = '0;
    request.slot = slot_t'(job.slot);
    request.first_row = item.first;
    request.last_row = item.last;
    request.marker = item.marker;
    request.address = item.marker ? '0 : address_t'(address_of(item.row));
    request.bytes = row_bytes_t'(job.dim * element_bytes(job.table_format));
    request.format = row_format_e'(job.table_format);
    request.weight = item.weight;
    request.zero = item.drop;
    return request;
  endfunction

  // the index of the item the next request must stand for, past those an abort dropped
  function automatic int next_live_item();
    int index = expected_item;
    while (index < items.size() && items[index].marker) index++;
    return index;
  endfunction

  // The least recently touched open destination with nothing in flight, as the table saw it when it
  // decided. Every request it had issued by then has been taken once the close shows with the
  // reorder buffer ready on both edges, and the last edge's pulse came after the decision.
  function automatic int predict_victim();
    int victim = -1;
    for (int d = 0; d < DESTINATION_COUNT; d++) begin
      if (destination_open[d] && destination_in_flight[d] + (d == pulse_previous ? 1 : 0) == 0 &&
          (victim < 0 || destination_touched[d] < destination_touched[victim])) begin
        victim = d;
      end
    end
    return victim;
  endfunction

  function automatic bit row_closing(longint unsigned row_index);
    for (int c = 0; c < CLOSING_COUNT; c++) begin
      if (closing_busy[c] && closing_row[c] == row_index) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slots_overlap(int base, int words);
    foreach (live_slots[i]) begin
      if (base < live_slots[i] + words && live_slots[i] < base + words) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a request of an adagrad job: momentum, row and a gradient entry per position for each run
  task automatic check_run_request(row_request_t request);
    int words = spec_words(job.dim);
    int index;
    int d = int'(request.scatter.destination);
    int p = int'(request.scatter.gradient);
    item_t item;
    if (request.slot != slot_t'(job.slot)) $fatal(1, "request for slot %0d", request.slot);
    if (request.cacheable || request.marker || request.leader_valid) begin
      $fatal(1, "run request with cacheable, marker or leader set");
    end
    if (aborted && cycle > abort_cycle + 1) begin
      requests_after_abort++;
      if (requests_after_abort > AFTER_ABORT) $fatal(1, "requests go on after the abort");
    end
    index = next_live_item();
    if (index >= items.size()) $fatal(1, "request with no position left");
    item = items[index];
    if (d >= spec_destinations(job.dim)) $fatal(1, "destination %0d past the limit", d);
    if (int'(request.bag) != d * words) $fatal(1, "destination %0d at word %0d", d, request.bag);

    case (run_expect)
      0: begin
        if (!item.first) $fatal(1, "run start expected at a position that continues a run");
        if (request.scatter.kind != ENTRY_MOMENTUM) begin
          $fatal(1, "run of row %0d starts with an entry of kind %0d", item.row,
                 request.scatter.kind);
        end
        if (request.address != address_t'(momentum_of(
                item.row
            )) || int'(request.bytes) != 4 || request.format != FORMAT_FP32 || request.zero) begin
          $fatal(1, "momentum read of row %0d: address %h, %0d bytes", item.row, request.address,
                 request.bytes);
        end
        if (destination_open[d] || destination_held[d]) begin
          $fatal(1, "destination %0d claimed while it is taken", d);
        end
        if (p + words > int'(GRADIENT_WORDS)) $fatal(1, "parking slot %0d of %0d words", p, words);
        if (slots_overlap(p, words)) $fatal(1, "parking slot %0d overlaps a live one", p);
        if (row_closing(item.row))
          $fatal(1, "momentum of row %0d read while it is closing", item.row);
        if ((memory.exists(item.row) ? memory[item.row] : 0) != item.ordinal - 1) begin
          $fatal(1, "run %0d of row %0d reads before the previous run is written", item.ordinal,
                 item.row);
        end
        destination_open[d] = 1'b1;
        destination_row[d] = item.row;
        run_destination = d;
        run_park = p;
        live_slots.push_back(p);
        opens++;
        runs++;
        run_expect = 1;
      end
      1: begin
        if (request.scatter.kind != ENTRY_PARK || d != run_destination || p != run_park) begin
          $fatal(1, "row read of a run: kind %0d, destination %0d, slot %0d", request.scatter.kind,
                 d, p);
        end
        if (request.address != address_t'(address_of(
                item.row
            )) || int'(request.bytes) != job.dim * element_bytes(
                job.table_format
            ) || int'(request.format) != job.table_format || request.zero) begin
          $fatal(1, "row read of row %0d differs", item.row);
        end
        if (row_closing(item.row)) $fatal(1, "row %0d read while it is closing", item.row);
        run_expect = 2;
      end
      default: begin
        if (request.scatter.kind != ENTRY_RUN_GRADIENT || d != run_destination || p != run_park) begin
          $fatal(1, "gradient entry of a run: kind %0d, destination %0d, slot %0d",
                 request.scatter.kind, d, p);
        end
        if (request.address != address_t'(item.gradient) ||
            int'(request.bytes) != job.dim * element_bytes(
                job.gradient_format
            ) || int'(request.format) != job.gradient_format || request.weight != item.weight ||
                request.zero != item.drop || request.last_row != item.last ||
                request.first_row != item.first) begin
          $fatal(1, "gradient entry of row %0d position %0d differs", item.row, index);
        end
        if (item.drop) joins++;
        expected_item = index + 1;
        destination_in_flight[d]++;
        steps.push_back('{kind: ENTRY_RUN_GRADIENT, destination: d, row: item.row, ordinal: 0,
                        read: 0, bag_end: 0, accepted: cycle});
        // the run's last position ends it, and the close follows once its steps are written
        if (item.last) begin
          ended_runs.push_back('{destination: d, park: p, row: item.row});
          destination_open[d] = 1'b0;
          destination_held[d] = 1'b1;
        end
        run_expect = item.last ? 0 : 2;
      end
    endcase
  endtask

  // a request accepted by the reorder buffer
  task automatic check_request(row_request_t request);
    int words = spec_words(job.dim);
    int index;
    item_t item;
    if (job.adagrad) begin
      check_run_request(request);
      return;
    end
    if (request.slot != slot_t'(job.slot)) $fatal(1, "request for slot %0d", request.slot);
    if (request.cacheable || request.marker || request.leader_valid) begin
      $fatal(1, "scatter request with cacheable, marker or leader set");
    end
    if (aborted && cycle > abort_cycle + 1) begin
      requests_after_abort++;
      if (requests_after_abort > AFTER_ABORT) $fatal(1, "requests go on after the abort");
    end
    index = next_live_item();
    if (index >= items.size()) $fatal(1, "request with no occurrence left");
    item = items[index];

    if (request.scatter.kind == ENTRY_GRADIENT) begin
      if (!item.first || gradient_bag == item.bag) $fatal(1, "gradient load for no new bag");
      if (request.address != address_t'(item.gradient)) $fatal(1, "gradient address differs");
      if (int'(request.bytes) != job.dim * element_bytes(
              job.gradient_format
          ) || int'(request.format) != job.gradient_format || request.zero) begin
        $fatal(1, "gradient load bytes, format or zero wrong");
      end
      if (int'(request.bag) != int'(request.scatter.gradient) ||
          int'(request.scatter.gradient) + words > int'(GRADIENT_WORDS)) begin
        $fatal(1, "gradient slot %0d of %0d words", request.scatter.gradient, words);
      end
      if (slots_overlap(int'(request.scatter.gradient), words)) begin
        $fatal(1, "gradient slot %0d overlaps a live bag", request.scatter.gradient);
      end
      gradient_bag  = item.bag;
      gradient_slot = int'(request.scatter.gradient);
      live_slots.push_back(gradient_slot);
      live_bags.push_back(item.bag);
      gradients++;
      steps.push_back('{kind: ENTRY_GRADIENT, destination: 0, row: 0, ordinal: 0, read: 0,
                      bag_end: 0, accepted: cycle});
      return;
    end

    // occurrences, joining the open row or opening an absent one
    begin
      int d = int'(request.scatter.destination);
      longint unsigned row_index = row_from(request.address);
      if (gradient_bag != item.bag) $fatal(1, "occurrence before its bag's gradient load");
      if (int'(request.scatter.gradient) != gradient_slot)
        $fatal(1, "occurrence names slot %0d", request.scatter.gradient);
      if (request.address != address_t'(address_of(item.row))) begin
        $fatal(1, "request for row %0d, expected row %0d", row_index, item.row);
      end
      if (request.weight != item.weight || request.last_row != item.last ||
          int'(request.format) != job.table_format ||
          int'(request.bytes) != job.dim * element_bytes(
              job.table_format
          )) begin
        $fatal(1, "occurrence fields differ for row %0d", item.row);
      end
      if (d >= spec_destinations(job.dim)) $fatal(1, "destination %0d past the limit", d);
      if (int'(request.bag) != d * words) $fatal(1, "destination %0d at word %0d", d, request.bag);
      if (row_closing(item.row)) $fatal(1, "row %0d used while it is closing", item.row);

      if (request.scatter.kind == ENTRY_JOIN) begin
        if (!destination_open[d] || destination_row[d] != item.row) begin
          $fatal(1, "join of destination %0d that does not hold row %0d", d, item.row);
        end
        if (!request.zero || request.first_row) $fatal(1, "join reads");
        joins++;
      end else if (request.scatter.kind == ENTRY_OPEN) begin
        for (int j = 0; j < DESTINATION_COUNT; j++) begin
          if (destination_open[j] && destination_row[j] == item.row) begin
            $fatal(1, "row %0d opened again while open in destination %0d", item.row, j);
          end
        end
        if (destination_open[d] || destination_releasing[d])
          $fatal(1, "destination %0d opened while taken", d);
        if (request.zero || !request.first_row) $fatal(1, "open without a read");
        destination_open[d] = 1'b1;
        destination_row[d]  = item.row;
        opens++;
      end else begin
        $fatal(1, "request of kind %0d", request.scatter.kind);
      end
      destination_in_flight[d]++;
      destination_touched[d] = cycle;
      steps.push_back('{kind: request.scatter.kind, destination: d, row: item.row,
                      ordinal: item.ordinal, read: memory.exists(item.row) ? memory[item.row] : 0,
                      bag_end: item.last, accepted: cycle});
      expected_item = index + 1;
    end
  endtask

  // a run's close as it first shows, in run order once the run's last step is written
  task automatic note_run_close(close_request_t request);
    int d = int'(request.destination);
    int c = int'(request.closing);
    int words = spec_words(job.dim);
    ended_run_t ended;
    if (!request.adagrad) $fatal(1, "close of a run without the adagrad flag");
    if (ended_runs.size() == 0) $fatal(1, "close of destination %0d before its run ended", d);
    ended = ended_runs.pop_front();
    if (d != ended.destination || int'(request.park) != ended.park) begin
      $fatal(1, "close of destination %0d slot %0d, the oldest ended run holds %0d slot %0d", d,
             request.park, ended.destination, ended.park);
    end
    if (destination_in_flight[d] != 0) begin
      $fatal(1, "close of destination %0d with %0d steps in flight", d, destination_in_flight[d]);
    end
    if (request.address != address_t'(address_of(
            ended.row
        )) || request.momentum_address != address_t'(momentum_of(
            ended.row
        ))) begin
      $fatal(1, "close of destination %0d names another row or momentum", d);
    end
    if (int'(request.base) != d * words || int'(request.words) != words) begin
      $fatal(1, "close of destination %0d at word %0d of %0d", d, request.base, request.words);
    end
    if (closing_busy[c]) $fatal(1, "closing entry %0d reused before its written pulse", c);
    closing_busy[c] = 1'b1;
    closing_row[c] = ended.row;
    closing_destination[c] = d;
    end_closes++;
  endtask

  task automatic check_run_close(close_request_t request);
    int c = int'(request.closing);
    if (closing_taken[c]) $fatal(1, "closing entry %0d taken twice", c);
    closing_taken[c] = 1'b1;
    writes[c] = '{
        row: closing_row[c],
        value: memory_next(closing_row[c]),
        due: cycle + pick(write_low, write_high)
    };
    write_pending[c] = 1'b1;
    park_queue.push_back(int'(request.park));
    park_due.push_back(cycle + pick(1, 40));
  endtask

  function automatic int memory_next(longint unsigned row_index);
    return (memory.exists(row_index) ? memory[row_index] : 0) + 1;
  endfunction

  // a close taken by the datapath
  task automatic check_close(close_request_t request);
    int d = int'(request.destination);
    int c = int'(request.closing);
    int words = spec_words(job.dim);
    if (job.adagrad) begin
      check_run_close(request);
      return;
    end
    if (!destination_releasing[d]) $fatal(1, "close of destination %0d that was not closed", d);
    if (destination_in_flight[d] != 0)
      $fatal(1, "close of destination %0d with steps in flight", d);
    foreach (steps[i]) begin
      if (steps[i].kind != ENTRY_GRADIENT && steps[i].destination == d) begin
        $fatal(1, "close of destination %0d before its steps", d);
      end
    end
    if (int'(request.base) != d * words || int'(request.words) != words) begin
      $fatal(1, "close of destination %0d at word %0d of %0d", d, request.base, request.words);
    end
    if (closing_taken[c]) $fatal(1, "closing entry %0d taken twice", c);
    closing_taken[c] = 1'b1;
    destination_releasing[d] = 1'b0;
    writes[c] = '{
        row: closing_row[c],
        value: destination_value[d],
        due: cycle + pick(write_low, write_high)
    };
    write_pending[c] = 1'b1;
  endtask

  // a close as it first shows, with the destination's row moving to its closing entry
  task automatic note_close(close_request_t request);
    int d = int'(request.destination);
    int c = int'(request.closing);
    bit live_left = 1'b0;
    if (job.adagrad) begin
      note_run_close(request);
      return;
    end
    for (int i = next_live_item(); i < items.size(); i++) if (!items[i].marker) live_left = 1'b1;
    if (!destination_open[d]) $fatal(1, "close of destination %0d that is not open", d);
    if (closing_busy[c]) $fatal(1, "closing entry %0d reused before its written pulse", c);
    if (request.address != address_t'(address_of(destination_row[d]))) begin
      $fatal(1, "close of destination %0d names another row", d);
    end
    // With the reorder buffer ready on the last two edges every request issued before the
    // decision has been taken, so the items left tell a victim from a close at the end of stream.
    begin
      automatic int free = 0;
      for (int j = 0; j < spec_destinations(job.dim); j++) if (!destination_open[j]) free++;
      if (ready_run >= 2 && free != 0 && presented != items.size()) begin
        $fatal(1, "destination %0d closed with %0d free before the end of stream", d, free);
      end
      if (ready_run >= 2 && live_left && !aborted) begin
        if (free != 0) $fatal(1, "destination %0d closed with %0d free", d, free);
        if (check_lru) begin
          automatic int victim = predict_victim();
          if (victim != d) begin
            $fatal(1, "destination %0d closed, least recently joined idle is %0d", d, victim);
          end
          lru_checked++;
        end
        victim_closes++;
      end else if (free != 0 || !live_left) begin
        end_closes++;
      end else begin
        victim_closes++;
      end
    end
    closing_busy[c] = 1'b1;
    closing_row[c] = destination_row[d];
    destination_open[d] = 1'b0;
    destination_releasing[d] = 1'b1;
  endtask

  // one completed occurrence, applied to its destination in issue order
  task automatic complete_step(step_t step);
    int base;
    if (step.kind == ENTRY_RUN_GRADIENT) begin
      destination_in_flight[step.destination]--;
      return;
    end
    if (step.kind == ENTRY_OPEN) begin
      int now = memory.exists(step.row) ? memory[step.row] : 0;
      if (now != step.read) $fatal(1, "row %0d written while its opening read was out", step.row);
      if (row_closing(step.row)) $fatal(1, "row %0d closing under its opening read", step.row);
      base = step.read;
    end else begin
      if (!destination_open[step.destination] || destination_row[step.destination] != step.row) begin
        $fatal(1, "join applied to destination %0d that holds another row", step.destination);
      end
      base = destination_value[step.destination];
    end
    if (!aborted) begin
      if (base + 1 != step.ordinal) begin
        $fatal(1, "update %0d of row %0d applied on value %0d", step.ordinal, step.row, base);
      end
      destination_value[step.destination] = step.ordinal;
    end else if (step.kind == ENTRY_OPEN) begin
      destination_value[step.destination] = step.read;
    end
    destination_in_flight[step.destination]--;
    if (step.bag_end) begin
      if (live_bags.size() == 0) $fatal(1, "bag end with no live gradient slot");
      void'(live_bags.pop_front());
      void'(live_slots.pop_front());
    end
  endtask

  // streamer, reorder buffer, datapath and writer models
  always @(posedge clk) begin
    if (rst_n) begin
      // handshakes of this edge
      if (occurrence_valid && occurrence_ready) begin
        presented++;
        presenting = 1'b0;
      end

      if (row.valid && row.ready) check_request(row.request);
      ready_run = row.ready ? ready_run + 1 : 0;

      if (close.valid && !close_seen) note_close(close.request);
      close_seen = close.valid && !close.ready;
      if (close.valid && close.ready) check_close(close.request);

      pulse_previous = -1;
      if (status.occurrence_valid) begin
        step_t step;
        while (steps.size() != 0 && steps[0].kind == ENTRY_GRADIENT) void'(steps.pop_front());
        if (steps.size() == 0) $fatal(1, "occurrence pulse with nothing in flight");
        step = steps.pop_front();
        if (int'(status.occurrence_destination) != step.destination) $fatal(1, "pulse mismatch");
        complete_step(step);
        pulse_previous = step.destination;
      end

      // gradient loads leave the datapath without a pulse
      while (steps.size() != 0 && steps[0].kind == ENTRY_GRADIENT && steps[0].accepted < cycle &&
             chance(
          step_percent
      )) begin
        void'(steps.pop_front());
      end

      if (status.written_valid) begin
        automatic int c = int'(status.written_closing);
        if (!write_pending[c]) $fatal(1, "written pulse for idle entry %0d", c);
        memory[writes[c].row] = writes[c].value;
        write_pending[c] = 1'b0;
        closing_busy[c] = 1'b0;
        closing_taken[c] = 1'b0;
        if (job.adagrad) destination_held[closing_destination[c]] = 1'b0;
      end

      if (port_done != '0) begin
        if (port_done != JOB_SLOTS'(1) << job.slot) $fatal(1, "port_done %b", port_done);
        if (done_seen) $fatal(1, "port_done twice");
        if (presented != items.size()) $fatal(1, "port_done before the end of stream");
        if (steps.size() != 0) $fatal(1, "port_done with steps in flight");
        for (int c = 0; c < CLOSING_COUNT; c++) begin
          if (closing_busy[c] || write_pending[c]) $fatal(1, "port_done with row writes open");
        end
        for (int d = 0; d < DESTINATION_COUNT; d++) begin
          if (!aborted && (destination_open[d] || destination_releasing[d])) begin
            $fatal(1, "port_done with destination %0d open", d);
          end
          if (destination_held[d]) $fatal(1, "port_done with destination %0d held", d);
          destination_open[d] = 1'b0;
        end
        foreach (total_of[row_index]) begin
          automatic int value = memory.exists(row_index) ? memory[row_index] : 0;
          if (aborted ? value > total_of[row_index] : value != total_of[row_index]) begin
            $fatal(1, "row %0d holds %0d of its %0d updates", row_index, value,
                   total_of[row_index]);
          end
        end
        done_seen = 1'b1;
      end

      // abort injection
      if (!aborted && abort_cycle >= 0 && cycle >= abort_cycle) begin
        automatic item_t kept[$];
        aborted = 1'b1;
        abort_cycle = cycle;
        slot_aborted[job.slot] = 1'b1;
        for (int i = 0; i < items.size(); i++) begin
          if (i < presented + (presenting ? 1 : 0) || items[i].marker || chance(20)) begin
            kept.push_back(items[i]);
          end
        end
        items = kept;
      end

      // next cycle's inputs
      for (int s = 0; s < JOB_SLOTS; s++) jobs.aborted[s] <= slot_aborted[s];
      if (!presenting && presented < items.size() && chance(source_percent)) presenting = 1'b1;
      occurrence_valid <= presenting;
      if (presenting) begin
        occurrence <= item_request(items[presented]);
        occurrence_gradient <= address_t'(items[presented].gradient);
        occurrence_momentum <= address_t'(momentum_of(items[presented].row));
      end

      row.ready <= chance(row_percent);

      // parking slots freed in close order, some time after each close
      status.park_free <= 1'b0;
      if (park_queue.size() != 0 && park_due[0] < cycle && !hold_park && chance(step_percent)) begin
        status.park_free <= 1'b1;
        void'(park_queue.pop_front());
        void'(park_due.pop_front());
        if (live_slots.size() == 0) $fatal(1, "parking slot freed with none live");
        void'(live_slots.pop_front());
        parks_freed++;
      end
      close.ready <= chance(close_percent);

      status.occurrence_valid <= 1'b0;
      begin
        automatic int first_step = 0;
        while (first_step < steps.size() && steps[first_step].kind == ENTRY_GRADIENT) first_step++;
        if (first_step < steps.size() && steps[first_step].accepted < cycle && chance(
                step_percent
            )) begin
          status.occurrence_valid <= 1'b1;
          status.occurrence_destination <= destination_t'(steps[first_step].destination);
          status.occurrence_bag_end <= steps[first_step].bag_end;
        end
      end

      // write responses in any order, one a cycle
      status.written_valid <= 1'b0;
      if (!hold_written) begin
        automatic int offset = pick(0, CLOSING_COUNT - 1);
        for (int k = 0; k < CLOSING_COUNT; k++) begin
          automatic int c = (offset + k) % CLOSING_COUNT;
          if (write_pending[c] && writes[c].due <= cycle) begin
            status.written_valid   <= 1'b1;
            status.written_closing <= closing_t'(c);
            writes[c].due = longint'(WATCHDOG_CYCLES) * 2;
            break;
          end
        end
      end

      begin
        automatic bit idle = steps.size() == 0;
        for (int c = 0; c < CLOSING_COUNT; c++) if (write_pending[c]) idle = 1'b0;
        if (park_queue.size() != 0) idle = 1'b0;
        port_idle <= idle && chance(idle_percent);
      end
    end else begin
      // the source may offer its first occurrence while reset is still asserted
      occurrence_valid <= launch_in_reset && presenting;
      if (launch_in_reset && presenting) begin
        occurrence <= item_request(items[presented]);
        occurrence_gradient <= address_t'(items[presented].gradient);
        occurrence_momentum <= address_t'(momentum_of(items[presented].row));
      end
      for (int s = 0; s < JOB_SLOTS; s++) jobs.aborted[s] <= slot_aborted[s];
      status.park_free <= 1'b0;
      row.ready <= 1'b0;
      close.ready <= 1'b0;
      status.occurrence_valid <= 1'b0;
      status.written_valid <= 1'b0;
      port_idle <= 1'b0;
    end
  end

  // runs the stream to its end
  task automatic finish_phase(string name);
    longint start = cycle;
    while (!done_seen || busy) begin
      @(posedge clk);
      if (cycle - start > PHASE_CYCLES) begin
        $fatal(1, "%s: no progress, %0d of %0d occurrences taken, busy %0b", name, presented,
               items.size(), busy);
      end
    end
    repeat (4) @(posedge clk);
    if (busy || row.valid || close.valid) $fatal(1, "%s: table not idle at the end", name);
    if (!aborted && expected_item != items.size() - 1) begin
      $fatal(1, "%s: %0d occurrences issued of %0d", name, expected_item, items.size() - 1);
    end
    opens_total += opens;
    joins_total += joins;
    closes_total += victim_closes + end_closes;
    waits_total += waits_on_closing;
    if (aborted) drops_total += items.size() - 1 - expected_item;
    slot_aborted[job.slot] = 1'b0;
    $display(
        "%s: %0d occurrences, %0d opens, %0d joins, %0d gradients, %0d + %0d closes, %0d waits in %0d cycles",
        name, items.size() - 1, opens, joins, gradients, victim_closes, end_closes,
        waits_on_closing, cycle - start);
  endtask

  // occurrences that found their row closing, counted from the design's action stage
  always @(posedge clk) begin
    if (rst_n && u_dut.action_valid && u_dut.waits && !waiting_before) waits_on_closing++;
    waiting_before = rst_n && u_dut.action_valid && u_dut.waits;
  end

  function automatic int count_kind(int first, int last, longint unsigned row_index);
    int n = 0;
    for (int i = first; i < last; i++) if (!items[i].marker && items[i].row == row_index) n++;
    return n;
  endfunction

  // phases
  task automatic start_phase(int slot, int dim);
    clear_models();
    set_job(slot, dim);
  endtask

  task automatic phase_same_row();
    start_phase(0, 64);
    set_knobs(100, 100, 100, 50, 100, 1, 20);
    check_lru = 1'b0;
    for (int b = 0; b < 3; b++) begin
      longint unsigned rows[$];
      for (int i = 0; i < 20; i++) rows.push_back(5);
      add_bag(rows);
    end
    add_end();
    finish_phase("every index the same row");
    if (opens != 1 || joins != 59 || gradients != 3 || victim_closes != 0 || end_closes != 1) begin
      $fatal(1, "same row: %0d opens, %0d joins, %0d gradients, %0d closes", opens, joins,
             gradients, victim_closes + end_closes);
    end
  endtask

  task automatic phase_alternating(int row_chance, int step_chance);
    start_phase(1, 200);
    set_knobs(100, row_chance, 100, step_chance, 100, 1, 20);
    check_lru = 1'b0;
    for (int b = 0; b < 4; b++) begin
      longint unsigned rows[$];
      for (int i = 0; i < 15; i++) rows.push_back(i % 2 == 0 ? 7 : 9);
      add_bag(rows);
    end
    add_end();
    finish_phase("two rows alternating");
    if (opens != 2 || joins != 58 || victim_closes != 0 || end_closes != 2) begin
      $fatal(1, "alternating: %0d opens, %0d joins, %0d closes", opens, joins,
             victim_closes + end_closes);
    end
  endtask

  // The destinations are filled, one more row closes the least recently joined one, and that row
  // comes back after the given number of occurrences while its write is held back. It must wait
  // for the written pulse and then open again.
  task automatic phase_recur(int distance, int dim);
    int limit;
    longint unsigned rows[$];
    start_phase(2, dim);
    limit = spec_destinations(dim);
    set_knobs(100, 100, 100, 100, 100, 1, 4);
    check_lru = 1'b1;
    for (int r = 0; r < limit; r++) rows.push_back(100 + r);
    rows.push_back(100 + limit);
    for (int i = 1; i < distance; i++) rows.push_back(100 + limit - i + 1);
    rows.push_back(100);
    for (int i = 0; i < 4; i++) rows.push_back(100 + limit);
    add_bag(rows);
    add_end();
    hold_written = 1'b1;
    while (victim_closes == 0) @(posedge clk);
    repeat (60) @(posedge clk);
    if (count_kind(0, expected_item, 100) != 1) begin
      $fatal(1, "recur %0d: row issued again before its write", distance);
    end
    hold_written = 1'b0;
    finish_phase($sformatf("row back %0d after its close, %0d destinations", distance, limit));
    if (opens != limit + 2 || victim_closes != 2 || waits_on_closing == 0) begin
      $fatal(1, "recur %0d: %0d opens, %0d closes, %0d waits", distance, opens, victim_closes,
             waits_on_closing);
    end
  endtask

  // destinations full and every one busy, so a new row waits for one to go idle
  task automatic phase_all_busy();
    int limit;
    longint unsigned rows[$];
    start_phase(3, 1024);
    limit = spec_destinations(1024);
    set_knobs(100, 100, 100, 0, 100, 1, 10);
    check_lru = 1'b1;
    for (int r = 0; r < limit; r++) rows.push_back(r);
    rows.push_back(limit);
    add_bag(rows);
    add_end();
    repeat (100) @(posedge clk);
    if (victim_closes != 0 || opens != limit) $fatal(1, "all busy: closed with steps in flight");
    step_percent = 100;
    finish_phase("all destinations busy");
  endtask

  task automatic phase_empty_job();
    start_phase(pick(0, JOB_SLOTS - 1), pick(8, MAX_DIM));
    set_knobs(100, 100, 100, 100, pick(10, 100), 1, 10);
    add_end();
    finish_phase("end of stream alone");
  endtask

  task automatic phase_random(string name, int row_range, bit abort, int dim);
    start_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(pick(20, 100), pick(10, 100), pick(10, 100), pick(10, 100), pick(5, 100), 1, pick(
              1, 400));
    check_lru = 1'b1;
    for (int b = pick(1, 40); b > 0; b--) begin
      longint unsigned rows[$];
      for (int i = pick(1, 30); i > 0; i--) rows.push_back(pick(0, row_range - 1));
      add_bag(rows);
    end
    add_end();
    if (abort) abort_cycle = cycle + pick(0, 1500);
    hold_written = 1'b0;
    finish_phase(name);
  endtask

  // an abort while an occurrence waits for its row's write
  task automatic phase_abort_waiting();
    int limit;
    longint unsigned rows[$];
    start_phase(1, 1024);
    limit = spec_destinations(1024);
    set_knobs(100, 100, 100, 100, 100, 1, 4);
    check_lru = 1'b1;
    for (int r = 0; r <= limit; r++) rows.push_back(r);
    rows.push_back(0);
    for (int r = 1; r < 20; r++) rows.push_back(r);
    add_bag(rows);
    add_end();
    hold_written = 1'b1;
    while (!(u_dut.action_valid && u_dut.waits)) @(posedge clk);
    repeat (10) @(posedge clk);
    abort_cycle = cycle;
    repeat (30) @(posedge clk);
    hold_written = 1'b0;
    finish_phase("abort while waiting on a closing row");
  endtask

  // reset in the middle of traffic, then a new job from the first cycle after reset
  task automatic phase_reset();
    int dim = pick(8, MAX_DIM);
    start_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(pick(50, 100), pick(30, 100), pick(30, 100), pick(30, 100), 100, 1, 200);
    check_lru = 1'b0;
    for (int b = pick(5, 20); b > 0; b--) begin
      longint unsigned rows[$];
      for (int i = pick(1, 20); i > 0; i--)
      rows.push_back(longint'(pick(0, spec_destinations(dim) + 4)));
      add_bag(rows);
    end
    add_end();
    repeat (pick(20, 400)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    for (int s = 0; s < JOB_SLOTS; s++) slot_aborted[s] = 1'b0;
    start_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(100, 100, 100, 100, 100, 1, 20);
    for (int b = pick(2, 10); b > 0; b--) begin
      longint unsigned rows[$];
      for (int i = pick(1, 20); i > 0; i--)
      rows.push_back(longint'(pick(0, spec_destinations(dim) + 4)));
      add_bag(rows);
    end
    add_end();
    presenting = 1'b1;
    launch_in_reset = 1'b1;
    @(posedge clk);
    @(negedge clk);
    launch_in_reset = 1'b0;
    rst_n = 1'b1;
    if (busy) $fatal(1, "busy after reset");
    finish_phase("after reset");
  endtask

  // run mode
  task automatic start_run_phase(int slot, int dim);
    clear_models();
    set_run_job(slot, dim);
    hold_park = 1'b0;
    hold_written = 1'b0;
    check_lru = 1'b0;
  endtask

  task automatic finish_run_phase(string name, int expected_runs);
    finish_phase(name);
    if (!aborted && (runs != expected_runs || end_closes != expected_runs || victim_closes != 0)) begin
      $fatal(1, "%s: %0d runs issued and %0d closed of %0d", name, runs, end_closes, expected_runs);
    end
    runs_total += runs;
    run_waits_total += waits_on_closing;
  endtask

  // one row in consecutive runs, each waiting for the writes of the one before
  task automatic phase_run_repeats();
    start_run_phase(0, 64);
    set_knobs(100, 100, 100, 100, 100, 20, 60);
    for (int i = 0; i < 6; i++) add_run(5, 1 + i % 3, 0);
    add_end();
    finish_run_phase("one row in six runs", 6);
    if (waits_on_closing < 5) $fatal(1, "one row in six runs: %0d waits", waits_on_closing);
  endtask

  // positions r, s, r with s on the other port reach this port as r, r: two runs that never join
  task automatic phase_run_pattern(int row_chance, int write_high);
    start_run_phase(1, 200);
    set_knobs(100, row_chance, 100, 100, 100, 1, write_high);
    add_run(10, 1, 0);
    add_run(10, 1, 0);
    add_run(12, 1, 0);
    add_run(10, 3, 0);
    add_run(10, 2, 0);
    add_run(14, 1, 0);
    add_run(10, 4, 0);
    add_end();
    finish_run_phase("runs r, r, s, r-run, r-run, t, r-run", 7);
  endtask

  // writes or parking slots held back until every destination, closing entry or parking slot is
  // taken, so the next run waits and nothing is closed early
  task automatic phase_run_full(bit park, int dim);
    int limit;
    int park_limit;
    int expected_runs;
    int expected_closes;
    start_run_phase(2, dim);
    limit = spec_destinations(dim);
    park_limit = int'(GRADIENT_WORDS) / spec_words(dim);
    set_knobs(100, 100, 100, 100, 100, 1, 10);
    for (int r = 0; r < limit + 6; r++) add_run(200 + r, pick(1, 3), 10);
    add_end();
    if (park) hold_park = 1'b1;
    else hold_written = 1'b1;
    repeat (400) @(posedge clk);
    // held parking slots stop run starts at their count, held writes at the destinations or at
    // the closing entries, where the run after the last free entry stays open at its last position
    if (park) begin
      expected_runs   = park_limit;
      expected_closes = park_limit;
    end else begin
      expected_runs   = limit < int'(CLOSING_COUNT) + 1 ? limit : int'(CLOSING_COUNT) + 1;
      expected_closes = limit < int'(CLOSING_COUNT) ? limit : int'(CLOSING_COUNT);
    end
    if (runs != expected_runs || end_closes != expected_closes) begin
      $fatal(1, "%0d runs started and %0d closed, expected %0d and %0d", runs, end_closes,
             expected_runs, expected_closes);
    end
    hold_park = 1'b0;
    hold_written = 1'b0;
    finish_run_phase(
        $sformatf(
        "runs held by full %s at dimension %0d", park ? "parking slots" : "closing rows", dim),
        limit + 6);
  endtask

  task automatic phase_run_random(string name, int row_range, int longest, int drop_percent,
                                  bit abort, int dim);
    int count = 0;
    longint unsigned previous = -1;
    start_run_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(pick(20, 100), pick(10, 100), pick(10, 100), pick(10, 100), pick(5, 100), 1, pick(
              1, 400));
    for (int r = pick(1, 60); r > 0; r--) begin
      longint unsigned row_index = pick(0, row_range - 1);
      add_run(row_index, pick(1, longest), drop_percent);
      count++;
    end
    add_end();
    if (abort) abort_cycle = cycle + pick(0, 400);
    finish_run_phase(name, count);
  endtask

  // reset with runs in flight, then a new adagrad job from the first cycle after reset
  task automatic phase_run_reset();
    int dim = pick(8, MAX_DIM);
    int count = 0;
    start_run_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(pick(50, 100), pick(30, 100), pick(30, 100), pick(30, 100), 100, 1, 200);
    for (int r = pick(10, 40); r > 0; r--) add_run(pick(0, 6), pick(1, 4), 10);
    add_end();
    repeat (pick(20, 400)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    for (int s = 0; s < JOB_SLOTS; s++) slot_aborted[s] = 1'b0;
    start_run_phase(pick(0, JOB_SLOTS - 1), dim);
    set_knobs(100, 100, 100, 100, 100, 1, 20);
    for (int r = pick(2, 20); r > 0; r--) begin
      add_run(pick(0, 6), pick(1, 4), 10);
      count++;
    end
    add_end();
    presenting = 1'b1;
    launch_in_reset = 1'b1;
    @(posedge clk);
    @(negedge clk);
    launch_in_reset = 1'b0;
    rst_n = 1'b1;
    if (busy) $fatal(1, "busy after reset");
    finish_run_phase("runs after reset", count);
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'h1000_0000_01B3;
    void'(next_random());
    rst_n = 1'b0;
    hold_written = 1'b0;
    check_lru = 1'b0;
    launch_in_reset = 1'b0;
    lru_checked = 0;
    for (int s = 0; s < JOB_SLOTS; s++) slot_aborted[s] = 1'b0;
    waiting_before = 1'b0;
    clear_models();
    set_job(0, 64);
    reset_pulse();

    phase_same_row();
    phase_alternating(100, 100);
    phase_alternating(30, 20);
    for (int distance = 1; distance <= 3; distance++) phase_recur(distance, 1024);
    phase_recur(1, 200);
    phase_all_busy();
    phase_empty_job();
    phase_abort_waiting();
    for (int i = 0; i < 6; i++)
    phase_random($sformatf("few rows %0d", i), pick(1, 4), 1'b0, pick(8, 300));
    for (int i = 0; i < 6; i++) begin
      automatic int dim = pick(8, MAX_DIM);
      phase_random($sformatf("rows past the destinations %0d", i), spec_destinations(dim) + pick(
                   1, 8), 1'b0, dim);
    end
    for (int i = 0; i < 4; i++)
    phase_random($sformatf("many rows %0d", i), 100000, 1'b0, pick(8, 200));
    for (int i = 0; i < 10; i++) begin
      automatic int dim = pick(8, MAX_DIM);
      phase_random($sformatf("abort %0d", i), spec_destinations(dim) + pick(0, 6), 1'b1, dim);
    end
    phase_reset();
    phase_empty_job();

    runs_total = 0;
    run_waits_total = 0;
    phase_run_repeats();
    phase_run_pattern(100, 20);
    phase_run_pattern(30, 200);
    phase_run_full(1'b0, 64);
    phase_run_full(1'b1, 1024);
    phase_run_full(1'b0, 8);
    for (int i = 0; i < 6; i++)
    phase_run_random($sformatf("runs of few rows %0d", i), pick(1, 4), 4, 20, 1'b0, pick(8, 300));
    for (int i = 0; i < 4; i++)
    phase_run_random($sformatf("runs of many rows %0d", i), 100000, 6, 10, 1'b0, pick(8, MAX_DIM));
    for (int i = 0; i < 8; i++)
    phase_run_random($sformatf("runs aborted %0d", i), pick(1, 20), 5, 20, 1'b1, pick(8, MAX_DIM));
    phase_run_reset();
    phase_empty_job();
    if (runs_total == 0 || run_waits_total == 0) begin
      $fatal(1, "run cases not reached: %0d runs, %0d waits", runs_total, run_waits_total);
    end
    $display("runs %0d, waits on a closing row in run mode %0d", runs_total, run_waits_total);

    if (lru_checked == 0 || waits_total == 0 || drops_total == 0) begin
      $fatal(1, "cases not reached: %0d closes checked for age, %0d waits, %0d drops", lru_checked,
             waits_total, drops_total);
    end
    $display("opens %0d, joins %0d, closes %0d, waits on a closing row %0d, dropped %0d",
             opens_total, joins_total, closes_total, waits_total, drops_total);
    $display("closes checked against the least recently joined idle destination %0d", lru_checked);
    $display("PASS");
    $finish;
  end

endmodule
