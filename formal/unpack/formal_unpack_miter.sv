module formal_unpack_miter
  import mk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           beat_valid,
    input logic      [ROW_DATA_WIDTH-1:0] beat_data,
    input logic                           beat_first,
    input logic                           beat_last,
    input row_info_t                      beat_info,
    input logic      [     JOB_SLOTS-1:0] active,
    input logic      [     JOB_SLOTS-1:0] aborted,
    input job_t                           job       [JOB_SLOTS],
    input logic                           step_ready
);

  localparam int unsigned LATENCY = mk_fp_pkg::DEQUANT_LATENCY;

  mk_job_if jobs ();
  mk_beat_if original_beat ();
  mk_beat_if mutant_beat ();
  mk_step_if original_step ();
  mk_step_if mutant_step ();

  assign jobs.active = active;
  assign jobs.aborted = aborted;
  assign jobs.job = job;

  assign original_beat.valid = beat_valid;
  assign original_beat.data = beat_data;
  assign original_beat.first = beat_first;
  assign original_beat.last = beat_last;
  assign original_beat.info = beat_info;
  assign mutant_beat.valid = beat_valid;
  assign mutant_beat.data = beat_data;
  assign mutant_beat.first = beat_first;
  assign mutant_beat.last = beat_last;
  assign mutant_beat.info = beat_info;

  assign original_step.ready = step_ready;
  assign mutant_step.ready = step_ready;

  logic original_busy;
  logic mutant_busy;

  mk_unpack u_original (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (original_beat),
      .jobs (jobs),
      .step (original_step),
      .busy (original_busy)
  );

  mk_unpack u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (mutant_beat),
      .jobs (jobs),
      .step (mutant_step),
      .busy (mutant_busy)
  );

  // power-on state
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Entry i of the original is entry i ^ 1 of the mutant, the read pointers differ, and every other
  // register and gate latch holds the same value in both. The mapping is assumed at power-on, where
  // any state is possible, and proved in every later cycle, so that every power-on state of one
  // design has a partner in the other that no port can tell apart.
  logic read_mapped;
  logic entries_mapped;
  logic control_mapped;
  logic stages_mapped;

  assign read_mapped = u_mutant.input_read == !u_original.input_read;

  assign entries_mapped = u_mutant.input_buffer[1] == u_original.input_buffer[0] &&
      u_mutant.input_buffer[0] == u_original.input_buffer[1];

  assign control_mapped = u_mutant.input_count == u_original.input_count &&
      u_mutant.beat_started == u_original.beat_started &&
      u_mutant.position == u_original.position &&
      u_mutant.remaining == u_original.remaining &&
      u_mutant.element == u_original.element &&
      u_mutant.held == u_original.held &&
      u_mutant.stage_valid == u_original.stage_valid;

  always_comb begin
    stages_mapped = 1'b1;
    for (int i = 0; i <= LATENCY; i++) begin
      if (u_mutant.stage[i] != u_original.stage[i]) stages_mapped = 1'b0;
    end
  end

  logic [LANE_GROUPS-1:0] groups_mapped;
  logic [LANES-1:0] lanes_mapped;

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_group
    assign groups_mapped[g] =
        u_mutant.g_group[g].group_class == u_original.g_group[g].group_class &&
        u_mutant.g_group[g].group_scale == u_original.g_group[g].group_scale &&
        u_mutant.g_group[g].group_bias == u_original.g_group[g].group_bias &&
        u_mutant.g_group[g].u_float_gate.enable_latched ==
        u_original.g_group[g].u_float_gate.enable_latched &&
        u_mutant.g_group[g].u_dequant_gate.enable_latched ==
        u_original.g_group[g].u_dequant_gate.enable_latched;

    for (genvar k = 0; k < GROUP_LANES; k++) begin : g_lane
      logic pipes_mapped;
      logic dequant_mapped;
      logic normalize_mapped;

      always_comb begin
        pipes_mapped = 1'b1;
        for (int i = 0; i < LATENCY; i++) begin
          if (u_mutant.g_group[g].g_lane[k].live_pipe[i] !=
              u_original.g_group[g].g_lane[k].live_pipe[i] ||
              u_mutant.g_group[g].g_lane[k].float_pipe[i] !=
              u_original.g_group[g].g_lane[k].float_pipe[i]) begin
            pipes_mapped = 1'b0;
          end
        end
      end

      assign dequant_mapped =
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_product ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_product &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_addend ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_addend &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_exponent_base ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_exponent_base &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_product_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_product_sign &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_addend_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_addend_sign &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_invalid ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_invalid &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_infinite ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_infinite &&
          u_mutant.g_group[g].g_lane[k].u_dequant.s1_inf_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.s1_inf_sign;

      assign normalize_mapped =
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_magnitude ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_magnitude &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_shift ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_shift &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_exponent_base ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_exponent_base &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_sign &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_zero_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_zero_sign &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_zero ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_zero &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_invalid ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_invalid &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_infinite ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_infinite &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.s1_inf_sign ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.s1_inf_sign &&
          u_mutant.g_group[g].g_lane[k].u_dequant.u_normalize.result ==
          u_original.g_group[g].g_lane[k].u_dequant.u_normalize.result;

      assign lanes_mapped[g*GROUP_LANES+k] = pipes_mapped && dequant_mapped && normalize_mapped &&
          u_mutant.g_group[g].g_lane[k].operand == u_original.g_group[g].g_lane[k].operand &&
          u_mutant.g_group[g].g_lane[k].code_operand ==
          u_original.g_group[g].g_lane[k].code_operand &&
          u_mutant.g_group[g].g_lane[k].live_operand ==
          u_original.g_group[g].g_lane[k].live_operand;
    end
  end

  always_comb begin
    if (initial_cycle) begin
      assume (read_mapped);
      assume (entries_mapped);
      assume (control_mapped);
      assume (stages_mapped);
      assume (groups_mapped == '1);
      assume (lanes_mapped == '1);
    end
  end

  // ports
  logic ports_mapped;

  assign ports_mapped = mutant_beat.ready == original_beat.ready &&
      mutant_busy == original_busy &&
      mutant_step.valid == original_step.valid &&
      mutant_step.value == original_step.value &&
      mutant_step.groups == original_step.groups &&
      mutant_step.word == original_step.word &&
      mutant_step.bag == original_step.bag &&
      mutant_step.slot == original_step.slot &&
      mutant_step.weight == original_step.weight &&
      mutant_step.first_row == original_step.first_row &&
      mutant_step.row_end == original_step.row_end &&
      mutant_step.bag_end == original_step.bag_end &&
      mutant_step.discard == original_step.discard &&
      mutant_step.scatter == original_step.scatter &&
      mutant_step.error == original_step.error;

  always_comb begin
    read_swapped : assert (read_mapped);
    entries_swapped : assert (entries_mapped);
    control_agrees : assert (control_mapped);
    stages_agree : assert (stages_mapped);
    groups_agree : assert (groups_mapped == '1);
    lanes_agree : assert (lanes_mapped == '1);
    ports_agree : assert (ports_mapped);
  end

endmodule

// both versions of the unit keep their module name, each in its own library
// verilog_format: off
config formal_unpack_miter_libraries;
  design work.formal_unpack_miter;
  default liblist work original;
  instance formal_unpack_miter.u_mutant liblist mutant work;
endconfig
// verilog_format: on
