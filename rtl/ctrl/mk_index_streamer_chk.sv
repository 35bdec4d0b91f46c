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

    // scatter-add path
    input logic [JOB_SLOTS-1:0] scatter,
    input logic [1:0] gather_active,
    input logic [1:0] scatter_header_valid,
    input logic [1:0][1:0] scatter_record_valid,
    input logic scatter_idle,
    input logic [1:0] adagrad_active,
    input logic group_load,
    input logic [1:0] group_valid,
    input logic [1:0] group_port,
    input logic [1:0][ROW_COUNT_WIDTH-1:0] group_row,

    input logic outstanding,
    input logic busy
);

  // read address channel
  read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arid
  ) && $stable(
      arlen
  ));

  read_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen <= 8'd15 && arsize == 3'd5 && arburst == AXI_BURST_INCR &&
      araddr[4:0] == 5'd0 && 8'(araddr[11:5]) + 8'(arlen) <= 8'd127);

  read_id_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == CTL_ID_OFFSET || arid == CTL_ID_INDEX || arid == CTL_ID_WEIGHT);

  read_ready_when_running :
  assert property (@(posedge clk) disable iff (!rst_n) enabled |-> rready);

  read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_beat_valid |-> beat_known && in_flight[arrived_slot] != '0);

  // bag headers and records
  header0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid[0] && !header_ready[0] |=> header_valid[0] && $stable(
      header0
  ));

  header1_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid[1] && !header_ready[1] |=> header_valid[1] && $stable(
      header1
  ));

  record0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[0] != 2'b00 && !record_ready[0] |=>
      $stable(
      record_valid[0]
  ) && $stable(
      record00
  ) && $stable(
      record01
  ));

  record1_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[1] != 2'b00 && !record_ready[1] |=>
      $stable(
      record_valid[1]
  ) && $stable(
      record10
  ) && $stable(
      record11
  ));

  record0_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[0] != 2'b10 && (record_valid[0] != 2'b11 || !record00.last));

  record1_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid[1] != 2'b10 && (record_valid[1] != 2'b11 || !record10.last));

  terminate_ends_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!record00.terminate || record00.last || record_valid[0] == 2'b00) &&
      (!record01.terminate || record01.last || record_valid[0] != 2'b11) &&
      (!record10.terminate || record10.last || record_valid[1] == 2'b00) &&
      (!record11.terminate || record11.last || record_valid[1] != 2'b11));

  header_of_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!header_valid[0] || active[header0.slot]) && (!header_valid[1] || active[header1.slot]));

  // job order and accounting
  start_of_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && start_ready |-> active[start_slot]);

  one_retire_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retired) && $onehot0(stream_done));

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_slot
    retire_without_reads :
    assert property (@(posedge clk) disable iff (!rst_n) retired[slot] |-> in_flight[slot] == '0);

    reads_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant && granted_slot == slot_t'(slot) |-> ~&in_flight[slot]);
  end

  read_returns_counted :
  assert property (@(posedge clk) disable iff (!rst_n) burst_end |-> in_flight[arrived_slot] != '0);

  no_read_for_stopped_job :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !stop[granted_slot]);

  records_from_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (index_pop == 2'd0 || index_head_slot == current_slot) &&
      (weight_pop == 2'd0 || weight_head_slot == current_slot));

  counts_from_own_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_pop |-> count_head_slot == sequence_slot);

  activity :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> busy);

  // scatter-add streams
  bag_header_t   header[2];
  index_record_t record[2] [2];

  assign header[0] = header0;
  assign header[1] = header1;
  assign record[0][0] = record00;
  assign record[0][1] = record01;
  assign record[1][0] = record10;
  assign record[1][1] = record11;

  logic [JOB_SLOTS-1:0][1:0] stream_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_ended <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (scatter_header_valid[port] && header_ready[port] && header[port].stream_end) begin
          stream_ended[header[port].slot][port] <= 1'b1;
        end
      end
      if (start_valid && start_ready) stream_ended[start_slot] <= '0;
    end
  end

  // rows expected on each port, in the order the indices were taken
  logic [ROW_COUNT_WIDTH-1:0] expected_rows[2][$];
  logic [2:0] open_bags[2];
  logic [BAG_NUMBER_WIDTH-1:0] last_number[2];
  logic [1:0] numbered;
  logic [1:0] ending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 2; port++) begin
        expected_rows[port].delete();
        open_bags[port] <= '0;
      end
      numbered <= '0;
      ending   <= '0;
    end else begin
      if (group_load) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (group_valid[lane]) expected_rows[group_port[lane]].push_back(group_row[lane]);
        end
      end
      for (int port = 0; port < 2; port++) begin
        logic [2:0] change;
        change = 3'(scatter_header_valid[port] && header_ready[port]);
        if (scatter_header_valid[port] && header_ready[port]) begin
          if (header[port].stream_end) begin
            numbered[port] <= 1'b0;
            ending[port]   <= 1'b1;
          end else begin
            numbered[port] <= 1'b1;
            last_number[port] <= header[port].number;
          end
        end
        if (record_ready[port]) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (scatter_record_valid[port][lane]) begin
              if (record[port][lane].last) change -= 3'd1;
              if (record[port][lane].terminate) ending[port] <= 1'b0;
              if (!record[port][lane].terminate) begin
                assert (expected_rows[port].size() != 0 &&
                        expected_rows[port][0] == record[port][lane].row)
                else $error("scatter record on port %0d out of index order", port);
                if (expected_rows[port].size() != 0) void'(expected_rows[port].pop_front());
              end
            end
          end
        end
        open_bags[port] <= open_bags[port] + change;
      end
    end
  end

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_scatter_slot
    stream_end_at_retire :
    assert property (@(posedge clk) disable iff (!rst_n)
        retired[slot] && scatter[slot] |-> stream_ended[slot] == 2'b11);
  end

  // once the scatter-add path is idle, every header has had its last and every row has gone
  bags_closed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      scatter_idle |-> open_bags[0] == '0 && open_bags[1] == '0 &&
      expected_rows[0].size() == 0 && expected_rows[1].size() == 0);

  // every scatter-add record goes to the port of its row
  logic [1:0][1:0] port_matches;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      for (int lane = 0; lane < 2; lane++) begin
        port_matches[port][lane] = !scatter_record_valid[port][lane] ||
            record[port][lane].terminate || row_port(64'(record[port][lane].row)) == 1'(port);
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_scatter_port
    paths_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(gather_active[port] && (scatter_header_valid[port] ||
                                  scatter_record_valid[port] != 2'b00)));

    adagrad_path_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        adagrad_active[port] |-> !gather_active[port] && !scatter_header_valid[port] &&
        scatter_record_valid[port] == 2'b00);

    scatter_header_of_scatter_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_header_valid[port] |-> scatter[header[port].slot] &&
        (header[port].stream_end || header[port].count != '0));

    bag_numbers_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_header_valid[port] && header_ready[port] && !header[port].stream_end &&
        numbered[port] |-> header[port].number > last_number[port]);

    // a record needs its bag header no later than itself, and each header gets one last
    record_after_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_record_valid[port] != 2'b00 && record_ready[port] |->
        open_bags[port] != '0 || (scatter_header_valid[port] && header_ready[port]));

    // each open bag has a record in the port queue or the record register
    open_bags_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) open_bags[port] <= 3'd5);

    scatter_record_port :
    assert property (@(posedge clk) disable iff (!rst_n) &port_matches[port]);

    scatter_records_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(scatter_record_valid[port][0] && record[port][0].out_of_range) &&
        !(scatter_record_valid[port][1] && record[port][1].out_of_range));

    stream_end_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_header_valid[port] && header[port].stream_end |->
        !stream_ended[header[port].slot][port]);

    // the terminate record follows every bag of the job, and no bag follows the stream end
    terminate_after_stream_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_record_valid[port] != 2'b00 && record_ready[port] && record[port][0].terminate |->
        ending[port] && open_bags[port] == 3'd1 && scatter_record_valid[port] == 2'b01);

    no_bag_after_stream_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        scatter_header_valid[port] && header_ready[port] |-> !ending[port]);
  end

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
    .burst_end(u_read.burst_end),
    .arrived_slot(arrived_slot),
    .array_beat_valid(array_beat_valid),
    .beat_known(beat_known),
    .grant(|reserve),
    .granted_slot(u_read.granted_slot),
    .index_pop(index_pop),
    .index_head_slot(u_index_queue.head0.slot),
    .weight_pop(weight_pop),
    .weight_head_slot(u_weight_queue.head0.slot),
    .current_slot(u_paths.adagrad_index_pop != '0 ? u_paths.u_adagrad.active_slot :
                  u_paths.scatter_index_pop != '0 ? sequence_slot :
                  u_paths.u_former.current.slot),
    .count_pop(count_pop),
    .count_head_slot(u_count_queue.head0.slot),
    .sequence_slot(sequence_slot),
    .scatter(scatter),
    .gather_active({
      u_paths.gather_port1.header_valid || u_paths.gather_port1.record_valid != 2'b00,
      u_paths.gather_port0.header_valid || u_paths.gather_port0.record_valid != 2'b00
    }),
    .scatter_header_valid({u_paths.scatter_port1.header_valid, u_paths.scatter_port0.header_valid}),
    .scatter_record_valid({u_paths.scatter_port1.record_valid, u_paths.scatter_port0.record_valid}),
    .scatter_idle(u_paths.scatter_holds == '0),
    .adagrad_active({
      u_paths.adagrad_port1.header_valid || u_paths.adagrad_port1.record_valid != 2'b00,
      u_paths.adagrad_port0.header_valid || u_paths.adagrad_port0.record_valid != 2'b00
    }),
    .group_load(u_paths.u_scatter.stage_load),
    .group_valid(u_paths.u_scatter.group.valid),
    .group_port(u_paths.u_scatter.group.port),
    .group_row(u_paths.u_scatter.group.row),
    .outstanding(outstanding),
    .busy(busy)
);
