module tb_row_cache #(
    parameter int unsigned WAYS = 8,
    parameter int unsigned SETS = 256,
    parameter int unsigned TAG_BANKS = 4,
    parameter int unsigned FILL_DEPTH = 2,
    parameter int unsigned LOOKUPS = 20000
);

  import mk_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned SET_WIDTH = $clog2(SETS);
  localparam int unsigned BANK_WIDTH = $clog2(TAG_BANKS);
  localparam int unsigned TAG_WIDTH = LINE_ADDR_WIDTH - SET_WIDTH;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STALL_LIMIT = 5000;

  typedef logic [ROW_DATA_WIDTH-1:0] line_data_t;

  typedef enum logic [1:0] {
    LINE_INVALID,
    LINE_PENDING,
    LINE_VALID
  } line_state_e;

  typedef struct {
    line_address_t line;
    cache_context_t lookup_context;
    longint unsigned accepted;
    int unsigned version;
    bit fresh;
  } lookup_t;

  typedef struct {
    longint unsigned due;
    line_address_t line;
    int unsigned version;
    logic hit;
    logic reserved;
    cache_way_t way;
    cache_context_t lookup_context;
    line_data_t data;
    bit fresh;
  } expected_t;

  typedef struct {
    line_address_t line;
    cache_way_t way;
    logic error;
    line_data_t data;
    longint unsigned ready_time;
  } fill_t;

  logic clk;
  logic rst_n;
  logic clock_gating;
  logic busy;

  mk_cache_control_if control ();
  mk_cache_if port0 ();
  mk_cache_if port1 ();

  mk_row_cache #(
      .WAYS(WAYS),
      .SETS(SETS),
      .TAG_BANKS(TAG_BANKS),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .clock_gating(clock_gating),
      .control(control),
      .port0(port0),
      .port1(port1),
      .busy(busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ports as arrays
  logic [PORTS-1:0] lookup_valid;
  line_address_t lookup_line[PORTS];
  cache_context_t lookup_context[PORTS];
  logic [PORTS-1:0] fill_valid;
  fill_t fill_driven[PORTS];

  logic [PORTS-1:0] lookup_ready;
  logic [PORTS-1:0] fill_ready;
  logic [PORTS-1:0] result_valid;
  logic [PORTS-1:0] result_hit;
  logic [PORTS-1:0] result_reserved;
  cache_way_t result_way[PORTS];
  cache_context_t result_context[PORTS];
  line_data_t result_data[PORTS];

  assign port0.lookup_valid = lookup_valid[0];
  assign port0.lookup_line = lookup_line[0];
  assign port0.lookup_context = lookup_context[0];
  assign port0.fill_valid = fill_valid[0];
  assign port0.fill_line = fill_driven[0].line;
  assign port0.fill_way = fill_driven[0].way;
  assign port0.fill_error = fill_driven[0].error;
  assign port0.fill_data = fill_driven[0].data;
  assign port1.lookup_valid = lookup_valid[1];
  assign port1.lookup_line = lookup_line[1];
  assign port1.lookup_context = lookup_context[1];
  assign port1.fill_valid = fill_valid[1];
  assign port1.fill_line = fill_driven[1].line;
  assign port1.fill_way = fill_driven[1].way;
  assign port1.fill_error = fill_driven[1].error;
  assign port1.fill_data = fill_driven[1].data;

  assign lookup_ready = {port1.lookup_ready, port0.lookup_ready};
  assign fill_ready = {port1.fill_ready, port0.fill_ready};
  assign result_valid = {port1.result_valid, port0.result_valid};
  assign result_hit = {port1.result_hit, port0.result_hit};
  assign result_reserved = {port1.result_reserved, port0.result_reserved};
  assign result_way[0] = port0.result_way;
  assign result_way[1] = port1.result_way;
  assign result_context[0] = port0.result_context;
  assign result_context[1] = port1.result_context;
  assign result_data[0] = port0.result_data;
  assign result_data[1] = port1.result_data;

  // random numbers
  longint unsigned random_state;
  longint unsigned salt;

  function automatic longint unsigned mix(longint unsigned value);
    value = value ^ (value >> 30);
    value = value * 64'hbf58476d1ce4e5b9;
    value = value ^ (value >> 27);
    value = value * 64'h94d049bb133111eb;
    return value ^ (value >> 31);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    random_state = random_state + 64'h9e3779b97f4a7c15;
    return int'(mix(random_state) % 64'(limit));
  endfunction

  function automatic logic [63:0] random_long();
    random_state = random_state + 64'h9e3779b97f4a7c15;
    return mix(random_state);
  endfunction

  // memory: every line's contents change with the version, which moves only with an invalidate
  int unsigned version;

  function automatic line_data_t memory_line(line_address_t line, int unsigned line_version);
    line_data_t data;
    for (int word = 0; word < 8; word++) begin
      data[64*word+:64] = mix(64'(line) ^ (64'(line_version) << 48) ^ (64'(word) << 56) ^ salt);
    end
    return data;
  endfunction

  // stimulus settings of the current phase
  int unsigned lookup_percent;
  int unsigned set_choices;
  int unsigned set_stride;
  int unsigned tag_choices;
  int unsigned fill_delay_max;
  int unsigned fill_percent;
  int unsigned error_percent;
  int unsigned invalidate_period;
  int unsigned way_change_period;
  bit same_set;
  bit running;
  bit directed;

  int unsigned set_base;

  function automatic line_address_t pick_line(int unsigned port);
    logic [SET_WIDTH-1:0] set;
    logic [TAG_WIDTH-1:0] tag;
    int unsigned tag_index;
    set = SET_WIDTH'(set_base + set_stride * random_below(set_choices));
    if (same_set) set = SET_WIDTH'(set_base + set_stride * (port % set_choices));
    tag_index = random_below(tag_choices);
    tag = TAG_WIDTH'(mix(64'(tag_index) ^ 64'(set) << 20 ^ salt) >> 3);
    return {tag, set};
  endfunction

  // reference model of the rules
  line_state_e model_state[SETS][WAYS];
  bit model_cancelled[SETS][WAYS];
  line_address_t model_line[SETS][WAYS];
  line_data_t model_data[SETS][WAYS];
  logic [WAYS-2:0] model_plru[SETS];
  logic [WAYS-1:0] model_enabled;
  logic [WAYS-1:0] model_retiring;
  bit model_changing;

  lookup_t in_flight[PORTS][$];
  expected_t expected[PORTS][$];
  fill_t queued[PORTS][$];
  fill_t outstanding[PORTS][$];

  longint unsigned cycle;
  longint unsigned last_invalidate;
  logic [PORTS-1:0] accepted_before;
  logic [SET_WIDTH-1:0] accepted_set_before[PORTS];
  bit change_busy_before;
  int unsigned conflict_winner;

  typedef struct {
    longint unsigned cycle;
    logic hit;
    logic reserved;
    cache_way_t way;
  } seen_t;

  seen_t last_result[PORTS];
  longint unsigned last_accept[PORTS];

  // counts
  int unsigned lookups;
  int unsigned hits;
  int unsigned reservations;
  int unsigned pending_misses;
  int unsigned full_misses;
  int unsigned fills_written;
  int unsigned fills_cancelled;
  int unsigned fills_failed;
  int unsigned fill_waits;
  int unsigned set_stalls;
  int unsigned bank_conflicts;
  int unsigned invalidates;
  int unsigned way_changes;
  int unsigned fresh_hits;
  int unsigned evictions;

  function automatic int unsigned tree_victim(logic [WAYS-2:0] bits, logic [WAYS-1:0] eligible);
    int unsigned low = 0;
    int unsigned high = WAYS;
    int unsigned node = 0;
    while (high - low > 1) begin
      int unsigned middle;
      bit lower;
      bit upper;
      middle = (low + high) / 2;
      lower  = 1'b0;
      upper  = 1'b0;
      for (int unsigned way = low; way < middle; way++) lower |= eligible[way];
      for (int unsigned way = middle; way < high; way++) upper |= eligible[way];
      if (bits[node] ? upper : !lower) begin
        low  = middle;
        node = 2 * node + 2;
      end else begin
        high = middle;
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic logic [WAYS-2:0] tree_touch(logic [WAYS-2:0] bits, int unsigned way);
    int unsigned low = 0;
    int unsigned high = WAYS;
    int unsigned node = 0;
    while (high - low > 1) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (way >= middle) begin
        bits[node] = 1'b0;
        low = middle;
        node = 2 * node + 2;
      end else begin
        bits[node] = 1'b1;
        high = middle;
        node = 2 * node + 1;
      end
    end
    return bits;
  endfunction

  task automatic model_reset();
    for (int set = 0; set < SETS; set++) begin
      model_plru[set] = '0;
      for (int way = 0; way < WAYS; way++) begin
        model_state[set][way] = LINE_INVALID;
        model_cancelled[set][way] = 1'b0;
      end
    end
    model_enabled  = '1;
    model_retiring = '0;
    model_changing = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      in_flight[port].delete();
      expected[port].delete();
      queued[port].delete();
      outstanding[port].delete();
    end
  endtask

  // a lookup reaches the compare two cycles after it is taken
  task automatic model_compare(int unsigned port, lookup_t lookup, logic [WAYS-1:0] way_enable,
                               bit invalidate);
    expected_t result;
    int unsigned set;
    int hit_way;
    bit pending;
    set = int'(lookup.line[SET_WIDTH-1:0]);
    hit_way = -1;
    pending = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (model_line[set][way] == lookup.line) begin
        if (model_state[set][way] == LINE_VALID) begin
          if (hit_way >= 0) $fatal(1, "model holds line %h twice", lookup.line);
          hit_way = way;
        end
        if (model_state[set][way] == LINE_PENDING) pending = 1'b1;
      end
    end
    result = '{
        due: lookup.accepted + 4,
        line: lookup.line,
        version: lookup.version,
        hit: 1'b0,
        reserved: 1'b0,
        way: '0,
        lookup_context: lookup.lookup_context,
        data: '0,
        fresh: lookup.fresh
    };
    if (hit_way >= 0) begin
      result.hit = 1'b1;
      result.way = cache_way_t'(hit_way);
      result.data = model_data[set][hit_way];
      model_plru[set] = tree_touch(model_plru[set], hit_way);
    end else if (pending) begin
      pending_misses++;
    end else begin
      logic [WAYS-1:0] eligible;
      logic [WAYS-1:0] empty;
      int victim;
      for (int way = 0; way < WAYS; way++) begin
        eligible[way] = model_enabled[way] && way_enable[way] && !model_retiring[way] &&
            model_state[set][way] != LINE_PENDING;
        empty[way] = model_state[set][way] == LINE_INVALID;
      end
      victim = -1;
      for (int way = WAYS - 1; way >= 0; way--) if (eligible[way] && empty[way]) victim = way;
      if (victim < 0 && eligible != '0) begin
        victim = int'(tree_victim(model_plru[set], eligible));
        evictions++;
      end
      if (victim >= 0) begin
        result.reserved = 1'b1;
        result.way = cache_way_t'(victim);
        model_state[set][victim] = LINE_PENDING;
        model_line[set][victim] = lookup.line;
        model_cancelled[set][victim] = invalidate;
        model_plru[set] = tree_touch(model_plru[set], victim);
      end else begin
        full_misses++;
      end
    end
    expected[port].push_back(result);
  endtask

  task automatic model_fill(fill_t fill, bit invalidate);
    int unsigned set;
    set = int'(fill.line[SET_WIDTH-1:0]);
    if (model_state[set][fill.way] != LINE_PENDING || model_line[set][fill.way] != fill.line) begin
      $fatal(1, "fill of %h into way %0d, which does not hold it pending", fill.line, fill.way);
    end
    if (fill.error) fills_failed++;
    else if (model_cancelled[set][fill.way] || invalidate) fills_cancelled++;
    else fills_written++;
    model_state[set][fill.way] = !fill.error && !model_cancelled[set][fill.way] && !invalidate ?
        LINE_VALID : LINE_INVALID;
    model_data[set][fill.way] = fill.data;
    model_cancelled[set][fill.way] = 1'b0;
  endtask

  task automatic model_invalidate();
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (model_state[set][way] == LINE_VALID) model_state[set][way] = LINE_INVALID;
        if (model_state[set][way] == LINE_PENDING) model_cancelled[set][way] = 1'b1;
      end
    end
  endtask

  task automatic model_finish_change();
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (model_retiring[way]) begin
          if (model_state[set][way] == LINE_PENDING) begin
            $fatal(1, "way %0d turned off with set %0d pending", way, set);
          end
          model_state[set][way] = LINE_INVALID;
        end
      end
    end
    model_enabled  = model_enabled & ~model_retiring;
    model_retiring = '0;
    model_changing = 1'b0;
  endtask

  task automatic check_result(int unsigned port);
    expected_t result;
    if (expected[port].size() == 0 || expected[port][0].due != cycle) begin
      $fatal(1, "port %0d: result with no lookup due", port);
    end
    result = expected[port].pop_front();
    last_result[port] = '{
        cycle: cycle,
        hit: result_hit[port],
        reserved: result_reserved[port],
        way: result_way[port]
    };
    if (result_context[port] != result.lookup_context || result_hit[port] != result.hit ||
        result_reserved[port] != (result.reserved && !result.hit)) begin
      $fatal(1, "port %0d cycle %0d: context %h hit %0d reserved %0d, expected %h %0d %0d", port,
             cycle, result_context[port], result_hit[port], result_reserved[port],
             result.lookup_context, result.hit, result.reserved);
    end
    if ((result.hit || result.reserved) && result_way[port] != result.way) begin
      $fatal(1, "port %0d cycle %0d: way %0d, expected %0d", port, cycle, result_way[port],
             result.way);
    end
    if (result.hit) begin
      hits++;
      if (result_data[port] != result.data) $fatal(1, "port %0d cycle %0d: hit data", port, cycle);

      // independent of the model: no data from before the last invalidate
      if (result.fresh && result.version == version) begin
        fresh_hits++;
        if (result_data[port] != memory_line(result.line, version)) begin
          $fatal(1, "port %0d cycle %0d: hit on %h returned data from before an invalidate", port,
                 cycle, result.line);
        end
      end
    end
    if (result.reserved && !result.hit) begin
      fill_t fill;
      reservations++;
      fill.line = result.line;
      fill.way = result.way;
      fill.error = random_below(100) < error_percent;
      fill.data = fill.error ? line_data_t'({8{random_long()}}) : memory_line(result.line, version);
      fill.ready_time = cycle + 1 + 64'(random_below(fill_delay_max + 1));
      outstanding[port].push_back(fill);
    end
  endtask

  // the model follows the interface each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      accepted_before = '0;
      change_busy_before = 1'b0;
      conflict_winner = 1;
    end else begin
      logic [WAYS-1:0] way_enable;
      bit invalidate;
      way_enable = control.way_enable[WAYS-1:0];
      invalidate = control.invalidate;

      // compares of lookups taken two cycles ago, before the fills and the invalidate of this cycle
      for (int port = 0; port < PORTS; port++) begin
        if (in_flight[port].size() != 0 && in_flight[port][0].accepted + 2 == cycle) begin
          model_compare(port, in_flight[port].pop_front(), way_enable, invalidate);
        end
      end

      // fills written this cycle, their time taken from the cache
      for (int port = 0; port < PORTS; port++) begin
        if (u_cache.fill_head_valid[port] && !u_cache.fill_fire[port]) fill_waits++;
        if (u_cache.fill_fire[port]) begin
          if (queued[port].size() == 0) $fatal(1, "port %0d: fill written with none queued", port);
          model_fill(queued[port].pop_front(), invalidate);
        end
      end

      if (invalidate) begin
        model_invalidate();
        invalidates++;
      end

      // way mask: new ways at once, retiring ways when the change ends
      if (change_busy_before && !control.way_change_busy && model_changing) begin
        model_finish_change();
        way_changes++;
      end
      if (!model_changing) begin
        model_enabled = model_enabled | way_enable;
        if ((model_enabled & ~way_enable) != '0) begin
          model_retiring = model_enabled & ~way_enable;
          model_changing = 1'b1;
        end
      end
      change_busy_before = control.way_change_busy;

      // lookups refused only for a set in the tag read, a lost bank conflict or a way change
      begin
        logic [PORTS-1:0] stalled;
        bit conflict;
        for (int port = 0; port < PORTS; port++) begin
          stalled[port] = 1'b0;
          for (int lane = 0; lane < PORTS; lane++) begin
            if (accepted_before[lane] &&
                accepted_set_before[lane] == lookup_line[port][SET_WIDTH-1:0]) begin
              stalled[port] = 1'b1;
            end
          end

          // a fill that waited on a hit read last cycle holds its bank, taken from the cache
          for (int lane = 0; lane < PORTS; lane++) begin
            if (u_cache.fill_hold[lane] &&
                u_cache.fill_hold_bank[lane] == lookup_line[port][BANK_WIDTH-1:0]) begin
              stalled[port] = 1'b1;
            end
          end
          if (lookup_valid[port] && stalled[port]) set_stalls++;
          if (lookup_valid[port] && stalled[port] && lookup_ready[port]) begin
            $fatal(1, "port %0d: lookup of %h taken behind one of its set", port,
                   lookup_line[port]);
          end
        end
        conflict = lookup_valid == '1 && stalled == '0 &&
            lookup_line[0][BANK_WIDTH-1:0] == lookup_line[1][BANK_WIDTH-1:0];
        if (model_changing && lookup_ready == '0) begin
          // the bank pipelines drain before a way is turned off
        end else if (conflict) begin
          bank_conflicts++;
          if (lookup_ready != 2'b01 && lookup_ready != 2'b10) begin
            $fatal(1, "bank conflict at cycle %0d answered %b", cycle, lookup_ready);
          end
          if (lookup_ready[conflict_winner]) begin
            $fatal(1, "port %0d won two bank conflicts in a row", conflict_winner);
          end
          conflict_winner = lookup_ready[0] ? 0 : 1;
        end else begin
          for (int port = 0; port < PORTS; port++) begin
            if (lookup_valid[port] && !stalled[port] && !lookup_ready[port]) begin
              $fatal(1, "port %0d: lookup of %h refused at cycle %0d", port, lookup_line[port],
                     cycle);
            end
          end
        end
      end

      // lookups and fills taken this cycle
      for (int port = 0; port < PORTS; port++) begin
        accepted_before[port] = lookup_valid[port] && lookup_ready[port];
        accepted_set_before[port] = lookup_line[port][SET_WIDTH-1:0];
        if (lookup_valid[port] && lookup_ready[port]) begin
          in_flight[port].push_back('{line: lookup_line[port],
                                    lookup_context: lookup_context[port], accepted: cycle,
                                    version: version, fresh: cycle > last_invalidate});
          lookups++;
          last_accept[port] = cycle;
        end
        if (fill_valid[port] && fill_ready[port]) queued[port].push_back(fill_driven[port]);
      end

      // results
      for (int port = 0; port < PORTS; port++) begin
        if (result_valid[port]) check_result(port);
        else if (expected[port].size() != 0 && expected[port][0].due == cycle) begin
          $fatal(1, "port %0d: no result at cycle %0d", port, cycle);
        end
      end
      if (invalidate) last_invalidate = cycle;
    end
  end

  // ports: lookups held until taken, fills from memory after a random delay, in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= '0;
      fill_valid   <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (directed) begin
          // the sequence drives the lookups
        end else if (!lookup_valid[port] || lookup_ready[port]) begin
          if (running && random_below(100) < lookup_percent) begin
            lookup_valid[port] <= 1'b1;
            lookup_line[port] <= pick_line(port);
            lookup_context[port] <= cache_context_t'(random_long());
          end else begin
            lookup_valid[port] <= 1'b0;
          end
        end
        if (!fill_valid[port] || fill_ready[port]) begin
          int unsigned candidates[$];
          candidates.delete();
          foreach (outstanding[port][i]) begin
            if (outstanding[port][i].ready_time <= cycle) candidates.push_back(i);
          end
          if (candidates.size() != 0 && random_below(100) < fill_percent) begin
            int unsigned pick;
            fill_t fill;
            pick = candidates[random_below(candidates.size())];
            fill = outstanding[port][pick];
            outstanding[port].delete(pick);
            fill_valid[port]  <= 1'b1;
            fill_driven[port] <= fill;
          end else begin
            fill_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // software: invalidates now and then, and way mask writes only while no change runs
  logic [WAYS-1:0] mask_request;
  int unsigned invalidate_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      control.invalidate <= 1'b0;
      control.way_enable <= '1;
    end else begin
      control.invalidate <= invalidate_requests != 0 ||
          (running && invalidate_period != 0 && random_below(
          invalidate_period
      ) == 0);
      if (invalidate_requests != 0) invalidate_requests <= invalidate_requests - 1;
      if (running && way_change_period != 0 && !control.way_change_busy && random_below(
              way_change_period
          ) == 0) begin
        int unsigned choice;
        logic [WAYS-1:0] mask;
        choice = random_below(10);
        mask = choice < 3 ? '1 : choice < 4 ? '0 : WAYS'(random_long());
        mask_request = mask;
        control.way_enable <= CACHE_WAYS'(mask);
      end else if (mask_request != control.way_enable[WAYS-1:0] && !control.way_change_busy) begin
        control.way_enable <= CACHE_WAYS'(mask_request);
      end
    end
  end

  // the memory changes with every invalidate, after the model has seen the cycle
  always @(posedge clk) begin
    if (rst_n && control.invalidate) version <= version + 1;
  end

  // clock edges of each way
  int unsigned way_clock_edges[WAYS];

  for (genvar way = 0; way < WAYS; way++) begin : g_way_clock
    always @(posedge u_cache.u_data.way_clk[way]) way_clock_edges[way]++;
  end

  // watchdogs
  longint unsigned waiting_since[PORTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int port = 0; port < PORTS; port++) begin
      if (!lookup_valid[port] || lookup_ready[port] || !rst_n) waiting_since[port] <= cycle;
      else if (cycle - waiting_since[port] > STALL_LIMIT) begin
        $fatal(1, "port %0d: lookup waiting for %0d cycles", port, STALL_LIMIT);
      end
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // the sequence runs on the falling edge, so it never races the clocked blocks
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_lookups(int unsigned count);
    int unsigned target;
    target = lookups + count;
    while (lookups < target) @(negedge clk);
  endtask

  task automatic set_traffic(int unsigned lookup, int unsigned sets, int unsigned stride,
                             int unsigned tags, int unsigned delay, int unsigned fill,
                             int unsigned errors);
    lookup_percent = lookup;
    set_choices = sets;
    set_stride = stride;
    tag_choices = tags;
    fill_delay_max = delay;
    fill_percent = fill;
    error_percent = errors;
    same_set = 1'b0;
    invalidate_period = 0;
    way_change_period = 0;
    set_base = random_below(SETS);
  endtask

  task automatic drain();
    int unsigned waited;
    running = 1'b0;
    waited  = 0;
    wait_cycles(2);
    while (lookup_valid != '0 || fill_valid != '0 || busy || outstanding[0].size() != 0 ||
           outstanding[1].size() != 0 || control.way_change_busy) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) $fatal(1, "cache still busy after draining for %0d cycles", waited);
    end
    wait_cycles(2);
    for (int port = 0; port < PORTS; port++) begin
      if (in_flight[port].size() != 0 || expected[port].size() != 0 ||
          queued[port].size() != 0) begin
        $fatal(1, "port %0d: lookups, results or fills left after draining", port);
      end
    end
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (model_state[set][way] == LINE_PENDING)
          $fatal(1, "set %0d way %0d left pending", set, way);
      end
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n   = 1'b0;
    running = 1'b0;
    wait_cycles(1);
    for (int count = 1; count < cycles; count++) begin
      if (lookup_ready != '0 || fill_ready != '0) $fatal(1, "ready high in reset");
      wait_cycles(1);
    end
    mask_request = '1;
    rst_n = 1'b1;
    #1;
    if (lookup_ready != '0 || result_valid != '0) begin
      $fatal(1, "ready or result before the first lookup after reset");
    end
  endtask

  // a lookup offered in the first cycle out of reset is taken in that cycle
  task automatic reset_under_traffic();
    int unsigned taken;
    apply_reset(3);
    lookup_valid[0] = 1'b1;
    lookup_line[0] = pick_line(0);
    lookup_context[0] = cache_context_t'(random_long());
    #1;
    if (!lookup_ready[0]) $fatal(1, "lookup refused in the first cycle after reset");
    taken = lookups;
    @(posedge clk);
    #1;
    if (lookups != taken + 1) $fatal(1, "first lookup after reset not taken");
    running = 1'b1;
  endtask

  task automatic check_way_clocks(logic [WAYS-1:0] mask, string name);
    int unsigned edges[WAYS];
    mask_request = mask;
    wait_cycles(2);
    while (control.way_change_busy) @(negedge clk);
    wait_cycles(2);
    foreach (edges[way]) edges[way] = way_clock_edges[way];
    wait_lookups(LOOKUPS / 20);
    for (int way = 0; way < WAYS; way++) begin
      bit clocked;
      clocked = way_clock_edges[way] != edges[way];
      if (clocked != (mask[way] || !clock_gating)) begin
        $fatal(1, "%s: way %0d clocked %0d with mask %b and gating %0d", name, way, clocked, mask,
               clock_gating);
      end
    end
  endtask


  // directed cases, with the lookups driven here and the model still checking every result
  function automatic line_address_t line_at(int unsigned set, int unsigned tag);
    return {TAG_WIDTH'(mix(64'(tag) ^ salt ^ 64'hd1) >> 5), SET_WIDTH'(set)};
  endfunction

  task automatic offer(int unsigned port, line_address_t line);
    lookup_valid[port] = 1'b1;
    lookup_line[port] = line;
    lookup_context[port] = cache_context_t'(random_long());
  endtask

  // offered on a falling edge, taken at some rising edge, dropped on the next falling edge
  task automatic lookup_now(int unsigned port, line_address_t line);
    offer(port, line);
    do @(negedge clk); while (last_accept[port] + 1 != cycle);
    lookup_valid[port] = 1'b0;
  endtask

  task automatic wait_result(int unsigned port);
    longint unsigned accepted;
    accepted = last_accept[port];
    while (cycle <= accepted + 4) @(negedge clk);
    if (last_result[port].cycle != accepted + 4) $fatal(1, "port %0d: no result", port);
  endtask

  task automatic fill_all();
    fill_percent   = 100;
    fill_delay_max = 0;
    while (outstanding[0].size() != 0 || outstanding[1].size() != 0 || fill_valid != '0 ||
           busy) begin
      @(negedge clk);
    end
  endtask

  task automatic directed_cases();
    line_address_t   first;
    line_address_t   second;
    longint unsigned taken;
    set_traffic(0, 1, 1, 1, 0, 100, 0);
    directed = 1'b1;
    running = 1'b1;
    invalidate_period = 0;
    wait_cycles(8);

    // M3: two missing lookups of one set back to back, the second waits a cycle and sees the first
    first = line_at(5, 1);
    second = line_at(5, 2);
    fill_percent = 0;
    lookup_now(0, first);
    taken = last_accept[0];
    offer(0, second);
    do @(negedge clk); while (last_accept[0] == taken);
    lookup_valid[0] = 1'b0;
    if (last_accept[0] != taken + 2)
      $fatal(1, "M3: second lookup taken %0d cycles after the first", last_accept[0] - taken);
    wait_result(0);
    if (last_result[0].hit || !last_result[0].reserved || last_result[0].way == '0) begin
      $fatal(1, "M3: second lookup did not reserve another way");
    end
    fill_all();

    // SR2: both ports hit one way in one cycle, in different banks
    first  = line_at(8, 3);
    second = line_at(9, 3);
    lookup_now(0, first);
    lookup_now(1, second);
    wait_cycles(6);
    fill_all();
    offer(0, first);
    offer(1, second);
    @(negedge clk);
    lookup_valid = '0;
    if (last_accept[0] != last_accept[1]) $fatal(1, "SR2: lookups not taken together");
    wait_result(0);
    if (!last_result[0].hit || !last_result[1].hit || last_result[0].way != last_result[1].way ||
        last_result[0].cycle != last_result[1].cycle) begin
      $fatal(1, "SR2: the two ports did not hit one way together");
    end

    // M1: a fill held while the line is invalidated many times ends invalid
    first = line_at(12, 4);
    fill_percent = 0;
    lookup_now(1, first);
    wait_result(1);
    if (!last_result[1].reserved) $fatal(1, "M1: no reservation");
    invalidate_requests = 40;
    while (invalidate_requests != 0) @(negedge clk);
    fill_all();
    lookup_now(1, first);
    wait_result(1);
    if (last_result[1].hit) $fatal(1, "M1: line filled across invalidates hit");

    // M4: a hit in flight when its way is turned off still returns its line
    first = line_at(16, 5);
    fill_all();
    lookup_now(0, first);
    wait_result(0);
    fill_all();
    offer(0, first);
    mask_request = ~(WAYS'(1) << last_result[0].way);
    do @(negedge clk); while (last_accept[0] + 1 != cycle);
    lookup_valid[0] = 1'b0;
    wait_result(0);
    if (!last_result[0].hit) $fatal(1, "M4: hit lost to the way change");
    while (control.way_change_busy || mask_request != control.way_enable[WAYS-1:0]) @(negedge clk);
    lookup_now(0, first);
    wait_result(0);
    if (last_result[0].hit) $fatal(1, "M4: hit in a way turned off");
    mask_request = '1;
    wait_cycles(4);
    fill_all();
    directed = 1'b0;
    $display("directed cases M1, M3, M4 and SR2 passed");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_row_cache.fst");
      $dumpvars(0, tb_row_cache);
    end
    random_state = mix(64'(seed) ^ 64'(SETS * WAYS));
    salt = mix(random_state + 7);
    cycle = 0;
    version = 0;
    last_invalidate = 0;
    running = 1'b0;
    directed = 1'b0;
    clock_gating = 1'b1;
    control.enable = 1'b1;
    mask_request = '1;
    invalidate_requests = 0;
    lookup_valid = '0;
    fill_valid = '0;
    set_traffic(0, 1, 1, 1, 0, 100, 0);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(1);
    directed_cases();

    // a few hot lines in every bank
    set_traffic(80, 4, 1, 6, 20, 90, 5);
    running = 1'b1;
    wait_lookups(LOOKUPS / 6);

    // both ports on one bank, then on one set, so set stalls and bank conflicts meet
    set_traffic(100, 2, TAG_BANKS, 3, 10, 100, 5);
    wait_lookups(LOOKUPS / 10);
    set_traffic(100, 2, SETS / 2, 3, 10, 100, 5);
    same_set = 1'b1;
    wait_lookups(LOOKUPS / 10);
    set_traffic(100, 1, 1, 2 * WAYS, 4, 100, 0);
    wait_lookups(LOOKUPS / 10);

    // more lines than ways, so the replacement order decides every later hit
    set_traffic(90, 8, 1, 3 * WAYS, 60, 80, 3);
    wait_lookups(LOOKUPS / 6);

    // fills held back past invalidates and table rewrites
    set_traffic(70, 8, 1, 6, 200, 60, 5);
    invalidate_period = 80;
    wait_lookups(LOOKUPS / 5);

    // way mask changes under traffic, all ways off and back on among them
    set_traffic(80, 8, 1, 10, 80, 80, 5);
    way_change_period = 100;
    invalidate_period = 3000;
    wait_lookups(LOOKUPS / 3);
    drain();
    running = 1'b1;

    // hits and fills on the same ways and banks, fills at once
    set_traffic(100, 2 * TAG_BANKS, 1, WAYS / 2 + 1, 0, 100, 10);
    wait_lookups(LOOKUPS / 6);

    // reset in mid-traffic
    set_traffic(90, 16, 1, 8, 100, 70, 5);
    invalidate_period = 500;
    wait_lookups(LOOKUPS / 10);
    reset_under_traffic();
    wait_lookups(LOOKUPS / 10);
    drain();

    // way clocks stop with their ways, unless gating is off
    running = 1'b1;
    set_traffic(90, 8, 1, 10, 20, 90, 0);
    check_way_clocks(WAYS'(1), "one way");
    check_way_clocks('0, "no way");
    clock_gating = 1'b0;
    check_way_clocks(WAYS'(6), "gating off");
    clock_gating = 1'b1;
    check_way_clocks('1, "every way");

    // broad lookups, mostly misses
    set_traffic(100, SETS, 1, 4, 150, 90, 5);
    invalidate_period = 4000;
    wait_lookups(LOOKUPS / 6);
    drain();

    $display("%0d lookups, %0d hits, %0d reserved, %0d on pending lines, %0d with no way", lookups,
             hits, reservations, pending_misses, full_misses);
    $display("%0d fills written, %0d cancelled, %0d failed, %0d waiting cycles", fills_written,
             fills_cancelled, fills_failed, fill_waits);
    $display("%0d set stalls, %0d bank conflicts, %0d invalidates, %0d way changes, %0d evictions",
             set_stalls, bank_conflicts, invalidates, way_changes, evictions);
    $display("%0d hits checked against memory, %0d cycles", fresh_hits, cycle);
    if (hits == 0 || reservations == 0 || pending_misses == 0 || full_misses == 0 ||
        fills_written == 0 || fills_cancelled == 0 || fills_failed == 0 || fill_waits == 0 ||
        set_stalls == 0 || bank_conflicts == 0 || invalidates == 0 || way_changes == 0 ||
        evictions == 0 || fresh_hits == 0) begin
      $fatal(1, "a case was never reached");
    end
    $display("PASS");
    $finish;
  end

endmodule
