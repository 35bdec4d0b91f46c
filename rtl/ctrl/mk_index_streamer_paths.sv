module mk_index_streamer_paths
  import mk_pkg::*;
#(
    parameter int unsigned BAG_DEPTH = 256,
    localparam int unsigned BAG_CREDIT_WIDTH = $clog2(BAG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // job at the sequencer
    input  logic                                sequence_valid,
    input  slot_t                               sequence_slot,
    input  logic     [    BAG_NUMBER_WIDTH-1:0] job_bags,
    input  address_t                            job_output_base,
    input  logic     [                    31:0] job_output_stride,
    input  logic     [POSITION_COUNT_WIDTH-1:0] job_positions,
    output logic                                sequence_done,

    // per-slot job fields
    input logic [JOB_SLOTS-1:0] weighted,
    input logic [JOB_SLOTS-1:0] mean,
    input logic [JOB_SLOTS-1:0] scatter,
    input logic [JOB_SLOTS-1:0] adagrad,
    input logic [JOB_SLOTS-1:0] range_abort,
    input logic [JOB_SLOTS-1:0] stop,

    // bag counts, indices and weights, oldest first
    input  logic                   count_valid,
    input  bag_count_t             count_value,
    output logic                   count_pop,
    input  logic       [1:0]       index_count,
    input  logic       [1:0][63:0] index_entry,
    input  logic       [1:0]       index_flag,
    output logic       [1:0]       index_pop,
    input  logic       [1:0]       weight_count,
    input  logic       [1:0][31:0] weight_entry,
    output logic       [1:0]       weight_pop,

    // bag-number beats of adagrad jobs
    output logic  [BAG_CREDIT_WIDTH-1:0]                      bag_credits,
    input  logic                                              bag_reserve_valid,
    input  logic  [                 4:0]                      bag_reserve_beats,
    input  logic                                              bag_release_valid,
    input  logic                                              bag_write_valid,
    input  logic  [  CTL_DATA_WIDTH-1:0]                      bag_write_data,
    input  logic  [                 2:0]                      bag_write_first,
    input  logic  [                 3:0]                      bag_write_end,
    input  logic                                              bag_write_wide,
    input  slot_t                                             bag_write_slot,
    input  logic  [       JOB_SLOTS-1:0][ROW_COUNT_WIDTH-1:0] bag_bound,
    output logic  [       JOB_SLOTS-1:0]                      bag_drained,

    mk_bag_if.streamer port0,
    mk_bag_if.streamer port1,
    mk_bag_if.empty_source empty_bags,

    // progress and out-of-range reports
    output logic      [JOB_SLOTS-1:0][1:0] bags_sent,
    output logic      [JOB_SLOTS-1:0][1:0] rows_flagged,
    input  logic                           log_free,
    output logic                           range_valid,
    output logic                           range_stop,
    output slot_t                          range_slot,
    output logic      [         63:0]      range_index,
    output log_code_e                      range_code,
    output logic      [JOB_SLOTS-1:0]      holds
);

  logic [JOB_SLOTS-1:0] former_holds;
  logic [JOB_SLOTS-1:0] scatter_holds;
  logic [JOB_SLOTS-1:0] adagrad_holds;

  // each path starts a job only once the other has sent everything, so that at most one of them
  // drives a port or pops a queue
  logic gather_valid;
  logic gather_done;
  logic gather_count_pop;
  logic [1:0] gather_index_pop;
  logic [1:0] gather_weight_pop;
  logic [JOB_SLOTS-1:0][1:0] gather_flagged;
  logic gather_range_valid;
  logic gather_range_stop;
  slot_t gather_range_slot;
  logic [63:0] gather_range_index;
  logic scatter_valid;
  logic scatter_done;
  logic scatter_count_pop;
  logic [1:0] scatter_index_pop;
  logic [1:0] scatter_weight_pop;
  logic [JOB_SLOTS-1:0][1:0] scatter_flagged;
  logic scatter_range_valid;
  logic scatter_range_stop;
  slot_t scatter_range_slot;
  logic [63:0] scatter_range_index;
  logic adagrad_valid;
  logic adagrad_done;
  logic [1:0] adagrad_index_pop;
  logic [1:0] adagrad_weight_pop;
  logic [JOB_SLOTS-1:0][1:0] adagrad_flagged;
  logic adagrad_range_valid;
  logic adagrad_range_stop;
  slot_t adagrad_range_slot;
  logic [63:0] adagrad_range_index;
  log_code_e adagrad_range_code;

  assign gather_valid = sequence_valid && !scatter[sequence_slot] && !adagrad[sequence_slot] &&
      scatter_holds == '0 && adagrad_holds == '0;
  assign scatter_valid = sequence_valid && scatter[sequence_slot] && former_holds == '0 &&
      adagrad_holds == '0;
  assign adagrad_valid = sequence_valid && adagrad[sequence_slot] && former_holds == '0 &&
      scatter_holds == '0;

  mk_bag_if gather_port0 ();
  mk_bag_if gather_port1 ();
  mk_bag_if scatter_port0 ();
  mk_bag_if scatter_port1 ();
  mk_bag_if adagrad_port0 ();
  mk_bag_if adagrad_port1 ();

  mk_index_streamer_former u_former (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(gather_valid),
      .job_slot(sequence_slot),
      .job_bags(job_bags),
      .job_output_base(job_output_base),
      .job_output_stride(job_output_stride),
      .job_done(gather_done),
      .weighted(weighted),
      .range_abort(range_abort),
      .stop(stop),
      .count_valid(count_valid),
      .count_value(count_value),
      .count_pop(gather_count_pop),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(gather_index_pop),
      .weight_count(weight_count),
      .weight_entry(weight_entry),
      .weight_pop(gather_weight_pop),
      .port0(gather_port0),
      .port1(gather_port1),
      .empty_bags(empty_bags),
      .bags_sent(bags_sent),
      .rows_flagged(gather_flagged),
      .log_free(log_free),
      .range_valid(gather_range_valid),
      .range_stop(gather_range_stop),
      .range_slot(gather_range_slot),
      .range_index(gather_range_index),
      .holds(former_holds)
  );

  mk_index_streamer_scatter u_scatter (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(scatter_valid),
      .job_slot(sequence_slot),
      .job_bags(job_bags),
      .job_output_base(job_output_base),
      .job_output_stride(job_output_stride),
      .job_weighted(weighted[sequence_slot]),
      .job_mean(mean[sequence_slot]),
      .job_range_abort(range_abort[sequence_slot]),
      .job_done(scatter_done),
      .stop(stop),
      .count_valid(count_valid),
      .count_value(count_value),
      .count_pop(scatter_count_pop),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(scatter_index_pop),
      .weight_count(weight_count),
      .weight_entry(weight_entry),
      .weight_pop(scatter_weight_pop),
      .port0(scatter_port0),
      .port1(scatter_port1),
      .rows_flagged(scatter_flagged),
      .log_free(log_free),
      .range_valid(scatter_range_valid),
      .range_stop(scatter_range_stop),
      .range_slot(scatter_range_slot),
      .range_index(scatter_range_index),
      .holds(scatter_holds)
  );

  mk_index_streamer_adagrad #(
      .BAG_DEPTH(BAG_DEPTH)
  ) u_adagrad (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(adagrad_valid),
      .job_slot(sequence_slot),
      .job_gradient_base(job_output_base),
      .job_gradient_stride(job_output_stride),
      .job_positions(job_positions),
      .job_weighted(weighted[sequence_slot]),
      .job_range_abort(range_abort[sequence_slot]),
      .job_done(adagrad_done),
      .stop(stop),
      .bag_credits(bag_credits),
      .bag_reserve_valid(bag_reserve_valid),
      .bag_reserve_beats(bag_reserve_beats),
      .bag_release_valid(bag_release_valid),
      .bag_write_valid(bag_write_valid),
      .bag_write_data(bag_write_data),
      .bag_write_first(bag_write_first),
      .bag_write_end(bag_write_end),
      .bag_write_wide(bag_write_wide),
      .bag_write_slot(bag_write_slot),
      .bag_bound(bag_bound),
      .bag_drained(bag_drained),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .index_pop(adagrad_index_pop),
      .weight_count(weight_count),
      .weight_entry(weight_entry),
      .weight_pop(adagrad_weight_pop),
      .port0(adagrad_port0),
      .port1(adagrad_port1),
      .rows_flagged(adagrad_flagged),
      .log_free(log_free),
      .range_valid(adagrad_range_valid),
      .range_stop(adagrad_range_stop),
      .range_slot(adagrad_range_slot),
      .range_index(adagrad_range_index),
      .range_code(adagrad_range_code),
      .holds(adagrad_holds)
  );

  assign sequence_done = gather_done || scatter_done || adagrad_done;
  assign count_pop = gather_count_pop || scatter_count_pop;
  assign index_pop = gather_index_pop | scatter_index_pop | adagrad_index_pop;
  assign weight_pop = gather_weight_pop | scatter_weight_pop | adagrad_weight_pop;
  assign rows_flagged = gather_flagged | scatter_flagged | adagrad_flagged;
  assign range_valid = gather_range_valid || scatter_range_valid || adagrad_range_valid;
  assign range_stop = gather_range_stop || scatter_range_stop || adagrad_range_stop;

  always_comb begin
    range_slot  = gather_range_slot;
    range_index = gather_range_index;
    range_code  = LOG_INDEX_RANGE;
    if (scatter_range_valid) begin
      range_slot  = scatter_range_slot;
      range_index = scatter_range_index;
    end
    if (adagrad_range_valid) begin
      range_slot  = adagrad_range_slot;
      range_index = adagrad_range_index;
      range_code  = adagrad_range_code;
    end
  end

  // port outputs of the path that holds them
  always_comb begin
    port0.header = gather_port0.header;
    port0.record = gather_port0.record;
    port1.header = gather_port1.header;
    port1.record = gather_port1.record;
    if (scatter_port0.header_valid) port0.header = scatter_port0.header;
    if (scatter_port0.record_valid != '0) port0.record = scatter_port0.record;
    if (scatter_port1.header_valid) port1.header = scatter_port1.header;
    if (scatter_port1.record_valid != '0) port1.record = scatter_port1.record;
    if (adagrad_port0.header_valid) port0.header = adagrad_port0.header;
    if (adagrad_port0.record_valid != '0) port0.record = adagrad_port0.record;
    if (adagrad_port1.header_valid) port1.header = adagrad_port1.header;
    if (adagrad_port1.record_valid != '0) port1.record = adagrad_port1.record;
  end

  assign port0.header_valid = gather_port0.header_valid || scatter_port0.header_valid ||
      adagrad_port0.header_valid;
  assign port0.record_valid = gather_port0.record_valid | scatter_port0.record_valid |
      adagrad_port0.record_valid;
  assign port1.header_valid = gather_port1.header_valid || scatter_port1.header_valid ||
      adagrad_port1.header_valid;
  assign port1.record_valid = gather_port1.record_valid | scatter_port1.record_valid |
      adagrad_port1.record_valid;

  assign gather_port0.header_ready = port0.header_ready;
  assign gather_port0.record_ready = port0.record_ready;
  assign gather_port0.queued_rows = port0.queued_rows;
  assign gather_port1.header_ready = port1.header_ready;
  assign gather_port1.record_ready = port1.record_ready;
  assign gather_port1.queued_rows = port1.queued_rows;
  assign scatter_port0.header_ready = port0.header_ready;
  assign scatter_port0.record_ready = port0.record_ready;
  assign scatter_port0.queued_rows = port0.queued_rows;
  assign scatter_port1.header_ready = port1.header_ready;
  assign scatter_port1.record_ready = port1.record_ready;
  assign scatter_port1.queued_rows = port1.queued_rows;
  assign adagrad_port0.header_ready = port0.header_ready;
  assign adagrad_port0.record_ready = port0.record_ready;
  assign adagrad_port0.queued_rows = port0.queued_rows;
  assign adagrad_port1.header_ready = port1.header_ready;
  assign adagrad_port1.record_ready = port1.record_ready;
  assign adagrad_port1.queued_rows = port1.queued_rows;

  assign holds = former_holds | scatter_holds | adagrad_holds;

endmodule
