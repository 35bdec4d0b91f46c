module tb_unpack;
  import mk_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int SEGMENT_CYCLES = 50_000;
  localparam int RESET_CYCLES = 3;
  localparam int SEGMENTS_MAX = 256;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // design under test
  mk_beat_if beat ();
  mk_job_if jobs ();
  mk_step_if step ();
  logic busy;

  mk_unpack u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat),
      .jobs (jobs),
      .step (step),
      .busy (busy)
  );

  assign jobs.start_valid = 1'b0;
  assign jobs.start_slot  = '0;

  // random numbers
  longint unsigned rng;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[47:16];
  endfunction

  function automatic bit chance(int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  // vectors
  typedef struct {
    int segment;
    int cycles;
    logic first;
    logic last;
    logic [ROW_DATA_WIDTH-1:0] data;
    row_info_t info;
  } beat_t;

  typedef struct {
    int segment;
    acc_word_t word;
    group_mask_t groups;
    slot_t slot;
    acc_word_t bag;
    logic [31:0] weight;
    logic first_row;
    logic row_end;
    logic bag_end;
    logic discard;
    logic [LANES-1:0] mask;
    lane_data_t values;
    scatter_tag_t scatter;
    logic error;
  } step_t;

  beat_t beats[$];
  step_t steps[$];
  int segment_dim[SEGMENTS_MAX][JOB_SLOTS];
  int segment_format[SEGMENTS_MAX][JOB_SLOTS];
  int segments;

  task automatic read_vectors(string directory);
    int handle;
    string line;
    int segment = 0;
    handle = $fopen({directory, "/unpack.txt"}, "r");
    if (handle == 0) $fatal(1, "no vectors in %s", directory);
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() == 0) continue;
      case (line[0])
        "J": begin
          int slot, dim, format;
          void'($sscanf(line, "J %d %d %d", slot, dim, format));
          segment_dim[segment][slot] = dim;
          segment_format[segment][slot] = format;
        end
        "B": begin
          beat_t item;
          int first, last, slot, bag, first_row, last_row, offset, bytes, format;
          int zero, marker, discard, error, cycles;
          int kind, destination, gradient;
          logic [31:0] weight;
          logic [63:0] tail;
          logic [ROW_DATA_WIDTH-1:0] data;
          void'($sscanf(
              line,
              "B %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %h %h %d %d %d",
              first,
              last,
              slot,
              bag,
              first_row,
              last_row,
              offset,
              bytes,
              format,
              weight,
              zero,
              marker,
              discard,
              error,
              cycles,
              tail,
              data,
              kind,
              destination,
              gradient
          ));
          item.segment = segment;
          item.cycles = cycles > 1 ? cycles : 1;
          item.first = 1'(first);
          item.last = 1'(last);
          item.data = data;
          item.info.slot = slot_t'(slot);
          item.info.bag = acc_word_t'(bag);
          item.info.first_row = 1'(first_row);
          item.info.last_row = 1'(last_row);
          item.info.offset = 6'(offset);
          item.info.bytes = row_bytes_t'(bytes);
          item.info.format = row_format_e'(format);
          item.info.weight = weight;
          item.info.zero = 1'(zero);
          item.info.marker = 1'(marker);
          item.info.discard = 1'(discard);
          item.info.error = 1'(error);
          item.info.tail = tail;
          item.info.scatter = '{
              kind: entry_kind_e'(kind),
              destination: destination_t'(destination),
              gradient: gradient_word_t'(gradient)
          };
          beats.push_back(item);
        end
        "S": begin
          step_t item;
          int word, slot, bag, first_row, row_end, bag_end, discard;
          int kind, destination, gradient, error;
          logic [7:0] groups;
          logic [31:0] weight;
          logic [LANES-1:0] mask;
          lane_data_t values;
          void'($sscanf(
              line,
              "S %d %h %d %d %h %d %d %d %d %h %h %d %d %d %d",
              word,
              groups,
              slot,
              bag,
              weight,
              first_row,
              row_end,
              bag_end,
              discard,
              mask,
              values,
              kind,
              destination,
              gradient,
              error
          ));
          item.segment = segment;
          item.word = acc_word_t'(word);
          item.groups = groups;
          item.slot = slot_t'(slot);
          item.bag = acc_word_t'(bag);
          item.weight = weight;
          item.first_row = 1'(first_row);
          item.row_end = 1'(row_end);
          item.bag_end = 1'(bag_end);
          item.discard = 1'(discard);
          item.mask = mask;
          item.values = values;
          item.scatter = '{
              kind: entry_kind_e'(kind),
              destination: destination_t'(destination),
              gradient: gradient_word_t'(gradient)
          };
          item.error = 1'(error);
          steps.push_back(item);
        end
        "G": segment++;
        default: ;
      endcase
    end
    $fclose(handle);
    segments = segment;
  endtask

  // stimulus state
  int current_segment;
  int beat_next;
  int step_next;
  int beat_percent;
  int ready_percent;
  bit presenting;
  bit launch_in_reset;
  int steps_checked;
  int data_steps;
  int active_groups;
  longint first_beat_cycle;
  longint last_step_cycle;

  task automatic publish_segment(int segment);
    for (int s = 0; s < JOB_SLOTS; s++) begin
      jobs.job[s] = '0;
      jobs.job[s].table_desc.dim = dim_t'(segment_dim[segment][s]);
      jobs.job[s].table_desc.format = row_format_e'(segment_format[segment][s]);
      jobs.active[s] = 1'b1;
      jobs.aborted[s] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (beat.valid && beat.ready) begin
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        beat_next++;
        presenting = 1'b0;
      end
      if (step.valid && step.ready) check_step();
    end

    if (rst_n || launch_in_reset) begin
      if (!presenting && beat_next < beats.size() && beats[beat_next].segment == current_segment &&
          chance(
              beat_percent
          )) begin
        presenting = 1'b1;
      end
      beat.valid <= presenting;
      if (presenting) begin
        beat.first <= beats[beat_next].first;
        beat.last  <= beats[beat_next].last;
        beat.data  <= beats[beat_next].data;
        beat.info  <= beats[beat_next].info;
      end
      step.ready <= chance(ready_percent);
    end else begin
      beat.valid <= 1'b0;
      step.ready <= 1'b0;
    end
  end

  task automatic check_step();
    step_t expected;
    if (step_next >= steps.size() || steps[step_next].segment != current_segment) begin
      $fatal(1, "step with none expected");
    end
    expected = steps[step_next];
    if (step.slot != expected.slot || step.bag != expected.bag ||
        step.weight != expected.weight || step.first_row != expected.first_row ||
        step.row_end != expected.row_end || step.bag_end != expected.bag_end ||
        step.discard != expected.discard || step.groups != expected.groups ||
        step.scatter != expected.scatter || step.error != expected.error ||
        (!expected.discard && step.word != expected.word)) begin
      $fatal(
          1,
          "step %0d: word %0d groups %b row_end %b bag_end %b discard %b, expected %0d %b %b %b %b",
          step_next, step.word, step.groups, step.row_end, step.bag_end, step.discard,
          expected.word, expected.groups, expected.row_end, expected.bag_end, expected.discard);
    end
    for (int l = 0; l < LANES; l++) begin
      if (expected.mask[l] && step.value[l] != expected.values[l]) begin
        $fatal(1, "step %0d lane %0d: %h, expected %h", step_next, l, step.value[l],
               expected.values[l]);
      end
    end
    if (!expected.discard) data_steps++;
    active_groups += $countones(step.groups);
    step_next++;
    steps_checked++;
    last_step_cycle = cycle;
  endtask

  // runs one segment, from a marked start so that a reset can replay it
  task automatic run_segment(int segment, bit reset_midway);
    int beat_start = beat_next;
    int step_start = step_next;
    longint start = cycle;
    bit full_rate = segment % 4 == 0;
    int ideal = 0;
    current_segment = segment;
    beat_percent = full_rate || int'(next_random() % 3) == 0 ? 100 : 20 + int'(next_random() % 80);
    ready_percent = full_rate || int'(next_random() % 3) == 0 ? 100 : 20 + int'(next_random() % 80);
    first_beat_cycle = -1;
    for (int b = beat_start; b < beats.size() && beats[b].segment == segment; b++) begin
      ideal += beats[b].cycles;
    end
    publish_segment(segment);
    if (reset_midway) begin
      repeat (20 + next_random() % 200) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      @(negedge clk);
      presenting = 1'b0;
      beat_next = beat_start;
      step_next = step_start;
      launch_in_reset = 1'b1;
      @(posedge clk);
      @(negedge clk);
      launch_in_reset = 1'b0;
      rst_n = 1'b1;
    end
    while (beat_next < beats.size() && beats[beat_next].segment == segment ||
           step_next < steps.size() && steps[step_next].segment == segment || busy) begin
      @(posedge clk);
      if (cycle - start > SEGMENT_CYCLES) begin
        $fatal(1, "segment %0d stuck: beat %0d step %0d busy %b", segment, beat_next, step_next,
               busy);
      end
    end

    // at full rate a segment takes a cycle a beat, or a step where a beat has several, plus the
    // fill of the input buffer and step pipeline
    if (full_rate && !reset_midway && last_step_cycle - first_beat_cycle > longint'(ideal + 4)) begin
      $fatal(1, "segment %0d took %0d cycles, %0d expected", segment,
             last_step_cycle - first_beat_cycle, ideal + 4);
    end
    @(negedge clk);
  endtask

  initial begin
    int seed;
    string directory;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors= is required");
    rng = 64'h2545_F491_4F6C_DD1D ^ longint'(seed) * 64'h1000_0000_01B3;
    void'(next_random());
    read_vectors(directory);
    beat_next = 0;
    step_next = 0;
    presenting = 1'b0;
    launch_in_reset = 1'b0;
    current_segment = 0;
    rst_n = 1'b0;
    publish_segment(0);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < segments; segment++) begin
      run_segment(segment, segment % 16 == 9);
    end
    if (beat_next != beats.size() || step_next != steps.size()) $fatal(1, "vectors left over");

    $display("%0d beats, %0d steps, %0d with data, %0d lane groups active, %0d cycles",
             beats.size(), steps_checked, data_steps, active_groups, cycle);
    $display("PASS");
    $finish;
  end

endmodule
