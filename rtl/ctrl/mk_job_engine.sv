module mk_job_engine
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    mk_ring_if.engine       ring,
    mk_abort_if.engine      abort_request,
    mk_table_if.engine      table_port,
    mk_job_if.engine        jobs,
    mk_job_event_if.sink    events_streamer,
    mk_job_event_if.sink    events_port0,
    mk_job_event_if.sink    events_port1,
    mk_job_event_if.sink    events_writer,
    mk_axi_read_if.manager  descriptor_read,
    mk_axi_write_if.manager completion_write,
    mk_log_if.source        log,

    output logic cache_invalidate,
    output logic outstanding,
    output logic busy
);

  localparam int unsigned WINDOW = 8;
  localparam int unsigned WINDOW_WIDTH = $clog2(WINDOW);
  localparam int unsigned DESCRIPTOR_WORDS = JOB_WORD_EPS + 1;
  localparam int unsigned BEAT_WORDS = CTL_BEAT_BYTES / 4;
  localparam int unsigned HELD_WIDTH = $clog2(HELD_ABORTS);

  typedef enum logic [1:0] {
    ENTRY_FETCH = 2'd0,
    ENTRY_READY = 2'd1,
    ENTRY_RUN   = 2'd2,
    ENTRY_DONE  = 2'd3
  } entry_state_e;

  typedef enum logic [1:0] {
    STAGE_IDLE  = 2'd0,
    STAGE_CHECK = 2'd1,
    STAGE_START = 2'd2
  } stage_state_e;

  // one descriptor in ring order, from fetch to its completion record
  typedef struct packed {
    entry_state_e state;
    logic marked;
    logic clear_tag;
    logic buffer;
    slot_t slot;
    status_e status;
    logic [INVALID_CAUSES-1:0] cause;
    logic irq;
    logic [31:0] tag;
    logic [31:0] flagged_rows;
    logic [31:0] bags_written;
  } entry_t;

  // ring pointers
  logic enable_q;
  logic enable_rise;
  logic halted;
  seq_t fetch_seq;
  seq_t head_seq;
  seq_t check_seq;
  seq_t retire_seq;
  seq_t complete_tail;
  logic [15:0] submit_mask;
  logic [15:0] complete_mask;
  logic [32:0] complete_size;
  logic [WINDOW_WIDTH:0] window_count;

  entry_t window[WINDOW];
  logic [WINDOW_WIDTH-1:0] fetch_index;
  logic [WINDOW_WIDTH-1:0] head_index;
  logic [WINDOW_WIDTH-1:0] check_index;
  logic [WINDOW_WIDTH-1:0] retire_index;
  logic [WINDOW_WIDTH-1:0] abort_index;
  entry_state_e check_state;
  entry_state_e retire_state;
  entry_state_e abort_state;
  slot_t abort_slot;
  status_e retire_status;
  logic [DESCRIPTOR_WORDS-1:0][31:0] check_descriptor;

  // fetch
  logic [1:0] reads_outstanding;
  logic [1:0] buffers_used;
  logic allocate_buffer;
  logic read_beat;
  logic [DESCRIPTOR_WORDS-1:0][31:0] descriptor_buffer[2];
  logic fetch_allowed;
  logic posted;
  logic fetch_now;
  logic skip_now;
  logic skip_active;
  seq_t skip_limit;
  logic read_accept;
  logic read_done;
  logic read_error;
  logic arvalid;
  address_t araddr;

  // held aborts
  logic [HELD_ABORTS-1:0] held_valid;
  seq_t held_seq[HELD_ABORTS];
  logic [HELD_ABORTS-1:0] held_fetch_match;
  logic [HELD_ABORTS-1:0] held_head_match;
  logic [HELD_ABORTS-1:0] held_abort_match;
  logic [HELD_ABORTS-1:0] held_free;
  logic [HELD_WIDTH-1:0] held_free_index;
  logic held_add;
  logic [HELD_ABORTS-1:0] held_remove;

  // check stage and slots
  stage_state_e stage;
  logic check_start;
  logic check_ready;
  logic check_result_valid;
  logic check_accept;
  job_t check_job;
  logic [INVALID_CAUSES-1:0] check_cause;
  logic stage_stall;
  logic stage_record;
  logic stage_start_job;
  logic [JOB_SLOTS-1:0] slot_free;
  slot_t free_slot;
  logic start_valid;
  slot_t start_slot;
  job_t slot_job[JOB_SLOTS];
  logic [JOB_SLOTS-1:0] slot_load;
  logic [JOB_SLOTS-1:0] slot_release;
  logic [JOB_SLOTS-1:0] slot_active;
  logic [JOB_SLOTS-1:0] slot_aborted;
  logic [JOB_SLOTS-1:0] slot_finished;
  logic [JOB_SLOTS-1:0] slot_room;
  logic [JOB_SLOTS-1:0] slot_commit;
  logic [JOB_SLOTS-1:0] slot_abort;
  status_e slot_status[JOB_SLOTS];
  logic [JOB_SLOTS-1:0][31:0] slot_flagged;
  logic [JOB_SLOTS-1:0][31:0] slot_written;
  logic [JOB_SLOTS-1:0] slot_scatter;
  logic scatter_running;
  logic start_allowed;

  // aborts
  logic abort_eval;
  logic abort_ready;
  abort_result_e abort_result;
  abort_result_e abort_outcome;
  logic [32:0] abort_distance;
  logic [32:0] abort_posted_distance;
  logic [32:0] posted_count;
  logic abort_fetched;
  logic abort_posted;
  logic abort_mark_entry;

  // completion records
  logic retire_done;
  address_t head_address;
  logic retire_write;
  logic retire_drop;
  logic completion_outstanding;
  logic log_busy;
  logic job_completed;
  logic job_failed;
  logic queue_halted;

  // ring sizes
  assign submit_mask = 16'((17'(1) << ring.submit_log2_size) - 1'b1);
  assign complete_mask = 16'((17'(1) << ring.complete_log2_size) - 1'b1);
  assign complete_size = 33'(1) << ring.complete_log2_size;
  assign enable_rise = ring.enable && !enable_q;
  assign window_count = (WINDOW_WIDTH + 1)'(fetch_seq - retire_seq);
  assign fetch_index = fetch_seq[WINDOW_WIDTH-1:0];
  assign head_index = head_seq[WINDOW_WIDTH-1:0];
  assign check_index = check_seq[WINDOW_WIDTH-1:0];
  assign retire_index = retire_seq[WINDOW_WIDTH-1:0];
  assign abort_index = abort_request.seq[WINDOW_WIDTH-1:0];
  assign check_state = window[check_index].state;
  assign retire_state = window[retire_index].state;
  assign retire_status = window[retire_index].status;
  assign abort_state = window[abort_index].state;
  assign abort_slot = window[abort_index].slot;
  assign check_descriptor = descriptor_buffer[window[check_index].buffer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= ring.enable;
    end
  end

  // an abort is decided at the first edge that sees it, and fetch, read data and the check stage
  // hold still in that cycle so that the outcome sees settled state
  assign abort_eval = abort_request.valid && !abort_ready;

  // fetch and skip
  assign posted_count = {1'b0, ring.submit_tail - head_seq};
  assign posted = posted_count > 33'(fetch_seq - head_seq);
  assign fetch_allowed = ring.enable && enable_q && !halted && running && !abort_eval
      && window_count < (WINDOW_WIDTH + 1)'(WINDOW) && posted;
  assign skip_now = fetch_allowed && reads_outstanding == '0
      && (skip_active || held_fetch_match != '0);
  assign fetch_now = fetch_allowed && !skip_active && held_fetch_match == '0 && !arvalid
      && buffers_used < 2'd2;

  for (genvar held = 0; held < HELD_ABORTS; held++) begin : g_held_match
    assign held_fetch_match[held] = held_valid[held] && held_seq[held] == fetch_seq;
    assign held_head_match[held]  = held_valid[held] && held_seq[held] == head_seq;
    assign held_abort_match[held] = held_valid[held] && held_seq[held] == abort_request.seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (fetch_now) begin
      arvalid <= 1'b1;
    end else if (descriptor_read.arready) begin
      arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_now) araddr <= ring.submit_base + address_t'({fetch_seq[15:0] & submit_mask, 6'b0});
  end

  assign descriptor_read.arid = CTL_ID_DESCRIPTOR;
  assign descriptor_read.araddr = araddr;
  assign descriptor_read.arlen = 8'd1;
  assign descriptor_read.arsize = 3'($clog2(CTL_BEAT_BYTES));
  assign descriptor_read.arburst = AXI_BURST_INCR;
  assign descriptor_read.arvalid = rst_n && arvalid;

  // descriptor data, two beats per descriptor in request order
  assign descriptor_read.rready = rst_n && !abort_eval;
  assign read_accept = descriptor_read.rvalid && descriptor_read.rready;
  assign read_done = read_accept && descriptor_read.rlast;
  assign read_error = read_accept && descriptor_read.rresp[1] && !halted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beat <= 1'b0;
    end else if (read_accept) begin
      read_beat <= !descriptor_read.rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      if (!read_beat) begin
        for (int word = 0; word < BEAT_WORDS; word++) begin
          descriptor_buffer[window[head_index].buffer][word] <= descriptor_read.rdata[32*word+:32];
        end
      end else begin
        for (int word = BEAT_WORDS; word < DESCRIPTOR_WORDS; word++) begin
          descriptor_buffer[window[head_index].buffer][word] <=
              descriptor_read.rdata[32*(word-BEAT_WORDS)+:32];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= '0;
      buffers_used <= '0;
      allocate_buffer <= 1'b0;
    end else begin
      reads_outstanding <= reads_outstanding + 2'(fetch_now) - 2'(read_done);
      buffers_used <= buffers_used + 2'(fetch_now) - 2'(stage_record || stage_start_job);
      if (fetch_now) allocate_buffer <= !allocate_buffer;
    end
  end

  // queue abort skips every posted descriptor up to the sampled tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_active <= 1'b0;
      skip_limit  <= '0;
    end else if (enable_rise || !ring.enable) begin
      skip_active <= 1'b0;
    end else if (abort_eval && abort_request.queue) begin
      skip_active <= posted;
      skip_limit  <= ring.submit_tail;
    end else if (skip_now && skip_active && fetch_seq + 1'b1 == skip_limit) begin
      skip_active <= 1'b0;
    end
  end

  // held aborts
  always_comb begin
    held_free_index = '0;
    for (int held = HELD_ABORTS - 1; held >= 0; held--) begin
      if (!held_valid[held]) held_free_index = HELD_WIDTH'(held);
    end
  end

  assign held_free   = ~held_valid;
  assign held_remove = (skip_now ? held_fetch_match : '0) | (read_done ? held_head_match : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else if (!ring.enable) begin
      held_valid <= '0;
    end else begin
      held_valid <= held_valid & ~held_remove;
      if (held_add) held_valid[held_free_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (held_add) held_seq[held_free_index] <= abort_request.seq;
  end

  // abort decision
  assign abort_distance = {1'b0, abort_request.seq - retire_seq};
  assign abort_posted_distance = {1'b0, abort_request.seq - head_seq};
  assign abort_fetched = abort_distance < 33'(head_seq - retire_seq);
  assign abort_posted = abort_posted_distance < posted_count;

  always_comb begin
    abort_outcome = ABORT_IGNORED;
    abort_mark_entry = 1'b0;
    held_add = 1'b0;
    slot_abort = '0;
    if (abort_request.queue) begin
      abort_outcome = ABORT_TAKEN;
      slot_abort = slot_active & ~slot_commit;
    end else if (abort_fetched) begin
      if (abort_state == ENTRY_READY) begin
        abort_outcome = ABORT_TAKEN;
        abort_mark_entry = 1'b1;
      end else if (abort_state == ENTRY_RUN && !slot_commit[abort_slot]) begin
        abort_outcome = ABORT_TAKEN;
        slot_abort[abort_slot] = 1'b1;
      end
    end else if (abort_posted) begin
      if (held_abort_match != '0) begin
        abort_outcome = ABORT_HELD;
      end else if (held_free == '0) begin
        abort_outcome = ABORT_REJECTED;
      end else begin
        abort_outcome = ABORT_HELD;
        held_add = 1'b1;
      end
    end
    if (!abort_eval) begin
      abort_mark_entry = 1'b0;
      held_add = 1'b0;
      slot_abort = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_ready <= 1'b0;
    end else begin
      abort_ready <= abort_eval;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_eval) abort_result <= abort_outcome;
  end

  assign abort_request.ready = abort_ready;
  assign abort_request.result = abort_result;
  assign abort_request.held_full = held_valid == '1;

  always_comb begin
    abort_request.held_count = '0;
    for (int held = 0; held < HELD_ABORTS; held++) begin
      abort_request.held_count = abort_request.held_count + 3'(held_valid[held]);
    end
  end

  // descriptor checks
  assign stage_stall = abort_eval;
  assign check_start = stage == STAGE_IDLE && !stage_stall && check_seq != fetch_seq
      && check_state == ENTRY_READY && !halted && !window[check_index].marked && check_ready;

  mk_job_engine_check descriptor_check (
      .clk(clk),
      .rst_n(rst_n),
      .descriptor_valid(check_start),
      .descriptor_ready(check_ready),
      .descriptor(check_descriptor),
      .descriptor_seq(check_seq),
      .table_port(table_port),
      .result_valid(check_result_valid),
      .result_accept(check_accept),
      .result_job(check_job),
      .result_cause(check_cause)
  );

  always_comb begin
    slot_free = ~slot_active;
    free_slot = '0;
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) free_slot = slot_t'(slot);
    end
  end

  // a record without a slot: dropped while halted, aborted, invalid or without work
  logic check_no_work;

  assign check_no_work = check_job.adagrad ? check_job.positions == '0 : check_job.bags == '0;

  always_comb begin
    stage_record = 1'b0;
    stage_start_job = 1'b0;
    if (!stage_stall && check_seq != fetch_seq) begin
      if (stage == STAGE_IDLE) begin
        stage_record = check_state == ENTRY_READY && (halted || window[check_index].marked);
      end else if (stage == STAGE_CHECK && check_result_valid) begin
        if (halted || window[check_index].marked || check_cause != '0 || check_no_work) begin
          stage_record = 1'b1;
        end else if (slot_free != '0 && start_allowed) begin
          stage_start_job = 1'b1;
        end
      end
    end
  end

  assign check_accept = stage == STAGE_CHECK && (stage_record || stage_start_job);

  // a job that writes rows runs alone, and no job starts behind it until its record is queued
  assign scatter_running = (slot_active & slot_scatter) != '0;
  assign start_allowed = !scatter_running && (!writes_rows(check_job) || slot_active == '0);

  // its start invalidates the cache and both coalescing windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_invalidate <= 1'b0;
    end else begin
      cache_invalidate <= stage_start_job && writes_rows(check_job);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= STAGE_IDLE;
      start_valid <= 1'b0;
    end else if (enable_rise) begin
      stage <= STAGE_IDLE;
      start_valid <= 1'b0;
    end else begin
      unique case (stage)
        STAGE_IDLE: if (check_start) stage <= STAGE_CHECK;
        STAGE_CHECK: begin
          if (stage_start_job) begin
            stage <= STAGE_START;
            start_valid <= 1'b1;
          end else if (stage_record) begin
            stage <= STAGE_IDLE;
          end
        end
        STAGE_START: begin
          if (jobs.start_ready) begin
            stage <= STAGE_IDLE;
            start_valid <= 1'b0;
          end
        end
        default: stage <= STAGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stage_start_job) start_slot <= free_slot;
  end

  assign jobs.start_valid = start_valid;
  assign jobs.start_slot  = start_slot;

  // slot table
  localparam int unsigned EVENT_COUNT_WIDTH = events_streamer.COUNT_WIDTH;

  // in one cycle up to nine bags close (four discards a port and one from the output writer) and
  // up to four rows are flagged (two from the streamer and one a port)
  localparam int unsigned CLOSED_WIDTH = 4;
  localparam int unsigned FLAGGED_WIDTH = 4;

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_slot
    logic [CLOSED_WIDTH-1:0] bags_closed;
    logic [FLAGGED_WIDTH-1:0] rows_flagged;
    logic write_error;

    assign slot_load[slot] = stage_start_job && free_slot == slot_t'(slot);
    assign slot_room[slot] = {1'b0, slot_job[slot].seq - ring.complete_head} < complete_size;
    assign slot_commit[slot] = slot_finished[slot] && (halted || slot_room[slot]);
    assign slot_release[slot] = slot_commit[slot];
    assign bags_closed = CLOSED_WIDTH'(events_port0.bags_discarded[slot])
        + CLOSED_WIDTH'(events_port1.bags_discarded[slot])
        + CLOSED_WIDTH'(events_writer.bags_discarded[slot])
        + CLOSED_WIDTH'(events_writer.bags_written[slot]);
    assign rows_flagged = FLAGGED_WIDTH'(events_streamer.rows_flagged[slot])
        + FLAGGED_WIDTH'(events_port0.rows_flagged[slot])
        + FLAGGED_WIDTH'(events_port1.rows_flagged[slot]);
    assign write_error = events_writer.write_error[slot] || events_port0.write_error[slot]
        || events_port1.write_error[slot];

    mk_job_engine_slot #(
        .COUNT_WIDTH  (EVENT_COUNT_WIDTH),
        .CLOSED_WIDTH (CLOSED_WIDTH),
        .FLAGGED_WIDTH(FLAGGED_WIDTH)
    ) accounting (
        .clk(clk),
        .rst_n(rst_n),
        .load(slot_load[slot]),
        .release_slot(slot_release[slot]),
        .scatter(slot_scatter[slot]),
        .bag_count(slot_job[slot].bags),
        .bags_sent(events_streamer.bags_sent[slot]),
        .bags_closed(bags_closed),
        .bags_written(events_writer.bags_written[slot]),
        .rows_flagged(rows_flagged),
        .stream_done(events_streamer.stream_done[slot]),
        .index_error(events_streamer.index_error[slot]),
        .read_error(events_port0.read_error[slot] || events_port1.read_error[slot]),
        .offset_error(events_streamer.offset_error[slot]),
        .array_error(events_streamer.array_error[slot]),
        .write_error(write_error),
        .software_abort(slot_abort[slot]),
        .port_done({events_port1.port_done[slot], events_port0.port_done[slot]}),
        .active(slot_active[slot]),
        .aborted(slot_aborted[slot]),
        .finished(slot_finished[slot]),
        .status(slot_status[slot]),
        .flagged_rows(slot_flagged[slot]),
        .bags_written_count(slot_written[slot])
    );

    always_ff @(posedge clk) begin
      if (slot_load[slot]) slot_job[slot] <= check_job;
    end

    assign jobs.job[slot] = slot_job[slot];
    assign slot_scatter[slot] = writes_rows(slot_job[slot]);
  end

  assign jobs.active  = slot_active;
  assign jobs.aborted = slot_aborted;

  // window entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < WINDOW; entry++) window[entry].state <= ENTRY_DONE;
    end else begin
      if (fetch_now || skip_now) begin
        window[fetch_index] <= '{
            state: skip_now ? ENTRY_DONE : ENTRY_FETCH,
            buffer: allocate_buffer,
            status: STATUS_ABORTED,
            default: '0
        };
      end
      if (read_done) begin
        window[head_index].state <= ENTRY_READY;
        if (held_head_match != '0) begin
          window[head_index].marked <= 1'b1;
          window[head_index].clear_tag <= 1'b1;
        end
      end
      if (abort_mark_entry) window[abort_index].marked <= 1'b1;
      if (abort_eval && abort_request.queue) begin
        for (int entry = 0; entry < WINDOW; entry++) begin
          if (window[entry].state == ENTRY_READY) window[entry].marked <= 1'b1;
          if (window[entry].state == ENTRY_FETCH) begin
            window[entry].marked <= 1'b1;
            window[entry].clear_tag <= 1'b1;
          end
        end
      end
      if (stage_record) begin
        window[check_index].state <= ENTRY_DONE;
        window[check_index].flagged_rows <= '0;
        window[check_index].bags_written <= '0;
        if (stage == STAGE_IDLE) begin
          window[check_index].status <= STATUS_ABORTED;
          window[check_index].cause <= '0;
          window[check_index].irq <= !window[check_index].clear_tag
              && check_descriptor[JOB_WORD_CONTROL][JOB_CONTROL_IRQ_BIT];
          window[check_index].tag <= window[check_index].clear_tag ? '0
              : check_descriptor[JOB_WORD_TAG];
        end else begin
          window[check_index].status <= window[check_index].marked ? STATUS_ABORTED
              : check_cause != '0 ? STATUS_INVALID : STATUS_OK;
          window[check_index].cause <= window[check_index].marked ? '0 : check_cause;
          if (!window[check_index].marked && check_cause == '0 && check_job.adagrad) begin
            window[check_index].bags_written <= check_job.bags;
          end
          window[check_index].irq <= check_job.irq_on_completion;
          window[check_index].tag <= check_job.tag;
        end
      end
      if (stage_start_job) begin
        window[check_index].state <= ENTRY_RUN;
        window[check_index].slot  <= free_slot;
        window[check_index].irq   <= check_job.irq_on_completion;
        window[check_index].tag   <= check_job.tag;
        window[check_index].cause <= '0;
      end
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (slot_commit[slot]) begin
          window[slot_job[slot].seq[WINDOW_WIDTH-1:0]].state <= ENTRY_DONE;
          window[slot_job[slot].seq[WINDOW_WIDTH-1:0]].status <= slot_status[slot];
          window[slot_job[slot].seq[WINDOW_WIDTH-1:0]].flagged_rows <= slot_flagged[slot];
          window[slot_job[slot].seq[WINDOW_WIDTH-1:0]].bags_written <= slot_written[slot];
        end
      end
    end
  end

  // ring pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_seq  <= '0;
      head_seq   <= '0;
      check_seq  <= '0;
      retire_seq <= '0;
    end else if (enable_rise) begin
      fetch_seq  <= '0;
      head_seq   <= '0;
      check_seq  <= '0;
      retire_seq <= '0;
    end else begin
      fetch_seq <= fetch_seq + 32'(fetch_now || skip_now);
      head_seq  <= head_seq + 32'(skip_now || read_done);
      if (stage == STAGE_IDLE && !stage_stall && check_seq != fetch_seq
          && check_state == ENTRY_DONE) begin
        check_seq <= check_seq + 1'b1;
      end else if (stage_record || (stage == STAGE_START && jobs.start_ready)) begin
        check_seq <= check_seq + 1'b1;
      end
      retire_seq <= retire_seq + 32'(retire_write || retire_drop);
    end
  end

  // completion records
  assign retire_done  = retire_seq != check_seq && retire_state == ENTRY_DONE;
  assign head_address = ring.submit_base + address_t'({head_seq[15:0] & submit_mask, 6'b0});

  mk_job_engine_completion completion (
      .clk(clk),
      .rst_n(rst_n),
      .enable_rise(enable_rise),
      .complete_base(ring.complete_base),
      .complete_mask(complete_mask),
      .complete_size(complete_size),
      .complete_head(ring.complete_head),
      .retire_done(retire_done),
      .retire_seq(retire_seq),
      .retire_status(retire_status),
      .retire_cause(window[retire_index].cause),
      .retire_irq(window[retire_index].irq),
      .retire_tag(window[retire_index].tag),
      .retire_flagged_rows(window[retire_index].flagged_rows),
      .retire_bags_written(window[retire_index].bags_written),
      .retire_write(retire_write),
      .retire_drop(retire_drop),
      .fetch_error(read_error),
      .fetch_error_seq(head_seq),
      .fetch_error_address(head_address),
      .completion_write(completion_write),
      .log(log),
      .halted(halted),
      .complete_tail(complete_tail),
      .job_completed(job_completed),
      .job_failed(job_failed),
      .queue_halted(queue_halted),
      .outstanding(completion_outstanding),
      .log_busy(log_busy)
  );

  // ring state
  assign ring.submit_head = head_seq;
  assign ring.complete_tail = complete_tail;
  assign ring.halted = halted;
  assign ring.job_completed = job_completed;
  assign ring.job_failed = job_failed;
  assign ring.queue_halted = queue_halted;
  assign ring.busy = slot_active != '0 || window_count != '0 || outstanding;

  assign outstanding = arvalid || reads_outstanding != '0 || completion_outstanding;
  assign busy = ring.busy || abort_request.valid || ring.enable != enable_q
      || (ring.enable && ring.submit_tail != head_seq) || log_busy || job_completed || job_failed
      || queue_halted;

endmodule
