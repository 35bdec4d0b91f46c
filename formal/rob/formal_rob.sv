module formal_rob (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input mk_pkg::row_request_t row_request,
    input logic arready,
    input logic rvalid,
    input mk_pkg::axi_id_t rid,
    input logic [mk_pkg::ROW_DATA_WIDTH-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic beat_ready,
    input logic [mk_pkg::JOB_SLOTS-1:0] aborted,
    input logic [mk_pkg::JOB_SLOTS-1:0] range_rule
);

  import mk_pkg::*;

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned BEAT_SLOTS = 16;
  localparam int unsigned IDS = 2;
  localparam int unsigned READS_PER_ID = 2;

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
  assign row.request = row_request;
  assign axi.arready = arready;
  assign axi.rvalid = rvalid;
  assign axi.rid = rid;
  assign axi.rdata = rdata;
  assign axi.rresp = rresp;
  assign axi.rlast = rlast;
  assign beat.ready = beat_ready;
  assign jobs.active = '1;
  assign jobs.aborted = aborted;
  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;

  // no cache lookups, so the tag bookkeeping is proved for rows read from memory
  assign cache.lookup_ready = 1'b0;
  assign cache.result_valid = 1'b0;
  assign cache.result_hit = 1'b0;
  assign cache.result_reserved = 1'b0;
  assign cache.result_way = '0;
  assign cache.result_context = '0;
  assign cache.result_data = '0;
  assign cache.fill_ready = 1'b1;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_job
    always_comb begin
      jobs.job[slot] = '0;
      jobs.job[slot].range_rule = range_rule_e'(range_rule[slot]);
    end
  end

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
      .cache_enable(1'b0),
      .busy(busy)
  );

  // reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // row requests held until accepted, no larger than the beat buffer
  logic row_waiting;
  mk_pkg::row_request_t held_request;

  always_ff @(posedge clk) begin
    row_waiting  <= rst_n && row.valid && !row.ready;
    held_request <= row.request;
  end

  always_comb begin
    if (!initial_cycle && rst_n && row_waiting) assume (row.valid && row.request == held_request);
    assume (row.request.zero || row.request.marker ||
        (row.request.bytes != '0 && 32'(row.request.address[5:0]) + 32'(row.request.bytes) <= 64 * BEAT_SLOTS));
    assume (!row.request.leader_valid);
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

  // strengthening invariants, so that the tag properties are inductive
  localparam int unsigned ENTRY_FREE = 0;
  localparam int unsigned ENTRY_ALLOCATED = 1;
  localparam int unsigned ENTRY_RELEASED = 2;
  localparam int unsigned ENTRY_CONSUMED = 3;

  typedef logic [2:0] entry_t;
  typedef logic [3:0] pointer_t;
  typedef logic [3:0] beat_slot_t;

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

  // entry positions and expected shadow states
  logic [2:0] entry_state_expected[ENTRIES];
  logic [3:0] region_base[ENTRIES];
  logic live[ENTRIES];
  logic youngest[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [2:0] offset;
      logic [3:0] position;
      offset = 3'(e) - free_pointer[2:0];
      position = 4'(offset);
      live[e] = position < allocated_count;
      youngest[e] = position + 4'd1 == allocated_count;
      region_base[e] = u_rob.u_mk_rob_chk.slot_base[e];
      if (position < consumed_count) entry_state_expected[e] = 3'(ENTRY_CONSUMED);
      else if (position < released_count) entry_state_expected[e] = 3'(ENTRY_RELEASED);
      else if (position < allocated_count) entry_state_expected[e] = 3'(ENTRY_ALLOCATED);
      else entry_state_expected[e] = 3'(ENTRY_FREE);
    end
  end

  // reads held by the tracker for each entry
  logic [3:0] queue_valid;
  entry_t queue_entry[4];
  logic [7:0] queue_beats[4];
  logic [IDS*READS_PER_ID-1:0] burst_valid;
  entry_t burst_entry[IDS*READS_PER_ID];
  logic [7:0] burst_beats[IDS*READS_PER_ID];
  logic burst_part[IDS*READS_PER_ID];
  logic [3:0] fifo_offset[IDS*READS_PER_ID];
  logic [6:0] fifo_length[IDS*READS_PER_ID];
  logic [6:0] head_first_length;
  logic [7:0] tracker_beats[ENTRIES];
  logic tracker_bad;

  always_comb begin
    tracker_bad = 1'b0;

    // rows waiting for their bursts
    for (int position = 0; position < 4; position++) begin
      logic [1:0] index;
      logic [6:0] room;
      logic split;
      logic [6:0] first_length;
      index = u_rob.u_tracker.queue_read + 2'(position);
      room = 7'd64 - 7'(u_rob.u_tracker.queue[index].beat_address[5:0]);
      split = u_rob.u_tracker.queue[index].beats > room;
      first_length = split ? room : u_rob.u_tracker.queue[index].beats;
      queue_valid[position] = 3'(position) < u_rob.u_tracker.queue_count;
      queue_entry[position] = u_rob.u_tracker.queue[index].entry;
      if (position == 0) head_first_length = first_length;
      if (position == 0 && u_rob.u_tracker.part) begin
        queue_beats[position] = 8'(u_rob.u_tracker.queue[index].beats - first_length);
        if (queue_valid[position] && !split) tracker_bad = 1'b1;
      end else begin
        queue_beats[position] = 8'(u_rob.u_tracker.queue[index].beats);
      end
      for (int beat = 0; beat < BEAT_SLOTS; beat++) begin
        logic [3:0] slot;
        slot = u_rob.u_tracker.queue[index].slot + 4'(beat);
        if (queue_valid[position] && 7'(beat) < u_rob.u_tracker.queue[index].beats &&
            !(position == 0 && u_rob.u_tracker.part && 7'(beat) < first_length) &&
            u_rob.u_mk_rob_chk.slot_written[slot]) begin
          tracker_bad = 1'b1;
        end
      end
      if (queue_valid[position] &&
          (u_rob.u_tracker.queue[index].slot != region_base[queue_entry[position]] ||
           u_rob.u_tracker.queue[index].beats != u_rob.entry_beats[queue_entry[position]] ||
           u_rob.u_tracker.queue[index].beats == '0 ||
           entry_state_expected[queue_entry[position]] != 3'(ENTRY_ALLOCATED))) begin
        tracker_bad = 1'b1;
      end
    end

    // bursts in the id fifos, the head one partly received
    for (int id = 0; id < IDS; id++) begin
      for (int position = 0; position < READS_PER_ID; position++) begin
        logic index;
        logic [6:0] length;
        logic [6:0] received;
        logic [3:0] offset;
        logic part;
        entry_t entry;
        index = u_rob.u_tracker.fifo_read[id] + 1'(position);
        entry = u_rob.u_tracker.burst_table[{1'(id), index}].entry;
        part = u_rob.u_tracker.burst_table[{1'(id), index}].slot != region_base[entry];
        length = 7'(u_rob.u_tracker.burst_table[{1'(id), index}].last) + 7'd1;
        received = position == 0 ? 7'(u_rob.u_tracker.received[id]) : '0;
        offset = u_rob.u_tracker.burst_table[{1'(id), index}].slot - region_base[entry];
        burst_valid[id*READS_PER_ID+position] = 2'(position) < u_rob.u_tracker.outstanding[id];
        burst_entry[id*READS_PER_ID+position] = entry;
        burst_beats[id*READS_PER_ID+position] = 8'(length - received);
        burst_part[id*READS_PER_ID+position] = part;
        fifo_offset[id*READS_PER_ID+position] = offset;
        fifo_length[id*READS_PER_ID+position] = length;
        for (int beat = 0; beat < BEAT_SLOTS; beat++) begin
          logic [3:0] slot;
          slot = u_rob.u_tracker.burst_table[{1'(id), index}].slot + 4'(beat);
          if (burst_valid[id*READS_PER_ID+position] && 7'(beat) >= received &&
              7'(beat) < length && u_rob.u_mk_rob_chk.slot_written[slot]) begin
            tracker_bad = 1'b1;
          end
        end
        if (burst_valid[id*READS_PER_ID+position] &&
            (received >= length || entry_state_expected[entry] != 3'(ENTRY_ALLOCATED) ||
             7'(offset) + length > u_rob.entry_beats[entry] || (!part && offset != '0) ||
             (part && 7'(offset) + length != u_rob.entry_beats[entry]))) begin
          tracker_bad = 1'b1;
        end
      end
    end
  end

  logic sharing_bad;

  always_comb begin
    sharing_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic [2:0] rows;
      logic [2:0] first_parts;
      logic [2:0] second_parts;
      logic [6:0] first_length;
      logic [3:0] second_offset;
      logic head_split;
      rows = '0;
      first_parts = '0;
      second_parts = '0;
      first_length = '0;
      second_offset = '0;
      head_split = queue_valid[0] && queue_entry[0] == 3'(e) && u_rob.u_tracker.part;
      for (int position = 0; position < 4; position++) begin
        if (queue_valid[position] && queue_entry[position] == 3'(e)) rows = rows + 3'd1;
      end
      for (int burst = 0; burst < IDS * READS_PER_ID; burst++) begin
        if (burst_valid[burst] && burst_entry[burst] == 3'(e)) begin
          if (burst_part[burst]) begin
            second_parts  = second_parts + 3'd1;
            second_offset = fifo_offset[burst];
          end else begin
            first_parts  = first_parts + 3'd1;
            first_length = fifo_length[burst];
          end
        end
      end
      if (rows > 3'd1 || first_parts > 3'd1 || second_parts > 3'd1 ||
          (rows != '0 && !head_split && (first_parts != '0 || second_parts != '0)) ||
          (head_split && second_parts != '0) ||
          (head_split && first_parts != '0 && first_length != head_first_length) ||
          (first_parts != '0 && second_parts != '0 && 7'(second_offset) != first_length)) begin
        sharing_bad = 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tracker_beats[e] = '0;
      for (int position = 0; position < 4; position++) begin
        if (queue_valid[position] && queue_entry[position] == 3'(e)) begin
          tracker_beats[e] = tracker_beats[e] + queue_beats[position];
        end
      end
      for (int burst = 0; burst < IDS * READS_PER_ID; burst++) begin
        if (burst_valid[burst] && burst_entry[burst] == 3'(e)) begin
          tracker_beats[e] = tracker_beats[e] + burst_beats[burst];
        end
      end
    end
  end

  // entries, orders and slot ownership against the pointers
  logic entries_bad;
  logic states_bad;
  logic counts_bad;
  logic chain_bad;
  logic head_bad;
  logic bounds_bad;
  logic orders_bad;
  logic slots_bad;
  logic written_bad;
  logic pipeline_bad;
  logic ids_bad;
  logic [1:0] lasts;

  always_comb begin
    states_bad = 1'b0;
    counts_bad = 1'b0;
    chain_bad = 1'b0;
    head_bad = 1'b0;
    bounds_bad = 1'b0;
    entries_bad = allocated_count > 4'(ENTRIES) ||
        release_pointer - free_pointer > allocated_count ||
        (mid_row && release_pointer - free_pointer >= allocated_count) ||
        consumed_count > release_pointer - free_pointer;
    for (int e = 0; e < ENTRIES; e++) begin
      if (3'(u_rob.u_mk_rob_chk.entry_state[e]) != entry_state_expected[e]) states_bad = 1'b1;
      if (entry_state_expected[e] == 3'(ENTRY_ALLOCATED)) begin
        if (8'(u_rob.u_mk_rob_chk.remaining[e]) != tracker_beats[e] ||
            u_rob.remaining[e] != u_rob.u_mk_rob_chk.remaining[e] ||
            u_rob.u_mk_rob_chk.remaining[e] > u_rob.entry_beats[e]) begin
          counts_bad = 1'b1;
        end
      end else begin
        if (tracker_beats[e] != '0 || u_rob.remaining[e] != '0) begin
          counts_bad = 1'b1;
        end
        if (entry_state_expected[e] != 3'(ENTRY_FREE) && u_rob.u_mk_rob_chk.remaining[e] != '0) begin
          counts_bad = 1'b1;
        end
      end
      if (live[e] && u_rob.entry_beats[e] > 7'(BEAT_SLOTS)) bounds_bad = 1'b1;
    end
    if (mid_row && u_rob.release_index >= u_rob.entry_beats[release_pointer[2:0]])
      entries_bad = 1'b1;
    if (beats_free > 5'(BEAT_SLOTS)) bounds_bad = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && (u_rob.entry_base[e] != region_base[e] || u_rob.is_follower[e] ||
          u_rob.has_follower[e])) begin
        head_bad = 1'b1;
      end
      if (live[e] && u_rob.u_mk_rob_chk.follows[e]) head_bad = 1'b1;
    end

    // live regions follow each other from the free space up to beat_alloc
    if (allocated_count == '0 && beats_free[3:0] != '0) chain_bad = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t next;
      logic [3:0] region_end;
      next = entry_t'(e) + 3'd1;
      region_end = region_base[e] + u_rob.entry_beats[e][3:0];
      if (live[e] && entry_t'(e) == free_pointer[2:0] &&
          region_base[e] != beat_alloc + beats_free[3:0]) begin
        chain_bad = 1'b1;
      end
      if (live[e] && youngest[e] && region_end != beat_alloc) chain_bad = 1'b1;
      if (live[e] && !youngest[e] && region_base[next] != region_end) chain_bad = 1'b1;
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
      if (live[e] && 8'(unwritten) != 8'(u_rob.u_mk_rob_chk.remaining[e])) written_bad = 1'b1;
    end
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      logic [3:0] owner_offset;
      logic [3:0] free_offset;
      entry_t owner;
      owner = u_rob.u_mk_rob_chk.slot_owner[s];
      owner_offset = 4'(s) - region_base[owner];
      free_offset = 4'(s) - beat_alloc;
      if (u_rob.u_mk_rob_chk.slot_owned[s] != (5'(free_offset) >= beats_free)) slots_bad = 1'b1;
      if (u_rob.u_mk_rob_chk.slot_owned[s] &&
          (!live[owner] || 7'(owner_offset) >= u_rob.entry_beats[owner])) begin
        slots_bad = 1'b1;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        logic [3:0] region_offset;
        region_offset = 4'(s) - region_base[e];
        if (live[e] && 7'(region_offset) < u_rob.entry_beats[e] &&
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

    // with no cache answer, the lookup side stays idle and nothing is reserved
    if (u_rob.u_lookup.row_write != u_rob.u_lookup.row_result ||
        u_rob.u_lookup.row_issue != u_rob.u_lookup.row_result ||
        u_rob.u_lookup.result_write != u_rob.u_lookup.result_read ||
        u_rob.u_lookup.in_flight != '0 || u_rob.u_lookup.lookup_valid || u_rob.u_lookup.run_open ||
        u_rob.u_tracker.reserved != '0 || u_rob.u_tracker.fill_pending ||
        u_rob.u_tracker.fill_count != '0 || u_rob.u_tracker.u_mk_rob_tracker_chk.fill_expected) begin
      ids_bad = 1'b1;
    end
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (u_rob.u_tracker.u_mk_rob_tracker_chk.slot_reserved[s]) ids_bad = 1'b1;
    end
    for (int position = 0; position < 4; position++) begin
      logic [1:0] index;
      index = u_rob.u_tracker.queue_read + 2'(position);
      if (3'(position) < u_rob.u_tracker.queue_count &&
          (u_rob.u_tracker.queue[index].beats == '0 ||
           u_rob.u_tracker.queue[index].beats > 7'(BEAT_SLOTS))) begin
        ids_bad = 1'b1;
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
    end
  end

  always_comb begin
    if (rst_n) begin
      entries_consistent : assert (!entries_bad);
      states_consistent : assert (!states_bad);
      counts_consistent : assert (!counts_bad);
      regions_chained : assert (!chain_bad);
      head_consistent : assert (!head_bad);
      beats_bounded : assert (!bounds_bad);
      orders_consistent : assert (!orders_bad);
      slots_consistent : assert (!slots_bad);
      written_consistent : assert (!written_bad);
      pipeline_consistent : assert (!pipeline_bad);
      tracker_consistent : assert (!tracker_bad);
      bursts_unshared : assert (!sharing_bad);
      ids_consistent : assert (!ids_bad);
    end
  end

endmodule
