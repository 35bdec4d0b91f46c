module mk_job_engine
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,
    mk_ring_if.engine ring,
    mk_abort_if.engine abort_request,
    mk_table_if.engine table_port,
    mk_job_if.engine jobs,
    mk_job_event_if.sink events_streamer,
    mk_job_event_if.sink events_port0,
    mk_job_event_if.sink events_port1,
    mk_job_event_if.sink events_writer,
    mk_axi_read_if.manager descriptor_read,
    mk_axi_write_if.manager completion_write,
    mk_log_if.source log,
    output logic cache_invalidate,
    output logic outstanding,
    output logic busy
);

  localparam int unsigned EVENT_COUNT_WIDTH = 3;

  logic ring_enable;
  address_t ring_submit_base;
  logic [4:0] ring_submit_log2_size;
  seq_t ring_submit_tail;
  address_t ring_complete_base;
  logic [4:0] ring_complete_log2_size;
  seq_t ring_complete_head;
  seq_t ring_submit_head;
  seq_t ring_complete_tail;
  logic ring_busy;
  logic ring_halted;
  logic ring_job_completed;
  logic ring_job_failed;
  logic ring_queue_halted;
  logic abort_request_valid;
  logic abort_request_queue;
  seq_t abort_request_seq;
  logic abort_request_ready;
  abort_result_e abort_request_result;
  logic abort_request_held_full;
  logic [$clog2(HELD_ABORTS+1)-1:0] abort_request_held_count;
  logic table_port_request_valid;
  logic table_port_request_ready;
  logic [TABLE_ID_WIDTH-1:0] table_port_request_table;
  logic table_port_response_valid;
  table_desc_t table_port_response;
  logic jobs_start_valid;
  logic jobs_start_ready;
  slot_t jobs_start_slot;
  logic [JOB_SLOTS-1:0] jobs_active;
  logic [JOB_SLOTS-1:0] jobs_aborted;
  job_t [JOB_SLOTS-1:0] jobs_job;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_sent;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_discarded;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_written;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_rows_flagged;
  logic [JOB_SLOTS-1:0] events_streamer_index_error;
  logic [JOB_SLOTS-1:0] events_streamer_read_error;
  logic [JOB_SLOTS-1:0] events_streamer_write_error;
  logic [JOB_SLOTS-1:0] events_streamer_stream_done;
  logic [JOB_SLOTS-1:0] events_streamer_offset_error;
  logic [JOB_SLOTS-1:0] events_streamer_array_error;
  logic [JOB_SLOTS-1:0] events_streamer_port_done;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_sent;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_discarded;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_written;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_rows_flagged;
  logic [JOB_SLOTS-1:0] events_port0_index_error;
  logic [JOB_SLOTS-1:0] events_port0_read_error;
  logic [JOB_SLOTS-1:0] events_port0_write_error;
  logic [JOB_SLOTS-1:0] events_port0_stream_done;
  logic [JOB_SLOTS-1:0] events_port0_offset_error;
  logic [JOB_SLOTS-1:0] events_port0_array_error;
  logic [JOB_SLOTS-1:0] events_port0_port_done;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_sent;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_discarded;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_written;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_rows_flagged;
  logic [JOB_SLOTS-1:0] events_port1_index_error;
  logic [JOB_SLOTS-1:0] events_port1_read_error;
  logic [JOB_SLOTS-1:0] events_port1_write_error;
  logic [JOB_SLOTS-1:0] events_port1_stream_done;
  logic [JOB_SLOTS-1:0] events_port1_offset_error;
  logic [JOB_SLOTS-1:0] events_port1_array_error;
  logic [JOB_SLOTS-1:0] events_port1_port_done;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_sent;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_discarded;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_written;
  logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_rows_flagged;
  logic [JOB_SLOTS-1:0] events_writer_index_error;
  logic [JOB_SLOTS-1:0] events_writer_read_error;
  logic [JOB_SLOTS-1:0] events_writer_write_error;
  logic [JOB_SLOTS-1:0] events_writer_stream_done;
  logic [JOB_SLOTS-1:0] events_writer_offset_error;
  logic [JOB_SLOTS-1:0] events_writer_array_error;
  logic [JOB_SLOTS-1:0] events_writer_port_done;
  axi_id_t descriptor_read_arid;
  address_t descriptor_read_araddr;
  logic [7:0] descriptor_read_arlen;
  logic [2:0] descriptor_read_arsize;
  logic [1:0] descriptor_read_arburst;
  logic descriptor_read_arvalid;
  logic descriptor_read_arready;
  axi_id_t descriptor_read_rid;
  logic [CTL_DATA_WIDTH-1:0] descriptor_read_rdata;
  logic [1:0] descriptor_read_rresp;
  logic descriptor_read_rlast;
  logic descriptor_read_rvalid;
  logic descriptor_read_rready;
  axi_id_t completion_write_awid;
  address_t completion_write_awaddr;
  logic [7:0] completion_write_awlen;
  logic [2:0] completion_write_awsize;
  logic [1:0] completion_write_awburst;
  logic completion_write_awvalid;
  logic completion_write_awready;
  logic [CTL_DATA_WIDTH-1:0] completion_write_wdata;
  logic [CTL_DATA_WIDTH/8-1:0] completion_write_wstrb;
  logic completion_write_wlast;
  logic completion_write_wvalid;
  logic completion_write_wready;
  axi_id_t completion_write_bid;
  logic [1:0] completion_write_bresp;
  logic completion_write_bvalid;
  logic completion_write_bready;
  logic log_valid;
  log_entry_t log_entry;

  assign ring_enable = ring.enable;
  assign ring_submit_base = ring.submit_base;
  assign ring_submit_log2_size = ring.submit_log2_size;
  assign ring_submit_tail = ring.submit_tail;
  assign ring_complete_base = ring.complete_base;
  assign ring_complete_log2_size = ring.complete_log2_size;
  assign ring_complete_head = ring.complete_head;
  assign ring.submit_head = ring_submit_head;
  assign ring.complete_tail = ring_complete_tail;
  assign ring.busy = ring_busy;
  assign ring.halted = ring_halted;
  assign ring.job_completed = ring_job_completed;
  assign ring.job_failed = ring_job_failed;
  assign ring.queue_halted = ring_queue_halted;

  assign abort_request_valid = abort_request.valid;
  assign abort_request_queue = abort_request.queue;
  assign abort_request_seq = abort_request.seq;
  assign abort_request.ready = abort_request_ready;
  assign abort_request.result = abort_request_result;
  assign abort_request.held_full = abort_request_held_full;
  assign abort_request.held_count = abort_request_held_count;

  assign table_port.request_valid = table_port_request_valid;
  assign table_port_request_ready = table_port.request_ready;
  assign table_port.request_table = table_port_request_table;
  assign table_port_response_valid = table_port.response_valid;
  assign table_port_response = table_port.response;

  assign jobs.start_valid = jobs_start_valid;
  assign jobs_start_ready = jobs.start_ready;
  assign jobs.start_slot = jobs_start_slot;
  assign jobs.active = jobs_active;
  assign jobs.aborted = jobs_aborted;
  for (genvar index = 0; index < JOB_SLOTS; index++) begin : g_jobs_job
    assign jobs.job[index] = jobs_job[index];
  end

  assign events_streamer_bags_sent = events_streamer.bags_sent;
  assign events_streamer_bags_discarded = events_streamer.bags_discarded;
  assign events_streamer_bags_written = events_streamer.bags_written;
  assign events_streamer_rows_flagged = events_streamer.rows_flagged;
  assign events_streamer_index_error = events_streamer.index_error;
  assign events_streamer_read_error = events_streamer.read_error;
  assign events_streamer_write_error = events_streamer.write_error;
  assign events_streamer_stream_done = events_streamer.stream_done;
  assign events_streamer_offset_error = events_streamer.offset_error;
  assign events_streamer_array_error = events_streamer.array_error;
  assign events_streamer_port_done = events_streamer.port_done;

  assign events_port0_bags_sent = events_port0.bags_sent;
  assign events_port0_bags_discarded = events_port0.bags_discarded;
  assign events_port0_bags_written = events_port0.bags_written;
  assign events_port0_rows_flagged = events_port0.rows_flagged;
  assign events_port0_index_error = events_port0.index_error;
  assign events_port0_read_error = events_port0.read_error;
  assign events_port0_write_error = events_port0.write_error;
  assign events_port0_stream_done = events_port0.stream_done;
  assign events_port0_offset_error = events_port0.offset_error;
  assign events_port0_array_error = events_port0.array_error;
  assign events_port0_port_done = events_port0.port_done;

  assign events_port1_bags_sent = events_port1.bags_sent;
  assign events_port1_bags_discarded = events_port1.bags_discarded;
  assign events_port1_bags_written = events_port1.bags_written;
  assign events_port1_rows_flagged = events_port1.rows_flagged;
  assign events_port1_index_error = events_port1.index_error;
  assign events_port1_read_error = events_port1.read_error;
  assign events_port1_write_error = events_port1.write_error;
  assign events_port1_stream_done = events_port1.stream_done;
  assign events_port1_offset_error = events_port1.offset_error;
  assign events_port1_array_error = events_port1.array_error;
  assign events_port1_port_done = events_port1.port_done;

  assign events_writer_bags_sent = events_writer.bags_sent;
  assign events_writer_bags_discarded = events_writer.bags_discarded;
  assign events_writer_bags_written = events_writer.bags_written;
  assign events_writer_rows_flagged = events_writer.rows_flagged;
  assign events_writer_index_error = events_writer.index_error;
  assign events_writer_read_error = events_writer.read_error;
  assign events_writer_write_error = events_writer.write_error;
  assign events_writer_stream_done = events_writer.stream_done;
  assign events_writer_offset_error = events_writer.offset_error;
  assign events_writer_array_error = events_writer.array_error;
  assign events_writer_port_done = events_writer.port_done;

  assign descriptor_read.arid = descriptor_read_arid;
  assign descriptor_read.araddr = descriptor_read_araddr;
  assign descriptor_read.arlen = descriptor_read_arlen;
  assign descriptor_read.arsize = descriptor_read_arsize;
  assign descriptor_read.arburst = descriptor_read_arburst;
  assign descriptor_read.arvalid = descriptor_read_arvalid;
  assign descriptor_read_arready = descriptor_read.arready;
  assign descriptor_read_rid = descriptor_read.rid;
  assign descriptor_read_rdata = descriptor_read.rdata;
  assign descriptor_read_rresp = descriptor_read.rresp;
  assign descriptor_read_rlast = descriptor_read.rlast;
  assign descriptor_read_rvalid = descriptor_read.rvalid;
  assign descriptor_read.rready = descriptor_read_rready;

  assign completion_write.awid = completion_write_awid;
  assign completion_write.awaddr = completion_write_awaddr;
  assign completion_write.awlen = completion_write_awlen;
  assign completion_write.awsize = completion_write_awsize;
  assign completion_write.awburst = completion_write_awburst;
  assign completion_write.awvalid = completion_write_awvalid;
  assign completion_write_awready = completion_write.awready;
  assign completion_write.wdata = completion_write_wdata;
  assign completion_write.wstrb = completion_write_wstrb;
  assign completion_write.wlast = completion_write_wlast;
  assign completion_write.wvalid = completion_write_wvalid;
  assign completion_write_wready = completion_write.wready;
  assign completion_write_bid = completion_write.bid;
  assign completion_write_bresp = completion_write.bresp;
  assign completion_write_bvalid = completion_write.bvalid;
  assign completion_write.bready = completion_write_bready;

  assign log.valid = log_valid;
  assign log.entry = log_entry;

  mk_job_engine_flat u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .ring_enable(ring_enable),
      .ring_submit_base(ring_submit_base),
      .ring_submit_log2_size(ring_submit_log2_size),
      .ring_submit_tail(ring_submit_tail),
      .ring_complete_base(ring_complete_base),
      .ring_complete_log2_size(ring_complete_log2_size),
      .ring_complete_head(ring_complete_head),
      .ring_submit_head(ring_submit_head),
      .ring_complete_tail(ring_complete_tail),
      .ring_busy(ring_busy),
      .ring_halted(ring_halted),
      .ring_job_completed(ring_job_completed),
      .ring_job_failed(ring_job_failed),
      .ring_queue_halted(ring_queue_halted),
      .abort_request_valid(abort_request_valid),
      .abort_request_queue(abort_request_queue),
      .abort_request_seq(abort_request_seq),
      .abort_request_ready(abort_request_ready),
      .abort_request_result(abort_request_result),
      .abort_request_held_full(abort_request_held_full),
      .abort_request_held_count(abort_request_held_count),
      .table_port_request_valid(table_port_request_valid),
      .table_port_request_ready(table_port_request_ready),
      .table_port_request_table(table_port_request_table),
      .table_port_response_valid(table_port_response_valid),
      .table_port_response(table_port_response),
      .jobs_start_valid(jobs_start_valid),
      .jobs_start_ready(jobs_start_ready),
      .jobs_start_slot(jobs_start_slot),
      .jobs_active(jobs_active),
      .jobs_aborted(jobs_aborted),
      .jobs_job(jobs_job),
      .events_streamer_bags_sent(events_streamer_bags_sent),
      .events_streamer_bags_discarded(events_streamer_bags_discarded),
      .events_streamer_bags_written(events_streamer_bags_written),
      .events_streamer_rows_flagged(events_streamer_rows_flagged),
      .events_streamer_index_error(events_streamer_index_error),
      .events_streamer_read_error(events_streamer_read_error),
      .events_streamer_write_error(events_streamer_write_error),
      .events_streamer_stream_done(events_streamer_stream_done),
      .events_streamer_offset_error(events_streamer_offset_error),
      .events_streamer_array_error(events_streamer_array_error),
      .events_streamer_port_done(events_streamer_port_done),
      .events_port0_bags_sent(events_port0_bags_sent),
      .events_port0_bags_discarded(events_port0_bags_discarded),
      .events_port0_bags_written(events_port0_bags_written),
      .events_port0_rows_flagged(events_port0_rows_flagged),
      .events_port0_index_error(events_port0_index_error),
      .events_port0_read_error(events_port0_read_error),
      .events_port0_write_error(events_port0_write_error),
      .events_port0_stream_done(events_port0_stream_done),
      .events_port0_offset_error(events_port0_offset_error),
      .events_port0_array_error(events_port0_array_error),
      .events_port0_port_done(events_port0_port_done),
      .events_port1_bags_sent(events_port1_bags_sent),
      .events_port1_bags_discarded(events_port1_bags_discarded),
      .events_port1_bags_written(events_port1_bags_written),
      .events_port1_rows_flagged(events_port1_rows_flagged),
      .events_port1_index_error(events_port1_index_error),
      .events_port1_read_error(events_port1_read_error),
      .events_port1_write_error(events_port1_write_error),
      .events_port1_stream_done(events_port1_stream_done),
      .events_port1_offset_error(events_port1_offset_error),
      .events_port1_array_error(events_port1_array_error),
      .events_port1_port_done(events_port1_port_done),
      .events_writer_bags_sent(events_writer_bags_sent),
      .events_writer_bags_discarded(events_writer_bags_discarded),
      .events_writer_bags_written(events_writer_bags_written),
      .events_writer_rows_flagged(events_writer_rows_flagged),
      .events_writer_index_error(events_writer_index_error),
      .events_writer_read_error(events_writer_read_error),
      .events_writer_write_error(events_writer_write_error),
      .events_writer_stream_done(events_writer_stream_done),
      .events_writer_offset_error(events_writer_offset_error),
      .events_writer_array_error(events_writer_array_error),
      .events_writer_port_done(events_writer_port_done),
      .descriptor_read_arid(descriptor_read_arid),
      .descriptor_read_araddr(descriptor_read_araddr),
      .descriptor_read_arlen(descriptor_read_arlen),
      .descriptor_read_arsize(descriptor_read_arsize),
      .descriptor_read_arburst(descriptor_read_arburst),
      .descriptor_read_arvalid(descriptor_read_arvalid),
      .descriptor_read_arready(descriptor_read_arready),
      .descriptor_read_rid(descriptor_read_rid),
      .descriptor_read_rdata(descriptor_read_rdata),
      .descriptor_read_rresp(descriptor_read_rresp),
      .descriptor_read_rlast(descriptor_read_rlast),
      .descriptor_read_rvalid(descriptor_read_rvalid),
      .descriptor_read_rready(descriptor_read_rready),
      .completion_write_awid(completion_write_awid),
      .completion_write_awaddr(completion_write_awaddr),
      .completion_write_awlen(completion_write_awlen),
      .completion_write_awsize(completion_write_awsize),
      .completion_write_awburst(completion_write_awburst),
      .completion_write_awvalid(completion_write_awvalid),
      .completion_write_awready(completion_write_awready),
      .completion_write_wdata(completion_write_wdata),
      .completion_write_wstrb(completion_write_wstrb),
      .completion_write_wlast(completion_write_wlast),
      .completion_write_wvalid(completion_write_wvalid),
      .completion_write_wready(completion_write_wready),
      .completion_write_bid(completion_write_bid),
      .completion_write_bresp(completion_write_bresp),
      .completion_write_bvalid(completion_write_bvalid),
      .completion_write_bready(completion_write_bready),
      .log_valid(log_valid),
      .log_entry(log_entry),
      .cache_invalidate(cache_invalidate),
      .outstanding(outstanding),
      .busy(busy)
  );

endmodule
