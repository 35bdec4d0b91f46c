module mk_index_streamer_scan
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // offset beats, 32-bit words [beat_first, beat_end) valid
    input logic                       beat_valid,
    input logic                       beat_drop,
    input logic  [CTL_DATA_WIDTH-1:0] beat_data,
    input logic  [               2:0] beat_first,
    input logic  [               3:0] beat_end,
    input slot_t                      beat_slot,
    input logic                       beat_wide,
    input logic                       beat_job_first,
    input logic                       beat_job_last,

    input logic [JOB_SLOTS-1:0] stop,
    input logic [JOB_SLOTS-1:0] clear,

    // bag counts, lanes [count_first, count_end) valid
    output logic                          count_valid,
    output logic  [8*BAG_COUNT_WIDTH-1:0] count_data,
    output logic  [                  2:0] count_first,
    output logic  [                  3:0] count_end,
    output slot_t                         count_slot,
    output logic                          count_release,

    // index positions covered by the offsets seen so far
    output logic [JOB_SLOTS-1:0]       start_known,
    output logic [JOB_SLOTS-1:0][63:0] start,
    output logic [JOB_SLOTS-1:0][63:0] limit,
    output logic [JOB_SLOTS-1:0]       complete,

    // decreasing offsets or an oversized bag
    output logic                         error_valid,
    output slot_t                        error_slot,
    output logic  [BAG_NUMBER_WIDTH-1:0] error_bag,

    output logic  stage_valid,
    output slot_t stage_slot
);

  localparam int unsigned BEAT_LANES = 8;
  localparam int unsigned COUNT_BITS = BAG_COUNT_WIDTH;

  // lanes of the incoming beat
  logic [BEAT_LANES-1:0][63:0] value;
  logic [2:0] first_lane;
  logic [3:0] end_lane;
  logic [63:0] held;

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_value
    if (lane < BEAT_LANES / 2) begin : g_pair
      assign value[lane] = beat_wide ? beat_data[64*lane+:64] : 64'(beat_data[32*lane+:32]);
    end else begin : g_single
      assign value[lane] = beat_wide ? 64'd0 : 64'(beat_data[32*lane+:32]);
    end
  end

  assign first_lane = beat_wide ? {1'b0, beat_first[2:1]} : beat_first;
  assign end_lane   = beat_wide ? {1'b0, beat_end[3:1]} : beat_end;

  // differences of neighbouring offsets
  logic [BEAT_LANES-1:0] in_range;
  logic [BEAT_LANES-1:0] pair;
  logic [BEAT_LANES-1:0] bad;
  logic [BEAT_LANES-1:0][COUNT_BITS-1:0] counts;

  assign in_range = (BEAT_LANES'('1) << first_lane) & ~BEAT_LANES'({BEAT_LANES{1'b1}} << end_lane);

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_pair
    logic [63:0] previous;
    logic [64:0] difference;

    if (lane == 0) begin : g_first
      assign previous = held;
    end else begin : g_next
      assign previous = 3'(lane) == first_lane ? held : value[lane-1];
    end

    assign pair[lane] = in_range[lane] && !(beat_job_first && 3'(lane) == first_lane);
    assign difference = {1'b0, value[lane]} - {1'b0, previous};

    // a borrow is a decrease
    assign bad[lane] = pair[lane] && (difference[64] || difference[63:0] > 64'(MAX_BAG_INDICES));
    assign counts[lane] = difference[COUNT_BITS-1:0];
  end

  always_ff @(posedge clk) begin
    if (beat_valid && !beat_drop) held <= value[end_lane-1'b1];
  end

  // scan stage
  logic stage_drop;
  logic [BEAT_LANES-1:0] stage_pair;
  logic [BEAT_LANES-1:0] stage_bad;
  logic [BEAT_LANES-1:0][COUNT_BITS-1:0] stage_counts;
  logic [3:0] stage_first_pair;
  logic [3:0] stage_end;
  logic stage_job_first;
  logic stage_job_last;
  logic [63:0] stage_first_value;
  logic [63:0] stage_last_value;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= beat_valid;
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage_drop <= beat_drop;
      stage_pair <= pair;
      stage_bad <= bad;
      stage_counts <= counts;
      stage_first_pair <= {1'b0, first_lane} + 4'(beat_job_first);
      stage_end <= end_lane;
      stage_slot <= beat_slot;
      stage_job_first <= beat_job_first;
      stage_job_last <= beat_job_last;
      stage_first_value <= value[first_lane];
      stage_last_value <= value[end_lane-1'b1];
    end
  end

  // counts, limits and errors
  logic stopped;
  logic [BAG_NUMBER_WIDTH-1:0] scanned_bags;
  logic [BAG_NUMBER_WIDTH-1:0] bags_before;
  logic [2:0] bad_lane;
  logic accept;

  assign stopped = stage_drop || stop[stage_slot];
  assign bags_before = stage_job_first ? '0 : scanned_bags;

  always_comb begin
    bad_lane = '0;
    for (int lane = BEAT_LANES - 1; lane >= 0; lane--) begin
      if (stage_bad[lane]) bad_lane = 3'(lane);
    end
  end

  assign error_valid = stage_valid && !stopped && |stage_bad;
  assign error_slot = stage_slot;
  assign error_bag = bags_before + BAG_NUMBER_WIDTH'({1'b0, bad_lane} - stage_first_pair);

  assign accept = stage_valid && !stopped && !(|stage_bad);
  assign count_valid = accept && |stage_pair;
  assign count_data = stage_counts;
  assign count_first = stage_first_pair[2:0];
  assign count_end = stage_end;
  assign count_slot = stage_slot;
  assign count_release = stage_valid && !count_valid;

  always_ff @(posedge clk) begin
    if (accept) scanned_bags <= bags_before + BAG_NUMBER_WIDTH'(stage_end - stage_first_pair);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_known <= '0;
      complete <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (clear[slot]) begin
          start_known[slot] <= 1'b0;
          complete[slot] <= 1'b0;
        end else if (accept && stage_slot == slot_t'(slot)) begin
          if (stage_job_first) start_known[slot] <= 1'b1;
          if (stage_job_last) complete[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      limit[stage_slot] <= stage_last_value;
      if (stage_job_first) start[stage_slot] <= stage_first_value;
    end
  end

endmodule
