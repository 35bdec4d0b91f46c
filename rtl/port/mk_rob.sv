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
  logic [1:0] pending[ENTRIES];
  logic failed[ENTRIES];
  logic [BEATS_WIDTH-1:0] entry_beats[ENTRIES];
  slot_t entry_slot[ENTRIES];

  // allocation
  // cacheable and leader are for the cache and the coalescing window
  /* verilator lint_off UNUSEDSIGNAL */
  row_request_t request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic no_beats;
  logic [BEATS_WIDTH-1:0] span_beats;
  logic [BEATS_WIDTH-1:0] need_beats;
  logic two_bursts;
  logic entries_full;
  logic [BEAT_INDEX_WIDTH:0] beats_free;
  beat_slot_t beat_alloc;
  logic queue_ready;
  logic accept;
  entry_t alloc_entry;
  entry_info_t alloc_info;
  row_bytes_t tail_start;
  logic [13:0] tail_position;

  assign request = row.request;
  assign no_beats = request.zero || request.marker;
  assign span_beats = BEATS_WIDTH'((14'(request.address[5:0]) + 14'(request.bytes) - 14'd1) >> 6);
  assign need_beats = no_beats ? '0 : span_beats + 1'b1;
  assign two_bursts = 8'(request.address[11:6]) + 8'(need_beats) > 8'd64;
  assign entries_full = alloc_pointer == {~free_pointer[ENTRY_WIDTH], free_pointer[ENTRY_WIDTH-1:0]};
  assign alloc_entry = alloc_pointer[ENTRY_WIDTH-1:0];

  assign row.ready = running && !entries_full && (BEAT_INDEX_WIDTH + 1)'(need_beats) <= beats_free &&
      (queue_ready || no_beats);
  assign row.entry = rob_entry_t'(alloc_entry);
  assign row.follower = 1'b0;
  assign accept = row.valid && row.ready;

  assign alloc_info = '{
          bag: request.bag,
          first_row: request.first_row,
          last_row: request.last_row,
          address: request.address,
          bytes: request.bytes,
          format: request.format,
          weight: request.weight,
          zero: request.zero,
          marker: request.marker
      };

  assign tail_start = request.bytes - (request.format == FORMAT_INT4 ? row_bytes_t'(4) : row_bytes_t'(8));
  assign tail_position = 14'(request.address[5:0]) + 14'(tail_start);

  // read tracker
  logic write_valid;
  entry_t write_entry;
  beat_slot_t write_slot;
  logic [ROW_DATA_WIDTH-1:0] write_data;
  logic write_error;
  logic write_tail_first;
  logic write_tail_second;
  logic [5:0] write_tail_shift;
  logic burst_done;
  logic burst_part;
  logic tracker_busy;

  mk_rob_tracker #(
      .ENTRIES(ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS),
      .IDS(IDS),
      .READS_PER_ID(READS_PER_ID)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(accept && !no_beats),
      .push_entry(alloc_entry),
      .push_beat_address(request.address[ADDR_WIDTH-1:6]),
      .push_beats(need_beats),
      .push_slot(beat_alloc),
      .push_quantized(request.format == FORMAT_INT8 || request.format == FORMAT_INT4),
      .push_tail_beat(BEATS_WIDTH'(tail_position[13:6])),
      .push_tail_shift(tail_position[5:0]),
      .push_ready(queue_ready),
      .axi(axi),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .write_slot(write_slot),
      .write_data(write_data),
      .write_error(write_error),
      .write_tail_first(write_tail_first),
      .write_tail_second(write_tail_second),
      .write_tail_shift(write_tail_shift),
      .burst_done(burst_done),
      .burst_part(burst_part),
      .busy(tracker_busy)
  );

  // beat buffer write port, the only source until cache hits share it
  logic buffer_write;
  beat_slot_t buffer_write_slot;
  logic [ROW_DATA_WIDTH-1:0] buffer_write_data;
  entry_t buffer_write_entry;

  assign buffer_write = write_valid;
  assign buffer_write_slot = write_slot;
  assign buffer_write_data = write_data;
  assign buffer_write_entry = write_entry;

  // tail capture
  // The tail can straddle two beats, so the first beat gives the bytes from the shift up and the
  // next beat the bytes that wrap past its end.
  logic [ 7:0] tail_mask;
  logic [63:0] tail_data;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic [6:0] position;
      position = 7'(write_tail_shift) + 7'(i);
      tail_data[8*i+:8] = buffer_write_data[8*position[5:0]+:8];
      tail_mask[i] = buffer_write &&
          (write_tail_first && !position[6] || write_tail_second && position[6]);
    end
  end

  // entry state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) pending[e] <= '0;
    end else begin
      if (accept) pending[alloc_entry] <= {two_bursts, !no_beats};
      if (burst_done) pending[write_entry][burst_part] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      failed[alloc_entry] <= 1'b0;
      entry_beats[alloc_entry] <= need_beats;
      entry_slot[alloc_entry] <= request.slot;
    end
    if (write_valid && write_error) failed[write_entry] <= 1'b1;
  end

  // release, one beat a cycle in issue order
  entry_t head;
  logic head_complete;
  logic [BEATS_WIDTH-1:0] head_beats;
  logic [BEATS_WIDTH-1:0] release_index;
  beat_slot_t release_slot;
  logic row_start;
  logic head_discard;
  logic head_single;
  logic head_last;
  logic credit;
  logic issue;

  logic stage_valid;
  logic stage_first;
  logic stage_last;
  logic row_discard;
  logic row_error;
  slot_t row_slot;

  logic [1:0] output_count;
  logic output_pop;

  assign head = release_pointer[ENTRY_WIDTH-1:0];
  assign head_complete = release_pointer != alloc_pointer && pending[head] == '0;
  assign head_beats = entry_beats[head];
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
      release_slot <= '0;
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
      if (issue) begin
        if (head_last) begin
          release_pointer <= release_pointer + 1'b1;
          release_index <= '0;
          release_slot <= release_slot + BEAT_INDEX_WIDTH'(head_beats);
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
      row_error <= failed[head];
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
      .read_address(release_slot + BEAT_INDEX_WIDTH'(release_index)),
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
      .read_address(head),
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
          tail: tail_read_data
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

  // allocation, consumption and free in issue order
  logic   free_enable;
  entry_t free_entry;

  assign free_entry  = free_pointer[ENTRY_WIDTH-1:0];
  assign free_enable = free_pointer != consume_pointer;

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
        beat_alloc <= beat_alloc + BEAT_INDEX_WIDTH'(need_beats);
      end
      if (output_pop && beat.last) consume_pointer <= consume_pointer + 1'b1;
      if (free_enable) free_pointer <= free_pointer + 1'b1;
      beats_free <= beats_free +
          (free_enable ? (BEAT_INDEX_WIDTH + 1)'(entry_beats[free_entry]) : '0) -
          (accept ? (BEAT_INDEX_WIDTH + 1)'(need_beats) : '0);
    end
  end

  // row errors
  logic report;
  range_rule_e report_rule;

  assign report = stage_valid && stage_first && row_error && !row_discard;
  assign report_rule = jobs.job[row_slot].range_rule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.rows_flagged <= '0;
      events.read_error <= '0;
      log.valid <= 1'b0;
    end else begin
      events.rows_flagged <= '0;
      events.read_error   <= '0;
      if (report && report_rule == RANGE_ZERO) events.rows_flagged[row_slot] <= 2'd1;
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

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) counters.stall <= 1'b0;
    else counters.stall <= row.valid && !row.ready;
  end

  assign counters.read_beat = write_valid;
  assign counters.cache_hit = 1'b0;
  assign counters.coalesced = 1'b0;

  assign busy = alloc_pointer != free_pointer || tracker_busy;

endmodule
