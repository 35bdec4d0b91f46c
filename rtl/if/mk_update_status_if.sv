interface mk_update_status_if;
  import mk_pkg::*;

  // one pulse per occurrence at its last step's write, in issue order, discarded ones included
  logic occurrence_valid;
  destination_t occurrence_destination;
  logic occurrence_bag_end;

  // one pulse per closed row once its last write response is in, or once it is dropped
  logic written_valid;
  closing_t written_closing;

  // one pulse per adagrad run once its parked row is no longer read, in close order
  logic park_free;

  modport datapath(
      output occurrence_valid,
      output occurrence_destination,
      output occurrence_bag_end,
      output park_free
  );

  modport writer(output written_valid, output written_closing);

  modport table_side(
      input occurrence_valid,
      input occurrence_destination,
      input occurrence_bag_end,
      input written_valid,
      input written_closing,
      input park_free
  );

endinterface
