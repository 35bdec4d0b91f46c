module tb_lanes;
  import mk_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int ROW_TIMEOUT = 2000;
  localparam int IDLE_CYCLES = 40;
  localparam int UNPACK_LATENCY = mk_fp_pkg::DEQUANT_LATENCY;
  localparam int FMA_STAGES = mk_fp_pkg::FMA_LATENCY;

  logic clk;
  logic rst_n;

  // inputs change one time unit after the rising edge
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // unpack feeding the reduction datapath, as in a port
  mk_beat_if beat ();
  mk_job_if jobs ();
  mk_step_if steps ();
  mk_open_if claim ();
  mk_drain_if drain ();
  mk_close_if close ();
  mk_row_drain_if row_drain ();
  mk_update_status_if status ();
  mk_job_event_if events ();
  logic unpack_busy;
  logic reduce_busy;

  mk_unpack u_unpack (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat),
      .jobs (jobs),
      .step (steps),
      .busy (unpack_busy)
  );

  mk_reduce u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .step(steps),
      .open(claim),
      .jobs(jobs),
      .drain(drain),
      .close(close),
      .row_drain(row_drain),
      .status(status),
      .events(events),
      .busy(reduce_busy)
  );

  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot = '0;
  assign drain.bag_ready = 1'b1;
  assign drain.word_ready = 1'b1;
  assign row_drain.row_ready = 1'b1;
  assign row_drain.word_ready = 1'b1;

  // clock edges of every lane group on each path
  int float_edges[LANE_GROUPS];
  int dequant_edges[LANE_GROUPS];
  int fma_edges[LANE_GROUPS];
  bit counting;

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_count
    always @(posedge u_unpack.g_group[g].float_clk) if (counting) float_edges[g]++;
    always @(posedge u_unpack.g_group[g].dequant_clk) if (counting) dequant_edges[g]++;
    always @(posedge u_reduce.g_group[g].u_group.lane_clk) if (counting) fma_edges[g]++;
  end

  // steps seen per group
  int step_count[LANE_GROUPS];

  always @(posedge clk) begin
    if (counting && steps.valid && steps.ready) begin
      for (int g = 0; g < LANE_GROUPS; g++) if (steps.groups[g]) step_count[g]++;
    end
  end

  // accumulator tiles enabled by drain reads
  int drain_tiles[LANE_GROUPS];

  always @(posedge clk) begin
    if (counting && u_reduce.drain_read) begin
      for (int g = 0; g < LANE_GROUPS; g++) if (u_reduce.tile_read_enable[g]) drain_tiles[g]++;
    end
  end

  // gradient tile accesses, and scatter steps that may make them
  int gradient_reads [LANE_GROUPS];
  int gradient_writes[LANE_GROUPS];
  int scatter_steps  [LANE_GROUPS];

  always @(posedge clk) begin
    if (counting) begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        if (u_reduce.gradient_read_enable[g]) gradient_reads[g]++;
        if (u_reduce.gradient_write_enable[g]) gradient_writes[g]++;
        if (steps.valid && steps.ready && steps.scatter.kind != ENTRY_GATHER && steps.groups[g]) begin
          scatter_steps[g]++;
        end
      end
    end
  end

  task automatic clear_counts();
    for (int g = 0; g < LANE_GROUPS; g++) begin
      float_edges[g] = 0;
      dequant_edges[g] = 0;
      fma_edges[g] = 0;
      step_count[g] = 0;
      drain_tiles[g] = 0;
      gradient_reads[g] = 0;
      gradient_writes[g] = 0;
      scatter_steps[g] = 0;
    end
  endtask

  // a drain reads a tile once for each word of the bag that has an element in it
  task automatic check_drain(string name, int dim);
    int expected;
    int reads;
    reads = 0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      expected = 0;
      for (int word = 0; word < (dim + LANES - 1) / LANES; word++) begin
        if (word * LANES + g * GROUP_LANES < dim) expected++;
      end
      if (drain_tiles[g] != expected) begin
        $fatal(1, "%s: drain enabled tile %0d %0d times, expected %0d", name, g, drain_tiles[g],
               expected);
      end
      reads += drain_tiles[g];
    end
    $display("%-14s drain enabled %0d tile reads for %0d words", name, reads,
             (dim + LANES - 1) / LANES);
  endtask

  function automatic bit idle();
    return !unpack_busy && !reduce_busy && !beat.valid && !claim.valid;
  endfunction

  // groups a row of this dimension and format may clock, from the lane map alone
  function automatic group_mask_t row_groups(int dim, row_format_e format);
    group_mask_t groups = '0;
    for (int element = 0; element < dim; element++) begin
      groups[(element%LANES)/GROUP_LANES] = 1'b1;
    end
    return groups;
  endfunction

  function automatic int steps_of_row(int dim, row_format_e format);
    int per_step;
    case (format)
      FORMAT_FP32: per_step = 16;
      FORMAT_FP16, FORMAT_BF16: per_step = 32;
      default: per_step = 64;
    endcase
    return (dim + per_step - 1) / per_step;
  endfunction

  // one bag of one row through both units, then the clock counts are checked
  task automatic run_row(string name, int dim, row_format_e format, int expected_active);
    open_bag_t request;
    acc_word_t base;
    row_bytes_t bytes;
    int beats;
    int waited;
    bit dequant;
    group_mask_t allowed;
    int active;
    int row_steps;

    jobs.job[0].table_desc.dim = dim_t'(dim);
    jobs.job[0].table_desc.format = format;
    jobs.job[0].pool = POOL_SUM;
    bytes = row_bytes(dim_t'(dim), format);
    beats = (int'(bytes) + ROW_BEAT_BYTES - 1) / ROW_BEAT_BYTES;
    dequant = format == FORMAT_INT8 || format == FORMAT_INT4;
    allowed = row_groups(dim, format);
    row_steps = steps_of_row(dim, format);
    clear_counts();
    counting = 1'b1;

    // claim the accumulator words
    request = '0;
    request.count = bag_count_t'(1);
    request.words = bag_words(dim_t'(dim));
    #1;
    claim.valid = 1'b1;
    claim.bag   = request;
    do @(posedge clk); while (!claim.ready);
    base = claim.base;
    #1 claim.valid = 1'b0;

    // row beats, scale 1.0 and bias 0 in the tail of quantized rows
    for (int index = 0; index < beats; index++) begin
      beat.valid = 1'b1;
      beat.first = index == 0;
      beat.last  = index == beats - 1;
      for (int word = 0; word < ROW_DATA_WIDTH / 32; word++) begin
        beat.data[32*word+:32] = $urandom & 32'h3FFF_FFFF;
      end
      beat.info = '0;
      beat.info.bag = base;
      beat.info.first_row = 1'b1;
      beat.info.last_row = 1'b1;
      beat.info.bytes = bytes;
      beat.info.format = format;
      beat.info.weight = 32'h3F80_0000;
      beat.info.tail = format == FORMAT_INT4 ? 64'h0000_3C00 : 64'h0000_0000_3F80_0000;
      do @(posedge clk); while (!beat.ready);
      #1;
    end
    beat.valid = 1'b0;

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ROW_TIMEOUT) $fatal(1, "%s: the row did not leave the lanes", name);
    end while (!idle());
    repeat (IDLE_CYCLES) @(posedge clk);
    counting = 1'b0;

    // a group clocks only with a step of this row in it, on the path of the row's format
    active   = 0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      int unpack_edges = dequant ? dequant_edges[g] : float_edges[g];
      int other_edges = dequant ? float_edges[g] : dequant_edges[g];
      if (!allowed[g] && (float_edges[g] != 0 || dequant_edges[g] != 0 || fma_edges[g] != 0)) begin
        $fatal(1, "%s: group %0d clocked without work (unpack %0d and %0d, fma %0d edges)", name,
               g, float_edges[g], dequant_edges[g], fma_edges[g]);
      end
      if (other_edges != 0) begin
        $fatal(1, "%s: group %0d clocked %0d times on the unused unpack path", name, g,
               other_edges);
      end
      if (allowed[g] && (unpack_edges == 0 || fma_edges[g] == 0 || step_count[g] == 0)) begin
        $fatal(1, "%s: group %0d has work but unpack %0d, fma %0d edges and %0d steps", name, g,
               unpack_edges, fma_edges[g], step_count[g]);
      end
      if (unpack_edges > step_count[g] * (UNPACK_LATENCY + 1) ||
          fma_edges[g] > step_count[g] * (FMA_STAGES + 1)) begin
        $fatal(1, "%s: group %0d clocked %0d and %0d times for %0d steps", name, g, unpack_edges,
               fma_edges[g], step_count[g]);
      end
      if (allowed[g]) active++;
    end
    if (active != expected_active) begin
      $fatal(1, "%s: %0d active lane groups, expected %0d", name, active, expected_active);
    end
    check_drain(name, dim);
    $display("%-14s %0d steps, %0d of %0d lane groups active in unpack and in the fma lanes", name,
             row_steps, active, LANE_GROUPS);
  endtask

  // with nothing in flight no lane clock ticks at all
  task automatic check_quiet();
    clear_counts();
    counting = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);
    counting = 1'b0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      if (float_edges[g] != 0 || dequant_edges[g] != 0 || fma_edges[g] != 0) begin
        $fatal(1, "group %0d clocked while idle", g);
      end
      if (gradient_reads[g] != 0 || gradient_writes[g] != 0) begin
        $fatal(1, "gradient tile %0d enabled while idle", g);
      end
    end
  endtask

  // one row of beats, or one beat without data for a row with no beats
  task automatic send_row(row_request_t request, logic zero);
    int beats;
    beats = zero ? 1 : (int'(request.bytes) + ROW_BEAT_BYTES - 1) / ROW_BEAT_BYTES;
    for (int index = 0; index < beats; index++) begin
      beat.valid = 1'b1;
      beat.first = index == 0;
      beat.last  = index == beats - 1;
      for (int word = 0; word < ROW_DATA_WIDTH / 32; word++) begin
        beat.data[32*word+:32] = $urandom & 32'h3BFF_3BFF;
      end
      beat.info = '0;
      beat.info.bag = request.bag;
      beat.info.bytes = request.bytes;
      beat.info.format = request.format;
      beat.info.weight = request.weight;
      beat.info.zero = zero;
      beat.info.last_row = 1'b1;
      beat.info.scatter = request.scatter;
      do @(posedge clk); while (!beat.ready);
      #1;
    end
    beat.valid = 1'b0;
  endtask

  task automatic wait_idle(string name);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ROW_TIMEOUT) $fatal(1, "%s: the lanes did not go idle", name);
    end while (!idle());
  endtask

  // A gradient load, an open and a join of one fp16 row, then its close and drain. Only the
  // row's lane groups may clock or enable a gradient tile, and a tile only for its steps.
  task automatic run_scatter(string name, int dim, int expected_active);
    row_request_t request;
    group_mask_t allowed;
    int active;

    jobs.job[0].table_desc.dim = dim_t'(dim);
    jobs.job[0].table_desc.format = FORMAT_FP16;
    jobs.job[0].scatter = 1'b1;
    allowed = row_groups(dim, FORMAT_FP16);
    clear_counts();
    counting = 1'b1;
    #1;

    request = '0;
    request.bytes = row_bytes(dim_t'(dim), FORMAT_FP16);
    request.format = FORMAT_FP16;
    request.weight = 32'h3F80_0000;
    request.bag = acc_word_t'(4);
    request.scatter = '{kind: ENTRY_GRADIENT, destination: '0, gradient: '0};
    send_row(request, 1'b0);
    request.bag = acc_word_t'(2);
    request.scatter = '{kind: ENTRY_OPEN, destination: destination_t'(2), gradient: 4};
    send_row(request, 1'b0);
    request.scatter.kind = ENTRY_JOIN;
    send_row(request, 1'b1);
    wait_idle(name);

    #1;
    close.valid = 1'b1;
    close.request = '{
        slot: '0,
        destination: destination_t'(2),
        closing: '0,
        base: acc_word_t'(2),
        words: bag_words(dim_t'(dim)),
        address: '0,
        adagrad: 1'b0,
        park: '0,
        momentum_address: '0
    };
    do @(posedge clk); while (!close.ready);
    #1 close.valid = 1'b0;
    wait_idle(name);
    repeat (IDLE_CYCLES) @(posedge clk);
    counting = 1'b0;

    active   = 0;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      if (!allowed[g] && (float_edges[g] != 0 || fma_edges[g] != 0 || gradient_reads[g] != 0 ||
                          gradient_writes[g] != 0)) begin
        $fatal(1, "%s: group %0d outside the row clocked or enabled its gradient tile", name, g);
      end
      if (dequant_edges[g] != 0) $fatal(1, "%s: group %0d clocked on the dequantize path", name, g);
      if (gradient_reads[g] + gradient_writes[g] != scatter_steps[g]) begin
        $fatal(1, "%s: gradient tile %0d enabled %0d times for %0d steps", name, g,
               gradient_reads[g] + gradient_writes[g], scatter_steps[g]);
      end
      if (allowed[g] && (gradient_writes[g] == 0 || gradient_reads[g] == 0)) begin
        $fatal(1, "%s: gradient tile %0d never written or read", name, g);
      end
      if (allowed[g]) active++;
    end
    if (active != expected_active) begin
      $fatal(1, "%s: %0d active lane groups, expected %0d", name, active, expected_active);
    end
    check_drain(name, dim);
    jobs.job[0].scatter = 1'b0;
    $display("%-14s gradient load, open and join, %0d of %0d lane groups active", name, active,
             LANE_GROUPS);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    counting = 1'b0;
    beat.valid = 1'b0;
    beat.first = 1'b0;
    beat.last = 1'b0;
    beat.data = '0;
    beat.info = '0;
    claim.valid = 1'b0;
    claim.bag = '0;
    close.valid = 1'b0;
    close.request = '0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      jobs.job[slot] = '0;
      jobs.active[slot] = 1'b1;
      jobs.aborted[slot] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    check_quiet();
    run_row("fp32 dim 16", 16, FORMAT_FP32, 2);
    check_quiet();
    run_row("fp16 dim 40", 40, FORMAT_FP16, 5);
    run_row("bf16 dim 8", 8, FORMAT_BF16, 1);
    run_row("int8 dim 64", 64, FORMAT_INT8, 8);
    run_row("int8 dim 24", 24, FORMAT_INT8, 3);
    run_row("int4 dim 128", 128, FORMAT_INT4, 8);
    run_row("int4 dim 40", 40, FORMAT_INT4, 5);
    run_row("fp32 dim 100", 100, FORMAT_FP32, 8);
    check_quiet();
    run_scatter("scatter dim 40", 40, 5);
    run_scatter("scatter dim 72", 72, 8);
    check_quiet();

    $display("PASS");
    $finish;
  end

  initial begin
    #1_000_000;
    $fatal(1, "watchdog");
  end

endmodule
