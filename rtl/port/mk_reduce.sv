module mk_reduce
  import mk_pkg::*;
#(
    parameter bit LANE_GATING = 1'b1
) (
    input logic clk,
    input logic rst_n,
    mk_step_if.sink step,
    mk_open_if.accumulator open,
    mk_job_if.unit jobs,
    mk_drain_if.source drain,
    mk_job_event_if.source events,
    output logic busy
);

  localparam int unsigned FMA_STAGES = mk_fp_pkg::FMA_LATENCY;
  localparam int unsigned WRITE_STAGE = FMA_STAGES + 1;
  localparam int unsigned MAX_READ_STAGE = WRITE_STAGE - 1;

  typedef logic [GROUP_LANES-1:0][31:0] group_data_t;

  typedef struct packed {
    acc_word_t word;
    acc_word_t bag;
    slot_t slot;
    group_mask_t groups;
    logic max_mode;
    logic first_row;
    logic bag_end;
    logic discard;
  } stage_t;

  // step decode
  logic step_discard;
  group_mask_t step_groups;
  logic step_max;
  logic step_reads;
  logic step_sum_read;
  logic accept;
  logic step_read;

  assign step_discard = step.discard || jobs.aborted[step.slot];
  assign step_groups = step_discard ? '0 : step.groups;
  assign step_max = jobs.job[step.slot].pool == POOL_MAX;
  assign step_reads = !step.first_row && step_groups != '0;
  assign step_sum_read = step_reads && !step_max;

  // step pipeline, one stage per cycle from the tile read to the write
  logic [WRITE_STAGE:1] stage_valid;
  stage_t stage[1:WRITE_STAGE];
  stage_t write_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[WRITE_STAGE-1:1], accept};
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage[1] <= '{
          word: step.word,
          bag: step.bag,
          slot: step.slot,
          groups: step_groups,
          max_mode: step_max,
          first_row: step.first_row,
          bag_end: step.bag_end,
          discard: step_discard
      };
    end
    for (int unsigned position = 2; position <= WRITE_STAGE; position++) begin
      if (stage_valid[position-1]) stage[position] <= stage[position-1];
    end
  end

  assign write_stage = stage[WRITE_STAGE];

  // scoreboard of writes in flight
  logic hazard;

  always_comb begin
    hazard = 1'b0;
    for (int unsigned position = 1; position <= WRITE_STAGE; position++) begin
      if (stage_valid[position] && stage[position].word == step.word &&
          (stage[position].groups & step_groups) != '0) begin
        hazard = 1'b1;
      end
    end
  end

  // max steps read the accumulator late, so the old value meets the product at the write stage
  group_mask_t max_read_groups;

  assign max_read_groups = stage_valid[MAX_READ_STAGE] && stage[MAX_READ_STAGE].max_mode &&
      !stage[MAX_READ_STAGE].first_row ? stage[MAX_READ_STAGE].groups : '0;

  // drain word reads
  logic drain_request;
  acc_word_t drain_address;
  acc_word_t drain_bag;
  logic drain_last;
  logic drain_possible;
  logic drain_starved;
  logic drain_read;
  logic read_pending;
  logic pending_last;
  acc_word_t pending_bag;
  logic word_valid_q;
  logic word_last_q;
  acc_word_t word_bag_q;
  lane_data_t word_q;
  lane_data_t tile_word;
  logic release_valid;

  assign drain_possible = drain_request && !read_pending && (!word_valid_q || drain.word_ready);
  assign drain_starved = drain_request && !read_pending && !word_valid_q;

  // steps win the read ports unless the drain output register is empty
  assign step.ready = rst_n && !hazard &&
      !(step_sum_read && (step_groups & max_read_groups) != '0) && !(drain_starved && step_reads);
  assign accept = step.valid && step.ready;
  assign step_read = accept && step_sum_read;
  assign drain_read = drain_possible && !step_read && max_read_groups == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      read_pending <= drain_read;
      if (read_pending) word_valid_q <= 1'b1;
      else if (drain.word_ready) word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      pending_last <= drain_last;
      pending_bag  <= drain_bag;
    end
    if (read_pending) begin
      word_q <= tile_word;
      word_last_q <= pending_last;
      word_bag_q <= pending_bag;
    end
  end

  assign drain.word_valid = word_valid_q;
  assign drain.word = word_q;
  assign drain.word_last = word_last_q;
  assign release_valid = word_valid_q && drain.word_ready && word_last_q;

  // lane groups, each with its own accumulator tile
  logic [LANE_GROUPS-1:0] tile_read_enable;
  acc_word_t tile_read_address[LANE_GROUPS];
  logic [LANE_GROUPS-1:0] tile_write_enable;
  logic [LANE_GROUPS-1:0] lane_enable;
  group_data_t tile_read_data[LANE_GROUPS];
  logic write_allowed;
  logic take_max;

  // Lane groups written since each word was claimed. A drain reads only these tiles, so the last
  // word of a bag that fills fewer than eight groups leaves the others disabled.
  group_mask_t word_groups[ACC_WORDS];
  logic [ACC_WORDS-1:0] word_claimed;
  group_mask_t drain_groups;

  always_comb begin
    word_claimed = '0;
    if (open.valid && open.ready) begin
      for (int unsigned offset = 0; offset < MAX_BAG_WORDS; offset++) begin
        if (offset < 32'(open.bag.words)) word_claimed[open.base+acc_word_t'(offset)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned word = 0; word < ACC_WORDS; word++) begin
      if (!rst_n || word_claimed[word]) begin
        word_groups[word] <= '0;
      end else if (write_allowed && write_stage.word == acc_word_t'(word)) begin
        word_groups[word] <= word_groups[word] | write_stage.groups;
      end
    end
  end

  assign drain_groups = word_groups[drain_address];

  assign write_allowed = stage_valid[WRITE_STAGE] && !jobs.aborted[write_stage.slot];
  assign take_max = write_stage.max_mode && !write_stage.first_row;

  always_comb begin
    lane_enable = '0;
    for (int unsigned position = 1; position <= FMA_STAGES; position++) begin
      if (stage_valid[position]) lane_enable |= stage[position].groups;
    end
  end

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    assign tile_read_enable[group] = (step_read && step_groups[group]) ||
        max_read_groups[group] || (drain_read && drain_groups[group]);
    assign tile_read_address[group] = drain_read ? drain_address :
        max_read_groups[group] ? stage[MAX_READ_STAGE].word : step.word;
    assign tile_write_enable[group] = write_allowed && write_stage.groups[group];

    mk_reduce_group #(
        .LANE_GATING(LANE_GATING)
    ) u_group (
        .clk(clk),
        .load(accept && step_groups[group]),
        .weight(step.weight),
        .value(step.value[group*GROUP_LANES+:GROUP_LANES]),
        .addend_read(!step_max && !step.first_row),
        .addend_negative(step_max),
        .lane_enable(lane_enable[group]),
        .read_enable(tile_read_enable[group]),
        .read_address(tile_read_address[group]),
        .read_data(tile_read_data[group]),
        .write_enable(tile_write_enable[group]),
        .write_address(write_stage.word),
        .take_max(take_max)
    );

    assign tile_word[group*GROUP_LANES+:GROUP_LANES] = tile_read_data[group];
  end

  // regions and drain order
  localparam int unsigned EVENT_COUNT_WIDTH = events.COUNT_WIDTH;

  logic bags_busy;
  logic [JOB_SLOTS-1:0][1:0] bags_discarded;

  mk_reduce_bags u_bags (
      .clk(clk),
      .rst_n(rst_n),
      .open(open),
      .jobs(jobs),
      .written_valid(stage_valid[WRITE_STAGE]),
      .written_bag(write_stage.bag),
      .written_slot(write_stage.slot),
      .written_discard(write_stage.discard),
      .written_bag_end(write_stage.bag_end),
      .header_valid(drain.bag_valid),
      .header_ready(drain.bag_ready),
      .header(drain.bag),
      .read_request(drain_request),
      .read_address(drain_address),
      .read_bag(drain_bag),
      .read_last(drain_last),
      .read_issue(drain_read),
      .release_valid(release_valid),
      .release_bag(word_bag_q),
      .bags_discarded(bags_discarded),
      .busy(bags_busy)
  );

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_discarded
    assign events.bags_discarded[slot] = EVENT_COUNT_WIDTH'(bags_discarded[slot]);
  end

  // other job events belong to other units
  assign events.bags_sent = '0;
  assign events.bags_written = '0;
  assign events.rows_flagged = '0;
  assign events.index_error = '0;
  assign events.read_error = '0;
  assign events.write_error = '0;
  assign events.stream_done = '0;
  assign events.offset_error = '0;
  assign events.array_error = '0;

  assign busy = bags_busy || stage_valid != '0 || read_pending || word_valid_q;

endmodule
