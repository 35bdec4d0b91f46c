interface mk_counter_if;

  // event pulses counted by the register block
  logic read_beat;
  logic cache_hit;
  logic coalesced;
  logic stall;
  logic row_written;

  modport source(
      output read_beat,
      output cache_hit,
      output coalesced,
      output stall,
      output row_written
  );

  modport sink(
      input read_beat,
      input cache_hit,
      input coalesced,
      input stall,
      input row_written
  );

endinterface
