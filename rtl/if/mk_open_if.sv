interface mk_open_if;
  import mk_pkg::*;

  // accumulator region claim, granted with its base word
  logic valid;
  logic ready;
  open_bag_t bag;
  acc_word_t base;

  modport requester(output valid, input ready, output bag, input base);

  modport accumulator(input valid, output ready, input bag, output base);

endinterface
