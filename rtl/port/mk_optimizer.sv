module mk_optimizer
  import mk_pkg::*;
#(
    parameter bit CLOCK_GATING = 1'b1
) (
    input logic clk,
    input logic rst_n,
    mk_job_if.unit jobs,

    // closed adagrad runs in close order
    input  logic                  intake_valid,
    output logic                  intake_ready,
    input  close_request_t        intake_request,
    input  logic                  intake_skip,
    input  logic           [31:0] intake_momentum,

    // square and apply steps through the fma lanes
    output logic                  step_valid,
    input  logic                  step_ready,
    output logic                  step_square,
    output acc_word_t             step_word,
    output group_mask_t           step_groups,
    output gradient_word_t        step_gradient,
    output logic           [31:0] step_weight,
    output slot_t                 step_slot,
    output destination_t          step_destination,

    // lane sums as the addend of the square step in the first lane stage, products at the write
    // stage
    output lane_data_t addend,
    input  lane_data_t products,

    // runs ready for the row drain, in close order
    output logic                  done_valid,
    input  logic                  done_ready,
    output close_request_t        done_request,
    output logic                  done_skip,
    output logic           [31:0] done_momentum,

    output logic park_free,
    output logic busy
);

  localparam int unsigned RUNS = 16;
  localparam int unsigned RUN_WIDTH = $clog2(RUNS);
  localparam int unsigned POINTER_WIDTH = RUN_WIDTH + 1;
  localparam int unsigned SETS = 2;
  localparam int unsigned WRITE_STAGE = mk_fp_pkg::FMA_LATENCY + 1;
  localparam int unsigned LAST_STAGE = WRITE_STAGE + 1;
  localparam int unsigned LANE_COUNT_WIDTH = $clog2(LANES + 1);

  typedef logic [RUN_WIDTH-1:0] run_t;
  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [LANE_COUNT_WIDTH-1:0] lane_count_t;

  typedef struct packed {
    logic square;
    logic set;
    logic first;
    logic last;
    lane_count_t lanes;
    run_t run;
  } shadow_t;

  // The unit clock runs only in adagrad jobs and while runs are in the unit.
  logic adagrad_job;
  logic gate_enable;
  logic unit_clk;

  always_comb begin
    adagrad_job = 1'b0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (jobs.active[slot] && jobs.job[slot].adagrad) adagrad_job = 1'b1;
    end
  end

  assign gate_enable = !rst_n || adagrad_job || busy || intake_valid || !CLOCK_GATING;

  mk_clock_gate u_gate (
      .clk(clk),
      .enable(gate_enable),
      .test_enable(1'b0),
      .gated_clk(unit_clk)
  );

  // run table, filled in close order and emptied by the drain
  close_request_t request[RUNS];
  logic [RUNS-1:0] skip;
  logic [RUNS-1:0] scalar_done;
  logic [RUNS-1:0] written;
  logic [31:0] momentum[RUNS];
  logic [31:0] factor[RUNS];

  pointer_t intake_pointer;
  pointer_t fold_pointer;
  pointer_t apply_pointer;
  pointer_t done_pointer;
  logic intake;
  run_t intake_run;
  run_t fold_run;
  run_t apply_run;
  run_t done_run;

  assign intake_run = intake_pointer[RUN_WIDTH-1:0];
  assign fold_run = fold_pointer[RUN_WIDTH-1:0];
  assign apply_run = apply_pointer[RUN_WIDTH-1:0];
  assign done_run = done_pointer[RUN_WIDTH-1:0];
  assign intake_ready = rst_n && intake_pointer - done_pointer != pointer_t'(RUNS);
  assign intake = intake_valid && intake_ready;

  // lanes of a word of the row, from the elements in its last word
  function automatic group_mask_t shape_groups(logic [5:0] remainder, word_count_t word,
                                               word_count_t words);
    if (word != words - word_count_t'(1) || remainder == '0) return '1;
    return group_mask_t'(((2 * LANE_GROUPS)'(1) << ((7'(remainder) + 7'd7) >> 3)) - 1'b1);
  endfunction

  function automatic lane_count_t shape_lanes(logic [5:0] remainder, word_count_t word,
                                              word_count_t words);
    if (word != words - word_count_t'(1) || remainder == '0) return lane_count_t'(LANES);
    return lane_count_t'(remainder);
  endfunction

  // steps in the lanes, one entry per pipeline stage
  logic [LAST_STAGE:1] shadow_valid;
  shadow_t shadow[1:LAST_STAGE];
  logic issue;
  shadow_t offer_shadow;

  assign issue = step_valid && step_ready;

  always_ff @(posedge unit_clk) begin
    if (!rst_n) shadow_valid <= '0;
    else shadow_valid <= {shadow_valid[LAST_STAGE-1:1], issue};
  end

  always_ff @(posedge unit_clk) begin
    shadow[1] <= offer_shadow;
    for (int unsigned stage = 2; stage <= LAST_STAGE; stage++) shadow[stage] <= shadow[stage-1];
  end

  // A square step issues once the last step of its set is at the write stage, so the next word
  // of the same run reads the sum that step wrote. A step is chosen a cycle before it can issue,
  // and the set of the step on offer is busy until that step is written.
  // set_pending is read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SETS-1:0] set_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SETS-1:0] set_blocked;
  logic [SETS-1:0] set_unwritten;

  logic offer_valid;
  logic offer_square;

  always_comb begin
    set_pending   = '0;
    set_blocked   = '0;
    set_unwritten = '0;
    if (offer_valid && offer_square) begin
      set_blocked[offer_shadow.set]   = 1'b1;
      set_unwritten[offer_shadow.set] = 1'b1;
    end
    for (int unsigned stage = 1; stage <= WRITE_STAGE; stage++) begin
      if (shadow_valid[stage] && shadow[stage].square) begin
        if (stage < WRITE_STAGE) set_pending[shadow[stage].set] = 1'b1;
        if (stage < WRITE_STAGE - 1) set_blocked[shadow[stage].set] = 1'b1;
        set_unwritten[shadow[stage].set] = 1'b1;
      end
    end
  end

  // The first word of a run clears the lanes it does not write, so a row shorter than a word
  // leaves +0 in the lanes past its end.
  lane_data_t sums[SETS];
  logic square_written;
  logic written_set;
  logic written_first;
  lane_count_t written_lanes;

  assign square_written = shadow_valid[WRITE_STAGE] && shadow[WRITE_STAGE].square;
  assign written_set = shadow[WRITE_STAGE].set;
  assign written_first = shadow[WRITE_STAGE].first;
  assign written_lanes = shadow[WRITE_STAGE].lanes;

  always_ff @(posedge unit_clk) begin
    if (square_written) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_count_t'(lane) < written_lanes) sums[written_set][lane] <= products[lane];
        else if (written_first) sums[written_set][lane] <= '0;
      end
    end
  end

  assign addend = shadow[1].first ? '0 : sums[shadow[1].set];

  // square issue: the two oldest runs not yet folded, one lane-sum set each
  logic [SETS-1:0] context_valid;
  run_t context_run[SETS];
  word_count_t square_word[SETS];
  logic [SETS-1:0] square_ready;
  logic [SETS-1:0] square_done;
  logic [SETS-1:0] square_take;
  logic square_pick;
  logic square_valid;

  pointer_t unfolded;

  assign unfolded = intake_pointer - fold_pointer;

  for (genvar set = 0; set < SETS; set++) begin : g_context
    logic own_set;

    // the run at the fold pointer squares in the set of its parity, the next run in the other
    assign own_set = fold_pointer[0] == 1'(set);
    assign context_run[set] = own_set ? fold_run : fold_run + run_t'(1);
    assign context_valid[set] = (own_set ? unfolded != '0 : unfolded > pointer_t'(1)) &&
        !skip[context_run[set]];
    assign square_done[set] = square_word[set] == request[context_run[set]].words;
    assign square_ready[set] = context_valid[set] && !square_done[set] && !set_blocked[set];
  end

  // older run first
  assign square_pick  = square_ready[fold_pointer[0]] ? fold_pointer[0] : !fold_pointer[0];
  assign square_valid = square_ready[square_pick];

  // fold and scalar
  logic fold_valid;
  logic fold_ready;
  logic fold_take;
  logic fold_pass;
  logic fold_set;
  group_mask_t fold_groups;
  logic fold_result_valid;
  logic [31:0] fold_result;
  run_t fold_tag;
  logic scalar_valid;
  logic [31:0] scalar_next;
  logic [31:0] scalar_step;
  run_t scalar_tag;
  slot_t result_slot;

  assign fold_set = fold_pointer[0];
  assign fold_groups = request[fold_run].words > word_count_t'(1) ? '1 : shape_groups(
      jobs.job[request[fold_run].slot].table_desc.dim[5:0], '0, word_count_t'(1)
  );
  assign fold_valid = fold_pointer != intake_pointer && !skip[fold_run] &&
      square_done[fold_set] && !set_unwritten[fold_set];
  assign fold_take = fold_valid && fold_ready;
  assign fold_pass = fold_pointer != intake_pointer && skip[fold_run];

  mk_opt_fold #(
      .TAG_WIDTH(RUN_WIDTH)
  ) u_fold (
      .clk(unit_clk),
      .rst_n(rst_n),
      .valid(fold_valid),
      .ready(fold_ready),
      .sums(sums[fold_set]),
      .groups(fold_groups),
      .tag(fold_run),
      .result_valid(fold_result_valid),
      .result(fold_result),
      .result_tag(fold_tag)
  );

  assign result_slot = request[fold_tag].slot;

  mk_opt_scalar #(
      .TAG_WIDTH(RUN_WIDTH)
  ) u_scalar (
      .clk(unit_clk),
      .rst_n(rst_n),
      .valid(fold_result_valid),
      .s(fold_result),
      .momentum(momentum[fold_tag]),
      .dim(jobs.job[result_slot].table_desc.dim),
      .lr(jobs.job[result_slot].learning_rate),
      .eps(jobs.job[result_slot].epsilon),
      .tag(fold_tag),
      .result_valid(scalar_valid),
      .momentum_next(scalar_next),
      .step(scalar_step),
      .result_tag(scalar_tag)
  );

  // apply issue, one run at a time in close order
  word_count_t apply_word;
  logic apply_ready;
  logic apply_pass;
  logic apply_last;
  word_count_t apply_words;
  logic [5:0] apply_remainder;

  assign apply_words = request[apply_run].words;
  assign apply_remainder = jobs.job[request[apply_run].slot].table_desc.dim[5:0];
  assign apply_ready = apply_pointer != fold_pointer && !skip[apply_run] && scalar_done[apply_run];
  assign apply_pass = apply_pointer != fold_pointer && skip[apply_run] &&
      !(offer_valid && !offer_square);
  assign apply_last = apply_word == apply_words - word_count_t'(1);

  // Step selection, apply steps first. The chosen step waits in a register, so the lanes' ready
  // logic sees no path through the run table.
  run_t square_run;
  word_count_t square_words;
  word_count_t chosen_word;
  logic [5:0] square_remainder;
  logic candidate_valid;
  logic candidate_square;
  logic load;
  acc_word_t candidate_word;
  group_mask_t candidate_groups;
  gradient_word_t candidate_gradient;
  logic [31:0] candidate_weight;
  slot_t candidate_slot;
  destination_t candidate_destination;
  shadow_t candidate_shadow;

  assign square_run = context_run[square_pick];
  assign square_words = request[square_run].words;
  assign square_remainder = jobs.job[request[square_run].slot].table_desc.dim[5:0];
  assign candidate_valid = apply_ready || square_valid;
  assign candidate_square = !apply_ready;
  assign load = candidate_valid && (!offer_valid || issue);

  always_comb begin
    if (apply_ready) begin
      chosen_word = apply_word;
      candidate_word = request[apply_run].base + acc_word_t'(apply_word);
      candidate_groups = shape_groups(apply_remainder, apply_word, apply_words);
      candidate_gradient = request[apply_run].park + gradient_word_t'(apply_word);
      candidate_weight = {!factor[apply_run][31], factor[apply_run][30:0]};
      candidate_slot = request[apply_run].slot;
      candidate_destination = request[apply_run].destination;
      candidate_shadow = '{
          square: 1'b0,
          set: 1'b0,
          first: 1'b0,
          last: apply_last,
          lanes: '0,
          run: apply_run
      };
    end else begin
      chosen_word = square_word[square_pick];
      candidate_word = request[square_run].base + acc_word_t'(chosen_word);
      candidate_groups = shape_groups(square_remainder, chosen_word, square_words);
      candidate_gradient = request[square_run].park + gradient_word_t'(chosen_word);
      candidate_weight = '0;
      candidate_slot = request[square_run].slot;
      candidate_destination = request[square_run].destination;
      candidate_shadow = '{
          square: 1'b1,
          set: square_pick,
          first: chosen_word == '0,
          last: chosen_word == square_words - word_count_t'(1),
          lanes: shape_lanes(square_remainder, chosen_word, square_words),
          run: square_run
      };
    end
  end

  assign square_take = load && candidate_square ? SETS'(1) << square_pick : '0;

  // offered step
  always_ff @(posedge unit_clk) begin
    if (!rst_n) offer_valid <= 1'b0;
    else if (load) offer_valid <= 1'b1;
    else if (issue) offer_valid <= 1'b0;
  end

  always_ff @(posedge unit_clk) begin
    if (load) begin
      offer_square <= candidate_square;
      step_word <= candidate_word;
      step_groups <= candidate_groups;
      step_gradient <= candidate_gradient;
      step_weight <= candidate_weight;
      step_slot <= candidate_slot;
      step_destination <= candidate_destination;
      offer_shadow <= candidate_shadow;
    end
  end

  assign step_valid  = rst_n && offer_valid;
  assign step_square = offer_square;

  // run state
  logic apply_end;
  logic apply_written;
  logic done_take;

  assign apply_end = (load && !candidate_square && apply_last) || apply_pass;
  assign apply_written = shadow_valid[LAST_STAGE] && !shadow[LAST_STAGE].square &&
      shadow[LAST_STAGE].last;
  assign done_valid = done_pointer != apply_pointer && written[done_run];
  assign done_take = done_valid && done_ready;

  always_ff @(posedge unit_clk) begin
    if (!rst_n) begin
      intake_pointer <= '0;
      fold_pointer <= '0;
      apply_pointer <= '0;
      done_pointer <= '0;
      apply_word <= '0;
      square_word[0] <= '0;
      square_word[1] <= '0;
      scalar_done <= '0;
      written <= '0;
      park_free <= 1'b0;
    end else begin
      if (intake) intake_pointer <= intake_pointer + pointer_t'(1);
      if (fold_take || fold_pass) fold_pointer <= fold_pointer + pointer_t'(1);
      if (apply_end) apply_pointer <= apply_pointer + pointer_t'(1);
      if (done_take) done_pointer <= done_pointer + pointer_t'(1);

      for (int set = 0; set < SETS; set++) begin
        if ((fold_take || fold_pass) && fold_set == 1'(set)) square_word[set] <= '0;
        else if (square_take[set]) square_word[set] <= square_word[set] + word_count_t'(1);
      end

      if (apply_end) apply_word <= '0;
      else if (load && !candidate_square) apply_word <= apply_word + word_count_t'(1);

      if (intake) begin
        scalar_done[intake_run] <= 1'b0;
        written[intake_run] <= 1'b0;
      end
      if (scalar_valid) scalar_done[scalar_tag] <= 1'b1;
      if (apply_written) written[shadow[LAST_STAGE].run] <= 1'b1;
      if (apply_pass) written[apply_run] <= 1'b1;

      // the parked row is read by the apply steps alone, the last of them as it issues
      park_free <= (issue && !offer_square && offer_shadow.last) || apply_pass;
    end
  end

  always_ff @(posedge unit_clk) begin
    if (intake) begin
      request[intake_run] <= intake_request;
      skip[intake_run] <= intake_skip;
      momentum[intake_run] <= intake_momentum;
    end
    if (scalar_valid) begin
      momentum[scalar_tag] <= scalar_next;
      factor[scalar_tag]   <= scalar_step;
    end
  end

  assign done_request = request[done_run];
  // a run of a job aborted before its row goes to the writer leaves its row and momentum alone
  assign done_skip = skip[done_run] || jobs.aborted[request[done_run].slot];
  assign done_momentum = momentum[done_run];

  assign busy = intake_pointer != done_pointer || shadow_valid != '0 || park_free;

endmodule
