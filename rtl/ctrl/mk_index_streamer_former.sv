module mk_index_streamer_former
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job at the bag sequencer
    input  logic                            job_valid,
    input  slot_t                           job_slot,
    input  logic     [BAG_NUMBER_WIDTH-1:0] job_bags,
    input  address_t                        job_output_base,
    input  logic     [                31:0] job_output_stride,
    output logic                            job_done,

    // per-slot settings
    input logic [JOB_SLOTS-1:0] weighted,
    input logic [JOB_SLOTS-1:0] range_abort,
    input logic [JOB_SLOTS-1:0] stop,

    // bag counts
    input  logic       count_valid,
    input  bag_count_t count_value,
    output logic       count_pop,

    // indices and weights, oldest first
    input  logic [1:0]       index_count,
    input  logic [1:0][63:0] index_entry,
    input  logic [1:0]       index_flag,
    output logic [1:0]       index_pop,
    input  logic [1:0]       weight_count,
    input  logic [1:0][31:0] weight_entry,
    output logic [1:0]       weight_pop,

    mk_bag_if.streamer port0,
    mk_bag_if.streamer port1,
    mk_bag_if.empty_source empty_bags,

    // accounting and out-of-range reports
    output logic  [JOB_SLOTS-1:0][1:0] bags_sent,
    output logic  [JOB_SLOTS-1:0][1:0] rows_flagged,
    input  logic                       log_free,
    output logic                       range_valid,
    output logic                       range_stop,
    output slot_t                      range_slot,
    output logic  [         63:0]      range_index,
    output logic  [JOB_SLOTS-1:0]      holds
);

  localparam logic [31:0] WEIGHT_ONE = 32'h3F80_0000;
  localparam int unsigned LOOKAHEAD_RECORDS = 4;

  typedef struct packed {
    slot_t slot;
    logic port;
    bag_count_t remaining;
  } open_bag_t;

  // port signals as arrays
  logic [1:0] header_ready;
  logic [1:0] record_ready;
  logic [1:0][QUEUED_ROWS_WIDTH-1:0] queued_rows;

  assign header_ready = {port1.header_ready, port0.header_ready};
  assign record_ready = {port1.record_ready, port0.record_ready};
  assign queued_rows  = {port1.queued_rows, port0.queued_rows};

  logic [1:0] header_valid_q;
  bag_header_t header_q[2];
  logic [1:0][1:0] record_valid_q;
  index_record_t record_q[2][2];
  slot_t record_slot_q[2];

  assign port0.header_valid = header_valid_q[0];
  assign port0.header = header_q[0];
  assign port0.record_valid = record_valid_q[0];
  assign port0.record[0] = record_q[0][0];
  assign port0.record[1] = record_q[0][1];
  assign port1.header_valid = header_valid_q[1];
  assign port1.header = header_q[1];
  assign port1.record_valid = record_valid_q[1];
  assign port1.record[0] = record_q[1][0];
  assign port1.record[1] = record_q[1][1];

  logic [1:0] header_accept;
  logic [1:0] header_free;

  assign header_accept = header_valid_q & header_ready;
  assign header_free   = ~header_valid_q | header_ready;

  // empty bags go to the output writer, so they never wait behind rows in a port
  logic empty_valid_q;
  bag_header_t empty_q;
  logic empty_accept;
  logic empty_free;

  assign empty_bags.header_valid = empty_valid_q;
  assign empty_bags.header = empty_q;
  assign empty_accept = empty_valid_q && empty_bags.header_ready;
  assign empty_free = !empty_valid_q || empty_bags.header_ready;

  // bags whose header is accepted and whose records are still to go
  open_bag_t bags_q[2];
  logic [1:0] bag_count_q;

  // bag sequencer
  logic sequence_loaded;
  logic [BAG_NUMBER_WIDTH-1:0] sequence_number;
  address_t sequence_address;
  logic choice;
  logic [2:0] window;
  logic window_open;
  logic header_load;
  logic empty_load;
  logic port_load;

  assign job_done = sequence_loaded && (stop[job_slot] || sequence_number == job_bags);
  assign choice = queued_rows[1] < queued_rows[0];

  // a non-empty header waits until the bag ahead of it has at most a couple of
  // cycles of records left, so that queued_rows reflects that bag when the
  // port is chosen
  assign window = 3'(bag_count_q) + 3'(header_valid_q[0]) + 3'(header_valid_q[1]);
  assign window_open = window == '0 || (window == 3'd1 && bag_count_q == 2'd1 &&
      32'(bags_q[0].remaining) <= LOOKAHEAD_RECORDS);

  assign header_load = sequence_loaded && !job_done && count_valid &&
      (count_value == '0 ? empty_free : header_free[choice] && window_open);
  assign empty_load = header_load && count_value == '0;
  assign port_load = header_load && count_value != '0;
  assign count_pop = header_load;

  always_ff @(posedge clk) begin
    if (!rst_n) sequence_loaded <= 1'b0;
    else if (job_done) sequence_loaded <= 1'b0;
    else if (job_valid) sequence_loaded <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!sequence_loaded) begin
      sequence_number  <= '0;
      sequence_address <= job_output_base;
    end else if (header_load) begin
      sequence_number  <= sequence_number + 1'b1;
      sequence_address <= sequence_address + ADDR_WIDTH'(job_output_stride);
    end
  end

  // header registers
  for (genvar port = 0; port < 2; port++) begin : g_header
    always_ff @(posedge clk) begin
      if (!rst_n) header_valid_q[port] <= 1'b0;
      else if (port_load && choice == 1'(port)) header_valid_q[port] <= 1'b1;
      else if (header_ready[port]) header_valid_q[port] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (port_load && choice == 1'(port)) begin
        header_q[port] <= '{
            slot: job_slot,
            number: sequence_number,
            count: count_value,
            output_address: sequence_address,
            stream_end: 1'b0
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) empty_valid_q <= 1'b0;
    else if (empty_load) empty_valid_q <= 1'b1;
    else if (empty_bags.header_ready) empty_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (empty_load) begin
      empty_q <= '{
          slot: job_slot,
          number: sequence_number,
          count: '0,
          output_address: sequence_address,
          stream_end: 1'b0
      };
    end
  end

  // records of the oldest open bag
  open_bag_t current;
  logic target;
  logic target_free;
  logic is_weighted;

  assign current = bags_q[0];
  assign target = current.port;
  assign target_free = record_valid_q[target] == 2'b00 || record_ready[target];
  assign is_weighted = weighted[current.slot];

  function automatic index_record_t make_record(logic [ROW_COUNT_WIDTH-1:0] row,
                                                logic [31:0] weight, logic flagged, logic last);
    return
    '{
        row: row,
        weight: weight,
        out_of_range: flagged,
        last: last,
        terminate: 1'b0,
        drop: 1'b0,
        gradient: '0
    }
    ;
  endfunction

  localparam index_record_t TERMINATE_RECORD = '{
      row: '0,
      weight: '0,
      out_of_range: 1'b0,
      last: 1'b1,
      terminate: 1'b1,
      drop: 1'b0,
      gradient: '0
  };

  logic [1:0] take;
  log_code_e range_code_unused;
  logic [1:0] flagged;
  logic finished;
  logic ended;
  logic [1:0] load;
  index_record_t lane0;
  index_record_t lane1;
  logic [1:0][31:0] weights;

  assign weights[0] = is_weighted ? weight_entry[0] : WEIGHT_ONE;
  assign weights[1] = is_weighted ? weight_entry[1] : WEIGHT_ONE;

  mk_index_streamer_range u_range (
      .clk(clk),
      .rst_n(rst_n),
      .bag_valid(bag_count_q != '0),
      .bag_slot(current.slot),
      .remaining(current.remaining),
      .weighted(is_weighted),
      .range_abort(range_abort[current.slot]),
      .stop(stop[current.slot]),
      .output_free(target_free),
      .index_count(index_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .extra_flag(2'b00),
      .extra_detail('0),
      .weight_count(weight_count),
      .take(take),
      .weight_pop(weight_pop),
      .flagged(flagged),
      .finished(finished),
      .rows_flagged(rows_flagged),
      .log_free(log_free),
      .range_valid(range_valid),
      .range_stop(range_stop),
      .range_slot(range_slot),
      .range_index(range_index),
      .range_code(range_code_unused)
  );

  // a stopped or cut bag ends in a terminate record behind the indices taken
  assign ended = range_stop || (bag_count_q != '0 && target_free && stop[current.slot]);
  assign load = {ended ? take == 2'd1 : take == 2'd2, take != '0 || ended};

  assign lane0 = take != '0 ? make_record(
      index_entry[0][ROW_COUNT_WIDTH-1:0],
      weights[0],
      flagged[0],
      current.remaining == bag_count_t'(1)
  ) : TERMINATE_RECORD;
  assign lane1 = take != '0 && !ended ? make_record(
      index_entry[1][ROW_COUNT_WIDTH-1:0],
      weights[1],
      flagged[1],
      current.remaining == bag_count_t'(2)
  ) : TERMINATE_RECORD;

  assign index_pop = take;

  // record registers
  for (genvar port = 0; port < 2; port++) begin : g_record
    logic load_here;

    assign load_here = load != 2'b00 && target == 1'(port);

    always_ff @(posedge clk) begin
      if (!rst_n) record_valid_q[port] <= 2'b00;
      else if (load_here) record_valid_q[port] <= load;
      else if (record_ready[port]) record_valid_q[port] <= 2'b00;
    end

    always_ff @(posedge clk) begin
      if (load_here) begin
        record_q[port][0]   <= lane0;
        record_q[port][1]   <= lane1;
        record_slot_q[port] <= current.slot;
      end
    end
  end

  // open bag queue
  logic push;
  open_bag_t pushed;

  assign push = |header_accept;

  always_comb begin
    pushed = '{slot: header_q[0].slot, port: 1'b0, remaining: header_q[0].count};
    if (header_accept[1]) begin
      pushed = '{slot: header_q[1].slot, port: 1'b1, remaining: header_q[1].count};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) bag_count_q <= '0;
    else bag_count_q <= bag_count_q + 2'(push) - 2'(finished);
  end

  // a pushed bag lands behind the bags that stay
  logic push_second;

  assign push_second = finished ? bag_count_q == 2'd2 : bag_count_q != 2'd0;

  always_ff @(posedge clk) begin
    if (finished) bags_q[0] <= bags_q[1];
    else if (take != '0) bags_q[0].remaining <= current.remaining - bag_count_t'(take);
    if (push) bags_q[push_second] <= pushed;
  end

  // accounting
  always_comb begin
    bags_sent = '0;
    for (int port = 0; port < 2; port++) begin
      if (header_accept[port]) bags_sent[header_q[port].slot] += 2'd1;
    end
    if (empty_accept) bags_sent[empty_q.slot] += 2'd1;
  end

  // work of each slot still in this unit
  always_comb begin
    holds = '0;
    for (int port = 0; port < 2; port++) begin
      if (header_valid_q[port]) holds[header_q[port].slot] = 1'b1;
      if (record_valid_q[port] != 2'b00) holds[record_slot_q[port]] = 1'b1;
    end
    if (empty_valid_q) holds[empty_q.slot] = 1'b1;
    if (bag_count_q != '0) holds[bags_q[0].slot] = 1'b1;
    if (bag_count_q == 2'd2) holds[bags_q[1].slot] = 1'b1;
  end

endmodule
