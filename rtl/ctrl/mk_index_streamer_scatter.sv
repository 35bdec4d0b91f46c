module mk_index_streamer_scatter
  import mk_pkg::*;
  import mk_fp_pkg::DIVIDE_LATENCY;
(
    input logic clk,
    input logic rst_n,

    // scatter-add job at the bag sequencer
    input  logic                            job_valid,
    input  slot_t                           job_slot,
    input  logic     [BAG_NUMBER_WIDTH-1:0] job_bags,
    input  address_t                        job_output_base,
    input  logic     [                31:0] job_output_stride,
    input  logic                            job_weighted,
    input  logic                            job_mean,
    input  logic                            job_range_abort,
    output logic                            job_done,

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

    // out-of-range reports
    output logic  [JOB_SLOTS-1:0][1:0] rows_flagged,
    input  logic                       log_free,
    output logic                       range_valid,
    output logic                       range_stop,
    output slot_t                      range_slot,
    output logic  [         63:0]      range_index,
    output logic  [JOB_SLOTS-1:0]      holds
);

  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam int unsigned BAG_DEPTH = 16;
  localparam int unsigned BAG_POINTER_WIDTH = $clog2(BAG_DEPTH);
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_POINTER_WIDTH = $clog2(RECORD_DEPTH);

  typedef logic [BAG_POINTER_WIDTH-1:0] bag_pointer_t;
  typedef logic [RECORD_POINTER_WIDTH-1:0] record_pointer_t;

  typedef struct packed {
    logic stream_end;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
    logic [31:0] coefficient;
  } bag_t;

  // indices of one bag taken in one cycle, on their way to the port queues
  typedef struct packed {
    logic stream_end;
    logic bag_end;
    logic [1:0] valid;
    logic [1:0] port;
    logic [1:0][ROW_COUNT_WIDTH-1:0] row;
    logic [1:0][31:0] coefficient;
    logic [BAG_NUMBER_WIDTH-1:0] number;
    bag_count_t count;
    address_t output_address;
  } group_t;

  typedef struct packed {
    index_record_t record;
    logic first;
  } entry_t;

  localparam index_record_t TERMINATE_RECORD = '{
      row: '0,
      weight: '0,
      out_of_range: 1'b0,
      last: 1'b1,
      terminate: 1'b1,
      drop: 1'b0,
      gradient: '0
  };

  // port signals as arrays
  logic [1:0] header_ready;
  logic [1:0] record_ready;
  logic [1:0] header_valid_q;
  bag_header_t header_q[2];
  logic [1:0][1:0] record_valid_q;
  index_record_t record_q[2][2];

  assign header_ready = {port1.header_ready, port0.header_ready};
  assign record_ready = {port1.record_ready, port0.record_ready};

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

  // job sequencing
  logic  idle;
  logic  loaded;
  logic  ended;
  logic  start;
  slot_t active_slot;
  logic  end_push;

  assign start = job_valid && !loaded && idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      ended  <= 1'b0;
    end else if (start) begin
      loaded <= 1'b1;
      ended  <= 1'b0;
    end else if (job_done) begin
      loaded <= 1'b0;
    end else if (end_push) begin
      ended <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) active_slot <= '0;
    else if (start) active_slot <= job_slot;
  end

  // bag sequencer
  logic [BAG_NUMBER_WIDTH-1:0] sequence_number;
  address_t sequence_address;
  logic [BAG_POINTER_WIDTH:0] bag_used;
  logic sequence_step;
  logic bag_push;
  logic divide_issue;

  assign sequence_step = loaded && !ended && bag_used != (BAG_POINTER_WIDTH + 1)'(BAG_DEPTH);
  assign end_push = sequence_step && (stop[job_slot] || sequence_number == job_bags);
  assign count_pop = sequence_step && !end_push && count_valid;
  assign bag_push = end_push || (count_pop && count_value != '0);
  assign divide_issue = count_pop && count_value != '0 && job_mean;

  always_ff @(posedge clk) begin
    if (!loaded) begin
      sequence_number  <= '0;
      sequence_address <= job_output_base;
    end else if (count_pop) begin
      sequence_number  <= sequence_number + 1'b1;
      sequence_address <= sequence_address + ADDR_WIDTH'(job_output_stride);
    end
  end

  // bag queue, whose mean entries wait for their reciprocal
  bag_t bags_q[BAG_DEPTH];
  logic [BAG_DEPTH-1:0] bag_ready;
  bag_pointer_t bag_write;
  bag_pointer_t bag_read;
  logic bag_pop;
  logic [DIVIDE_LATENCY:0] divide_valid;
  bag_pointer_t divide_entry[DIVIDE_LATENCY+1];
  logic [31:0] reciprocal;
  bag_t pushed;

  always_comb begin
    pushed = '{
        stream_end: end_push,
        number: sequence_number,
        count: count_value,
        output_address: sequence_address,
        coefficient: FP32_ONE
    };
  end

  for (genvar entry = 0; entry < BAG_DEPTH; entry++) begin : g_bag
    logic write_here;
    logic divided_here;

    assign write_here = bag_push && bag_write == bag_pointer_t'(entry);
    assign divided_here = divide_valid[DIVIDE_LATENCY] &&
        divide_entry[DIVIDE_LATENCY] == bag_pointer_t'(entry);

    always_ff @(posedge clk) begin
      if (write_here) bags_q[entry] <= pushed;
      else if (divided_here) bags_q[entry].coefficient <= reciprocal;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) bag_ready[entry] <= 1'b0;
      else if (write_here) bag_ready[entry] <= !divide_issue;
      else if (divided_here) bag_ready[entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bag_write <= '0;
      bag_read  <= '0;
      bag_used  <= '0;
    end else begin
      if (bag_push) bag_write <= bag_write + 1'b1;
      if (bag_pop) bag_read <= bag_read + 1'b1;
      bag_used <= bag_used + (BAG_POINTER_WIDTH + 1)'(bag_push) - (BAG_POINTER_WIDTH + 1)'(bag_pop);
    end
  end

  // reciprocal of the bag count
  logic [24:0] divisor;
  logic divide_clk;

  always_ff @(posedge clk) begin
    if (divide_issue) divisor <= 25'(count_value);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) divide_valid <= '0;
    else divide_valid <= {divide_valid[DIVIDE_LATENCY-1:0], divide_issue};
  end

  always_ff @(posedge clk) begin
    divide_entry[0] <= bag_write;
    for (int stage = 1; stage <= DIVIDE_LATENCY; stage++) begin
      divide_entry[stage] <= divide_entry[stage-1];
    end
  end

  // the divider clock runs only while a reciprocal is in it
  mk_clock_gate u_divide_gate (
      .clk(clk),
      .enable(|divide_valid[DIVIDE_LATENCY-1:0]),
      .test_enable(1'b0),
      .gated_clk(divide_clk)
  );

  mk_fp_divide u_divide (
      .clk(divide_clk),
      .dividend(FP32_ONE),
      .divisor(divisor),
      .result(reciprocal)
  );

  // bag whose indices are taken
  bag_t current;
  logic current_valid;
  bag_count_t remaining;
  logic finished;
  logic [1:0] take;
  log_code_e range_code_unused;

  assign bag_pop = bag_used != '0 && bag_ready[bag_read] && (!current_valid || finished);

  always_ff @(posedge clk) begin
    if (!rst_n) current_valid <= 1'b0;
    else if (bag_pop) current_valid <= 1'b1;
    else if (finished) current_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (bag_pop) begin
      current   <= bags_q[bag_read];
      remaining <= bags_q[bag_read].count;
    end else if (take != '0) begin
      remaining <= remaining - bag_count_t'(take);
    end
  end

  // index intake, one bag at a time
  group_t stage_q;
  logic stage_valid;
  logic stage_free;
  logic stage_load;
  group_t group;
  logic [1:0] flagged;
  logic [1:0][31:0] coefficients;

  assign coefficients[0] = job_weighted ? weight_entry[0] : current.coefficient;
  assign coefficients[1] = job_weighted ? weight_entry[1] : current.coefficient;

  mk_index_streamer_range u_range (
      .clk(clk),
      .rst_n(rst_n),
      .bag_valid(current_valid),
      .bag_slot(job_slot),
      .remaining(remaining),
      .weighted(job_weighted),
      .range_abort(job_range_abort),
      .stop(current.stream_end || stop[job_slot]),
      .output_free(stage_free),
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

  // flagged indices are dropped here, and a bag cut by a stop or an abort ends with what it took
  always_comb begin
    group = '{
        stream_end: current.stream_end,
        bag_end: finished,
        valid: {take == 2'd2 && !flagged[1], take != '0 && !flagged[0]},
        port: {row_port(index_entry[1]), row_port(index_entry[0])},
        row: {index_entry[1][ROW_COUNT_WIDTH-1:0], index_entry[0][ROW_COUNT_WIDTH-1:0]},
        coefficient: coefficients,
        number: current.number,
        count: current.count,
        output_address: current.output_address
    };
  end

  assign stage_load = group.valid != 2'b00 || finished;
  assign index_pop  = take;

  // port queues, which hold back the newest record of a bag until its successor or the bag end
  // is known, so that the last record for each port carries last
  logic stage_consume;
  logic [1:0] seen;
  logic [1:0][1:0] incoming;
  logic [1:0] needs_header;
  logic [1:0] fits;
  entry_t queue[2][RECORD_DEPTH];
  record_pointer_t queue_write[2];
  record_pointer_t queue_read[2];
  logic [1:0][RECORD_POINTER_WIDTH:0] queue_used;
  logic [1:0][1:0] queue_pop;
  logic [1:0][2:0] headers_ahead;

  assign stage_free = !stage_valid || stage_consume;
  assign job_done   = stage_valid && stage_q.stream_end && stage_consume;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= 1'b0;
    else if (stage_free) stage_valid <= stage_load;
  end

  always_ff @(posedge clk) begin
    if (stage_free && stage_load) stage_q <= group;
  end

  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [2:0] space;
    logic [1:0] arriving;
    logic lane0_here;
    logic lane1_here;
    entry_t new_entry[2];
    entry_t head0;
    index_record_t head1;
    logic head0_ready;
    logic head1_ready;
    logic output_free;
    logic first_popped;

    assign lane0_here = stage_q.valid[0] && stage_q.port[0] == 1'(port);
    assign lane1_here = stage_q.valid[1] && stage_q.port[1] == 1'(port);
    assign arriving = stage_q.stream_end ? 2'd1 : 2'(lane0_here) + 2'(lane1_here);
    assign incoming[port] = arriving;
    assign needs_header[port] = stage_q.stream_end || (arriving != '0 && !seen[port]);
    assign space = 3'(RECORD_DEPTH) - 3'(queue_used[port]) + 3'(queue_pop[port]);
    assign fits[port] = 3'(arriving) <= space && (!needs_header[port] || header_free[port]);

    // the first new entry goes to the write pointer, the second behind it
    always_comb begin
      new_entry[0] = '{
          record: '{
              row: lane0_here ? stage_q.row[0] : stage_q.row[1],
              weight: lane0_here ? stage_q.coefficient[0] : stage_q.coefficient[1],
              out_of_range: 1'b0,
              last: stage_q.bag_end && !(lane0_here && lane1_here),
              terminate: 1'b0,
              drop: 1'b0,
              gradient: '0
          },
          first: !seen[port]
      };
      new_entry[1] = '{
          record: '{
              row: stage_q.row[1],
              weight: stage_q.coefficient[1],
              out_of_range: 1'b0,
              last: stage_q.bag_end,
              terminate: 1'b0,
              drop: 1'b0,
              gradient: '0
          },
          first: 1'b0
      };
      if (stage_q.stream_end) new_entry[0] = '{record: TERMINATE_RECORD, first: 1'b1};
    end

    for (genvar entry = 0; entry < RECORD_DEPTH; entry++) begin : g_entry
      logic [RECORD_POINTER_WIDTH-1:0] distance;

      assign distance = record_pointer_t'(entry) - queue_write[port];

      always_ff @(posedge clk) begin
        if (stage_consume && 2'(distance) < arriving) begin
          queue[port][entry] <= new_entry[distance[0]];
        end else if (stage_consume && stage_q.bag_end && seen[port] && arriving == '0 &&
                     distance == '1) begin
          queue[port][entry].record.last <= 1'b1;
        end
      end
    end

    // a held entry leaves once it is not the newest or carries last, and the first record of a
    // bag only after its header
    assign head0 = queue[port][queue_read[port]];
    assign head1 = queue[port][queue_read[port]+1'b1].record;
    assign head0_ready = queue_used[port] != '0 &&
        (queue_used[port] >= 2 || head0.record.last) &&
        (!head0.first || headers_ahead[port] != '0 || header_accept[port]);
    assign head1_ready = head0_ready && !head0.record.last && queue_used[port] >= 2 &&
        (queue_used[port] >= 3 || head1.last);
    assign output_free = record_valid_q[port] == 2'b00 || record_ready[port];

    assign first_popped = queue_pop[port] != '0 && head0.first;

    always_comb begin
      queue_pop[port] = 2'd0;
      if (output_free && head0_ready) queue_pop[port] = head1_ready ? 2'd2 : 2'd1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_write[port] <= '0;
        queue_read[port] <= '0;
        queue_used[port] <= '0;
        headers_ahead[port] <= '0;
      end else begin
        if (stage_consume) queue_write[port] <= queue_write[port] + record_pointer_t'(arriving);
        queue_read[port] <= queue_read[port] + record_pointer_t'(queue_pop[port]);
        queue_used[port] <= queue_used[port] +
            (RECORD_POINTER_WIDTH + 1)'(stage_consume ? arriving : 2'd0) -
            (RECORD_POINTER_WIDTH + 1)'(queue_pop[port]);
        headers_ahead[port] <= headers_ahead[port] + 3'(header_accept[port]) - 3'(first_popped);
      end
    end

    // record registers
    always_ff @(posedge clk) begin
      if (!rst_n) record_valid_q[port] <= 2'b00;
      else if (queue_pop[port] != '0) record_valid_q[port] <= {queue_pop[port] == 2'd2, 1'b1};
      else if (record_ready[port]) record_valid_q[port] <= 2'b00;
    end

    always_ff @(posedge clk) begin
      if (queue_pop[port] != '0) begin
        record_q[port][0] <= head0.record;
        record_q[port][1] <= head1;
      end
    end

    // header registers
    always_ff @(posedge clk) begin
      if (!rst_n) header_valid_q[port] <= 1'b0;
      else if (stage_consume && needs_header[port]) header_valid_q[port] <= 1'b1;
      else if (header_ready[port]) header_valid_q[port] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (stage_consume && needs_header[port]) begin
        header_q[port] <= '{
            slot: active_slot,
            number: stage_q.stream_end ? '0 : stage_q.number,
            count: stage_q.stream_end ? '0 : stage_q.count,
            output_address: stage_q.stream_end ? '0 : stage_q.output_address,
            stream_end: stage_q.stream_end
        };
      end
    end
  end

  assign stage_consume = stage_valid && &fits;

  // ports that hold a record of the bag in the group stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (stage_consume) begin
      if (stage_q.bag_end) seen <= '0;
      else seen <= seen | {incoming[1] != '0, incoming[0] != '0};
    end
  end

  // work of the job still in this unit
  always_comb begin
    idle = !loaded && bag_used == '0 && !current_valid && !stage_valid && divide_valid == '0 &&
        queue_used == '0 && header_valid_q == '0 && record_valid_q == '0;
    holds = '0;
    if (!idle) holds[active_slot] = 1'b1;
  end

endmodule
