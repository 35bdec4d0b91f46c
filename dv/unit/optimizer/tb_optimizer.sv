module tb_optimizer;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int STALL_LIMIT = 20_000;
  localparam int RESET_CYCLES = 5;
  localparam int NO_ITEM = 32'hFFFF_FFFF;
  localparam int ITEM_MOMENTUM = 4;
  localparam int ITEM_RUN = 6;
  localparam int ITEM_CLOSE = 7;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // design under test and its twin without clock gating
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

  // phases and items from gen.py
  int phase_count;
  int phase_slot[$];
  int phase_format[$];
  int phase_dim[$];
  int phase_words[$];
  int phase_rule[$];
  logic [31:0] phase_lr[$];
  logic [31:0] phase_eps[$];
  int phase_row_percent[$];
  int phase_word_percent[$];
  int phase_gap_percent[$];
  int phase_flags[$];
  int phase_abort_item[$];
  int phase_reset_cycle[$];
  int phase_runs[$];
  int phase_first_item[$];
  int phase_items[$];

  int item_kind[$];
  int item_destination[$];
  int item_base[$];
  int item_park[$];
  logic [31:0] item_weight[$];
  int item_width[$];
  int item_error[$];
  int item_flag[$];
  logic [31:0] item_value[$];
  int item_closing[$];
  longint unsigned item_address[$];
  longint unsigned item_momentum_address[$];
  int item_first[$];
  int item_count[$];
  int item_sums_first[$];
  int item_sums_count[$];
  int item_scalars_first[$];
  logic [31:0] values[$];

  task automatic read_vectors();
    string directory;
    int fd;
    int count;

    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    fd = $fopen({directory, "/optimizer.vec"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/optimizer.vec", directory);
    count = $fscanf(fd, "%h", phase_count);
    for (int phase = 0; phase < phase_count; phase++) begin
      longint unsigned fields[15];
      for (int index = 0; index < 15; index++) count = $fscanf(fd, "%h", fields[index]);
      phase_slot.push_back(int'(fields[0]));
      phase_format.push_back(int'(fields[1]));
      phase_dim.push_back(int'(fields[2]));
      phase_words.push_back(int'(fields[3]));
      phase_rule.push_back(int'(fields[4]));
      phase_lr.push_back(32'(fields[5]));
      phase_eps.push_back(32'(fields[6]));
      phase_row_percent.push_back(int'(fields[7]));
      phase_word_percent.push_back(int'(fields[8]));
      phase_gap_percent.push_back(int'(fields[9]));
      phase_flags.push_back(int'(fields[10]));
      phase_abort_item.push_back(int'(fields[11]));
      phase_reset_cycle.push_back(int'(fields[12]));
      phase_runs.push_back(int'(fields[13]));
      phase_first_item.push_back(item_kind.size());
      phase_items.push_back(int'(fields[14]));
      for (int item = 0; item < int'(fields[14]); item++) begin
        longint unsigned head[15];
        for (int index = 0; index < 15; index++) count = $fscanf(fd, "%h", head[index]);
        item_kind.push_back(int'(head[0]));
        item_destination.push_back(int'(head[1]));
        item_base.push_back(int'(head[2]));
        item_park.push_back(int'(head[3]));
        item_weight.push_back(32'(head[4]));
        item_width.push_back(int'(head[5]));
        item_error.push_back(int'(head[6]));
        item_flag.push_back(int'(head[7]));
        item_value.push_back(32'(head[8]));
        item_closing.push_back(int'(head[9]));
        item_address.push_back(head[10]);
        item_momentum_address.push_back(head[11]);
        item_first.push_back(values.size());
        item_count.push_back(int'(head[12]));
        item_sums_first.push_back(values.size() + int'(head[12]));
        item_sums_count.push_back(int'(head[13]));
        item_scalars_first.push_back(values.size() + int'(head[12]) + int'(head[13]));
        for (int value = 0; value < int'(head[12] + head[13] + head[14]); value++) begin
          logic [31:0] word;
          count = $fscanf(fd, "%h", word);
          values.push_back(word);
        end
      end
    end
    if (count != 1) $fatal(1, "vector file ended early");
    $fclose(fd);
  endtask

  // design outputs sampled at the clock edge
  int cycle;
  logic step_fire;
  logic close_fire;
  logic row_fire;
  logic row_word_fire;
  row_drain_t sampled_row;
  lane_data_t sampled_row_word;
  lane_data_t sampled_twin_row_word;
  logic sampled_row_word_last;
  logic sampled_occurrence;
  destination_t sampled_occurrence_destination;
  logic sampled_park_free;
  logic [JOB_SLOTS-1:0][2:0] sampled_flagged;
  logic sampled_busy;
  logic sampled_fold;
  lane_data_t sampled_sums;
  logic sampled_scalar;
  logic [31:0] sampled_step;
  int square_overlap;
  int fold_waits;

  task automatic compare_twin();
    if (step.ready !== twin_step.ready || close.ready !== twin_close.ready ||
        busy !== twin_busy || row_drain.row_valid !== twin_row_drain.row_valid ||
        (row_drain.row_valid && row_drain.row !== twin_row_drain.row) ||
        row_drain.word_valid !== twin_row_drain.word_valid ||
        (row_drain.word_valid && row_drain.word_last !== twin_row_drain.word_last) ||
        status.occurrence_valid !== twin_status.occurrence_valid ||
        status.park_free !== twin_status.park_free ||
        events.rows_flagged !== twin_events.rows_flagged) begin
      $fatal(1, "gated and ungated designs differ at cycle %0d", cycle);
    end
  endtask

  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    compare_twin();
    step_fire = step.valid && step.ready;
    close_fire = close.valid && close.ready;
    row_fire = row_drain.row_valid && row_drain.row_ready;
    row_word_fire = row_drain.word_valid && row_drain.word_ready;
    sampled_row = row_drain.row;
    sampled_row_word = row_drain.word;
    sampled_twin_row_word = twin_row_drain.word;
    sampled_row_word_last = row_drain.word_last;
    sampled_occurrence = status.occurrence_valid;
    sampled_occurrence_destination = status.occurrence_destination;
    sampled_park_free = status.park_free;
    sampled_flagged = events.rows_flagged;
    sampled_busy = busy;
    sampled_fold = u_dut.u_optimizer.fold_take;
    sampled_sums = u_dut.u_optimizer.sums[u_dut.u_optimizer.fold_set];
    sampled_scalar = u_dut.u_optimizer.scalar_valid;
    sampled_step = u_dut.u_optimizer.scalar_step;
    if (u_dut.u_optimizer.context_valid == 2'b11 &&
        u_dut.u_optimizer.shadow_valid[1] && u_dut.u_optimizer.shadow[1].square &&
        u_dut.u_optimizer.shadow_valid[2] && u_dut.u_optimizer.shadow[2].square &&
        u_dut.u_optimizer.shadow[1].set != u_dut.u_optimizer.shadow[2].set) begin
      square_overlap++;
    end
    if (u_dut.u_optimizer.fold_valid && !u_dut.u_optimizer.fold_ready) fold_waits++;
    if (drain.bag_valid || drain.word_valid || events.bags_discarded != '0) begin
      $fatal(1, "bag drain in an adagrad phase at cycle %0d", cycle);
    end
    #1;
  endtask

  task automatic reset_design(int cycles);
    rst_n = 1'b0;
    step.valid = 1'b0;
    close.valid = 1'b0;
    row_drain.row_ready = 1'b0;
    row_drain.word_ready = 1'b0;
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      cycle++;
      if (step.ready || close.ready) $fatal(1, "ready in reset");
      if (index > 0 && (row_drain.row_valid || row_drain.word_valid || status.occurrence_valid ||
                        status.park_free || busy)) begin
        $fatal(1, "row valid, pulse or busy in reset");
      end
      #1;
    end
    rst_n = 1'b1;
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

  function automatic int steps_of(int item, int dim, logic discard);
    if (discard || item_kind[item] == ITEM_MOMENTUM) return 1;
    if (item_kind[item] == ITEM_RUN && item_flag[item] != 0) return 1;
    return (dim + item_width[item] - 1) / item_width[item];
  endfunction

  // one step of a momentum, parked row or position entry, as unpack sends it
  task automatic drive_step(int item, int dim, int slot, int index, int steps, logic discard);
    int width;
    int first_element;
    int elements;
    int first_lane;
    lane_data_t lanes;
    group_mask_t groups;
    logic last;
    entry_kind_e kind;

    kind = entry_kind_e'(item_kind[item]);
    width = item_width[item];
    first_element = index * width;
    elements = dim - first_element < width ? dim - first_element : width;
    if (kind == ENTRY_MOMENTUM) elements = 1;
    first_lane = first_element % LANES;
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = $urandom;
    groups = '0;
    for (int lane = first_lane; lane < first_lane + elements; lane++) begin
      if (kind == ENTRY_MOMENTUM) lanes[lane] = item_value[item];
      else if (item_count[item] != 0)
        lanes[lane] = values[item_first[item]+first_element+lane-first_lane];
      groups[lane/GROUP_LANES] = 1'b1;
    end
    if (kind == ENTRY_RUN_GRADIENT && item_flag[item] != 0) groups = '0;
    last = index == steps - 1;
    step.valid = 1'b1;
    step.value = lanes;
    step.groups = discard ? '0 : groups;
    step.word = acc_word_t'(item_base[item] + first_element / LANES);
    step.bag = acc_word_t'(item_base[item]);
    step.slot = slot_t'(slot);
    step.weight = item_weight[item];
    step.first_row = 1'($urandom);
    step.row_end = last;
    step.bag_end = 1'b0;
    step.discard = discard;
    step.scatter = '{
        kind: kind,
        destination: destination_t'(item_destination[item]),
        gradient: gradient_word_t'(item_park[item])
    };
    step.error = item_error[item] != 0;
  endtask

  int runs_checked;
  int words_checked;
  int steps_sent;

  task automatic run_phase(int phase);
    int slot;
    int dim;
    int words;
    int first_item;
    int last_item;
    int item;
    int step_index;
    int steps;
    int pending[DESTINATIONS];
    bit destination_open[DESTINATIONS];
    int occurrences[$];
    int closes[$];
    int sent_closes[$];
    bit close_known[$];
    int headers[$];
    bit header_known[$];
    int folds[$];
    int scalars[$];
    logic [31:0] steps_seen[int];
    int row_word;
    int flags;
    int runs_started;
    int park_frees;
    int park_slots;
    int abort_item;
    int phase_cycle;
    int quiet_cycles;
    bit aborted;

    slot = phase_slot[phase];
    dim = phase_dim[phase];
    words = phase_words[phase];
    first_item = phase_first_item[phase];
    last_item = first_item + phase_items[phase] - 1;
    abort_item = phase_abort_item[phase] == NO_ITEM ? last_item + 1 :
        first_item + phase_abort_item[phase];
    park_slots = GRADIENT_WORDS / words;
    aborted = 1'b0;
    for (int destination = 0; destination < DESTINATIONS; destination++) begin
      pending[destination] = 0;
      destination_open[destination] = 1'b0;
    end
    jobs.job[slot] = '0;
    jobs.job[slot].adagrad = 1'b1;
    jobs.job[slot].pool = POOL_WEIGHTED_SUM;
    jobs.job[slot].table_desc.dim = dim_t'(dim);
    jobs.job[slot].table_desc.format = row_format_e'(phase_format[phase]);
    jobs.job[slot].range_rule = range_rule_e'(phase_rule[phase]);
    jobs.job[slot].learning_rate = phase_lr[phase];
    jobs.job[slot].epsilon = phase_eps[phase];
    jobs.active = JOB_SLOTS'(1) << slot;
    jobs.aborted = '0;
    item = first_item;
    step_index = 0;
    steps = 0;
    row_word = 0;
    flags = 0;
    runs_started = 0;
    park_frees = 0;
    phase_cycle = 0;
    quiet_cycles = 0;
    idle_step();
    close.valid = 1'b0;

    forever begin
      next_cycle();
      phase_cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
      if (phase_reset_cycle[phase] != 0 && phase_cycle == phase_reset_cycle[phase]) begin
        reset_design(RESET_CYCLES);
        jobs.active  = '0;
        jobs.aborted = '0;
        $display("adagrad phase %0d: reset at cycle %0d", phase, cycle);
        return;
      end
      if (step_fire || close_fire || row_word_fire || sampled_occurrence || sampled_park_free) begin
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
      if (quiet_cycles > STALL_LIMIT) begin
        $fatal(1, "no progress in adagrad phase %0d at cycle %0d, item %0d", phase, cycle, item);
      end

      // one pulse per position, in issue order
      if (sampled_occurrence) begin
        if (occurrences.size() == 0) $fatal(1, "occurrence pulse with none expected");
        if (int'(sampled_occurrence_destination) != item_destination[occurrences[0]]) begin
          $fatal(1, "occurrence of destination %0d, expected %0d", sampled_occurrence_destination,
                 item_destination[occurrences[0]]);
        end
        pending[item_destination[occurrences[0]]]--;
        void'(occurrences.pop_front());
      end
      for (int index = 0; index < JOB_SLOTS; index++) begin
        if (index != slot && sampled_flagged[index] != '0) $fatal(1, "flag for slot %0d", index);
        flags += int'(sampled_flagged[index]);
      end

      // parking slots come back in close order, one per run
      if (sampled_park_free) begin
        park_frees++;
        if (park_frees > runs_started) $fatal(1, "parking slot freed with no run");
      end

      // lane sums as they enter the fold, and the step size as it leaves the scalar path
      if (sampled_fold && !aborted) begin
        int close_item;
        if (folds.size() == 0) $fatal(1, "fold with no run expected");
        close_item = folds.pop_front();
        for (int lane = 0; lane < LANES; lane++) begin
          if (sampled_sums[lane] !== values[item_sums_first[close_item]+lane]) begin
            $fatal(1, "run of destination %0d lane %0d sum %h, expected %h",
                   item_destination[close_item], lane, sampled_sums[lane],
                   values[item_sums_first[close_item]+lane]);
          end
        end
        scalars.push_back(close_item);
      end
      if (sampled_scalar && !aborted) begin
        int close_item;
        if (scalars.size() == 0) $fatal(1, "scalar result with no run expected");
        close_item = scalars.pop_front();
        if (sampled_step !== values[item_scalars_first[close_item]]) begin
          $fatal(1, "run of destination %0d step %h, expected %h", item_destination[close_item],
                 sampled_step, values[item_scalars_first[close_item]]);
        end
      end

      // rows leave in close order
      if (row_fire) begin
        int close_item;
        bit known;
        if (sent_closes.size() == 0) $fatal(1, "row drained without a close");
        close_item = sent_closes.pop_front();
        known = close_known.pop_front() && !aborted;
        if (sampled_row.slot != slot_t'(slot) ||
            sampled_row.closing != closing_t'(item_closing[close_item]) ||
            sampled_row.address != address_t'(item_address[close_item]) ||
            sampled_row.words != 5'(words) ||
            (known && (sampled_row.failed != (item_flag[close_item] != 0) ||
                       sampled_row.momentum_valid != (item_flag[close_item] == 0))) ||
            (sampled_row.momentum_valid &&
             sampled_row.momentum_address != address_t'(item_momentum_address[close_item]))) begin
          $fatal(1, "row header %p for destination %0d", sampled_row, item_destination[close_item]);
        end
        if (known && sampled_row.momentum_valid && sampled_row.momentum !== item_value[close_item])
        begin
          $fatal(1, "destination %0d momentum %h, expected %h", item_destination[close_item],
                 sampled_row.momentum, item_value[close_item]);
        end
        runs_checked++;
        headers.push_back(close_item);
        header_known.push_back(known && !sampled_row.failed);
      end
      if (row_word_fire) begin
        if (headers.size() == 0) $fatal(1, "row word before its header");
        if (header_known[0]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            int element;
            element = row_word * LANES + lane;
            if (element < dim) begin
              logic [31:0] want;
              want = values[item_first[headers[0]]+element];
              if (sampled_row_word[lane] !== want || sampled_twin_row_word[lane] !== want) begin
                $fatal(1, "row of destination %0d element %0d: got %h, ungated %h, expected %h",
                       item_destination[headers[0]], element, sampled_row_word[lane],
                       sampled_twin_row_word[lane], want);
              end
            end
          end
        end
        if (sampled_row_word_last != (row_word == words - 1)) begin
          $fatal(1, "row word %0d: word_last %b", row_word, sampled_row_word_last);
        end
        words_checked++;
        if (sampled_row_word_last) begin
          void'(headers.pop_front());
          void'(header_known.pop_front());
          row_word = 0;
        end else begin
          row_word++;
        end
      end
      row_drain.row_ready  = $urandom_range(99) < phase_row_percent[phase];
      row_drain.word_ready = headers.size() != 0 && $urandom_range(99) < phase_word_percent[phase];

      // the stream moves on when its step is taken
      if (step_fire) begin
        steps_sent++;
        if (step_index == steps - 1) begin
          if (item_kind[item] == ITEM_RUN) begin
            occurrences.push_back(item);
            pending[item_destination[item]]++;
          end
          item++;
          step_index = 0;
        end else begin
          step_index++;
        end
      end
      if (close_fire) begin
        int close_item;
        close_item = closes.pop_front();
        destination_open[item_destination[close_item]] = 1'b0;
        sent_closes.push_back(close_item);
        close_known.push_back(!aborted);
        if (!aborted && item_flag[close_item] == 0) folds.push_back(close_item);
      end
      if (!(step.valid && !step_fire)) idle_step();
      if (!(close.valid && !close_fire)) close.valid = 1'b0;

      // closes queue up behind the stream, so the next runs overlap the optimizer
      while (item <= last_item && item_kind[item] == ITEM_CLOSE && step_index == 0) begin
        closes.push_back(item);
        item++;
      end

      // the abort lands between two entries, and the rest of the stream is discarded
      if (!aborted && item >= abort_item && item <= last_item && step_index == 0 && !step.valid)
      begin
        jobs.aborted[slot] = 1'b1;
        aborted = 1'b1;
        folds.delete();
      end

      // a run starts when its destination is free of its previous close and a slot is free
      if (item <= last_item && !step.valid && $urandom_range(99) >= phase_gap_percent[phase]) begin
        bit go;
        go = 1'b1;
        if (item_kind[item] == ITEM_MOMENTUM && step_index == 0) begin
          go = !destination_open[item_destination[item]] && runs_started - park_frees < park_slots;
          if (go) begin
            destination_open[item_destination[item]] = 1'b1;
            runs_started++;
          end
        end
        if (go) begin
          steps = steps_of(item, dim, aborted);
          drive_step(item, dim, slot, step_index, steps, aborted);
        end
      end

      // a run closes once its positions are done
      if (!close.valid && closes.size() != 0 && pending[item_destination[closes[0]]] == 0) begin
        int close_item;
        close_item = closes[0];
        close.valid = 1'b1;
        close.request = '{
            slot: slot_t'(slot),
            destination: destination_t'(item_destination[close_item]),
            closing: closing_t'(item_closing[close_item]),
            base: acc_word_t'(item_base[close_item]),
            words: 5'(words),
            address: address_t'(item_address[close_item]),
            adagrad: 1'b1,
            park: gradient_word_t'(item_park[close_item]),
            momentum_address: address_t'(item_momentum_address[close_item])
        };
      end

      if (item > last_item && occurrences.size() == 0 && closes.size() == 0 &&
          sent_closes.size() == 0 && headers.size() == 0 && !sampled_busy && !close.valid) begin
        break;
      end
    end

    $display("adagrad phase %0d: %0d runs, %0d flags, %0d parking slots freed, %0s, cycle %0d",
             phase, phase_runs[phase], flags, park_frees, aborted ? "aborted" : "complete", cycle);
    if (park_frees != phase_runs[phase]) begin
      $fatal(1, "adagrad phase %0d freed %0d parking slots for %0d runs", phase, park_frees,
             phase_runs[phase]);
    end
    if (!aborted && flags != phase_flags[phase]) begin
      $fatal(1, "adagrad phase %0d flagged %0d positions, expected %0d", phase, flags,
             phase_flags[phase]);
    end
    if (!aborted && (folds.size() != 0 || scalars.size() != 0)) begin
      $fatal(1, "runs never reached the fold");
    end
    jobs.job[slot].adagrad = 1'b0;
    jobs.active = '0;
    jobs.aborted = '0;
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    read_vectors();
    cycle = 0;
    runs_checked = 0;
    words_checked = 0;
    steps_sent = 0;
    square_overlap = 0;
    fold_waits = 0;
    jobs.active = '0;
    jobs.aborted = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) jobs.job[slot] = '0;
    open.valid = 1'b0;
    open.bag = '0;
    drain.bag_ready = 1'b1;
    drain.word_ready = 1'b1;
    close.valid = 1'b0;
    close.request = '0;
    row_drain.row_ready = 1'b0;
    row_drain.word_ready = 1'b0;
    idle_step();
    reset_design(RESET_CYCLES);

    for (int phase = 0; phase < phase_count; phase++) run_phase(phase);

    $display("%0d phases, %0d runs, %0d steps, %0d row words checked in %0d cycles", phase_count,
             runs_checked, steps_sent, words_checked, cycle);
    $display("square steps of two runs interleaved in %0d cycles", square_overlap);
    $display("a fold waited for the fold tree in %0d cycles", fold_waits);
    if (square_overlap == 0) $fatal(1, "square steps of two runs never interleaved");
    if (fold_waits == 0) $fatal(1, "no fold waited for the fold tree");
    $display("PASS");
    $finish;
  end

endmodule
