module mk_rob #(
    parameter int unsigned ENTRIES = mk_pkg::ROB_ENTRIES,
    parameter int unsigned BEAT_SLOTS = mk_pkg::BEAT_SLOTS,
    parameter int unsigned IDS = mk_pkg::READ_IDS,
    parameter int unsigned READS_PER_ID = mk_pkg::READS_PER_ID,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    mk_row_if.tracker row,
    mk_axi_read_if.manager axi,
    mk_beat_if.source beat,
    mk_job_if.unit jobs,
    mk_job_event_if.source events,
    mk_log_if.source log,
    mk_counter_if.source counters,
    mk_cache_if.port cache,
    input logic cache_enable,
    output logic busy
);

  import mk_pkg::*;

  localparam int unsigned ENTRY_WIDTH = $clog2(ENTRIES);
  localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_SLOTS);
  localparam int unsigned BEATS_WIDTH = ROW_BEATS_WIDTH;
  localparam int unsigned OUTPUT_DEPTH = 2;

  if (ENTRIES != 2 ** ENTRY_WIDTH || BEAT_SLOTS != 2 ** BEAT_INDEX_WIDTH) begin : g_size_check
    $error("ENTRIES and BEAT_SLOTS must be powers of two");
  end

  // request fields kept until release
  typedef struct packed {
    acc_word_t bag;
    logic first_row;
    logic last_row;
    address_t address;
    row_bytes_t bytes;
    row_format_e format;
    logic [31:0] weight;
    logic zero;
    logic marker;
    scatter_tag_t scatter;
  } entry_info_t;

  localparam int unsigned INFO_WIDTH = $bits(entry_info_t);

  typedef logic [ENTRY_WIDTH:0] pointer_t;
  typedef logic [ENTRY_WIDTH-1:0] entry_t;
  typedef logic [BEAT_INDEX_WIDTH-1:0] beat_slot_t;

  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // entry pointers, oldest first: free, consume, release, alloc
  pointer_t alloc_pointer;
  pointer_t release_pointer;
  pointer_t consume_pointer;
  pointer_t free_pointer;

  // per-entry state
  // A follower copies its leader's beat count and base slot, so release reads the leader's beats
  // without a second lookup.
  logic [BEATS_WIDTH-1:0] remaining[ENTRIES];
  logic failed[ENTRIES];
  logic [BEATS_WIDTH-1:0] entry_beats[ENTRIES];
  beat_slot_t entry_base[ENTRIES];
  slot_t entry_slot[ENTRIES];
  logic [1:0] entry_tail[ENTRIES];
  logic reads[ENTRIES];
  logic is_follower[ENTRIES];
  entry_t leader_of[ENTRIES];
  logic has_follower[ENTRIES];
  entry_t youngest[ENTRIES];

  // allocation
  row_request_t request;
  logic no_beats;
  logic [BEATS_WIDTH-1:0] span_beats;
  logic [BEATS_WIDTH-1:0] need_beats;
  logic [BEATS_WIDTH-1:0] own_beats;
  logic entries_full;
  logic [BEAT_INDEX_WIDTH:0] beats_free;
  beat_slot_t beat_alloc;
  logic queue_ready;
  logic lookup_ready;
  logic run_valid;
  logic accept;
  entry_t alloc_entry;
  entry_info_t alloc_info;
  row_bytes_t tail_start;
  row_span_t tail_position;
  logic [1:0] tail_kind;

  // A row of a job aborted while it waited for allocation is not read. Rows behind the request
  // queue saw the abort too late to be turned into zero rows there.
  assign request = row.request;
  assign no_beats = request.zero || request.marker || jobs.aborted[request.slot];
  assign span_beats = BEATS_WIDTH'((row_span(request.address[5:0], request.bytes) - 1'b1) >> 6);
  assign need_beats = no_beats ? '0 : span_beats + 1'b1;
  assign entries_full = alloc_pointer == {~free_pointer[ENTRY_WIDTH], free_pointer[ENTRY_WIDTH-1:0]};
  assign alloc_entry = alloc_pointer[ENTRY_WIDTH-1:0];
  assign tail_kind = request.format == FORMAT_INT8 ? 2'd1 : request.format == FORMAT_INT4 ? 2'd2 : 2'd0;

  // leader check
  // The leader must still be waiting for release, and a row of another format must not take a
  // tail captured at another offset.
  entry_t head;
  logic row_start;
  logic issue;
  entry_t leader;
  entry_t leader_offset;
  logic [ENTRY_WIDTH:0] unreleased;
  logic head_released;
  logic leader_waiting;
  logic follower;
  logic lookup;
  logic read_ready;

  assign leader = request.leader[ENTRY_WIDTH-1:0];
  assign leader_offset = leader - release_pointer[ENTRY_WIDTH-1:0];
  assign unreleased = alloc_pointer - release_pointer;
  assign head_released = !row_start || issue;
  assign leader_waiting = (ENTRY_WIDTH + 1)'(leader_offset) < unreleased &&
      !(leader_offset == '0 && head_released);
  assign follower = request.leader_valid && !no_beats && leader_waiting && reads[leader] &&
      entry_tail[leader] == tail_kind;
  assign lookup = !no_beats && !follower && request.cacheable && cache_enable;
  assign own_beats = follower ? '0 : need_beats;

  assign read_ready = no_beats || (lookup ? lookup_ready : queue_ready && !run_valid);
  assign row.ready = running && !entries_full &&
      (follower || (BEAT_INDEX_WIDTH + 1)'(need_beats) <= beats_free && read_ready);
  assign row.entry = rob_entry_t'(alloc_entry);
  assign row.follower = row.valid && follower;
  assign accept = row.valid && row.ready;

  assign alloc_info = '{
          bag: request.bag,
          first_row: request.first_row,
          last_row: request.last_row,
          address: request.address,
          bytes: request.bytes,
          format: request.format,
          weight: request.weight,
          zero: no_beats && !request.marker,
          marker: request.marker,
          scatter: request.scatter
      };

  assign tail_start = request.bytes - (request.format == FORMAT_INT4 ? row_bytes_t'(4) : row_bytes_t'(8));
  assign tail_position = row_span_t'(request.address[5:0]) + row_span_t'(tail_start);

  // cache lookups
  logic quantized;
  logic run_ready;
  entry_t run_entry;
  logic [ADDR_WIDTH-7:0] run_beat_address;
  logic [BEATS_WIDTH-1:0] run_beats;
  beat_slot_t run_slot;
  logic run_quantized;
  logic [7:0] run_tail_beat;
  logic [5:0] run_tail_shift;
  logic reserve_valid;
  beat_slot_t reserve_slot;
  cache_way_t reserve_way;
  line_address_t reserve_line;
  logic hit_valid;
  logic hit_ready;
  entry_t hit_entry;
  beat_slot_t hit_slot;
  logic [ROW_DATA_WIDTH-1:0] hit_data;
  logic hit_tail_first;
  logic hit_tail_second;
  logic [5:0] hit_tail_shift;
  logic row_hit;
  logic lookup_busy;

  assign quantized = request.format == FORMAT_INT8 || request.format == FORMAT_INT4;

  mk_rob_lookup #(
      .ENTRIES(ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(accept && lookup),
      .push_entry(alloc_entry),
      .push_beat_address(request.address[ADDR_WIDTH-1:6]),
      .push_beats(need_beats),
      .push_slot(beat_alloc),
      .push_quantized(quantized),
      .push_tail_beat(BEATS_WIDTH'(tail_position[13:6])),
      .push_tail_shift(tail_position[5:0]),
      .push_ready(lookup_ready),
      .lookup_valid(cache.lookup_valid),
      .lookup_ready(cache.lookup_ready),
      .lookup_line(cache.lookup_line),
      .lookup_context(cache.lookup_context),
      .result_valid(cache.result_valid),
      .result_hit(cache.result_hit),
      .result_reserved(cache.result_reserved),
      .result_way(cache.result_way),
      .result_context(cache.result_context),
      .result_data(cache.result_data),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run_entry(run_entry),
      .run_beat_address(run_beat_address),
      .run_beats(run_beats),
      .run_slot(run_slot),
      .run_quantized(run_quantized),
      .run_tail_beat(run_tail_beat),
      .run_tail_shift(run_tail_shift),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .reserve_way(reserve_way),
      .reserve_line(reserve_line),
      .hit_valid(hit_valid),
      .hit_ready(hit_ready),
      .hit_entry(hit_entry),
      .hit_slot(hit_slot),
      .hit_data(hit_data),
      .hit_tail_first(hit_tail_first),
      .hit_tail_second(hit_tail_second),
      .hit_tail_shift(hit_tail_shift),
      .row_hit(row_hit),
      .busy(lookup_busy)
  );

  // read tracker, fed by missed runs ahead of rows that are not looked up
  logic direct_push;
  logic write_valid;
  logic write_ready;
  entry_t write_entry;
  beat_slot_t write_slot;
  logic [ROW_DATA_WIDTH-1:0] write_data;
  logic write_error;
  logic write_tail_first;
  logic write_tail_second;
  logic [5:0] write_tail_shift;
  logic tracker_busy;

  assign direct_push = accept && !no_beats && !follower && !lookup;
  assign run_ready   = queue_ready;

  mk_rob_tracker #(
      .ENTRIES(ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS),
      .IDS(IDS),
      .READS_PER_ID(READS_PER_ID)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(run_valid || direct_push),
      .push_entry(run_valid ? run_entry : alloc_entry),
      .push_beat_address(run_valid ? run_beat_address : request.address[ADDR_WIDTH-1:6]),
      .push_beats(run_valid ? run_beats : need_beats),
      .push_slot(run_valid ? run_slot : beat_alloc),
      .push_quantized(run_valid ? run_quantized : quantized),
      .push_tail_beat(run_valid ? run_tail_beat : 8'(tail_position[13:6])),
      .push_tail_shift(run_valid ? run_tail_shift : tail_position[5:0]),
      .push_ready(queue_ready),
      .axi(axi),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .reserve_way(reserve_way),
      .reserve_line(reserve_line),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write_entry(write_entry),
      .write_slot(write_slot),
      .write_data(write_data),
      .write_error(write_error),
      .write_tail_first(write_tail_first),
      .write_tail_second(write_tail_second),
      .write_tail_shift(write_tail_shift),
      .fill_valid(cache.fill_valid),
      .fill_ready(cache.fill_ready),
      .fill_line(cache.fill_line),
      .fill_way(cache.fill_way),
      .fill_error(cache.fill_error),
      .fill_data(cache.fill_data),
      .busy(tracker_busy)
  );

  // beat buffer write port, round robin between r beats and hit data
  logic hit_turn;
  logic read_write;
  logic hit_write;

  assign write_ready = !hit_valid || !hit_turn;
  assign hit_ready   = !write_valid || hit_turn;
  assign read_write  = write_valid && write_ready;
  assign hit_write   = hit_valid && hit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) hit_turn <= 1'b0;
    else if (read_write) hit_turn <= 1'b1;
    else if (hit_write) hit_turn <= 1'b0;
  end

  // write stage
  // The chosen beat is registered before the buffers take it, because the tracker's tail and
  // slot fields settle late and the port select fans out to every data bit. An entry counts the
  // beat only when the stage writes it, so a release never reads a beat still held here.
  logic buffer_write;
  beat_slot_t buffer_write_slot;
  logic [ROW_DATA_WIDTH-1:0] buffer_write_data;
  entry_t buffer_write_entry;
  logic buffer_write_error;
  logic buffer_tail_first;
  logic buffer_tail_second;
  logic [5:0] buffer_tail_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) buffer_write <= 1'b0;
    else buffer_write <= read_write || hit_write;
  end

  // the payload loads every cycle and is read only with buffer_write
  always_ff @(posedge clk) begin
    buffer_write_slot  <= read_write ? write_slot : hit_slot;
    buffer_write_data  <= read_write ? write_data : hit_data;
    buffer_write_entry <= read_write ? write_entry : hit_entry;
    buffer_write_error <= read_write && write_error;
    buffer_tail_first  <= read_write ? write_tail_first : hit_tail_first;
    buffer_tail_second <= read_write ? write_tail_second : hit_tail_second;
    buffer_tail_shift  <= read_write ? write_tail_shift : hit_tail_shift;
  end

  // tail capture
  // The tail can straddle two beats, so the first beat gives the bytes from the shift up and the
  // next beat the bytes that wrap past its end.
  logic [ 7:0] tail_mask;
  logic [63:0] tail_data;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic [6:0] position;
      position = 7'(buffer_tail_shift) + 7'(i);
      tail_data[8*i+:8] = buffer_write_data[8*position[5:0]+:8];
      tail_mask[i] = buffer_write &&
          (buffer_tail_first && !position[6] || buffer_tail_second && position[6]);
    end
  end

  // entry state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        remaining[e] <= '0;
        has_follower[e] <= 1'b0;
      end
    end else begin
      if (accept) begin
        remaining[alloc_entry] <= own_beats;
        has_follower[alloc_entry] <= 1'b0;
      end
      if (buffer_write) remaining[buffer_write_entry] <= remaining[buffer_write_entry] - 1'b1;
      if (accept && follower) has_follower[leader] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      failed[alloc_entry] <= 1'b0;
      entry_beats[alloc_entry] <= follower ? entry_beats[leader] : need_beats;
      entry_base[alloc_entry] <= follower ? entry_base[leader] : beat_alloc;
      entry_slot[alloc_entry] <= request.slot;
      entry_tail[alloc_entry] <= tail_kind;
      reads[alloc_entry] <= !no_beats && !follower;
      is_follower[alloc_entry] <= follower;
      leader_of[alloc_entry] <= leader;
    end
    if (accept && follower) youngest[leader] <= alloc_entry;
    if (buffer_write && buffer_write_error) failed[buffer_write_entry] <= 1'b1;
  end

  // release, one beat a cycle in issue order
  entry_t head_source;
  logic head_complete;
  logic [BEATS_WIDTH-1:0] head_beats;
  logic [BEATS_WIDTH-1:0] release_index;
  beat_slot_t release_slot;
  logic head_discard;
  logic head_single;
  logic head_last;
  logic credit;

  logic stage_valid;
  logic stage_first;
  logic stage_last;
  logic row_discard;
  logic row_error;
  slot_t row_slot;

  logic [1:0] output_count;
  logic output_pop;

  assign head = release_pointer[ENTRY_WIDTH-1:0];
  assign head_source = is_follower[head] ? leader_of[head] : head;
  assign head_complete = release_pointer != alloc_pointer && remaining[head] == '0;
  assign head_beats = entry_beats[head];
  assign release_slot = entry_base[head] + BEAT_INDEX_WIDTH'(release_index);
  assign row_start = release_index == '0;
  assign head_discard = row_start && jobs.aborted[entry_slot[head]];
  assign head_single = head_beats == '0 || head_discard;
  assign head_last = head_single || release_index + 1'b1 == head_beats;
  assign credit = 2'(stage_valid) + output_count < 2'(OUTPUT_DEPTH) || output_pop;
  assign issue = head_complete && credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pointer <= '0;
      release_index <= '0;
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
      if (issue) begin
        if (head_last) begin
          release_pointer <= release_pointer + 1'b1;
          release_index   <= '0;
        end else begin
          release_index <= release_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_first <= row_start;
      stage_last  <= head_last;
    end
    if (issue && row_start) begin
      row_discard <= head_discard;
      row_error <= failed[head_source];
      row_slot <= entry_slot[head];
    end
  end

  assign row.release_valid = issue && row_start;
  assign row.release_entry = rob_entry_t'(head);

  // buffers
  logic [ROW_DATA_WIDTH-1:0] buffer_read_data;
  entry_info_t info_read_data;
  logic [63:0] tail_read_data;

  mk_ram_1r1w #(
      .DEPTH(BEAT_SLOTS),
      .WIDTH(ROW_DATA_WIDTH),
      .MASK_WIDTH(1)
  ) u_beat_buffer (
      .clk(clk),
      .read_enable(issue && !head_single),
      .read_address(release_slot),
      .read_data(buffer_read_data),
      .write_enable(buffer_write),
      .write_address(buffer_write_slot),
      .write_data(buffer_write_data),
      .write_mask(1'b1)
  );

  mk_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(INFO_WIDTH),
      .MASK_WIDTH(1)
  ) u_info (
      .clk(clk),
      .read_enable(issue && row_start),
      .read_address(head),
      .read_data(info_read_data),
      .write_enable(accept),
      .write_address(alloc_entry),
      .write_data(INFO_WIDTH'(alloc_info)),
      .write_mask(1'b1)
  );

  mk_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(64),
      .MASK_WIDTH(8)
  ) u_tail (
      .clk(clk),
      .read_enable(issue && row_start),
      .read_address(head_source),
      .read_data(tail_read_data),
      .write_enable(tail_mask != '0),
      .write_address(buffer_write_entry),
      .write_data(tail_data),
      .write_mask(tail_mask)
  );

  // released row fields
  row_info_t stage_info;

  assign stage_info = '{
          slot: row_slot,
          bag: info_read_data.bag,
          first_row: info_read_data.first_row,
          last_row: info_read_data.last_row,
          offset: info_read_data.address[5:0],
          bytes: info_read_data.bytes,
          format: info_read_data.format,
          weight: info_read_data.weight,
          zero: info_read_data.zero,
          marker: info_read_data.marker,
          discard: row_discard,
          error: row_error,
          tail: tail_read_data,
          scatter: info_read_data.scatter
      };

  // output fifo
  logic [ROW_DATA_WIDTH-1:0] output_data[OUTPUT_DEPTH];
  logic output_first[OUTPUT_DEPTH];
  logic output_last[OUTPUT_DEPTH];
  row_info_t output_info[OUTPUT_DEPTH];
  logic output_write;
  logic output_read;

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      output_data[output_write]  <= buffer_read_data;
      output_first[output_write] <= stage_first;
      output_last[output_write]  <= stage_last;
      output_info[output_write]  <= stage_info;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_write <= 1'b0;
      output_read  <= 1'b0;
      output_count <= '0;
    end else begin
      if (stage_valid) output_write <= !output_write;
      if (output_pop) output_read <= !output_read;
      output_count <= output_count + 2'(stage_valid) - 2'(output_pop);
    end
  end

  assign beat.valid = output_count != '0;
  assign beat.data  = output_data[output_read];
  assign beat.first = output_first[output_read];
  assign beat.last  = output_last[output_read];
  assign beat.info  = output_info[output_read];
  assign output_pop = beat.valid && beat.ready;

  // allocation, consumption and free in issue order, a leader only once its youngest follower is
  // consumed
  logic free_enable;
  entry_t free_entry;
  entry_t youngest_offset;
  logic [ENTRY_WIDTH:0] consumed;
  logic [BEATS_WIDTH-1:0] free_beats;

  assign free_entry = free_pointer[ENTRY_WIDTH-1:0];
  assign youngest_offset = youngest[free_entry] - free_entry;
  assign consumed = consume_pointer - free_pointer;
  assign free_enable = consumed != '0 &&
      (!has_follower[free_entry] || (ENTRY_WIDTH + 1)'(youngest_offset) < consumed);
  assign free_beats = is_follower[free_entry] ? '0 : entry_beats[free_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      consume_pointer <= '0;
      free_pointer <= '0;
      beat_alloc <= '0;
      beats_free <= (BEAT_INDEX_WIDTH + 1)'(BEAT_SLOTS);
    end else begin
      if (accept) begin
        alloc_pointer <= alloc_pointer + 1'b1;
        beat_alloc <= beat_alloc + BEAT_INDEX_WIDTH'(own_beats);
      end
      if (output_pop && beat.last) consume_pointer <= consume_pointer + 1'b1;
      if (free_enable) free_pointer <= free_pointer + 1'b1;
      beats_free <= beats_free + (free_enable ? (BEAT_INDEX_WIDTH + 1)'(free_beats) : '0) -
          (accept ? (BEAT_INDEX_WIDTH + 1)'(own_beats) : '0);
    end
  end

  // row errors
  // A failed scatter read is logged and can end the job, but its occurrences are flagged one by
  // one in the reduction datapath, so the entry itself is not counted.
  logic report;
  logic report_gather;
  range_rule_e report_rule;

  assign report = stage_valid && stage_first && row_error && !row_discard;
  assign report_gather = info_read_data.scatter.kind == ENTRY_GATHER;
  assign report_rule = jobs.job[row_slot].range_rule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.rows_flagged <= '0;
      events.read_error <= '0;
      log.valid <= 1'b0;
    end else begin
      events.rows_flagged <= '0;
      events.read_error   <= '0;
      if (report && report_gather && report_rule == RANGE_ZERO) events.rows_flagged[row_slot] <= 1;
      if (report && report_rule == RANGE_ABORT) events.read_error[row_slot] <= 1'b1;
      log.valid <= report;
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      log.entry <= '{
          code: LOG_ROW_READ,
          source: PORT_INDEX == 0 ? SOURCE_PORT0 : SOURCE_PORT1,
          seq: jobs.job[row_slot].seq,
          detail: 64'(info_read_data.address)
      };
    end
  end

  assign events.bags_sent = '0;
  assign events.bags_discarded = '0;
  assign events.bags_written = '0;
  assign events.index_error = '0;
  assign events.write_error = '0;
  assign events.stream_done = '0;
  assign events.offset_error = '0;
  assign events.array_error = '0;
  assign events.port_done = '0;

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters.stall <= 1'b0;
      counters.read_beat <= 1'b0;
      counters.cache_hit <= 1'b0;
      counters.coalesced <= 1'b0;
    end else begin
      counters.stall <= row.valid && !row.ready &&
          !(request.scatter.kind == ENTRY_RUN_GRADIENT && request.zero);
      counters.read_beat <= read_write;
      counters.cache_hit <= row_hit;
      counters.coalesced <= accept && follower;
    end
  end

  assign counters.row_written = 1'b0;

  assign busy = alloc_pointer != free_pointer || tracker_busy || lookup_busy;

endmodule
