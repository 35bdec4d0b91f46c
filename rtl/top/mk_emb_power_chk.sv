module mk_emb_power_chk
  import mk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [POWER_UNITS-1:0] unit_enable,
    input logic                   control_enable,

    // job engine
    input logic abort_valid,
    input logic doorbell_pending,
    input logic table_response_valid,
    input logic descriptor_rvalid,
    input logic completion_bvalid,
    input logic engine_outstanding,
    input logic engine_events,
    input logic engine_pulses,
    input logic engine_log_valid,
    input logic table_request_valid,
    input logic start_valid,
    input logic descriptor_arvalid,
    input logic completion_awvalid,
    input logic completion_wvalid,

    // index streamer
    input logic array_rvalid,
    input logic streamer_outstanding,
    input logic streamer_events,
    input logic streamer_log_valid,
    input logic array_arvalid,
    input logic [1:0] bags_valid,

    // gather ports
    input logic [1:0] row_arvalid,
    input logic [1:0] row_arready,
    input logic [1:0] row_rvalid,
    input logic [1:0] row_rready,
    input logic [1:0] row_rlast,
    input logic [1:0] port_events,
    input logic [1:0] port_log_valid,
    input logic [1:0] port_counters,
    input logic [1:0] drain_bag_valid,
    input logic       empty_bag_valid,
    input logic [1:0] drain_word_valid,
    input logic       invalidate,
    input logic [1:0] port_busy,

    // row writes
    input logic [1:0] row_awvalid,
    input logic [1:0] row_awready,
    input logic [1:0] row_wvalid,
    input logic [1:0] row_bvalid,
    input logic [1:0] row_bready,
    input logic [1:0] write_log_valid,
    input logic [1:0] write_enable,
    input logic [1:0] write_events,

    // hot-row cache
    input logic [1:0] cache_lookup_valid,
    input logic [1:0] cache_fill_valid,
    input logic [1:0] cache_result_valid,
    input logic       way_change,

    // output writer
    input logic output_bvalid,
    input logic writer_outstanding,
    input logic writer_events,
    input logic writer_log_valid,
    input logic output_awvalid,
    input logic output_wvalid,

    // control manager pins
    input logic mc_arvalid,
    input logic mc_arready,
    input logic mc_rvalid,
    input logic mc_rready,
    input logic mc_rlast,
    input logic mc_awvalid,
    input logic mc_awready,
    input logic mc_wvalid,
    input logic mc_bvalid,
    input logic mc_bready,

    // q-channel and the activity it waits for
    input logic qacceptn,
    input logic jobs_active,
    input logic [JOB_SLOTS-1:0] slot_active,
    input job_t slot_job[JOB_SLOTS],
    input logic posted_waiting,
    input logic psel,
    input logic pready
);

  localparam int unsigned COUNT_WIDTH = 12;

  // responses due, counted at the pins independently of the units
  logic [1:0][COUNT_WIDTH-1:0] row_reads_due;
  logic [1:0][COUNT_WIDTH-1:0] row_writes_due;
  logic [COUNT_WIDTH-1:0] control_reads_due;
  logic [COUNT_WIDTH-1:0] control_writes_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_reads_due <= '0;
      row_writes_due <= '0;
      control_reads_due <= '0;
      control_writes_due <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        row_reads_due[port] <= row_reads_due[port]
            + COUNT_WIDTH'(row_arvalid[port] && row_arready[port])
            - COUNT_WIDTH'(row_rvalid[port] && row_rready[port] && row_rlast[port]);
        row_writes_due[port] <= row_writes_due[port]
            + COUNT_WIDTH'(row_awvalid[port] && row_awready[port])
            - COUNT_WIDTH'(row_bvalid[port] && row_bready[port]);
      end
      control_reads_due <= control_reads_due + COUNT_WIDTH'(mc_arvalid && mc_arready)
          - COUNT_WIDTH'(mc_rvalid && mc_rready && mc_rlast);
      control_writes_due <= control_writes_due + COUNT_WIDTH'(mc_awvalid && mc_awready)
          - COUNT_WIDTH'(mc_bvalid && mc_bready);
    end
  end

  // inputs and pending responses of each unit
  logic engine_arriving;
  logic streamer_arriving;
  logic [1:0] port_arriving;
  logic writer_arriving;
  logic control_arriving;
  logic cache_arriving;

  assign engine_arriving = abort_valid || doorbell_pending || table_response_valid
      || descriptor_rvalid || completion_bvalid || engine_outstanding || engine_events;
  assign streamer_arriving = start_valid || array_rvalid || streamer_outstanding;
  assign writer_arriving = drain_bag_valid != '0 || empty_bag_valid || drain_word_valid != '0
      || output_bvalid || writer_outstanding;
  assign control_arriving = descriptor_arvalid || array_arvalid || completion_awvalid
      || completion_wvalid || output_awvalid || output_wvalid || mc_rvalid || mc_bvalid
      || control_reads_due != '0 || control_writes_due != '0;

  assign cache_arriving = cache_lookup_valid != '0 || cache_fill_valid != '0 || invalidate
      || way_change;

  for (genvar port = 0; port < 2; port++) begin : g_port_arriving
    assign port_arriving[port] = bags_valid[port] || row_rvalid[port] || invalidate
        || row_reads_due[port] != '0 || cache_result_valid[port] || row_bvalid[port]
        || row_writes_due[port] != '0;
  end

  // outputs that a stopped unit would hold and repeat
  logic engine_leaving;
  logic streamer_leaving;
  logic [1:0] port_leaving;
  logic writer_leaving;
  logic control_leaving;

  assign engine_leaving = engine_pulses || engine_log_valid || table_request_valid || start_valid
      || descriptor_arvalid || completion_awvalid || completion_wvalid;
  assign streamer_leaving = streamer_events || streamer_log_valid || array_arvalid
      || bags_valid != '0 || empty_bag_valid;
  assign writer_leaving = writer_events || writer_log_valid || output_awvalid || output_wvalid;
  assign control_leaving = mc_arvalid || mc_awvalid || mc_wvalid;

  for (genvar port = 0; port < 2; port++) begin : g_port_leaving
    assign port_leaving[port] = row_arvalid[port] || port_events[port] || port_log_valid[port]
        || port_counters[port] || drain_bag_valid[port] || drain_word_valid[port]
        || cache_lookup_valid[port] || cache_fill_valid[port] || row_awvalid[port]
        || row_wvalid[port] || write_log_valid[port];
  end

  // no transfer or response reaches a unit whose clock is off
  engine_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_arriving |-> unit_enable[UNIT_JOB_ENGINE]);

  streamer_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      streamer_arriving |-> unit_enable[UNIT_STREAMER]);

  port0_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_arriving[0] |-> unit_enable[UNIT_PORT0]);

  port1_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_arriving[1] |-> unit_enable[UNIT_PORT1]);

  cache_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n) cache_arriving |-> unit_enable[UNIT_CACHE]);

  writer_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_arriving |-> unit_enable[UNIT_WRITER]);

  control_clock_on_input :
  assert property (@(posedge clk) disable iff (!rst_n) control_arriving |-> control_enable);

  // a unit whose clock is off drives no valid and no event
  engine_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_JOB_ENGINE] |-> !engine_leaving);

  streamer_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_STREAMER] |-> !streamer_leaving);

  port0_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_PORT0] |-> !port_leaving[0]);

  port1_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_PORT1] |-> !port_leaving[1]);

  cache_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_CACHE] |-> cache_result_valid == '0);

  writer_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !unit_enable[UNIT_WRITER] |-> !writer_leaving);

  control_quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !control_enable |-> !control_leaving);

  // row writes against port clock and q-channel
  port0_busy_with_writes :
  assert property (@(posedge clk) disable iff (!rst_n) row_writes_due[0] != '0 |-> port_busy[0]);

  port1_busy_with_writes :
  assert property (@(posedge clk) disable iff (!rst_n) row_writes_due[1] != '0 |-> port_busy[1]);

  port0_clock_on_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) row_bvalid[0] |-> unit_enable[UNIT_PORT0]);

  port1_clock_on_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) row_bvalid[1] |-> unit_enable[UNIT_PORT1]);

  // The update table and row writer of a port see no clock edge while only gather jobs hold
  // slots. Their clock gate is checked at its enable, which the gate samples at each edge.
  logic [JOB_SLOTS-1:0] slot_writes;
  logic gather_only;

  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) slot_writes[slot] = writes_rows(slot_job[slot]);
  end

  assign gather_only = slot_active != '0 && (slot_active & slot_writes) == '0;

  for (genvar port = 0; port < 2; port++) begin : g_write_path
    write_path_off_in_gather :
    assert property (@(posedge clk) disable iff (!rst_n) gather_only |-> !write_enable[port]);

    write_path_on_response :
    assert property (@(posedge clk) disable iff (!rst_n) row_bvalid[port] |-> write_enable[port]);

    write_path_quiet_when_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        !write_enable[port] |-> !row_awvalid[port] && !row_wvalid[port] && !write_log_valid[port]
        && !write_events[port]);
  end

  // Stopped and its acceptance are checked at the pins and the job slots, apart from the power
  // controller's own quiet term.
  logic was_running;
  logic pins_quiet;
  logic block_quiet;

  always_ff @(posedge clk) was_running <= rst_n;

  assign pins_quiet = row_reads_due == '0 && row_writes_due == '0 && control_reads_due == '0
      && control_writes_due == '0 && row_arvalid == '0 && row_awvalid == '0 && row_wvalid == '0
      && !mc_arvalid && !mc_awvalid && !mc_wvalid;
  assign block_quiet = pins_quiet && !jobs_active && !posted_waiting;

  stopped_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> block_quiet && !pready);

  accepted_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) && was_running |-> $past(
      block_quiet && !psel
  ));

  // idle units are gated at the reset value of CLOCK_GATING
  for (genvar unit = 0; unit < POWER_UNITS; unit++) begin : g_cover
    unit_gated :
    cover property (@(posedge clk) disable iff (!rst_n) !unit_enable[unit]);
  end

endmodule

bind mk_emb mk_emb_power_chk u_mk_emb_power_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unit_enable(unit_enable),
    .control_enable(control_enable),
    .abort_valid(abort_request.valid),
    .doorbell_pending(doorbell_pending),
    .table_response_valid(table_port.response_valid),
    .descriptor_rvalid(descriptor_read.rvalid),
    .completion_bvalid(completion_write.bvalid),
    .engine_outstanding(engine_outstanding),
    .engine_events(|{events_streamer.bags_sent, events_streamer.bags_discarded,
                     events_streamer.bags_written, events_streamer.rows_flagged,
                     events_streamer.index_error, events_streamer.read_error,
                     events_streamer.write_error, events_streamer.stream_done,
                     events_streamer.offset_error, events_streamer.array_error,
                     events_port0.bags_sent, events_port0.bags_discarded,
                     events_port0.bags_written, events_port0.rows_flagged,
                     events_port0.index_error, events_port0.read_error,
                     events_port0.write_error, events_port0.stream_done,
                     events_port0.offset_error, events_port0.array_error,
                     events_port1.bags_sent, events_port1.bags_discarded,
                     events_port1.bags_written, events_port1.rows_flagged,
                     events_port1.index_error, events_port1.read_error,
                     events_port1.write_error, events_port1.stream_done,
                     events_port1.offset_error, events_port1.array_error,
                     events_writer.bags_sent, events_writer.bags_discarded,
                     events_writer.bags_written, events_writer.rows_flagged,
                     events_writer.index_error, events_writer.read_error,
                     events_writer.write_error, events_writer.stream_done,
                     events_writer.offset_error, events_writer.array_error,
                     events_port0.port_done, events_port1.port_done}),
    .engine_pulses(ring.job_completed || ring.job_failed || ring.queue_halted),
    .engine_log_valid(log_engine.valid),
    .table_request_valid(table_port.request_valid),
    .start_valid(jobs.start_valid),
    .descriptor_arvalid(descriptor_read.arvalid),
    .completion_awvalid(completion_write.awvalid),
    .completion_wvalid(completion_write.wvalid),
    .array_rvalid(array_read.rvalid),
    .streamer_outstanding(streamer_outstanding),
    .streamer_events(|{events_streamer.bags_sent, events_streamer.bags_discarded,
                       events_streamer.bags_written, events_streamer.rows_flagged,
                       events_streamer.index_error, events_streamer.read_error,
                       events_streamer.write_error, events_streamer.stream_done,
                       events_streamer.offset_error, events_streamer.array_error}),
    .streamer_log_valid(log_streamer.valid),
    .array_arvalid(array_read.arvalid),
    .bags_valid({
      bags1.header_valid || bags1.record_valid != '0, bags0.header_valid || bags0.record_valid != '0
    }),
    .row_arvalid({m1_arvalid, m0_arvalid}),
    .row_arready({m1_arready, m0_arready}),
    .row_rvalid({m1_rvalid, m0_rvalid}),
    .row_rready({m1_rready, m0_rready}),
    .row_rlast({m1_rlast, m0_rlast}),
    .port_events({
      |{events_port1.bags_sent, events_port1.bags_discarded, events_port1.bags_written,
        events_port1.rows_flagged, events_port1.index_error, events_port1.read_error,
        events_port1.write_error, events_port1.stream_done, events_port1.offset_error,
        events_port1.array_error, events_port1.port_done},
      |{events_port0.bags_sent, events_port0.bags_discarded, events_port0.bags_written,
        events_port0.rows_flagged, events_port0.index_error, events_port0.read_error,
        events_port0.write_error, events_port0.stream_done, events_port0.offset_error,
        events_port0.array_error, events_port0.port_done}
    }),
    .port_log_valid({log_port1.valid, log_port0.valid}),
    .port_counters({
      |{counters_port1.read_beat, counters_port1.cache_hit, counters_port1.coalesced,
        counters_port1.stall, counters_port1.row_written},
      |{counters_port0.read_beat, counters_port0.cache_hit, counters_port0.coalesced,
        counters_port0.stall, counters_port0.row_written}
    }),
    .drain_bag_valid({drain1.bag_valid, drain0.bag_valid}),
    .empty_bag_valid(empty_bags.header_valid),
    .drain_word_valid({drain1.word_valid, drain0.word_valid}),
    .invalidate(cache_control.invalidate),
    .port_busy({port1_busy, port0_busy}),
    .row_awvalid({m1_awvalid, m0_awvalid}),
    .row_awready({m1_awready, m0_awready}),
    .row_wvalid({m1_wvalid, m0_wvalid}),
    .row_bvalid({m1_bvalid, m0_bvalid}),
    .row_bready({m1_bready, m0_bready}),
    .write_log_valid({log_row_write1.valid, log_row_write0.valid}),
    .write_enable({port1.write_enable, port0.write_enable}),
    .write_events({
      |{port1.writer_events.bags_sent, port1.writer_events.rows_flagged,
        port1.writer_events.read_error, port1.writer_events.write_error,
        port1.writer_events.port_done, port1.table_port_done,
        port1.writer_counters.row_written},
      |{port0.writer_events.bags_sent, port0.writer_events.rows_flagged,
        port0.writer_events.read_error, port0.writer_events.write_error,
        port0.writer_events.port_done, port0.table_port_done,
        port0.writer_counters.row_written}
    }),
    .cache_lookup_valid({cache1.lookup_valid, cache0.lookup_valid}),
    .cache_fill_valid({cache1.fill_valid, cache0.fill_valid}),
    .cache_result_valid({cache1.result_valid, cache0.result_valid}),
    .way_change(cache_control.way_change_busy),
    .output_bvalid(output_write.bvalid),
    .writer_outstanding(writer_outstanding),
    .writer_events(|{events_writer.bags_sent, events_writer.bags_discarded,
                     events_writer.bags_written, events_writer.rows_flagged,
                     events_writer.index_error, events_writer.read_error,
                     events_writer.write_error, events_writer.stream_done,
                     events_writer.offset_error, events_writer.array_error}),
    .writer_log_valid(log_writer.valid),
    .output_awvalid(output_write.awvalid),
    .output_wvalid(output_write.wvalid),
    .mc_arvalid(mc_arvalid),
    .mc_arready(mc_arready),
    .mc_rvalid(mc_rvalid),
    .mc_rready(mc_rready),
    .mc_rlast(mc_rlast),
    .mc_awvalid(mc_awvalid),
    .mc_awready(mc_awready),
    .mc_wvalid(mc_wvalid),
    .mc_bvalid(mc_bvalid),
    .mc_bready(mc_bready),
    .qacceptn(qacceptn),
    .jobs_active(jobs.active != '0),
    .slot_active(jobs.active),
    .slot_job(jobs.job),
    .posted_waiting(ring.enable && ring.submit_tail != ring.submit_head),
    .psel(psel),
    .pready(pready)
);
