interface mk_bag_if;
  import mk_pkg::*;

  // bag headers, in the order of their records
  logic header_valid;
  logic header_ready;
  bag_header_t header;

  // index records, up to two a cycle, lane 0 first
  logic [1:0] record_valid;
  logic record_ready;
  index_record_t record[2];

  // rows buffered in the port and not yet issued
  logic [QUEUED_ROWS_WIDTH-1:0] queued_rows;

  modport streamer(
      output header_valid,
      input header_ready,
      output header,
      output record_valid,
      input record_ready,
      output record,
      input queued_rows
  );

  // empty bags need no rows and go from the streamer to the output writer on their own instance,
  // which leaves the records and queued_rows unused
  modport empty_source(output header_valid, input header_ready, output header);

  modport empty_sink(input header_valid, output header_ready, input header);

  modport port(
      input header_valid,
      output header_ready,
      input header,
      input record_valid,
      output record_ready,
      input record,
      output queued_rows
  );

endinterface
