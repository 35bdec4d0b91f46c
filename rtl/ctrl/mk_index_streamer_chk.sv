module mk_index_streamer_chk
  import mk_pkg::*;
#(
    parameter int unsigned OUTSTANDING_WIDTH = 6
) (
    input logic clk,
    input logic rst_n,

    // read address and data
    input logic           arvalid,
    input logic           arready,
    input axi_id_t        arid,
    input address_t       araddr,
    input logic     [7:0] arlen,
    input logic     [2:0] arsize,
    input logic     [1:0] arburst,
    input logic           rready,
    input logic           enabled,

    // ports
    input logic          [1:0]      header_valid,
    input logic          [1:0]      header_ready,
    input bag_header_t              header0,
    input bag_header_t              header1,
    input logic          [1:0][1:0] record_valid,
    input logic          [1:0]      record_ready,
    input index_record_t            record00,
    input index_record_t            record01,
    input index_record_t            record10,
    input index_record_t            record11,

    // job accounting
    input logic                                         start_valid,
    input logic                                         start_ready,
    input slot_t                                        start_slot,
    input logic  [JOB_SLOTS-1:0]                        active,
    input logic  [JOB_SLOTS-1:0]                        stop,
    input logic  [JOB_SLOTS-1:0]                        retired,
    input logic  [JOB_SLOTS-1:0]                        stream_done,
    input logic  [JOB_SLOTS-1:0][OUTSTANDING_WIDTH-1:0] in_flight,
    input logic                                         burst_end,
    input slot_t                                        arrived_slot,
    input logic                                         array_beat_valid,
    input logic                                         beat_known,
    input logic                                         grant,
    input slot_t                                        granted_slot,

    // queue heads against the bag being formed
    input logic  [1:0] index_pop,
    input slot_t       index_head_slot,
    input logic  [1:0] weight_pop,
    input slot_t       weight_head_slot,
    input slot_t       current_slot,
    input logic        count_pop,
    input slot_t       count_head_slot,
    input slot_t       sequence_slot,

    input logic outstanding,
    input logic busy
);

  // the first edge samples state from before reset
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // read address channel
  read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arid
  ) && $stable(
      arlen
  ));

  read_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      arvalid |-> arlen <= 8'd15 && arsize == 3'd5 && arburst == AXI_BURST_INCR &&
      araddr[4:0] == 5'd0 && 8'(araddr[11:5]) + 8'(arlen) <= 8'd127);

  read_id_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      arvalid |-> arid == CTL_ID_OFFSET || arid == CTL_ID_INDEX || arid == CTL_ID_WEIGHT);

  read_ready_when_running :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) enabled |-> rready);

  read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      array_beat_valid |-> beat_known && in_flight[arrived_slot] != '0);

  // bag headers and records
  header0_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      header_valid[0] && !header_ready[0] |=> header_valid[0] && $stable(
      header0
  ));

  header1_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      header_valid[1] && !header_ready[1] |=> header_valid[1] && $stable(
      header1
  ));

  record0_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      record_valid[0] != 2'b00 && !record_ready[0] |=>
      $stable(
      record_valid[0]
  ) && $stable(
      record00
  ) && $stable(
      record01
  ));

  record1_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      record_valid[1] != 2'b00 && !record_ready[1] |=>
      $stable(
      record_valid[1]
  ) && $stable(
      record10
  ) && $stable(
      record11
  ));

  record0_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      record_valid[0] != 2'b10 && (record_valid[0] != 2'b11 || !record00.last));

  record1_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      record_valid[1] != 2'b10 && (record_valid[1] != 2'b11 || !record10.last));

  terminate_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (!record00.terminate || record00.last || record_valid[0] == 2'b00) &&
      (!record01.terminate || record01.last || record_valid[0] != 2'b11) &&
      (!record10.terminate || record10.last || record_valid[1] == 2'b00) &&
      (!record11.terminate || record11.last || record_valid[1] != 2'b11));

  header_of_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (!header_valid[0] || active[header0.slot]) && (!header_valid[1] || active[header1.slot]));

  // job order and accounting
  start_of_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      start_valid && start_ready |-> active[start_slot]);

  one_retire_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
      retired
  ) && $onehot0(
      stream_done
  ));

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_slot
    retire_without_reads :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        retired[slot] |-> in_flight[slot] == '0);

    reads_counted :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        grant && granted_slot == slot_t'(slot) |-> ~&in_flight[slot]);
  end

  read_returns_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      burst_end |-> in_flight[arrived_slot] != '0);

  no_read_for_stopped_job :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) grant |-> !stop[granted_slot]);

  records_from_own_job :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (index_pop == 2'd0 || index_head_slot == current_slot) &&
      (weight_pop == 2'd0 || weight_head_slot == current_slot));

  counts_from_own_job :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      count_pop |-> count_head_slot == sequence_slot);

  activity :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) outstanding |-> busy);

endmodule

bind mk_index_streamer mk_index_streamer_chk #(
    .OUTSTANDING_WIDTH(OUTSTANDING_WIDTH)
) u_mk_index_streamer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(array_read.arvalid),
    .arready(array_read.arready),
    .arid(array_read.arid),
    .araddr(array_read.araddr),
    .arlen(array_read.arlen),
    .arsize(array_read.arsize),
    .arburst(array_read.arburst),
    .rready(array_read.rready),
    .enabled(enabled),
    .header_valid({port1.header_valid, port0.header_valid}),
    .header_ready({port1.header_ready, port0.header_ready}),
    .header0(port0.header),
    .header1(port1.header),
    .record_valid({port1.record_valid, port0.record_valid}),
    .record_ready({port1.record_ready, port0.record_ready}),
    .record00(port0.record[0]),
    .record01(port0.record[1]),
    .record10(port1.record[0]),
    .record11(port1.record[1]),
    .start_valid(jobs.start_valid),
    .start_ready(jobs.start_ready),
    .start_slot(jobs.start_slot),
    .active(jobs.active),
    .stop(stop),
    .retired(retired),
    .stream_done(events.stream_done),
    .in_flight({in_flight[3], in_flight[2], in_flight[1], in_flight[0]}),
    .burst_end(burst_end),
    .arrived_slot(arrived_slot),
    .array_beat_valid(array_beat_valid),
    .beat_known(beat_known),
    .grant(|reserve),
    .granted_slot(granted_slot),
    .index_pop(index_pop),
    .index_head_slot(u_index_queue.head0.slot),
    .weight_pop(weight_pop),
    .weight_head_slot(u_weight_queue.head0.slot),
    .current_slot(u_former.current.slot),
    .count_pop(count_pop),
    .count_head_slot(u_count_queue.head0.slot),
    .sequence_slot(sequence_slot),
    .outstanding(outstanding),
    .busy(busy)
);
