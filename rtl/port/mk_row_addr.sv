module mk_row_addr
  import mk_pkg::*;
#(
    // both ports are built alike, so the port number is not used here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    mk_bag_if.port bags,
    mk_job_if.unit jobs,
    mk_open_if.requester open,
    mk_row_if.requester row,
    output logic occurrence_valid,
    input logic occurrence_ready,
    output row_request_t occurrence,
    output address_t occurrence_gradient,
    output address_t occurrence_momentum,
    mk_row_if.tracker table_row,
    mk_cache_control_if.port cache_control,
    mk_job_event_if.source events,
    output logic busy
);

  localparam int unsigned RECORD_POINTER_WIDTH = $clog2(INDEX_RECORDS) + 1;
  localparam int unsigned BANK_DEPTH = INDEX_RECORDS / 2;
  localparam int unsigned BANK_ADDRESS_WIDTH = $clog2(BANK_DEPTH);
  localparam int unsigned BAG_ENTRIES = BAG_QUEUE_DEPTH;
  localparam int unsigned BAG_INDEX_WIDTH = $clog2(BAG_ENTRIES);
  localparam int unsigned BAG_POINTER_WIDTH = BAG_INDEX_WIDTH + 1;
  localparam int unsigned ISSUE_INDEX_WIDTH = $clog2(ISSUE_SLOTS);
  localparam int unsigned QUEUED_WIDTH = $clog2(INDEX_RECORDS + 1);
  // the reduction datapath reads a word again at least seven cycles after its last read
  localparam int unsigned ROW_SPACING = 7;
  localparam int unsigned SPACING_WIDTH = $clog2(ROW_SPACING);

  typedef logic [RECORD_POINTER_WIDTH-1:0] record_pointer_t;
  typedef logic [BAG_POINTER_WIDTH-1:0] bag_pointer_t;
  typedef logic [BAG_INDEX_WIDTH-1:0] bag_index_t;
  typedef logic [ISSUE_INDEX_WIDTH-1:0] issue_index_t;
  typedef logic [QUEUED_WIDTH-1:0] queued_t;

  // rows coalesce whether the cache is enabled or not
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  assign unused_enable = cache_control.enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // index buffer and bag table state
  record_pointer_t write_pointer;
  record_pointer_t free_pointer;
  bag_pointer_t bag_write;
  bag_pointer_t bag_open;
  bag_pointer_t bag_free;
  logic writing_bag;
  queued_t queued;

  record_pointer_t bag_start[BAG_ENTRIES];
  record_pointer_t bag_stop[BAG_ENTRIES];
  issue_index_t bag_issue[BAG_ENTRIES];
  slot_t bag_slot[BAG_ENTRIES];
  logic [BAG_ENTRIES-1:0] bag_ended;
  logic [BAG_ENTRIES-1:0] bag_done;
  logic [BAG_ENTRIES-1:0] bag_purged;
  logic [BAG_ENTRIES-1:0] bag_opened;
  logic [BAG_ENTRIES-1:0] bag_run;

  // issue slots
  logic [ISSUE_SLOTS-1:0] issue_valid;
  logic [ISSUE_SLOTS-1:0] issue_first;
  logic [ISSUE_SLOTS-1:0] issue_ended;
  bag_index_t issue_entry[ISSUE_SLOTS];
  record_pointer_t issue_pointer[ISSUE_SLOTS];
  record_pointer_t issue_stop[ISSUE_SLOTS];
  slot_t issue_slot[ISSUE_SLOTS];
  acc_word_t issue_bag[ISSUE_SLOTS];
  logic [SPACING_WIDTH-1:0] issue_wait[ISSUE_SLOTS];
  logic [ISSUE_SLOTS-1:0] issue_scatter;
  logic [ISSUE_SLOTS-1:0] issue_stream_end;
  address_t issue_gradient[ISSUE_SLOTS];

  // record intake
  record_pointer_t buffered;
  bag_pointer_t bags_held;
  logic record_accept;
  logic second_accept;
  record_pointer_t position[2];

  assign buffered = write_pointer - free_pointer;
  assign bags_held = bag_write - bag_free;
  assign bags.record_ready = rst_n &&
      buffered <= record_pointer_t'(INDEX_RECORDS - 2) &&
      bags_held <= bag_pointer_t'(BAG_ENTRIES - 2);
  assign record_accept = bags.record_valid[0] && bags.record_ready;
  assign second_accept = record_accept && bags.record_valid[1];
  assign position[0] = write_pointer;
  assign position[1] = write_pointer + 1'b1;

  // a bag entry opens on the first record of a bag and gets its stop on the last
  logic create[2];
  logic finish[2];
  bag_pointer_t record_entry[2];

  assign create[0] = record_accept && !writing_bag;
  assign create[1] = second_accept && bags.record[0].last;
  assign finish[0] = record_accept && bags.record[0].last;
  assign finish[1] = second_accept && bags.record[1].last;
  assign record_entry[0] = writing_bag ? bag_write - 1'b1 : bag_write;
  assign record_entry[1] = bags.record[0].last ? record_entry[0] + 1'b1 : record_entry[0];

  // An adagrad job sends its runs without headers, as entries that end at a run's last position.
  // It runs alone, so its records belong to the one active adagrad slot.
  logic  adagrad_active;
  slot_t adagrad_slot;

  always_comb begin
    adagrad_active = 1'b0;
    adagrad_slot   = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (jobs.active[s] && jobs.job[s].adagrad) begin
        adagrad_active = 1'b1;
        adagrad_slot   = slot_t'(s);
      end
    end
  end

  // index buffer, even positions in bank 0 and odd in bank 1, so a pair always splits
  logic grant_valid;
  issue_index_t grant;
  logic grant_marker;
  logic grant_read;
  record_pointer_t grant_pointer;
  index_record_t bank_data[2];

  assign grant_pointer = issue_pointer[grant];
  assign grant_read = grant_valid && !grant_marker;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic lane;
    logic write_enable;

    assign lane = position[0][0] != 1'(bank);
    assign write_enable = lane ? second_accept : record_accept;

    mk_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(index_record_t)),
        .MASK_WIDTH(1)
    ) u_ram (
        .clk(clk),
        .read_enable(grant_read && grant_pointer[0] == 1'(bank)),
        .read_address(grant_pointer[BANK_ADDRESS_WIDTH:1]),
        .read_data(bank_data[bank]),
        .write_enable(write_enable),
        .write_address(position[lane][BANK_ADDRESS_WIDTH:1]),
        .write_data(bags.record[lane]),
        .write_mask(1'b1)
    );
  end

  // bag headers
  logic head_valid;
  logic head_pop;
  bag_header_t head;
  logic header_busy;

  mk_row_addr_header_queue u_header_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(bags.header_valid),
      .push_ready(bags.header_ready),
      .push_header(bags.header),
      .head_valid(head_valid),
      .pop(head_pop),
      .head(head),
      .busy(header_busy)
  );

  // bag opening
  logic open_held;
  logic head_scatter;
  logic scatter_open;
  logic head_aborted;
  logic entry_present;
  logic head_entry_present;
  logic run_entry;
  logic run_aborted;
  logic run_open;
  logic run_purge;
  logic header_purge;
  logic issue_free;
  issue_index_t free_index;
  logic purge;
  logic open_fire;
  bag_index_t open_index;

  assign head_scatter = writes_rows(jobs.job[head.slot]);
  assign head_aborted = jobs.aborted[head.slot];
  assign open_index = bag_open[BAG_INDEX_WIDTH-1:0];
  assign entry_present = bag_open != bag_write;
  assign head_entry_present = entry_present && !bag_run[open_index];
  assign run_entry = entry_present && bag_run[open_index];
  assign run_aborted = jobs.aborted[bag_slot[open_index]];
  assign issue_free = !(&issue_valid);

  always_comb begin
    free_index = '0;
    for (int i = ISSUE_SLOTS - 1; i >= 0; i--) begin
      if (!issue_valid[i]) free_index = issue_index_t'(i);
    end
  end

  // once raised the claim stays up, even if the job is aborted meanwhile
  assign header_purge = head_valid && !open_held && head_aborted && head_entry_present &&
      !(head_scatter && head.stream_end);
  assign purge = header_purge || run_purge;
  assign open.valid = head_valid && !head_scatter &&
      (open_held || (!head_aborted && head_entry_present && issue_free));
  assign open_fire = open.valid && open.ready;
  assign head_pop = header_purge || open_fire || scatter_open;

  // a scatter-add bag claims nothing and has the issue slots to itself, so rows keep index order,
  // and the end of stream goes to the update table even after an abort
  assign scatter_open = head_valid && head_scatter && head_entry_present && issue_valid == '0 &&
      (!head_aborted || head.stream_end);

  // runs take the issue slots one at a time too, and an aborted run is purged without a marker
  assign run_open = run_entry && issue_valid == '0 && !run_aborted;
  assign run_purge = run_entry && run_aborted;

  always_comb begin
    open.bag.slot = head.slot;
    open.bag.number = head.number;
    open.bag.count = head.count;
    open.bag.output_address = head.output_address;
    open.bag.words = bag_words(jobs.job[head.slot].table_desc.dim);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_held <= 1'b0;
    else open_held <= open.valid && !open.ready;
  end

  // stop pointers written this cycle, seen by a slot opening on the same entry
  logic stop_update;
  record_pointer_t stop_value;
  logic slot_open;

  assign slot_open = open_fire || scatter_open || run_open;

  always_comb begin
    stop_update = 1'b0;
    stop_value  = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (finish[lane] && record_entry[lane] == bag_open) begin
        stop_update = 1'b1;
        stop_value  = position[lane] + 1'b1;
      end
    end
  end

  // issue selection
  logic [ISSUE_SLOTS-1:0] eligible;
  logic [ISSUE_SLOTS-1:0] issue_aborted;
  issue_index_t round_robin;
  logic credit;
  logic grant_leave;
  record_pointer_t grant_next;

  for (genvar i = 0; i < ISSUE_SLOTS; i++) begin : g_eligible
    logic has_record;

    assign issue_aborted[i] = jobs.aborted[issue_slot[i]];
    assign has_record = issue_pointer[i] != (issue_ended[i] ? issue_stop[i] : write_pointer);
    assign eligible[i] = issue_valid[i] && (issue_aborted[i] || has_record && issue_wait[i] == '0);
  end

  always_comb begin
    grant = '0;
    grant_valid = 1'b0;
    for (int offset = ISSUE_SLOTS - 1; offset >= 0; offset--) begin
      if (eligible[round_robin+issue_index_t'(offset)]) begin
        grant = round_robin + issue_index_t'(offset);
        grant_valid = credit;
      end
    end
  end

  // an aborted bag ends with a marker row instead of its remaining records
  assign grant_marker = issue_aborted[grant];
  assign grant_next   = grant_pointer + 1'b1;
  assign grant_leave  = grant_marker || (issue_ended[grant] && grant_next == issue_stop[grant]);

  // a bag's rows issue at least ROW_SPACING cycles apart, the distance at which the reduction
  // datapath takes the same word again, because rows issued closer stall there and hold
  // reorder-buffer entries that rows of other bags could use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ISSUE_SLOTS; i++) issue_wait[i] <= '0;
    end else begin
      for (int i = 0; i < ISSUE_SLOTS; i++) begin
        if (grant_valid && grant == issue_index_t'(i)) begin
          issue_wait[i] <= issue_scatter[i] ? '0 : SPACING_WIDTH'(ROW_SPACING - 1);
        end else if (slot_open && free_index == issue_index_t'(i)) begin
          issue_wait[i] <= '0;
        end else if (issue_wait[i] != '0) begin
          issue_wait[i] <= issue_wait[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_robin <= '0;
      issue_valid <= '0;
    end else begin
      if (grant_valid) begin
        round_robin <= grant + 1'b1;
      end
      for (int i = 0; i < ISSUE_SLOTS; i++) begin
        if (grant_valid && grant == issue_index_t'(i) && grant_leave) begin
          issue_valid[i] <= 1'b0;
        end
        if (slot_open && free_index == issue_index_t'(i)) begin
          issue_valid[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (grant_valid && grant == issue_index_t'(i)) begin
        issue_first[i]   <= 1'b0;
        issue_pointer[i] <= grant_next;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (finish[lane] && issue_valid[i] &&
            record_entry[lane][BAG_INDEX_WIDTH-1:0] == issue_entry[i]) begin
          issue_ended[i] <= 1'b1;
          issue_stop[i]  <= position[lane] + 1'b1;
        end
      end
      if (slot_open && free_index == issue_index_t'(i)) begin
        issue_first[i] <= 1'b1;
        issue_entry[i] <= open_index;
        issue_pointer[i] <= bag_start[open_index];
        issue_ended[i] <= bag_ended[open_index] || stop_update;
        issue_stop[i] <= stop_update ? stop_value : bag_stop[open_index];
        issue_slot[i] <= run_open ? bag_slot[open_index] : head.slot;
        issue_bag[i] <= open.base;
        issue_scatter[i] <= head_scatter || run_open;
        issue_stream_end[i] <= head.stream_end && !run_open;
        issue_gradient[i] <= head.output_address;
      end
    end
  end

  // the oldest bag frees its records as they are consumed, so a bag may exceed the buffer
  logic retire;
  bag_index_t oldest;
  bag_index_t leave_entry;
  record_pointer_t free_target;

  assign oldest = bag_free[BAG_INDEX_WIDTH-1:0];
  assign retire = bag_free != bag_write && bag_done[oldest] && bag_ended[oldest];
  assign leave_entry = issue_entry[grant];

  always_comb begin
    free_target = free_pointer;
    if (bag_free != bag_write) begin
      if (bag_done[oldest]) free_target = bag_ended[oldest] ? bag_stop[oldest] : write_pointer;
      else if (bag_opened[oldest]) free_target = issue_pointer[bag_issue[oldest]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_ended  <= '0;
      bag_done   <= '0;
      bag_purged <= '0;
      bag_opened <= '0;
    end else begin
      for (int e = 0; e < BAG_ENTRIES; e++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (create[lane] && record_entry[lane][BAG_INDEX_WIDTH-1:0] == bag_index_t'(e)) begin
            bag_ended[e]  <= 1'b0;
            bag_done[e]   <= 1'b0;
            bag_purged[e] <= 1'b0;
            bag_opened[e] <= 1'b0;
          end
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (finish[lane] && record_entry[lane][BAG_INDEX_WIDTH-1:0] == bag_index_t'(e)) begin
            bag_ended[e] <= 1'b1;
          end
        end
        if (slot_open && open_index == bag_index_t'(e)) begin
          bag_opened[e] <= 1'b1;
        end
        if (grant_valid && grant_leave && leave_entry == bag_index_t'(e)) begin
          bag_done[e] <= 1'b1;
        end
        // scatter-add and adagrad jobs count no bags, so their purged bags are not reported as
        // discarded
        if (purge && open_index == bag_index_t'(e)) begin
          bag_done[e]   <= 1'b1;
          bag_purged[e] <= header_purge && !head_scatter;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < BAG_ENTRIES; e++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (create[lane] && record_entry[lane][BAG_INDEX_WIDTH-1:0] == bag_index_t'(e)) begin
          bag_start[e] <= position[lane];
          bag_run[e]   <= adagrad_active && !bags.record[lane].terminate;
          bag_slot[e]  <= adagrad_slot;
        end
        if (finish[lane] && record_entry[lane][BAG_INDEX_WIDTH-1:0] == bag_index_t'(e)) begin
          bag_stop[e] <= position[lane] + 1'b1;
        end
      end
      if (slot_open && open_index == bag_index_t'(e)) begin
        bag_issue[e] <= free_index;
      end
      if (header_purge && open_index == bag_index_t'(e)) begin
        bag_slot[e] <= head.slot;
      end
    end
  end

  // queued rows count the unissued records of live bags, records of a dead bag drop out
  logic [1:0] entry_dead;
  queued_t arrived;
  queued_t leave_drop;
  queued_t purge_drop;

  for (genvar lane = 0; lane < 2; lane++) begin : g_dead
    bag_index_t entry;

    assign entry = record_entry[lane][BAG_INDEX_WIDTH-1:0];
    assign entry_dead[lane] = record_entry[lane] == bag_write - 1'b1 && (bag_done[entry] ||
        (grant_valid && grant_leave && leave_entry == entry) || (purge && open_index == entry));
  end

  assign arrived = queued_t'(record_accept && !entry_dead[0]) +
      queued_t'(second_accept && !entry_dead[1]);
  assign leave_drop = grant_valid && grant_marker ? queued_t'(
      (issue_ended[grant] ? issue_stop[grant] : write_pointer) - grant_pointer) : '0;
  assign purge_drop = purge ? queued_t'(
      (bag_ended[open_index] ? bag_stop[open_index] : write_pointer) - bag_start[open_index]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      free_pointer <= '0;
      bag_write <= '0;
      bag_open <= '0;
      bag_free <= '0;
      writing_bag <= 1'b0;
      queued <= '0;
    end else begin
      write_pointer <= write_pointer + record_pointer_t'(record_accept) +
          record_pointer_t'(second_accept);
      free_pointer <= free_target;
      bag_write <= bag_write + bag_pointer_t'(create[0]) + bag_pointer_t'(create[1]);
      if (second_accept) writing_bag <= !bags.record[1].last;
      else if (record_accept) writing_bag <= !bags.record[0].last;
      if (slot_open || purge) bag_open <= bag_open + 1'b1;
      if (retire) bag_free <= bag_free + 1'b1;
      queued <= queued + arrived - queued_t'(grant_read) - leave_drop - purge_drop;
    end
  end

  assign bags.queued_rows = QUEUED_ROWS_WIDTH'(queued);

  // purged bags count as discarded once all their records are in and dropped
  localparam int unsigned EVENT_COUNT_WIDTH = events.COUNT_WIDTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.bags_discarded <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        events.bags_discarded[s] <=
            EVENT_COUNT_WIDTH'(retire && bag_purged[oldest] && bag_slot[oldest] == slot_t'(s));
      end
    end
  end

  assign events.bags_sent = '0;
  assign events.bags_written = '0;
  assign events.rows_flagged = '0;
  assign events.index_error = '0;
  assign events.read_error = '0;
  assign events.write_error = '0;
  assign events.stream_done = '0;
  assign events.offset_error = '0;
  assign events.array_error = '0;
  assign events.port_done = '0;

  // address pipeline
  logic pipeline_busy;
  logic request_valid;
  logic request_ready;
  row_request_t request;
  address_t request_gradient;
  address_t request_momentum;
  logic request_stream_end;

  mk_row_addr_pipeline u_pipeline (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(grant_valid),
      .issue_slot(issue_slot[grant]),
      .issue_bag(issue_bag[grant]),
      .issue_first(issue_first[grant]),
      .issue_marker(grant_marker),
      .issue_bank(grant_pointer[0]),
      .issue_gradient(issue_gradient[grant]),
      .issue_stream_end(issue_stream_end[grant]),
      .credit(credit),
      .bank_data(bank_data),
      .jobs(jobs),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .request(request),
      .request_gradient(request_gradient),
      .request_momentum(request_momentum),
      .request_stream_end(request_stream_end),
      .busy(pipeline_busy)
  );

  // scatter-add and adagrad rows go to the update table, and the marker ending an aborted bag is
  // dropped
  logic request_scatter;
  logic scatter_drop;
  logic window_request_ready;

  assign request_scatter = writes_rows(jobs.job[request.slot]);
  assign scatter_drop = request_scatter && request.marker && !request_stream_end;
  assign occurrence_valid = request_valid && request_scatter && !scatter_drop;
  assign occurrence_gradient = request_gradient;
  assign occurrence_momentum = request_momentum;
  assign request_ready = request_scatter ? scatter_drop || occurrence_ready : window_request_ready;

  always_comb begin
    occurrence = request;
    occurrence.marker = request_stream_end;
  end

  // coalescing window and allocation
  mk_row_if window_row ();
  logic window_busy;

  mk_row_addr_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .request_valid(request_valid && !request_scatter),
      .request_ready(window_request_ready),
      .request(request),
      .invalidate(cache_control.invalidate),
      .row(window_row),
      .busy(window_busy)
  );

  // a scatter-add job runs alone, so the window and the update table never both have a row
  assign row.valid = window_row.valid || table_row.valid;
  assign row.request = table_row.valid ? table_row.request : window_row.request;
  assign window_row.ready = row.ready && !table_row.valid;
  assign table_row.ready = row.ready;
  assign window_row.entry = row.entry;
  assign window_row.follower = row.follower;
  assign window_row.release_valid = row.release_valid;
  assign window_row.release_entry = row.release_entry;
  assign table_row.entry = row.entry;
  assign table_row.follower = row.follower;
  assign table_row.release_valid = row.release_valid;
  assign table_row.release_entry = row.release_entry;

  assign busy = header_busy || head_valid || bag_write != bag_free || |issue_valid ||
      pipeline_busy || window_busy || open_held;

endmodule
