module mk_index_streamer
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mk_job_if.streamer jobs,
    mk_axi_read_if.manager array_read,
    mk_bag_if.streamer port0,
    mk_bag_if.streamer port1,
    mk_bag_if.empty_source empty_bags,
    mk_job_event_if.source events,
    mk_log_if.source log,
    output logic outstanding,
    output logic busy
);

  localparam int unsigned STREAMS = 3;
  localparam int unsigned STREAM_OFFSET = 0;
  localparam int unsigned STREAM_INDEX = 1;
  localparam int unsigned STREAM_WEIGHT = 2;
  localparam int unsigned COUNT_DEPTH = 128;
  localparam int unsigned INDEX_DEPTH = 256;
  localparam int unsigned WEIGHT_DEPTH = 128;
  localparam int unsigned BURSTS = 16;
  localparam int unsigned CREDIT_WIDTH = $clog2(INDEX_DEPTH + 1);
  localparam int unsigned POINTER_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned OUTSTANDING_WIDTH = $clog2(STREAMS * BURSTS + 1);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;

  localparam axi_id_t STREAM_ID[STREAMS] = '{CTL_ID_OFFSET, CTL_ID_INDEX, CTL_ID_WEIGHT};

  // per-slot job fields
  logic [JOB_SLOTS-1:0] wide;
  logic [JOB_SLOTS-1:0] weighted;
  logic [JOB_SLOTS-1:0] mean;
  logic [JOB_SLOTS-1:0] scatter;
  logic [JOB_SLOTS-1:0] range_abort;
  logic [JOB_SLOTS-1:0] adagrad;
  logic [JOB_SLOTS-1:0] no_work;
  logic [JOB_SLOTS-1:0][ROW_COUNT_WIDTH-1:0] rows;
  logic [JOB_SLOTS-1:0][ROW_COUNT_WIDTH-1:0] bag_bound;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_slot_fields
    assign wide[slot] = jobs.job[slot].index64;
    assign weighted[slot] = jobs.job[slot].pool == POOL_WEIGHTED_SUM;
    assign mean[slot] = jobs.job[slot].pool == POOL_MEAN;
    assign scatter[slot] = jobs.job[slot].scatter;
    assign range_abort[slot] = jobs.job[slot].range_rule == RANGE_ABORT;
    assign adagrad[slot] = jobs.job[slot].adagrad;
    assign no_work[slot] = jobs.job[slot].adagrad ? jobs.job[slot].positions == '0
        : jobs.job[slot].bags == '0;
    assign rows[slot] = jobs.job[slot].table_desc.rows;
    assign bag_bound[slot] = ROW_COUNT_WIDTH'(jobs.job[slot].bags);
  end

  // ready outputs stay low until the cycle after reset
  logic enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) enabled <= 1'b0;
    else enabled <= 1'b1;
  end

  // stopped slots
  logic [JOB_SLOTS-1:0] local_stop;
  logic [JOB_SLOTS-1:0] stop;
  logic [JOB_SLOTS-1:0] stop_set;
  logic [JOB_SLOTS-1:0] started;
  logic [JOB_SLOTS-1:0] retired;

  assign stop = local_stop | jobs.aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) local_stop <= '0;
    else local_stop <= (local_stop | stop_set) & ~started & ~retired;
  end

  // job order
  slot_t order[JOB_SLOTS];
  pointer_t tail;
  pointer_t retire_pointer;
  pointer_t sequence_pointer;
  pointer_t fetch_pointer[STREAMS];
  logic start;

  assign jobs.start_ready = enabled && (tail - retire_pointer) != pointer_t'(JOB_SLOTS);
  assign start = jobs.start_valid && jobs.start_ready;

  always_comb begin
    started = '0;
    if (start) started[jobs.start_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (start) order[tail[SLOT_WIDTH-1:0]] <= jobs.start_slot;
  end

  // read-data queues
  logic [CREDIT_WIDTH-1:0] credits[STREAMS];
  logic [STREAMS-1:0] reserve;
  logic [4:0] reserve_beats;
  logic [STREAMS-1:0] release_beat;
  logic [JOB_SLOTS-1:0] count_drained;
  logic [JOB_SLOTS-1:0] index_drained;
  logic [JOB_SLOTS-1:0] weight_drained;

  // offset scan
  logic [JOB_SLOTS-1:0] start_known;
  logic [JOB_SLOTS-1:0][63:0] start_position;
  logic [JOB_SLOTS-1:0][63:0] limit_position;
  logic [JOB_SLOTS-1:0] limit_complete;

  // array reads, registered on arrival
  logic array_beat_valid;
  logic [CTL_DATA_WIDTH-1:0] array_beat_data;
  logic array_beat_error;
  logic array_beat_last;
  logic beat_known;
  slot_t arrived_slot;
  logic [2:0] arrived_first;
  logic [3:0] arrived_end;
  address_t arrived_address;
  logic arrived_stopped;
  logic array_error;
  logic [OUTSTANDING_WIDTH-1:0] in_flight[JOB_SLOTS];

  // fetch streams
  logic [STREAMS-1:0] request_valid;
  logic [STREAMS-1:0] request_ready;
  address_t request_address[STREAMS];
  logic [7:0] request_length[STREAMS];
  slot_t request_slot[STREAMS];
  logic [STREAMS-1:0] fetch_done;
  logic [STREAMS-1:0] beat_valid;
  slot_t beat_slot[STREAMS];
  logic [2:0] beat_first[STREAMS];
  logic [3:0] beat_end[STREAMS];
  address_t beat_address[STREAMS];
  logic [STREAMS-1:0] beat_job_first;
  logic [STREAMS-1:0] beat_job_last;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_fetch
    logic job_valid;
    slot_t slot;
    address_t base;
    logic skip;
    logic stream_wide;
    logic known;
    logic [63:0] first;
    logic [63:0] limit;
    logic complete;

    assign job_valid = fetch_pointer[stream] != tail;
    assign slot = order[fetch_pointer[stream][SLOT_WIDTH-1:0]];

    // an adagrad job reads its bag numbers on the offset stream, and every array from position 0
    if (stream == STREAM_OFFSET) begin : g_offset
      assign base = jobs.job[slot].offset_base;
      assign skip = no_work[slot];
      assign stream_wide = wide[slot];
      assign known = 1'b1;
      assign first = '0;
      assign limit = adagrad[slot] ? 64'(jobs.job[slot].positions) : 64'(jobs.job[slot].bags) + 64'd1;
      assign complete = 1'b1;
    end else begin : g_array
      if (stream == STREAM_INDEX) begin : g_index
        assign base = jobs.job[slot].index_base;
        assign skip = no_work[slot];
        assign stream_wide = wide[slot];
      end else begin : g_weight
        assign base = jobs.job[slot].weight_base;
        assign skip = no_work[slot] || !weighted[slot];
        assign stream_wide = 1'b0;
      end
      assign known = adagrad[slot] || start_known[slot];
      assign first = adagrad[slot] ? '0 : start_position[slot];
      assign limit = adagrad[slot] ? 64'(jobs.job[slot].positions) : limit_position[slot];
      assign complete = adagrad[slot] || limit_complete[slot];
    end

    mk_index_streamer_fetch #(
        .BURSTS(BURSTS),
        .CREDIT_WIDTH(CREDIT_WIDTH)
    ) u_fetch (
        .clk(clk),
        .rst_n(rst_n),
        .job_valid(job_valid),
        .job_slot(slot),
        .job_skip(skip),
        .job_stop(stop[slot]),
        .job_base(base),
        .job_wide(stream_wide),
        .job_start_known(known),
        .job_start(first),
        .job_limit(limit),
        .job_final(complete),
        .job_done(fetch_done[stream]),
        .credits(credits[stream]),
        .request_valid(request_valid[stream]),
        .request_ready(request_ready[stream]),
        .request_address(request_address[stream]),
        .request_length(request_length[stream]),
        .request_slot(request_slot[stream]),
        .beat_valid(beat_valid[stream]),
        .beat_last(array_beat_last),
        .beat_slot(beat_slot[stream]),
        .beat_first(beat_first[stream]),
        .beat_end(beat_end[stream]),
        .beat_address(beat_address[stream]),
        .beat_job_first(beat_job_first[stream]),
        .beat_job_last(beat_job_last[stream])
    );
  end

  // array reads
  mk_index_streamer_read #(
      .STREAMS(STREAMS),
      .STREAM_ID(STREAM_ID),
      .OUTSTANDING_WIDTH(OUTSTANDING_WIDTH)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .enabled(enabled),
      .array_read(array_read),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .request_address(request_address),
      .request_length(request_length),
      .request_slot(request_slot),
      .reserve(reserve),
      .reserve_beats(reserve_beats),
      .beat_address(beat_address),
      .beat_slot(beat_slot),
      .beat_first(beat_first),
      .beat_end(beat_end),
      .stop(stop),
      .array_beat_valid(array_beat_valid),
      .array_beat_data(array_beat_data),
      .array_beat_error(array_beat_error),
      .array_beat_last(array_beat_last),
      .beat_known(beat_known),
      .beat_valid(beat_valid),
      .arrived_slot(arrived_slot),
      .arrived_first(arrived_first),
      .arrived_end(arrived_end),
      .arrived_address(arrived_address),
      .arrived_stopped(arrived_stopped),
      .array_error(array_error),
      .in_flight(in_flight),
      .outstanding(outstanding)
  );

  // index, bag-number and weight beats go straight to their queues
  logic keep_index;
  logic keep_weight;
  logic bag_beat;
  logic keep_bag;
  logic release_bag;

  assign keep_index = beat_valid[STREAM_INDEX] && !array_beat_error && !arrived_stopped;
  assign bag_beat = beat_valid[STREAM_OFFSET] && adagrad[arrived_slot];
  assign keep_bag = bag_beat && !array_beat_error && !arrived_stopped;
  assign release_bag = bag_beat && !keep_bag;
  assign keep_weight = beat_valid[STREAM_WEIGHT] && !array_beat_error && !arrived_stopped;
  assign release_beat[STREAM_INDEX] = beat_valid[STREAM_INDEX] && !keep_index;
  assign release_beat[STREAM_WEIGHT] = beat_valid[STREAM_WEIGHT] && !keep_weight;

  // offset scan
  logic count_write;
  logic [8*BAG_COUNT_WIDTH-1:0] count_data;
  logic [2:0] count_first;
  logic [3:0] count_end;
  slot_t count_slot;
  logic scan_error;
  slot_t scan_error_slot;
  logic [BAG_NUMBER_WIDTH-1:0] scan_error_bag;
  logic scan_stage_valid;
  slot_t scan_stage_slot;

  mk_index_streamer_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid[STREAM_OFFSET] && !adagrad[arrived_slot]),
      .beat_drop(array_beat_error || arrived_stopped),
      .beat_data(array_beat_data),
      .beat_first(arrived_first),
      .beat_end(arrived_end),
      .beat_slot(arrived_slot),
      .beat_wide(wide[arrived_slot]),
      .beat_job_first(beat_job_first[STREAM_OFFSET]),
      .beat_job_last(beat_job_last[STREAM_OFFSET]),
      .stop(stop),
      .clear(started),
      .count_valid(count_write),
      .count_data(count_data),
      .count_first(count_first),
      .count_end(count_end),
      .count_slot(count_slot),
      .count_release(release_beat[STREAM_OFFSET]),
      .start_known(start_known),
      .start(start_position),
      .limit(limit_position),
      .complete(limit_complete),
      .error_valid(scan_error),
      .error_slot(scan_error_slot),
      .error_bag(scan_error_bag),
      .stage_valid(scan_stage_valid),
      .stage_slot(scan_stage_slot)
  );

  // queues
  logic [$clog2(COUNT_DEPTH+1)-1:0] count_credits;
  logic [$clog2(WEIGHT_DEPTH+1)-1:0] weight_credits;
  logic [1:0] count_head;
  logic [1:0] count_flag_unused;
  logic [1:0] weight_flag_unused;
  bag_count_t count_value;
  bag_count_t count_next_unused;
  logic count_pop;
  logic [1:0] index_head;
  logic [1:0][63:0] index_entry;
  logic [1:0] index_flag;
  logic [1:0] index_pop;
  logic [1:0] weight_head;
  logic [1:0][31:0] weight_entry;
  logic [1:0] weight_pop;
  slot_t offset_fetch_slot;
  logic [CREDIT_WIDTH-1:0] bag_credits;
  logic [JOB_SLOTS-1:0] bag_drained;

  mk_index_streamer_queue #(
      .DEPTH(COUNT_DEPTH),
      .LANE_BITS(BAG_COUNT_WIDTH)
  ) u_count_queue (
      .clk(clk),
      .rst_n(rst_n),
      .credits(count_credits),
      .reserve_valid(reserve[STREAM_OFFSET] && !adagrad[request_slot[STREAM_OFFSET]]),
      .reserve_beats(reserve_beats),
      .release_valid(release_beat[STREAM_OFFSET]),
      .write_valid(count_write),
      .write_data(count_data),
      .write_first(count_first),
      .write_end(count_end),
      .write_wide(1'b0),
      .write_slot(count_slot),
      .head_count(count_head),
      .head_entry({count_next_unused, count_value}),
      .head_flag(count_flag_unused),
      .pop({1'b0, count_pop}),
      .discard(stop),
      .bound('0),
      .drained(count_drained)
  );

  mk_index_streamer_queue #(
      .DEPTH(INDEX_DEPTH),
      .LANE_BITS(32),
      .WIDE(1'b1),
      .COMPARE(1'b1)
  ) u_index_queue (
      .clk(clk),
      .rst_n(rst_n),
      .credits(credits[STREAM_INDEX]),
      .reserve_valid(reserve[STREAM_INDEX]),
      .reserve_beats(reserve_beats),
      .release_valid(release_beat[STREAM_INDEX]),
      .write_valid(keep_index),
      .write_data(array_beat_data),
      .write_first(wide[arrived_slot] ? {1'b0, arrived_first[2:1]} : arrived_first),
      .write_end(wide[arrived_slot] ? {1'b0, arrived_end[3:1]} : arrived_end),
      .write_wide(wide[arrived_slot]),
      .write_slot(arrived_slot),
      .head_count(index_head),
      .head_entry(index_entry),
      .head_flag(index_flag),
      .pop(index_pop),
      .discard(stop),
      .bound(rows),
      .drained(index_drained)
  );

  mk_index_streamer_queue #(
      .DEPTH(WEIGHT_DEPTH),
      .LANE_BITS(32)
  ) u_weight_queue (
      .clk(clk),
      .rst_n(rst_n),
      .credits(weight_credits),
      .reserve_valid(reserve[STREAM_WEIGHT]),
      .reserve_beats(reserve_beats),
      .release_valid(release_beat[STREAM_WEIGHT]),
      .write_valid(keep_weight),
      .write_data(array_beat_data),
      .write_first(arrived_first),
      .write_end(arrived_end),
      .write_wide(1'b0),
      .write_slot(arrived_slot),
      .head_count(weight_head),
      .head_entry(weight_entry),
      .head_flag(weight_flag_unused),
      .pop(weight_pop),
      .discard(stop),
      .bound('0),
      .drained(weight_drained)
  );

  assign offset_fetch_slot = order[fetch_pointer[STREAM_OFFSET][SLOT_WIDTH-1:0]];
  assign credits[STREAM_OFFSET] = adagrad[offset_fetch_slot] ? CREDIT_WIDTH'(bag_credits) :
      CREDIT_WIDTH'(count_credits);
  assign credits[STREAM_WEIGHT] = CREDIT_WIDTH'(weight_credits);

  // bag forming, gather bags by the former and scatter-add indices by row port
  logic sequence_valid;
  slot_t sequence_slot;
  logic sequence_done;
  logic [JOB_SLOTS-1:0][1:0] bags_sent;
  logic [JOB_SLOTS-1:0][1:0] rows_flagged;
  logic log_free;
  logic range_valid;
  logic range_stop;
  slot_t range_slot;
  logic [63:0] range_index;
  log_code_e range_code;
  logic [JOB_SLOTS-1:0] holds;

  assign sequence_valid = sequence_pointer != tail;
  assign sequence_slot  = order[sequence_pointer[SLOT_WIDTH-1:0]];

  mk_index_streamer_paths #(
      .BAG_DEPTH(INDEX_DEPTH)
  ) u_paths (
      .clk(clk),
      .rst_n(rst_n),
      .sequence_valid(sequence_valid),
      .sequence_slot(sequence_slot),
      .job_bags(jobs.job[sequence_slot].bags),
      .job_output_base(jobs.job[sequence_slot].output_base),
      .job_output_stride(jobs.job[sequence_slot].output_stride),
      .job_positions(jobs.job[sequence_slot].positions),
      .sequence_done(sequence_done),
      .weighted(weighted),
      .mean(mean),
      .scatter(scatter),
      .adagrad(adagrad),
      .range_abort(range_abort),
      .stop(stop),
      .count_valid(count_head != '0),
      .count_value(count_value),
      .count_pop(count_pop),
      .index_count(index_head),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(index_pop),
      .weight_count(weight_head),
      .weight_entry(weight_entry),
      .weight_pop(weight_pop),
      .bag_credits(bag_credits),
      .bag_reserve_valid(reserve[STREAM_OFFSET] && adagrad[request_slot[STREAM_OFFSET]]),
      .bag_reserve_beats(reserve_beats),
      .bag_release_valid(release_bag),
      .bag_write_valid(keep_bag),
      .bag_write_data(array_beat_data),
      .bag_write_first(arrived_first),
      .bag_write_end(arrived_end),
      .bag_write_wide(wide[arrived_slot]),
      .bag_write_slot(arrived_slot),
      .bag_bound(bag_bound),
      .bag_drained(bag_drained),
      .port0(port0),
      .port1(port1),
      .empty_bags(empty_bags),
      .bags_sent(bags_sent),
      .rows_flagged(rows_flagged),
      .log_free(log_free),
      .range_valid(range_valid),
      .range_stop(range_stop),
      .range_slot(range_slot),
      .range_index(range_index),
      .range_code(range_code),
      .holds(holds)
  );

  // a job is retired once every stage has passed it and nothing of it is left
  slot_t retire_slot;
  logic  retire;

  assign retire_slot = order[retire_pointer[SLOT_WIDTH-1:0]];
  assign retire = retire_pointer != tail && sequence_pointer != retire_pointer &&
      fetch_pointer[STREAM_OFFSET] != retire_pointer &&
      fetch_pointer[STREAM_INDEX] != retire_pointer &&
      fetch_pointer[STREAM_WEIGHT] != retire_pointer && !holds[retire_slot] &&
      bag_drained[retire_slot] && in_flight[retire_slot] == '0 && count_drained[retire_slot] &&
      index_drained[retire_slot] && weight_drained[retire_slot] &&
      !(array_beat_valid && beat_known && arrived_slot == retire_slot) &&
      !(scan_stage_valid && scan_stage_slot == retire_slot);

  always_comb begin
    retired = '0;
    if (retire) retired[retire_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      retire_pointer <= '0;
      sequence_pointer <= '0;
      for (int stream = 0; stream < STREAMS; stream++) fetch_pointer[stream] <= '0;
    end else begin
      if (start) tail <= tail + 1'b1;
      if (retire) retire_pointer <= retire_pointer + 1'b1;
      if (sequence_done) sequence_pointer <= sequence_pointer + 1'b1;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (fetch_done[stream]) fetch_pointer[stream] <= fetch_pointer[stream] + 1'b1;
      end
    end
  end

  // stop causes
  always_comb begin
    stop_set = '0;
    if (array_error) stop_set[arrived_slot] = 1'b1;
    if (scan_error) stop_set[scan_error_slot] = 1'b1;
    if (range_valid && range_stop) stop_set[range_slot] = 1'b1;
  end

  // error log, array and offset errors ahead of range reports
  logic array_log_pending;
  slot_t array_log_slot;
  address_t array_log_address;
  logic offset_log_pending;
  slot_t offset_log_slot;
  logic [BAG_NUMBER_WIDTH-1:0] offset_log_bag;
  logic log_valid;
  log_entry_t log_entry;

  assign log_free = !array_log_pending && !offset_log_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      array_log_pending <= 1'b0;
      offset_log_pending <= 1'b0;
      log_valid <= 1'b0;
    end else begin
      array_log_pending <= array_error;
      offset_log_pending <= scan_error || (offset_log_pending && array_log_pending);
      log_valid <= array_log_pending || offset_log_pending || range_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (array_error) begin
      array_log_slot <= arrived_slot;
      array_log_address <= arrived_address;
    end
    if (scan_error) begin
      offset_log_slot <= scan_error_slot;
      offset_log_bag  <= scan_error_bag;
    end
    if (array_log_pending) begin
      log_entry <= '{
          code: LOG_ARRAY_READ,
          source: SOURCE_STREAMER,
          seq: jobs.job[array_log_slot].seq,
          detail: 64'(array_log_address)
      };
    end else if (offset_log_pending) begin
      log_entry <= '{
          code: LOG_OFFSET,
          source: SOURCE_STREAMER,
          seq: jobs.job[offset_log_slot].seq,
          detail: 64'(offset_log_bag)
      };
    end else begin
      log_entry <= '{
          code: range_code,
          source: SOURCE_STREAMER,
          seq: jobs.job[range_slot].seq,
          detail: range_index
      };
    end
  end

  assign log.valid = log_valid;
  assign log.entry = log_entry;

  // job events
  localparam int unsigned EVENT_COUNT_WIDTH = events.COUNT_WIDTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.bags_sent <= '0;
      events.rows_flagged <= '0;
      events.index_error <= '0;
      events.stream_done <= '0;
      events.offset_error <= '0;
      events.array_error <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        events.bags_sent[slot] <= EVENT_COUNT_WIDTH'(bags_sent[slot]);
        events.rows_flagged[slot] <= EVENT_COUNT_WIDTH'(rows_flagged[slot]);
        events.index_error[slot] <= range_valid && range_stop && range_slot == slot_t'(slot);
        events.offset_error[slot] <= scan_error && scan_error_slot == slot_t'(slot);
        events.array_error[slot] <= array_error && arrived_slot == slot_t'(slot);
      end
      events.stream_done <= retired;
    end
  end

  assign events.bags_discarded = '0;
  assign events.bags_written = '0;
  assign events.read_error = '0;
  assign events.write_error = '0;
  assign events.port_done = '0;

  assign busy = tail != retire_pointer || log_valid || array_log_pending || offset_log_pending;

endmodule
