interface mk_cache_if;
  import mk_pkg::*;

  // lookup of one beat's line, held until ready
  logic lookup_valid;
  logic lookup_ready;
  line_address_t lookup_line;
  cache_context_t lookup_context;

  // result of each lookup in lookup order, with the line on a hit
  logic result_valid;
  logic result_hit;
  logic result_reserved;
  cache_way_t result_way;
  cache_context_t result_context;
  logic [ROW_DATA_WIDTH-1:0] result_data;

  // fill of a reserved line, error responses included
  logic fill_valid;
  logic fill_ready;
  line_address_t fill_line;
  cache_way_t fill_way;
  logic fill_error;
  logic [ROW_DATA_WIDTH-1:0] fill_data;

  modport port(
      output lookup_valid, output lookup_line, output lookup_context, input lookup_ready,
      input result_valid, input result_hit, input result_reserved, input result_way,
      input result_context, input result_data,
      output fill_valid, output fill_line, output fill_way, output fill_error, output fill_data,
      input fill_ready
  );

  modport cache(
      input lookup_valid, input lookup_line, input lookup_context, output lookup_ready,
      output result_valid, output result_hit, output result_reserved, output result_way,
      output result_context, output result_data,
      input fill_valid, input fill_line, input fill_way, input fill_error, input fill_data,
      output fill_ready
  );

endinterface
