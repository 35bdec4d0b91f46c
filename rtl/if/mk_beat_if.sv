interface mk_beat_if;
  import mk_pkg::*;

  // released row beats in issue order
  logic valid;
  logic ready;
  logic [ROW_DATA_WIDTH-1:0] data;
  logic first;
  logic last;
  row_info_t info;

  modport source(output valid, input ready, output data, output first, output last, output info);

  modport sink(input valid, output ready, input data, input first, input last, input info);

endinterface
