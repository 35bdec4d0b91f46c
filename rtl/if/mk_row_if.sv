interface mk_row_if;
  import mk_pkg::*;

  // row request, allocated in the reorder buffer on acceptance
  logic valid;
  logic ready;
  row_request_t request;
  rob_entry_t entry;

  // the accepted row follows its leader instead of reading
  logic follower;

  // an entry released to unpack, its first beat read this cycle
  logic release_valid;
  rob_entry_t release_entry;

  modport requester(
      output valid, input ready, output request, input entry, input follower,
      input release_valid, input release_entry
  );

  modport tracker(
      input valid, output ready, input request, output entry, output follower,
      output release_valid, output release_entry
  );

endinterface
