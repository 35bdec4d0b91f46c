interface mk_log_if;
  import mk_pkg::*;

  // no backpressure: the register block drops and counts what it cannot take
  logic valid;
  log_entry_t entry;

  modport source(output valid, output entry);

  modport sink(input valid, input entry);

endinterface
