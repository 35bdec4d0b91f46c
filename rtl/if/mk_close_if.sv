interface mk_close_if;
  import mk_pkg::*;

  // destination closed by the update table, accepted before the row that takes its words
  logic valid;
  logic ready;
  close_request_t request;

  modport table_side(output valid, input ready, output request);

  modport datapath(input valid, output ready, input request);

endinterface
