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
    mk_close_if.datapath close,
    mk_row_drain_if.source row_drain,
    mk_update_status_if.datapath status,
    mk_job_event_if.source events,
    output logic busy
);

  localparam int unsigned FMA_STAGES = mk_fp_pkg::FMA_LATENCY;
  localparam int unsigned WRITE_STAGE = FMA_STAGES + 1;
  localparam int unsigned MAX_READ_STAGE = WRITE_STAGE - 1;
  localparam int unsigned SCATTER_WRITE_STAGE = WRITE_STAGE + 1;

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
    logic scatter;
  } stage_t;

  typedef struct packed {
    logic write;
    logic occurrence_end;
    destination_t destination;
    logic flag;
    logic round_half;
    logic round_brain;
  } scatter_stage_t;

  // step decode
  logic step_discard;
  group_mask_t step_groups;
  logic step_max;
  logic step_reads;
  logic step_sum_read;
  logic accept;
  logic step_read;

  assign step_discard = step.discard || jobs.aborted[step.slot];
  assign step_max = jobs.job[step.slot].pool == POOL_MAX;

  // scatter step decode
  logic step_scatter;
  logic step_gradient_load;
  logic step_open;
  logic step_join;
  logic step_update;
  logic step_hold;
  logic destination_failed;
  logic [GRADIENT_WORDS-1:0] gradient_failed;
  logic occurrence_failed;
  logic step_flag;
  gradient_word_t gradient_address;
  group_mask_t step_data_groups;
  row_format_e table_format;

  assign step_scatter = step.scatter.kind != ENTRY_GATHER;
  assign step_gradient_load = step.scatter.kind == ENTRY_GRADIENT;
  assign step_open = step.scatter.kind == ENTRY_OPEN;
  assign step_join = step.scatter.kind == ENTRY_JOIN;
  assign step_update = step_open || step_join;
  assign gradient_address = step.scatter.gradient + gradient_word_t'(step.word - step.bag);
  assign table_format = jobs.job[step.slot].table_desc.format;

  // An occurrence fails on its own read error, on its destination's opening read or on its
  // bag's gradient load. A failed join still runs through the lanes but writes nothing, which
  // keeps the failure lookups off the ready path.
  assign occurrence_failed = gradient_failed[step.scatter.gradient] ||
      (step_open && step.error) || (step_join && destination_failed);

  // adagrad step decode; a dropped position comes as one step without lanes
  logic step_momentum;
  logic step_park;
  logic step_run;
  logic step_adagrad;
  logic step_updated;
  logic run_contributes;
  logic run_flag;

  assign step_momentum = step.scatter.kind == ENTRY_MOMENTUM;
  assign step_park = step.scatter.kind == ENTRY_PARK;
  assign step_run = step.scatter.kind == ENTRY_RUN_GRADIENT;
  assign step_adagrad = step_momentum || step_park || step_run;
  assign run_contributes = step_run && !step.error && step_data_groups != '0;
  assign run_flag = step_run && step.row_end && !step_discard && step.groups != '0 &&
      (step.error || destination_failed) && jobs.job[step.slot].range_rule == RANGE_ZERO;

  // lanes and reads of the step
  assign step_data_groups = step_discard ? '0 : step.groups;
  assign step_groups = step_gradient_load || step_momentum || step_park ? '0 :
      step_run && step.error ? '0 : step_data_groups;
  assign step_flag = step_update && step.row_end && occurrence_failed && !step_discard &&
      jobs.job[step.slot].range_rule == RANGE_ZERO;
  assign step_reads = step_scatter ? (step_join || (step_run && step_updated)) &&
      step_groups != '0 : !step.first_row && step_groups != '0;
  assign step_sum_read = step_reads && !step_max;

  // optimizer steps take the lanes ahead of unpack steps
  logic optimizer_valid;
  logic optimizer_ready;
  logic optimizer_accept;
  logic optimizer_square;
  acc_word_t optimizer_word;
  group_mask_t optimizer_groups;
  gradient_word_t optimizer_gradient;
  logic [31:0] optimizer_weight;
  slot_t optimizer_slot;
  destination_t optimizer_destination;
  logic issue;
  acc_word_t issue_word;
  group_mask_t issue_groups;
  row_format_e optimizer_format;

  assign issue_word = optimizer_valid ? optimizer_word : step.word;
  assign issue_groups = optimizer_valid ? optimizer_groups : step_groups;
  assign optimizer_format = jobs.job[optimizer_slot].table_desc.format;

  // step pipeline, one stage per cycle from the tile read to the write
  logic [SCATTER_WRITE_STAGE:1] stage_valid;
  stage_t stage[1:SCATTER_WRITE_STAGE];
  scatter_stage_t scatter_stage[1:SCATTER_WRITE_STAGE];
  stage_t write_stage;

  // only scatter steps go on to the rounding stage
  logic rounding;

  assign rounding = stage_valid[WRITE_STAGE] && stage[WRITE_STAGE].scatter;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {rounding, stage_valid[WRITE_STAGE-1:1], issue};
  end

  always_ff @(posedge clk) begin
    if (optimizer_accept) begin
      stage[1] <= '{
          word: optimizer_word,
          bag: optimizer_word,
          slot: optimizer_slot,
          groups: optimizer_groups,
          max_mode: 1'b0,
          first_row: 1'b0,
          bag_end: 1'b0,
          discard: 1'b0,
          scatter: 1'b1
      };
      scatter_stage[1] <= '{
          write: !optimizer_square,
          occurrence_end: 1'b0,
          destination: optimizer_destination,
          flag: 1'b0,
          round_half: !optimizer_square && optimizer_format == FORMAT_FP16,
          round_brain: !optimizer_square && optimizer_format == FORMAT_BF16
      };
    end else if (accept) begin
      stage[1] <= '{
          word: step.word,
          bag: step.bag,
          slot: step.slot,
          groups: step_groups,
          max_mode: step_max,
          first_row: step.first_row,
          bag_end: step.bag_end,
          discard: step_discard,
          scatter: step_scatter
      };
      scatter_stage[1] <= '{
          write: !(step_join && occurrence_failed),
          occurrence_end: (step_update || step_run) && step.row_end,
          destination: step.scatter.destination,
          flag: step_flag || run_flag,
          round_half: !step_adagrad && table_format == FORMAT_FP16,
          round_brain: !step_adagrad && table_format == FORMAT_BF16
      };
    end
    for (int unsigned position = 2; position <= SCATTER_WRITE_STAGE; position++) begin
      if (stage_valid[position-1]) begin
        stage[position] <= stage[position-1];
        scatter_stage[position] <= scatter_stage[position-1];
      end
    end
  end

  assign write_stage = stage[WRITE_STAGE];

  // scoreboard of writes in flight
  logic hazard;

  always_comb begin
    hazard = 1'b0;
    for (int unsigned position = 1; position <= SCATTER_WRITE_STAGE; position++) begin
      if (stage_valid[position] && stage[position].word == issue_word &&
          (stage[position].groups & issue_groups) != '0) begin
        hazard = 1'b1;
      end
    end
  end

  // A gather step right behind a scatter step would reach the tile write port in the same
  // cycle, because scatter steps write one stage later. The two kinds never share a job.
  logic kind_change;

  assign kind_change = !optimizer_valid && !step_scatter && stage_valid[1] && stage[1].scatter;

  // max steps read the accumulator late, so the old value meets the product at the write stage
  group_mask_t max_read_groups;

  assign max_read_groups = stage_valid[MAX_READ_STAGE] && stage[MAX_READ_STAGE].max_mode &&
      !stage[MAX_READ_STAGE].first_row ? stage[MAX_READ_STAGE].groups : '0;

  // drain word reads, bags before rows
  logic drain_request;
  acc_word_t drain_address;
  acc_word_t drain_bag;
  logic drain_last;
  logic row_request;
  acc_word_t row_address;
  group_mask_t row_groups;
  logic row_last;
  logic read_request;
  logic read_row;
  acc_word_t read_address;
  logic read_last;
  logic drain_possible;
  logic drain_starved;
  logic drain_read;
  logic read_pending;
  logic pending_last;
  logic pending_row;
  acc_word_t pending_bag;
  logic word_valid_q;
  logic word_last_q;
  logic word_row_q;
  logic word_ready;
  acc_word_t word_bag_q;
  lane_data_t word_q;
  lane_data_t tile_word;
  logic release_valid;

  assign read_request = drain_request || row_request;
  assign read_row = !drain_request;
  assign read_address = drain_request ? drain_address : row_address;
  assign read_last = drain_request ? drain_last : row_last;
  assign word_ready = word_row_q ? row_drain.word_ready : drain.word_ready;
  assign drain_possible = read_request && !read_pending && (!word_valid_q || word_ready);
  assign drain_starved = read_request && !read_pending && !word_valid_q;

  // steps win the read ports unless the drain output register is empty
  assign step.ready = rst_n && !optimizer_valid && !hazard &&
      !(step_sum_read && (step_groups & max_read_groups) != '0) &&
      !(drain_starved && step_reads) && !((step_update || step_adagrad) && step_hold) &&
      !kind_change;
  assign optimizer_ready = rst_n && !hazard && (optimizer_groups & max_read_groups) == '0 &&
      !drain_starved;
  assign accept = step.valid && step.ready;
  assign optimizer_accept = optimizer_valid && optimizer_ready;
  assign issue = accept || optimizer_accept;
  assign step_read = (accept && step_sum_read) || optimizer_accept;
  assign drain_read = drain_possible && !step_read && max_read_groups == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      read_pending <= drain_read;
      if (read_pending) word_valid_q <= 1'b1;
      else if (word_ready) word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      pending_last <= read_last;
      pending_row  <= read_row;
      pending_bag  <= drain_bag;
    end
    if (read_pending) begin
      word_q <= tile_word;
      word_last_q <= pending_last;
      word_row_q <= pending_row;
      word_bag_q <= pending_bag;
    end
  end

  assign drain.word_valid = word_valid_q && !word_row_q;
  assign drain.word = word_q;
  assign drain.word_last = word_last_q;
  assign row_drain.word_valid = word_valid_q && word_row_q;
  assign row_drain.word = word_q;
  assign row_drain.word_last = word_last_q;
  assign release_valid = word_valid_q && !word_row_q && drain.word_ready && word_last_q;

  // lane groups, each with its own accumulator tile
  logic [LANE_GROUPS-1:0] tile_read_enable;
  acc_word_t tile_read_address[LANE_GROUPS];
  logic [LANE_GROUPS-1:0] tile_write_enable;
  acc_word_t tile_write_address;
  logic [LANE_GROUPS-1:0] lane_enable;
  logic [LANE_GROUPS-1:0] gradient_write_enable;
  logic [LANE_GROUPS-1:0] gradient_read_enable;
  logic [LANE_GROUPS-1:0] result_load;
  group_data_t tile_read_data[LANE_GROUPS];
  lane_data_t square_addend;
  lane_data_t products;
  logic write_allowed;
  logic scatter_write;
  logic take_max;

  // Lane groups written since each word was claimed. A drain reads only these tiles, so the last
  // word of a bag that fills fewer than eight groups leaves the others disabled.
  group_mask_t word_groups[ACC_WORDS];
  logic [ACC_WORDS-1:0] word_claimed;
  group_mask_t drain_groups;
  group_mask_t read_groups;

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
  assign read_groups = drain_request ? drain_groups : row_groups;

  assign write_allowed = stage_valid[WRITE_STAGE] && !write_stage.scatter &&
      !jobs.aborted[write_stage.slot];
  assign scatter_write = stage_valid[SCATTER_WRITE_STAGE] &&
      !jobs.aborted[stage[SCATTER_WRITE_STAGE].slot];
  assign tile_write_address = scatter_write ? stage[SCATTER_WRITE_STAGE].word : write_stage.word;
  assign take_max = write_stage.max_mode && !write_stage.first_row;

  always_comb begin
    lane_enable = '0;
    for (int unsigned position = 1; position <= FMA_STAGES; position++) begin
      if (stage_valid[position]) lane_enable |= stage[position].groups;
    end
    lane_enable |= result_load;
  end

  assign result_load = rounding ? write_stage.groups : '0;

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    assign tile_read_enable[group] = (step_read && issue_groups[group]) ||
        max_read_groups[group] || (drain_read && read_groups[group]);
    assign tile_read_address[group] = drain_read ? read_address :
        max_read_groups[group] ? stage[MAX_READ_STAGE].word : issue_word;
    assign tile_write_enable[group] = (write_allowed && write_stage.groups[group]) ||
        (scatter_write && scatter_stage[SCATTER_WRITE_STAGE].write &&
         stage[SCATTER_WRITE_STAGE].groups[group]);
    assign gradient_write_enable[group] = accept && (step_gradient_load || step_park) &&
        step_data_groups[group];
    assign gradient_read_enable[group] = (accept && step_update && step_groups[group]) ||
        (optimizer_accept && !optimizer_square && optimizer_groups[group]);

    mk_reduce_group #(
        .LANE_GATING(LANE_GATING)
    ) u_group (
        .clk(clk),
        .load(issue && issue_groups[group]),
        .weight(optimizer_valid ? optimizer_weight : step.weight),
        .value(step.value[group*GROUP_LANES+:GROUP_LANES]),
        .addend_read(step_run ? step_updated : step_join || (!step_max && !step.first_row)),
        .addend_negative(step_max && !step_scatter),
        .lane_enable(lane_enable[group]),
        .read_enable(tile_read_enable[group]),
        .read_address(tile_read_address[group]),
        .read_data(tile_read_data[group]),
        .write_enable(tile_write_enable[group]),
        .write_address(tile_write_address),
        .take_max(take_max),
        .gradient_operand(step_update),
        .addend_value(step_open),
        .keep_value(!optimizer_valid && step_open && occurrence_failed),
        .gradient_write_enable(gradient_write_enable[group]),
        .gradient_write_address(step_park ? gradient_address : step.word[GRADIENT_WORD_WIDTH-1:0]),
        .gradient_read_enable(gradient_read_enable[group]),
        .gradient_read_address(optimizer_valid ? optimizer_gradient : gradient_address),
        .result_load(result_load[group]),
        .scatter_write(scatter_write),
        .round_half(scatter_stage[SCATTER_WRITE_STAGE].round_half),
        .round_brain(scatter_stage[SCATTER_WRITE_STAGE].round_brain),
        .square(optimizer_valid && optimizer_square),
        .apply(optimizer_valid && !optimizer_square),
        .lane_sum(square_addend[group*GROUP_LANES+:GROUP_LANES]),
        .result(products[group*GROUP_LANES+:GROUP_LANES])
    );

    assign tile_word[group*GROUP_LANES+:GROUP_LANES] = tile_read_data[group];
  end

  // failed gradient loads, by the base word of their slot
  always_ff @(posedge clk) begin
    if (!rst_n) gradient_failed <= '0;
    else if (accept && step_gradient_load)
      gradient_failed[step.bag[GRADIENT_WORD_WIDTH-1:0]] <= step.error;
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
      .written_valid(stage_valid[WRITE_STAGE] && !write_stage.scatter),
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
      .read_issue(drain_read && !read_row),
      .release_valid(release_valid),
      .release_bag(word_bag_q),
      .bags_discarded(bags_discarded),
      .busy(bags_busy)
  );

  // closed destinations and their drains
  logic rows_busy;
  logic intake_valid;
  logic intake_ready;
  close_request_t intake_request;
  logic intake_skip;
  logic [31:0] intake_momentum;
  logic done_valid;
  logic done_ready;
  close_request_t done_request;
  logic done_skip;
  logic [31:0] done_momentum;

  mk_reduce_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .close(close),
      .jobs(jobs),
      .step_destination(step.scatter.destination),
      .open_valid(accept && (step_open || step_momentum)),
      .open_failed(step.error || step_discard),
      .update_valid((accept && step_update && !occurrence_failed && !step_discard) ||
                    (accept && run_contributes && step.row_end)),
      .fail_valid(accept && step_park && (step.error || step_discard)),
      .momentum_valid(accept && step_momentum),
      .momentum_value(step.value[0]),
      .step_failed(destination_failed),
      .step_updated(step_updated),
      .step_hold(step_hold),
      .intake_valid(intake_valid),
      .intake_ready(intake_ready),
      .intake_request(intake_request),
      .intake_skip(intake_skip),
      .intake_momentum(intake_momentum),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_request(done_request),
      .done_skip(done_skip),
      .done_momentum(done_momentum),
      .header_valid(row_drain.row_valid),
      .header_ready(row_drain.row_ready),
      .header(row_drain.row),
      .read_request(row_request),
      .read_address(row_address),
      .read_groups(row_groups),
      .read_last(row_last),
      .read_issue(drain_read && read_row),
      .busy(rows_busy)
  );

  // adagrad square, fold, scalar and apply
  logic optimizer_busy;

  mk_optimizer #(
      .CLOCK_GATING(LANE_GATING)
  ) u_optimizer (
      .clk(clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .intake_valid(intake_valid),
      .intake_ready(intake_ready),
      .intake_request(intake_request),
      .intake_skip(intake_skip),
      .intake_momentum(intake_momentum),
      .step_valid(optimizer_valid),
      .step_ready(optimizer_ready),
      .step_square(optimizer_square),
      .step_word(optimizer_word),
      .step_groups(optimizer_groups),
      .step_gradient(optimizer_gradient),
      .step_weight(optimizer_weight),
      .step_slot(optimizer_slot),
      .step_destination(optimizer_destination),
      .addend(square_addend),
      .products(products),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_request(done_request),
      .done_skip(done_skip),
      .done_momentum(done_momentum),
      .park_free(status.park_free),
      .busy(optimizer_busy)
  );

  // occurrences end at their last write
  logic [JOB_SLOTS-1:0] flagged;
  logic flag;

  assign flag = stage_valid[SCATTER_WRITE_STAGE] && scatter_stage[SCATTER_WRITE_STAGE].flag;

  assign status.occurrence_valid = stage_valid[SCATTER_WRITE_STAGE] &&
      scatter_stage[SCATTER_WRITE_STAGE].occurrence_end;
  assign status.occurrence_destination = scatter_stage[SCATTER_WRITE_STAGE].destination;
  assign status.occurrence_bag_end = stage[SCATTER_WRITE_STAGE].bag_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged <= '0;
    end else begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        flagged[slot] <= flag && stage[SCATTER_WRITE_STAGE].slot == slot_t'(slot);
      end
    end
  end

  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_events
    assign events.bags_discarded[slot] = EVENT_COUNT_WIDTH'(bags_discarded[slot]);
    assign events.rows_flagged[slot]   = EVENT_COUNT_WIDTH'(flagged[slot]);
  end

  // other job events belong to other units
  assign events.bags_sent = '0;
  assign events.bags_written = '0;
  assign events.index_error = '0;
  assign events.read_error = '0;
  assign events.write_error = '0;
  assign events.stream_done = '0;
  assign events.offset_error = '0;
  assign events.array_error = '0;
  assign events.port_done = '0;

  assign busy = bags_busy || rows_busy || optimizer_busy || stage_valid != '0 || read_pending ||
      word_valid_q || flagged != '0;

endmodule
