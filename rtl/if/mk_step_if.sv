interface mk_step_if;
  import mk_pkg::*;

  // one accumulator word update of up to 64 lanes
  logic valid;
  logic ready;
  lane_data_t value;
  group_mask_t groups;
  acc_word_t word;
  acc_word_t bag;
  slot_t slot;
  logic [31:0] weight;
  logic first_row;
  logic row_end;
  logic bag_end;
  logic discard;

  // scatter-add steps: entry kind, destination and gradient words, read error of the entry
  scatter_tag_t scatter;
  logic error;

  modport source(
      output valid,
      input ready,
      output value,
      output groups,
      output word,
      output bag,
      output slot,
      output weight,
      output first_row,
      output row_end,
      output bag_end,
      output discard,
      output scatter,
      output error
  );

  modport sink(
      input valid,
      output ready,
      input value,
      input groups,
      input word,
      input bag,
      input slot,
      input weight,
      input first_row,
      input row_end,
      input bag_end,
      input discard,
      input scatter,
      input error
  );

endinterface
