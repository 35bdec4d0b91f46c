interface mk_job_if;
  import mk_pkg::*;

  // job start towards the index streamer
  logic start_valid;
  logic start_ready;
  slot_t start_slot;

  // job slot table, stable while a slot is active
  logic [JOB_SLOTS-1:0] active;
  logic [JOB_SLOTS-1:0] aborted;
  job_t job[JOB_SLOTS];

  modport engine(
      output start_valid,
      input start_ready,
      output start_slot,
      output active,
      output aborted,
      output job
  );

  modport streamer(
      input start_valid,
      output start_ready,
      input start_slot,
      input active,
      input aborted,
      input job
  );

  modport unit(
      input active,
      input aborted,
      input job
  );

endinterface
