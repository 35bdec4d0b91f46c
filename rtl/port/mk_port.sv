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
    mk_drain_if.source drain,
    mk_cache_control_if.port cache_control,
    mk_cache_if.port cache,
    mk_job_event_if.source events,
    mk_log_if.source log,
    mk_counter_if.source counters,
    output logic busy
);

  mk_open_if claim ();
  mk_row_if rows ();
  mk_beat_if beats ();
  mk_step_if steps ();
  mk_job_event_if row_addr_events ();
  mk_job_event_if rob_events ();
  mk_job_event_if reduce_events ();
  mk_counter_if rob_counters ();

  logic row_addr_busy;
  logic rob_busy;
  logic unpack_busy;
  logic reduce_busy;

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
      .events(reduce_events),
      .busy(reduce_busy)
  );

  // job events of the three sources, counts add and pulses merge
  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      events.bags_sent[slot] = row_addr_events.bags_sent[slot] + rob_events.bags_sent[slot] +
          reduce_events.bags_sent[slot];
      events.bags_discarded[slot] = row_addr_events.bags_discarded[slot] +
          rob_events.bags_discarded[slot] + reduce_events.bags_discarded[slot];
      events.bags_written[slot] = row_addr_events.bags_written[slot] +
          rob_events.bags_written[slot] + reduce_events.bags_written[slot];
      events.rows_flagged[slot] = row_addr_events.rows_flagged[slot] +
          rob_events.rows_flagged[slot] + reduce_events.rows_flagged[slot];
    end
  end

  assign events.index_error = row_addr_events.index_error | rob_events.index_error |
      reduce_events.index_error;
  assign events.read_error = row_addr_events.read_error | rob_events.read_error |
      reduce_events.read_error;
  assign events.write_error = row_addr_events.write_error | rob_events.write_error |
      reduce_events.write_error;
  assign events.stream_done = row_addr_events.stream_done | rob_events.stream_done |
      reduce_events.stream_done;
  assign events.offset_error = row_addr_events.offset_error | rob_events.offset_error |
      reduce_events.offset_error;
  assign events.array_error = row_addr_events.array_error | rob_events.array_error |
      reduce_events.array_error;

  // counters
  assign counters.read_beat = rob_counters.read_beat;
  assign counters.cache_hit = rob_counters.cache_hit;
  assign counters.coalesced = rob_counters.coalesced;
  assign counters.stall = rob_counters.stall;

  assign busy = row_addr_busy || rob_busy || unpack_busy || reduce_busy;

endmodule
