module tb_row_addr;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int PHASE_CYCLES = 400_000;
  localparam int RESET_CYCLES = 4;
  // eight rows from issue to the request queue, then the compare, select and allocation stages
  localparam int ROWS_IN_FLIGHT = 11;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // design under test
  mk_bag_if bags ();
  mk_job_if jobs ();
  mk_open_if open ();
  mk_row_if row ();
  mk_row_if table_row ();
  mk_cache_control_if cache_control ();
  mk_job_event_if events ();
  logic busy;
  logic invalidate_drive;
  logic occurrence_valid;
  logic occurrence_allow;
  row_request_t occurrence;
  address_t occurrence_gradient;
  address_t occurrence_momentum;

  mk_row_addr #(
      .PORT_INDEX(0)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .bags(bags),
      .jobs(jobs),
      .open(open),
      .row(row),
      .occurrence_valid(occurrence_valid),
      .occurrence_ready(occurrence_allow),
      .occurrence(occurrence),
      .occurrence_gradient(occurrence_gradient),
      .occurrence_momentum(occurrence_momentum),
      .table_row(table_row),
      .cache_control(cache_control),
      .events(events),
      .busy(busy)
  );

  assign cache_control.enable = 1'b0;
  assign cache_control.way_enable = '1;
  assign cache_control.invalidate = invalidate_drive;
  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;
  assign table_row.valid = 1'b0;
  assign table_row.request = '0;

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

  // specification figures, written out here rather than taken from the package
  function automatic int spec_row_bytes(int dim, int format);
    case (format)
      0: return 4 * dim;
      1, 2: return 2 * dim;
      3: return dim + 8;
      default: return (dim + 1) / 2 + 4;
    endcase
  endfunction

  function automatic int spec_words(int dim);
    return (dim + 63) / 64;
  endfunction

  // stimulus and expectations
  typedef struct {
    int slot;
    int number;
    int count;
    longint unsigned output_address;
    int first_record;
    int sent;
    bit terminated;
    bit header_taken;
    bit dropped;
    bit opened;
    int base;
    int rows_seen;
    bit complete;
  } bag_t;

  typedef struct {
    int bag;
    int index;
  } record_item_t;

  bag_t bag_info[$];
  index_record_t record_store[$];
  int header_queue[$];
  record_item_t record_queue[$];
  int accepted_headers[$];

  table_desc_t slot_table[JOB_SLOTS];
  bit slot_scatter[JOB_SLOTS];
  bit slot_adagrad[JOB_SLOTS];
  address_t slot_momentum[JOB_SLOTS];
  bit slot_aborted[JOB_SLOTS];
  bit slot_live[JOB_SLOTS];
  longint abort_cycle[JOB_SLOTS];

  // phase knobs
  int header_percent;
  int record_percent;
  int pair_percent;
  int open_percent;
  int row_percent;
  int close_delay;
  bit open_block;
  bit check_queued;
  int row_range;

  // presentation registers of the streamer model
  bit header_presenting;
  int header_bag;
  int record_lanes;
  record_item_t record_item[2];

  // accumulator model
  int region_words[$];
  int region_bag[$];
  longint region_free_cycle[$];
  int free_words;
  int ring_head;
  int base_bag[ACC_WORDS];
  bit open_allow;
  bit row_allow;

  assign open.ready = open_allow && open.valid && free_words >= int'(open.bag.words);
  assign open.base  = acc_word_t'(ring_head);

  // reorder-buffer stub, allocating, releasing, consuming and freeing in order, with a leader's
  // entry freed only after its youngest follower is consumed
  localparam int STUB_RING = 256;

  typedef logic [ADDR_WIDTH+ROW_BYTES_WIDTH+2:0] row_key_t;

  int stub_depth;
  int release_percent;
  int consume_percent;
  int invalidate_percent;
  longint stub_alloc;
  longint stub_release;
  longint stub_consume;
  longint stub_free;
  row_key_t stub_key[STUB_RING];
  bit stub_keyed[STUB_RING];
  bit stub_follower[STUB_RING];
  longint stub_youngest[STUB_RING];
  longint stub_cycle[STUB_RING];
  longint entry_position[STUB_RING];

  bit stub_room;
  bit follower_allowed;
  bit release_drive;
  rob_entry_t release_entry_drive;
  rob_entry_t entry_drive;

  assign row.ready = row_allow && stub_room;
  assign row.entry = entry_drive;
  assign row.follower = follower_allowed && row.request.leader_valid;
  assign row.release_valid = release_drive;
  assign row.release_entry = release_entry_drive;

  // edge events, applied to the stub on the falling edge so that its outputs never race the port
  bit accept_seen;
  row_request_t accept_request;
  bit accept_follower;
  longint accept_cycle;
  bit release_seen;
  longint last_invalidate;

  // coalescing figures, per phase and in total
  row_key_t phase_keys[row_key_t];
  int phase_keyed;
  int phase_followers;
  int followers_total;
  int followers_close;
  int refused_same_cycle;
  int dropped_waiting;
  int matched_same_cycle;
  int matched_ahead;
  int invalidate_hits[3];

  // scatter-add occurrences expected at the update table, in index order
  typedef struct {
    int bag;
    int slot;
    longint unsigned address;
    logic [31:0] weight;
    bit first;
    bit last;
    bit marker;
    longint unsigned gradient;
    bit drop;
    longint unsigned momentum;
  } occurrence_item_t;

  occurrence_item_t expected_occurrences[$];
  bit stream_end_bag[int];
  int occurrence_percent;
  longint occurrence_cycles[$];
  int occurrences_total;
  int scatter_markers;

  function automatic row_key_t key_of(row_request_t request);
    return {request.address, request.bytes, request.format};
  endfunction

  function automatic int ring(longint position);
    return int'(position % longint'(STUB_RING));
  endfunction

  function automatic bit leader_standing(rob_entry_t leader);
    longint position;
    position = entry_position[leader];
    if (position < stub_release || position >= stub_alloc) return 1'b0;
    if (release_drive && release_entry_drive == leader) return 1'b0;
    return 1'b1;
  endfunction

  task automatic stub_allocate();
    int index;
    index = ring(stub_alloc);
    stub_key[index] = key_of(accept_request);
    stub_keyed[index] = !accept_request.zero && !accept_request.marker;
    stub_follower[index] = accept_follower;
    stub_youngest[index] = -1;
    stub_cycle[index] = accept_cycle;
    if (accept_follower) stub_youngest[ring(entry_position[accept_request.leader])] = stub_alloc;
    entry_position[int'(stub_alloc%longint'(stub_depth))] = stub_alloc;
    stub_alloc++;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      stub_alloc = 0;
      stub_release = 0;
      stub_consume = 0;
      stub_free = 0;
      foreach (entry_position[i]) entry_position[i] = -1;
      accept_seen = 1'b0;
      release_seen = 1'b0;
      release_drive = 1'b0;
      invalidate_drive = 1'b0;
      follower_allowed = 1'b0;
      stub_room = 1'b0;
      entry_drive = '0;
    end else begin
      if (accept_seen) stub_allocate();
      if (release_seen) stub_release++;
      accept_seen  = 1'b0;
      release_seen = 1'b0;
      if (stub_consume < stub_release && chance(consume_percent)) stub_consume++;
      if (stub_free < stub_consume && (stub_youngest[ring(
              stub_free
          )] < 0 || stub_youngest[ring(
              stub_free
          )] < stub_consume)) begin
        stub_free++;
      end
      release_drive = stub_release < stub_alloc && chance(release_percent);
      release_entry_drive = rob_entry_t'(stub_release % longint'(stub_depth));
      invalidate_drive = chance(invalidate_percent);
      stub_room = stub_alloc - stub_free < longint'(stub_depth);
      entry_drive = rob_entry_t'(stub_alloc % longint'(stub_depth));
      follower_allowed = leader_standing(row.request.leader);
    end
  end

  // the window offers only a leader that is allocated, not released, holds the same row and was
  // allocated after the last invalidate
  task automatic check_offer(row_request_t request);
    longint position;
    int index;
    if (!request.leader_valid) return;
    if (request.zero || request.marker) $fatal(1, "zero or marker row offered a leader");
    position = entry_position[request.leader];
    if (position < stub_release || position >= stub_alloc) begin
      $fatal(1, "leader entry %0d offered after its release", request.leader);
    end
    index = ring(position);
    if (!stub_keyed[index] || stub_follower[index]) begin
      $fatal(1, "entry %0d offered as a leader but is not one", request.leader);
    end
    if (stub_key[index] != key_of(request)) begin
      $fatal(1, "leader entry %0d holds another row", request.leader);
    end
    if (last_invalidate >= stub_cycle[index]) begin
      $fatal(1, "leader entry %0d offered across an invalidate", request.leader);
    end
  endtask

  task automatic note_accept(row_request_t request, bit follower);
    accept_seen = 1'b1;
    accept_request = request;
    accept_follower = follower;
    accept_cycle = cycle;
    if (request.leader_valid && !follower) begin
      if (!(row.release_valid && row.release_entry == request.leader)) begin
        $fatal(1, "follower refused with its leader standing");
      end
      refused_same_cycle++;
    end
    if (follower) begin
      phase_followers++;
      followers_total++;
      if (cycle - stub_cycle[ring(entry_position[request.leader])] <= 2) followers_close++;
    end
    if (!request.zero && !request.marker) begin
      phase_keyed++;
      phase_keys[key_of(request)] = key_of(request);
    end
  endtask

  // window stages reached by an invalidate, a release or a same-cycle match
  task automatic note_window();
    if (cache_control.invalidate) begin
      if (u_dut.u_window.compare_keyed && (|u_dut.u_window.stored_match ||
                                           u_dut.u_window.same_as_select ||
                                           u_dut.u_window.same_as_allocate)) begin
        invalidate_hits[0]++;
      end
      if (u_dut.u_window.select_valid && (|u_dut.u_window.select_match ||
                                          u_dut.u_window.select_ahead)) begin
        invalidate_hits[1]++;
      end
      if (u_dut.u_window.allocate_valid && u_dut.u_window.allocate_match) invalidate_hits[2]++;
    end
    if (row.valid && !row.ready && row.request.leader_valid && row.release_valid &&
        row.release_entry == row.request.leader) begin
      dropped_waiting++;
    end
    if (u_dut.u_window.compare_advance && u_dut.u_window.compare_live &&
        u_dut.u_window.same_as_allocate && u_dut.u_window.insert) begin
      matched_same_cycle++;
    end
    if (u_dut.u_window.allocate_advance && u_dut.u_window.select_valid &&
        u_dut.u_window.use_ahead) begin
      matched_ahead++;
    end
  endtask

  task automatic set_stub(int depth, int release_chance, int consume_chance, int invalidate_chance);
    stub_depth = depth;
    release_percent = release_chance;
    consume_percent = consume_chance;
    invalidate_percent = invalidate_chance;
  endtask

  // every entry released and freed, which also empties the window
  task automatic drain_stub();
    int saved_release = release_percent;
    int saved_consume = consume_percent;
    int saved_invalidate = invalidate_percent;
    release_percent = 100;
    consume_percent = 100;
    invalidate_percent = 0;
    while (rst_n && stub_free != stub_alloc) @(negedge clk);
    release_percent = saved_release;
    consume_percent = saved_consume;
    invalidate_percent = saved_invalidate;
  endtask

  // counters
  int expected_discards[JOB_SLOTS];
  int observed_discards[JOB_SLOTS];
  int records_accepted;
  int rows_accepted;
  int rows_total;
  int opens_total;
  int abort_markers;
  int terminate_markers;
  int zero_conversions;
  int discards_total;
  int rows_after_abort[JOB_SLOTS];
  int claims_after_abort;
  longint row_cycles[$];
  acc_word_t row_bags[$];

  function automatic index_record_t make_terminate();
    index_record_t record;
    record = '0;
    record.last = 1'b1;
    record.terminate = 1'b1;
    record.weight = 32'h3F80_0000;
    return record;
  endfunction

  function automatic index_record_t item_record(record_item_t item);
    if (item.index < 0) return make_terminate();
    return record_store[bag_info[item.bag].first_record+item.index];
  endfunction

  // a job of bags for one slot, appended to the stream in order
  task automatic add_job(int slot, int bag_count, int min_rows, int max_rows, int big_percent,
                         int range_percent, bit small_dim);
    table_desc_t table_desc;
    int dim;
    int row_size;
    table_desc.format = row_format_e'(pick(0, 4));
    dim = small_dim ? pick(8, 200) : (chance(50) ? pick(8, 256) : pick(8, MAX_DIM));
    table_desc.dim = dim_t'(dim);
    row_size = spec_row_bytes(dim, int'(table_desc.format));
    table_desc.pitch = PITCH_WIDTH'(4 * pick((row_size + 3) / 4, (row_size + 3) / 4 + 64));
    table_desc.base = {next_random(), next_random()} & 48'hFFFF_FFFF_FFFC;
    table_desc.rows = '1;
    table_desc.cacheable = chance(50);
    slot_table[slot] = table_desc;
    slot_aborted[slot] = 1'b0;
    slot_live[slot] = 1'b1;

    for (int b = 0; b < bag_count; b++) begin
      bag_t bag;
      int   count;
      count = chance(big_percent) ? pick(500, 1500) : pick(min_rows, max_rows);
      bag = '{
          slot: slot,
          number: b,
          count: count,
          output_address: {next_random(), next_random()} & 64'hFFFF_FFFF_FFFC,
          first_record: record_store.size(),
          sent: 0,
          terminated: 0,
          header_taken: 0,
          dropped: 0,
          opened: 0,
          base: 0,
          rows_seen: 0,
          complete: 0
      };
      for (int r = 0; r < count; r++) begin
        index_record_t record;
        record.row = row_range != 0 ? ROW_COUNT_WIDTH'(pick(0, row_range - 1)) : chance(50) ?
            ROW_COUNT_WIDTH'(pick(0, 1000)) : {next_random(), next_random()} & 48'h0000_FFFF_FFFF;
        record.weight = chance(50) ? 32'h3F80_0000 : next_random();
        record.out_of_range = chance(range_percent);
        record.last = r == count - 1;
        record.terminate = 1'b0;
        record_store.push_back(record);
      end
      header_queue.push_back(bag_info.size());
      for (int r = 0; r < count; r++) begin
        record_queue.push_back('{bag: bag_info.size(), index: r});
      end
      bag_info.push_back(bag);
    end
  endtask

  // interleave the bags of several jobs as the streamer would when jobs overlap
  task automatic shuffle_jobs();
    int order[$];
    int new_headers[$];
    record_item_t new_records[$];
    int per_slot[JOB_SLOTS][$];
    foreach (header_queue[i]) per_slot[bag_info[header_queue[i]].slot].push_back(header_queue[i]);
    while (1) begin
      int candidates[$];
      int slot;
      for (int s = 0; s < JOB_SLOTS; s++) if (per_slot[s].size() != 0) candidates.push_back(s);
      if (candidates.size() == 0) break;
      slot = candidates[pick(0, candidates.size()-1)];
      for (int n = pick(1, 4); n > 0 && per_slot[slot].size() != 0; n--) begin
        order.push_back(per_slot[slot].pop_front());
      end
    end
    foreach (order[i]) begin
      new_headers.push_back(order[i]);
      for (int r = 0; r < bag_info[order[i]].count; r++) begin
        new_records.push_back('{bag: order[i], index: r});
      end
    end
    header_queue = new_headers;
    record_queue = new_records;
  endtask

  function automatic bit bag_started(int id);
    if (bag_info[id].header_taken || bag_info[id].sent != 0) return 1'b1;
    if (header_presenting && header_bag == id) return 1'b1;
    for (int lane = 0; lane < record_lanes; lane++) begin
      if (record_item[lane].bag == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the streamer stops an aborted job: started bags end with one terminate record
  task automatic streamer_abort(int slot);
    int new_headers[$];
    record_item_t new_records[$];
    bit ended[int];
    foreach (header_queue[i]) begin
      int id = header_queue[i];
      if (bag_info[id].slot != slot || bag_started(id) || stream_end_bag.exists(id)) begin
        new_headers.push_back(id);
      end else bag_info[id].dropped = 1'b1;
    end
    foreach (record_queue[i]) begin
      record_item_t item = record_queue[i];
      if (bag_info[item.bag].slot != slot || stream_end_bag.exists(item.bag)) begin
        new_records.push_back(item);
      end else if (bag_started(item.bag) && !ended.exists(item.bag)) begin
        new_records.push_back('{bag: item.bag, index: -1});
        ended[item.bag] = 1'b1;
      end
    end
    header_queue = new_headers;
    record_queue = new_records;
  endtask

  function automatic bit stream_idle();
    return header_queue.size() == 0 && record_queue.size() == 0 && !header_presenting &&
        record_lanes == 0;
  endfunction

  // streamer, accumulator and reorder buffer models
  bit launch_in_reset;

  always @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) jobs.aborted[s] <= slot_aborted[s];

    if (rst_n) begin
      // rows held in the port, bounded by the rows in the address pipeline
      if (check_queued) begin
        int outstanding;
        outstanding = records_accepted - rows_accepted;
        if (int'(bags.queued_rows) > outstanding ||
            int'(bags.queued_rows) < outstanding - ROWS_IN_FLIGHT) begin
          $fatal(1, "queued_rows %0d with %0d records outstanding", bags.queued_rows, outstanding);
        end
      end

      // abort injection
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (slot_live[s] && !slot_aborted[s] && abort_cycle[s] >= 0 && cycle >= abort_cycle[s]) begin
          slot_aborted[s] = 1'b1;
          streamer_abort(s);
        end
      end

      if (bags.header_valid && bags.header_ready) begin
        bag_info[header_bag].header_taken = 1'b1;
        accepted_headers.push_back(header_bag);
        header_presenting = 1'b0;
      end

      if (bags.record_valid[0] && bags.record_ready) begin
        for (int lane = 0; lane < record_lanes; lane++) begin
          if (record_item[lane].index < 0) bag_info[record_item[lane].bag].terminated = 1'b1;
          else bag_info[record_item[lane].bag].sent++;
        end
        records_accepted += record_lanes;
        record_lanes = 0;
      end

      if (open.valid && open.ready) check_open();
      while (region_words.size() != 0 && region_free_cycle[0] >= 0 &&
             region_free_cycle[0] <= cycle) begin
        free_words += region_words.pop_front();
        void'(region_bag.pop_front());
        void'(region_free_cycle.pop_front());
      end

      if (cache_control.invalidate) last_invalidate = cycle;
      note_window();
      if (row.valid) check_offer(row.request);
      if (row.valid && row.ready) begin
        check_row(row.request);
        note_accept(row.request, row.follower);
      end
      if (row.release_valid) release_seen = 1'b1;
      if (occurrence_valid && occurrence_allow) begin
        check_occurrence(occurrence, occurrence_gradient, occurrence_momentum);
      end

      for (int s = 0; s < JOB_SLOTS; s++) observed_discards[s] += int'(events.bags_discarded[s]);
    end

    if (rst_n || launch_in_reset) begin
      if (!header_presenting && header_queue.size() != 0 && chance(header_percent)) begin
        header_bag = header_queue.pop_front();
        header_presenting = 1'b1;
      end
      bags.header_valid <= header_presenting;
      if (header_presenting) begin
        bags.header.slot <= slot_t'(bag_info[header_bag].slot);
        bags.header.number <= BAG_NUMBER_WIDTH'(bag_info[header_bag].number);
        bags.header.count <= bag_count_t'(bag_info[header_bag].count);
        bags.header.output_address <= address_t'(bag_info[header_bag].output_address);
        bags.header.stream_end <= stream_end_bag.exists(header_bag);
      end

      if (record_lanes == 0 && record_queue.size() != 0 && chance(record_percent)) begin
        record_lanes = (record_queue.size() >= 2 && chance(pair_percent)) ? 2 : 1;
        for (int lane = 0; lane < record_lanes; lane++)
        record_item[lane] = record_queue.pop_front();
      end
      bags.record_valid <= record_lanes == 2 ? 2'b11 : record_lanes == 1 ? 2'b01 : 2'b00;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane < record_lanes) bags.record[lane] <= item_record(record_item[lane]);
      end

      open_allow <= !open_block && chance(open_percent);
      row_allow <= chance(row_percent);
      occurrence_allow <= chance(occurrence_percent);
    end else begin
      bags.header_valid <= 1'b0;
      bags.record_valid <= '0;
      open_allow <= 1'b0;
      row_allow <= 1'b0;
      occurrence_allow <= 1'b0;
    end
  end

  // a claim must be for the oldest header not discarded
  task automatic check_open();
    int id;
    opens_total++;
    if (slot_scatter[open.bag.slot]) $fatal(1, "accumulator claim in a scatter-add job");
    if (accepted_headers.size() == 0) $fatal(1, "claim without a header");
    id = accepted_headers.pop_front();
    while (bag_info[id].slot != int'(open.bag.slot) ||
           bag_info[id].number != int'(open.bag.number)) begin
      if (!slot_aborted[bag_info[id].slot]) begin
        $fatal(1, "bag %0d of slot %0d skipped without an abort", bag_info[id].number,
               bag_info[id].slot);
      end
      expected_discards[bag_info[id].slot]++;
      if (accepted_headers.size() == 0) $fatal(1, "claim for a bag never sent");
      id = accepted_headers.pop_front();
    end
    if (open.bag.count != bag_count_t'(bag_info[id].count) ||
        open.bag.output_address != address_t'(bag_info[id].output_address)) begin
      $fatal(1, "claim fields differ for bag %0d", bag_info[id].number);
    end
    if (int'(open.bag.words) != spec_words(int'(slot_table[bag_info[id].slot].dim))) begin
      $fatal(1, "claim of %0d words for dim %0d", open.bag.words,
             slot_table[bag_info[id].slot].dim);
    end
    if (slot_aborted[bag_info[id].slot]) claims_after_abort++;
    bag_info[id].opened = 1'b1;
    bag_info[id].base   = ring_head;
    region_words.push_back(int'(open.bag.words));
    region_bag.push_back(id);
    region_free_cycle.push_back(-1);
    base_bag[ring_head] = id;
    free_words -= int'(open.bag.words);
    ring_head = (ring_head + int'(open.bag.words)) % ACC_WORDS;
  endtask

  // checks one row request against the record it stands for
  task automatic check_row(row_request_t request);
    int id;
    int position;
    index_record_t record;
    table_desc_t table_desc;
    longint unsigned address;
    if (slot_scatter[request.slot]) $fatal(1, "scatter-add row sent to the window");
    id = base_bag[request.bag];
    position = bag_info[id].rows_seen;
    table_desc = slot_table[bag_info[id].slot];
    rows_accepted++;
    rows_total++;
    row_cycles.push_back(cycle);
    row_bags.push_back(request.bag);
    if (!bag_info[id].opened || bag_info[id].complete) $fatal(1, "row for a closed bag");
    if (int'(request.slot) != bag_info[id].slot) $fatal(1, "row slot %0d", request.slot);
    if (request.first_row != (position == 0)) $fatal(1, "first_row wrong at row %0d", position);
    if (request.marker) begin
      if (!request.last_row) $fatal(1, "marker without last_row");
      if (!slot_aborted[bag_info[id].slot] &&
          !(bag_info[id].terminated && position == bag_info[id].sent)) begin
        $fatal(1, "marker in bag %0d at row %0d with no abort or terminate", bag_info[id].number,
               position);
      end
      if (bag_info[id].terminated && position == bag_info[id].sent) terminate_markers++;
      else abort_markers++;
      close_bag(id);
      return;
    end
    if (position >= bag_info[id].sent) $fatal(1, "row %0d issued before its record", position);
    record = record_store[bag_info[id].first_record+position];
    if (request.last_row != record.last) $fatal(1, "last_row wrong at row %0d", position);
    if (record.out_of_range && !request.zero) $fatal(1, "out-of-range row not zero");
    if (!record.out_of_range && request.zero && !slot_aborted[bag_info[id].slot]) begin
      $fatal(1, "zero row without a reason");
    end
    if (!record.out_of_range && request.zero) zero_conversions++;

    // only rows already past the issue slots when the abort came may follow it, and the port
    // sees the abort one cycle after this model
    if (slot_aborted[bag_info[id].slot]) begin
      rows_after_abort[bag_info[id].slot]++;
      if (rows_after_abort[bag_info[id].slot] > ROWS_IN_FLIGHT + 1) begin
        $fatal(1, "%0d rows issued after the abort", rows_after_abort[bag_info[id].slot]);
      end
    end
    address = (table_desc.base + longint'(record.row) * longint'(table_desc.pitch)) &
        64'h0000_FFFF_FFFF_FFFF;
    if (!request.zero && request.address != address_t'(address)) begin
      $fatal(1, "address %h expected %h (row %0d pitch %0d)", request.address, address, record.row,
             table_desc.pitch);
    end
    if (request.weight != record.weight) $fatal(1, "weight differs");
    if (int'(request.bytes) != spec_row_bytes(int'(table_desc.dim), int'(table_desc.format))) begin
      $fatal(1, "bytes %0d for dim %0d format %0d", request.bytes, table_desc.dim,
             table_desc.format);
    end
    if (request.format != table_desc.format || request.cacheable != table_desc.cacheable) begin
      $fatal(1, "format or cacheable differs");
    end
    bag_info[id].rows_seen++;
    if (request.last_row) close_bag(id);
  endtask

  task automatic close_bag(int id);
    bag_info[id].complete = 1'b1;
    foreach (region_bag[i]) begin
      if (region_bag[i] == id) region_free_cycle[i] = cycle + pick(0, close_delay);
    end
  endtask

  task automatic clear_models();
    drain_stub();
    @(negedge clk);
    set_stub(256, 100, 100, 0);
    row_range = 0;
    phase_keys.delete();
    phase_keyed = 0;
    phase_followers = 0;
    bag_info.delete();
    record_store.delete();
    header_queue.delete();
    record_queue.delete();
    accepted_headers.delete();
    region_words.delete();
    region_bag.delete();
    region_free_cycle.delete();
    row_cycles.delete();
    row_bags.delete();
    expected_occurrences.delete();
    stream_end_bag.delete();
    occurrence_cycles.delete();
    occurrence_percent = 100;
    header_presenting = 1'b0;
    record_lanes = 0;
    free_words = ACC_WORDS;
    ring_head = 0;
    records_accepted = 0;
    rows_accepted = 0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      expected_discards[s] = 0;
      observed_discards[s] = 0;
      slot_aborted[s] = 1'b0;
      slot_live[s] = 1'b0;
      slot_scatter[s] = 1'b0;
      slot_adagrad[s] = 1'b0;
      abort_cycle[s] = -1;
      rows_after_abort[s] = 0;
    end
  endtask

  task automatic set_knobs(int header, int record, int pair, int open_chance, int row_chance,
                           int delay);
    header_percent = header;
    record_percent = record;
    pair_percent = pair;
    open_percent = open_chance;
    row_percent = row_chance;
    close_delay = delay;
  endtask

  task automatic publish_jobs();
    for (int s = 0; s < JOB_SLOTS; s++) begin
      jobs.job[s] = '0;
      jobs.job[s].table_desc = slot_table[s];
      jobs.job[s].scatter = slot_scatter[s] && !slot_adagrad[s];
      jobs.job[s].adagrad = slot_adagrad[s];
      jobs.job[s].table_desc.momentum_base = slot_momentum[s];
      jobs.active[s] = slot_live[s];
    end
  endtask

  // runs the stream to its end and settles every bag
  task automatic finish_phase(string name);
    longint start = cycle;
    while (!(stream_idle() && !busy && accepted_headers_settled())) begin
      @(posedge clk);
      if (cycle - start > PHASE_CYCLES) begin
        $fatal(1, "%s: no progress, %0d headers and %0d records left, busy %0b", name,
               header_queue.size(), record_queue.size(), busy);
      end
    end
    repeat (4) @(posedge clk);
    foreach (accepted_headers[i]) begin
      int id = accepted_headers[i];
      if (!slot_aborted[bag_info[id].slot]) $fatal(1, "%s: bag never opened", name);
      expected_discards[bag_info[id].slot]++;
    end
    accepted_headers.delete();
    for (int s = 0; s < JOB_SLOTS; s++) discards_total += observed_discards[s];
    foreach (bag_info[id]) begin
      if (bag_info[id].opened && !bag_info[id].complete) $fatal(1, "%s: bag left open", name);
      if (!slot_aborted[bag_info[id].slot] && !bag_info[id].complete) begin
        $fatal(1, "%s: bag %0d of a live job not finished", name, bag_info[id].number);
      end
    end
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_scatter[s] ? observed_discards[s] != 0 : observed_discards[s] != expected_discards[s]) begin
        $fatal(1, "%s: slot %0d discarded %0d bags, expected %0d", name, s, observed_discards[s],
               expected_discards[s]);
      end
    end
    if (bags.queued_rows != '0) $fatal(1, "%s: queued_rows %0d at the end", name, bags.queued_rows);
    $display("%s: %0d bags, %0d rows in %0d cycles", name, bag_info.size(), rows_accepted,
             cycle - start);
  endtask

  // headers still waiting can only be those of aborted jobs, and only once the port is idle
  function automatic bit accepted_headers_settled();
    foreach (accepted_headers[i]) begin
      if (!slot_aborted[bag_info[accepted_headers[i]].slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_models();
  endtask

  // one occurrence taken by the update table, matched against the next expected one; after an
  // abort the occurrences of that job may stop anywhere before its end-of-stream marker
  task automatic check_occurrence(row_request_t request, address_t gradient, address_t momentum);
    occurrence_item_t item;
    occurrences_total++;
    rows_accepted++;
    occurrence_cycles.push_back(cycle);
    if (!slot_scatter[request.slot]) $fatal(1, "occurrence from a gather job");
    if (expected_occurrences.size() == 0) $fatal(1, "occurrence with none expected");
    if (slot_aborted[request.slot]) begin
      while (expected_occurrences.size() > 1 && !expected_occurrences[0].marker &&
             !(request.marker == 1'b0 &&
               request.address == address_t'(expected_occurrences[0].address))) begin
        void'(expected_occurrences.pop_front());
      end
    end
    item = expected_occurrences.pop_front();
    if (int'(request.slot) != item.slot || request.marker != item.marker) begin
      $fatal(1, "occurrence of slot %0d marker %0b, expected slot %0d marker %0b", request.slot,
             request.marker, item.slot, item.marker);
    end
    if (item.marker) begin
      scatter_markers++;
      bag_info[item.bag].complete = 1'b1;
      void'(accepted_headers.pop_front());
      return;
    end
    if (request.address != address_t'(item.address) || request.weight != item.weight ||
        request.last_row != item.last || gradient != address_t'(item.gradient)) begin
      $fatal(1, "occurrence of bag %0d differs: address %h expected %h", bag_info[item.bag].number,
             request.address, item.address);
    end
    if (!slot_aborted[request.slot] && (request.first_row != item.first ||
                                        request.zero != item.drop)) begin
      $fatal(1, "occurrence first_row %0b zero %0b", request.first_row, request.zero);
    end
    if (slot_adagrad[request.slot] && momentum != address_t'(item.momentum)) begin
      $fatal(1, "position of row at %h names momentum %h, expected %h", request.address, momentum,
             item.momentum);
    end
    if (item.first && accepted_headers.size() != 0 && accepted_headers[0] == item.bag) begin
      void'(accepted_headers.pop_front());
    end
    if (item.last) bag_info[item.bag].complete = 1'b1;
  endtask

  // a scatter-add job of FP32, FP16 or BF16 rows, ended by its end-of-stream header and record
  task automatic add_scatter_job(int slot, int bag_count, int max_rows, int row_range);
    table_desc_t table_desc;
    int dim;
    int end_id;
    dim = pick(8, MAX_DIM);
    table_desc.format = row_format_e'(pick(0, 2));
    table_desc.dim = dim_t'(dim);
    table_desc.pitch = PITCH_WIDTH'(4 * pick(
        spec_row_bytes(
            dim, int'(table_desc.format)
        ) / 4,
        spec_row_bytes(
            dim, int'(table_desc.format)) / 4 + 16
    ));
    table_desc.base = {next_random(), next_random()} & 48'hFFFF_FFFF_FFFC;
    table_desc.rows = '1;
    table_desc.cacheable = chance(50);
    slot_table[slot] = table_desc;
    slot_aborted[slot] = 1'b0;
    slot_live[slot] = 1'b1;
    slot_scatter[slot] = 1'b1;
    for (int b = 0; b < bag_count; b++) begin
      bag_t bag;
      int   count = pick(1, max_rows);
      bag = '{
          slot: slot,
          number: b,
          count: count,
          output_address: {next_random(), next_random()} & 64'hFFFF_FFFF_FFFC,
          first_record: record_store.size(),
          sent: 0,
          terminated: 0,
          header_taken: 0,
          dropped: 0,
          opened: 0,
          base: 0,
          rows_seen: 0,
          complete: 0
      };
      for (int r = 0; r < count; r++) begin
        index_record_t   record;
        longint unsigned address;
        record.row = ROW_COUNT_WIDTH'(pick(0, row_range - 1));
        record.weight = next_random();
        record.out_of_range = 1'b0;
        record.last = r == count - 1;
        record.terminate = 1'b0;
        record_store.push_back(record);
        record_queue.push_back('{bag: bag_info.size(), index: r});
        address = (table_desc.base + longint'(record.row) * longint'(table_desc.pitch)) &
            64'h0000_FFFF_FFFF_FFFF;
        expected_occurrences.push_back('{bag: bag_info.size(), slot: slot, address: address,
                                       weight: record.weight, first: r == 0, last: record.last,
                                       marker: 1'b0, gradient: bag.output_address, drop: 1'b0,
                                       momentum: 0});
      end
      header_queue.push_back(bag_info.size());
      bag_info.push_back(bag);
    end
    end_id = bag_info.size();
    bag_info.push_back('{slot: slot, number: bag_count, count: 1, output_address: 0,
                       first_record: record_store.size(), sent: 0, terminated: 0,
                       header_taken: 0, dropped: 0, opened: 0, base: 0, rows_seen: 0,
                       complete: 0});
    stream_end_bag[end_id] = 1'b1;
    header_queue.push_back(end_id);
    record_queue.push_back('{bag: end_id, index: -1});
    expected_occurrences.push_back('{bag: end_id, slot: slot, address: 0, weight: 0,
                                   first: 1'b1, last: 1'b1, marker: 1'b1, gradient: 0,
                                   drop: 1'b0, momentum: 0});
  endtask

  // An adagrad job: runs of positions without headers, each position with its own gradient
  // address and drop mark, then the end-of-stream header and record. Consecutive runs may name
  // the same row, as positions r, s, r do when s goes to the other port.
  task automatic add_adagrad_job(int slot, int run_count, int longest, int row_range,
                                 int drop_percent);
    table_desc_t table_desc;
    int dim;
    int end_id;
    longint unsigned previous_row;
    dim = pick(8, MAX_DIM);
    table_desc.format = row_format_e'(pick(0, 2));
    table_desc.dim = dim_t'(dim);
    table_desc.pitch = PITCH_WIDTH'(4 * pick(
        spec_row_bytes(
            dim, int'(table_desc.format)
        ) / 4,
        spec_row_bytes(
            dim, int'(table_desc.format)) / 4 + 16
    ));
    table_desc.base = {next_random(), next_random()} & 48'h7FFF_FFFF_FFFC;
    table_desc.rows = '1;
    table_desc.cacheable = chance(50);
    slot_table[slot] = table_desc;
    slot_momentum[slot] = {next_random(), next_random()} & 48'h3FFF_FFFF_FFFC;
    slot_aborted[slot] = 1'b0;
    slot_live[slot] = 1'b1;
    slot_scatter[slot] = 1'b1;
    slot_adagrad[slot] = 1'b1;
    previous_row = pick(0, row_range - 1);
    for (int run = 0; run < run_count; run++) begin
      bag_t bag;
      int count = pick(1, longest);
      longint unsigned row_index = chance(20) ? previous_row : pick(0, row_range - 1);
      previous_row = row_index;
      bag = '{
          slot: slot,
          number: run,
          count: count,
          output_address: 0,
          first_record: record_store.size(),
          sent: 0,
          terminated: 0,
          header_taken: 0,
          dropped: 0,
          opened: 0,
          base: 0,
          rows_seen: 0,
          complete: 0
      };
      for (int r = 0; r < count; r++) begin
        index_record_t   record;
        longint unsigned address;
        record = '0;
        record.row = ROW_COUNT_WIDTH'(row_index);
        record.weight = chance(50) ? 32'h3F80_0000 : next_random();
        record.last = r == count - 1;
        record.drop = chance(drop_percent);
        record.gradient = {next_random(), next_random()} & 48'hFFFF_FFFF_FFC0;
        record_store.push_back(record);
        record_queue.push_back('{bag: bag_info.size(), index: r});
        address = (table_desc.base + row_index * longint'(table_desc.pitch)) &
            64'h0000_FFFF_FFFF_FFFF;
        expected_occurrences.push_back(
            '{bag: bag_info.size(), slot: slot, address: address, weight: record.weight,
            first: r == 0, last: record.last, marker: 1'b0, gradient: record.gradient,
            drop: record.drop,
            momentum: (longint'(slot_momentum[slot]) + 4 * row_index) & 64'h0000_FFFF_FFFF_FFFF});
      end
      bag_info.push_back(bag);
    end
    end_id = bag_info.size();
    bag_info.push_back('{slot: slot, number: run_count, count: 1, output_address: 0,
                       first_record: record_store.size(), sent: 0, terminated: 0,
                       header_taken: 0, dropped: 0, opened: 0, base: 0, rows_seen: 0,
                       complete: 0});
    stream_end_bag[end_id] = 1'b1;
    header_queue.push_back(end_id);
    record_queue.push_back('{bag: end_id, index: -1});
    expected_occurrences.push_back('{bag: end_id, slot: slot, address: 0, weight: 0,
                                   first: 1'b1, last: 1'b1, marker: 1'b1, gradient: 0,
                                   drop: 1'b0, momentum: 0});
  endtask

  // runs issue in position order, one at a time, and after a gather job in the same stream
  task automatic phase_adagrad(string name, bit abort, bit pressure, bit after_gather);
    clear_models();
    if (pressure) begin
      set_knobs(pick(30, 100), pick(30, 100), pick(0, 100), 100, 100, 0);
      occurrence_percent = pick(10, 100);
    end else begin
      set_knobs(100, 100, 100, 100, 100, 0);
    end
    if (after_gather) begin
      add_job(0, pick(1, 10), 1, 20, 0, 0, 1'b1);
      publish_jobs();
      finish_phase({name, ", gather ahead"});
      slot_live[0] = 1'b0;
    end
    add_adagrad_job(pick(0, JOB_SLOTS - 1), pick(1, 80), pick(1, 6), pick(1, 1000), 20);
    publish_jobs();
    if (abort) abort_cycle[expected_occurrences[0].slot] = cycle + pick(0, 300);
    check_queued = !abort;
    finish_phase(name);
    if (expected_occurrences.size() != 0) begin
      $fatal(1, "%s: %0d positions never sent", name, expected_occurrences.size());
    end
    if (!pressure) begin
      for (int i = 1; i < occurrence_cycles.size(); i++) begin
        if (occurrence_cycles[i] - occurrence_cycles[i-1] > 3) begin
          $fatal(1, "%s: gap of %0d cycles before position %0d", name,
                 occurrence_cycles[i] - occurrence_cycles[i-1], i);
        end
      end
    end
  endtask

  // scatter-add bags issue in index order, one slot at a time and with no spacing between rows
  task automatic phase_scatter(string name, bit abort, bit pressure);
    clear_models();
    if (pressure) begin
      set_knobs(pick(30, 100), pick(30, 100), pick(0, 100), 100, 100, 0);
      occurrence_percent = pick(10, 100);
    end else begin
      set_knobs(100, 100, 100, 100, 100, 0);
    end
    add_scatter_job(pick(0, JOB_SLOTS - 1), pick(1, 30), pick(1, 50), pick(1, 1000));
    publish_jobs();
    if (abort) abort_cycle[expected_occurrences[0].slot] = cycle + pick(0, 600);
    check_queued = !abort;
    finish_phase(name);
    if (expected_occurrences.size() != 0) begin
      $fatal(1, "%s: %0d occurrences never sent", name, expected_occurrences.size());
    end
    if (!pressure) begin
      for (int i = 1; i < occurrence_cycles.size(); i++) begin
        if (occurrence_cycles[i] - occurrence_cycles[i-1] > 3) begin
          $fatal(1, "%s: gap of %0d cycles before occurrence %0d", name,
                 occurrence_cycles[i] - occurrence_cycles[i-1], i);
        end
      end
    end
  endtask

  // phases
  task automatic phase_directed();
    clear_models();
    set_knobs(100, 100, 100, 100, 100, 4);
    // bags of 1, 2 and many rows, and one larger than the index buffer
    begin
      int counts[5] = '{1, 2, 100, 1200, 3};
      table_desc_t table_desc;
      table_desc.format = FORMAT_FP16;
      table_desc.dim = 11'd128;
      table_desc.pitch = 16'd256;
      table_desc.base = 48'h1234_5678_9AB0;
      table_desc.rows = '1;
      table_desc.cacheable = 1'b1;
      slot_table[0] = table_desc;
      slot_live[0] = 1'b1;
      foreach (counts[b]) begin
        bag_t bag;
        bag = '{
            slot: 0,
            number: b,
            count: counts[b],
            output_address: 64'(b * 256),
            first_record: record_store.size(),
            sent: 0,
            terminated: 0,
            header_taken: 0,
            dropped: 0,
            opened: 0,
            base: 0,
            rows_seen: 0,
            complete: 0
        };
        for (int r = 0; r < counts[b]; r++) begin
          index_record_t record;
          record.row = ROW_COUNT_WIDTH'(r * 7 + b);
          record.weight = 32'h3F80_0000;
          record.out_of_range = r == 5;
          record.last = r == counts[b] - 1;
          record.terminate = 1'b0;
          record_store.push_back(record);
          record_queue.push_back('{bag: bag_info.size(), index: r});
        end
        header_queue.push_back(bag_info.size());
        bag_info.push_back(bag);
      end
    end
    publish_jobs();
    check_queued = 1'b1;
    finish_phase("directed");
  endtask

  // eight bags opened back to back issue in strict rotation, one row a cycle
  task automatic phase_round_robin();
    int first_complete;
    clear_models();
    set_knobs(100, 100, 100, 100, 100, 1000);
    add_job(0, ISSUE_SLOTS, 40, 40, 0, 0, 1'b1);
    publish_jobs();
    open_block   = 1'b1;
    check_queued = 1'b1;
    while (records_accepted != ISSUE_SLOTS * 40 || header_queue.size() != 0 || header_presenting) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    open_block = 1'b0;
    finish_phase("round robin");
    first_complete = 7 * 40;
    for (int i = 0; i < first_complete; i++) begin
      if (int'(row_bags[i]) != (i % ISSUE_SLOTS) * spec_words(int'(slot_table[0].dim))) begin
        $fatal(1, "round robin: row %0d from bag base %0d", i, row_bags[i]);
      end
      if (i != 0 && row_cycles[i] != row_cycles[i-1] + 1) begin
        $fatal(1, "round robin: gap of %0d cycles before row %0d", row_cycles[i] - row_cycles[i-1],
               i);
      end
    end
  endtask

  // several jobs with random sizes and backpressure on every side
  task automatic phase_random(string name, int aborts, int big);
    int depths[4] = '{4, 8, 32, 256};
    clear_models();
    set_stub(depths[pick(0, 3)], pick(10, 100), pick(10, 100), chance(50) ? 2 : 0);
    set_knobs(pick(20, 100), pick(20, 100), pick(0, 100), pick(10, 100), pick(10, 100), pick(0, 60
              ));
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (s == 0 || chance(75)) begin
        add_job(s, pick(1, 60), 1, pick(1, 60), big, 10, 1'b0);
      end
    end
    shuffle_jobs();
    publish_jobs();
    for (int a = 0; a < aborts; a++) begin
      int s = pick(0, JOB_SLOTS - 1);
      if (slot_live[s]) abort_cycle[s] = cycle + pick(0, big != 0 ? 8000 : 3000);
    end
    check_queued = aborts == 0;
    finish_phase(name);
  endtask

  // A table row repeated while no leader is released: every repeat must follow as long as at most
  // 64 rows are distinct. Rows repeated in order over 65 rows always find their leader evicted, and
  // a row repeated right after itself always follows.
  typedef enum {
    DRAWN,
    CYCLED,
    PAIRED
  } repeat_order_e;

  task automatic phase_repeat(string name, int distinct, int rows, int row_chance,
                              int record_chance, repeat_order_e order);
    table_desc_t table_desc;
    int expected;
    clear_models();
    set_stub(256, 0, 0, 0);
    set_knobs(100, record_chance, record_chance == 100 ? 100 : 0, 100, row_chance, 4);
    table_desc.format = row_format_e'(pick(0, 4));
    table_desc.dim = dim_t'(pick(8, 300));
    table_desc.pitch =
        PITCH_WIDTH'(4 * ((spec_row_bytes(int'(table_desc.dim), int'(table_desc.format)) + 3) / 4));
    table_desc.base = {next_random(), next_random()} & 48'hFFFF_FFFF_FFFC;
    table_desc.rows = '1;
    table_desc.cacheable = chance(50);
    slot_table[0] = table_desc;
    slot_live[0] = 1'b1;
    begin
      int placed = 0;
      while (placed < rows) begin
        bag_t bag;
        int   count;
        count = order != DRAWN ? rows : pick(1, 40);
        if (count > rows - placed) count = rows - placed;
        bag = '{
            slot: 0,
            number: bag_info.size(),
            count: count,
            output_address: 64'(bag_info.size() * 4096),
            first_record: record_store.size(),
            sent: 0,
            terminated: 0,
            header_taken: 0,
            dropped: 0,
            opened: 0,
            base: 0,
            rows_seen: 0,
            complete: 0
        };
        for (int r = 0; r < count; r++) begin
          index_record_t record;
          case (order)
            CYCLED:  record.row = ROW_COUNT_WIDTH'((placed + r) % distinct);
            PAIRED:  record.row = ROW_COUNT_WIDTH'((placed + r) / 2);
            default: record.row = ROW_COUNT_WIDTH'(pick(0, distinct - 1));
          endcase
          record.weight = 32'h3F80_0000;
          record.out_of_range = order != CYCLED && chance(10);
          record.last = r == count - 1;
          record.terminate = 1'b0;
          record_store.push_back(record);
          record_queue.push_back('{bag: bag_info.size(), index: r});
        end
        header_queue.push_back(bag_info.size());
        bag_info.push_back(bag);
        placed += count;
      end
    end
    publish_jobs();
    if (u_dut.u_window.window_valid != '0) $fatal(1, "%s: window not empty at the start", name);
    check_queued = 1'b1;
    finish_phase(name);
    expected = distinct <= WINDOW_ENTRIES || order == PAIRED ? phase_keyed - phase_keys.num() : 0;
    if (phase_followers != expected) begin
      $fatal(1, "%s: %0d followers among %0d rows of %0d distinct, expected %0d", name,
             phase_followers, phase_keyed, phase_keys.num(), expected);
    end
  endtask

  // repeated rows against a small reorder buffer that releases, with invalidates
  task automatic phase_coalesce(string name);
    int depths[3] = '{4, 8, 16};
    clear_models();
    set_knobs(pick(50, 100), pick(50, 100), pick(0, 100), pick(50, 100), pick(20, 100), pick(0, 20
              ));
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (s == 0 || chance(50)) begin
        row_range = pick(1, 4);
        add_job(s, pick(4, 20), 1, pick(4, 40), 0, 5, 1'b1);
      end
    end
    shuffle_jobs();
    publish_jobs();
    set_stub(depths[pick(0, 2)], pick(20, 90), pick(20, 100), pick(2, 10));
    check_queued = 1'b1;
    finish_phase(name);
  endtask

  // terminate records from the streamer with no abort seen by the port
  task automatic phase_terminate();
    clear_models();
    set_knobs(pick(30, 100), pick(30, 100), 50, pick(30, 100), pick(30, 100), 10);
    add_job(1, 30, 1, 20, 0, 5, 1'b1);
    publish_jobs();
    foreach (bag_info[id]) begin
      if (chance(40)) begin
        record_item_t kept[$];
        int cut = pick(0, bag_info[id].count - 1);
        foreach (record_queue[i]) begin
          if (record_queue[i].bag != id) kept.push_back(record_queue[i]);
          else if (record_queue[i].index < cut) kept.push_back(record_queue[i]);
          else if (record_queue[i].index == cut) kept.push_back('{bag: id, index: -1});
        end
        record_queue = kept;
      end
    end
    check_queued = 1'b1;
    finish_phase("terminate");
  endtask

  // a claim raised before the abort stays up, and its bag then ends with a marker row
  task automatic phase_held_claim();
    int held_before;
    clear_models();
    set_knobs(100, 100, 50, 100, 100, 5);
    add_job(1, 6, 3, 12, 0, 0, 1'b1);
    publish_jobs();
    open_block   = 1'b1;
    check_queued = 1'b0;
    while (!open.valid) @(posedge clk);
    held_before = claims_after_abort;
    abort_cycle[1] = cycle;
    repeat (20) @(posedge clk);
    open_block = 1'b0;
    finish_phase("held claim");
    if (claims_after_abort != held_before + 1) $fatal(1, "held claim was withdrawn");
  endtask

  // reset in the middle of traffic, then traffic from the first cycle after reset
  task automatic phase_reset();
    clear_models();
    set_knobs(80, 80, 50, 60, 60, 10);
    add_job(2, 40, 1, 40, 0, 5, 1'b0);
    publish_jobs();
    check_queued = 1'b0;
    repeat (pick(50, 400)) @(posedge clk);
    reset_pulse(RESET_CYCLES);
    set_knobs(100, 100, 100, 100, 100, 5);
    add_job(3, 20, 1, 30, 0, 5, 1'b1);
    publish_jobs();
    launch_in_reset = 1'b1;
    @(posedge clk);
    @(negedge clk);
    launch_in_reset = 1'b0;
    rst_n = 1'b1;
    if (busy) $fatal(1, "busy after reset");
    check_queued = 1'b1;
    finish_phase("after reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'h1000_0000_01B3;
    void'(next_random());
    open_block = 1'b0;
    check_queued = 1'b0;
    launch_in_reset = 1'b0;
    rst_n = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) abort_cycle[s] = -1;
    last_invalidate = -1;
    set_stub(256, 100, 100, 0);
    reset_pulse(RESET_CYCLES);
    publish_jobs();
    rst_n = 1'b1;

    phase_directed();
    phase_round_robin();
    for (int i = 0; i < 6; i++) phase_random($sformatf("random %0d", i), 0, i == 5 ? 3 : 0);
    phase_terminate();
    for (int i = 0; i < 16; i++) phase_random($sformatf("abort %0d", i), pick(1, 3), 0);
    for (int i = 0; i < 4; i++) phase_random($sformatf("abort large %0d", i), pick(1, 3), 30);
    phase_held_claim();
    phase_reset();
    phase_repeat("repeat one row", 1, 100, 100, 100, DRAWN);
    phase_repeat("repeat one row with stalls", 1, 100, 30, 100, DRAWN);
    phase_repeat("repeat one row with gaps and stalls", 1, 200, 50, 20, DRAWN);
    phase_repeat("repeat few rows", 3, 200, 100, 100, DRAWN);
    phase_repeat("repeat few rows with stalls", 5, 200, 40, 100, DRAWN);
    phase_repeat("repeat few rows with gaps and stalls", 2, 200, 40, 25, DRAWN);
    phase_repeat("repeat 64 rows", 64, 200, 100, 100, DRAWN);
    phase_repeat("64 rows in order", 64, 192, 70, 100, CYCLED);
    phase_repeat("65 rows in order", 65, 195, 100, 100, CYCLED);
    phase_repeat("rows in pairs", 0, 200, 100, 100, PAIRED);
    phase_repeat("rows in pairs with stalls", 0, 200, 50, 100, PAIRED);
    phase_repeat("rows in pairs with gaps and stalls", 0, 200, 50, 20, PAIRED);
    for (int i = 0; i < 8; i++) phase_coalesce($sformatf("coalesce %0d", i));
    for (int i = 0; i < 4; i++) phase_scatter($sformatf("scatter %0d", i), 1'b0, 1'b0);
    for (int i = 0; i < 6; i++) phase_scatter($sformatf("scatter with stalls %0d", i), 1'b0, 1'b1);
    for (int i = 0; i < 8; i++) phase_scatter($sformatf("scatter abort %0d", i), 1'b1, 1'b1);
    for (int i = 0; i < 4; i++) phase_adagrad($sformatf("adagrad %0d", i), 1'b0, 1'b0, i == 0);
    for (int i = 0; i < 6; i++)
    phase_adagrad($sformatf("adagrad with stalls %0d", i), 1'b0, 1'b1, 1'b0);
    for (int i = 0; i < 8; i++) phase_adagrad($sformatf("adagrad abort %0d", i), 1'b1, 1'b1, 1'b0);
    for (int i = 0; i < 3; i++) phase_random($sformatf("final %0d", i), 0, 0);

    // every window stage must have met an invalidate, a release and a same-cycle match
    if (invalidate_hits[0] == 0 || invalidate_hits[1] == 0 || invalidate_hits[2] == 0 ||
        dropped_waiting == 0 || refused_same_cycle == 0 || matched_same_cycle == 0 ||
        matched_ahead == 0 || followers_close == 0) begin
      $fatal(
          1,
          "window cases not reached: invalidate %0d %0d %0d, dropped %0d, refused %0d, %0d %0d %0d",
          invalidate_hits[0], invalidate_hits[1], invalidate_hits[2], dropped_waiting,
          refused_same_cycle, matched_same_cycle, matched_ahead, followers_close);
    end

    $display("rows %0d, claims %0d, markers %0d after abort and %0d after terminate", rows_total,
             opens_total, abort_markers, terminate_markers);
    $display("rows not read after abort %0d, bags discarded before opening %0d", zero_conversions,
             discards_total);
    $display("claims held through an abort %0d", claims_after_abort);
    $display("scatter-add occurrences %0d, end-of-stream markers %0d", occurrences_total,
             scatter_markers);
    $display(
        "followers %0d, %0d within two cycles of their leader, %0d in the leader's cycle, %0d behind it",
        followers_total, followers_close, matched_same_cycle, matched_ahead);
    $display("matches dropped by a release %0d waiting and %0d in the allocation cycle",
             dropped_waiting, refused_same_cycle);
    $display("invalidates on a match in compare %0d, select %0d, allocation %0d",
             invalidate_hits[0], invalidate_hits[1], invalidate_hits[2]);
    $display("PASS");
    $finish;
  end

endmodule
