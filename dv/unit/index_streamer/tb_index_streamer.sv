module tb_index_streamer;

  import mk_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam longint PHASE_LIMIT = 1_500_000;
  localparam logic [31:0] WEIGHT_ONE = 32'h3F80_0000;
  localparam longint unsigned REGION_SHIFT = 28;
  localparam longint unsigned ARRAY_SHIFT = 24;
  localparam int ARRAY_OFFSET = 0;
  localparam int ARRAY_INDEX = 1;
  localparam int ARRAY_WEIGHT = 2;

  typedef enum int {
    ERROR_NONE,
    ERROR_OFFSET,
    ERROR_INDEX,
    ERROR_ARRAY
  } error_e;

  // one record a scatter-add job owes a port
  typedef struct {
    int bag;
    longint unsigned position;
    longint unsigned row;
    logic [31:0] weight;
    bit last;
  } scatter_record_t;

  // one record an adagrad job owes a port
  typedef struct {
    longint unsigned position;
    longint unsigned row;
    logic [31:0] weight;
    bit drop;
    logic [ADDR_WIDTH-1:0] gradient;
    bit last;
  } adagrad_record_t;

  class job_c;
    int number;
    int slot;
    job_t desc;
    int width;
    int bags;
    longint unsigned offsets[];
    longint unsigned indices[];
    logic [31:0] weights[];
    longint unsigned first_position;
    longint unsigned end_position;
    error_e error;
    int error_bag;
    int error_record;
    longint unsigned error_index;
    int error_array;
    longint unsigned error_beat;
    longint abort_delay;

    bit started;
    bit freed;
    bit abandoned;
    longint start_cycle;
    longint abort_cycle;
    bit aborted;
    int stream_done_count;
    int headers;
    // ports 0 and 1, and 2 for the empty bags sent to the output writer
    int last_bag_on_port[3];
    int bag_port[];
    bit bag_sent[];
    int bag_records[];
    bit bag_closed[];
    bit bag_terminated[];
    int bags_sent_events;
    int rows_flagged_events;
    int index_error_events;
    int offset_error_events;
    int array_error_events;
    longint unsigned oor_records[$];
    longint unsigned range_logs[$];
    longint unsigned offset_logs[$];
    longint unsigned array_logs[$];
    bit array_error_sent;
    longint unsigned array_error_address;
    int outstanding;
    longint first_record_cycle;
    longint last_record_cycle;
    longint records;

    // scatter-add streams per port, from the model, and how far each has been seen
    scatter_record_t expected[2][$];
    int expected_bags[2][$];
    longint unsigned range_indices[$];
    int record_seen[2];
    int bag_seen[2];
    bit port_cut[2];
    int stream_ends[2];
    int terminates[2];

    // adagrad positions, the model's records per port and the expected range reports
    longint unsigned positions;
    longint unsigned bag_numbers[];
    adagrad_record_t adagrad_expected[2][$];
    longint unsigned bag_positions[$];
    longint unsigned bag_logs[$];
    bit error_on_bag;

    function new(int job_number);
      number = job_number;
      slot = -1;
      error = ERROR_NONE;
      error_bag = -1;
      error_record = -1;
      error_array = -1;
      abort_delay = -1;
      last_bag_on_port = '{-1, -1, -1};
      first_record_cycle = -1;
    endfunction

    function longint unsigned bag_count(int bag);
      return offsets[bag+1] - offsets[bag];
    endfunction

    function bit out_of_range(longint unsigned index);
      return index >= 64'(desc.table_desc.rows);
    endfunction

    function bit weighted();
      return desc.pool == POOL_WEIGHTED_SUM;
    endfunction

    function bit stopped();
      return aborted || error != ERROR_NONE;
    endfunction
  endclass

  typedef struct packed {
    logic [15:0] job;
    logic [31:0] bag;
  } open_bag_t;

  typedef struct packed {
    axi_id_t id;
    logic [63:0] address;
    logic [7:0] beats;
    logic [7:0] sent;
    logic [63:0] ready_cycle;
    logic [15:0] job;
  } read_t;

  logic clk;
  logic rst_n;
  logic outstanding;
  logic busy;
  int seed;
  longint cycle;

  mk_job_if jobs ();
  mk_axi_read_if #(.DATA_WIDTH(CTL_DATA_WIDTH)) array_read ();
  mk_bag_if port0 ();
  mk_bag_if port1 ();
  mk_bag_if empty_bags ();
  mk_job_event_if events ();
  mk_log_if log ();

  mk_index_streamer u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .jobs(jobs),
      .array_read(array_read),
      .port0(port0),
      .port1(port1),
      .empty_bags(empty_bags),
      .events(events),
      .log(log),
      .outstanding(outstanding),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // knobs of the running phase
  int header_ready_percent = 100;
  int record_ready_percent = 100;
  int ar_ready_percent = 100;
  int r_idle_percent = 0;
  int latency_min = 10;
  int latency_max = 40;
  int queued_rows_range = 4;
  int queued_rows_hold = 8;
  bit check_choice = 1'b1;
  int port_ready_percent[2] = '{100, 100};

  // bench state
  job_c all_jobs[int];
  job_c slot_job[JOB_SLOTS];
  job_c start_queue[$];
  job_c phase_jobs[$];
  open_bag_t port_open[2][$];
  longint free_at[JOB_SLOTS];
  longint abort_at[JOB_SLOTS];
  int next_number = 1;
  int seen_terminate;
  int seen_pairs;
  int seen_flagged;
  int seen_empty;
  int seen_ties;
  int seen_port[3];
  int seen_scatter_records;
  int seen_stream_ends;
  int seen_cuts;
  int seen_adagrad_records;
  int seen_runs;
  int seen_drops;
  logic [255:0] memory[longint unsigned];
  bit error_beats[longint unsigned];
  read_t reads[4][$];

  // memory
  function automatic logic [255:0] filler(longint unsigned beat);
    logic [255:0] value;
    for (int word = 0; word < 8; word++) begin
      value[32*word+:32] = 32'(beat * 32'h9E37_79B9) ^ 32'(word * 32'h85EB_CA6B) ^ 32'hA5A5_0F0F;
    end
    return value;
  endfunction

  function automatic logic [255:0] read_beat(longint unsigned beat);
    if (memory.exists(beat)) return memory[beat];
    return filler(beat);
  endfunction

  function automatic logic [63:0] read_value(longint unsigned address, int bytes);
    logic [63:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      longint unsigned byte_address;
      logic [255:0] data;
      byte_address = address + longint'(index);
      data = read_beat(byte_address >> 5);
      value[8*index+:8] = data[8*int'(byte_address&31)+:8];
    end
    return value;
  endfunction

  function automatic longint unsigned index_at(job_c job, longint unsigned position);
    return read_value(64'(job.desc.index_base) + position * job.width, job.width);
  endfunction

  function automatic logic [31:0] weight_at(job_c job, longint unsigned position);
    return 32'(read_value(64'(job.desc.weight_base) + position * 4, 4));
  endfunction

  task automatic write_value(longint unsigned address, logic [63:0] value, int bytes);
    for (int index = 0; index < bytes; index++) begin
      longint unsigned byte_address;
      logic [255:0] data;
      byte_address = address + longint'(index);
      data = read_beat(byte_address >> 5);
      data[8*int'(byte_address&31)+:8] = value[8*index+:8];
      memory[byte_address>>5] = data;
    end
  endtask

  // job generation
  function automatic longint unsigned random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic job_c make_job(int bags, int max_pool, int empty_percent, bit wide,
                                    bit weighted, range_rule_e rule, int oor_percent);
    job_c job;
    longint unsigned region;
    longint unsigned rows;
    longint unsigned count;

    job = new(next_number);
    next_number++;
    all_jobs[job.number] = job;
    region = longint'(job.number) << REGION_SHIFT;
    job.width = wide ? 8 : 4;
    job.bags = bags;

    if ($urandom_range(0, 3) == 0) rows = longint'($urandom_range(1, 64));
    else if (wide && $urandom_range(0, 3) == 0) rows = random64() & 64'hFFFF_FFFF_FFFF;
    else rows = longint'($urandom_range(64, 1 << 20));
    if (rows == 0) rows = 1;

    job.desc = '0;
    job.desc.seq = 32'(job.number);
    job.desc.table_desc.rows = ROW_COUNT_WIDTH'(rows);
    job.desc.table_desc.dim = 11'd64;
    job.desc.pool = weighted ? POOL_WEIGHTED_SUM : pool_mode_e'($urandom_range(0, 3) == 1 ? 0 :
        $urandom_range(0, 3));
    if (!weighted && job.desc.pool == POOL_WEIGHTED_SUM) job.desc.pool = POOL_SUM;
    job.desc.index64 = wide;
    job.desc.range_rule = rule;
    job.desc.bags = 32'(bags);
    job.desc.offset_base = ADDR_WIDTH'(region + longint'($urandom_range(0, 4095)) * job.width);
    job.desc.index_base = ADDR_WIDTH'(region + (64'd1 << ARRAY_SHIFT) +
                                      longint'($urandom_range(0, 8191)) * job.width);
    job.desc.weight_base = ADDR_WIDTH'(region + (64'd2 << ARRAY_SHIFT) +
                                       longint'($urandom_range(0, 8191)) * 4);
    job.desc.output_base = ADDR_WIDTH'(region + (64'd3 << ARRAY_SHIFT) +
                                       longint'($urandom_range(0, 8191)) * 4);
    job.desc.output_stride = 32'($urandom_range(1, 2048) * 4);
    job.desc.tag = $urandom();

    // offsets
    job.offsets = new[bags+1];
    job.first_position = longint'($urandom_range(0, 300));
    job.offsets[0] = job.first_position;
    for (int bag = 0; bag < bags; bag++) begin
      count = $urandom_range(0, 99) < empty_percent ? 0 : longint'($urandom_range(1, max_pool));
      job.offsets[bag+1] = job.offsets[bag] + count;
    end
    job.end_position = job.offsets[bags];

    // indices and weights
    job.indices = new[int'(job.end_position-job.first_position)];
    job.weights = new[int'(job.end_position-job.first_position)];
    foreach (job.indices[position]) begin
      longint unsigned value;
      if ($urandom_range(0, 999) < oor_percent * 10) begin
        case ($urandom_range(0, 3))
          0: value = rows;
          1: value = rows + longint'($urandom_range(1, 1000));
          2: value = wide ? random64() | (64'd1 << 63) : rows + longint'($urandom_range(1, 1000));
          default: value = rows + longint'($urandom_range(1, 3));
        endcase
      end else begin
        value = random64() % rows;
      end
      if (!wide) value = value & 64'hFFFF_FFFF;
      job.indices[position] = value;
      job.weights[position] = $urandom();
    end

    job.bag_port = new[bags];
    job.bag_sent = new[bags];
    job.bag_records = new[bags];
    job.bag_closed = new[bags];
    job.bag_terminated = new[bags];
    return job;
  endfunction

  // a scatter-add job, with some bags whose in-range indices all hash to one port
  function automatic job_c make_scatter_job(int bags, int max_pool, int empty_percent, bit wide,
                                            pool_mode_e pool, range_rule_e rule, int oor_percent,
                                            int one_port_percent);
    job_c job;
    longint unsigned rows;
    job = make_job(bags, max_pool, empty_percent, wide, pool == POOL_WEIGHTED_SUM, rule,
                   oor_percent);
    job.desc.scatter = 1'b1;
    job.desc.pool = pool;
    rows = 64'(job.desc.table_desc.rows);
    for (int bag = 0; bag < bags; bag++) begin
      int target;
      if ($urandom_range(0, 99) >= one_port_percent) continue;
      target = $urandom_range(0, 1);
      for (longint unsigned record = 0; record < job.bag_count(bag); record++) begin
        int position;
        longint unsigned value;
        position = int'(job.offsets[bag] + record - job.first_position);
        value = job.indices[position];
        if (value < rows && int'(^value) != target && (value ^ 64'd1) < rows) begin
          job.indices[position] = value ^ 64'd1;
        end
      end
    end
    return job;
  endfunction

  function automatic void find_range_error(job_c job);
    if (job.desc.range_rule != RANGE_ABORT) return;
    for (int bag = 0; bag < job.bags; bag++) begin
      for (longint unsigned record = 0; record < job.bag_count(bag); record++) begin
        longint unsigned value;
        value = index_at(job, job.offsets[bag] + record);
        if (job.out_of_range(value)) begin
          job.error = ERROR_INDEX;
          job.error_bag = bag;
          job.error_record = int'(record);
          job.error_index = value;
          return;
        end
      end
    end
  endfunction

  // FP32 reciprocal of a bag count, rounded to nearest even from the double quotient; for a
  // quotient, double then single rounding equals single rounding because 53 >= 2 x 24 + 2
  function automatic logic [31:0] reciprocal(longint unsigned count);
    logic [63:0] bits;
    logic [52:0] significand;
    logic [24:0] kept;
    logic [10:0] exponent;
    bits = $realtobits(1.0 / real'(count));
    exponent = bits[62:52];
    significand = {1'b1, bits[51:0]};
    kept = {1'b0, significand[52:29]};
    if (significand[28] && (significand[27:0] != '0 || kept[0])) kept = kept + 25'd1;
    if (kept[24]) begin
      kept = kept >> 1;
      exponent = exponent + 11'd1;
    end
    return {1'b0, 8'(exponent - 11'd1023 + 11'd127), kept[22:0]};
  endfunction

  function automatic void scatter_model(job_c job);
    int bags;
    bit cut;
    bags = job.error == ERROR_OFFSET ? job.error_bag : job.bags;
    cut = 1'b0;
    for (int port = 0; port < 2; port++) begin
      job.expected[port].delete();
      job.expected_bags[port].delete();
    end
    job.range_indices.delete();
    for (int bag = 0; bag < bags && !cut; bag++) begin
      longint unsigned count;
      count = job.bag_count(bag);
      for (longint unsigned record = 0; record < count; record++) begin
        longint unsigned position;
        longint unsigned index;
        scatter_record_t entry;
        bit port;
        position = job.offsets[bag] + record;
        index = index_at(job, position);
        if (job.out_of_range(index)) begin
          if (job.desc.range_rule == RANGE_ABORT) begin
            cut = 1'b1;
            break;
          end
          job.range_indices.push_back(index);
          continue;
        end
        port = ^index;
        entry.bag = bag;
        entry.position = position;
        entry.row = index;
        if (job.desc.pool == POOL_WEIGHTED_SUM) entry.weight = weight_at(job, position);
        else if (job.desc.pool == POOL_MEAN) entry.weight = reciprocal(count);
        else entry.weight = WEIGHT_ONE;
        entry.last = 1'b0;
        if (job.expected_bags[port].size() == 0 || job.expected_bags[port][$] != bag) begin
          if (job.expected[port].size() != 0) job.expected[port][$].last = 1'b1;
          job.expected_bags[port].push_back(bag);
        end
        job.expected[port].push_back(entry);
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (job.expected[port].size() != 0) job.expected[port][$].last = 1'b1;
    end
  endfunction

  function automatic void find_offset_error(job_c job);
    for (int bag = 0; bag < job.bags; bag++) begin
      if (job.offsets[bag+1] < job.offsets[bag] ||
          job.offsets[bag+1] - job.offsets[bag] > longint'(MAX_BAG_INDICES)) begin
        job.error = ERROR_OFFSET;
        job.error_bag = bag;
        job.end_position = job.offsets[bag];
        for (int earlier = 0; earlier < bag; earlier++) begin
          if (job.offsets[earlier] > job.end_position) job.end_position = job.offsets[earlier];
        end
        return;
      end
    end
  endfunction

  task automatic store_job(job_c job);
    for (int entry = 0; entry <= job.bags; entry++) begin
      write_value(64'(job.desc.offset_base) + longint'(entry * job.width), job.offsets[entry],
                  job.width);
    end
    foreach (job.indices[position]) begin
      longint unsigned absolute;
      absolute = job.first_position + longint'(position);
      if (absolute >= job.end_position) break;
      write_value(64'(job.desc.index_base) + absolute * job.width, job.indices[position],
                  job.width);
      if (job.weighted()) begin
        write_value(64'(job.desc.weight_base) + absolute * 4, 64'(job.weights[position]), 4);
      end
    end
  endtask

  task automatic submit(job_c job);
    if (job.desc.adagrad) begin
      store_adagrad_job(job);
      adagrad_model(job);
      start_queue.push_back(job);
      phase_jobs.push_back(job);
      return;
    end
    find_offset_error(job);
    store_job(job);
    if (job.error == ERROR_NONE) find_range_error(job);
    if (job.desc.scatter) scatter_model(job);
    start_queue.push_back(job);
    phase_jobs.push_back(job);
  endtask

  // address map of the bench
  function automatic job_c job_of(longint unsigned address);
    int number;
    number = int'(address >> REGION_SHIFT);
    if (!all_jobs.exists(number)) $fatal(1, "read of address %h outside every job", address);
    return all_jobs[number];
  endfunction

  function automatic int array_of(longint unsigned address);
    return int'((address >> ARRAY_SHIFT) & 15);
  endfunction

  // read bounds of an array, in beats
  task automatic check_read(job_c job, int array, longint unsigned address, int beats);
    longint unsigned low;
    longint unsigned high;
    case (array)
      ARRAY_OFFSET: begin
        low  = 64'(job.desc.offset_base);
        high = low + (job.desc.adagrad ? job.positions : longint'(job.bags + 1)) *
            longint'(job.width);
      end
      ARRAY_INDEX: begin
        low  = 64'(job.desc.index_base) + job.first_position * job.width;
        high = 64'(job.desc.index_base) + job.end_position * job.width;
      end
      ARRAY_WEIGHT: begin
        if (!job.weighted()) $fatal(1, "job %0d read weights without weighted sum", job.number);
        low  = 64'(job.desc.weight_base) + job.first_position * 4;
        high = 64'(job.desc.weight_base) + job.end_position * 4;
      end
      default: $fatal(1, "read of address %h outside the arrays", address);
    endcase
    if (high <= low || (address >> 5) < (low >> 5) ||
        ((address >> 5) + longint'(beats) - 1) > ((high - 1) >> 5)) begin
      $fatal(1, "job %0d array %0d read %h x%0d beats outside [%h, %h)", job.number, array,
             address, beats, low, high);
    end
  endtask

  // start, abort and free of job slots
  initial begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      free_at[slot] = -1;
      abort_at[slot] = -1;
    end
  end

  // an adagrad job runs alone, as the job engine starts it
  function automatic bit start_blocked();
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (slot_job[slot] != null || free_at[slot] >= 0) begin
        if (start_queue[0].desc.adagrad) return 1'b1;
        if (slot_job[slot] != null && slot_job[slot].desc.adagrad) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic present_start();
    if (start_blocked()) return;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (slot_job[slot] == null && free_at[slot] < 0) begin
        job_c job;
        job = start_queue.pop_front();
        job.slot = slot;
        slot_job[slot] = job;
        jobs.job[slot] <= job.desc;
        jobs.active[slot] <= 1'b1;
        jobs.start_valid <= 1'b1;
        jobs.start_slot <= slot_t'(slot);
        if (job.abort_delay == -2) begin
          jobs.aborted[slot] <= 1'b1;
          job.aborted = 1'b1;
          job.abort_cycle = cycle + 1;
        end
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        slot_job[slot] = null;
        free_at[slot] = -1;
        abort_at[slot] = -1;
      end
      jobs.start_valid <= 1'b0;
      jobs.active <= '0;
      jobs.aborted <= '0;
    end else begin
      if (jobs.start_valid && jobs.start_ready) begin
        slot_job[jobs.start_slot].started = 1'b1;
        slot_job[jobs.start_slot].start_cycle = cycle;
        if (slot_job[jobs.start_slot].abort_delay >= 0) begin
          abort_at[jobs.start_slot] = cycle + slot_job[jobs.start_slot].abort_delay;
        end
        jobs.start_valid <= 1'b0;
      end else if (!jobs.start_valid && start_queue.size() != 0) begin
        present_start();
      end

      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (abort_at[slot] >= 0 && cycle >= abort_at[slot]) begin
          abort_at[slot] = -1;
          if (slot_job[slot] != null && !jobs.aborted[slot]) begin
            jobs.aborted[slot] <= 1'b1;
            if (slot_job[slot].abort_delay >= 0 && slot_job[slot].stream_done_count == 0) begin
              slot_job[slot].aborted = 1'b1;
              slot_job[slot].abort_cycle = cycle + 1;
            end
          end
        end
        if (free_at[slot] >= 0 && cycle >= free_at[slot]) begin
          free_at[slot] = -1;
          abort_at[slot] = -1;
          slot_job[slot].freed = 1'b1;
          slot_job[slot] = null;
          jobs.active[slot] <= 1'b0;
          jobs.aborted[slot] <= 1'b0;
        end
      end
    end
  end

  // job events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        job_c job;
        job = slot_job[slot];
        if (events.bags_sent[slot] != 0 || events.rows_flagged[slot] != 0 ||
            events.index_error[slot] || events.offset_error[slot] || events.array_error[slot] ||
            events.stream_done[slot]) begin
          if (job == null || !job.started) $fatal(1, "event for idle slot %0d", slot);
          if (job.stream_done_count != 0) $fatal(1, "event for job %0d after its stream ended",
                                                 job.number);
          job.bags_sent_events += int'(events.bags_sent[slot]);
          job.rows_flagged_events += int'(events.rows_flagged[slot]);
          if (events.index_error[slot]) job.index_error_events++;
          if (events.offset_error[slot]) job.offset_error_events++;
          if (events.array_error[slot]) job.array_error_events++;

          // the job engine aborts a job on any of these
          if (events.index_error[slot] || events.offset_error[slot] || events.array_error[slot])
            abort_at[slot] = cycle + longint'($urandom_range(1, 6));

          if (events.stream_done[slot]) begin
            job.stream_done_count++;
            if (job.outstanding != 0) begin
              $fatal(1, "job %0d stream done with %0d reads outstanding", job.number,
                     job.outstanding);
            end
            foreach (port_open[port]) begin
              foreach (port_open[port][entry]) begin
                if (int'(port_open[port][entry].job) == job.number) begin
                  $fatal(1, "job %0d stream done with bag %0d open on port %0d", job.number,
                         port_open[port][entry].bag, port);
                end
              end
            end
            free_at[slot] = cycle + longint'($urandom_range(2, 30));
          end
        end
        if (events.bags_discarded[slot] != 0 || events.bags_written[slot] != 0 ||
            events.read_error[slot] || events.write_error[slot] || events.port_done[slot]) begin
          $fatal(1, "streamer drove a field it does not own");
        end
      end
    end
  end

  // error log
  always @(posedge clk) begin
    if (rst_n && log.valid) begin
      job_c job;
      if (log.entry.source != SOURCE_STREAMER) $fatal(1, "log source %0d", log.entry.source);
      if (!all_jobs.exists(int'(log.entry.seq))) $fatal(1, "log of unknown seq %0d", log.entry.seq);
      job = all_jobs[int'(log.entry.seq)];
      case (log.entry.code)
        LOG_INDEX_RANGE: job.range_logs.push_back(log.entry.detail);
        LOG_BAG_RANGE: begin
          if (!job.desc.adagrad) $fatal(1, "bag number log of job %0d", job.number);
          job.bag_logs.push_back(log.entry.detail);
        end
        LOG_OFFSET: job.offset_logs.push_back(log.entry.detail);
        LOG_ARRAY_READ: job.array_logs.push_back(log.entry.detail);
        default: $fatal(1, "log code %0d", log.entry.code);
      endcase
    end
  end

  // array memory: out of order across ids, in order within one
  logic [63:0] ar_presented;
  logic ar_was_valid;
  logic ar_was_accepted;

  always @(posedge clk) begin
    if (!rst_n) begin
      array_read.arready <= 1'b0;
      array_read.rvalid <= 1'b0;
      ar_was_valid <= 1'b0;
      ar_was_accepted <= 1'b0;
      for (int id = 0; id < 4; id++) reads[id].delete();
    end else begin
      if (array_read.arvalid && (!ar_was_valid || ar_was_accepted)) ar_presented = 64'(cycle);
      ar_was_valid <= array_read.arvalid;
      ar_was_accepted <= array_read.arvalid && array_read.arready;

      // address channel
      if (array_read.arvalid && array_read.arready) begin
        job_c job;
        int array;
        read_t read;
        longint unsigned address;
        address = 64'(array_read.araddr);
        job = job_of(address);
        array = array_of(address);
        if (array_read.arsize != 3'd5 || array_read.arburst != AXI_BURST_INCR ||
            array_read.arlen > 8'd15 || address[4:0] != 0 ||
            (address & 64'hFFF) + (longint'(array_read.arlen) + 1) * 32 > 4096) begin
          $fatal(1, "illegal burst %h len %0d", address, array_read.arlen);
        end
        if (array_read.arid != stream_id(array)) begin
          $fatal(1, "array %0d read on id %0d", array, array_read.arid);
        end
        check_read(job, array, address, int'(array_read.arlen) + 1);
        if (job.aborted && longint'(ar_presented) > job.abort_cycle) begin
          $fatal(1, "job %0d read %h issued after its abort", job.number, address);
        end
        if (job.stream_done_count != 0) $fatal(1, "job %0d read after stream done", job.number);
        read.id = array_read.arid;
        read.address = address;
        read.beats = array_read.arlen + 8'd1;
        read.sent = 0;
        read.ready_cycle = 64'(cycle + longint'($urandom_range(latency_min, latency_max)));
        read.job = 16'(job.number);
        reads[int'(array_read.arid)].push_back(read);
        job.outstanding++;
      end
      array_read.arready <= $urandom_range(0, 99) < ar_ready_percent;

      // data channel
      if (!array_read.rvalid || array_read.rready) begin
        if (array_read.rvalid) begin
          int done_id;
          done_id = int'(array_read.rid);
          reads[done_id][0].sent++;
          if (reads[done_id][0].sent == reads[done_id][0].beats) begin
            all_jobs[int'(reads[done_id][0].job)].outstanding--;
            void'(reads[done_id].pop_front());
          end
        end
        array_read.rvalid <= 1'b0;
        if ($urandom_range(0, 99) >= r_idle_percent) begin
          int ready_ids[$];
          ready_ids.delete();
          for (int candidate = 1; candidate < 4; candidate++) begin
            if (reads[candidate].size() != 0 &&
                longint'(reads[candidate][0].ready_cycle) <= cycle) begin
              ready_ids.push_back(candidate);
            end
          end
          if (ready_ids.size() != 0) begin
            int next_id;
            longint unsigned beat;
            job_c job;
            next_id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
            beat = (reads[next_id][0].address >> 5) + longint'(reads[next_id][0].sent);
            job = all_jobs[int'(reads[next_id][0].job)];
            array_read.rvalid <= 1'b1;
            array_read.rid <= axi_id_t'(next_id);
            array_read.rdata <= read_beat(beat);
            array_read.rlast <= reads[next_id][0].sent + 1 == reads[next_id][0].beats;
            if (error_beats.exists(beat)) begin
              array_read.rresp <= AXI_RESP_SLVERR;
              if (!job.array_error_sent) begin
                job.array_error_sent = 1'b1;
                job.array_error_address = reads[next_id][0].address;
              end
            end else begin
              array_read.rresp <= AXI_RESP_OKAY;
            end
          end
        end
      end
    end
  end

  function automatic axi_id_t stream_id(int array);
    case (array)
      ARRAY_OFFSET: return CTL_ID_OFFSET;
      ARRAY_INDEX: return CTL_ID_INDEX;
      default: return CTL_ID_WEIGHT;
    endcase
  endfunction

  // ports
  logic [1:0] header_valid;
  logic [1:0] header_ready;
  bag_header_t header[2];
  logic [1:0][1:0] record_valid;
  logic [1:0] record_ready;
  index_record_t record[2][2];
  logic [1:0][QUEUED_ROWS_WIDTH-1:0] queued_rows;
  logic [1:0][QUEUED_ROWS_WIDTH-1:0] queued_rows_before;
  logic [1:0] header_was_valid;
  logic [1:0] header_was_accepted;
  int queued_rows_age;

  assign header_valid = {port1.header_valid, port0.header_valid};
  assign header[0] = port0.header;
  assign header[1] = port1.header;
  assign record_valid = {port1.record_valid, port0.record_valid};
  assign record[0] = port0.record;
  assign record[1] = port1.record;
  assign port0.header_ready = header_ready[0];
  assign port1.header_ready = header_ready[1];
  assign port0.record_ready = record_ready[0];
  assign port1.record_ready = record_ready[1];
  assign port0.queued_rows = queued_rows[0];
  assign port1.queued_rows = queued_rows[1];

  // empty bags towards the output writer
  logic empty_ready;
  logic empty_held_valid;
  logic empty_held_ready;
  bag_header_t empty_held;

  assign empty_bags.header_ready = empty_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      empty_ready <= 1'b0;
      empty_held_valid <= 1'b0;
    end else begin
      if (empty_held_valid && !empty_held_ready &&
          (!empty_bags.header_valid || empty_bags.header != empty_held)) begin
        $fatal(1, "empty bag header changed before it was accepted");
      end
      if (empty_bags.header_valid && empty_ready) take_header(2, empty_bags.header);
      empty_ready <= $urandom_range(0, 99) < header_ready_percent;
      empty_held_valid <= empty_bags.header_valid;
      empty_held_ready <= empty_ready;
      empty_held <= empty_bags.header;
    end
  end

  task automatic take_header(int port, bag_header_t value);
    job_c job;
    longint unsigned count;
    int bag;
    job = slot_job[value.slot];
    if (job == null || !job.started) $fatal(1, "header for idle slot %0d", value.slot);
    if (job.stream_done_count != 0) $fatal(1, "header of job %0d after stream done", job.number);
    if (job.desc.scatter) begin
      take_scatter_header(job, port, value);
      return;
    end
    if (job.desc.adagrad) begin
      take_adagrad_header(job, port, value);
      return;
    end
    bag = int'(value.number);
    if (bag >= job.bags || job.bag_sent[bag]) begin
      $fatal(1, "job %0d bag %0d sent twice or beyond the job", job.number, bag);
    end
    if (bag <= job.last_bag_on_port[port]) $fatal(1, "job %0d bags out of order", job.number);
    if (job.error == ERROR_OFFSET && bag >= job.error_bag) begin
      $fatal(1, "job %0d bag %0d sent at or past its offset error", job.number, bag);
    end
    count = job.bag_count(bag);
    if ((count == 0) != (port == 2)) begin
      $fatal(1, "job %0d bag %0d of %0d indices sent to %s", job.number, bag, count,
             port == 2 ? "the writer" : "a port");
    end
    if (64'(value.count) != count) begin
      $fatal(1, "job %0d bag %0d count %0d expected %0d", job.number, bag, value.count, count);
    end
    if (value.output_address != ADDR_WIDTH'(64'(job.desc.output_base) +
                                            longint'(bag) * 64'(job.desc.output_stride))) begin
      $fatal(1, "job %0d bag %0d output address %h", job.number, bag, value.output_address);
    end
    job.last_bag_on_port[port] = bag;
    job.bag_sent[bag] = 1'b1;
    job.bag_port[bag] = port;
    job.headers++;
    if (count != 0) port_open[port].push_back('{job: 16'(job.number), bag: 32'(bag)});
    else job.bag_closed[bag] = 1'b1;
    if (count == 0) seen_empty++;
    seen_port[port]++;
  endtask

  localparam logic [31:0] STREAM_END_BAG = 32'hFFFF_FFFF;

  task automatic take_scatter_header(job_c job, int port, bag_header_t value);
    int bag;
    if (port == 2) $fatal(1, "job %0d sent a scatter-add bag to the output writer", job.number);
    if (value.stream_end) begin
      if (job.stream_ends[port] != 0) $fatal(1, "job %0d ended twice on port %0d", job.number, port);
      if (!job.stopped() && job.bag_seen[port] != job.expected_bags[port].size()) begin
        $fatal(1, "job %0d ended port %0d after %0d of %0d bags", job.number, port,
               job.bag_seen[port], job.expected_bags[port].size());
      end
      job.stream_ends[port]++;
      seen_stream_ends++;
      port_open[port].push_back('{job: 16'(job.number), bag: STREAM_END_BAG});
      return;
    end
    if (job.stream_ends[port] != 0) $fatal(1, "job %0d bag after its stream end", job.number);
    if (job.bag_seen[port] >= job.expected_bags[port].size()) begin
      $fatal(1, "job %0d port %0d got bag %0d beyond its %0d bags", job.number, port,
             value.number, job.expected_bags[port].size());
    end
    bag = job.expected_bags[port][job.bag_seen[port]];
    if (int'(value.number) != bag || 64'(value.count) != job.bag_count(bag) ||
        value.output_address != ADDR_WIDTH'(64'(job.desc.output_base) +
                                             longint'(bag) * 64'(job.desc.output_stride))) begin
      $fatal(1, "job %0d port %0d header bag %0d count %0d address %h, expected bag %0d",
             job.number, port, value.number, value.count, value.output_address, bag);
    end
    if (job.port_cut[port]) $fatal(1, "job %0d port %0d got a bag after a cut", job.number, port);
    job.bag_seen[port]++;
    job.headers++;
    seen_port[port]++;
    port_open[port].push_back('{job: 16'(job.number), bag: 32'(bag)});
  endtask

  task automatic take_scatter_record(job_c job, int port, int bag, index_record_t value);
    scatter_record_t entry;
    if (bag == int'(STREAM_END_BAG)) begin
      if (!value.terminate || !value.last) begin
        $fatal(1, "job %0d port %0d stream end without its terminate record", job.number, port);
      end
      job.terminates[port]++;
      seen_terminate++;
      void'(port_open[port].pop_front());
      return;
    end
    if (value.terminate || value.out_of_range) begin
      $fatal(1, "job %0d port %0d record terminate %0d out of range %0d inside bag %0d",
             job.number, port, value.terminate, value.out_of_range, bag);
    end
    if (job.record_seen[port] >= job.expected[port].size()) begin
      $fatal(1, "job %0d port %0d record %h beyond its %0d records", job.number, port, value.row,
             job.expected[port].size());
    end
    entry = job.expected[port][job.record_seen[port]];
    if (entry.bag != bag || value.row != ROW_COUNT_WIDTH'(entry.row) ||
        value.weight != entry.weight) begin
      $fatal(1, "job %0d port %0d bag %0d record row %h weight %h, expected bag %0d row %h %h",
             job.number, port, bag, value.row, value.weight, entry.bag, entry.row, entry.weight);
    end

    // a stop may end a bag early, and then nothing more of the job comes on that port
    if (value.last != entry.last) begin
      if (!value.last || !job.stopped()) begin
        $fatal(1, "job %0d port %0d bag %0d record %0d last %0d, expected %0d", job.number, port,
               bag, job.record_seen[port], value.last, entry.last);
      end
      job.port_cut[port] = 1'b1;
      seen_cuts++;
    end
    job.record_seen[port]++;
    seen_scatter_records++;
    job.records++;
    if (job.first_record_cycle < 0) job.first_record_cycle = cycle;
    job.last_record_cycle = cycle;
    if (value.last) void'(port_open[port].pop_front());
  endtask

  task automatic take_record(int port, index_record_t value);
    job_c job;
    int bag;
    longint unsigned position;
    longint unsigned index;
    bit flagged;
    // adagrad records come without a header
    if (port_open[port].size() == 0) begin
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (slot_job[slot] != null && slot_job[slot].desc.adagrad) job = slot_job[slot];
      end
      if (job == null) $fatal(1, "record on port %0d with no open bag", port);
      take_adagrad_record(job, port, value);
      return;
    end
    job = all_jobs[int'(port_open[port][0].job)];
    bag = int'(port_open[port][0].bag);
    if (job.desc.adagrad) begin
      take_adagrad_record(job, port, value);
      return;
    end
    if (job.desc.scatter) begin
      take_scatter_record(job, port, bag, value);
      return;
    end
    if (value.terminate) begin
      if (!value.last) $fatal(1, "terminate record without last");
      if (!job.stopped()) $fatal(1, "job %0d bag %0d terminated without a cause", job.number, bag);
      if (job.error == ERROR_INDEX && !job.aborted) begin
        if (bag < job.error_bag) $fatal(1, "job %0d bag %0d cut before its index error", job.number,
                                        bag);
        if (bag == job.error_bag && job.bag_records[bag] != job.error_record) begin
          $fatal(1, "job %0d bag %0d cut after %0d records, index error at %0d", job.number, bag,
                 job.bag_records[bag], job.error_record);
        end
        if (bag > job.error_bag && job.bag_records[bag] != 0) begin
          $fatal(1, "job %0d bag %0d has records past the index error", job.number, bag);
        end
      end
      job.bag_terminated[bag] = 1'b1;
      job.bag_closed[bag] = 1'b1;
      seen_terminate++;
      void'(port_open[port].pop_front());
      return;
    end
    position = job.offsets[bag] + longint'(job.bag_records[bag]);
    index = index_at(job, position);
    flagged = job.out_of_range(index);
    if (flagged && job.desc.range_rule == RANGE_ABORT) begin
      $fatal(1, "job %0d sent out-of-range index %h under the abort rule", job.number, index);
    end
    if (value.row != ROW_COUNT_WIDTH'(index) || value.out_of_range != flagged ||
        value.weight != (job.weighted() ? weight_at(job, position) : WEIGHT_ONE) ||
        value.last != (longint'(job.bag_records[bag]) + 1 == job.bag_count(bag))) begin
      $fatal(1, "job %0d bag %0d record %0d: row %h oor %0d weight %h last %0d, expected %h %0d",
             job.number, bag, job.bag_records[bag], value.row, value.out_of_range, value.weight,
             value.last, index, flagged);
    end
    if (flagged) begin
      job.oor_records.push_back(index);
      seen_flagged++;
    end
    job.bag_records[bag]++;
    job.records++;
    if (job.first_record_cycle < 0) job.first_record_cycle = cycle;
    job.last_record_cycle = cycle;
    if (value.last) begin
      job.bag_closed[bag] = 1'b1;
      void'(port_open[port].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      header_ready <= '0;
      record_ready <= '0;
      queued_rows <= '0;
      header_was_valid <= '0;
      header_was_accepted <= '0;
      queued_rows_age = 0;
      port_open[0].delete();
      port_open[1].delete();
    end else begin
      for (int port = 0; port < 2; port++) begin
        // the port is chosen from queued_rows of the cycle before the header shows
        if (check_choice && header_valid[port] &&
            (!header_was_valid[port] || header_was_accepted[port]) &&
            !(slot_job[header[port].slot] != null && (slot_job[header[port].slot].desc.scatter ||
                                                       slot_job[header[port].slot].desc.adagrad)))
        begin
          logic expected;
          expected = queued_rows_before[1] < queued_rows_before[0];
          if (queued_rows_before[1] == queued_rows_before[0]) seen_ties++;
          if (expected != 1'(port)) begin
            $fatal(1, "bag sent to port %0d with queued rows %0d and %0d", port,
                   queued_rows_before[0], queued_rows_before[1]);
          end
        end
        if (header_valid[port] && header_ready[port]) take_header(port, header[port]);
        if (record_valid[port] != 2'b00 && record_ready[port]) begin
          if (record_valid[port] == 2'b10) $fatal(1, "record lane 1 without lane 0");
          take_record(port, record[port][0]);
          if (record_valid[port][1]) begin
            take_record(port, record[port][1]);
            seen_pairs++;
          end
        end
      end
      header_was_valid <= header_valid;
      header_was_accepted <= header_valid & header_ready;
      queued_rows_before <= queued_rows;

      for (int port = 0; port < 2; port++) begin
        // a port at full speed draws nothing more, so the gather phases keep their stimulus
        header_ready[port] <= $urandom_range(0, 99) < header_ready_percent &&
            (port_ready_percent[port] >= 100 || $urandom_range(0, 99) < port_ready_percent[port]);
        record_ready[port] <= $urandom_range(0, 99) < record_ready_percent &&
            (port_ready_percent[port] >= 100 || $urandom_range(0, 99) < port_ready_percent[port]);
      end
      queued_rows_age++;
      if (queued_rows_age >= queued_rows_hold) begin
        queued_rows_age = 0;
        queued_rows[0] <= QUEUED_ROWS_WIDTH'($urandom_range(0, queued_rows_range));
        queued_rows[1] <= QUEUED_ROWS_WIDTH'($urandom_range(0, queued_rows_range));
      end
    end
  end

  // stability of every handshake towards the bench
  logic held_ar_valid;
  logic held_ar_ready;
  address_t held_ar_address;
  logic [7:0] held_ar_length;
  logic [1:0] held_header_valid;
  logic [1:0] held_header_ready;
  bag_header_t held_header[2];
  logic [1:0][1:0] held_record_valid;
  logic [1:0] held_record_ready;
  index_record_t held_record[2][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_ar_valid <= 1'b0;
      held_header_valid <= '0;
      held_record_valid <= '0;
    end else begin
      if (held_ar_valid && !held_ar_ready && (!array_read.arvalid ||
          array_read.araddr != held_ar_address || array_read.arlen != held_ar_length)) begin
        $fatal(1, "read address changed before it was accepted");
      end
      for (int port = 0; port < 2; port++) begin
        if (held_header_valid[port] && !held_header_ready[port] &&
            (!header_valid[port] || header[port] != held_header[port])) begin
          $fatal(1, "port %0d header changed before it was accepted", port);
        end
        if (held_record_valid[port] != 2'b00 && !held_record_ready[port] &&
            (record_valid[port] != held_record_valid[port] ||
             record[port][0] != held_record[port][0] ||
             (record_valid[port][1] && record[port][1] != held_record[port][1]))) begin
          $fatal(1, "port %0d records changed before they were accepted", port);
        end
      end
      held_ar_valid <= array_read.arvalid;
      held_ar_ready <= array_read.arready;
      held_ar_address <= array_read.araddr;
      held_ar_length <= array_read.arlen;
      held_header_valid <= header_valid;
      held_header_ready <= header_ready;
      held_header <= header;
      held_record_valid <= record_valid;
      held_record_ready <= record_ready;
      held_record <= record;
    end
  end

  function automatic bit same_list(longint unsigned left[$], longint unsigned right[$]);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[index]) if (left[index] != right[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit is_prefix(longint unsigned part[$], longint unsigned whole[$]);
    if (part.size() > whole.size()) return 1'b0;
    foreach (part[index]) if (part[index] != whole[index]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_scatter_job(job_c job);
    if (job.stream_done_count != 1) begin
      $fatal(1, "job %0d stream done %0d times", job.number, job.stream_done_count);
    end
    if (job.bags_sent_events != 0) $fatal(1, "scatter-add job %0d counted bags sent", job.number);
    for (int port = 0; port < 2; port++) begin
      int records;
      int bags;
      if (job.stream_ends[port] != 1 || job.terminates[port] != 1) begin
        $fatal(1, "job %0d port %0d stream end %0d times, terminate %0d times", job.number, port,
               job.stream_ends[port], job.terminates[port]);
      end
      records = job.expected[port].size();
      bags = job.expected_bags[port].size();
      if ((!job.stopped() || (job.error == ERROR_INDEX && !job.aborted)) &&
          (job.record_seen[port] != records || job.bag_seen[port] != bags ||
           job.port_cut[port])) begin
        $fatal(1, "job %0d port %0d took %0d of %0d records and %0d of %0d bags", job.number, port,
               job.record_seen[port], records, job.bag_seen[port], bags);
      end
    end
    if (job.rows_flagged_events != job.range_logs.size() && job.desc.range_rule == RANGE_ZERO) begin
      $fatal(1, "job %0d rows_flagged %0d, range logs %0d", job.number, job.rows_flagged_events,
             job.range_logs.size());
    end
    if (job.error == ERROR_INDEX && !job.aborted) begin
      if (job.index_error_events != 1 || job.range_logs.size() != 1 ||
          job.range_logs[0] != job.error_index || job.rows_flagged_events != 0) begin
        $fatal(1, "job %0d index error reported %0d times, %0d logs", job.number,
               job.index_error_events, job.range_logs.size());
      end
    end else begin
      if (job.index_error_events != 0) $fatal(1, "job %0d unexpected index error", job.number);
      if (job.stopped() ? !is_prefix(job.range_logs, job.range_indices) :
          !same_list(job.range_logs, job.range_indices)) begin
        $fatal(1, "job %0d range logs %0d, out-of-range indices %0d", job.number,
               job.range_logs.size(), job.range_indices.size());
      end
    end
    seen_flagged += job.range_logs.size();
    if (job.error == ERROR_OFFSET) begin
      if (job.offset_error_events != 1 || job.offset_logs.size() != 1 ||
          job.offset_logs[0] != 64'(job.error_bag)) begin
        $fatal(1, "job %0d offset error at bag %0d reported %0d times", job.number, job.error_bag,
               job.offset_error_events);
      end
    end else if (job.offset_error_events != 0 || job.offset_logs.size() != 0) begin
      $fatal(1, "job %0d unexpected offset error", job.number);
    end
    if (job.error == ERROR_ARRAY) begin
      if (!job.array_error_sent) $fatal(1, "job %0d never read its error beat", job.number);
      if (job.array_error_events != 1 || job.array_logs.size() != 1 ||
          job.array_logs[0] != job.array_error_address) begin
        $fatal(1, "job %0d array error reported %0d times", job.number, job.array_error_events);
      end
    end else if (job.array_error_events != 0 || job.array_logs.size() != 0) begin
      $fatal(1, "job %0d unexpected array error", job.number);
    end
  endtask

  // end-of-phase checks of one job
  task automatic check_job(job_c job);
    int sent;
    if (job.desc.adagrad) begin
      check_adagrad_job(job);
      return;
    end
    if (job.desc.scatter) begin
      check_scatter_job(job);
      return;
    end
    sent = 0;
    if (job.stream_done_count != 1) begin
      $fatal(1, "job %0d stream done %0d times", job.number, job.stream_done_count);
    end
    if (job.bags_sent_events != job.headers) begin
      $fatal(1, "job %0d bags_sent %0d, headers %0d", job.number, job.bags_sent_events, job.headers);
    end
    for (int bag = 0; bag < job.bags; bag++) begin
      if (job.bag_sent[bag]) begin
        if (sent != bag) $fatal(1, "job %0d bag %0d sent after a gap", job.number, bag);
        sent++;
        if (!job.bag_closed[bag]) $fatal(1, "job %0d bag %0d left open", job.number, bag);
      end
    end
    if (!job.stopped()) begin
      if (sent != job.bags) $fatal(1, "job %0d sent %0d of %0d bags", job.number, sent, job.bags);
    end
    if (job.rows_flagged_events != job.oor_records.size()) begin
      $fatal(1, "job %0d rows_flagged %0d, records flagged %0d", job.number,
             job.rows_flagged_events, job.oor_records.size());
    end
    if (job.error == ERROR_INDEX && !job.aborted) begin
      if (job.index_error_events != 1 || job.range_logs.size() != 1 ||
          job.range_logs[0] != job.error_index) begin
        $fatal(1, "job %0d index error reported %0d times, %0d logs", job.number,
               job.index_error_events, job.range_logs.size());
      end
      for (int bag = 0; bag < job.error_bag; bag++) begin
        if (job.bag_terminated[bag]) $fatal(1, "job %0d bag %0d cut early", job.number, bag);
      end
    end else begin
      // records of different ports are accepted in any order
      job.range_logs.sort();
      job.oor_records.sort();
      if (!same_list(job.range_logs, job.oor_records)) begin
        $fatal(1, "job %0d range logs %0d, flagged records %0d", job.number, job.range_logs.size(),
               job.oor_records.size());
      end
      if (job.index_error_events != 0) $fatal(1, "job %0d unexpected index error", job.number);
    end
    if (job.error == ERROR_OFFSET) begin
      if (job.offset_error_events != 1 || job.offset_logs.size() != 1 ||
          job.offset_logs[0] != 64'(job.error_bag)) begin
        $fatal(1, "job %0d offset error at bag %0d reported %0d times", job.number, job.error_bag,
               job.offset_error_events);
      end
    end else if (job.offset_error_events != 0 || job.offset_logs.size() != 0) begin
      $fatal(1, "job %0d unexpected offset error", job.number);
    end
    if (job.error == ERROR_ARRAY) begin
      if (!job.array_error_sent) $fatal(1, "job %0d never read its error beat", job.number);
      if (job.array_error_events != 1 || job.array_logs.size() != 1 ||
          job.array_logs[0] != job.array_error_address) begin
        $fatal(1, "job %0d array error reported %0d times", job.number, job.array_error_events);
      end
    end else if (job.array_error_events != 0 || job.array_logs.size() != 0) begin
      $fatal(1, "job %0d unexpected array error", job.number);
    end
  endtask

  task automatic run_phase(string name);
    longint start;
    start = cycle;
    while (1) begin
      bit done;
      @(posedge clk);
      done = start_queue.size() == 0;
      foreach (phase_jobs[index]) begin
        if (!phase_jobs[index].freed && !phase_jobs[index].abandoned) done = 1'b0;
      end
      if (done) break;
      if (cycle - start > PHASE_LIMIT) $fatal(1, "phase %s did not finish", name);
    end
    repeat (20) @(posedge clk);
    foreach (phase_jobs[index]) begin
      if (!phase_jobs[index].abandoned) check_job(phase_jobs[index]);
    end
    if (busy || outstanding) $fatal(1, "streamer busy after phase %s", name);
    if (port_open[0].size() != 0 || port_open[1].size() != 0) begin
      $fatal(1, "bags left open after phase %s", name);
    end
    $display("phase %s: %0d jobs in %0d cycles", name, phase_jobs.size(), cycle - start);
    phase_jobs.delete();
  endtask

  task automatic set_traffic(int header_percent, int record_percent, int ar_percent, int r_idle,
                             int low, int high);
    header_ready_percent = header_percent;
    record_ready_percent = record_percent;
    ar_ready_percent = ar_percent;
    r_idle_percent = r_idle;
    latency_min = low;
    latency_max = high;
  endtask

  // phases
  task automatic phase_mixed();
    set_traffic(70, 70, 80, 20, 5, 120);
    for (int index = 0; index < 14; index++) begin
      submit(make_job($urandom_range(1, 60), $urandom_range(1, 50), 15, 1'($urandom_range(0, 1)),
                      1'($urandom_range(0, 1)), RANGE_ZERO, 0));
    end
    run_phase("mixed");
  endtask

  task automatic phase_empty();
    set_traffic(60, 60, 60, 30, 5, 60);
    submit(make_job(70, 1, 100, 1'b0, 1'b0, RANGE_ZERO, 0));
    submit(make_job(0, 1, 0, 1'b1, 1'b1, RANGE_ZERO, 0));
    submit(make_job(1, 1, 0, 1'b1, 1'b1, RANGE_ZERO, 0));
    submit(make_job(40, 3, 60, 1'b1, 1'b1, RANGE_ZERO, 0));
    submit(make_job(200, 2, 30, 1'b0, 1'b1, RANGE_ZERO, 0));
    submit(make_job(90, 1, 100, 1'b1, 1'b0, RANGE_ZERO, 0));

    // more empty bags than the count queue holds behind bags that end mid-beat
    begin
      job_c job;
      job = make_job(3000, 1, 100, 1'b0, 1'b0, RANGE_ZERO, 0);
      for (int bag = 1; bag <= job.bags; bag++) begin
        job.offsets[bag] = job.offsets[0] + (bag < 3 ? longint'(bag) : 64'd3);
      end
      job.end_position = job.offsets[job.bags];
      job.indices = new[3];
      foreach (job.indices[position]) job.indices[position] = longint'(position);
      submit(job);
    end
    run_phase("empty");
  endtask

  task automatic phase_range_zero();
    set_traffic(80, 60, 90, 10, 5, 80);
    for (int index = 0; index < 6; index++) begin
      submit(make_job($urandom_range(5, 40), $urandom_range(1, 30), 10, 1'($urandom_range(0, 1)),
                      1'($urandom_range(0, 1)), RANGE_ZERO, 20));
    end
    run_phase("range_zero");
  endtask

  task automatic phase_range_abort();
    set_traffic(80, 70, 90, 10, 5, 80);
    for (int index = 0; index < 8; index++) begin
      job_c job;
      job = make_job($urandom_range(4, 40), $urandom_range(1, 30), 10, 1'($urandom_range(0, 1)),
                     1'($urandom_range(0, 1)), index % 2 == 0 ? RANGE_ABORT : RANGE_ZERO,
                     index % 2 == 0 ? 1 : 5);
      if (index % 2 == 0 && job.indices.size() != 0) begin
        int position;
        position = $urandom_range(0, job.indices.size() - 1);
        job.indices[position] = 64'(job.desc.table_desc.rows) + 64'($urandom_range(0, 5));
      end
      submit(job);
    end
    run_phase("range_abort");
  endtask

  task automatic phase_offsets();
    set_traffic(80, 80, 90, 10, 5, 80);
    for (int index = 0; index < 6; index++) begin
      job_c job;
      int bag;
      job = make_job($urandom_range(3, 80), $urandom_range(1, 20), 10, 1'(index % 2),
                     1'($urandom_range(0, 1)), RANGE_ZERO, 0);
      bag = $urandom_range(1, job.bags - 1);
      if (index < 3 && job.offsets[bag] != 0) begin
        // offsets decrease at this bag
        job.offsets[bag+1] = job.offsets[bag] - longint'($urandom_range(1, int'(job.offsets[bag])));
      end else begin
        // the bag would hold more than 2^24 indices
        longint unsigned jump;
        jump = longint'(MAX_BAG_INDICES) + longint'($urandom_range(1, 3));
        for (int later = bag + 1; later <= job.bags; later++) job.offsets[later] += jump;
      end
      submit(job);
    end

    // a bag of exactly 2^24 indices is legal, so the job runs until it is aborted
    begin
      job_c job;
      job = make_job(3, 5, 0, 1'b0, 1'b0, RANGE_ZERO, 0);
      job.offsets[2] = job.offsets[1] + longint'(MAX_BAG_INDICES);
      job.offsets[3] = job.offsets[2] + 3;
      job.end_position = job.offsets[3];
      job.abort_delay = 400;
      submit(job);
    end
    run_phase("offsets");
  endtask

  task automatic phase_array_errors();
    set_traffic(80, 80, 90, 10, 5, 80);
    for (int index = 0; index < 6; index++) begin
      job_c job;
      longint unsigned position;
      job = make_job($urandom_range(4, 40), $urandom_range(4, 30), 0, 1'($urandom_range(0, 1)),
                     index % 3 == 2, RANGE_ZERO, 0);
      job.error = ERROR_ARRAY;
      case (index % 3)
        0: begin
          position = longint'($urandom_range(0, job.bags));
          job.error_beat = (64'(job.desc.offset_base) + position * job.width) >> 5;
        end
        1: begin
          position = job.first_position + longint'($urandom_range(0, job.indices.size() - 1));
          job.error_beat = (64'(job.desc.index_base) + position * job.width) >> 5;
        end
        default: begin
          position = job.first_position + longint'($urandom_range(0, job.indices.size() - 1));
          job.error_beat = (64'(job.desc.weight_base) + position * 4) >> 5;
        end
      endcase
      error_beats[job.error_beat] = 1'b1;
      submit(job);
    end
    run_phase("array_errors");
  endtask

  task automatic phase_abort();
    set_traffic(70, 70, 90, 10, 20, 200);
    for (int index = 0; index < 10; index++) begin
      job_c job;
      job = make_job($urandom_range(10, 80), $urandom_range(1, 40), 10, 1'($urandom_range(0, 1)),
                     1'($urandom_range(0, 1)), RANGE_ZERO, 3);
      case (index % 5)
        0: job.abort_delay = -2;
        1: job.abort_delay = 0;
        2: job.abort_delay = longint'($urandom_range(1, 30));
        3: job.abort_delay = longint'($urandom_range(30, 600));
        default: job.abort_delay = -1;
      endcase
      submit(job);
    end
    run_phase("abort");
  endtask

  task automatic phase_ports();
    set_traffic(90, 90, 100, 0, 5, 40);
    queued_rows_range = 2;
    queued_rows_hold = 1;
    for (int index = 0; index < 4; index++) begin
      submit(make_job(80, 6, 20, 1'($urandom_range(0, 1)), 1'b0, RANGE_ZERO, 0));
    end
    run_phase("ports_ties");
    queued_rows_range = 1000;
    queued_rows_hold = 13;
    for (int index = 0; index < 4; index++) begin
      submit(make_job(80, 20, 10, 1'($urandom_range(0, 1)), 1'b1, RANGE_ZERO, 0));
    end
    run_phase("ports_spread");
    queued_rows_range = 4;
    queued_rows_hold = 8;
  endtask

  task automatic phase_reset();
    int length;
    set_traffic(80, 80, 90, 10, 20, 150);
    for (int index = 0; index < 6; index++) begin
      submit(make_job($urandom_range(20, 60), $urandom_range(1, 30), 10, 1'($urandom_range(0, 1)),
                      1'($urandom_range(0, 1)), RANGE_ZERO, 2));
    end
    repeat ($urandom_range(50, 1500)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    length = $urandom_range(1, 5);
    repeat (length) begin
      @(posedge clk);
      if (array_read.arvalid || array_read.rready || port0.header_valid || port1.header_valid ||
          empty_bags.header_valid || port0.record_valid != 2'b00 || port1.record_valid != 2'b00 ||
          jobs.start_ready || events.stream_done != '0 || log.valid) begin
        $fatal(1, "streamer active in reset");
      end
    end
    foreach (phase_jobs[index]) phase_jobs[index].abandoned = 1'b1;
    start_queue.delete();
    $display("reset for %0d cycles with %0d jobs in flight", length + 1, phase_jobs.size());
    phase_jobs.delete();

    // a job is offered in the first cycle after reset
    submit(make_job($urandom_range(20, 60), $urandom_range(1, 30), 10, 1'b1, 1'b1, RANGE_ZERO, 2));
    rst_n <= 1'b1;
    #1;
    present_start();
    for (int index = 0; index < 4; index++) begin
      submit(make_job($urandom_range(5, 60), $urandom_range(1, 30), 10, 1'($urandom_range(0, 1)),
                      1'($urandom_range(0, 1)), RANGE_ZERO, 2));
    end
    run_phase("reset");
  endtask

  task automatic phase_throughput();
    job_c job;
    real rate;
    set_traffic(100, 100, 100, 0, 200, 264);
    job = make_job(400, 40, 0, 1'b1, 1'b1, RANGE_ZERO, 0);
    for (int bag = 0; bag < job.bags; bag++) job.offsets[bag+1] = job.offsets[bag] + 40;
    job.end_position = job.offsets[job.bags];
    job.indices = new[int'(job.end_position-job.first_position)](job.indices);
    job.weights = new[int'(job.end_position-job.first_position)](job.weights);
    foreach (job.indices[position]) job.indices[position] = random64() % 64'(job.desc.table_desc.rows);
    submit(job);
    run_phase("throughput");
    rate = real'(job.records) / real'(job.last_record_cycle - job.first_record_cycle + 1);
    $display("throughput: %0d records in %0d cycles, %0.3f a cycle", job.records,
             job.last_record_cycle - job.first_record_cycle + 1, rate);
    if (rate < 1.8) $fatal(1, "record rate %0.3f below 1.8 a cycle", rate);
  endtask

  function automatic pool_mode_e scatter_pool(int choice);
    case (choice % 3)
      0: return POOL_SUM;
      1: return POOL_WEIGHTED_SUM;
      default: return POOL_MEAN;
    endcase
  endfunction

  task automatic phase_scatter_modes();
    set_traffic(80, 70, 90, 10, 5, 100);
    for (int index = 0; index < 12; index++) begin
      submit(make_scatter_job($urandom_range(1, 60), $urandom_range(1, 40), 15, 1'(index / 3 % 2),
                              scatter_pool(index), RANGE_ZERO, 8, 30));
    end
    run_phase("scatter_modes");
  endtask

  // gather and scatter-add jobs back to back hand the ports from one path to the other
  task automatic phase_scatter_mixed();
    set_traffic(70, 70, 80, 20, 5, 120);
    for (int index = 0; index < 16; index++) begin
      if (index % 2 == 0) begin
        submit(make_scatter_job($urandom_range(1, 40), $urandom_range(1, 30), 15,
                                1'($urandom_range(0, 1)), scatter_pool($urandom_range(0, 2)),
                                RANGE_ZERO, 5, 20));
      end else begin
        submit(make_job($urandom_range(1, 40), $urandom_range(1, 30), 15, 1'($urandom_range(0, 1)),
                        1'($urandom_range(0, 1)), RANGE_ZERO, 5));
      end
    end
    run_phase("scatter_mixed");
  endtask

  task automatic phase_scatter_empty();
    set_traffic(60, 60, 60, 30, 5, 60);
    submit(make_scatter_job(0, 1, 0, 1'b1, POOL_MEAN, RANGE_ZERO, 0, 0));
    submit(make_scatter_job(70, 1, 100, 1'b0, POOL_SUM, RANGE_ZERO, 0, 0));
    submit(make_scatter_job(40, 3, 60, 1'b1, POOL_MEAN, RANGE_ZERO, 0, 50));
    submit(make_scatter_job(30, 4, 20, 1'b0, POOL_WEIGHTED_SUM, RANGE_ZERO, 100, 0));
    submit(make_scatter_job(60, 2, 40, 1'b0, POOL_MEAN, RANGE_ZERO, 50, 100));
    run_phase("scatter_empty");
  endtask

  task automatic phase_scatter_range();
    set_traffic(80, 70, 90, 10, 5, 80);
    for (int index = 0; index < 12; index++) begin
      job_c job;
      bit abort_rule;
      abort_rule = index % 2 == 0;
      job = make_scatter_job($urandom_range(4, 40), $urandom_range(1, 30), 10, 1'(index / 2 % 2),
                             scatter_pool(index / 4), abort_rule ? RANGE_ABORT : RANGE_ZERO,
                             abort_rule ? 1 : 25, 30);
      if (abort_rule && job.indices.size() != 0) begin
        int position;
        position = $urandom_range(0, job.indices.size() - 1);
        job.indices[position] = 64'(job.desc.table_desc.rows) + 64'($urandom_range(0, 5));
      end
      submit(job);
    end
    run_phase("scatter_range");
  endtask

  task automatic phase_scatter_abort();
    set_traffic(70, 70, 90, 10, 20, 200);
    for (int index = 0; index < 12; index++) begin
      job_c job;
      job = make_scatter_job($urandom_range(10, 80), $urandom_range(1, 40), 10,
                             1'($urandom_range(0, 1)), scatter_pool(index), RANGE_ZERO, 3, 20);
      case (index % 4)
        0: job.abort_delay = -2;
        1: job.abort_delay = longint'($urandom_range(0, 30));
        2: job.abort_delay = longint'($urandom_range(30, 600));
        default: job.abort_delay = longint'($urandom_range(100, 1500));
      endcase
      submit(job);
    end
    run_phase("scatter_abort");
  endtask

  task automatic phase_scatter_errors();
    set_traffic(80, 80, 90, 10, 5, 80);
    for (int index = 0; index < 6; index++) begin
      job_c job;
      longint unsigned position;
      int bag;
      job = make_scatter_job($urandom_range(4, 40), $urandom_range(4, 30), 0,
                             1'($urandom_range(0, 1)), scatter_pool(index), RANGE_ZERO, 0, 0);
      if (index < 3) begin
        job.error = ERROR_ARRAY;
        position = job.first_position + longint'($urandom_range(0, job.indices.size() - 1));
        job.error_beat = (64'(job.desc.index_base) + position * job.width) >> 5;
        error_beats[job.error_beat] = 1'b1;
      end else begin
        bag = $urandom_range(1, job.bags - 1);
        job.offsets[bag+1] = job.offsets[bag] - longint'($urandom_range(1, int'(job.offsets[bag])));
      end
      submit(job);
    end
    run_phase("scatter_errors");
  endtask

  // one port stalls while the other runs, and many bags use one port only
  task automatic phase_scatter_ports();
    set_traffic(100, 100, 100, 0, 5, 40);
    for (int round = 0; round < 2; round++) begin
      port_ready_percent[round] = 10;
      for (int index = 0; index < 4; index++) begin
        submit(make_scatter_job(60, 12, 10, 1'($urandom_range(0, 1)), scatter_pool(index),
                                RANGE_ZERO, 3, 70));
      end
      run_phase(round == 0 ? "scatter_port0_slow" : "scatter_port1_slow");
      port_ready_percent = '{100, 100};
    end
  endtask

  task automatic phase_scatter_reset();
    int length;
    set_traffic(80, 80, 90, 10, 20, 150);
    for (int index = 0; index < 4; index++) begin
      submit(make_scatter_job($urandom_range(20, 60), $urandom_range(1, 30), 10,
                              1'($urandom_range(0, 1)), scatter_pool(index), RANGE_ZERO, 2, 20));
    end
    repeat ($urandom_range(50, 1200)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    length = $urandom_range(1, 5);
    repeat (length) begin
      @(posedge clk);
      if (array_read.arvalid || port0.header_valid || port1.header_valid ||
          port0.record_valid != 2'b00 || port1.record_valid != 2'b00 || jobs.start_ready) begin
        $fatal(1, "streamer active in reset");
      end
    end
    foreach (phase_jobs[index]) phase_jobs[index].abandoned = 1'b1;
    start_queue.delete();
    phase_jobs.delete();
    submit(make_scatter_job($urandom_range(20, 60), $urandom_range(1, 30), 10, 1'b1, POOL_MEAN,
                            RANGE_ZERO, 2, 20));
    rst_n <= 1'b1;
    #1;
    present_start();
    run_phase("scatter_reset");
  endtask

  task automatic scatter_throughput(pool_mode_e pool, int pool_size, real bound);
    job_c job;
    real rate;
    set_traffic(100, 100, 100, 0, 200, 264);
    job = make_scatter_job(8000 / pool_size, pool_size, 0, 1'b1, pool, RANGE_ZERO, 0, 0);
    for (int bag = 0; bag < job.bags; bag++) job.offsets[bag+1] = job.offsets[bag] + longint'(pool_size);
    job.end_position = job.offsets[job.bags];
    job.indices = new[int'(job.end_position-job.first_position)](job.indices);
    job.weights = new[int'(job.end_position-job.first_position)](job.weights);
    foreach (job.indices[position]) job.indices[position] = random64() % 64'(job.desc.table_desc.rows);
    submit(job);
    run_phase("scatter_throughput");
    rate = real'(job.records) / real'(job.last_record_cycle - job.first_record_cycle + 1);
    $display("scatter throughput, pool %0d mode %0d: %0d records in %0d cycles, %0.3f a cycle",
             pool_size, pool, job.records, job.last_record_cycle - job.first_record_cycle + 1,
             rate);
    if (rate < bound) $fatal(1, "scatter record rate %0.3f below %0.2f a cycle", rate, bound);
  endtask

  // adagrad jobs: positions with an index, a bag number and an optional weight each
  function automatic job_c make_adagrad_job(int positions, int bags, bit wide, bit weighted,
                                            range_rule_e rule, int oor_percent,
                                            int bag_oor_percent, bit sorted);
    job_c job;
    longint unsigned rows;
    longint unsigned row;
    int repeat_left;
    job = make_job(0, 1, 0, wide, weighted, rule, 0);
    job.desc.adagrad = 1'b1;
    job.desc.pool = weighted ? POOL_WEIGHTED_SUM : POOL_SUM;
    job.desc.bags = 32'(bags);
    job.desc.positions = 32'(positions);
    job.bags = bags;
    job.positions = longint'(positions);
    job.first_position = 0;
    job.end_position = longint'(positions);
    rows = 64'(job.desc.table_desc.rows);
    job.indices = new[positions];
    job.weights = new[positions];
    job.bag_numbers = new[positions];
    row = random64() % rows;
    repeat_left = 0;
    foreach (job.indices[position]) begin
      longint unsigned value;
      // sorted runs of one to five positions, or rows drawn from a few so that runs recur
      if (sorted) begin
        if (repeat_left == 0) begin
          row = (row + longint'($urandom_range(1, 40))) % rows;
          repeat_left = $urandom_range(1, 5);
        end
        repeat_left--;
        value = row;
      end else begin
        value = (64'(job.number) * 64'h9E37 + longint'($urandom_range(0, 5))) % rows;
      end
      if ($urandom_range(0, 999) < oor_percent * 10) begin
        case ($urandom_range(0, 2))
          0: value = rows;
          1: value = rows + longint'($urandom_range(1, 1000));
          default: value = wide ? random64() | (64'd1 << 63) : rows + longint'($urandom_range(1, 9));
        endcase
      end
      if (!wide) value = value & 64'hFFFF_FFFF;
      job.indices[position] = value;
      job.weights[position] = $urandom();
      if (bags != 0 && $urandom_range(0, 999) >= bag_oor_percent * 10) begin
        job.bag_numbers[position] = longint'($urandom_range(0, bags - 1));
      end else begin
        case ($urandom_range(0, 2))
          0: job.bag_numbers[position] = longint'(bags);
          1: job.bag_numbers[position] = longint'(bags) + longint'($urandom_range(1, 1000));
          default:
          job.bag_numbers[position] = wide ? random64() | (64'd1 << 62) : 64'hFFFF_FFFF;
        endcase
      end
    end
    return job;
  endfunction

  task automatic store_adagrad_job(job_c job);
    foreach (job.indices[position]) begin
      write_value(64'(job.desc.index_base) + longint'(position) * job.width, job.indices[position],
                  job.width);
      write_value(64'(job.desc.offset_base) + longint'(position) * job.width,
                  job.bag_numbers[position], job.width);
      if (job.weighted()) begin
        write_value(64'(job.desc.weight_base) + longint'(position) * 4,
                    64'(job.weights[position]), 4);
      end
    end
  endtask

  // records per port from the specification: out-of-range indices removed, a run is the
  // remaining positions of one index in a row, and its last position carries last
  function automatic void adagrad_model(job_c job);
    adagrad_record_t kept[$];
    longint unsigned rows;
    rows = 64'(job.desc.table_desc.rows);
    for (int port = 0; port < 2; port++) job.adagrad_expected[port].delete();
    job.range_indices.delete();
    job.bag_positions.delete();
    for (longint unsigned position = 0; position < job.positions; position++) begin
      longint unsigned index;
      longint unsigned bag;
      adagrad_record_t entry;
      index = index_at(job, position);
      bag = read_value(64'(job.desc.offset_base) + position * job.width, job.width);
      if (index >= rows) begin
        if (job.desc.range_rule == RANGE_ABORT) begin
          job.error = ERROR_INDEX;
          job.error_index = index;
          job.error_on_bag = 1'b0;
          break;
        end
        job.range_indices.push_back(index);
        continue;
      end
      entry.drop = bag >= longint'(job.bags);
      if (entry.drop) begin
        if (job.desc.range_rule == RANGE_ABORT) begin
          job.error = ERROR_INDEX;
          job.error_index = position;
          job.error_on_bag = 1'b1;
          break;
        end
        job.bag_positions.push_back(position);
      end
      entry.position = position;
      entry.row = index;
      entry.weight = job.weighted() ? weight_at(job, position) : WEIGHT_ONE;
      entry.gradient = ADDR_WIDTH'(64'(job.desc.output_base) + bag * 64'(job.desc.output_stride));
      entry.last = 1'b1;
      if (kept.size() != 0) kept[$].last = kept[$].row != index;
      kept.push_back(entry);
    end
    foreach (kept[entry]) job.adagrad_expected[^kept[entry].row].push_back(kept[entry]);
  endfunction

  task automatic take_adagrad_header(job_c job, int port, bag_header_t value);
    if (port == 2) $fatal(1, "adagrad job %0d sent a bag to the output writer", job.number);
    if (!value.stream_end) $fatal(1, "adagrad job %0d sent a bag header", job.number);
    if (job.stream_ends[port] != 0) $fatal(1, "job %0d ended twice on port %0d", job.number, port);
    job.stream_ends[port]++;
    seen_stream_ends++;
    port_open[port].push_back('{job: 16'(job.number), bag: STREAM_END_BAG});
  endtask

  task automatic take_adagrad_record(job_c job, int port, index_record_t value);
    adagrad_record_t entry;
    // the end-of-stream header may come ahead of the last records, never the terminate record
    if (value.terminate) begin
      if (!value.last || port_open[port].size() == 0 || port_open[port][0].bag != STREAM_END_BAG)
      begin
        $fatal(1, "job %0d port %0d terminate record without its stream end", job.number, port);
      end
      if (!job.stopped() && job.record_seen[port] != job.adagrad_expected[port].size()) begin
        $fatal(1, "job %0d ended port %0d after %0d of %0d records", job.number, port,
               job.record_seen[port], job.adagrad_expected[port].size());
      end
      job.terminates[port]++;
      seen_terminate++;
      void'(port_open[port].pop_front());
      return;
    end
    if (value.out_of_range) begin
      $fatal(1, "job %0d port %0d record out of range", job.number, port);
    end
    if (job.terminates[port] != 0 || job.port_cut[port]) begin
      $fatal(1, "job %0d port %0d record after its stream end or cut", job.number, port);
    end
    if (job.record_seen[port] >= job.adagrad_expected[port].size()) begin
      $fatal(1, "job %0d port %0d record %h beyond its %0d records", job.number, port, value.row,
             job.adagrad_expected[port].size());
    end
    entry = job.adagrad_expected[port][job.record_seen[port]];
    if (value.row != ROW_COUNT_WIDTH'(entry.row) || value.weight != entry.weight ||
        value.drop != entry.drop || (!entry.drop && value.gradient != entry.gradient)) begin
      $fatal(1, "job %0d port %0d position %0d: row %h weight %h drop %0d gradient %h, expected %h %h %0d %h",
             job.number, port, entry.position, value.row, value.weight, value.drop, value.gradient,
             entry.row, entry.weight, entry.drop, entry.gradient);
    end
    // a stop may end a run early, and then nothing more of the job comes on that port
    if (value.last != entry.last) begin
      if (!value.last || !job.stopped()) begin
        $fatal(1, "job %0d port %0d position %0d last %0d, expected %0d", job.number, port,
               entry.position, value.last, entry.last);
      end
      job.port_cut[port] = 1'b1;
      seen_cuts++;
    end
    if (value.drop) seen_drops++;
    if (value.last) seen_runs++;
    job.record_seen[port]++;
    seen_adagrad_records++;
    job.records++;
    if (job.first_record_cycle < 0) job.first_record_cycle = cycle;
    job.last_record_cycle = cycle;
  endtask

  task automatic check_adagrad_job(job_c job);
    bit index_error;
    if (job.stream_done_count != 1) begin
      $fatal(1, "job %0d stream done %0d times", job.number, job.stream_done_count);
    end
    if (job.bags_sent_events != 0) $fatal(1, "adagrad job %0d counted bags sent", job.number);
    index_error = job.error == ERROR_INDEX && !job.aborted;
    for (int port = 0; port < 2; port++) begin
      if (job.stream_ends[port] != 1 || job.terminates[port] != 1) begin
        $fatal(1, "job %0d port %0d stream end %0d times, terminate %0d times", job.number, port,
               job.stream_ends[port], job.terminates[port]);
      end
      if ((!job.stopped() || index_error) &&
          (job.record_seen[port] != job.adagrad_expected[port].size() || job.port_cut[port])) begin
        $fatal(1, "job %0d port %0d took %0d of %0d records", job.number, port,
               job.record_seen[port], job.adagrad_expected[port].size());
      end
    end
    if (index_error) begin
      if (job.index_error_events != 1 || job.rows_flagged_events != 0 ||
          job.range_logs.size() + job.bag_logs.size() != 1 ||
          (job.error_on_bag ? job.bag_logs[0] : job.range_logs[0]) != job.error_index) begin
        $fatal(1, "job %0d index error reported %0d times, %0d and %0d logs", job.number,
               job.index_error_events, job.range_logs.size(), job.bag_logs.size());
      end
    end else begin
      if (job.index_error_events != 0) $fatal(1, "job %0d unexpected index error", job.number);
      if (job.stopped() ? !is_prefix(job.range_logs, job.range_indices) ||
          !is_prefix(job.bag_logs, job.bag_positions) :
          !same_list(job.range_logs, job.range_indices) ||
          !same_list(job.bag_logs, job.bag_positions)) begin
        $fatal(1, "job %0d range logs %0d and %0d, expected %0d and %0d", job.number,
               job.range_logs.size(), job.bag_logs.size(), job.range_indices.size(),
               job.bag_positions.size());
      end
      if (job.rows_flagged_events != job.range_logs.size() + job.bag_logs.size()) begin
        $fatal(1, "job %0d rows_flagged %0d, range logs %0d", job.number, job.rows_flagged_events,
               job.range_logs.size() + job.bag_logs.size());
      end
    end
    seen_flagged += job.range_logs.size() + job.bag_logs.size();
    if (job.offset_error_events != 0 || job.offset_logs.size() != 0) begin
      $fatal(1, "adagrad job %0d reported an offset error", job.number);
    end
    if (job.error == ERROR_ARRAY) begin
      if (!job.array_error_sent) $fatal(1, "job %0d never read its error beat", job.number);
      if (job.array_error_events != 1 || job.array_logs.size() != 1 ||
          job.array_logs[0] != job.array_error_address) begin
        $fatal(1, "job %0d array error reported %0d times", job.number, job.array_error_events);
      end
    end else if (job.array_error_events != 0 || job.array_logs.size() != 0) begin
      $fatal(1, "job %0d unexpected array error", job.number);
    end
  endtask

  task automatic phase_adagrad_runs();
    set_traffic(80, 70, 90, 10, 5, 120);
    for (int index = 0; index < 12; index++) begin
      submit(make_adagrad_job($urandom_range(1, 300), $urandom_range(1, 50), 1'(index % 2),
                              1'(index / 2 % 2), RANGE_ZERO, index < 6 ? 0 : 10,
                              index < 6 ? 0 : 10, index % 3 != 2));
    end
    run_phase("adagrad_runs");
  endtask

  // runs at the ends of the arrays, one position, one row throughout, and no bags at all
  task automatic phase_adagrad_edges();
    job_c job;
    set_traffic(60, 60, 70, 30, 5, 60);
    submit(make_adagrad_job(1, 1, 1'b0, 1'b0, RANGE_ZERO, 0, 0, 1'b1));
    submit(make_adagrad_job(2, 3, 1'b1, 1'b1, RANGE_ZERO, 0, 0, 1'b1));
    job = make_adagrad_job(150, 4, 1'b1, 1'b0, RANGE_ZERO, 0, 0, 1'b1);
    foreach (job.indices[position]) job.indices[position] = job.indices[0];
    submit(job);
    job = make_adagrad_job(97, 4, 1'b0, 1'b1, RANGE_ZERO, 0, 0, 1'b1);
    foreach (job.indices[position]) job.indices[position] = job.indices[position/2];
    submit(job);
    submit(make_adagrad_job(60, 0, 1'b0, 1'b0, RANGE_ZERO, 5, 0, 1'b1));
    submit(make_adagrad_job(0, 5, 1'b1, 1'b1, RANGE_ZERO, 0, 0, 1'b1));
    // the last positions removed, so the look-ahead ends on an earlier run
    job = make_adagrad_job(40, 8, 1'b1, 1'b1, RANGE_ZERO, 0, 0, 1'b1);
    for (int position = 37; position < 40; position++) begin
      job.indices[position] = 64'(job.desc.table_desc.rows) + 64'(position);
    end
    submit(job);
    // out-of-range indices inside runs join the two halves into one run
    job = make_adagrad_job(50, 8, 1'b0, 1'b0, RANGE_ZERO, 0, 5, 1'b1);
    for (int position = 1; position < 48; position += 3) begin
      job.indices[position] = 64'(job.desc.table_desc.rows) & 64'hFFFF_FFFF;
      job.indices[position+1] = job.indices[position-1];
    end
    submit(job);
    run_phase("adagrad_edges");
  endtask

  task automatic phase_adagrad_range_abort();
    set_traffic(80, 70, 90, 10, 5, 80);
    for (int index = 0; index < 8; index++) begin
      job_c job;
      int position;
      job = make_adagrad_job($urandom_range(4, 200), $urandom_range(1, 30), 1'(index / 2 % 2),
                             1'(index % 3 == 0), RANGE_ABORT, 0, 0, index % 4 != 3);
      position = $urandom_range(0, int'(job.positions) - 1);
      if (index % 2 == 0) job.indices[position] = 64'(job.desc.table_desc.rows) + 64'(index);
      else job.bag_numbers[position] = longint'(job.bags) + longint'(index);
      submit(job);
    end
    // under the abort rule every position of a job without bags aborts it
    submit(make_adagrad_job(30, 0, 1'b1, 1'b0, RANGE_ABORT, 0, 0, 1'b1));
    run_phase("adagrad_range_abort");
  endtask

  task automatic phase_adagrad_errors();
    set_traffic(80, 80, 90, 10, 5, 80);
    for (int index = 0; index < 6; index++) begin
      job_c job;
      longint unsigned position;
      job = make_adagrad_job($urandom_range(20, 200), $urandom_range(1, 30), 1'($urandom_range(0, 1)),
                             index % 3 == 2, RANGE_ZERO, 3, 3, 1'b1);
      job.error = ERROR_ARRAY;
      position = longint'($urandom_range(0, int'(job.positions) - 1));
      case (index % 3)
        0: job.error_beat = (64'(job.desc.offset_base) + position * job.width) >> 5;
        1: job.error_beat = (64'(job.desc.index_base) + position * job.width) >> 5;
        default: job.error_beat = (64'(job.desc.weight_base) + position * 4) >> 5;
      endcase
      error_beats[job.error_beat] = 1'b1;
      submit(job);
    end
    run_phase("adagrad_errors");
  endtask

  task automatic phase_adagrad_abort();
    set_traffic(70, 70, 90, 10, 20, 200);
    for (int index = 0; index < 8; index++) begin
      job_c job;
      job = make_adagrad_job($urandom_range(50, 400), $urandom_range(1, 40), 1'($urandom_range(0, 1)),
                             1'($urandom_range(0, 1)), RANGE_ZERO, 3, 3, 1'(index % 2));
      case (index % 4)
        0: job.abort_delay = -2;
        1: job.abort_delay = longint'($urandom_range(0, 30));
        2: job.abort_delay = longint'($urandom_range(30, 300));
        default: job.abort_delay = longint'($urandom_range(300, 900));
      endcase
      submit(job);
    end
    run_phase("adagrad_abort");
  endtask

  // adagrad jobs between gather and scatter-add jobs, and one port slow
  task automatic phase_adagrad_mixed();
    set_traffic(70, 70, 80, 20, 5, 120);
    for (int index = 0; index < 12; index++) begin
      case (index % 3)
        0: submit(make_adagrad_job($urandom_range(1, 200), $urandom_range(1, 20), 1'($urandom_range(0, 1)),
                                   1'($urandom_range(0, 1)), RANGE_ZERO, 5, 5, 1'($urandom_range(0, 1))));
        1: submit(make_scatter_job($urandom_range(1, 40), $urandom_range(1, 30), 15,
                                   1'($urandom_range(0, 1)), scatter_pool($urandom_range(0, 2)),
                                   RANGE_ZERO, 5, 20));
        default: submit(make_job($urandom_range(1, 40), $urandom_range(1, 30), 15,
                                 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)), RANGE_ZERO, 5));
      endcase
    end
    run_phase("adagrad_mixed");
    set_traffic(100, 100, 100, 0, 5, 40);
    for (int round = 0; round < 2; round++) begin
      port_ready_percent[round] = 10;
      for (int index = 0; index < 3; index++) begin
        submit(make_adagrad_job(300, 20, 1'($urandom_range(0, 1)), 1'b1, RANGE_ZERO, 2, 2,
                                1'(index != 2)));
      end
      run_phase(round == 0 ? "adagrad_port0_slow" : "adagrad_port1_slow");
      port_ready_percent = '{100, 100};
    end
  endtask

  task automatic phase_adagrad_reset();
    int length;
    set_traffic(80, 80, 90, 10, 20, 150);
    for (int index = 0; index < 3; index++) begin
      submit(make_adagrad_job($urandom_range(100, 400), $urandom_range(1, 30),
                              1'($urandom_range(0, 1)), 1'(index % 2), RANGE_ZERO, 2, 2, 1'b1));
    end
    repeat ($urandom_range(50, 1200)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    length = $urandom_range(1, 5);
    repeat (length) begin
      @(posedge clk);
      if (array_read.arvalid || port0.header_valid || port1.header_valid ||
          port0.record_valid != 2'b00 || port1.record_valid != 2'b00 || jobs.start_ready) begin
        $fatal(1, "streamer active in reset");
      end
    end
    foreach (phase_jobs[index]) phase_jobs[index].abandoned = 1'b1;
    start_queue.delete();
    phase_jobs.delete();
    // an adagrad job is offered in the first cycle after reset
    submit(make_adagrad_job($urandom_range(20, 200), $urandom_range(1, 30), 1'b1, 1'b1,
                            RANGE_ZERO, 2, 2, 1'b0));
    rst_n <= 1'b1;
    #1;
    present_start();
    run_phase("adagrad_reset");
  endtask

  task automatic adagrad_throughput(bit wide, bit weighted, real bound);
    job_c job;
    real rate;
    set_traffic(100, 100, 100, 0, 200, 264);
    job = make_adagrad_job(6000, 64, wide, weighted, RANGE_ZERO, 0, 0, 1'b1);
    submit(job);
    run_phase("adagrad_throughput");
    rate = real'(job.records) / real'(job.last_record_cycle - job.first_record_cycle + 1);
    $display("adagrad throughput, wide %0d weighted %0d: %0d records in %0d cycles, %0.3f a cycle",
             wide, weighted, job.records, job.last_record_cycle - job.first_record_cycle + 1, rate);
    if (rate < bound) $fatal(1, "adagrad record rate %0.3f below %0.2f a cycle", rate, bound);
  endtask

  // watchdog and sequence
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    phase_mixed();
    phase_empty();
    phase_range_zero();
    phase_range_abort();
    phase_offsets();
    phase_array_errors();
    phase_abort();
    phase_ports();
    phase_reset();
    phase_throughput();

    phase_scatter_modes();
    phase_scatter_mixed();
    phase_scatter_empty();
    phase_scatter_range();
    phase_scatter_abort();
    phase_scatter_errors();
    phase_scatter_ports();
    phase_scatter_reset();
    scatter_throughput(POOL_WEIGHTED_SUM, 40, 1.8);
    scatter_throughput(POOL_MEAN, 2, 1.6);

    phase_adagrad_runs();
    phase_adagrad_edges();
    phase_adagrad_range_abort();
    phase_adagrad_errors();
    phase_adagrad_abort();
    phase_adagrad_mixed();
    phase_adagrad_reset();
    adagrad_throughput(1'b1, 1'b1, 1.5);
    adagrad_throughput(1'b0, 1'b0, 1.8);

    $display("bags on ports %0d and %0d, %0d empty to the writer (%0d on tied queued rows)",
             seen_port[0], seen_port[1], seen_empty, seen_ties);
    $display("%0d record pairs, %0d flagged records, %0d terminate records", seen_pairs,
             seen_flagged, seen_terminate);
    $display("%0d scatter-add records, %0d stream ends, %0d bags cut by a stop",
             seen_scatter_records, seen_stream_ends, seen_cuts);
    $display("%0d adagrad records, %0d runs, %0d dropped positions", seen_adagrad_records,
             seen_runs, seen_drops);
    $display("PASS");
    $finish;
  end

endmodule
