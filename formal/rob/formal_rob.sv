module formal_rob (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input mk_pkg::row_request_t row_request,
    input logic arready,
    input logic rvalid,
    input mk_pkg::axi_id_t rid,
    input logic [1:0] rresp,
    input logic rlast,
    input logic beat_ready,
    input logic [mk_pkg::JOB_SLOTS-1:0] aborted,
    input logic [mk_pkg::JOB_SLOTS-1:0] range_rule,
    input logic cache_enable,
    input logic lookup_ready,
    input logic result_hit,
    input logic result_reserved,
    input mk_pkg::cache_way_t result_way,
    input logic fill_ready,
    input logic [3:0] chosen_slot,
    input logic [2:0] chosen_entry
);

  import mk_pkg::*;

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned BEAT_SLOTS = 16;
  localparam int unsigned IDS = 2;
  localparam int unsigned READS_PER_ID = 2;
  localparam int unsigned CACHE_LATENCY = 4;

  mk_row_if row ();
  mk_axi_read_if axi ();
  mk_beat_if beat ();
  mk_job_if jobs ();
  mk_job_event_if events ();
  mk_log_if log ();
  mk_counter_if counters ();
  mk_cache_if cache ();
  logic busy;

  assign row.valid = row_valid;

  // Address bits above the 4 KB page and the weight are tied off, because no property reads them
  // and the proof only needs the page offset to split bursts.
  always_comb begin
    row.request = row_request;
    row.request.address[ADDR_WIDTH-1:12] = '0;
    row.request.weight = '0;
  end

  // Row and cache data are tied to zero, because no property reads them and they held most of
  // the state bits of the model.
  assign axi.rdata = '0;

  assign axi.arready = arready;
  assign axi.rvalid = rvalid;
  assign axi.rid = rid;
  assign axi.rresp = rresp;
  assign axi.rlast = rlast;
  assign beat.ready = beat_ready;
  assign jobs.active = '1;
  assign jobs.aborted = aborted;
  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_job
    always_comb begin
      jobs.job[slot] = '0;
      jobs.job[slot].range_rule = range_rule_e'(range_rule[slot]);
    end
  end

  // cache answering every lookup exactly four cycles after it is taken, in lookup order
  typedef logic [4:0] row_pointer_t;

  logic [CACHE_LATENCY-1:0] cache_stage_valid;
  cache_context_t cache_stage_context[CACHE_LATENCY];
  row_pointer_t cache_stage_row[CACHE_LATENCY];
  row_pointer_t lookup_row;

  always_ff @(posedge clk) begin
    if (!rst_n) cache_stage_valid <= '0;
    else
      cache_stage_valid <= {
        cache_stage_valid[CACHE_LATENCY-2:0], cache.lookup_valid && cache.lookup_ready
      };
    cache_stage_context[0] <= cache.lookup_context;
    cache_stage_row[0] <= lookup_row;
    for (int stage = 1; stage < CACHE_LATENCY; stage++) begin
      cache_stage_context[stage] <= cache_stage_context[stage-1];
      cache_stage_row[stage] <= cache_stage_row[stage-1];
    end
  end

  assign cache.lookup_ready = lookup_ready;
  assign cache.result_valid = cache_stage_valid[CACHE_LATENCY-1];
  assign cache.result_context = cache_stage_context[CACHE_LATENCY-1];
  assign cache.result_hit = result_hit;
  assign cache.result_reserved = result_reserved;
  assign cache.result_way = result_way;
  assign cache.result_data = '0;
  assign cache.fill_ready = fill_ready;

  mk_rob #(
      .ENTRIES(ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS),
      .IDS(IDS),
      .READS_PER_ID(READS_PER_ID)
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

  // reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // row requests held until accepted, no larger than the beat buffer
  // The window may withdraw or change a match while the row waits, so the leader is free.
  logic row_waiting;
  row_request_t held_request;
  row_request_t offered_request;

  always_ff @(posedge clk) begin
    row_waiting  <= rst_n && row.valid && !row.ready;
    held_request <= row.request;
  end

  always_comb begin
    offered_request = row.request;
    offered_request.leader_valid = held_request.leader_valid;
    offered_request.leader = held_request.leader;
  end

  always_comb begin
    if (!initial_cycle && rst_n && row_waiting)
      assume (row.valid && offered_request == held_request);
    assume (row.request.zero || row.request.marker ||
        (row.request.bytes != '0 && 32'(row.request.address[5:0]) + 32'(row.request.bytes) <= 64 * BEAT_SLOTS));

    // scatter entries are read directly, and a join carries no beats
    assume (row.request.scatter.kind == ENTRY_GATHER || !row.request.leader_valid && !row.request.cacheable);
    assume (row.request.scatter.kind != ENTRY_JOIN || row.request.zero);
  end

  // legal read responses: an issued burst per id, returned in order, rlast on its last beat
  logic [IDS-1:0][1:0] burst_count;
  logic [IDS-1:0] burst_write;
  logic [IDS-1:0] burst_read;
  logic [IDS-1:0][1:0][7:0] burst_length;
  logic [IDS-1:0][7:0] beats_received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_count <= '0;
      burst_write <= '0;
      burst_read <= '0;
      beats_received <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        logic issued;
        logic finished;
        issued   = axi.arvalid && axi.arready && axi.arid == axi_id_t'(id);
        finished = axi.rvalid && axi.rready && axi.rid == axi_id_t'(id) && axi.rlast;
        burst_count[id] <= burst_count[id] + 2'(issued) - 2'(finished);
        if (issued) begin
          burst_length[id][burst_write[id]] <= axi.arlen;
          burst_write[id] <= !burst_write[id];
        end
        if (finished) burst_read[id] <= !burst_read[id];
        if (axi.rvalid && axi.rready && axi.rid == axi_id_t'(id)) begin
          beats_received[id] <= axi.rlast ? '0 : beats_received[id] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (axi.rvalid) begin
      assume (32'(axi.rid) < IDS);
      assume (burst_count[axi.rid[0]] != '0);
      assume (axi.rlast == (beats_received[axi.rid[0]] == burst_length[axi.rid[0]][burst_read[axi.rid[0]]]));
    end
  end

  // One beat slot chosen freely and held for the whole trace. A per-slot invariant proved for this
  // slot holds for every slot, and its proof step then sees one slot instead of sixteen.
  logic [3:0] chosen_slot_before;

  always_ff @(posedge clk) chosen_slot_before <= chosen_slot;

  always_comb begin
    if (!initial_cycle) assume (chosen_slot == chosen_slot_before);
  end

  // likewise one entry for the count of its unwritten beats
  logic [2:0] chosen_entry_before;

  always_ff @(posedge clk) chosen_entry_before <= chosen_entry;

  always_comb begin
    if (!initial_cycle) chosen_entry_held : assume (chosen_entry == chosen_entry_before);
  end

  // strengthening invariants, so that the tag properties are inductive
  localparam int unsigned ENTRY_FREE = 0;
  localparam int unsigned ENTRY_ALLOCATED = 1;
  localparam int unsigned ENTRY_RELEASED = 2;
  localparam int unsigned ENTRY_CONSUMED = 3;

  typedef logic [2:0] entry_t;
  typedef logic [3:0] pointer_t;
  typedef logic [3:0] beat_slot_t;
  typedef logic [6:0] beats_t;

  pointer_t alloc_pointer;
  pointer_t release_pointer;
  pointer_t consume_pointer;
  pointer_t free_pointer;
  logic mid_row;
  pointer_t allocated_count;
  pointer_t released_count;
  pointer_t consumed_count;
  beat_slot_t beat_alloc;
  logic [4:0] beats_free;

  assign alloc_pointer = u_rob.alloc_pointer;
  assign release_pointer = u_rob.release_pointer;
  assign consume_pointer = u_rob.consume_pointer;
  assign free_pointer = u_rob.free_pointer;
  assign mid_row = u_rob.release_index != '0;
  assign allocated_count = alloc_pointer - free_pointer;
  assign released_count = release_pointer - free_pointer + pointer_t'(mid_row);
  assign consumed_count = consume_pointer - free_pointer;
  assign beat_alloc = u_rob.beat_alloc;
  assign beats_free = u_rob.beats_free;

  // end of each region counted from the oldest region, so that the regions never wrap
  logic [4:0] chain_end[ENTRIES];
  logic [4:0] freed_beats;

  assign freed_beats = u_rob.free_enable ? 5'(u_rob.free_beats) : '0;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) chain_end[e] <= chain_end[e] - freed_beats;
    if (u_rob.accept) begin
      chain_end[u_rob.alloc_entry] <= 5'(BEAT_SLOTS) - beats_free + 5'(u_rob.own_beats) - freed_beats;
    end
  end

  // entry positions and expected shadow states
  logic [2:0] entry_state_expected[ENTRIES];
  beat_slot_t region_base[ENTRIES];
  logic live[ENTRIES];
  logic youngest[ENTRIES];
  logic [2:0] position[ENTRIES];
  beats_t own_beats[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      position[e] = 3'(e) - free_pointer[2:0];
      live[e] = 4'(position[e]) < allocated_count;
      youngest[e] = 4'(position[e]) + 4'd1 == allocated_count;
      region_base[e] = u_rob.u_mk_rob_chk.slot_base[e];
      own_beats[e] = u_rob.is_follower[e] ? '0 : u_rob.entry_beats[e];
      if (4'(position[e]) < consumed_count) entry_state_expected[e] = 3'(ENTRY_CONSUMED);
      else if (4'(position[e]) < released_count) entry_state_expected[e] = 3'(ENTRY_RELEASED);
      else if (4'(position[e]) < allocated_count) entry_state_expected[e] = 3'(ENTRY_ALLOCATED);
      else entry_state_expected[e] = 3'(ENTRY_FREE);
    end
  end

  // lookups in flight, oldest first, each with the row queue position it was issued from
  typedef struct packed {
    logic valid;
    row_pointer_t row;
    entry_t entry;
    beat_slot_t slot;
    beats_t index;
  } lookup_item_t;

  localparam int unsigned PLACES = 8 + CACHE_LATENCY + 1;

  row_pointer_t result_row[8];
  lookup_item_t places[PLACES];
  logic [3:0] results_waiting;
  logic [3:0] places_valid;
  logic [2:0] result_offset[8];

  always_ff @(posedge clk) begin
    if (u_rob.u_lookup.issue_load) lookup_row <= u_rob.u_lookup.row_issue;
    if (cache.result_valid)
      result_row[u_rob.u_lookup.result_write[2:0]] <= cache_stage_row[CACHE_LATENCY-1];
  end

  assign results_waiting = u_rob.u_lookup.result_write - u_rob.u_lookup.result_read;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      logic [2:0] offset;
      offset = 3'(k) - u_rob.u_lookup.result_read[2:0];
      result_offset[k] = offset;
      places[k].valid = 4'(offset) < results_waiting;
      places[k].row = result_row[k];
      {places[k].entry, places[k].slot, places[k].index} = 14'(u_rob.u_lookup.results[k].owner);
    end
    for (int stage = 0; stage < CACHE_LATENCY; stage++) begin
      places[8+stage].valid = cache_stage_valid[CACHE_LATENCY-1-stage];
      places[8+stage].row = cache_stage_row[CACHE_LATENCY-1-stage];
      {places[8+stage].entry, places[8+stage].slot, places[8+stage].index} =
          14'(cache_stage_context[CACHE_LATENCY-1-stage]);
    end
    places[PLACES-1].valid = u_rob.u_lookup.lookup_valid;
    places[PLACES-1].row = lookup_row;
    {places[PLACES-1].entry, places[PLACES-1].slot, places[PLACES-1].index} =
        14'(u_rob.u_lookup.lookup_context);
    places_valid = results_waiting + 4'(u_rob.u_lookup.lookup_valid);
    for (int stage = 0; stage < CACHE_LATENCY; stage++) begin
      places_valid = places_valid + 4'(cache_stage_valid[stage]);
    end
  end

  // row queue of the lookup side
  row_pointer_t row_write;
  row_pointer_t row_issue;
  row_pointer_t row_result;
  row_pointer_t rows_waiting;
  row_pointer_t rows_unissued;
  logic row_live[16];
  logic row_unissued[16];
  beats_t popped;
  beats_t resolved;

  assign row_write = u_rob.u_lookup.row_write;
  assign row_issue = u_rob.u_lookup.row_issue;
  assign row_result = u_rob.u_lookup.row_result;
  assign rows_waiting = row_write - row_result;
  assign rows_unissued = row_write - row_issue;
  assign popped = u_rob.u_lookup.u_mk_rob_lookup_chk.popped;
  assign resolved = u_rob.u_lookup.u_mk_rob_lookup_chk.resolved;

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      logic [3:0] from_result;
      logic [3:0] from_issue;
      from_result = 4'(p) - row_result[3:0];
      from_issue = 4'(p) - row_issue[3:0];
      row_live[p] = 5'(from_result) < rows_waiting;
      row_unissued[p] = 5'(from_issue) < rows_unissued;
    end
  end

  function automatic logic [11:0] successor(row_pointer_t row_position, beats_t index);
    if (index + 7'd1 == u_rob.u_lookup.rows[row_position[3:0]].beats)
      return {row_position + 5'd1, 7'd0};
    return {row_position, index + 7'd1};
  endfunction

  // lookups follow each other beat by beat from the oldest result to the issue position
  logic lookup_bad;

  always_comb begin
    row_pointer_t next_row;
    beats_t next_index;
    lookup_bad = rows_waiting > 5'd16 || row_write - row_issue > rows_waiting ||
        32'(u_rob.u_lookup.in_flight) > 8 || results_waiting > 4'd8 ||
        u_rob.u_lookup.in_flight != places_valid;
    if (rows_waiting == '0 && (popped != '0 || u_rob.u_lookup.run_open)) lookup_bad = 1'b1;
    if (rows_waiting != '0 && popped >= u_rob.u_lookup.rows[row_result[3:0]].beats)
      lookup_bad = 1'b1;
    if (row_issue == row_write ? u_rob.u_lookup.issue_index != '0 :
        u_rob.u_lookup.issue_index >= u_rob.u_lookup.rows[row_issue[3:0]].beats) begin
      lookup_bad = 1'b1;
    end
    if (u_rob.u_lookup.run_open ? u_rob.u_lookup.run_start >= popped || resolved != u_rob.u_lookup.run_start :
        resolved != popped) begin
      lookup_bad = 1'b1;
    end

    for (int p = 0; p < 16; p++) begin
      if (row_live[p] && (u_rob.u_lookup.rows[p].beats == '0 || u_rob.u_lookup.rows[p].beats > 7'(BEAT_SLOTS))) begin
        lookup_bad = 1'b1;
      end
    end

    // in-flight lookups and results, each at its row and beat
    for (int place = 0; place < PLACES; place++) begin
      logic [3:0] row_index;
      row_index = places[place].row[3:0];
      if (places[place].valid &&
          (!row_live[row_index] || places[place].entry != u_rob.u_lookup.rows[row_index].entry ||
           places[place].slot != u_rob.u_lookup.rows[row_index].slot + 4'(places[place].index) ||
           places[place].index >= u_rob.u_lookup.rows[row_index].beats)) begin
        lookup_bad = 1'b1;
      end
    end

    // results follow each other slot by slot from the oldest, which is the next beat to pop
    for (int k = 0; k < 8; k++) begin
      logic [2:0] next_slot;
      next_slot = 3'(k) + 3'd1;
      if (places[k].valid && 4'(result_offset[k]) + 4'd1 < results_waiting &&
          {places[next_slot].row, places[next_slot].index} != successor(
              places[k].row, places[k].index
          )) begin
        lookup_bad = 1'b1;
      end
    end
    if (results_waiting != '0 &&
        {places[u_rob.u_lookup.result_read[2:0]].row, places[u_rob.u_lookup.result_read[2:0]].index} !=
        {row_result, popped}) begin
      lookup_bad = 1'b1;
    end

    // then the cache stages and the lookup register, up to the issue position
    if (results_waiting != '0) begin
      logic [2:0] newest;
      newest = u_rob.u_lookup.result_write[2:0] - 3'd1;
      {next_row, next_index} = successor(places[newest].row, places[newest].index);
    end else begin
      next_row   = row_result;
      next_index = popped;
    end
    for (int place = 8; place < PLACES; place++) begin
      if (places[place].valid) begin
        if (places[place].row != next_row || places[place].index != next_index) lookup_bad = 1'b1;
        {next_row, next_index} = successor(places[place].row, places[place].index);
      end
    end
    if (next_row != row_issue || next_index != u_rob.u_lookup.issue_index) lookup_bad = 1'b1;
  end

  // live rows of the lookup queue: distinct entries, each a whole region still being read
  logic rows_bad;

  always_comb begin
    rows_bad = 1'b0;
    for (int p = 0; p < 16; p++) begin
      entry_t entry;
      entry = u_rob.u_lookup.rows[p].entry;
      if (row_live[p] &&
          (!live[entry] || entry_state_expected[entry] != 3'(ENTRY_ALLOCATED) || u_rob.is_follower[entry] ||
           u_rob.u_lookup.rows[p].slot != region_base[entry] ||
           u_rob.u_lookup.rows[p].beats != u_rob.entry_beats[entry])) begin
        rows_bad = 1'b1;
      end
      for (int q = p + 1; q < 16; q++) begin
        if (row_live[p] && row_live[q] && u_rob.u_lookup.rows[q].entry == entry) rows_bad = 1'b1;
      end
    end
  end

  // the checker's unanswered lookups are the cache stages, oldest first
  logic unanswered_bad;

  always_comb begin
    logic [3:0] count;
    count = '0;
    unanswered_bad = 1'b0;
    for (int stage = CACHE_LATENCY - 1; stage >= 0; stage--) begin
      if (cache_stage_valid[stage]) begin
        logic [2:0] index;
        index = u_rob.u_lookup.u_mk_rob_lookup_chk.pending_read[2:0] + count[2:0];
        if (u_rob.u_lookup.u_mk_rob_lookup_chk.pending_context[index] != cache_stage_context[stage]) begin
          unanswered_bad = 1'b1;
        end
        count = count + 4'd1;
      end
    end
    if (u_rob.u_lookup.u_mk_rob_lookup_chk.pending_count != count) unanswered_bad = 1'b1;
  end

  // reads held by the tracker, by queue and table entry
  logic runs_bad;
  logic bursts_bad;
  logic tracker_bad;

  always_comb begin
    runs_bad = 1'b0;
    for (int index = 0; index < 4; index++) begin
      logic [1:0] position;
      entry_t entry;
      beat_slot_t offset;
      logic [6:0] room;
      logic split;
      position = 2'(index) - u_rob.u_tracker.queue_read;
      entry = u_rob.u_tracker.queue[index].entry;
      offset = u_rob.u_tracker.queue[index].slot - region_base[entry];
      room = 7'd64 - 7'(u_rob.u_tracker.queue[index].beat_address[5:0]);
      split = u_rob.u_tracker.queue[index].beats > room;
      if (3'(position) < u_rob.u_tracker.queue_count &&
          (!live[entry] || entry_state_expected[entry] != 3'(ENTRY_ALLOCATED) || u_rob.is_follower[entry] ||
           u_rob.u_tracker.queue[index].beats == '0 ||
           7'(offset) + u_rob.u_tracker.queue[index].beats > u_rob.entry_beats[entry] ||
           (position == '0 && u_rob.u_tracker.part && !split))) begin
        runs_bad = 1'b1;
      end
    end
  end

  always_comb begin
    bursts_bad = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      for (int index = 0; index < READS_PER_ID; index++) begin
        logic position;
        entry_t entry;
        beat_slot_t offset;
        logic [6:0] length;
        logic [6:0] received;
        position = 1'(index) - u_rob.u_tracker.fifo_read[id];
        entry = u_rob.u_tracker.burst_table[id*READS_PER_ID+index].entry;
        offset = u_rob.u_tracker.burst_table[id*READS_PER_ID+index].slot - region_base[entry];
        length = 7'(u_rob.u_tracker.burst_table[id*READS_PER_ID+index].last) + 7'd1;
        received = position == 1'b0 ? 7'(u_rob.u_tracker.received[id]) : '0;
        if (2'(position) < u_rob.u_tracker.outstanding[id] &&
            (!live[entry] || entry_state_expected[entry] != 3'(ENTRY_ALLOCATED) || u_rob.is_follower[entry] ||
             received >= length || 7'(offset) + length > u_rob.entry_beats[entry])) begin
          bursts_bad = 1'b1;
        end
      end
    end
  end

  assign tracker_bad = runs_bad || bursts_bad;

  // Unwritten beats of every entry, kept by the harness by where they wait: not yet popped from the
  // lookup queue, in the open run, in the tracker queue, in bursts and in the write stage. Each count
  // is checked against the places that hold those beats, so that no proof step follows beats across
  // two of them.
  beats_t lookup_beats[ENTRIES];
  beats_t run_beats[ENTRIES];
  beats_t queue_beats[ENTRIES];
  beats_t burst_beats[ENTRIES];
  logic write_stage_beat[ENTRIES];

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic   popped_here;
      logic   missed_here;
      logic   pushed_here;
      logic   formed_here;
      logic   written_here;
      logic   staged_here;
      beats_t formed_beats;
      popped_here  = u_rob.u_lookup.result_pop && u_rob.u_lookup.result_entry == entry_t'(e);
      missed_here  = popped_here && !u_rob.u_lookup.result_head.hit;
      pushed_here  = u_rob.run_valid && u_rob.run_ready && u_rob.run_entry == entry_t'(e);
      formed_here  = u_rob.u_tracker.ar_load && u_rob.u_tracker.head.entry == entry_t'(e);
      written_here = u_rob.read_write && u_rob.write_entry == entry_t'(e);
      staged_here  = written_here || u_rob.hit_write && u_rob.hit_entry == entry_t'(e);
      formed_beats = formed_here ? u_rob.u_tracker.burst_length : '0;
      if (!rst_n) begin
        lookup_beats[e] <= '0;
        run_beats[e] <= '0;
        queue_beats[e] <= '0;
        burst_beats[e] <= '0;
        write_stage_beat[e] <= 1'b0;
      end else if (u_rob.accept && u_rob.alloc_entry == entry_t'(e)) begin
        lookup_beats[e] <= u_rob.lookup ? u_rob.need_beats : '0;
        run_beats[e] <= '0;
        queue_beats[e] <= u_rob.direct_push ? u_rob.need_beats : '0;
        burst_beats[e] <= '0;
        write_stage_beat[e] <= 1'b0;
      end else begin
        lookup_beats[e] <= lookup_beats[e] - beats_t'(popped_here);
        run_beats[e] <= pushed_here ? '0 : run_beats[e] + beats_t'(missed_here);
        queue_beats[e] <= queue_beats[e] + (pushed_here ? run_beats[e] + beats_t'(missed_here) : '0) -
            formed_beats;
        burst_beats[e] <= burst_beats[e] + formed_beats - beats_t'(written_here);
        write_stage_beat[e] <= staged_here;
      end
    end
  end

  // Every term is a 7-bit difference and the sums are wide enough for all of them, so they never
  // wrap.
  typedef logic [11:0] beat_count_t;

  function automatic beat_count_t lookup_side(entry_t e);
    beat_count_t count;
    count = '0;
    for (int p = 0; p < 16; p++) begin
      if (row_live[p] && u_rob.u_lookup.rows[p].entry == e) begin
        beats_t taken;
        taken = 4'(p) == row_result[3:0] ? popped : '0;
        count = count + beat_count_t'(beats_t'(u_rob.u_lookup.rows[p].beats - taken));
      end
    end
    return count;
  endfunction

  function automatic beat_count_t run_side(entry_t e);
    if (u_rob.u_lookup.run_open && u_rob.u_lookup.rows[row_result[3:0]].entry == e) begin
      return beat_count_t'(beats_t'(popped - u_rob.u_lookup.run_start));
    end
    return '0;
  endfunction

  function automatic beat_count_t queue_side(entry_t e);
    beat_count_t count;
    count = '0;
    for (int index = 0; index < 4; index++) begin
      logic [1:0] position;
      beats_t first;
      position = 2'(index) - u_rob.u_tracker.queue_read;
      first = position == '0 && u_rob.u_tracker.part ? u_rob.u_tracker.first_length : '0;
      if (3'(position) < u_rob.u_tracker.queue_count && u_rob.u_tracker.queue[index].entry == e) begin
        count = count + beat_count_t'(beats_t'(u_rob.u_tracker.queue[index].beats - first));
      end
    end
    return count;
  endfunction

  function automatic beat_count_t burst_side(entry_t e);
    beat_count_t count;
    count = '0;
    for (int id = 0; id < IDS; id++) begin
      for (int index = 0; index < READS_PER_ID; index++) begin
        logic position;
        logic [6:0] length;
        logic [6:0] received;
        position = 1'(index) - u_rob.u_tracker.fifo_read[id];
        length   = 7'(u_rob.u_tracker.burst_table[id*READS_PER_ID+index].last) + 7'd1;
        received = position == 1'b0 ? 7'(u_rob.u_tracker.received[id]) : '0;
        if (2'(position) < u_rob.u_tracker.outstanding[id] &&
            u_rob.u_tracker.burst_table[id*READS_PER_ID+index].entry == e) begin
          count = count + beat_count_t'(beats_t'(length - received));
        end
      end
    end
    return count;
  endfunction

  function automatic logic write_stage_side(entry_t e);
    return u_rob.buffer_write && u_rob.buffer_write_entry == e;
  endfunction

  // the five counts add up to the entry's remaining beats, without wrapping
  function automatic logic [5:0] counts_wrong(entry_t e);
    return {
      9'(u_rob.remaining[e]) != 9'(lookup_beats[e]) + 9'(run_beats[e]) + 9'(queue_beats[e]) +
          9'(burst_beats[e]) + 9'(write_stage_beat[e]),
      write_stage_beat[e] != write_stage_side(e),
      beat_count_t'(burst_beats[e]) != burst_side(e),
      beat_count_t'(queue_beats[e]) != queue_side(e),
      beat_count_t'(run_beats[e]) != run_side(e),
      beat_count_t'(lookup_beats[e]) != lookup_side(e)
    };
  endfunction

  logic remaining_bad;
  logic [5:0] remaining_entry_bad;

  // totals and lookup sides of every entry, which the rows group needs
  always_comb begin
    remaining_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic [5:0] wrong;
      wrong = counts_wrong(entry_t'(e));
      if (wrong[5] || wrong[0]) remaining_bad = 1'b1;
    end
    remaining_entry_bad = counts_wrong(chosen_entry);
  end

  // every unwritten owned beat slot is pending in exactly one place
  localparam int unsigned LOOKUP_HOLDERS = 16 + PLACES;
  localparam int unsigned READ_HOLDERS = 1 + 4 + IDS * READS_PER_ID;

  function automatic logic [LOOKUP_HOLDERS-1:0] lookup_holders(beat_slot_t s);
    logic [LOOKUP_HOLDERS-1:0] holders;
    holders = '0;

    // rows not yet fully looked up
    for (int p = 0; p < 16; p++) begin
      beats_t first;
      beat_slot_t offset;
      first = 5'(p) == {1'b0, row_issue[3:0]} ? u_rob.u_lookup.issue_index : '0;
      offset = s - (u_rob.u_lookup.rows[p].slot + 4'(first));
      holders[p] = row_unissued[p] && 7'(offset) < u_rob.u_lookup.rows[p].beats - first;
    end
    for (int place = 0; place < PLACES; place++) begin
      holders[16+place] = places[place].valid && places[place].slot == s;
    end
    return holders;
  endfunction

  function automatic logic [READ_HOLDERS-1:0] read_holders(beat_slot_t s);
    logic [READ_HOLDERS-1:0] holders;
    holders = '0;

    // missed beats of the open run
    begin
      beat_slot_t offset;
      offset = s - (u_rob.u_lookup.rows[row_result[3:0]].slot + 4'(u_rob.u_lookup.run_start));
      holders[0] = u_rob.u_lookup.run_open && 7'(offset) < popped - u_rob.u_lookup.run_start;
    end

    // runs waiting for their bursts, by queue entry
    for (int index = 0; index < 4; index++) begin
      logic [1:0] position;
      logic [6:0] room;
      logic split;
      beats_t first;
      beat_slot_t offset;
      position = 2'(index) - u_rob.u_tracker.queue_read;
      room = 7'd64 - 7'(u_rob.u_tracker.queue[index].beat_address[5:0]);
      split = u_rob.u_tracker.queue[index].beats > room;
      first = position == '0 && u_rob.u_tracker.part ? (split ? room : u_rob.u_tracker.queue[index].beats) : '0;
      offset = s - (u_rob.u_tracker.queue[index].slot + 4'(first));
      holders[1+index] = 3'(position) < u_rob.u_tracker.queue_count &&
          7'(offset) < u_rob.u_tracker.queue[index].beats - first;
    end

    // bursts in the id fifos, by table entry, the oldest of each id partly received
    for (int id = 0; id < IDS; id++) begin
      for (int index = 0; index < READS_PER_ID; index++) begin
        logic position;
        logic [6:0] length;
        logic [6:0] received;
        beat_slot_t offset;
        position = 1'(index) - u_rob.u_tracker.fifo_read[id];
        length = 7'(u_rob.u_tracker.burst_table[id*READS_PER_ID+index].last) + 7'd1;
        received = position == 1'b0 ? 7'(u_rob.u_tracker.received[id]) : '0;
        offset = s - (u_rob.u_tracker.burst_table[id*READS_PER_ID+index].slot + 4'(received));
        holders[5+id*READS_PER_ID+index] = 2'(position) < u_rob.u_tracker.outstanding[id] &&
            7'(offset) < length - received;
      end
    end
    return holders;
  endfunction

  // at most one holder, as a chain of gates rather than a count
  function automatic logic several(logic [LOOKUP_HOLDERS-1:0] holders);
    logic seen;
    logic twice;
    seen  = 1'b0;
    twice = 1'b0;
    for (int k = 0; k < LOOKUP_HOLDERS; k++) begin
      twice = twice || seen && holders[k];
      seen  = seen || holders[k];
    end
    return twice;
  endfunction

  // beat taken from a burst or a hit and not yet written
  function automatic logic write_stage_holds(beat_slot_t s);
    return u_rob.buffer_write && u_rob.buffer_write_slot == s;
  endfunction

  // The slot property is split in five, so that each proof step follows one side of the port or
  // one direction. The write stage is a side of its own.
  function automatic logic [4:0] pending_wrong(beat_slot_t s);
    logic [LOOKUP_HOLDERS-1:0] looked_up;
    logic [READ_HOLDERS-1:0] read;
    logic staged;
    logic waiting;
    looked_up = lookup_holders(s);
    read = read_holders(s);
    staged = write_stage_holds(s);
    waiting = u_rob.u_mk_rob_chk.slot_owned[s] && !u_rob.u_mk_rob_chk.slot_written[s];
    return {
      !waiting && (looked_up != '0 || read != '0 || staged),
      waiting && looked_up == '0 && read == '0 && !staged,
      looked_up != '0 && read != '0 || staged && (looked_up != '0 || read != '0),
      several(LOOKUP_HOLDERS'(read)),
      several(looked_up)
    };
  endfunction

  logic pending_bad;
  logic [4:0] pending_slot_bad;

  always_comb begin
    pending_bad = 1'b0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (pending_wrong(4'(s)) != '0) pending_bad = 1'b1;
    end
    pending_slot_bad = pending_wrong(chosen_slot);
  end

  // Holder of the chosen slot, moved by the harness along the read of the slot. With it, "held by
  // exactly one place" is an equality per place, so the proof step needs no count over places.
  typedef logic [5:0] holder_t;

  localparam holder_t HOLDER_NONE = 6'd0;
  localparam holder_t HOLDER_LOOKUP = 6'd1;
  localparam holder_t HOLDER_READ = 6'd32;
  localparam holder_t HOLDER_WRITE_STAGE = 6'd48;
  localparam int unsigned LOOKUP_REGISTER = 16 + PLACES - 1;
  localparam int unsigned FIRST_STAGE = 16 + 8 + CACHE_LATENCY - 1;
  localparam int unsigned LAST_STAGE = 16 + 8;
  localparam int unsigned READ_QUEUE = 1;
  localparam int unsigned READ_BURST = 5;

  function automatic holder_t lookup_holder(int unsigned index);
    return HOLDER_LOOKUP + 6'(index);
  endfunction

  function automatic holder_t read_holder(int unsigned index);
    return HOLDER_READ + 6'(index);
  endfunction

  function automatic holder_t holder_after(beat_slot_t s, holder_t holder);
    holder_t next;
    holder_t issue_row;
    holder_t oldest_result;
    holder_t queue_head;
    holder_t queue_tail;
    holder_t burst_head;
    holder_t burst_tail;
    beat_slot_t alloc_offset;
    beat_slot_t burst_offset;
    logic beat_id;
    logic chosen_id;
    beat_id = u_rob.u_tracker.beat_id;
    chosen_id = u_rob.u_tracker.chosen_id;
    issue_row = lookup_holder(32'(row_issue[3:0]));
    oldest_result = lookup_holder(16 + 32'(u_rob.u_lookup.result_read[2:0]));
    queue_head = read_holder(READ_QUEUE + 32'(u_rob.u_tracker.queue_read));
    queue_tail = read_holder(READ_QUEUE + 32'(u_rob.u_tracker.queue_write));
    burst_head = read_holder(READ_BURST + {beat_id, u_rob.u_tracker.fifo_read[beat_id]});
    burst_tail = read_holder(READ_BURST + {chosen_id, u_rob.u_tracker.fifo_write[chosen_id]});
    alloc_offset = s - beat_alloc;
    burst_offset = s - u_rob.u_tracker.head.slot;
    next = holder;

    // lookup issue, cache stages and results
    if (holder == issue_row && u_rob.u_lookup.issue_load &&
        s == u_rob.u_lookup.issue_slot + 4'(u_rob.u_lookup.issue_index)) begin
      next = lookup_holder(LOOKUP_REGISTER);
    end
    if (holder == lookup_holder(LOOKUP_REGISTER) && cache.lookup_valid && cache.lookup_ready) begin
      next = lookup_holder(FIRST_STAGE);
    end
    if (holder > lookup_holder(LAST_STAGE) && holder <= lookup_holder(FIRST_STAGE)) begin
      next = holder - 6'd1;
    end
    if (holder == lookup_holder(LAST_STAGE)) begin
      next = lookup_holder(16 + 32'(u_rob.u_lookup.result_write[2:0]));
    end
    if (holder == oldest_result && u_rob.u_lookup.result_pop) begin
      if (u_rob.u_lookup.result_head.hit) next = HOLDER_WRITE_STAGE;
      else if (u_rob.run_valid && u_rob.run_ready) next = queue_tail;
      else next = read_holder(0);
    end

    // runs, queue, bursts and r beats
    if (holder == read_holder(0) && u_rob.run_valid && u_rob.run_ready) next = queue_tail;
    if (holder == queue_head && u_rob.u_tracker.ar_load &&
        (u_rob.u_tracker.queue_pop || 7'(burst_offset) < u_rob.u_tracker.first_length)) begin
      next = burst_tail;
    end
    if (holder == burst_head && u_rob.u_tracker.r_pop && s == u_rob.u_tracker.beat_slot) begin
      next = HOLDER_WRITE_STAGE;
    end

    // the stage writes its beat in the next cycle
    if (holder == HOLDER_WRITE_STAGE) next = HOLDER_NONE;

    // new rows
    if (u_rob.accept && 7'(alloc_offset) < u_rob.own_beats) begin
      if (u_rob.lookup) next = lookup_holder(32'(row_write[3:0]));
      else if (u_rob.direct_push) next = queue_tail;
    end
    return next;
  endfunction

  holder_t holder;
  logic [3:0] holder_slot_bad;

  always_ff @(posedge clk) holder <= rst_n ? holder_after(chosen_slot, holder) : HOLDER_NONE;

  always_comb begin
    logic [LOOKUP_HOLDERS-1:0] lookup_expected;
    logic [READ_HOLDERS-1:0] read_expected;
    logic waiting;
    for (int k = 0; k < LOOKUP_HOLDERS; k++) lookup_expected[k] = holder == lookup_holder(k);
    for (int k = 0; k < READ_HOLDERS; k++) read_expected[k] = holder == read_holder(k);
    waiting = u_rob.u_mk_rob_chk.slot_owned[chosen_slot] && !u_rob.u_mk_rob_chk.slot_written[chosen_slot];
    holder_slot_bad = {
      write_stage_holds(chosen_slot) != (holder == HOLDER_WRITE_STAGE),
      waiting != (holder != HOLDER_NONE),
      read_holders(chosen_slot) != read_expected,
      lookup_holders(chosen_slot) != lookup_expected
    };
  end

  // reservations and fills
  function automatic logic reservation_wrong(beat_slot_t s);
    logic looked_up;
    logic staged;
    logic shadow_differs;
    looked_up = lookup_holders(s) != '0;
    staged = write_stage_holds(s);
    shadow_differs = u_rob.u_tracker.u_reservations.memory[s] !=
        {u_rob.u_tracker.u_mk_rob_tracker_chk.slot_line[s], u_rob.u_tracker.u_mk_rob_tracker_chk.slot_way[s]};
    if (u_rob.u_tracker.reserved[s] != u_rob.u_tracker.u_mk_rob_tracker_chk.slot_reserved[s]) begin
      return 1'b1;
    end
    return u_rob.u_tracker.reserved[s] && (!u_rob.u_mk_rob_chk.slot_owned[s] ||
        u_rob.u_mk_rob_chk.slot_written[s] || looked_up || staged || shadow_differs);
  endfunction

  logic fill_bad;
  logic reserve_bad;
  logic reserve_slot_bad;

  always_comb begin
    fill_bad = u_rob.u_tracker.fill_pending != u_rob.u_tracker.u_mk_rob_tracker_chk.fill_expected ||
        u_rob.u_tracker.fill_count > 3'd4 ||
        u_rob.u_tracker.fill_write - u_rob.u_tracker.fill_read != u_rob.u_tracker.fill_count[1:0] ||
        u_rob.u_tracker.fill_count + 3'(u_rob.u_tracker.fill_pending) > 3'd4;
    if (u_rob.u_tracker.fill_pending) begin
      beat_slot_t slot;
      logic staged;
      slot   = u_rob.u_tracker.u_mk_rob_tracker_chk.fill_slot;
      staged = write_stage_holds(slot);
      if (!u_rob.u_mk_rob_chk.slot_owned[slot] || !staged ||
          u_rob.u_tracker.reserve_read_data !=
          {u_rob.u_tracker.u_mk_rob_tracker_chk.slot_line[slot],
           u_rob.u_tracker.u_mk_rob_tracker_chk.slot_way[slot]}) begin
        fill_bad = 1'b1;
      end
    end
    reserve_bad = fill_bad;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (reservation_wrong(4'(s))) reserve_bad = 1'b1;
    end
    reserve_slot_bad = reservation_wrong(chosen_slot);
  end

  // the write stage holds an unwritten slot of its allocated entry
  logic write_stage_bad;

  always_comb begin
    beat_slot_t slot;
    entry_t entry;
    slot = u_rob.buffer_write_slot;
    entry = u_rob.buffer_write_entry;
    write_stage_bad = u_rob.buffer_write &&
        (!u_rob.u_mk_rob_chk.slot_owned[slot] || u_rob.u_mk_rob_chk.slot_owner[slot] != entry ||
         u_rob.u_mk_rob_chk.slot_written[slot] || entry_state_expected[entry] != 3'(ENTRY_ALLOCATED));
  end

  // entries, followers, orders and slot ownership against the pointers
  logic entries_bad;
  logic states_bad;
  logic counts_bad;
  logic chain_bad;
  logic follower_bad;
  logic bounds_bad;
  logic orders_bad;
  logic slots_bad;
  logic written_bad;
  logic pipeline_bad;
  logic ids_bad;
  logic queue_bad;
  logic [1:0] lasts;

  always_comb begin
    states_bad = 1'b0;
    counts_bad = 1'b0;
    bounds_bad = 1'b0;
    entries_bad = allocated_count > 4'(ENTRIES) ||
        release_pointer - free_pointer > allocated_count ||
        (mid_row && release_pointer - free_pointer >= allocated_count) ||
        consumed_count > release_pointer - free_pointer;
    for (int e = 0; e < ENTRIES; e++) begin
      if (3'(u_rob.u_mk_rob_chk.entry_state[e]) != entry_state_expected[e]) states_bad = 1'b1;
      if (entry_state_expected[e] == 3'(ENTRY_ALLOCATED)) begin
        if (u_rob.remaining[e] != u_rob.u_mk_rob_chk.remaining[e] ||
            u_rob.u_mk_rob_chk.remaining[e] > own_beats[e]) begin
          counts_bad = 1'b1;
        end
      end else begin
        if (u_rob.remaining[e] != '0) counts_bad = 1'b1;
        if (entry_state_expected[e] != 3'(ENTRY_FREE) && u_rob.u_mk_rob_chk.remaining[e] != '0) begin
          counts_bad = 1'b1;
        end
      end
      if (live[e] && (u_rob.entry_beats[e] > 7'(BEAT_SLOTS) ||
          u_rob.reads[e] != (!u_rob.is_follower[e] && u_rob.entry_beats[e] != '0))) begin
        bounds_bad = 1'b1;
      end
    end
    if (mid_row && u_rob.release_index >= u_rob.entry_beats[release_pointer[2:0]])
      entries_bad = 1'b1;
    if (beats_free > 5'(BEAT_SLOTS)) bounds_bad = 1'b1;

    // own regions follow each other from the free space up to beat_alloc, followers own none
    chain_bad = allocated_count == '0 && beats_free != 5'(BEAT_SLOTS);
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t next;
      next = entry_t'(e) + 3'd1;
      if (live[e] && (chain_end[e] > 5'(BEAT_SLOTS) - beats_free || 7'(chain_end[e]) < own_beats[e]))
        chain_bad = 1'b1;
      if (live[e] && position[e] == '0 && 7'(chain_end[e]) != own_beats[e]) chain_bad = 1'b1;
      if (live[e] && youngest[e] && chain_end[e] != 5'(BEAT_SLOTS) - beats_free) chain_bad = 1'b1;
      if (live[e] && !youngest[e] && 7'(chain_end[next]) != 7'(chain_end[e]) + own_beats[next])
        chain_bad = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      beat_slot_t base;
      base = beat_alloc + beats_free[3:0] + chain_end[e][3:0] - own_beats[e][3:0];
      if (live[e] && !u_rob.is_follower[e] && (region_base[e] != base || u_rob.entry_base[e] != base)) begin
        chain_bad = 1'b1;
      end
    end

    // a follower shares its leader's region until it is consumed, and the leader knows its
    // youngest follower
    follower_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t leader;
      entry_t last_follower;
      leader = u_rob.leader_of[e];
      last_follower = u_rob.youngest[e];
      if (live[e] && (u_rob.is_follower[e] != u_rob.u_mk_rob_chk.follows[e])) follower_bad = 1'b1;
      if (live[e] && u_rob.is_follower[e]) begin
        if (u_rob.u_mk_rob_chk.leader_of[e] != leader) begin
          follower_bad = 1'b1;
        end
        if (entry_state_expected[e] != 3'(ENTRY_CONSUMED) && (!live[leader] || position[leader] >= position[e])) begin
          follower_bad = 1'b1;
        end
        if (live[leader] && position[leader] < position[e] &&
            (u_rob.is_follower[leader] || !u_rob.has_follower[leader] || !u_rob.reads[leader] ||
             position[u_rob.youngest[leader]] < position[e] ||
             u_rob.entry_base[e] != u_rob.entry_base[leader] ||
             u_rob.entry_beats[e] != u_rob.entry_beats[leader] || region_base[e] != region_base[leader])) begin
          follower_bad = 1'b1;
        end
      end
      if (live[e] && u_rob.has_follower[e] &&
          (!live[last_follower] || position[last_follower] <= position[e] ||
           !u_rob.is_follower[last_follower] || u_rob.leader_of[last_follower] != 3'(e))) begin
        follower_bad = 1'b1;
      end
    end

    orders_bad = u_rob.u_mk_rob_chk.alloc_order_write != alloc_pointer ||
        u_rob.u_mk_rob_chk.alloc_order_read != release_pointer + pointer_t'(mid_row) ||
        u_rob.u_mk_rob_chk.release_order_write != release_pointer + pointer_t'(mid_row) ||
        u_rob.u_mk_rob_chk.release_order_read != consume_pointer;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_state_expected[e] == 3'(ENTRY_ALLOCATED) && u_rob.u_mk_rob_chk.alloc_order[e] != 3'(e)) begin
        orders_bad = 1'b1;
      end
      if (entry_state_expected[e] == 3'(ENTRY_RELEASED) && u_rob.u_mk_rob_chk.release_order[e] != 3'(e)) begin
        orders_bad = 1'b1;
      end
    end

    slots_bad   = 1'b0;
    written_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic [4:0] unwritten;
      unwritten = '0;
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (u_rob.u_mk_rob_chk.slot_owned[s] && u_rob.u_mk_rob_chk.slot_owner[s] == 3'(e) &&
            !u_rob.u_mk_rob_chk.slot_written[s]) begin
          unwritten = unwritten + 5'd1;
        end
      end
      if (live[e] && 7'(unwritten) != u_rob.u_mk_rob_chk.remaining[e]) written_bad = 1'b1;
    end
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      beat_slot_t owner_offset;
      beat_slot_t free_offset;
      entry_t owner;
      owner = u_rob.u_mk_rob_chk.slot_owner[s];
      owner_offset = 4'(s) - region_base[owner];
      free_offset = 4'(s) - beat_alloc;
      if (u_rob.u_mk_rob_chk.slot_owned[s] != (5'(free_offset) >= beats_free)) slots_bad = 1'b1;
      if (u_rob.u_mk_rob_chk.slot_owned[s] &&
          (!live[owner] || u_rob.is_follower[owner] || 7'(owner_offset) >= u_rob.entry_beats[owner])) begin
        slots_bad = 1'b1;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        beat_slot_t region_offset;
        region_offset = 4'(s) - region_base[e];
        if (live[e] && !u_rob.is_follower[e] && 7'(region_offset) < u_rob.entry_beats[e] &&
            (!u_rob.u_mk_rob_chk.slot_owned[s] || owner != 3'(e))) begin
          slots_bad = 1'b1;
        end
      end
    end

    lasts = 2'(u_rob.stage_valid && u_rob.stage_last) +
        2'(u_rob.output_count != '0 && u_rob.output_last[u_rob.output_read]) +
        2'(u_rob.output_count == 2'd2 && u_rob.output_last[!u_rob.output_read]);
    pipeline_bad = 4'(lasts) != release_pointer - consume_pointer || u_rob.output_count > 2'd2 ||
        2'(u_rob.stage_valid) + u_rob.output_count > 2'd2 ||
        (u_rob.output_write ^ u_rob.output_read) != u_rob.output_count[0];
  end

  // ids, against the tracker fifos and the read environment
  always_comb begin
    ids_bad = u_rob.u_tracker.queue_count > 3'd4 ||
        u_rob.u_tracker.queue_write - u_rob.u_tracker.queue_read != u_rob.u_tracker.queue_count[1:0] ||
        (u_rob.u_tracker.part && u_rob.u_tracker.queue_count == '0);
    if (u_rob.u_tracker.ar_valid) begin
      logic id;
      id = axi.arid[0];
      if (axi.arid > 4'(IDS - 1) || u_rob.u_tracker.outstanding[id] == '0 ||
          axi.arlen != 8'(u_rob.u_tracker.burst_table[{id, !u_rob.u_tracker.fifo_write[id]}].last)) begin
        ids_bad = 1'b1;
      end
    end
    if (u_rob.u_tracker.r_count > 2'd2 ||
        (u_rob.u_tracker.r_write ^ u_rob.u_tracker.r_read) != u_rob.u_tracker.r_count[0] ||
        u_rob.u_tracker.r_count != u_rob.u_tracker.u_mk_rob_tracker_chk.last_count ||
        u_rob.u_tracker.r_read != u_rob.u_tracker.u_mk_rob_tracker_chk.last_read ||
        u_rob.u_tracker.r_write != u_rob.u_tracker.u_mk_rob_tracker_chk.last_write) begin
      ids_bad = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < u_rob.u_tracker.r_count &&
          u_rob.u_tracker.r_id[u_rob.u_tracker.r_read ^ 1'(k)] > 4'(IDS - 1)) begin
        ids_bad = 1'b1;
      end
    end
    if (u_rob.u_tracker.part && !u_rob.u_tracker.split) ids_bad = 1'b1;
    queue_bad = 1'b0;
    for (int position = 0; position < 4; position++) begin
      logic [1:0] index;
      index = u_rob.u_tracker.queue_read + 2'(position);
      if (3'(position) < u_rob.u_tracker.queue_count &&
          (u_rob.u_tracker.queue[index].beats == '0 ||
           u_rob.u_tracker.queue[index].beats > 7'(BEAT_SLOTS))) begin
        queue_bad = 1'b1;
      end
    end
    for (int id = 0; id < IDS; id++) begin
      logic ar_pending;
      logic [1:0] beats_here;
      logic [1:0] lasts_here;
      logic [7:0] after_last;
      logic [7:0] placed_expected;
      ar_pending = u_rob.u_tracker.ar_valid && axi.arid == 4'(id);
      beats_here = '0;
      lasts_here = '0;
      after_last = '0;
      for (int k = 0; k < 2; k++) begin
        logic here;
        logic last;
        here = 2'(k) < u_rob.u_tracker.r_count &&
            u_rob.u_tracker.r_id[u_rob.u_tracker.r_read ^ 1'(k)] == 4'(id);
        last = u_rob.u_tracker.u_mk_rob_tracker_chk.lasts[u_rob.u_tracker.r_read^1'(k)];
        if (here) begin
          beats_here = beats_here + 2'd1;
          after_last = last ? '0 : after_last + 8'd1;
          if (last) lasts_here = lasts_here + 2'd1;
        end
      end
      placed_expected = lasts_here != '0 ? after_last :
          8'(u_rob.u_tracker.received[id]) + 8'(beats_here);
      if (after_last != '0 && burst_count[id] == '0) ids_bad = 1'b1;

      // beats waiting in the r fifo continue the bursts of their id in order
      begin
        logic [5:0] position;
        logic index;
        logic [1:0] used;
        position = u_rob.u_tracker.received[id];
        index = u_rob.u_tracker.fifo_read[id];
        used = '0;
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < u_rob.u_tracker.r_count &&
              u_rob.u_tracker.r_id[u_rob.u_tracker.r_read ^ 1'(k)] == 4'(id)) begin
            logic expected_last;
            expected_last = position == u_rob.u_tracker.burst_table[{1'(id), index}].last;
            if (used + 2'(ar_pending) >= u_rob.u_tracker.outstanding[id] ||
                u_rob.u_tracker.u_mk_rob_tracker_chk.lasts[u_rob.u_tracker.r_read ^ 1'(k)] !=
                expected_last) begin
              ids_bad = 1'b1;
            end
            if (expected_last) begin
              position = '0;
              index = !index;
              used = used + 2'd1;
            end else begin
              position = position + 6'd1;
            end
          end
        end
      end
      if (u_rob.u_tracker.outstanding[id] > 2'(READS_PER_ID) ||
          u_rob.u_tracker.u_mk_rob_tracker_chk.pushed[id] != 3'(u_rob.u_tracker.outstanding[id]) ||
          u_rob.u_tracker.u_mk_rob_tracker_chk.issued[id] != 3'(burst_count[id]) ||
          3'(burst_count[id]) + 3'(ar_pending) + 3'(lasts_here) != 3'(u_rob.u_tracker.outstanding[id]) ||
          burst_read[id] != (u_rob.u_tracker.fifo_read[id] ^ lasts_here[0]) ||
          burst_write[id] != (u_rob.u_tracker.fifo_write[id] ^ ar_pending) ||
          (beats_here != '0 && 2'(ar_pending) + 2'(1) > u_rob.u_tracker.outstanding[id]) ||
          (u_rob.u_tracker.outstanding[id] == '0 && u_rob.u_tracker.received[id] != '0) ||
          (u_rob.u_tracker.outstanding[id] != '0 && u_rob.u_tracker.received[id] >
           u_rob.u_tracker.burst_table[{1'(id), u_rob.u_tracker.fifo_read[id]}].last) ||
          (burst_count[id] != '0 && beats_received[id] > burst_length[id][burst_read[id]]) ||
          beats_received[id] != placed_expected) begin
        ids_bad = 1'b1;
      end
      for (int position = 0; position < READS_PER_ID; position++) begin
        logic index;
        index = burst_read[id] + 1'(position);
        if (2'(position) < burst_count[id] &&
            burst_length[id][index] != 8'(u_rob.u_tracker.burst_table[{1'(id), index}].last)) begin
          ids_bad = 1'b1;
        end
      end
    end
  end

  // reachability of the interesting cases, so the environment is not vacuous
  always_comb begin
    if (rst_n) begin
      full_buffer : cover (allocated_count == 4'(ENTRIES));
      second_burst_done :
      cover (u_rob.u_tracker.r_pop && u_rob.u_tracker.beat_last &&
          u_rob.u_tracker.beat_burst.slot != region_base[u_rob.u_tracker.beat_burst.entry]);
      both_ids_busy : cover (u_rob.u_tracker.outstanding == {IDS{2'(READS_PER_ID)}});
      row_consumed : cover (u_rob.output_pop && u_rob.beat.last && consume_pointer == 4'd2);
      follower_consumed :
      cover (u_rob.output_pop && u_rob.beat.last && u_rob.u_mk_rob_chk.follows[u_rob.u_mk_rob_chk.consumed_entry]);
      leader_freed_after_follower :
      cover (u_rob.free_enable && u_rob.has_follower[u_rob.free_entry]);
      hit_after_miss_run :
      cover (u_rob.hit_valid && u_rob.hit_ready && u_rob.run_valid && u_rob.run_ready);
      fill_taken : cover (cache.fill_valid && cache.fill_ready);
      reservation_made : cover (u_rob.reserve_valid);
      row_all_hit : cover (u_rob.row_hit && u_rob.u_lookup.row.beats == 7'd2);
    end
  end

  // full buffer of reads, beats back out of order, then a beat slot taken again
  logic full_of_reads;
  logic every_entry_reads;
  logic older_unwritten;
  logic returned_out_of_order;
  logic [BEAT_SLOTS-1:0] slot_used;

  always_comb begin
    every_entry_reads = allocated_count == 4'(ENTRIES);
    older_unwritten   = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!u_rob.reads[e]) every_entry_reads = 1'b0;
      if (live[e] && position[e] < position[u_rob.write_entry] && u_rob.remaining[e] != '0)
        older_unwritten = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_of_reads <= 1'b0;
      returned_out_of_order <= 1'b0;
      slot_used <= '0;
    end else begin
      if (every_entry_reads) full_of_reads <= 1'b1;
      if (u_rob.read_write && older_unwritten) returned_out_of_order <= 1'b1;
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (u_rob.u_mk_rob_chk.slot_owned[s]) slot_used[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      slot_reused_after_full :
      cover (full_of_reads && returned_out_of_order && u_rob.accept &&
          (u_rob.u_mk_rob_chk.allocated_slots & slot_used) != '0);
    end
  end

  // Invariants of the cycle before, assumed by group. A group proved with invariants of the cycle
  // before, and only the lower groups of the same cycle, is sound by induction on time. Each task
  // removes the assumptions it does not need, to keep its query small.
  logic [ 8:0] lookup_held;
  logic [ 8:0] order_held;
  logic [ 5:0] ids_held;
  logic [ 2:0] regions_held;
  logic [10:0] rest_held;
  logic [ 4:0] bookkeeping_held;
  logic [ 1:0] pending_held;
  logic [ 6:0] slot_held;
  logic [ 8:0] lookup_before;
  logic [ 8:0] order_before;
  logic [ 5:0] ids_before;
  logic [ 2:0] regions_before;
  logic [10:0] rest_before;
  logic [ 4:0] bookkeeping_before;
  logic [ 1:0] pending_before;
  logic [ 6:0] slot_before;

  assign lookup_held = ~{
    lookup_bad, unanswered_bad,
    u_rob.u_lookup.u_mk_rob_lookup_chk.result_unexpected,
    u_rob.u_lookup.u_mk_rob_lookup_chk.result_out_of_sequence,
    u_rob.u_lookup.u_mk_rob_lookup_chk.run_misplaced,
    u_rob.u_lookup.u_mk_rob_lookup_chk.hit_after_unpushed_miss,
    u_rob.u_lookup.u_mk_rob_lookup_chk.row_left_unresolved,
    u_rob.u_lookup.u_mk_rob_lookup_chk.reservation_misplaced,
    u_rob.u_lookup.u_mk_rob_lookup_chk.flight_mismatch
  };
  assign order_held = ~{
    entries_bad, states_bad, orders_bad, pipeline_bad,
    u_rob.u_mk_rob_chk.allocated_twice, u_rob.u_mk_rob_chk.released_twice,
    u_rob.u_mk_rob_chk.released_out_of_order, u_rob.u_mk_rob_chk.consumed_unreleased,
    u_rob.u_mk_rob_chk.freed_unconsumed
  };
  assign ids_held = ~{
    ids_bad, queue_bad,
    u_rob.u_tracker.u_mk_rob_tracker_chk.count_mismatch, u_rob.u_tracker.u_mk_rob_tracker_chk.count_over,
    u_rob.u_tracker.u_mk_rob_tracker_chk.pointer_mismatch,
    u_rob.u_tracker.u_mk_rob_tracker_chk.beat_without_burst
  };
  assign regions_held = ~{chain_bad, follower_bad, bounds_bad};
  assign rest_held = ~{
    u_rob.u_mk_rob_chk.double_allocation, u_rob.u_mk_rob_chk.write_unowned,
    u_rob.u_mk_rob_chk.write_complete, u_rob.u_mk_rob_chk.released_incomplete,
    u_rob.u_mk_rob_chk.read_unowned, u_rob.u_mk_rob_chk.write_repeated,
    u_rob.u_mk_rob_chk.read_unwritten,
    u_rob.u_tracker.u_mk_rob_tracker_chk.reserved_twice, u_rob.u_tracker.u_mk_rob_tracker_chk.fill_unreserved,
    u_rob.u_tracker.u_mk_rob_tracker_chk.fill_missing, u_rob.u_tracker.u_mk_rob_tracker_chk.fill_mismatch
  };

  assign bookkeeping_held = ~{counts_bad, slots_bad, written_bad, tracker_bad, rows_bad};
  assign pending_held = ~{pending_bad, reserve_bad};
  assign slot_held = ~{pending_slot_bad, reserve_slot_bad, fill_bad};

  logic [3:0] holder_held;
  logic [5:0] entry_held;
  logic remaining_held;
  logic write_stage_held;
  logic [3:0] holder_before;
  logic [5:0] entry_before;
  logic remaining_before;
  logic write_stage_before;

  assign holder_held = ~holder_slot_bad;
  assign entry_held = ~remaining_entry_bad;
  assign remaining_held = !remaining_bad;
  assign write_stage_held = !write_stage_bad;

  always_ff @(posedge clk) begin
    lookup_before <= rst_n ? lookup_held : '1;
    order_before <= rst_n ? order_held : '1;
    ids_before <= rst_n ? ids_held : '1;
    regions_before <= rst_n ? regions_held : '1;
    rest_before <= rst_n ? rest_held : '1;
    pending_before <= rst_n ? pending_held : '1;
    bookkeeping_before <= rst_n ? bookkeeping_held : '1;
    slot_before <= rst_n ? slot_held : '1;
    holder_before <= rst_n ? holder_held : '1;
    entry_before <= rst_n ? entry_held : '1;
    remaining_before <= rst_n ? remaining_held : '1;
    write_stage_before <= rst_n ? write_stage_held : '1;
  end

  always_comb begin
    if (!initial_cycle) begin
      lookup_held_before : assume (&lookup_before);
      order_held_before : assume (&order_before);
      ids_held_before : assume (&ids_before);
      regions_held_before : assume (&regions_before);
      rest_held_before : assume (&rest_before);
      pending_held_before : assume (&pending_before);
      counts_held_before : assume (bookkeeping_before[4]);
      slots_held_before : assume (bookkeeping_before[3]);
      written_held_before : assume (bookkeeping_before[2]);
      tracker_held_before : assume (bookkeeping_before[1]);
      rows_held_before : assume (bookkeeping_before[0]);
      slot_held_before : assume (&slot_before);
      holder_held_before : assume (&holder_before);
      entry_lookup_held_before : assume (entry_before[0]);
      entry_run_held_before : assume (entry_before[1]);
      entry_queue_held_before : assume (entry_before[2]);
      entry_bursts_held_before : assume (entry_before[3]);
      entry_write_stage_held_before : assume (entry_before[4]);
      entry_total_held_before : assume (entry_before[5]);
      remaining_held_before : assume (remaining_before);
      write_stage_held_before : assume (write_stage_before);
    end
  end

  always_comb begin
    if (rst_n) begin
      entries_consistent : assert (!entries_bad);
      states_consistent : assert (!states_bad);
      counts_consistent : assert (!counts_bad);
      regions_chained : assert (!chain_bad);
      followers_consistent : assert (!follower_bad);
      beats_bounded : assert (!bounds_bad);
      orders_consistent : assert (!orders_bad);
      slots_consistent : assert (!slots_bad);
      written_consistent : assert (!written_bad);
      pipeline_consistent : assert (!pipeline_bad);
      runs_inside_regions : assert (!runs_bad);
      bursts_inside_regions : assert (!bursts_bad);
      lookups_consistent : assert (!lookup_bad);
      rows_consistent : assert (!rows_bad);
      unanswered_consistent : assert (!unanswered_bad);
      beats_pending_once : assert (!pending_bad);
      reservations_consistent : assert (!reserve_bad);
      slot_held_in_lookup_once : assert (!pending_slot_bad[0]);
      slot_held_in_read_once : assert (!pending_slot_bad[1]);
      slot_held_on_one_side : assert (!pending_slot_bad[2]);
      slot_held_while_unwritten : assert (!pending_slot_bad[3]);
      slot_held_only_while_unwritten : assert (!pending_slot_bad[4]);
      slot_reservation_consistent : assert (!reserve_slot_bad);
      holder_matches_lookup : assert (!holder_slot_bad[0]);
      holder_matches_read : assert (!holder_slot_bad[1]);
      holder_while_unwritten : assert (!holder_slot_bad[2]);
      holder_matches_write_stage : assert (!holder_slot_bad[3]);
      entry_lookup_beats : assert (!remaining_entry_bad[0]);
      entry_run_beats : assert (!remaining_entry_bad[1]);
      entry_queue_beats : assert (!remaining_entry_bad[2]);
      entry_burst_beats : assert (!remaining_entry_bad[3]);
      entry_write_stage_beat : assert (!remaining_entry_bad[4]);
      entry_beats_add_up : assert (!remaining_entry_bad[5]);
      remaining_beats_held : assert (!remaining_bad);
      fills_consistent : assert (!fill_bad);
      write_stage_consistent : assert (!write_stage_bad);
      ids_consistent : assert (!ids_bad);
      queue_bounded : assert (!queue_bad);
    end
  end

endmodule
