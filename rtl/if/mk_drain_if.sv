interface mk_drain_if;
  import mk_pkg::*;

  // closed bag, then its words in order
  logic bag_valid;
  logic bag_ready;
  drain_bag_t bag;
  logic word_valid;
  logic word_ready;
  lane_data_t word;
  logic word_last;

  modport source(
      output bag_valid,
      input bag_ready,
      output bag,
      output word_valid,
      input word_ready,
      output word,
      output word_last
  );

  modport sink(
      input bag_valid,
      output bag_ready,
      input bag,
      input word_valid,
      output word_ready,
      input word,
      input word_last
  );

endinterface
