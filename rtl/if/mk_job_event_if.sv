interface mk_job_event_if;
  import mk_pkg::*;

  // a port adds the discards of its address generator and its reduction datapath, up to two
  // each in one cycle, so a count must hold four
  localparam int unsigned COUNT_WIDTH = 3;

  // per-slot increments and pulses, each source drives its own subset and zeros the rest
  logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] bags_sent;
  logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] bags_discarded;
  logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] bags_written;
  logic [JOB_SLOTS-1:0][COUNT_WIDTH-1:0] rows_flagged;
  logic [JOB_SLOTS-1:0] index_error;
  logic [JOB_SLOTS-1:0] read_error;
  logic [JOB_SLOTS-1:0] write_error;
  logic [JOB_SLOTS-1:0] stream_done;
  logic [JOB_SLOTS-1:0] offset_error;
  logic [JOB_SLOTS-1:0] array_error;
  // a port has taken a scatter-add job's end of stream and has nothing of it in flight
  logic [JOB_SLOTS-1:0] port_done;

  modport source(
      output bags_sent,
      output bags_discarded,
      output bags_written,
      output rows_flagged,
      output index_error,
      output read_error,
      output write_error,
      output stream_done,
      output offset_error,
      output array_error,
      output port_done
  );

  modport sink(
      input bags_sent,
      input bags_discarded,
      input bags_written,
      input rows_flagged,
      input index_error,
      input read_error,
      input write_error,
      input stream_done,
      input offset_error,
      input array_error,
      input port_done
  );

endinterface
