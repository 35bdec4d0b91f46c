interface mk_row_if;
  import mk_pkg::*;

  // row request, allocated in the reorder buffer on acceptance
  logic valid;
  logic ready;
  row_request_t request;
  rob_entry_t entry;

  modport requester(output valid, input ready, output request, input entry);

  modport tracker(input valid, output ready, input request, output entry);

endinterface
