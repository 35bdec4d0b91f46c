interface mk_row_drain_if;
  import mk_pkg::*;

  // closed row, then its accumulator words in order
  logic row_valid;
  logic row_ready;
  row_drain_t row;
  logic word_valid;
  logic word_ready;
  lane_data_t word;
  logic word_last;

  modport source(
      output row_valid,
      input row_ready,
      output row,
      output word_valid,
      input word_ready,
      output word,
      output word_last
  );

  modport sink(
      input row_valid,
      output row_ready,
      input row,
      input word_valid,
      output word_ready,
      input word,
      input word_last
  );

endinterface
