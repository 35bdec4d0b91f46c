module mk_job_engine_flat
  import mk_pkg::*;
#(
    localparam int unsigned EVENT_COUNT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic ring_enable,
    input address_t ring_submit_base,
    input logic [4:0] ring_submit_log2_size,
    input seq_t ring_submit_tail,
    input address_t ring_complete_base,
    input logic [4:0] ring_complete_log2_size,
    input seq_t ring_complete_head,
    output seq_t ring_submit_head,
    output seq_t ring_complete_tail,
    output logic ring_busy,
    output logic ring_halted,
    output logic ring_job_completed,
    output logic ring_job_failed,
    output logic ring_queue_halted,
    input logic abort_request_valid,
    input logic abort_request_queue,
    input seq_t abort_request_seq,
    output logic abort_request_ready,
    output abort_result_e abort_request_result,
    output logic abort_request_held_full,
    output logic [$clog2(HELD_ABORTS+1)-1:0] abort_request_held_count,
    output logic table_port_request_valid,
    input logic table_port_request_ready,
    output logic [TABLE_ID_WIDTH-1:0] table_port_request_table,
    input logic table_port_response_valid,
    input table_desc_t table_port_response,
    output logic jobs_start_valid,
    input logic jobs_start_ready,
    output slot_t jobs_start_slot,
    output logic [JOB_SLOTS-1:0] jobs_active,
    output logic [JOB_SLOTS-1:0] jobs_aborted,
    output job_t [JOB_SLOTS-1:0] jobs_job,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_sent,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_discarded,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_bags_written,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_streamer_rows_flagged,
    input logic [JOB_SLOTS-1:0] events_streamer_index_error,
    input logic [JOB_SLOTS-1:0] events_streamer_read_error,
    input logic [JOB_SLOTS-1:0] events_streamer_write_error,
    input logic [JOB_SLOTS-1:0] events_streamer_stream_done,
    input logic [JOB_SLOTS-1:0] events_streamer_offset_error,
    input logic [JOB_SLOTS-1:0] events_streamer_array_error,
    input logic [JOB_SLOTS-1:0] events_streamer_port_done,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_sent,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_discarded,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_bags_written,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port0_rows_flagged,
    input logic [JOB_SLOTS-1:0] events_port0_index_error,
    input logic [JOB_SLOTS-1:0] events_port0_read_error,
    input logic [JOB_SLOTS-1:0] events_port0_write_error,
    input logic [JOB_SLOTS-1:0] events_port0_stream_done,
    input logic [JOB_SLOTS-1:0] events_port0_offset_error,
    input logic [JOB_SLOTS-1:0] events_port0_array_error,
    input logic [JOB_SLOTS-1:0] events_port0_port_done,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_sent,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_discarded,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_bags_written,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_port1_rows_flagged,
    input logic [JOB_SLOTS-1:0] events_port1_index_error,
    input logic [JOB_SLOTS-1:0] events_port1_read_error,
    input logic [JOB_SLOTS-1:0] events_port1_write_error,
    input logic [JOB_SLOTS-1:0] events_port1_stream_done,
    input logic [JOB_SLOTS-1:0] events_port1_offset_error,
    input logic [JOB_SLOTS-1:0] events_port1_array_error,
    input logic [JOB_SLOTS-1:0] events_port1_port_done,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_sent,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_discarded,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_bags_written,
    input logic [JOB_SLOTS-1:0][EVENT_COUNT_WIDTH-1:0] events_writer_rows_flagged,
    input logic [JOB_SLOTS-1:0] events_writer_index_error,
    input logic [JOB_SLOTS-1:0] events_writer_read_error,
    input logic [JOB_SLOTS-1:0] events_writer_write_error,
    input logic [JOB_SLOTS-1:0] events_writer_stream_done,
    input logic [JOB_SLOTS-1:0] events_writer_offset_error,
    input logic [JOB_SLOTS-1:0] events_writer_array_error,
    input logic [JOB_SLOTS-1:0] events_writer_port_done,
    output axi_id_t descriptor_read_arid,
    output address_t descriptor_read_araddr,
    output logic [7:0] descriptor_read_arlen,
    output logic [2:0] descriptor_read_arsize,
    output logic [1:0] descriptor_read_arburst,
    output logic descriptor_read_arvalid,
    input logic descriptor_read_arready,
    input axi_id_t descriptor_read_rid,
    input logic [CTL_DATA_WIDTH-1:0] descriptor_read_rdata,
    input logic [1:0] descriptor_read_rresp,
    input logic descriptor_read_rlast,
    input logic descriptor_read_rvalid,
    output logic descriptor_read_rready,
    output axi_id_t completion_write_awid,
    output address_t completion_write_awaddr,
    output logic [7:0] completion_write_awlen,
    output logic [2:0] completion_write_awsize,
    output logic [1:0] completion_write_awburst,
    output logic completion_write_awvalid,
    input logic completion_write_awready,
    output logic [CTL_DATA_WIDTH-1:0] completion_write_wdata,
    output logic [CTL_DATA_WIDTH/8-1:0] completion_write_wstrb,
    output logic completion_write_wlast,
    output logic completion_write_wvalid,
    input logic completion_write_wready,
    input axi_id_t completion_write_bid,
    input logic [1:0] completion_write_bresp,
    input logic completion_write_bvalid,
    output logic completion_write_bready,
    output logic log_valid,
    output log_entry_t log_entry,
    output logic cache_invalidate,
    output logic outstanding,
    output logic busy
);

  mk_ring_if ring ();
  mk_abort_if abort_request ();
  mk_table_if table_port ();
  mk_job_if jobs ();
  mk_job_event_if events_streamer ();
  mk_job_event_if events_port0 ();
  mk_job_event_if events_port1 ();
  mk_job_event_if events_writer ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) descriptor_read ();
  mk_axi_write_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) completion_write ();
  mk_log_if log ();

  assign ring.enable = ring_enable;
  assign ring.submit_base = ring_submit_base;
  assign ring.submit_log2_size = ring_submit_log2_size;
  assign ring.submit_tail = ring_submit_tail;
  assign ring.complete_base = ring_complete_base;
  assign ring.complete_log2_size = ring_complete_log2_size;
  assign ring.complete_head = ring_complete_head;
  assign ring_submit_head = ring.submit_head;
  assign ring_complete_tail = ring.complete_tail;
  assign ring_busy = ring.busy;
  assign ring_halted = ring.halted;
  assign ring_job_completed = ring.job_completed;
  assign ring_job_failed = ring.job_failed;
  assign ring_queue_halted = ring.queue_halted;

  assign abort_request.valid = abort_request_valid;
  assign abort_request.queue = abort_request_queue;
  assign abort_request.seq = abort_request_seq;
  assign abort_request_ready = abort_request.ready;
  assign abort_request_result = abort_request.result;
  assign abort_request_held_full = abort_request.held_full;
  assign abort_request_held_count = abort_request.held_count;

  assign table_port_request_valid = table_port.request_valid;
  assign table_port.request_ready = table_port_request_ready;
  assign table_port_request_table = table_port.request_table;
  assign table_port.response_valid = table_port_response_valid;
  assign table_port.response = table_port_response;

  assign jobs_start_valid = jobs.start_valid;
  assign jobs.start_ready = jobs_start_ready;
  assign jobs_start_slot = jobs.start_slot;
  assign jobs_active = jobs.active;
  assign jobs_aborted = jobs.aborted;
  for (genvar index = 0; index < JOB_SLOTS; index++) begin : g_jobs_job
    assign jobs_job[index] = jobs.job[index];
  end

  assign events_streamer.bags_sent = events_streamer_bags_sent;
  assign events_streamer.bags_discarded = events_streamer_bags_discarded;
  assign events_streamer.bags_written = events_streamer_bags_written;
  assign events_streamer.rows_flagged = events_streamer_rows_flagged;
  assign events_streamer.index_error = events_streamer_index_error;
  assign events_streamer.read_error = events_streamer_read_error;
  assign events_streamer.write_error = events_streamer_write_error;
  assign events_streamer.stream_done = events_streamer_stream_done;
  assign events_streamer.offset_error = events_streamer_offset_error;
  assign events_streamer.array_error = events_streamer_array_error;
  assign events_streamer.port_done = events_streamer_port_done;

  assign events_port0.bags_sent = events_port0_bags_sent;
  assign events_port0.bags_discarded = events_port0_bags_discarded;
  assign events_port0.bags_written = events_port0_bags_written;
  assign events_port0.rows_flagged = events_port0_rows_flagged;
  assign events_port0.index_error = events_port0_index_error;
  assign events_port0.read_error = events_port0_read_error;
  assign events_port0.write_error = events_port0_write_error;
  assign events_port0.stream_done = events_port0_stream_done;
  assign events_port0.offset_error = events_port0_offset_error;
  assign events_port0.array_error = events_port0_array_error;
  assign events_port0.port_done = events_port0_port_done;

  assign events_port1.bags_sent = events_port1_bags_sent;
  assign events_port1.bags_discarded = events_port1_bags_discarded;
  assign events_port1.bags_written = events_port1_bags_written;
  assign events_port1.rows_flagged = events_port1_rows_flagged;
  assign events_port1.index_error = events_port1_index_error;
  assign events_port1.read_error = events_port1_read_error;
  assign events_port1.write_error = events_port1_write_error;
  assign events_port1.stream_done = events_port1_stream_done;
  assign events_port1.offset_error = events_port1_offset_error;
  assign events_port1.array_error = events_port1_array_error;
  assign events_port1.port_done = events_port1_port_done;

  assign events_writer.bags_sent = events_writer_bags_sent;
  assign events_writer.bags_discarded = events_writer_bags_discarded;
  assign events_writer.bags_written = events_writer_bags_written;
  assign events_writer.rows_flagged = events_writer_rows_flagged;
  assign events_writer.index_error = events_writer_index_error;
  assign events_writer.read_error = events_writer_read_error;
  assign events_writer.write_error = events_writer_write_error;
  assign events_writer.stream_done = events_writer_stream_done;
  assign events_writer.offset_error = events_writer_offset_error;
  assign events_writer.array_error = events_writer_array_error;
  assign events_writer.port_done = events_writer_port_done;

  assign descriptor_read_arid = descriptor_read.arid;
  assign descriptor_read_araddr = descriptor_read.araddr;
  assign descriptor_read_arlen = descriptor_read.arlen;
  assign descriptor_read_arsize = descriptor_read.arsize;
  assign descriptor_read_arburst = descriptor_read.arburst;
  assign descriptor_read_arvalid = descriptor_read.arvalid;
  assign descriptor_read.arready = descriptor_read_arready;
  assign descriptor_read.rid = descriptor_read_rid;
  assign descriptor_read.rdata = descriptor_read_rdata;
  assign descriptor_read.rresp = descriptor_read_rresp;
  assign descriptor_read.rlast = descriptor_read_rlast;
  assign descriptor_read.rvalid = descriptor_read_rvalid;
  assign descriptor_read_rready = descriptor_read.rready;

  assign completion_write_awid = completion_write.awid;
  assign completion_write_awaddr = completion_write.awaddr;
  assign completion_write_awlen = completion_write.awlen;
  assign completion_write_awsize = completion_write.awsize;
  assign completion_write_awburst = completion_write.awburst;
  assign completion_write_awvalid = completion_write.awvalid;
  assign completion_write.awready = completion_write_awready;
  assign completion_write_wdata = completion_write.wdata;
  assign completion_write_wstrb = completion_write.wstrb;
  assign completion_write_wlast = completion_write.wlast;
  assign completion_write_wvalid = completion_write.wvalid;
  assign completion_write.wready = completion_write_wready;
  assign completion_write.bid = completion_write_bid;
  assign completion_write.bresp = completion_write_bresp;
  assign completion_write.bvalid = completion_write_bvalid;
  assign completion_write_bready = completion_write.bready;

  assign log_valid = log.valid;
  assign log_entry = log.entry;

  mk_job_engine u_job_engine (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .ring(ring.engine),
      .abort_request(abort_request.engine),
      .table_port(table_port.engine),
      .jobs(jobs.engine),
      .events_streamer(events_streamer.sink),
      .events_port0(events_port0.sink),
      .events_port1(events_port1.sink),
      .events_writer(events_writer.sink),
      .descriptor_read(descriptor_read.manager),
      .completion_write(completion_write.manager),
      .log(log.source),
      .cache_invalidate(cache_invalidate),
      .outstanding(outstanding),
      .busy(busy)
  );

endmodule
