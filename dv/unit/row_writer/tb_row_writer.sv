module tb_row_writer #(
    parameter int unsigned PORT_INDEX = 0
);

  import mk_pkg::*;

  localparam int unsigned CLOSING_IDS = CLOSING_ROWS;
  localparam int unsigned TABLE_ROWS = 192;
  localparam int unsigned STALL_LIMIT = 20_000;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_OUTSTANDING_ROWS = 64;
  localparam longint unsigned SLOT_REGION = 64'h100_0000;
  // momentum words of a slot's rows, 4 bytes a row, so neighbours share beats
  localparam longint unsigned MOMENTUM_REGION = 64'h80_0000;

  // burst as the memory sees it
  typedef struct packed {
    axi_id_t id;
    address_t address;
    logic [7:0] length;
    logic [7:0] beats_seen;
    int owner;
    logic [1:0] response;
    logic [63:0] ready_time;
  } burst_t;

  logic clk;
  logic rst_n;
  logic busy;

  mk_row_drain_if drain ();
  mk_job_if jobs ();
  mk_axi_write_if #(.DATA_WIDTH(ROW_DATA_WIDTH)) axi ();
  mk_update_status_if status ();
  mk_job_event_if events ();
  mk_log_if log ();
  mk_counter_if counters ();

  mk_row_writer #(
      .PORT_INDEX(PORT_INDEX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .drain(drain),
      .jobs(jobs),
      .axi(axi),
      .status(status),
      .events(events),
      .log(log),
      .counters(counters),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // random numbers
  longint unsigned random_state;
  longint unsigned cycle;

  function automatic longint unsigned mix(longint unsigned value);
    value = value ^ (value >> 30);
    value = value * 64'hbf58476d1ce4e5b9;
    value = value ^ (value >> 27);
    value = value * 64'h94d049bb133111eb;
    return value ^ (value >> 31);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    random_state = random_state + 64'h9e3779b97f4a7c15;
    return int'(mix(random_state) % 64'(limit));
  endfunction

  function automatic logic [31:0] random_word();
    random_state = random_state + 64'h9e3779b97f4a7c15;
    return 32'(mix(random_state) >> 16);
  endfunction

  // element values with the table's precision, and the bytes the table must get
  function automatic logic [31:0] widen_half(logic [15:0] half);
    logic [4:0] exponent;
    logic [9:0] mantissa;
    int shift;
    exponent = half[14:10];
    mantissa = half[9:0];
    if (exponent == 5'd31) return {half[15], 8'hff, mantissa, 13'd0};
    if (exponent != '0) return {half[15], 8'(int'(exponent) + 112), mantissa, 13'd0};
    if (mantissa == '0) return {half[15], 31'd0};
    shift = 0;
    while (!mantissa[9]) begin
      mantissa = mantissa << 1;
      shift++;
    end
    return {half[15], 8'(112 - shift), mantissa[8:0], 14'd0};
  endfunction

  function automatic logic [15:0] random_half(row_format_e format);
    logic [15:0] value;
    int unsigned choice;
    value  = 16'(random_word());
    choice = random_below(100);
    if (format == FORMAT_FP16) begin
      if (choice < 3) return FP16_NAN;
      if (choice < 6) return {value[15], 5'd31, 10'd0};
      if (choice < 15) return {value[15], 5'd0, value[9:0]};
      if (value[14:10] == 5'd31) value[14:10] = 5'd30;
    end else begin
      if (choice < 3) return BF16_NAN;
      if (choice < 6) return {value[15], 8'hff, 7'd0};
      if (choice < 15) return {value[15], 8'd0, value[6:0]};
      if (value[14:7] == 8'hff) value[14:7] = 8'hfe;
    end
    return value;
  endfunction

  localparam logic [15:0] FP16_NAN = 16'h7e00;
  localparam logic [15:0] BF16_NAN = 16'h7fc0;

  // tables, one per job slot
  address_t table_base[JOB_SLOTS];
  int unsigned table_pitch[JOB_SLOTS];

  // rows in flight, by closing id
  bit in_use[CLOSING_IDS];
  bit row_busy[JOB_SLOTS][TABLE_ROWS];
  int unsigned row_slot[CLOSING_IDS];
  int unsigned row_index[CLOSING_IDS];
  address_t row_address[CLOSING_IDS];
  int unsigned row_length[CLOSING_IDS];
  bit row_failed[CLOSING_IDS];
  bit row_may_drop[CLOSING_IDS];
  int unsigned row_bytes_done[CLOSING_IDS];
  int unsigned row_bursts[CLOSING_IDS];
  int unsigned row_answered[CLOSING_IDS];
  bit row_error[CLOSING_IDS];
  bit row_momentum[CLOSING_IDS];
  address_t row_momentum_address[CLOSING_IDS];
  logic [31:0] row_momentum_value[CLOSING_IDS];
  int row_id[CLOSING_IDS];
  logic [7:0] expected_byte[address_t];
  int byte_owner[address_t];

  // drain stimulus
  int unsigned header_queue[$];
  lane_data_t word_queue[$];
  bit word_last_queue[$];
  int unsigned word_row_queue[$];
  int unsigned headers_offered;
  int unsigned headers_shown;

  // memory
  burst_t address_queue[$];
  burst_t response_queue[ROW_WRITE_IDS][$];
  int unsigned rows_open_in_memory;

  // traffic settings
  int unsigned row_percent;
  int unsigned word_percent;
  int unsigned awready_percent;
  int unsigned wready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned error_percent;
  int unsigned failed_percent;
  int unsigned abort_period;
  int unsigned momentum_percent;
  bit generating;
  bit started;

  // results
  int unsigned rows_offered;
  int unsigned rows_written;
  int unsigned rows_dropped;
  int unsigned rows_failed;
  int unsigned rows_with_errors;
  int unsigned rows_split;
  int unsigned rows_written_after_abort;
  int unsigned second_bursts_after_abort;
  int unsigned momenta_written;
  int unsigned momenta_with_errors;
  int unsigned momenta_after_abort;
  int unsigned row_written_pulses;
  int unsigned write_error_pulses;
  int unsigned expected_write_errors;
  int unsigned max_rows_open;
  int unsigned data_beats;
  log_entry_t expected_logs[$];
  longint unsigned last_beat;
  longint unsigned last_written;

  function automatic int unsigned row_span(address_t address, int unsigned length);
    return (int'(address[5:0]) + length + 63) / 64;
  endfunction

  function automatic int unsigned row_burst_count(address_t address, int unsigned length);
    return row_span(address, length) > 64 - int'(address[11:6]) ? 2 : 1;
  endfunction

  // table layout of one slot: dimension, format, pitch and a base that puts rows across 4 kb
  task automatic set_table(int unsigned slot, int unsigned dim, row_format_e format,
                           int unsigned pitch);
    address_t base;
    int unsigned bytes;
    bytes = row_bytes(dim_t'(dim), format);
    if (pitch < bytes) pitch = bytes;
    base = SLOT_REGION * (slot + 1) + address_t'(4 * random_below(1024));
    if (random_below(2) == 0)
      base = base - address_t'(base[11:0]) + 4096 - address_t'(4 * random_below(16));
    table_base[slot] = base;
    table_pitch[slot] = pitch;
    jobs.job[slot].table_desc.dim = dim_t'(dim);
    jobs.job[slot].table_desc.format = format;
    jobs.job[slot].table_desc.pitch = 16'(pitch);
    jobs.job[slot].table_desc.base = base;
  endtask

  task automatic random_tables();
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      int unsigned dim;
      row_format_e format;
      int unsigned pitch;
      format = row_format_e'(random_below(3));
      case (random_below(
          4
      ))
        0: dim = 8 + random_below(9);
        1: dim = 8 + random_below(121);
        2: dim = 64 * (1 + random_below(16));
        default: dim = 8 + random_below(1017);
      endcase
      pitch = row_bytes(dim_t'(dim), format);
      if (pitch <= 16 && random_below(2) == 0) pitch = 16;
      else if (pitch <= 32) pitch = 32;
      else pitch = pitch + 4 * random_below(9);
      set_table(slot, dim, format, pitch);
    end
  endtask

  // one closed row with its words
  function automatic bit make_row();
    int unsigned slot;
    int unsigned index;
    int unsigned closing;
    int unsigned dim;
    int unsigned words;
    int unsigned bytes;
    row_format_e format;
    address_t address;
    int free_ids[$];

    for (int c = 0; c < CLOSING_IDS; c++) if (!in_use[c]) free_ids.push_back(c);
    if (free_ids.size() == 0) return 0;
    slot  = random_below(JOB_SLOTS);
    index = random_below(TABLE_ROWS);
    if (row_busy[slot][index]) return 0;
    closing = free_ids[random_below(free_ids.size())];

    dim = int'(jobs.job[slot].table_desc.dim);
    format = jobs.job[slot].table_desc.format;
    bytes = row_bytes(dim_t'(dim), format);
    words = int'(bag_words(dim_t'(dim)));
    address = table_base[slot] + address_t'(index * table_pitch[slot]);

    in_use[closing] = 1'b1;
    row_busy[slot][index] = 1'b1;
    row_slot[closing] = slot;
    row_index[closing] = index;
    row_address[closing] = address;
    row_length[closing] = bytes;
    row_failed[closing] = random_below(100) < failed_percent;
    row_may_drop[closing] = row_failed[closing] || jobs.aborted[slot];
    row_bytes_done[closing] = 0;
    row_bursts[closing] = row_burst_count(address, bytes);
    row_answered[closing] = 0;
    row_error[closing] = 1'b0;
    row_id[closing] = -1;
    if (row_bursts[closing] == 2) rows_split++;
    row_momentum[closing] = random_below(100) < momentum_percent;
    row_momentum_address[closing] = table_base[slot] + address_t'(MOMENTUM_REGION + 4 * index);
    row_momentum_value[closing] = random_word();
    if (row_momentum[closing]) begin
      for (int b = 0; b < 4; b++) begin
        expected_byte[row_momentum_address[closing]+address_t'(b)] =
            row_momentum_value[closing][8*b+:8];
        byte_owner[row_momentum_address[closing]+address_t'(b)] = closing;
      end
    end

    for (int w = 0; w < int'(words); w++) begin
      lane_data_t word;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned element;
        element = 64 * w + lane;
        word[lane] = random_word();
        if (element < dim) begin
          if (format == FORMAT_FP32) begin
            for (int b = 0; b < 4; b++) begin
              expected_byte[address+address_t'(4*element+b)] = word[lane][8*b+:8];
              byte_owner[address+address_t'(4*element+b)] = closing;
            end
          end else begin
            logic [15:0] half;
            half = random_half(format);
            word[lane] = format == FORMAT_FP16 ? widen_half(half) : {half, 16'h0000};
            for (int b = 0; b < 2; b++) begin
              expected_byte[address+address_t'(2*element+b)] = half[8*b+:8];
              byte_owner[address+address_t'(2*element+b)] = closing;
            end
          end
        end
      end
      word_queue.push_back(word);
      word_last_queue.push_back(w == int'(words) - 1);
      word_row_queue.push_back(headers_offered);
    end
    header_queue.push_back(closing);
    headers_offered++;
    rows_offered++;
    return 1;
  endfunction

  // drain source: a row's words from the cycle its header is offered, the next header free to go
  // ahead of them
  always @(posedge clk) begin
    if (!rst_n) begin
      drain.row_valid  <= 1'b0;
      drain.word_valid <= 1'b0;
    end else begin
      if (generating && header_queue.size() < 3) void'(make_row());

      if (!drain.row_valid || drain.row_ready) begin
        if (header_queue.size() != 0 && random_below(100) < row_percent) begin
          int unsigned closing;
          closing = header_queue.pop_front();
          drain.row_valid <= 1'b1;
          drain.row.slot <= slot_t'(row_slot[closing]);
          drain.row.closing <= closing_t'(closing);
          drain.row.address <= row_address[closing];
          drain.row.words <= bag_words(jobs.job[row_slot[closing]].table_desc.dim);
          drain.row.failed <= row_failed[closing];
          drain.row.momentum_valid <= row_momentum[closing];
          drain.row.momentum_address <= row_momentum_address[closing];
          drain.row.momentum <= row_momentum_value[closing];
          headers_shown++;
        end else begin
          drain.row_valid <= 1'b0;
          drain.row <= 'x;
        end
      end

      if (!drain.word_valid || drain.word_ready) begin
        if (word_queue.size() != 0 && word_row_queue[0] < headers_shown && random_below(
                100
            ) < word_percent) begin
          drain.word_valid <= 1'b1;
          drain.word <= word_queue.pop_front();
          drain.word_last <= word_last_queue.pop_front();
          void'(word_row_queue.pop_front());
        end else begin
          drain.word_valid <= 1'b0;
          drain.word <= 'x;
          drain.word_last <= 1'bx;
        end
      end
    end
  end

  // job slots, each aborted now and then for a few hundred cycles, or held aborted by the sequence
  logic [JOB_SLOTS-1:0] random_aborts;
  logic [JOB_SLOTS-1:0] forced_aborts;

  always @(posedge clk) begin
    if (!rst_n) begin
      random_aborts = '0;
      jobs.aborted <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (abort_period == 0 ? random_aborts[slot] : random_below(
                random_aborts[slot] ? 300 : abort_period
            ) == 0) begin
          random_aborts[slot] = !random_aborts[slot];
        end
      end
      jobs.aborted <= random_aborts | forced_aborts;
      for (int c = 0; c < CLOSING_IDS; c++) begin
        if (in_use[c] && jobs.aborted[row_slot[c]]) row_may_drop[c] = 1'b1;
      end
      if (dut.issue_second && jobs.aborted[dut.header.slot]) second_bursts_after_abort++;
      if (dut.issue_momentum && jobs.aborted[dut.header.slot]) momenta_after_abort++;
    end
  end

  // write memory: address and data in order, responses in order per id and in any order across
  task automatic take_beat();
    burst_t   burst;
    address_t beat_address;
    if (address_queue.size() == 0) $fatal(1, "data beat with no burst address");
    burst = address_queue[0];
    beat_address = burst.address + address_t'(64 * int'(burst.beats_seen));
    for (int b = 0; b < ROW_BEAT_BYTES; b++) begin
      address_t address;
      int owner;
      if (!axi.wstrb[b]) continue;
      address = beat_address + address_t'(b);
      if (!expected_byte.exists(address)) begin
        $fatal(1, "byte %h written outside every row waiting for its write", address);
      end
      owner = byte_owner[address];
      if (burst.owner < 0) begin
        burst.owner = owner;
        if (row_id[owner] < 0) row_id[owner] = int'(burst.id);
        else if (row_id[owner] != int'(burst.id))
          $fatal(1, "row %h on two ids", row_address[owner]);
      end else if (burst.owner != owner) begin
        $fatal(1, "burst at %h holds bytes of two rows", burst.address);
      end
      if (row_failed[owner]) $fatal(1, "failed row %h written", row_address[owner]);
      if (axi.wdata[8*b+:8] != expected_byte[address]) begin
        $fatal(1, "byte %h of row %h (slot %0d, format %0d): %h, expected %h", address,
               row_address[owner], row_slot[owner], jobs.job[row_slot[owner]].table_desc.format,
               axi.wdata[8*b+:8], expected_byte[address]);
      end
      expected_byte.delete(address);
      byte_owner.delete(address);
      row_bytes_done[owner]++;
    end
    if (burst.owner < 0) $fatal(1, "beat at %h without strobes", beat_address);
    if (axi.wlast != (burst.beats_seen == burst.length)) begin
      $fatal(1, "burst at %h: wlast %0d on beat %0d of %0d", burst.address, axi.wlast,
             burst.beats_seen, burst.length + 1);
    end
    burst.beats_seen++;
    address_queue[0] = burst;
    if (axi.wlast) begin
      void'(address_queue.pop_front());
      burst.ready_time = cycle + 64'(latency_min + random_below(latency_max - latency_min + 1));
      burst.response = random_below(100) < error_percent ?
          (random_below(2) == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
      response_queue[burst.id].push_back(burst);
    end
  endtask

  // the row's bursts answer first and its momentum write last, each write logged once
  task automatic take_response();
    burst_t burst;
    int owner;
    bit error;
    burst = response_queue[axi.bid].pop_front();
    owner = burst.owner;
    row_answered[owner]++;
    error = axi.bresp != AXI_RESP_OKAY;
    if (row_answered[owner] <= row_bursts[owner]) begin
      if (error) row_error[owner] = 1'b1;
      if (row_answered[owner] == row_bursts[owner] && row_error[owner]) begin
        expected_logs.push_back(
            '{code: LOG_WRITE, source: PORT_INDEX == 0 ? SOURCE_PORT0 : SOURCE_PORT1,
            seq: jobs.job[row_slot[owner]].seq, detail: 64'(row_address[owner])});
        expected_write_errors++;
        rows_with_errors++;
      end
    end else if (error) begin
      expected_logs.push_back(
          '{code: LOG_WRITE, source: PORT_INDEX == 0 ? SOURCE_PORT0 : SOURCE_PORT1,
          seq: jobs.job[row_slot[owner]].seq, detail: 64'(row_momentum_address[owner])});
      expected_write_errors++;
      momenta_with_errors++;
    end
    if (row_answered[owner] == row_bursts[owner] + (row_momentum[owner] ? 1 : 0)) begin
      rows_open_in_memory--;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      address_queue.delete();
      for (int id = 0; id < ROW_WRITE_IDS; id++) response_queue[id].delete();
      rows_open_in_memory = 0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        burst_t burst;
        burst = '0;
        burst.id = axi.awid;
        burst.address = axi.awaddr;
        burst.length = axi.awlen;
        burst.owner = -1;
        address_queue.push_back(burst);
      end
      if (axi.wvalid && axi.wready) begin
        take_beat();
        data_beats++;
        last_beat = cycle;
      end
      if (axi.bvalid && axi.bready) take_response();

      // rows with writes outstanding, counted from their first address to their last response
      if (dut.issue_first) begin
        rows_open_in_memory++;
        if (rows_open_in_memory > max_rows_open) max_rows_open = rows_open_in_memory;
        if (rows_open_in_memory > MAX_OUTSTANDING_ROWS) begin
          $fatal(1, "%0d rows with writes outstanding", rows_open_in_memory);
        end
      end

      axi.awready <= random_below(100) < awready_percent;
      axi.wready  <= random_below(100) < wready_percent;

      if (!axi.bvalid || axi.bready) begin
        int unsigned candidates[$];
        candidates.delete();
        for (int id = 0; id < ROW_WRITE_IDS; id++) begin
          if (response_queue[id].size() != 0 && response_queue[id][0].ready_time <= cycle) begin
            candidates.push_back(id);
          end
        end
        axi.bvalid <= 1'b0;
        if (candidates.size() != 0 && random_below(100) < 80) begin
          int unsigned id;
          id = candidates[random_below(candidates.size())];
          axi.bvalid <= 1'b1;
          axi.bid <= axi_id_t'(id);
          axi.bresp <= response_queue[id][0].response;
        end
      end
    end
  end

  // written rows, counters, events and the log
  always @(posedge clk) begin
    if (started && rst_n) begin
      if (status.written_valid) begin
        int unsigned closing;
        closing = int'(status.written_closing);
        if (!in_use[closing]) $fatal(1, "written pulse for closing row %0d not in flight", closing);
        if (row_bytes_done[closing] == 0) begin
          if (!row_may_drop[closing]) begin
            $fatal(1, "row %h dropped, but neither failed nor aborted", row_address[closing]);
          end
          if (row_failed[closing]) rows_failed++;
          rows_dropped++;
        end else begin
          automatic int unsigned momentum_bytes = row_momentum[closing] ? 4 : 0;
          if (row_bytes_done[closing] != row_length[closing] + momentum_bytes) begin
            $fatal(1, "row %h reported written with %0d of %0d bytes", row_address[closing],
                   row_bytes_done[closing], row_length[closing] + momentum_bytes);
          end
          if (row_answered[closing] != row_bursts[closing] + (row_momentum[closing] ? 1 : 0)) begin
            $fatal(1, "row %h reported written after %0d of %0d responses", row_address[closing],
                   row_answered[closing], row_bursts[closing]);
          end
          if (row_may_drop[closing] && !row_failed[closing]) rows_written_after_abort++;
          if (row_momentum[closing]) momenta_written++;
          rows_written++;
        end
        for (int b = 0; b < int'(row_length[closing]); b++) begin
          expected_byte.delete(row_address[closing] + address_t'(b));
          byte_owner.delete(row_address[closing] + address_t'(b));
        end
        if (row_momentum[closing]) begin
          for (int b = 0; b < 4; b++) begin
            expected_byte.delete(row_momentum_address[closing] + address_t'(b));
            byte_owner.delete(row_momentum_address[closing] + address_t'(b));
          end
        end
        in_use[closing] = 1'b0;
        row_busy[row_slot[closing]][row_index[closing]] = 1'b0;
        last_written = cycle;
      end
      if (counters.row_written) row_written_pulses++;
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (events.write_error[slot]) write_error_pulses++;
      end
      if (log.valid) begin
        if (expected_logs.size() == 0) $fatal(1, "unexpected log entry %p", log.entry);
        if (log.entry != expected_logs[0]) begin
          $fatal(1, "log entry %p, expected %p", log.entry, expected_logs[0]);
        end
        void'(expected_logs.pop_front());
      end
      if (events.bags_sent != '0 || events.bags_discarded != '0 || events.bags_written != '0 ||
          events.rows_flagged != '0 || events.index_error != '0 || events.read_error != '0 ||
          events.stream_done != '0 || events.offset_error != '0 || events.array_error != '0 ||
          events.port_done != '0 || counters.read_beat || counters.cache_hit ||
          counters.coalesced || counters.stall) begin
        $fatal(1, "event or counter driven that belongs to another unit");
      end
    end
  end

  // reset checks and cycle count
  always @(posedge clk) begin
    cycle++;
    if (!rst_n && started) begin
      if (axi.awvalid || axi.wvalid || axi.bready || drain.row_ready || drain.word_ready) begin
        $fatal(1, "valid or ready high in reset");
      end
    end
    if (rst_n && busy && cycle - last_beat > 64'(STALL_LIMIT) &&
        cycle - last_written > 64'(STALL_LIMIT)) begin
      $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_rows(int unsigned count);
    int unsigned target;
    target = rows_offered + count;
    while (rows_offered < target) @(negedge clk);
  endtask

  task automatic drain_all();
    bit active;
    generating = 1'b0;
    do begin
      @(negedge clk);
      active = header_queue.size() != 0 || word_queue.size() != 0 || drain.row_valid ||
          drain.word_valid || busy;
      for (int c = 0; c < CLOSING_IDS; c++) if (in_use[c]) active = 1'b1;
    end while (active);
    wait_cycles(4);
    if (expected_logs.size() != 0) $fatal(1, "%0d log entries missing", expected_logs.size());
    if (row_written_pulses != rows_written) begin
      $fatal(1, "%0d row written pulses for %0d rows", row_written_pulses, rows_written);
    end
    if (write_error_pulses != expected_write_errors) begin
      $fatal(1, "%0d write error pulses for %0d rows", write_error_pulses, expected_write_errors);
    end
  endtask

  task automatic set_traffic(int unsigned rows, int unsigned words, int unsigned awready,
                             int unsigned wready, int unsigned latency_low,
                             int unsigned latency_high);
    row_percent = rows;
    word_percent = words;
    awready_percent = awready;
    wready_percent = wready;
    latency_min = latency_low;
    latency_max = latency_high;
  endtask

  task automatic clear_rows();
    for (int c = 0; c < CLOSING_IDS; c++) in_use[c] = 1'b0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      for (int index = 0; index < TABLE_ROWS; index++) row_busy[slot][index] = 1'b0;
    end
    expected_byte.delete();
    byte_owner.delete();
    header_queue.delete();
    word_queue.delete();
    word_last_queue.delete();
    word_row_queue.delete();
    expected_logs.delete();
    headers_offered = 0;
    headers_shown = 0;
    rows_written = 0;
    row_written_pulses = 0;
    write_error_pulses = 0;
    expected_write_errors = 0;
  endtask

  // data beats a cycle with every channel ready
  task automatic measure(string name, int unsigned dim, row_format_e format, real minimum);
    int unsigned start_beats;
    real rate;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, dim, format, row_bytes(dim_t'(dim), format));
      table_base[slot] = SLOT_REGION * (slot + 1);
    end
    set_traffic(100, 100, 100, 100, 200, 264);
    error_percent = 0;
    failed_percent = 0;
    generating = 1'b1;
    wait_cycles(1500);
    start_beats = data_beats;
    wait_cycles(4000);
    rate = real'(data_beats - start_beats) / 4000.0;
    $display("%s: %0.3f data beats a cycle", name, rate);
    if (rate < minimum) $fatal(1, "%s: %0.3f beats a cycle, below %0.2f", name, rate, minimum);
    drain_all();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_row_writer.fst");
      $dumpvars(0, tb_row_writer);
    end
    random_state = mix(64'(seed) ^ 64'(PORT_INDEX + 17));
    rst_n = 1'b0;
    started = 1'b0;
    generating = 1'b0;
    abort_period = 0;
    forced_aborts = '0;
    cycle = 0;
    last_beat = 0;
    last_written = 0;
    error_percent = 0;
    failed_percent = 0;
    momentum_percent = 0;
    momenta_written = 0;
    momenta_with_errors = 0;
    momenta_after_abort = 0;
    clear_rows();
    jobs.active = '1;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      jobs.job[slot] = '0;
      jobs.job[slot].seq = random_word();
      jobs.job[slot].scatter = 1'b1;
    end
    random_tables();
    set_traffic(80, 80, 80, 80, 0, 40);
    wait_cycles(3);
    started = 1'b1;
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(1);

    // mixed rows, short latency, errors and failed rows
    error_percent = 5;
    failed_percent = 5;
    generating = 1'b1;
    wait_rows(1500);
    drain_all();

    // new tables, slow channels, long latency, aborts
    random_tables();
    set_traffic(70, 60, 50, 60, 0, 300);
    abort_period = 3000;
    generating   = 1'b1;
    wait_rows(1500);
    drain_all();

    // small rows at pitches of 16 and 32 bytes, long latency, every id and row slot in use
    abort_period = 0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, 8, row_format_e'(slot % 3), slot < 2 ? 16 : 32);
    end
    set_traffic(100, 100, 100, 100, 400, 500);
    max_rows_open = 0;
    generating = 1'b1;
    wait_rows(1500);
    drain_all();
    $display("small rows: %0d rows with writes outstanding at most", max_rows_open);
    if (max_rows_open != MAX_OUTSTANDING_ROWS) begin
      $fatal(1, "%0d rows outstanding at most, expected %0d", max_rows_open, MAX_OUTSTANDING_ROWS);
    end

    // long rows across 4 kb, addresses held back, frequent aborts between the two bursts
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, slot < 2 ? 1024 : 1000 + 8 * slot, row_format_e'(slot % 3),
                4096 + 4 * random_below(16));
    end
    set_traffic(90, 90, 20, 90, 20, 200);
    error_percent = 5;
    failed_percent = 3;
    abort_period = 600;
    generating = 1'b1;
    wait_rows(400);
    drain_all();
    abort_period = 0;

    // abort while the first address of a row across 4 kb waits and its second is not yet issued
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, 1024, FORMAT_FP32, 8192);
      table_base[slot] = SLOT_REGION * (slot + 1) + 64'h800;
    end
    set_traffic(100, 100, 0, 100, 20, 100);
    error_percent = 0;
    failed_percent = 0;
    generating = 1'b1;
    while (!dut.issue_first) @(negedge clk);
    generating = 1'b0;
    wait_cycles(20);
    forced_aborts = '1;
    wait_cycles(5);
    awready_percent = 100;
    wait_cycles(200);
    if (second_bursts_after_abort == 0) $fatal(1, "no second burst issued after an abort");
    forced_aborts = '0;
    drain_all();

    // throughput
    measure("fp16 dimension 128", 128, FORMAT_FP16, 0.95);
    measure("fp32 dimension 1024", 1024, FORMAT_FP32, 0.95);

    // adagrad runs: every row followed by its momentum, W held back, errors on both writes
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      jobs.job[slot].scatter = 1'b0;
      jobs.job[slot].adagrad = 1'b1;
    end
    random_tables();
    momentum_percent = 100;
    set_traffic(90, 90, 60, 15, 0, 200);
    error_percent = 8;
    failed_percent = 5;
    generating = 1'b1;
    wait_rows(1500);
    drain_all();

    // small rows whose momenta share beats, on both ports' kind of pitches, aborts now and then
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, 8 + 8 * random_below(3), row_format_e'(slot % 3), slot < 2 ? 16 : 64);
    end
    set_traffic(100, 100, 80, 50, 50, 400);
    error_percent = 3;
    failed_percent = 3;
    abort_period = 1500;
    generating = 1'b1;
    wait_rows(1500);
    drain_all();
    abort_period = 0;

    // abort between a run's row and its momentum: the row's address waits, the job is aborted,
    // and the momentum write must still follow
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      set_table(slot, 1024, FORMAT_FP32, 8192);
      table_base[slot] = SLOT_REGION * (slot + 1) + 64'h800;
    end
    set_traffic(100, 100, 0, 100, 20, 100);
    error_percent = 0;
    failed_percent = 0;
    generating = 1'b1;
    while (!dut.issue_first) @(negedge clk);
    generating = 1'b0;
    wait_cycles(20);
    forced_aborts = '1;
    wait_cycles(5);
    awready_percent = 100;
    wait_cycles(300);
    if (momenta_after_abort == 0) $fatal(1, "no momentum write issued after an abort");
    forced_aborts = '0;
    drain_all();

    measure("fp16 dimension 128 with momenta", 128, FORMAT_FP16, 0.75);
    momentum_percent = 0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      jobs.job[slot].adagrad = 1'b0;
      jobs.job[slot].scatter = 1'b1;
    end

    // reset with writes outstanding, then a row in the first cycle after reset
    random_tables();
    set_traffic(90, 90, 70, 70, 50, 300);
    error_percent = 5;
    failed_percent = 5;
    abort_period = 2000;
    generating = 1'b1;
    wait_rows(300);
    rst_n = 1'b0;
    generating = 1'b0;
    wait_cycles(1);
    clear_rows();
    row_percent = 100;
    wait_cycles(3);
    rst_n = 1'b1;
    generating = 1'b1;
    @(negedge clk);
    if (!drain.row_valid) $fatal(1, "no row offered in the first cycle after reset");
    row_percent = 90;
    wait_rows(1500);
    drain_all();

    if (momenta_written == 0 || momenta_with_errors == 0 || momenta_after_abort == 0) begin
      $fatal(1, "momentum cases not reached: %0d written, %0d with errors, %0d after an abort",
             momenta_written, momenta_with_errors, momenta_after_abort);
    end
    $display("%0d momenta written, %0d with write errors, %0d issued after an abort",
             momenta_written, momenta_with_errors, momenta_after_abort);
    if (rows_split == 0 || rows_dropped == 0 || rows_failed == 0 || rows_with_errors == 0 ||
        rows_written_after_abort == 0 || second_bursts_after_abort == 0) begin
      $fatal(
          1,
          "cases not reached: %0d split, %0d dropped, %0d failed, %0d with errors, %0d written after an abort, %0d second bursts after an abort",
          rows_split, rows_dropped, rows_failed, rows_with_errors, rows_written_after_abort,
          second_bursts_after_abort);
    end
    $display("%0d rows offered, %0d across 4 kb, %0d dropped, %0d of them failed", rows_offered,
             rows_split, rows_dropped, rows_failed);
    $display(
        "%0d rows with write errors, %0d written whole after an abort, %0d second bursts after an abort",
        rows_with_errors, rows_written_after_abort, second_bursts_after_abort);
    $display("%0d cycles, %0d data beats", cycle, data_beats);
    $display("PASS");
    $finish;
  end

endmodule
