module tb_rob #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned BEAT_SLOTS = 512,
    parameter int unsigned IDS = 16,
    parameter int unsigned READS_PER_ID = 16,
    parameter int unsigned PORT_INDEX = 0,
    parameter int unsigned ROWS = 8000
);

  import mk_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STALL_LIMIT = 20_000;
  localparam int unsigned FULL_ROW_BEATS = BEAT_SLOTS / ENTRIES;
  // cycles from a missed beat's lookup result to the issue of its read, with arready high and
  // one result a cycle
  localparam int unsigned MISS_WAIT_LIMIT = 24;

  typedef logic [ADDR_WIDTH-7:0] beat_address_t;

  typedef enum int {
    PHASE_IDLE,
    PHASE_MIX,
    PHASE_SINGLE,
    PHASE_FULL_BEATS,
    PHASE_PAGE,
    PHASE_FOUR_BEATS,
    PHASE_HOT,
    PHASE_LONG
  } phase_e;

  // accepted row and what the bench knew about its slot then
  typedef struct packed {
    row_request_t request;
    rob_entry_t entry;
    logic aborted;
    logic [31:0] toggles;
  } expected_t;

  typedef struct packed {
    beat_address_t beat_address;
    logic [7:0] beats;
    logic [7:0] sent;
    axi_id_t id;
    logic [63:0] ready_time;
  } read_t;

  typedef struct packed {
    slot_t slot;
    address_t address;
    logic scatter;
  } report_t;

  typedef struct packed {
    line_address_t line;
    cache_context_t owner;
    logic [63:0] ready_time;
  } lookup_t;

  logic clk;
  logic rst_n;
  logic busy;

  mk_row_if row ();
  mk_axi_read_if axi ();
  mk_beat_if beat ();
  mk_job_if jobs ();
  mk_job_event_if events ();
  mk_log_if log ();
  mk_counter_if counters ();
  mk_cache_if cache ();
  logic cache_enable;

  mk_rob #(
      .ENTRIES(ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS),
      .IDS(IDS),
      .READS_PER_ID(READS_PER_ID),
      .PORT_INDEX(PORT_INDEX)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .row(row),
      .axi(axi),
      .beat(beat),
      .jobs(jobs),
      .events(events),
      .log(log),
      .counters(counters),
      .cache(cache),
      .cache_enable(cache_enable),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // random numbers
  longint unsigned random_state;
  longint unsigned memory_salt;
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

  // memory contents and injected errors, both functions of the address
  function automatic logic [511:0] memory_beat(beat_address_t beat_address);
    logic [511:0] data;
    for (int word = 0; word < 16; word++) begin
      data[32*word+:32] = 32'(mix(64'({beat_address, 4'(word)}) ^ memory_salt));
    end
    return data;
  endfunction

  function automatic logic [7:0] memory_byte(address_t address);
    logic [511:0] data;
    data = memory_beat(address[ADDR_WIDTH-1:6]);
    return data[8*address[5:0]+:8];
  endfunction

  function automatic logic [1:0] memory_response(beat_address_t beat_address);
    longint unsigned hash;
    hash = mix(64'(beat_address) ^ ~memory_salt);
    if (beat_address[34] && hash % 100 < 4) return hash[40] ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  function automatic int unsigned row_beat_count(row_request_t request);
    if (request.zero || request.marker) return 0;
    return (int'(request.address[5:0]) + int'(request.bytes) + 63) / 64;
  endfunction

  // bench state
  phase_e phase;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned arready_percent;
  int unsigned rvalid_percent;
  int unsigned beat_ready_percent;
  int unsigned row_valid_percent;
  int unsigned abort_period;
  int unsigned follow_percent;
  int unsigned stale_percent;
  int unsigned scatter_percent;
  int unsigned hit_percent;
  int unsigned reserve_percent;
  int unsigned lookup_ready_percent;
  int unsigned fill_ready_percent;
  bit reset_pending;
  bit reset_ending;
  bit started;

  expected_t expected[$];
  report_t reports[$];
  log_entry_t logs[$];
  read_t reads[IDS][$];
  bit entry_in_use[ENTRIES];
  logic [31:0] toggles[JOB_SLOTS];

  int unsigned accepted_rows;
  int unsigned released_rows;
  int unsigned error_rows;
  int unsigned discarded_rows;
  int unsigned quantized_rows;
  int unsigned split_rows;
  int unsigned straddled_tails;
  int unsigned page_tails;
  int unsigned stall_cycles;
  int unsigned stall_pulses;
  int unsigned read_beats;
  int unsigned read_beat_pulses;
  int unsigned flagged_count[JOB_SLOTS];
  int unsigned scatter_logs;
  int unsigned scatter_rows;
  int unsigned scatter_errors;
  int unsigned read_error_count[JOB_SLOTS];
  int unsigned entries_in_flight;
  int unsigned beats_in_flight;
  int unsigned max_entries;
  int unsigned max_beats;
  int unsigned bursts_in_memory;
  int unsigned max_bursts;
  longint unsigned last_progress;

  // window and cache state seen by the bench
  bit key_valid[ENTRIES];
  row_request_t entry_request[ENTRIES];
  bit entry_released[ENTRIES];
  bit entry_consumed[ENTRIES];
  bit entry_discarded[ENTRIES];
  int unsigned orphan_followers;
  int unsigned follower_count[ENTRIES];
  rob_entry_t entry_leader[ENTRIES];
  bit entry_follows[ENTRIES];
  int unsigned entry_beats[ENTRIES];
  int unsigned entry_hits[ENTRIES];
  rob_entry_t recent_leaders[$];
  address_t hot_rows[16];
  lookup_t lookups[$];
  logic [63:0] last_result_time;
  cache_way_t pending_lines[line_address_t];
  int unsigned followers;
  int unsigned follower_pulses;
  int unsigned stale_offers;
  int unsigned hit_rows;
  int unsigned hit_row_pulses;
  int unsigned hit_beats;
  int unsigned miss_beats;
  int unsigned reservations;
  int unsigned fills;
  int unsigned error_fills;
  int unsigned lookups_sent;
  bit lookup_delay_fixed;
  longint unsigned miss_result_time[line_address_t];
  int unsigned max_miss_wait;

  // row generation
  function automatic address_t random_base();
    address_t address;
    address = 48'({random_word(), random_word()});
    address[47:41] = '0;
    address[40] = random_below(10) < 3;
    address[5:0] = '0;
    return address;
  endfunction

  function automatic row_request_t make_row(phase_e kind);
    row_request_t request;
    dim_t dim;
    row_format_e format;
    int unsigned choice;
    int unsigned tail;
    address_t base;
    logic [5:0] offset;
    bit scatter;

    request = '0;
    request.slot = slot_t'(random_below(JOB_SLOTS));
    request.bag = acc_word_t'(random_below(ACC_WORDS));
    request.first_row = random_below(2) == 0;
    request.last_row = random_below(2) == 0;
    request.weight = random_word();
    request.cacheable = random_below(2) == 0;
    base = random_base();
    offset = 6'(4 * random_below(16));
    format = FORMAT_FP32;
    dim = dim_t'(8 + random_below(MAX_DIM - 7));

    choice = kind == PHASE_PAGE ? 70 + random_below(10) : random_below(100);
    if (kind == PHASE_HOT) begin
      // few rows, so that leaders are often in flight and lines often cached
      int unsigned hot;
      hot = random_below(16);
      base = hot_rows[hot] & ~address_t'(63);
      offset = hot_rows[hot][5:0];
      format = row_format_e'(hot % 5);
      dim = hot < 10 ? dim_t'(8 + 4 * hot) : dim_t'(8 + 96 * (hot - 10));
    end else if (kind == PHASE_SINGLE) begin
      format = FORMAT_FP32;
      dim = dim_t'(8 + random_below(9));
      offset = 6'(4 * random_below(16 - int'(dim) + 1));
    end else if (kind == PHASE_FOUR_BEATS) begin
      format = FORMAT_FP16;
      dim = 128;
      offset = '0;
    end else if (kind == PHASE_FULL_BEATS) begin
      format = FORMAT_FP32;
      dim = dim_t'(16 * FULL_ROW_BEATS);
      offset = '0;
    end else if (kind == PHASE_LONG) begin
      // 64 or 65 beats, every one looked up
      format = FORMAT_FP32;
      dim = 1024;
      request.cacheable = 1'b1;
    end else if (choice < 20) begin
      // one beat
      format = random_below(2) == 0 ? FORMAT_FP16 : FORMAT_BF16;
      dim = dim_t'(8 + 2 * random_below(13));
      offset = 6'(4 * random_below((64 - 2 * int'(dim)) / 4 + 1));
    end else if (choice < 35) begin
      // four or five beats
      format = FORMAT_FP16;
      dim = 128;
    end else if (choice < 40) begin
      // 64 or 65 beats
      format = FORMAT_FP32;
      dim = 1024;
    end else if (choice < 70) begin
      // quantized, half of them with the tail across two beats
      format = choice < 55 ? FORMAT_INT8 : FORMAT_INT4;
      tail   = format == FORMAT_INT8 ? int'(dim) : (int'(dim) + 1) / 2;
      if (random_below(2) == 0) begin
        int unsigned target;
        do target = 57 + random_below(7); while ((target + 64 - tail % 64) % 4 != 0);
        offset = 6'((target + 64 - tail % 64) % 64);
      end
    end else if (choice < 80) begin
      // ending at a 4 KB boundary or up to eight beats past it
      int beats;
      int start;
      format = row_format_e'(random_below(5));
      beats = (int'(offset) + int'(row_bytes(dim, format)) + 63) / 64;
      start = 64 - beats + int'(random_below((beats < 8 ? beats : 8) + 1));
      base[11:6] = 6'(start < 0 ? 0 : start);
    end else if (choice < 88) begin
      request.zero = 1'b1;
    end else if (choice < 92) begin
      request.marker   = 1'b1;
      request.last_row = 1'b1;
    end else begin
      format = row_format_e'(random_below(5));
    end

    request.format  = format;
    request.bytes   = row_bytes(dim, format);
    request.address = base | address_t'(offset);

    // a match the window would present, now and then one whose leader has been released
    if (!request.zero && !request.marker && recent_leaders.size() != 0 && random_below(
            100
        ) < follow_percent) begin
      rob_entry_t leader;
      leader = recent_leaders[random_below(recent_leaders.size())];
      if (key_valid[leader[$clog2(
              ENTRIES
          )-1:0]] && (!entry_released[leader[$clog2(
              ENTRIES
          )-1:0]] || random_below(
              100
          ) < stale_percent)) begin
        row_request_t source;
        source = entry_request[leader[$clog2(ENTRIES)-1:0]];
        request.address = source.address;
        request.bytes = source.bytes;
        request.format = source.format;
        request.zero = 1'b0;
        request.marker = 1'b0;
        request.leader_valid = 1'b1;
        request.leader = leader;
      end
    end

    // scatter-add and adagrad entries are plain reads or entries without beats (joins and dropped
    // positions), marked by address bit 46 so that their log entries can be told apart
    scatter = random_below(100) < scatter_percent;
    if ((kind == PHASE_MIX || kind == PHASE_HOT) && scatter && !request.marker &&
        !(request.format inside {FORMAT_INT8, FORMAT_INT4})) begin
      request.scatter.kind = entry_kind_e'(1 + random_below(6));
      request.scatter.destination = destination_t'(random_below(DESTINATIONS));
      request.scatter.gradient = gradient_word_t'(random_below(GRADIENT_WORDS));
      request.cacheable = 1'b0;
      request.leader_valid = 1'b0;
      request.address[46] = 1'b1;
      if (request.scatter.kind == ENTRY_JOIN) request.zero = 1'b1;
      if (request.scatter.kind == ENTRY_RUN_GRADIENT && random_below(100) < 30) request.zero = 1'b1;
      if (request.scatter.kind == ENTRY_MOMENTUM) begin
        request.bytes = row_bytes_t'(4);
        request.format = FORMAT_FP32;
        request.address[1:0] = 2'b00;
      end
    end
    return request;
  endfunction

  function automatic bit same_key(row_request_t a, row_request_t b);
    return a.address == b.address && a.bytes == b.bytes && a.format == b.format;
  endfunction

  // row requester
  always @(posedge clk) begin
    if (!rst_n && !reset_ending) begin
      row.valid <= 1'b0;
    end else begin
      // a dropped position of an adagrad run is no read, so its wait is not a stall
      if (row.valid && !row.ready &&
          !(row.request.scatter.kind == ENTRY_RUN_GRADIENT && row.request.zero)) begin
        stall_cycles++;
      end
      if (row.valid && row.ready) begin
        int unsigned beats;
        int unsigned entry;
        int unsigned leader;
        bit expect_follower;
        row_request_t taken;

        // a row of an aborted job is taken as a zero row and not read
        taken = row.request;
        if (jobs.aborted[taken.slot] && !taken.marker) taken.zero = 1'b1;
        beats  = row_beat_count(taken);
        entry  = int'(row.entry);
        leader = int'(row.request.leader) % ENTRIES;
        if (entry >= ENTRIES || entry_in_use[entry]) begin
          $fatal(1, "entry %0d allocated while in use", row.entry);
        end
        expect_follower = row.request.leader_valid && !taken.zero && !entry_released[leader] &&
            !(row.release_valid && int'(row.release_entry) == leader);
        if (row.follower != expect_follower) begin
          $fatal(1, "row at %h with leader %0d (valid %0d): follower %0d, expected %0d",
                 row.request.address, leader, row.request.leader_valid, row.follower,
                 expect_follower);
        end
        if (row.request.leader_valid && !expect_follower) stale_offers++;
        entry_in_use[entry] = 1'b1;
        entry_released[entry] = 1'b0;
        entry_consumed[entry] = 1'b0;
        follower_count[entry] = 0;
        entry_follows[entry] = row.follower;
        entry_leader[entry] = row.request.leader;
        entry_request[entry] = taken;
        entry_hits[entry] = 0;
        entry_beats[entry] = beats;
        key_valid[entry] = !row.follower && beats != 0 && taken.scatter.kind == ENTRY_GATHER;
        if (taken.scatter.kind != ENTRY_GATHER) scatter_rows++;
        if (row.follower) begin
          followers++;
          follower_count[leader]++;
          beats = 0;
        end else if (key_valid[entry]) begin
          recent_leaders.push_back(row.entry);
          if (recent_leaders.size() > 32) void'(recent_leaders.pop_front());
        end
        expected.push_back('{request: taken, entry: row.entry,
                           aborted: jobs.aborted[row.request.slot],
                           toggles: toggles[row.request.slot]});
        accepted_rows++;
        entries_in_flight++;
        beats_in_flight += beats;
        if (entries_in_flight > max_entries) max_entries = entries_in_flight;
        if (beats_in_flight > max_beats) max_beats = beats_in_flight;
        if (beats > 0 && int'(row.request.address[11:6]) + beats > 64) split_rows++;
        if (row.request.format inside {FORMAT_INT8, FORMAT_INT4} && !taken.zero &&
            !row.request.marker) begin
          address_t tail_first;
          address_t tail_last;
          tail_last  = row.request.address + address_t'(row.request.bytes) - 1;
          tail_first = tail_last - (row.request.format == FORMAT_INT8 ? 7 : 3);
          quantized_rows++;
          if (tail_first[6] != tail_last[6]) straddled_tails++;
          if (tail_first[12] != tail_last[12]) page_tails++;
        end
      end
      if (!row.valid || row.ready) begin
        if (phase != PHASE_IDLE && random_below(100) < row_valid_percent) begin
          row.valid   <= 1'b1;
          row.request <= make_row(phase);
        end else begin
          row.valid <= 1'b0;
        end
      end else if (row.request.leader_valid) begin
        // the window withdraws a match once the entry holds another row, and may on release
        int unsigned leader;
        leader = int'(row.request.leader) % ENTRIES;
        if (!key_valid[leader] || !same_key(
                entry_request[leader], row.request
            ) || (entry_released[leader] && random_below(
                2
            ) == 0)) begin
          row.request.leader_valid <= 1'b0;
        end
      end
      if (row.release_valid) entry_released[int'(row.release_entry)] = 1'b1;
    end
  end

  // stub cache: in-order results after a random delay, hits only on lines without an error
  // response, reservations that must each be filled exactly once
  always @(posedge clk) begin
    if (!rst_n) begin
      cache.lookup_ready <= 1'b0;
      cache.result_valid <= 1'b0;
      cache.fill_ready   <= 1'b0;
      lookups.delete();
      miss_result_time.delete();
      pending_lines.delete();
      last_result_time = 0;
    end else begin
      if (cache.lookup_valid && cache.lookup_ready) begin
        lookup_t lookup;
        logic [63:0] ready_time;
        ready_time = lookup_delay_fixed ? cycle + 64'(2) :
            cycle + 64'(2 + random_below(random_below(4) == 0 ? 12 : 3));
        if (ready_time <= last_result_time) ready_time = last_result_time + 1;
        last_result_time = ready_time;
        lookup.line = cache.lookup_line;
        lookup.owner = cache.lookup_context;
        lookup.ready_time = ready_time;
        lookups.push_back(lookup);
        lookups_sent++;
      end
      cache.lookup_ready <= random_below(100) < lookup_ready_percent;

      cache.result_valid <= 1'b0;
      if (lookups.size() != 0 && lookups[0].ready_time <= cycle) begin
        lookup_t lookup;
        int unsigned entry;
        int unsigned index;
        bit hit;
        lookup = lookups.pop_front();
        entry = int'(lookup.owner >> ($clog2(BEAT_SLOTS) + ROW_BEATS_WIDTH));
        index = int'(lookup.owner[ROW_BEATS_WIDTH-1:0]);
        hit = random_below(100) < hit_percent && !pending_lines.exists(lookup.line) &&
            memory_response(lookup.line) == AXI_RESP_OKAY;
        cache.result_valid <= 1'b1;
        cache.result_hit <= hit;
        cache.result_reserved <= 1'b0;
        cache.result_way <= cache_way_t'(random_below(CACHE_WAYS));
        cache.result_context <= lookup.owner;
        cache.result_data <= hit ? memory_beat(lookup.line) : 'x;
        if (hit) begin
          hit_beats++;
          entry_hits[entry]++;
          if (index + 1 == entry_beats[entry] && entry_hits[entry] == entry_beats[entry]) begin
            hit_rows++;
          end
        end else begin
          miss_beats++;
          miss_result_time[lookup.line] = cycle + 1;
          if (!pending_lines.exists(lookup.line) && random_below(100) < reserve_percent) begin
            cache_way_t way;
            way = cache_way_t'(random_below(CACHE_WAYS));
            pending_lines[lookup.line] = way;
            cache.result_reserved <= 1'b1;
            cache.result_way <= way;
            reservations++;
          end
        end
      end

      if (cache.fill_valid && cache.fill_ready) begin
        if (!pending_lines.exists(cache.fill_line)) begin
          $fatal(1, "fill of line %h, which is not pending", cache.fill_line);
        end
        if (pending_lines[cache.fill_line] != cache.fill_way) $fatal(1, "fill to the wrong way");
        if (cache.fill_error != (memory_response(cache.fill_line) != AXI_RESP_OKAY)) begin
          $fatal(1, "fill of line %h: error %0d", cache.fill_line, cache.fill_error);
        end
        if (!cache.fill_error && cache.fill_data != memory_beat(cache.fill_line)) begin
          $fatal(1, "fill of line %h: wrong data", cache.fill_line);
        end
        if (cache.fill_error) error_fills++;
        pending_lines.delete(cache.fill_line);
        fills++;
      end
      cache.fill_ready <= random_below(100) < fill_ready_percent;
    end
  end

  // job slots, each aborted now and then for a few hundred cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.aborted <= '0;
      for (int slot = 0; slot < JOB_SLOTS; slot++) toggles[slot] <= 0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (abort_period == 0 ? jobs.aborted[slot] : random_below(
                jobs.aborted[slot] ? 300 : abort_period
            ) == 0) begin
          jobs.aborted[slot] <= !jobs.aborted[slot];
          toggles[slot] <= toggles[slot] + 1;
        end
      end
    end
  end

  // axi read memory
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      for (int id = 0; id < IDS; id++) reads[id].delete();
      bursts_in_memory = 0;
    end else begin
      if (axi.arvalid && axi.arready) begin
        read_t read;
        if (axi.arsize != 3'd6 || axi.arburst != AXI_BURST_INCR || axi.araddr[5:0] != '0) begin
          $fatal(1, "illegal burst at %h", axi.araddr);
        end
        if (int'(axi.araddr[11:6]) + int'(axi.arlen) >= 64) begin
          $fatal(1, "burst at %h of %0d beats crosses 4 KB", axi.araddr, axi.arlen + 1);
        end
        if (32'(axi.arid) >= IDS) $fatal(1, "id %0d out of range", axi.arid);
        for (int beat = 0; beat <= int'(axi.arlen); beat++) begin
          line_address_t line;
          line = line_address_t'(axi.araddr[ADDR_WIDTH-1:6] + beat_address_t'(beat));
          if (miss_result_time.exists(line)) begin
            if (cycle - miss_result_time[line] > 64'(max_miss_wait)) begin
              max_miss_wait = int'(cycle - miss_result_time[line]);
            end
            miss_result_time.delete(line);
          end
        end
        read.beat_address = axi.araddr[ADDR_WIDTH-1:6];
        read.beats = axi.arlen + 1;
        read.sent = 0;
        read.id = axi.arid;
        read.ready_time = cycle + 64'(latency_min + random_below(latency_max - latency_min + 1));
        reads[axi.arid].push_back(read);
        bursts_in_memory++;
        if (bursts_in_memory > max_bursts) max_bursts = bursts_in_memory;
      end
      axi.arready <= random_below(100) < arready_percent;

      if (axi.rvalid && axi.rready) begin
        read_beats++;
        if (axi.rlast) bursts_in_memory--;
      end
      if (!axi.rvalid || axi.rready) begin
        int unsigned candidates[$];
        candidates.delete();
        for (int id = 0; id < IDS; id++) begin
          if (reads[id].size() != 0 && reads[id][0].ready_time <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && random_below(100) < rvalid_percent) begin
          int unsigned id;
          read_t read;
          beat_address_t address;
          id = candidates[random_below(candidates.size())];
          read = reads[id].pop_front();
          address = read.beat_address + beat_address_t'(read.sent);
          axi.rvalid <= 1'b1;
          axi.rid <= axi_id_t'(id);
          axi.rdata <= memory_beat(address);
          axi.rresp <= memory_response(address);
          axi.rlast <= read.sent + 1 == read.beats;
          read.sent++;
          if (read.sent != read.beats) reads[id].push_front(read);
        end else begin
          axi.rvalid <= 1'b0;
        end
      end
    end
  end

  // released beats
  bit in_row;
  expected_t current;
  row_info_t current_info;
  int unsigned current_beat;
  int unsigned current_beats;
  bit current_checked;

  task automatic check_info(row_info_t info, expected_t row_expected);
    row_request_t request;
    request = row_expected.request;
    if (info.slot != request.slot || info.bag != request.bag ||
        info.first_row != request.first_row || info.last_row != request.last_row ||
        info.offset != request.address[5:0] || info.bytes != request.bytes ||
        info.format != request.format || info.weight != request.weight ||
        info.zero != request.zero || info.marker != request.marker ||
        info.scatter != request.scatter) begin
      $fatal(1, "row %0d (entry %0d at %h): fields %p, expected %p", released_rows,
             row_expected.entry, request.address, info, request);
    end
  endtask

  task automatic check_tail(row_info_t info, row_request_t request);
    int unsigned bytes;
    address_t start;
    bytes = request.format == FORMAT_INT8 ? 8 : 4;
    start = request.address + address_t'(request.bytes) - address_t'(bytes);
    for (int i = 0; i < int'(bytes); i++) begin
      if (info.tail[8*i+:8] != memory_byte(start + address_t'(i))) begin
        $fatal(1, "row at %h: tail %h byte %0d, expected %h", request.address, info.tail, i,
               memory_byte(start + address_t'(i)));
      end
    end
  endtask

  task automatic check_data(row_request_t request, int unsigned index, logic [511:0] data);
    beat_address_t address;
    address = request.address[ADDR_WIDTH-1:6] + beat_address_t'(index);
    if (data != memory_beat(address)) begin
      $fatal(1, "row at %h beat %0d: wrong data", request.address, index);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      beat.ready <= 1'b0;
      in_row = 1'b0;
    end else begin
      if (beat.valid && beat.ready) begin
        last_progress = cycle;
        if (!in_row) begin
          bit expected_error;
          if (expected.size() == 0) $fatal(1, "beat released with no row outstanding");
          current = expected.pop_front();
          current_info = beat.info;
          current_beats = row_beat_count(current.request);
          current_beat = 0;
          if (!beat.first) $fatal(1, "row at %h released without first", current.request.address);
          check_info(beat.info, current);
          if (current.toggles == toggles[current.request.slot] && beat.info.discard != current.aborted) begin
            $fatal(1, "row at %h: discard %0d, slot aborted %0d", current.request.address,
                   beat.info.discard, current.aborted);
          end
          expected_error = 1'b0;
          for (int k = 0; k < int'(current_beats); k++) begin
            if (memory_response(
                    current.request.address[ADDR_WIDTH-1:6] + beat_address_t'(k)
                ) != AXI_RESP_OKAY) begin
              expected_error = 1'b1;
            end
          end
          current_checked = current_beats != 0 && !beat.info.discard;
          if (current_checked && beat.info.error != expected_error) begin
            $fatal(1, "row at %h: error %0d, expected %0d", current.request.address,
                   beat.info.error, expected_error);
          end
          if (current_beats == 0 && beat.info.error) $fatal(1, "row without beats has an error");
          if (beat.info.discard) discarded_rows++;
          entry_discarded[int'(current.entry)] = beat.info.discard;
          if (entry_follows[int'(current.entry)] && !beat.info.discard &&
              entry_discarded[int'(entry_leader[int'(current.entry)]) % ENTRIES]) begin
            orphan_followers++;
          end
          if (current_checked && expected_error) error_rows++;
          if (beat.info.error && !beat.info.discard) begin
            reports.push_back('{slot: current.request.slot, address: current.request.address,
                              scatter: current.request.scatter.kind != ENTRY_GATHER});
            if (current.request.scatter.kind != ENTRY_GATHER) scatter_errors++;
          end
          if (current_checked && !expected_error &&
              current.request.format inside {FORMAT_INT8, FORMAT_INT4}) begin
            check_tail(beat.info, current.request);
          end
          if (current_beats == 0 || beat.info.discard) current_beats = 1;
          else if (current_checked && !expected_error) check_data(current.request, 0, beat.data);
        end else begin
          if (beat.first) $fatal(1, "row at %h: first inside the row", current.request.address);
          if (beat.info != current_info)
            $fatal(1, "row at %h: fields change inside the row", current.request.address);
          if (current_checked && !beat.info.error)
            check_data(current.request, current_beat, beat.data);
        end
        if (beat.last != (current_beat + 1 == current_beats)) begin
          $fatal(1, "row at %h: last on beat %0d of %0d", current.request.address, current_beat,
                 current_beats);
        end
        current_beat++;
        in_row = !beat.last;
        if (beat.last) begin
          int unsigned entry;
          entry = int'(current.entry);
          released_rows++;
          entries_in_flight--;
          entry_consumed[entry] = 1'b1;
          if (entry_follows[entry]) begin
            int unsigned leader;
            leader = int'(entry_leader[entry]) % ENTRIES;
            follower_count[leader]--;
            if (follower_count[leader] == 0 && entry_consumed[leader]) begin
              entry_in_use[leader] = 1'b0;
              beats_in_flight -= entry_beats[leader];
            end
          end
          if (follower_count[entry] == 0) begin
            entry_in_use[entry] = 1'b0;
            if (!entry_follows[entry]) beats_in_flight -= entry_beats[entry];
          end
        end
      end
      beat.ready <= random_below(100) < beat_ready_percent;
    end
  end

  // events, log and counters, once the first reset has cleared the random start state
  always @(posedge clk) begin
    if (started) begin
      if (log.valid) begin
        logs.push_back(log.entry);
        if (log.entry.detail[46] && rule_of(log.entry.seq) == RANGE_ZERO) scatter_logs++;
      end
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        flagged_count[slot] += int'(events.rows_flagged[slot]);
        read_error_count[slot] += int'(events.read_error[slot]);
      end
      if (events.bags_sent != '0 || events.bags_discarded != '0 || events.bags_written != '0 ||
          events.index_error != '0 || events.write_error != '0 || events.stream_done != '0 ||
          events.offset_error != '0 || events.array_error != '0 || events.port_done != '0 ||
          counters.row_written) begin
        $fatal(1, "event field driven that belongs to another unit");
      end
      if (counters.stall) stall_pulses++;
      if (counters.read_beat) read_beat_pulses++;
      if (counters.cache_hit) hit_row_pulses++;
      if (counters.coalesced) follower_pulses++;
    end
  end

  function automatic range_rule_e rule_of(seq_t seq);
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (jobs.job[slot].seq == seq) return jobs.job[slot].range_rule;
    end
    $fatal(1, "log entry with unknown sequence number %h", seq);
    return RANGE_ZERO;
  endfunction

  // check reports against the log, allowing extra log entries for rows lost in a reset
  task automatic check_reports(bit at_reset);
    int unsigned flagged;
    int unsigned failed;
    int unsigned expected_flagged;
    int unsigned expected_failed;
    if (logs.size() < reports.size() || (!at_reset && logs.size() != reports.size())) begin
      $fatal(1, "%0d log entries for %0d failed rows", logs.size(), reports.size());
    end
    expected_flagged = 0;
    expected_failed  = 0;
    foreach (reports[i]) begin
      log_entry_t entry;
      entry = logs[i];
      if (entry.code != LOG_ROW_READ || entry.detail != 64'(reports[i].address) ||
          entry.seq != jobs.job[reports[i].slot].seq ||
          entry.source != (PORT_INDEX == 0 ? SOURCE_PORT0 : SOURCE_PORT1)) begin
        $fatal(1, "log entry %0d is %p, expected row at %h of slot %0d", i, entry,
               reports[i].address, reports[i].slot);
      end
      if (jobs.job[reports[i].slot].range_rule == RANGE_ABORT) expected_failed++;
      else if (!reports[i].scatter) expected_flagged++;
    end
    flagged = 0;
    failed  = 0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      flagged += flagged_count[slot];
      failed += read_error_count[slot];
    end
    // a scatter row under the zero rule is logged but not flagged
    if (flagged + failed + scatter_logs != logs.size() || flagged < expected_flagged ||
        failed < expected_failed) begin
      $fatal(1, "%0d flagged and %0d failed rows reported, expected %0d and %0d", flagged, failed,
             expected_flagged, expected_failed);
    end
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      int unsigned count;
      count = 0;
      foreach (reports[i]) begin
        if (reports[i].slot == slot_t'(slot) &&
            !(reports[i].scatter && jobs.job[slot].range_rule == RANGE_ZERO)) begin
          count++;
        end
      end
      if (!at_reset && count != flagged_count[slot] + read_error_count[slot]) begin
        $fatal(1, "slot %0d: %0d rows reported, expected %0d", slot,
               flagged_count[slot] + read_error_count[slot], count);
      end
      if (!at_reset && (jobs.job[slot].range_rule == RANGE_ZERO ? read_error_count[slot] : flagged_count[slot]) != 0) begin
        $fatal(1, "slot %0d: report under the wrong rule", slot);
      end
    end
  endtask

  // reset checks and cycle count
  always @(posedge clk) begin
    cycle++;
    if (!rst_n && reset_pending) begin
      if (axi.arvalid || axi.rready) $fatal(1, "axi handshake signal high in reset");
    end
    if (rst_n && busy && cycle - last_progress > 64'(STALL_LIMIT)) begin
      $fatal(1, "no beat released for %0d cycles", STALL_LIMIT);
    end
    if (cycle > 64'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired");
  end

  // the sequence below runs on the falling edge, so it never races the bench's clocked blocks
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_rows(int unsigned count);
    int unsigned target;
    target = accepted_rows + count;
    while (accepted_rows < target) @(negedge clk);
  endtask

  task automatic drain();
    phase = PHASE_IDLE;
    wait_cycles(2);
    while (row.valid || expected.size() != 0 || in_row || busy) @(negedge clk);
    wait_cycles(4);
    if (pending_lines.size() != 0 || lookups.size() != 0) begin
      $fatal(1, "%0d lines still pending and %0d lookups unanswered after the drain",
             pending_lines.size(), lookups.size());
    end
  endtask

  task automatic set_cache(bit enable, int unsigned hit, int unsigned reserve,
                           int unsigned lookup_ready, int unsigned fill_ready, int unsigned follow,
                           int unsigned stale);
    cache_enable = enable;
    hit_percent = hit;
    reserve_percent = reserve;
    lookup_ready_percent = lookup_ready;
    fill_ready_percent = fill_ready;
    follow_percent = follow;
    stale_percent = stale;
  endtask

  task automatic check_counters();
    if (follower_pulses != followers) begin
      $fatal(1, "%0d coalesced pulses for %0d followers", follower_pulses, followers);
    end
    if (hit_row_pulses != hit_rows) begin
      $fatal(1, "%0d cache hit pulses for %0d rows served by the cache", hit_row_pulses, hit_rows);
    end
    if (read_beat_pulses != read_beats) begin
      $fatal(1, "%0d read beat pulses for %0d beats", read_beat_pulses, read_beats);
    end
  endtask

  task automatic set_traffic(int unsigned latency_low, int unsigned latency_high,
                             int unsigned arready, int unsigned rvalid, int unsigned ready,
                             int unsigned valid);
    latency_min = latency_low;
    latency_max = latency_high;
    arready_percent = arready;
    rvalid_percent = rvalid;
    beat_ready_percent = ready;
    row_valid_percent = valid;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    reset_pending = 1'b1;
    wait_cycles(1);
    check_reports(1'b1);
    expected.delete();
    reports.delete();
    logs.delete();
    scatter_logs = 0;
    foreach (entry_in_use[e]) entry_in_use[e] = 1'b0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      flagged_count[slot] = 0;
      read_error_count[slot] = 0;
    end
    entries_in_flight = 0;
    beats_in_flight   = 0;
    foreach (key_valid[e]) begin
      key_valid[e] = 1'b0;
      entry_released[e] = 1'b0;
      follower_count[e] = 0;
      entry_follows[e] = 1'b0;
    end
    recent_leaders.delete();
    followers = 0;
    follower_pulses = 0;
    hit_rows = 0;
    hit_row_pulses = 0;
    read_beats = 0;
    read_beat_pulses = 0;
    wait_cycles(cycles - 1);
    if (row.ready || beat.valid) $fatal(1, "ready or valid high in reset");
    reset_ending = 1'b1;
    wait_cycles(1);
    rst_n = 1'b1;
    reset_pending = 1'b0;
    reset_ending = 1'b0;
  endtask

  // full occupancy: hold the beat sink until the buffer stops taking rows
  task automatic fill(phase_e kind, string name);
    int unsigned idle;
    set_traffic(400, 450, 100, 100, 0, 100);
    max_entries = 0;
    max_beats = 0;
    max_bursts = 0;
    phase = kind;
    idle = 0;
    while (idle < 600) begin
      @(negedge clk);
      idle = row.valid && !row.ready ? idle + 1 : 0;
    end
    phase = PHASE_IDLE;
    $display("%s: %0d entries, %0d beats, %0d bursts in flight", name, max_entries, max_beats,
             max_bursts);
    beat_ready_percent = 100;
    drain();
  endtask

  // long rows that all miss, with one lookup result a cycle and arready high, so that a missed
  // beat's read issues within MISS_WAIT_LIMIT cycles of its result
  task automatic measure_miss_wait();
    set_cache(1'b1, 0, 100, 100, 100, 0, 0);
    set_traffic(200, 264, 100, 100, 100, 100);
    lookup_delay_fixed = 1'b1;
    max_miss_wait = 0;
    phase = PHASE_LONG;
    wait_rows(ROWS / 40);
    drain();
    lookup_delay_fixed = 1'b0;
    set_cache(1'b0, 0, 0, 100, 100, 0, 0);
    $display(
        "long rows, every beat missing: longest wait from a missed result to its read %0d cycles",
        max_miss_wait);
    if (ENTRIES == ROB_ENTRIES && IDS == READ_IDS && max_miss_wait > MISS_WAIT_LIMIT) begin
      $fatal(1, "a missed beat waited %0d cycles for its read, over %0d", max_miss_wait,
             MISS_WAIT_LIMIT);
    end
  endtask

  // read data cycles at memory latency 200 to 264, sink always ready
  task automatic measure(phase_e kind, string name, real minimum);
    int unsigned start_beats;
    real rate;
    set_traffic(200, 264, 100, 100, 100, 100);
    phase = kind;
    wait_cycles(1000);
    start_beats = read_beats;
    wait_cycles(4000);
    rate = real'(read_beats - start_beats) / 4000.0;
    $display("%s: %0.3f read beats a cycle", name, rate);
    if (ENTRIES == ROB_ENTRIES && BEAT_SLOTS == mk_pkg::BEAT_SLOTS && rate < minimum) begin
      $fatal(1, "%s: %0.3f beats a cycle, below %0.2f", name, rate, minimum);
    end
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_rob.fst");
      $dumpvars(0, tb_rob);
    end
    random_state = mix(64'(seed) ^ 64'(ENTRIES));
    memory_salt = mix(random_state + 1);
    rst_n = 1'b0;
    reset_pending = 1'b1;
    reset_ending = 1'b0;
    started = 1'b0;
    phase = PHASE_IDLE;
    abort_period = 0;
    scatter_percent = 15;
    scatter_logs = 0;
    cycle = 0;
    last_progress = 0;
    set_cache(1'b0, 0, 0, 100, 100, 0, 0);
    lookup_delay_fixed = 1'b0;
    foreach (hot_rows[i]) hot_rows[i] = random_base() | address_t'(4 * random_below(16));
    jobs.active = '1;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      jobs.job[slot] = '0;
      jobs.job[slot].seq = random_word();
      jobs.job[slot].range_rule = slot % 2 == 0 ? RANGE_ZERO : RANGE_ABORT;
    end
    set_traffic(0, 20, 80, 80, 80, 80);
    wait_cycles(3);
    started = 1'b1;
    wait_cycles(1);
    rst_n = 1'b1;
    reset_pending = 1'b0;
    wait_cycles(1);

    // mixed rows, short latency
    phase = PHASE_MIX;
    abort_period = 4000;
    wait_rows(ROWS / 2);

    // mixed rows, long latency, slow sink
    set_traffic(0, 300, 70, 70, 40, 90);
    wait_rows(ROWS / 4);
    drain();
    check_reports(1'b0);
    check_counters();

    // followers and cache lookups over a few hot rows, with aborts, error fills and a slow cache
    set_cache(1'b1, 50, 70, 70, 60, 60, 60);
    set_traffic(100, 300, 80, 80, 70, 90);
    phase = PHASE_HOT;
    wait_rows(ROWS / 4);
    set_cache(1'b1, 80, 90, 100, 30, 70, 50);
    set_traffic(0, 40, 100, 100, 100, 100);
    wait_rows(ROWS / 4);
    drain();
    check_reports(1'b0);
    check_counters();

    // mixed rows with the cache on, every lookup missing and reserving
    set_cache(1'b1, 0, 100, 100, 100, 20, 50);
    set_traffic(0, 300, 90, 90, 80, 90);
    phase = PHASE_MIX;
    wait_rows(ROWS / 4);
    set_cache(1'b1, 60, 50, 50, 50, 20, 50);
    wait_rows(ROWS / 4);
    drain();
    check_reports(1'b0);
    check_counters();
    set_cache(1'b0, 0, 0, 100, 100, 0, 0);

    // sparse mixed rows, so the head often waits on its own reads
    set_traffic(0, 100, 100, 90, 100, 10);
    phase = PHASE_MIX;
    wait_rows(ROWS / 8);
    drain();

    // full occupancy by entries, then by beats
    abort_period = 0;
    fill(PHASE_SINGLE, "single-beat rows");
    if (max_entries != ENTRIES)
      $fatal(1, "%0d entries in flight, expected %0d", max_entries, ENTRIES);
    if (max_bursts != (ENTRIES < IDS * READS_PER_ID ? ENTRIES : IDS * READS_PER_ID)) begin
      $fatal(1, "%0d bursts in flight", max_bursts);
    end
    fill(PHASE_FULL_BEATS, "full-buffer rows");
    if (max_beats != BEAT_SLOTS)
      $fatal(1, "%0d beats in flight, expected %0d", max_beats, BEAT_SLOTS);
    check_reports(1'b0);

    measure(PHASE_FOUR_BEATS, "four-beat rows", 0.95);
    measure(PHASE_SINGLE, "single-beat rows", 0.85);
    set_cache(1'b1, 0, 100, 100, 100, 0, 0);
    measure(PHASE_FOUR_BEATS, "four-beat rows, every beat missing and reserved", 0.95);
    set_cache(1'b0, 0, 0, 100, 100, 0, 0);
    measure_miss_wait();

    // reset with reads, lookups and fills in flight, then a row in the first cycle after reset
    abort_period = 4000;
    set_traffic(0, 300, 80, 80, 60, 100);
    set_cache(1'b1, 50, 70, 80, 50, 40, 20);
    phase = PHASE_HOT;
    wait_rows(ROWS / 8);
    apply_reset(3);
    set_cache(1'b0, 0, 0, 100, 100, 0, 0);
    if (!row.valid) $fatal(1, "no row offered in the first cycle after reset");

    // sparse rows at a 4 KB boundary, so the head often waits on the second burst of a row
    set_traffic(0, 60, 100, 100, 100, 5);
    phase = PHASE_PAGE;
    wait_rows(ROWS / 8);

    // mixed rows at full rate
    set_traffic(0, 40, 100, 100, 100, 100);
    phase = PHASE_MIX;
    wait_rows(ROWS / 8);
    set_cache(1'b1, 40, 60, 90, 90, 30, 30);
    wait_rows(ROWS / 8);
    drain();
    check_reports(1'b0);
    check_counters();

    if (stall_pulses != stall_cycles) begin
      $fatal(1, "%0d stall pulses for %0d stalled cycles", stall_pulses, stall_cycles);
    end
    if (followers == 0 || stale_offers == 0 || hit_rows == 0 || reservations == 0 ||
        error_fills == 0 || orphan_followers == 0 || scatter_errors == 0) begin
      $fatal(
          1,
          "cases not reached: %0d followers, %0d stale matches, %0d hit rows, %0d fills, %0d with errors, %0d followers of discarded leaders, %0d failed scatter rows",
          followers, stale_offers, hit_rows, fills, error_fills, orphan_followers, scatter_errors);
    end
    $display("%0d lookups, %0d hit and %0d missed beats, %0d rows served by the cache",
             lookups_sent, hit_beats, miss_beats, hit_rows);
    $display("%0d reservations, %0d fills, %0d with errors, %0d followers, %0d stale matches",
             reservations, fills, error_fills, followers, stale_offers);
    $display("%0d followers of discarded leaders", orphan_followers);
    $display("%0d scatter rows, %0d of them failed", scatter_rows, scatter_errors);
    $display("%0d rows accepted, %0d released, %0d failed, %0d discarded, %0d quantized, %0d split",
             accepted_rows, released_rows, error_rows, discarded_rows, quantized_rows, split_rows);
    $display("%0d tails across two beats, %0d across a 4 KB boundary", straddled_tails, page_tails);
    $display("%0d cycles, %0d read beats, %0d stall cycles", cycle, read_beats, stall_cycles);
    $display("PASS");
    $finish;
  end

endmodule
