interface mk_abort_if;
  import mk_pkg::*;

  // request from an apb write, held until answered
  logic valid;
  logic queue;
  seq_t seq;
  logic ready;
  abort_result_e result;

  // held aborts for jobs not yet fetched
  logic held_full;
  logic [$clog2(HELD_ABORTS+1)-1:0] held_count;

  modport regs(
      output valid,
      output queue,
      output seq,
      input ready,
      input result,
      input held_full,
      input held_count
  );

  modport engine(
      input valid,
      input queue,
      input seq,
      output ready,
      output result,
      output held_full,
      output held_count
  );

endinterface
