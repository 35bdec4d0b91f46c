module formal_stage_miter
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            job_valid,
    input slot_t                           job_slot,
    input logic     [BAG_NUMBER_WIDTH-1:0] job_bags,
    input address_t                        job_output_base,
    input logic     [                31:0] job_output_stride,
    input logic                            job_weighted,
    input logic                            job_mean,
    input logic                            job_range_abort,
    input logic     [       JOB_SLOTS-1:0] stop,

    input logic       count_valid,
    input bag_count_t count_value,

    input logic [1:0]       index_count,
    input logic [1:0][63:0] index_entry,
    input logic [1:0]       index_flag,
    input logic [1:0]       weight_count,
    input logic [1:0][31:0] weight_entry,

    input logic [1:0]                        header_ready,
    input logic [1:0]                        record_ready,
    input logic [1:0][QUEUED_ROWS_WIDTH-1:0] queued_rows,

    input logic log_free
);

  typedef struct packed {
    logic                      job_done;
    logic                      count_pop;
    logic [1:0]                index_pop;
    logic [1:0]                weight_pop;
    logic [JOB_SLOTS-1:0][1:0] rows_flagged;
    logic                      range_valid;
    logic                      range_stop;
    slot_t                     range_slot;
    logic [63:0]               range_index;
    logic [JOB_SLOTS-1:0]      holds;
    logic [1:0]                header_valid;
    bag_header_t [1:0]         header;
    logic [1:0][1:0]           record_valid;
    index_record_t [1:0][1:0]  record;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  mk_bag_if original_port0 ();
  mk_bag_if original_port1 ();
  mk_bag_if mutant_port0 ();
  mk_bag_if mutant_port1 ();

  assign original_port0.header_ready = header_ready[0];
  assign original_port0.record_ready = record_ready[0];
  assign original_port0.queued_rows = queued_rows[0];
  assign original_port1.header_ready = header_ready[1];
  assign original_port1.record_ready = record_ready[1];
  assign original_port1.queued_rows = queued_rows[1];
  assign mutant_port0.header_ready = header_ready[0];
  assign mutant_port0.record_ready = record_ready[0];
  assign mutant_port0.queued_rows = queued_rows[0];
  assign mutant_port1.header_ready = header_ready[1];
  assign mutant_port1.record_ready = record_ready[1];
  assign mutant_port1.queued_rows = queued_rows[1];

  mk_index_streamer_scatter u_original (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_slot(job_slot),
      .job_bags(job_bags),
      .job_output_base(job_output_base),
      .job_output_stride(job_output_stride),
      .job_weighted(job_weighted),
      .job_mean(job_mean),
      .job_range_abort(job_range_abort),
      .job_done(original.job_done),
      .stop(stop),
      .count_valid(count_valid),
      .count_value(count_value),
      .count_pop(original.count_pop),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(original.index_pop),
      .weight_count(weight_count),
      .weight_entry(weight_entry),
      .weight_pop(original.weight_pop),
      .port0(original_port0),
      .port1(original_port1),
      .rows_flagged(original.rows_flagged),
      .log_free(log_free),
      .range_valid(original.range_valid),
      .range_stop(original.range_stop),
      .range_slot(original.range_slot),
      .range_index(original.range_index),
      .holds(original.holds)
  );

  mk_index_streamer_scatter u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_slot(job_slot),
      .job_bags(job_bags),
      .job_output_base(job_output_base),
      .job_output_stride(job_output_stride),
      .job_weighted(job_weighted),
      .job_mean(job_mean),
      .job_range_abort(job_range_abort),
      .job_done(mutant.job_done),
      .stop(stop),
      .count_valid(count_valid),
      .count_value(count_value),
      .count_pop(mutant.count_pop),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(mutant.index_pop),
      .weight_count(weight_count),
      .weight_entry(weight_entry),
      .weight_pop(mutant.weight_pop),
      .port0(mutant_port0),
      .port1(mutant_port1),
      .rows_flagged(mutant.rows_flagged),
      .log_free(log_free),
      .range_valid(mutant.range_valid),
      .range_stop(mutant.range_stop),
      .range_slot(mutant.range_slot),
      .range_index(mutant.range_index),
      .holds(mutant.holds)
  );

  // port outputs
  assign original.header_valid = {original_port1.header_valid, original_port0.header_valid};
  assign original.header = {original_port1.header, original_port0.header};
  assign original.record_valid = {original_port1.record_valid, original_port0.record_valid};
  assign original.record = {
    original_port1.record[1],
    original_port1.record[0],
    original_port0.record[1],
    original_port0.record[0]
  };
  assign mutant.header_valid = {mutant_port1.header_valid, mutant_port0.header_valid};
  assign mutant.header = {mutant_port1.header, mutant_port0.header};
  assign mutant.record_valid = {mutant_port1.record_valid, mutant_port0.record_valid};
  assign mutant.record = {
    mutant_port1.record[1], mutant_port1.record[0], mutant_port0.record[1], mutant_port0.record[0]
  };

  // state of the two units, group stage apart
  logic state_differs;

  always_comb begin
    state_differs = 1'b0;
    if (u_original.loaded != u_mutant.loaded) state_differs = 1'b1;
    if (u_original.ended != u_mutant.ended) state_differs = 1'b1;
    if (u_original.active_slot != u_mutant.active_slot) state_differs = 1'b1;
    if (u_original.sequence_number != u_mutant.sequence_number) state_differs = 1'b1;
    if (u_original.sequence_address != u_mutant.sequence_address) state_differs = 1'b1;
    foreach (u_original.bags_q[entry]) begin
      if (u_original.bags_q[entry] != u_mutant.bags_q[entry]) state_differs = 1'b1;
    end
    if (u_original.bag_ready != u_mutant.bag_ready) state_differs = 1'b1;
    if (u_original.bag_write != u_mutant.bag_write) state_differs = 1'b1;
    if (u_original.bag_read != u_mutant.bag_read) state_differs = 1'b1;
    if (u_original.bag_used != u_mutant.bag_used) state_differs = 1'b1;
    if (u_original.divisor != u_mutant.divisor) state_differs = 1'b1;
    if (u_original.divide_valid != u_mutant.divide_valid) state_differs = 1'b1;
    foreach (u_original.divide_entry[stage]) begin
      if (u_original.divide_entry[stage] != u_mutant.divide_entry[stage]) state_differs = 1'b1;
    end
    if (u_original.current_valid != u_mutant.current_valid) state_differs = 1'b1;
    if (u_original.current != u_mutant.current) state_differs = 1'b1;
    if (u_original.remaining != u_mutant.remaining) state_differs = 1'b1;
    if (u_original.stage_valid != u_mutant.stage_valid) state_differs = 1'b1;
    foreach (u_original.queue[port, entry]) begin
      if (u_original.queue[port][entry] != u_mutant.queue[port][entry]) state_differs = 1'b1;
    end
    for (int port = 0; port < 2; port++) begin
      if (u_original.queue_write[port] != u_mutant.queue_write[port]) state_differs = 1'b1;
      if (u_original.queue_read[port] != u_mutant.queue_read[port]) state_differs = 1'b1;
      if (u_original.record_q[port][0] != u_mutant.record_q[port][0]) state_differs = 1'b1;
      if (u_original.record_q[port][1] != u_mutant.record_q[port][1]) state_differs = 1'b1;
      if (u_original.header_q[port] != u_mutant.header_q[port]) state_differs = 1'b1;
    end
    if (u_original.queue_used != u_mutant.queue_used) state_differs = 1'b1;
    if (u_original.record_valid_q != u_mutant.record_valid_q) state_differs = 1'b1;
    if (u_original.header_valid_q != u_mutant.header_valid_q) state_differs = 1'b1;
    if (u_original.headers_ahead != u_mutant.headers_ahead) state_differs = 1'b1;
    if (u_original.seen != u_mutant.seen) state_differs = 1'b1;
  end

  // The two units hold the same registers, so a starting state of one is also one of the other.
  // Both start in the same state, including the storage that reset leaves alone.
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!state_differs && u_original.stage_q == u_mutant.stage_q);
  end

  // The dividers are cut at their outputs, which carry one free value into both. Each divider
  // is a function of its own starting state and of its divisor and clock enable, which agree.
  always_comb begin
    assume (u_original.reciprocal == u_mutant.reciprocal);
  end

  always_comb begin
    state_agrees : assert (!state_differs);
    valid_stage_agrees : assert (!u_original.stage_valid || u_original.stage_q == u_mutant.stage_q);
    divider_inputs_agree :
    assert (u_original.divisor == u_mutant.divisor &&
        u_original.divide_valid == u_mutant.divide_valid);
    outputs_agree : assert (original == mutant);
  end

endmodule

// both versions of the unit keep their module name, each in its own library
// verilog_format: off
config formal_stage_miter_libraries;
  design work.formal_stage_miter;
  default liblist work original;
  instance formal_stage_miter.u_mutant liblist mutant work;
endconfig
// verilog_format: on
