interface mk_table_if;
  import mk_pkg::*;

  // snapshot read of one table descriptor
  logic request_valid;
  logic request_ready;
  logic [TABLE_ID_WIDTH-1:0] request_table;
  logic response_valid;
  table_desc_t response;

  modport regs(
      input request_valid,
      output request_ready,
      input request_table,
      output response_valid,
      output response
  );

  modport engine(
      output request_valid,
      input request_ready,
      output request_table,
      input response_valid,
      input response
  );

endinterface
