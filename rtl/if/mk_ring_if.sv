interface mk_ring_if;
  import mk_pkg::*;

  // ring configuration and doorbells
  logic enable;
  address_t submit_base;
  logic [4:0] submit_log2_size;
  seq_t submit_tail;
  address_t complete_base;
  logic [4:0] complete_log2_size;
  seq_t complete_head;

  // engine state
  seq_t submit_head;
  seq_t complete_tail;
  logic busy;
  logic halted;

  // interrupt events, one cycle each
  logic job_completed;
  logic job_failed;
  logic queue_halted;

  modport regs(
      output enable,
      output submit_base,
      output submit_log2_size,
      output submit_tail,
      output complete_base,
      output complete_log2_size,
      output complete_head,
      input submit_head,
      input complete_tail,
      input busy,
      input halted,
      input job_completed,
      input job_failed,
      input queue_halted
  );

  modport engine(
      input enable,
      input submit_base,
      input submit_log2_size,
      input submit_tail,
      input complete_base,
      input complete_log2_size,
      input complete_head,
      output submit_head,
      output complete_tail,
      output busy,
      output halted,
      output job_completed,
      output job_failed,
      output queue_halted
  );

endinterface
