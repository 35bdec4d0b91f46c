module mk_port
  import mk_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    mk_bag_if.port bags,
    mk_job_if.unit jobs,
    mk_axi_read_if.manager axi,
    mk_axi_write_if.manager axi_write,
    mk_drain_if.source drain,
    mk_cache_control_if.port cache_control,
    mk_cache_if.port cache,
    mk_job_event_if.source events,
    mk_log_if.source log,
    mk_log_if.source write_log,
    mk_counter_if.source counters,
    output logic busy
);

  mk_open_if claim ();
  mk_row_if rows ();
  mk_row_if table_rows ();
  mk_beat_if beats ();
  mk_step_if steps ();
  mk_job_event_if row_addr_events ();
  mk_job_event_if rob_events ();
  mk_job_event_if reduce_events ();
  mk_job_event_if writer_events ();
  mk_counter_if rob_counters ();
  mk_counter_if writer_counters ();
  mk_close_if close ();
  mk_row_drain_if row_drain ();
  mk_update_status_if update_status ();

  logic row_addr_busy;
  logic rob_busy;
  logic unpack_busy;
  logic reduce_busy;
  logic writer_busy;
  logic update_table_busy;
  logic [JOB_SLOTS-1:0] table_port_done;
  logic table_port_idle;
  logic occurrence_valid;
  logic occurrence_ready;
  row_request_t occurrence;
  address_t occurrence_gradient;
  address_t occurrence_momentum;

  // rows, reads, steps
  mk_row_addr #(
      .PORT_INDEX(PORT_INDEX)
  ) u_row_addr (
      .clk(clk),
      .rst_n(rst_n),
      .bags(bags),
      .jobs(jobs),
      .open(claim),
      .row(rows),
      .occurrence_valid(occurrence_valid),
      .occurrence_ready(occurrence_ready),
      .occurrence(occurrence),
      .occurrence_gradient(occurrence_gradient),
      .occurrence_momentum(occurrence_momentum),
      .table_row(table_rows),
      .cache_control(cache_control),
      .events(row_addr_events),
      .busy(row_addr_busy)
  );

  mk_rob #(
      .ENTRIES(ROB_ENTRIES),
      .BEAT_SLOTS(BEAT_SLOTS),
      .IDS(READ_IDS),
      .READS_PER_ID(READS_PER_ID),
      .PORT_INDEX(PORT_INDEX)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .row(rows),
      .axi(axi),
      .beat(beats),
      .jobs(jobs),
      .events(rob_events),
      .log(log),
      .counters(rob_counters),
      .cache(cache),
      .cache_enable(cache_control.enable),
      .busy(rob_busy)
  );

  mk_unpack u_unpack (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beats),
      .jobs (jobs),
      .step (steps),
      .busy (unpack_busy)
  );

  mk_reduce u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .step(steps),
      .open(claim),
      .jobs(jobs),
      .drain(drain),
      .close(close),
      .row_drain(row_drain),
      .status(update_status),
      .events(reduce_events),
      .busy(reduce_busy)
  );

  // Write path clock. The update table and the row writer have work only in a scatter-add or
  // adagrad job, which holds the only active slot from its start to its record, and their own busy
  // and valid inputs cover the cycles around it.
  logic [JOB_SLOTS-1:0] write_slots;
  logic write_wake;
  logic write_enable;
  logic write_clk;

  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      write_slots[slot] = jobs.active[slot] && writes_rows(jobs.job[slot]);
    end
  end

  assign write_wake = occurrence_valid || update_status.occurrence_valid || row_drain.row_valid ||
      row_drain.word_valid || axi_write.bvalid;
  assign write_enable = !rst_n || write_slots != '0 || write_wake || update_table_busy ||
      writer_busy;

  mk_clock_gate u_write_gate (
      .clk(clk),
      .enable(write_enable),
      .test_enable(1'b0),
      .gated_clk(write_clk)
  );

  // scatter-add row updates
  // The table waits for the rest of the port to empty before it reports the job done, so its
  // idle input leaves out its own busy and the address generator's.
  assign table_port_idle = !rob_busy && !unpack_busy && !reduce_busy && !writer_busy;

  mk_update_table u_update_table (
      .clk(write_clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .occurrence_valid(occurrence_valid),
      .occurrence_ready(occurrence_ready),
      .occurrence(occurrence),
      .occurrence_gradient(occurrence_gradient),
      .occurrence_momentum(occurrence_momentum),
      .row(table_rows),
      .close(close),
      .status(update_status),
      .port_idle(table_port_idle),
      .port_done(table_port_done),
      .busy(update_table_busy)
  );

  mk_row_writer #(
      .PORT_INDEX(PORT_INDEX)
  ) u_row_writer (
      .clk(write_clk),
      .rst_n(rst_n),
      .drain(row_drain),
      .jobs(jobs),
      .axi(axi_write),
      .status(update_status),
      .events(writer_events),
      .log(write_log),
      .counters(writer_counters),
      .busy(writer_busy)
  );

  // job events of the four sources, counts add and pulses merge
  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      events.bags_sent[slot] = row_addr_events.bags_sent[slot] + rob_events.bags_sent[slot] +
          reduce_events.bags_sent[slot] + writer_events.bags_sent[slot];
      events.bags_discarded[slot] = row_addr_events.bags_discarded[slot] +
          rob_events.bags_discarded[slot] + reduce_events.bags_discarded[slot] +
          writer_events.bags_discarded[slot];
      events.bags_written[slot] = row_addr_events.bags_written[slot] +
          rob_events.bags_written[slot] + reduce_events.bags_written[slot] +
          writer_events.bags_written[slot];
      events.rows_flagged[slot] = row_addr_events.rows_flagged[slot] +
          rob_events.rows_flagged[slot] + reduce_events.rows_flagged[slot] +
          writer_events.rows_flagged[slot];
    end
  end

  assign events.index_error = row_addr_events.index_error | rob_events.index_error |
      reduce_events.index_error | writer_events.index_error;
  assign events.read_error = row_addr_events.read_error | rob_events.read_error |
      reduce_events.read_error | writer_events.read_error;
  assign events.write_error = row_addr_events.write_error | rob_events.write_error |
      reduce_events.write_error | writer_events.write_error;
  assign events.stream_done = row_addr_events.stream_done | rob_events.stream_done |
      reduce_events.stream_done | writer_events.stream_done;
  assign events.offset_error = row_addr_events.offset_error | rob_events.offset_error |
      reduce_events.offset_error | writer_events.offset_error;
  assign events.array_error = row_addr_events.array_error | rob_events.array_error |
      reduce_events.array_error | writer_events.array_error;
  assign events.port_done = row_addr_events.port_done | rob_events.port_done |
      reduce_events.port_done | writer_events.port_done | table_port_done;

  // counters
  assign counters.read_beat = rob_counters.read_beat | writer_counters.read_beat;
  assign counters.cache_hit = rob_counters.cache_hit | writer_counters.cache_hit;
  assign counters.coalesced = rob_counters.coalesced | writer_counters.coalesced;
  assign counters.stall = rob_counters.stall | writer_counters.stall;
  assign counters.row_written = rob_counters.row_written | writer_counters.row_written;

  // the update table, the gradient buffer in the reduction datapath and the writes outstanding
  // keep the port clock running until the last write response is in
  assign busy = row_addr_busy || rob_busy || unpack_busy || reduce_busy || writer_busy ||
      update_table_busy;

endmodule
