module tb_reduce;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int STALL_LIMIT = 20_000;
  localparam int RESET_CYCLES = 5;
  localparam int NO_ABORT = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // design under test and its twin without lane clock gating
  mk_step_if step ();
  mk_open_if open ();
  mk_job_if jobs ();
  mk_drain_if drain ();
  mk_close_if close ();
  mk_row_drain_if row_drain ();
  mk_update_status_if status ();
  mk_job_event_if events ();
  logic busy;

  mk_step_if twin_step ();
  mk_open_if twin_open ();
  mk_job_if twin_jobs ();
  mk_drain_if twin_drain ();
  mk_close_if twin_close ();
  mk_row_drain_if twin_row_drain ();
  mk_update_status_if twin_status ();
  mk_job_event_if twin_events ();
  logic twin_busy;

  mk_reduce u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .open(open),
      .jobs(jobs),
      .drain(drain),
      .close(close),
      .row_drain(row_drain),
      .status(status),
      .events(events),
      .busy(busy)
  );

  mk_reduce #(
      .LANE_GATING(1'b0)
  ) u_twin (
      .clk(clk),
      .rst_n(rst_n),
      .step(twin_step),
      .open(twin_open),
      .jobs(twin_jobs),
      .drain(twin_drain),
      .close(twin_close),
      .row_drain(twin_row_drain),
      .status(twin_status),
      .events(twin_events),
      .busy(twin_busy)
  );

  assign twin_step.valid = step.valid;
  assign twin_step.value = step.value;
  assign twin_step.groups = step.groups;
  assign twin_step.word = step.word;
  assign twin_step.bag = step.bag;
  assign twin_step.slot = step.slot;
  assign twin_step.weight = step.weight;
  assign twin_step.first_row = step.first_row;
  assign twin_step.row_end = step.row_end;
  assign twin_step.bag_end = step.bag_end;
  assign twin_step.discard = step.discard;
  assign twin_step.scatter = step.scatter;
  assign twin_step.error = step.error;
  assign twin_close.valid = close.valid;
  assign twin_close.request = close.request;
  assign twin_row_drain.row_ready = row_drain.row_ready;
  assign twin_row_drain.word_ready = row_drain.word_ready;
  assign twin_open.valid = open.valid;
  assign twin_open.bag = open.bag;
  assign twin_jobs.active = jobs.active;
  assign twin_jobs.aborted = jobs.aborted;
  assign twin_jobs.job = jobs.job;
  assign twin_jobs.start_valid = 1'b0;
  assign twin_jobs.start_slot = '0;
  assign twin_drain.bag_ready = drain.bag_ready;
  assign twin_drain.word_ready = drain.word_ready;
  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;

  // stimulus from gen.py
  int phase_count;
  int phase_modes[$];
  int phase_max_open[$];
  int phase_drain_percent[$];
  int phase_gap_percent[$];
  int phase_abort_slot[$];
  int phase_reset_cycle[$];
  int phase_hold_drain[$];
  int phase_first_bag[$];
  int phase_bags[$];

  int bag_slot[$];
  longint unsigned bag_number[$];
  int bag_count[$];
  longint unsigned bag_address[$];
  int bag_dim[$];
  int bag_width[$];
  int bag_rows[$];
  int bag_drained[$];
  int bag_first_row[$];
  int bag_first_expected[$];

  logic [31:0] row_weight[$];
  int row_discard[$];
  int row_first_value[$];
  logic [31:0] values[$];
  logic [31:0] expected[$];

  // scatter phases and their items: gradient loads, opens, joins and closes in issue order
  localparam int ITEM_GRADIENT = 1;
  localparam int ITEM_JOIN = 3;
  localparam int ITEM_CLOSE = 4;

  int scatter_count;
  int scatter_slot[$];
  int scatter_format[$];
  int scatter_dim[$];
  int scatter_words[$];
  int scatter_rule[$];
  int scatter_row_percent[$];
  int scatter_word_percent[$];
  int scatter_gap_percent[$];
  int scatter_flags[$];
  int scatter_abort_item[$];
  int scatter_reset_cycle[$];
  int scatter_first_item[$];
  int scatter_items[$];

  int item_kind[$];
  int item_destination[$];
  longint unsigned item_second[$];
  longint unsigned item_third[$];
  int item_width[$];
  int item_bag_end[$];
  int item_error[$];
  int item_first_value[$];
  logic [31:0] item_values[$];

  task automatic read_vectors();
    string directory;
    int fd;
    int count;
    longint unsigned field;

    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/reduce.vec"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/reduce.vec", directory);
    count = $fscanf(fd, "%h", phase_count);
    for (int phase = 0; phase < phase_count; phase++) begin
      int fields[11];
      for (int index = 0; index < 11; index++) count = $fscanf(fd, "%h", fields[index]);
      for (int slot = 0; slot < 4; slot++) phase_modes.push_back(fields[slot]);
      phase_max_open.push_back(fields[4]);
      phase_drain_percent.push_back(fields[5]);
      phase_gap_percent.push_back(fields[6]);
      phase_abort_slot.push_back(fields[7]);
      phase_reset_cycle.push_back(fields[8]);
      phase_hold_drain.push_back(fields[9]);
      phase_first_bag.push_back(bag_slot.size());
      phase_bags.push_back(fields[10]);
      for (int bag = 0; bag < fields[10]; bag++) begin
        int rows;
        int dim;
        int drained;
        count = $fscanf(fd, "%h", field);
        bag_slot.push_back(int'(field));
        count = $fscanf(fd, "%h", field);
        bag_number.push_back(field);
        count = $fscanf(fd, "%h", field);
        bag_count.push_back(int'(field));
        count = $fscanf(fd, "%h", field);
        bag_address.push_back(field);
        count = $fscanf(fd, "%h", dim);
        bag_dim.push_back(dim);
        count = $fscanf(fd, "%h", field);
        bag_width.push_back(int'(field));
        count = $fscanf(fd, "%h", rows);
        bag_rows.push_back(rows);
        count = $fscanf(fd, "%h", drained);
        bag_drained.push_back(drained);
        bag_first_row.push_back(row_weight.size());
        for (int row = 0; row < rows; row++) begin
          int discard;
          logic [31:0] word;
          count = $fscanf(fd, "%h", word);
          row_weight.push_back(word);
          count = $fscanf(fd, "%h", discard);
          row_discard.push_back(discard);
          row_first_value.push_back(values.size());
          if (discard == 0) begin
            for (int element = 0; element < dim; element++) begin
              count = $fscanf(fd, "%h", word);
              values.push_back(word);
            end
          end
        end
        bag_first_expected.push_back(expected.size());
        if (drained != 0) begin
          for (int element = 0; element < dim; element++) begin
            logic [31:0] word;
            count = $fscanf(fd, "%h", word);
            expected.push_back(word);
          end
        end
      end
    end
    count = $fscanf(fd, "%h", scatter_count);
    for (int phase = 0; phase < scatter_count; phase++) begin
      int fields[12];
      for (int index = 0; index < 12; index++) count = $fscanf(fd, "%h", fields[index]);
      scatter_slot.push_back(fields[0]);
      scatter_format.push_back(fields[1]);
      scatter_dim.push_back(fields[2]);
      scatter_words.push_back(fields[3]);
      scatter_rule.push_back(fields[4]);
      scatter_row_percent.push_back(fields[5]);
      scatter_word_percent.push_back(fields[6]);
      scatter_gap_percent.push_back(fields[7]);
      scatter_flags.push_back(fields[8]);
      scatter_abort_item.push_back(fields[9]);
      scatter_reset_cycle.push_back(fields[10]);
      scatter_first_item.push_back(item_kind.size());
      scatter_items.push_back(fields[11]);
      for (int item = 0; item < fields[11]; item++) begin
        longint unsigned head[8];
        for (int index = 0; index < 8; index++) count = $fscanf(fd, "%h", head[index]);
        item_kind.push_back(int'(head[0]));
        item_destination.push_back(int'(head[1]));
        item_second.push_back(head[2]);
        item_third.push_back(head[3]);
        item_width.push_back(int'(head[4]));
        item_bag_end.push_back(int'(head[5]));
        item_error.push_back(int'(head[6]));
        item_first_value.push_back(item_values.size());
        for (int element = 0; element < int'(head[7]); element++) begin
          logic [31:0] word;
          count = $fscanf(fd, "%h", word);
          item_values.push_back(word);
        end
      end
    end
    if (count != 1) $fatal(1, "vector file ended early");
    $fclose(fd);
  endtask

  // design outputs sampled at the clock edge
  logic step_fire;
  logic open_fire;
  logic bag_fire;
  logic word_fire;
  acc_word_t sampled_base;
  slot_t sampled_step_slot;
  drain_bag_t sampled_header;
  lane_data_t sampled_word;
  lane_data_t sampled_twin_word;
  logic sampled_word_last;
  logic [JOB_SLOTS-1:0][2:0] sampled_discarded;
  logic sampled_busy;
  logic sampled_close_fire;
  logic sampled_row_fire;
  row_drain_t sampled_row;
  logic sampled_row_word_fire;
  lane_data_t sampled_row_word;
  lane_data_t sampled_twin_row_word;
  logic sampled_row_word_last;
  logic sampled_occurrence;
  destination_t sampled_occurrence_destination;
  logic sampled_occurrence_bag_end;
  logic [JOB_SLOTS-1:0][2:0] sampled_flagged;
  logic header_pending;
  int header_seen_cycle;
  int abort_edge;

  // situations the phases must reach
  localparam int COVER_POINTS = 14;
  string cover_names[COVER_POINTS] = '{
      "scoreboard hold",
      "max read conflict",
      "starved drain hold",
      "claim waits for words",
      "bag discarded at close",
      "bag discarded at drain",
      "aborted write dropped",
      "ring wraps",
      "step waits for its drain",
      "close queue full",
      "row word held",
      "failed join",
      "kept row value",
      "join waits for a join"
  };
  int cover_counts[COVER_POINTS];

  task automatic sample_cover();
    logic [COVER_POINTS-1:0] hit;
    hit[0] = step.valid && u_dut.hazard;
    hit[1] = step.valid && !u_dut.hazard && u_dut.step_sum_read &&
        (u_dut.step_groups & u_dut.max_read_groups) != '0;
    hit[2] = step.valid && u_dut.drain_starved && u_dut.step_reads;
    hit[3] = open.valid && !open.ready;
    hit[4] = u_dut.u_bags.close && u_dut.u_bags.close_discard;
    hit[5] = u_dut.u_bags.drain_discard;
    hit[6] = u_dut.stage_valid[u_dut.WRITE_STAGE] && u_dut.write_stage.groups != '0 &&
        jobs.aborted[u_dut.write_stage.slot];
    hit[7] = open.valid && open.ready && 32'(open.base) + 32'(open.bag.words) > ACC_WORDS;
    hit[8] = step.valid && u_dut.step_update && u_dut.step_hold;
    hit[9] = close.valid && !close.ready;
    hit[10] = row_drain.word_valid && !row_drain.word_ready;
    hit[11] = step.valid && step.ready && u_dut.step_join && u_dut.occurrence_failed;
    hit[12] = step.valid && step.ready && u_dut.step_open && u_dut.occurrence_failed;
    hit[13] = step.valid && u_dut.step_join && u_dut.hazard;
    for (int point = 0; point < COVER_POINTS; point++) cover_counts[point] += int'(hit[point]);
  endtask

  // inputs change a little after the edge, so that no gated clock sees them early
  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    compare_twin();
    step_fire = step.valid && step.ready;
    open_fire = open.valid && open.ready;
    bag_fire = drain.bag_valid && drain.bag_ready;
    word_fire = drain.word_valid && drain.word_ready;
    sampled_base = open.base;
    sampled_step_slot = step.slot;
    sampled_header = drain.bag;
    sampled_word = drain.word;
    sampled_twin_word = twin_drain.word;
    sampled_word_last = drain.word_last;
    sampled_discarded = events.bags_discarded;
    sampled_busy = busy;
    if (drain.bag_valid && !header_pending) header_seen_cycle = cycle;
    header_pending = drain.bag_valid && !bag_fire;
    if (rst_n) sample_cover();
    sampled_close_fire = close.valid && close.ready;
    sampled_row_fire = row_drain.row_valid && row_drain.row_ready;
    sampled_row = row_drain.row;
    sampled_row_word_fire = row_drain.word_valid && row_drain.word_ready;
    sampled_row_word = row_drain.word;
    sampled_twin_row_word = twin_row_drain.word;
    sampled_row_word_last = row_drain.word_last;
    sampled_occurrence = status.occurrence_valid;
    sampled_occurrence_destination = status.occurrence_destination;
    sampled_occurrence_bag_end = status.occurrence_bag_end;
    sampled_flagged = events.rows_flagged;
    if (events.bags_sent != '0 || events.bags_written != '0 || events.port_done != '0 ||
        events.index_error != '0 || events.read_error != '0 || events.write_error != '0 ||
        events.stream_done != '0 || events.offset_error != '0 || events.array_error != '0) begin
      $fatal(1, "event fields of other units driven");
    end
    #1;
  endtask

  // phase state
  int cycle;
  int quiet_cycles;
  int first_bag;
  int last_bag;
  int next_claim;
  acc_word_t model_head;
  int open_bags[$];
  int bag_base[int];
  int bag_next_row[int];
  int bag_state[int];
  int current_bag;
  int current_row;
  int current_step;
  int current_steps;
  int header_bags[$];
  int word_index;
  int discarded[4];
  int drained_count[4];
  int expected_discards[4];
  int bags_of_slot[4];
  int lookup[longint unsigned];
  int max_open;
  int drain_percent;
  int gap_percent;
  int abort_slot;
  int abort_cycle;
  bit hold_drain;
  int rows_sent;
  int steps_sent;
  int words_checked;

  localparam int BAG_WAITING = 0;
  localparam int BAG_DRAINED = 1;

  function automatic int words_of(int dim);
    return (dim + LANES - 1) / LANES;
  endfunction

  function automatic int steps_of(int bag);
    int width;
    width = bag_width[bag];
    return (bag_dim[bag] + width - 1) / width;
  endfunction

  // drive the current step of the current row
  task automatic drive_step();
    int bag;
    int row;
    int row_index;
    int dim;
    int width;
    int first_element;
    int elements;
    int first_lane;
    lane_data_t lanes;
    group_mask_t groups;
    logic discard;

    bag = current_bag;
    row = current_row;
    row_index = bag_first_row[bag] + row;
    dim = bag_dim[bag];
    width = bag_width[bag];
    discard = row_discard[row_index] != 0;
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = $urandom;
    groups = '0;
    first_element = current_step * width;
    elements = dim - first_element < width ? dim - first_element : width;
    first_lane = first_element % LANES;
    if (discard) begin
      groups = $urandom_range(3) == 0 ? group_mask_t'($urandom) : '0;
    end else begin
      for (int lane = first_lane; lane < first_lane + elements; lane++) begin
        lanes[lane] = values[row_first_value[row_index]+first_element+lane-first_lane];
        groups[lane/GROUP_LANES] = 1'b1;
      end
    end
    step.valid = 1'b1;
    step.value = lanes;
    step.groups = groups;
    step.word = acc_word_t'(bag_base[bag] + first_element / LANES);
    step.bag = acc_word_t'(bag_base[bag]);
    step.slot = slot_t'(bag_slot[bag]);
    step.weight = row_weight[row_index];
    step.first_row = row == 0;
    step.row_end = discard || current_step == current_steps - 1;
    step.bag_end = (discard || current_step == current_steps - 1) && row == bag_rows[bag] - 1;
    step.discard = discard;
    step.scatter = '0;
    step.error = 1'($urandom);
  endtask

  task automatic idle_step();
    step.valid = 1'b0;
    step.value = 'x;
    step.word = acc_word_t'($urandom);
    step.groups = group_mask_t'($urandom);
    step.slot = slot_t'($urandom);
    step.first_row = 1'($urandom);
    step.discard = 1'($urandom);
    step.scatter = scatter_tag_t'($urandom);
    step.error = 1'($urandom);
  endtask

  task automatic start_row();
    int pick;
    pick = $urandom_range(open_bags.size() - 1);
    current_bag = open_bags[pick];
    current_row = bag_next_row[current_bag];
    current_step = 0;
    current_steps = row_discard[bag_first_row[current_bag]+current_row] != 0 ? 1 :
        steps_of(current_bag);
    bag_next_row[current_bag]++;
    if (bag_next_row[current_bag] == bag_rows[current_bag]) open_bags.delete(pick);
  endtask

  task automatic drive_claim();
    int bag;
    open_bag_t request;
    if (next_claim > last_bag || open_bags.size() >= max_open || $urandom_range(9) == 0) begin
      open.valid = 1'b0;
      open.bag   = open_bag_t'({$urandom, $urandom, $urandom, $urandom});
      return;
    end
    bag = next_claim;
    request.slot = slot_t'(bag_slot[bag]);
    request.number = bag_number[bag][BAG_NUMBER_WIDTH-1:0];
    request.count = bag_count_t'(bag_count[bag]);
    request.output_address = address_t'(bag_address[bag]);
    request.words = 5'(words_of(bag_dim[bag]));
    open.valid = 1'b1;
    open.bag = request;
  endtask

  // drain side checks, both designs answer in the same cycles
  task automatic check_word(lane_data_t word, lane_data_t twin_word, logic last);
    int bag;
    int dim;
    bag = header_bags[0];
    dim = bag_dim[bag];
    for (int lane = 0; lane < LANES; lane++) begin
      int element;
      element = word_index * LANES + lane;
      if (element < dim) begin
        logic [31:0] want;
        want = expected[bag_first_expected[bag]+element];
        if (word[lane] !== want || twin_word[lane] !== want) begin
          $fatal(1, "bag %0d (slot %0d number %0d) element %0d: got %h, ungated %h, expected %h",
                 bag, bag_slot[bag], bag_number[bag], element, word[lane], twin_word[lane], want);
        end
      end
    end
    if (last != (word_index == words_of(dim) - 1)) begin
      $fatal(1, "bag %0d word %0d: word_last %b", bag, word_index, last);
    end
    words_checked++;
    if (last) begin
      void'(header_bags.pop_front());
      word_index = 0;
    end else begin
      word_index++;
    end
  endtask

  task automatic check_header(drain_bag_t header);
    longint unsigned key;
    int bag;
    key = 64'({header.slot, header.number});
    if (!lookup.exists(key))
      $fatal(1, "drained unknown bag slot %0d number %0d", header.slot, header.number);
    bag = lookup[key];
    if (bag_state[bag] != BAG_WAITING) $fatal(1, "bag %0d drained twice", bag);
    if (bag_drained[bag] == 0) $fatal(1, "discarded bag %0d was drained", bag);
    if (header.count != bag_count_t'(bag_count[bag]) ||
        header.output_address != address_t'(bag_address[bag]) ||
        header.words != 5'(words_of(
            bag_dim[bag]
        )) || header.empty) begin
      $fatal(1, "bag %0d header %p", bag, header);
    end
    if (int'(header.slot) == abort_slot && abort_edge >= 0 && header_seen_cycle > abort_edge + 1) begin
      $fatal(1, "bag %0d of an aborted slot offered at cycle %0d after the abort at %0d", bag,
             header_seen_cycle, abort_edge);
    end
    bag_state[bag] = BAG_DRAINED;
    drained_count[bag_slot[bag]]++;
    header_bags.push_back(bag);
  endtask

  function automatic bit phase_finished();
    if (next_claim <= last_bag || open_bags.size() != 0 || current_bag >= 0) return 0;
    if (header_bags.size() != 0) return 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (slot == abort_slot) begin
        if (drained_count[slot] + discarded[slot] != bags_of_slot[slot]) return 0;
      end else if (drained_count[slot] + expected_discards[slot] != bags_of_slot[slot] ||
                   discarded[slot] != expected_discards[slot]) begin
        return 0;
      end
    end
    return !sampled_busy;
  endfunction

  task automatic compare_twin();
    if (step.ready !== twin_step.ready || open.ready !== twin_open.ready ||
        (open.ready && open.base !== twin_open.base) ||
        drain.bag_valid !== twin_drain.bag_valid ||
        (drain.bag_valid && drain.bag !== twin_drain.bag) ||
        drain.word_valid !== twin_drain.word_valid ||
        (drain.word_valid && drain.word_last !== twin_drain.word_last) ||
        events.bags_discarded !== twin_events.bags_discarded || busy !== twin_busy ||
        close.ready !== twin_close.ready || row_drain.row_valid !== twin_row_drain.row_valid ||
        (row_drain.row_valid && row_drain.row !== twin_row_drain.row) ||
        row_drain.word_valid !== twin_row_drain.word_valid ||
        (row_drain.word_valid && row_drain.word_last !== twin_row_drain.word_last) ||
        status.occurrence_valid !== twin_status.occurrence_valid ||
        (status.occurrence_valid &&
         (status.occurrence_destination !== twin_status.occurrence_destination ||
          status.occurrence_bag_end !== twin_status.occurrence_bag_end)) ||
        events.rows_flagged !== twin_events.rows_flagged) begin
      $fatal(1, "gated and ungated designs differ at cycle %0d", cycle);
    end
  endtask

  task automatic reset_design(int cycles);
    rst_n = 1'b0;
    step.valid = 1'b0;
    open.valid = 1'b0;
    close.valid = 1'b0;
    drain.bag_ready = 1'b0;
    drain.word_ready = 1'b0;
    row_drain.row_ready = 1'b0;
    row_drain.word_ready = 1'b0;
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      cycle++;
      if (step.ready || open.ready || close.ready) $fatal(1, "ready in reset");

      // valids are registered, so they fall after the first reset edge
      if (index > 0 && (drain.bag_valid || drain.word_valid || row_drain.row_valid ||
                        row_drain.word_valid || status.occurrence_valid || busy)) begin
        $fatal(1, "drain valid or busy in reset");
      end
      #1;
    end
    rst_n = 1'b1;
  endtask

  task automatic run_phase(int phase);
    int reset_cycle;
    int phase_cycle;

    first_bag = phase_first_bag[phase];
    last_bag = first_bag + phase_bags[phase] - 1;
    max_open = phase_max_open[phase];
    drain_percent = phase_drain_percent[phase];
    gap_percent = phase_gap_percent[phase];
    abort_slot = phase_abort_slot[phase];
    reset_cycle = phase_reset_cycle[phase];
    hold_drain = phase_hold_drain[phase] != 0;
    abort_cycle = abort_slot != NO_ABORT ? 200 + $urandom_range(800) : -1;
    abort_edge = -1;
    next_claim = first_bag;
    current_bag = -1;
    open_bags.delete();
    header_bags.delete();
    lookup.delete();
    bag_base.delete();
    bag_next_row.delete();
    bag_state.delete();
    word_index = 0;
    for (int slot = 0; slot < 4; slot++) begin
      discarded[slot] = 0;
      drained_count[slot] = 0;
      expected_discards[slot] = 0;
      bags_of_slot[slot] = 0;
      jobs.job[slot].pool = pool_mode_e'(phase_modes[phase*4+slot]);
      jobs.job[slot].seq = seq_t'(phase * 4 + slot);
    end
    jobs.active  = '1;
    jobs.aborted = '0;
    for (int bag = first_bag; bag <= last_bag; bag++) begin
      lookup[64'({slot_t'(bag_slot[bag]), bag_number[bag][BAG_NUMBER_WIDTH-1:0]})] = bag;
      bag_state[bag] = BAG_WAITING;
      bag_next_row[bag] = 0;
      bags_of_slot[bag_slot[bag]]++;
      if (bag_drained[bag] == 0) expected_discards[bag_slot[bag]]++;
    end

    // the first claim goes out in the first cycle after a reset
    phase_cycle  = 0;
    quiet_cycles = 0;
    drive_claim();
    forever begin
      next_cycle();
      phase_cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
      if (step_fire || open_fire || bag_fire || word_fire) quiet_cycles = 0;
      else quiet_cycles++;
      if (quiet_cycles > STALL_LIMIT)
        $fatal(1, "no progress in phase %0d at cycle %0d", phase, cycle);

      for (int slot = 0; slot < 4; slot++) discarded[slot] += int'(sampled_discarded[slot]);
      if (sampled_flagged != '0 || sampled_occurrence || sampled_row_fire) begin
        $fatal(1, "scatter output in a gather phase at cycle %0d", cycle);
      end

      if (reset_cycle != 0 && phase_cycle == reset_cycle) begin
        reset_design(RESET_CYCLES);
        model_head = '0;
        return;
      end

      // drain
      if (bag_fire) check_header(sampled_header);
      if (word_fire) begin
        if (header_bags.size() == 0) $fatal(1, "word before its bag");
        check_word(sampled_word, sampled_twin_word, sampled_word_last);
      end
      row_drain.row_ready = 1'($urandom);
      row_drain.word_ready = 1'($urandom);
      drain.bag_ready = $urandom_range(99) < drain_percent && !(hold_drain && abort_edge < 0);
      drain.word_ready = header_bags.size() != 0 && $urandom_range(99) < drain_percent;

      // claims
      if (open_fire) begin
        int bag;
        bag = next_claim;
        if (sampled_base !== model_head) begin
          $fatal(1, "bag %0d claimed base %0d, expected %0d", bag, sampled_base, model_head);
        end
        bag_base[bag] = int'(sampled_base);
        model_head += acc_word_t'(words_of(bag_dim[bag]));
        open_bags.push_back(bag);
        next_claim++;
      end
      if (!(open.valid && !open_fire)) drive_claim();

      // the abort lands while a step of the slot is in the pipeline, or once traffic stops
      if (abort_edge < 0 && abort_cycle >= 0 && phase_cycle >= abort_cycle &&
          ((step_fire && int'(sampled_step_slot) == abort_slot) || quiet_cycles > 100)) begin
        jobs.aborted[abort_slot] = 1'b1;
        abort_edge = cycle;
      end

      // steps
      if (step_fire) begin
        steps_sent++;
        current_step++;
        if (current_step == current_steps) begin
          rows_sent++;
          current_bag = -1;
        end
      end
      if (!(step.valid && !step_fire)) begin
        if (current_bag < 0 && open_bags.size() != 0 && $urandom_range(99) >= gap_percent) begin
          start_row();
        end
        if (current_bag >= 0 && $urandom_range(99) >= gap_percent) drive_step();
        else idle_step();
      end

      if (phase_finished()) break;
    end

    // the next phase may reuse every slot
    jobs.aborted = '0;
  endtask

  // one step of a gradient load, open or join
  task automatic drive_scatter_step(int item, int dim, int slot, int index, int steps,
                                    logic discard);
    int width;
    int first_element;
    int elements;
    int first_lane;
    int base;
    lane_data_t lanes;
    group_mask_t groups;
    logic last;

    width = item_width[item];
    first_element = index * width;
    elements = dim - first_element < width ? dim - first_element : width;
    first_lane = first_element % LANES;
    base = item_kind[item] == ITEM_GRADIENT ? int'(item_second[item]) :
        item_destination[item] * scatter_words_now;
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = $urandom;
    groups = '0;
    for (int lane = first_lane; lane < first_lane + elements; lane++) begin
      if (item_kind[item] != ITEM_JOIN) begin
        lanes[lane] = item_values[item_first_value[item]+first_element+lane-first_lane];
      end
      groups[lane/GROUP_LANES] = 1'b1;
    end
    last = discard || index == steps - 1;
    step.valid = 1'b1;
    step.value = lanes;
    step.groups = discard ? group_mask_t'($urandom) : groups;
    step.word = acc_word_t'(base + first_element / LANES);
    step.bag = acc_word_t'(base);
    step.slot = slot_t'(slot);
    step.weight = item_kind[item] == ITEM_GRADIENT ? $urandom : 32'(item_third[item]);
    step.first_row = 1'($urandom);
    step.row_end = last;
    step.bag_end = last && item_bag_end[item] != 0;
    step.discard = discard;
    step.scatter = '{
        kind: entry_kind_e'(item_kind[item]),
        destination:
        item_kind[item]
        ==
        ITEM_GRADIENT
        ?
        destination_t'($urandom)
        :
        destination_t
        '(
        item_destination[item]
        ),
        gradient: gradient_word_t'(item_kind[item] == ITEM_GRADIENT ? 0 : item_second[item])
    };
    step.error = item_error[item] != 0;
  endtask

  int scatter_words_now;

  task automatic check_row_word(int item, int dim, int word, lane_data_t data, lane_data_t twin,
                                logic last, bit values_known);
    if (item_error[item] == 0 && values_known) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int element;
        element = word * LANES + lane;
        if (element < dim) begin
          logic [31:0] want;
          want = item_values[item_first_value[item]+element];
          if (data[lane] !== want || twin[lane] !== want) begin
            $fatal(1, "row of destination %0d element %0d: got %h, ungated %h, expected %h",
                   item_destination[item], element, data[lane], twin[lane], want);
          end
        end
      end
    end
    if (last != (word == words_of(dim) - 1)) $fatal(1, "row word %0d: word_last %b", word, last);
  endtask

  task automatic run_scatter_phase(int phase);
    int slot;
    int dim;
    int first_item;
    int last_item;
    int item;
    int step_index;
    int steps;
    int pending[DESTINATIONS];
    int occurrence_destination[$];
    int occurrence_bag_end[$];
    int closes[$];
    int headers[$];
    int row_word;
    int flags;
    int item_gap_percent;
    int row_percent;
    int word_percent;
    int abort_item;
    int phase_cycle;
    bit aborted;
    bit close_known[$];
    bit header_known[$];

    slot = scatter_slot[phase];
    dim = scatter_dim[phase];
    scatter_words_now = scatter_words[phase];
    first_item = scatter_first_item[phase];
    last_item = first_item + scatter_items[phase] - 1;
    item_gap_percent = scatter_gap_percent[phase];
    row_percent = scatter_row_percent[phase];
    word_percent = scatter_word_percent[phase];
    abort_item = scatter_abort_item[phase] < 0 ? last_item + 1 :
        first_item + scatter_abort_item[phase];
    aborted = 1'b0;
    phase_cycle = 0;
    for (int destination = 0; destination < DESTINATIONS; destination++) pending[destination] = 0;
    jobs.job[slot].pool = POOL_SUM;
    jobs.job[slot].scatter = 1'b1;
    jobs.job[slot].table_desc.dim = dim_t'(dim);
    jobs.job[slot].table_desc.format = row_format_e'(scatter_format[phase]);
    jobs.job[slot].range_rule = range_rule_e'(scatter_rule[phase]);
    jobs.active = '1;
    jobs.aborted = '0;
    item = first_item;
    step_index = 0;
    row_word = 0;
    flags = 0;
    quiet_cycles = 0;
    steps = 0;
    idle_step();
    close.valid = 1'b0;

    forever begin
      next_cycle();
      phase_cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
      if (scatter_reset_cycle[phase] != 0 && phase_cycle == scatter_reset_cycle[phase]) begin
        reset_design(RESET_CYCLES);
        jobs.job[slot].scatter = 1'b0;
        jobs.aborted = '0;
        $display("scatter phase %0d: reset at cycle %0d", phase, cycle);
        return;
      end
      if (step_fire || sampled_close_fire || sampled_row_word_fire || sampled_occurrence) begin
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
      if (quiet_cycles > STALL_LIMIT) begin
        $fatal(1, "no progress in scatter phase %0d at cycle %0d, item %0d", phase, cycle, item);
      end

      // occurrences end in issue order
      if (sampled_occurrence) begin
        if (occurrence_destination.size() == 0) $fatal(1, "occurrence pulse with none expected");
        if (int'(sampled_occurrence_destination) != occurrence_destination[0] ||
            int'(sampled_occurrence_bag_end) != occurrence_bag_end[0]) begin
          $fatal(1, "occurrence of destination %0d bag_end %0d, expected %0d %0d",
                 sampled_occurrence_destination, sampled_occurrence_bag_end,
                 occurrence_destination[0], occurrence_bag_end[0]);
        end
        pending[occurrence_destination[0]]--;
        void'(occurrence_destination.pop_front());
        void'(occurrence_bag_end.pop_front());
      end
      for (int index = 0; index < JOB_SLOTS; index++) begin
        if (index != slot && sampled_flagged[index] != '0) $fatal(1, "flag for slot %0d", index);
        flags += int'(sampled_flagged[index]);
      end
      if (sampled_discarded != '0) $fatal(1, "bag discarded in a scatter phase");

      // rows leave in close order
      if (sampled_row_fire) begin
        int expected_item;
        if (closes.size() == 0) $fatal(1, "row drained without a close");
        expected_item = closes.pop_front();
        header_known.push_back(close_known.pop_front());
        if (sampled_row.slot != slot_t'(slot) ||
            sampled_row.closing != closing_t'(item_second[expected_item]) ||
            sampled_row.address != address_t'(item_third[expected_item]) ||
            sampled_row.words != 5'(scatter_words_now) ||
            (header_known[$] && sampled_row.failed != (item_error[expected_item] != 0))) begin
          $fatal(1, "row header %p for destination %0d", sampled_row,
                 item_destination[expected_item]);
        end
        headers.push_back(expected_item);
      end
      if (sampled_row_word_fire) begin
        if (headers.size() == 0) $fatal(1, "row word before its header");
        check_row_word(headers[0], dim, row_word, sampled_row_word, sampled_twin_row_word,
                       sampled_row_word_last, header_known[0]);
        words_checked++;
        if (sampled_row_word_last) begin
          void'(headers.pop_front());
          void'(header_known.pop_front());
          row_word = 0;
        end else begin
          row_word++;
        end
      end
      row_drain.row_ready  = $urandom_range(99) < row_percent;
      row_drain.word_ready = headers.size() != 0 && $urandom_range(99) < word_percent;

      // the stream moves on when its step or close is taken
      if (step_fire) begin
        steps_sent++;
        if (step_index == steps - 1 || step.discard) begin
          if (item_kind[item] != ITEM_GRADIENT) begin
            occurrence_destination.push_back(item_destination[item]);
            occurrence_bag_end.push_back(item_bag_end[item]);
            pending[item_destination[item]]++;
            rows_sent++;
          end
          item++;
          step_index = 0;
        end else begin
          step_index++;
        end
      end
      if (sampled_close_fire) begin
        closes.push_back(item);
        close_known.push_back(!aborted);
        item++;
      end

      if (!(step.valid && !step_fire)) idle_step();
      if (!(close.valid && !sampled_close_fire)) close.valid = 1'b0;

      // the abort lands between two items, and the rest of the stream is discarded
      if (!aborted && item >= abort_item && item <= last_item && step_index == 0 && !step.valid &&
          !close.valid) begin
        jobs.aborted[slot] = 1'b1;
        aborted = 1'b1;
      end
      if (item <= last_item && !step.valid && !close.valid) begin
        if (item_kind[item] == ITEM_CLOSE) begin
          // a destination closes once its occurrences are done
          if (pending[item_destination[item]] == 0 && $urandom_range(99) >= item_gap_percent) begin
            close.valid = 1'b1;
            close.request = '{
                slot: slot_t'(slot),
                destination: destination_t'(item_destination[item]),
                closing: closing_t'(item_second[item]),
                base: acc_word_t'(item_destination[item] * scatter_words_now),
                words: 5'(scatter_words_now),
                address: address_t'(item_third[item]),
                adagrad: 1'b0,
                park: '0,
                momentum_address: '0
            };
          end
        end else if ($urandom_range(99) >= item_gap_percent) begin
          steps = (dim + item_width[item] - 1) / item_width[item];
          drive_scatter_step(item, dim, slot, step_index, steps, aborted);
        end
      end

      if (item > last_item && occurrence_destination.size() == 0 && closes.size() == 0 &&
          headers.size() == 0 && !sampled_busy) begin
        break;
      end
    end

    $display("scatter phase %0d: %0d items, %0d flags, %0s, cycle %0d", phase,
             scatter_items[phase], flags, aborted ? "aborted" : "complete", cycle);
    if (!aborted && flags != scatter_flags[phase]) begin
      $fatal(1, "scatter phase %0d flagged %0d occurrences, expected %0d", phase, flags,
             scatter_flags[phase]);
    end
    jobs.job[slot].scatter = 1'b0;
    jobs.aborted = '0;
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    read_vectors();
    cycle = 0;
    header_pending = 1'b0;
    header_seen_cycle = 0;
    for (int point = 0; point < COVER_POINTS; point++) cover_counts[point] = 0;
    rows_sent = 0;
    steps_sent = 0;
    words_checked = 0;
    model_head = '0;
    jobs.active = '0;
    jobs.aborted = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) jobs.job[slot] = '0;
    close.valid = 1'b0;
    close.request = '0;
    row_drain.row_ready = 1'b0;
    row_drain.word_ready = 1'b0;
    idle_step();
    reset_design(RESET_CYCLES);

    for (int phase = 0; phase < phase_count; phase++) run_phase(phase);
    for (int phase = 0; phase < scatter_count; phase++) run_scatter_phase(phase);

    $display("%0d phases, %0d rows, %0d steps, %0d words checked in %0d cycles", phase_count,
             rows_sent, steps_sent, words_checked, cycle);
    for (int point = 0; point < COVER_POINTS; point++) begin
      $display("%-24s %0d", cover_names[point], cover_counts[point]);
      if (cover_counts[point] == 0) $fatal(1, "%s never happened", cover_names[point]);
    end
    $display("PASS");
    $finish;
  end

endmodule
