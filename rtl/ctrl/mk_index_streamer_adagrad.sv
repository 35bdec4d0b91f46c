module mk_index_streamer_adagrad
  import mk_pkg::*;
#(
    parameter int unsigned BAG_DEPTH = 256,
    localparam int unsigned BAG_CREDIT_WIDTH = $clog2(BAG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // adagrad job at the sequencer
    input  logic                                job_valid,
    input  slot_t                               job_slot,
    input  address_t                            job_gradient_base,
    input  logic     [                    31:0] job_gradient_stride,
    input  logic     [POSITION_COUNT_WIDTH-1:0] job_positions,
    input  logic                                job_weighted,
    input  logic                                job_range_abort,
    output logic                                job_done,

    input logic [JOB_SLOTS-1:0] stop,

    // bag-number beats, taken like index beats
    output logic  [BAG_CREDIT_WIDTH-1:0]                      bag_credits,
    input  logic                                              bag_reserve_valid,
    input  logic  [                 4:0]                      bag_reserve_beats,
    input  logic                                              bag_release_valid,
    input  logic                                              bag_write_valid,
    input  logic  [  CTL_DATA_WIDTH-1:0]                      bag_write_data,
    input  logic  [                 2:0]                      bag_write_first,
    input  logic  [                 3:0]                      bag_write_end,
    input  logic                                              bag_write_wide,
    input  slot_t                                             bag_write_slot,
    input  logic  [       JOB_SLOTS-1:0][ROW_COUNT_WIDTH-1:0] bag_bound,
    output logic  [       JOB_SLOTS-1:0]                      bag_drained,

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
    output logic      [JOB_SLOTS-1:0][1:0] rows_flagged,
    input  logic                           log_free,
    output logic                           range_valid,
    output logic                           range_stop,
    output slot_t                          range_slot,
    output logic      [         63:0]      range_index,
    output log_code_e                      range_code,
    output logic      [JOB_SLOTS-1:0]      holds
);

  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_POINTER_WIDTH = $clog2(FIFO_DEPTH);
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned RECORD_POINTER_WIDTH = $clog2(RECORD_DEPTH);

  typedef logic [FIFO_POINTER_WIDTH-1:0] fifo_pointer_t;
  typedef logic [RECORD_POINTER_WIDTH-1:0] record_pointer_t;

  // positions taken in one cycle, removed ones not valid
  typedef struct packed {
    logic stream_end;
    logic [1:0] valid;
    logic [1:0] drop;
    logic [1:0] port;
    logic [1:0][ROW_COUNT_WIDTH-1:0] row;
    logic [1:0][31:0] coefficient;
    logic [1:0][BAG_NUMBER_WIDTH-1:0] bag;
  } group_t;

  typedef struct packed {
    group_t group;
    logic [1:0][ADDR_WIDTH-1:0] gradient;
  } staged_t;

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

  // bag numbers
  logic [1:0] bag_count;
  logic [1:0][63:0] bag_entry;
  logic [1:0] bag_flag;
  logic [1:0] take;

  mk_index_streamer_queue #(
      .DEPTH(BAG_DEPTH),
      .LANE_BITS(32),
      .WIDE(1'b1),
      .COMPARE(1'b1)
  ) u_bag_queue (
      .clk(clk),
      .rst_n(rst_n),
      .credits(bag_credits),
      .reserve_valid(bag_reserve_valid),
      .reserve_beats(bag_reserve_beats),
      .release_valid(bag_release_valid),
      .write_valid(bag_write_valid),
      .write_data(bag_write_data),
      .write_first(bag_write_wide ? {1'b0, bag_write_first[2:1]} : bag_write_first),
      .write_end(bag_write_wide ? {1'b0, bag_write_end[3:1]} : bag_write_end),
      .write_wide(bag_write_wide),
      .write_slot(bag_write_slot),
      .head_count(bag_count),
      .head_entry(bag_entry),
      .head_flag(bag_flag),
      .pop(take),
      .discard(stop),
      .bound(bag_bound),
      .drained(bag_drained)
  );

  // job sequencing
  logic idle;
  logic loaded;
  logic ended;
  logic start;
  logic end_taken;
  slot_t active_slot;
  address_t gradient_base;
  logic [31:0] gradient_stride;
  logic weighted;
  logic range_abort;
  logic [POSITION_COUNT_WIDTH-1:0] remaining;
  logic [POSITION_COUNT_WIDTH-1:0] position;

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
    end else if (end_taken) begin
      ended <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) active_slot <= '0;
    else if (start) active_slot <= job_slot;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gradient_base <= job_gradient_base;
      gradient_stride <= job_gradient_stride;
      weighted <= job_weighted;
      range_abort <= job_range_abort;
    end
  end

  // range checks, two positions a cycle while the pipeline has room for their group
  logic [$clog2(FIFO_DEPTH+1)-1:0] reserved;
  logic group_free;
  logic [1:0] ready_count;
  logic finished;
  logic zero_end;
  logic [1:0] flagged_unused;
  logic [1:0][63:0] positions;

  assign group_free  = 32'(reserved) < FIFO_DEPTH;
  assign ready_count = bag_count < index_count ? bag_count : index_count;
  assign positions   = {64'(position) + 64'd1, 64'(position)};

  mk_index_streamer_range #(
      .COUNT_WIDTH(POSITION_COUNT_WIDTH)
  ) u_range (
      .clk(clk),
      .rst_n(rst_n),
      .bag_valid(loaded && !ended && remaining != '0),
      .bag_slot(active_slot),
      .remaining(remaining),
      .weighted(weighted),
      .range_abort(range_abort),
      .stop(stop[active_slot]),
      .output_free(group_free),
      .index_count(ready_count),
      .index_entry(index_entry),
      .index_flag(index_flag),
      .extra_flag(bag_flag),
      .extra_detail(positions),
      .weight_count(weight_count),
      .take(take),
      .weight_pop(weight_pop),
      .flagged(flagged_unused),
      .finished(finished),
      .rows_flagged(rows_flagged),
      .log_free(log_free),
      .range_valid(range_valid),
      .range_stop(range_stop),
      .range_slot(range_slot),
      .range_index(range_index),
      .range_code(range_code)
  );

  assign index_pop = take;

  // a job of no positions ends without the range unit
  assign zero_end  = loaded && !ended && remaining == '0 && group_free;
  assign end_taken = finished || zero_end;

  always_ff @(posedge clk) begin
    if (start) begin
      remaining <= job_positions;
      position  <= '0;
    end else begin
      remaining <= remaining - POSITION_COUNT_WIDTH'(take);
      position  <= position + POSITION_COUNT_WIDTH'(take);
    end
  end

  // group of the positions taken, out-of-range indices removed here
  group_t group;
  logic group_load;
  logic [1:0][BAG_NUMBER_WIDTH-1:0] bag_low;
  logic [1:0][63:BAG_NUMBER_WIDTH] bag_high_unused;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign {bag_high_unused[lane], bag_low[lane]} = bag_entry[lane];
  end

  always_comb begin
    group.stream_end = end_taken;
    for (int lane = 0; lane < 2; lane++) begin
      group.valid[lane] = take > 2'(lane) && !index_flag[lane];
      group.drop[lane] = bag_flag[lane];
      group.port[lane] = row_port(index_entry[lane]);
      group.row[lane] = index_entry[lane][ROW_COUNT_WIDTH-1:0];
      group.coefficient[lane] = weighted ? weight_entry[lane] : FP32_ONE;
      group.bag[lane] = bag_low[lane];
    end
  end

  assign group_load = take != '0 || end_taken;

  // gradient address from 16 x 16 partial products, their middle sum and one add of four terms
  // modulo 2^48
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;
  group_t s1_group;
  group_t s2_group;
  group_t s3_group;
  staged_t s4_staged;
  logic [1:0][31:0] s2_low;
  logic [1:0][31:0] s2_middle_low;
  logic [1:0][31:0] s2_middle_high;
  logic [1:0][15:0] s2_high;
  logic [1:0][31:0] s3_low;
  logic [1:0][31:0] s3_middle;
  logic [1:0][15:0] s3_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= group_load;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_load) s1_group <= group;
    if (s1_valid) begin
      s2_group <= s1_group;
      for (int lane = 0; lane < 2; lane++) begin
        s2_low[lane] <= s1_group.bag[lane][15:0] * gradient_stride[15:0];
        s2_middle_low[lane] <= s1_group.bag[lane][15:0] * gradient_stride[31:16];
        s2_middle_high[lane] <= s1_group.bag[lane][31:16] * gradient_stride[15:0];
        s2_high[lane] <= 16'(s1_group.bag[lane][31:16] * gradient_stride[31:16]);
      end
    end
    if (s2_valid) begin
      s3_group <= s2_group;
      for (int lane = 0; lane < 2; lane++) begin
        s3_low[lane] <= s2_low[lane];
        s3_middle[lane] <= s2_middle_low[lane] + s2_middle_high[lane];
        s3_high[lane] <= s2_high[lane];
      end
    end
    if (s3_valid) begin
      s4_staged.group <= s3_group;
      for (int lane = 0; lane < 2; lane++) begin
        s4_staged.gradient[lane] <= gradient_base + {s3_high[lane], 32'd0} +
            {s3_middle[lane], 16'd0} + ADDR_WIDTH'(s3_low[lane]);
      end
    end
  end

  // group fifo, whose space is reserved when a group is taken
  staged_t fifo[FIFO_DEPTH];
  fifo_pointer_t fifo_write;
  fifo_pointer_t fifo_read;
  logic [FIFO_POINTER_WIDTH:0] fifo_count;
  logic fifo_pop;
  staged_t head;
  logic head_valid;

  always_ff @(posedge clk) begin
    if (s4_valid) fifo[fifo_write] <= s4_staged;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
      fifo_count <= '0;
      reserved   <= '0;
    end else begin
      if (s4_valid) fifo_write <= fifo_write + 1'b1;
      if (fifo_pop) fifo_read <= fifo_read + 1'b1;
      fifo_count <= fifo_count + (FIFO_POINTER_WIDTH + 1)'(s4_valid) -
          (FIFO_POINTER_WIDTH + 1)'(fifo_pop);
      reserved <= reserved + ($clog2(
          FIFO_DEPTH + 1
      ))'(group_load) - ($clog2(
          FIFO_DEPTH + 1
      ))'(fifo_pop);
    end
  end

  assign head = fifo[fifo_read];
  assign head_valid = fifo_count != '0;

  // the newest position is held until the next kept position or the end shows whether it closes
  // its run
  index_record_t held;
  logic held_valid;
  logic lanes_done;
  logic [1:0] new_count;
  index_record_t [1:0] lane_record;
  index_record_t first_new;
  index_record_t second_new;
  logic first_port;
  logic lanes_step;
  logic flush_step;
  logic terminate_step;
  logic step_go;

  // releases of one step, oldest first
  logic [1:0] release_valid;
  index_record_t release_record[2];
  logic [1:0] release_port;

  for (genvar lane = 0; lane < 2; lane++) begin : g_record
    assign lane_record[lane] = '{
            row: head.group.row[lane],
            weight: head.group.coefficient[lane],
            out_of_range: 1'b0,
            last: 1'b0,
            terminate: 1'b0,
            drop: head.group.drop[lane],
            gradient: head.gradient[lane]
        };
  end

  assign new_count = lanes_done ? 2'd0 : 2'(head.group.valid[0]) + 2'(head.group.valid[1]);
  assign first_new = head.group.valid[0] ? lane_record[0] : lane_record[1];
  assign first_port = head.group.valid[0] ? head.group.port[0] : head.group.port[1];
  assign second_new = lane_record[1];

  assign lanes_step = head_valid && new_count != '0;
  assign flush_step = head_valid && new_count == '0 && head.group.stream_end && held_valid;
  assign terminate_step = head_valid && new_count == '0 && head.group.stream_end && !held_valid;

  always_comb begin
    release_valid = 2'b00;
    release_record[0] = held;
    release_record[1] = first_new;
    release_port = {first_port, row_port(INDEX_WIDTH'(held.row))};
    if (lanes_step) begin
      release_record[0].last = held.row != first_new.row;
      release_record[1].last = first_new.row != second_new.row;
      if (held_valid) begin
        release_valid = {new_count == 2'd2, 1'b1};
      end else if (new_count == 2'd2) begin
        release_valid = 2'b01;
        release_record[0] = release_record[1];
        release_port[0] = first_port;
      end
    end else if (flush_step) begin
      release_valid = 2'b01;
      release_record[0].last = 1'b1;
    end
  end

  // port queues
  logic [1:0] header_ready;
  logic [1:0] record_ready;
  logic [1:0] header_valid_q;
  bag_header_t header_q[2];
  logic [1:0][1:0] record_valid_q;
  index_record_t record_q[2][2];
  logic [1:0] header_accept;
  logic [1:0] header_free;
  logic [1:0] fits;
  entry_t queue[2][RECORD_DEPTH];
  record_pointer_t queue_write[2];
  record_pointer_t queue_read[2];
  logic [1:0][RECORD_POINTER_WIDTH:0] queue_used;
  logic [1:0][1:0] queue_pop;
  logic [1:0][1:0] arriving;
  logic [1:0][2:0] headers_ahead;

  assign header_ready = {port1.header_ready, port0.header_ready};
  assign record_ready = {port1.record_ready, port0.record_ready};
  assign header_accept = header_valid_q & header_ready;
  assign header_free = ~header_valid_q | header_ready;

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

  assign step_go = (lanes_step || flush_step || terminate_step) && &fits;

  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [2:0] space;
    logic [1:0] here;
    entry_t new_entry[2];
    entry_t head0;
    entry_t head1;
    logic head0_ready;
    logic head1_ready;
    logic output_free;
    logic first_popped;

    assign here = release_valid & {release_port[1] == 1'(port), release_port[0] == 1'(port)};
    assign arriving[port] = terminate_step ? 2'd1 : 2'(here[0]) + 2'(here[1]);
    assign space = 3'(RECORD_DEPTH) - 3'(queue_used[port]) + 3'(queue_pop[port]);
    assign fits[port] = 3'(arriving[port]) <= space && (!terminate_step || header_free[port]);

    always_comb begin
      new_entry[0] = '{record: here[0] ? release_record[0] : release_record[1], first: 1'b0};
      new_entry[1] = '{record: release_record[1], first: 1'b0};
      if (terminate_step) new_entry[0] = '{record: TERMINATE_RECORD, first: 1'b1};
    end

    for (genvar entry = 0; entry < RECORD_DEPTH; entry++) begin : g_entry
      record_pointer_t distance;

      assign distance = record_pointer_t'(entry) - queue_write[port];

      always_ff @(posedge clk) begin
        if (step_go && 2'(distance) < arriving[port]) queue[port][entry] <= new_entry[distance[0]];
      end
    end

    // a run's last record and the end-of-stream record leave without a second record, as a
    // bag's last record does, and the end-of-stream record only behind its header
    assign head0 = queue[port][queue_read[port]];
    assign head1 = queue[port][queue_read[port]+1'b1];
    assign head0_ready = queue_used[port] != '0 &&
        (!head0.first || headers_ahead[port] != '0 || header_accept[port]);
    assign head1_ready = head0_ready && !head0.record.last && queue_used[port] >= 2 && !head1.first;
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
        if (step_go) queue_write[port] <= queue_write[port] + record_pointer_t'(arriving[port]);
        queue_read[port] <= queue_read[port] + record_pointer_t'(queue_pop[port]);
        queue_used[port] <= queue_used[port] +
            (RECORD_POINTER_WIDTH + 1)'(step_go ? arriving[port] : 2'd0) -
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
        record_q[port][1] <= head1.record;
      end
    end

    // end-of-stream header
    always_ff @(posedge clk) begin
      if (!rst_n) header_valid_q[port] <= 1'b0;
      else if (step_go && terminate_step) header_valid_q[port] <= 1'b1;
      else if (header_ready[port]) header_valid_q[port] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (step_go && terminate_step) begin
        header_q[port] <= '{
            slot: active_slot,
            number: '0,
            count: '0,
            output_address: '0,
            stream_end: 1'b1
        };
      end
    end
  end

  // look-ahead state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      lanes_done <= 1'b0;
    end else if (step_go) begin
      if (lanes_step) begin
        held_valid <= 1'b1;
        lanes_done <= head.group.stream_end;
      end else if (flush_step) begin
        held_valid <= 1'b0;
      end else begin
        lanes_done <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_go && lanes_step) held <= new_count == 2'd2 ? second_new : first_new;
  end

  // a group of removed positions only leaves the fifo
  assign fifo_pop = head_valid && ((step_go && (terminate_step || (lanes_step &&
      !head.group.stream_end))) || (new_count == '0 && !head.group.stream_end));
  assign job_done = step_go && terminate_step;

  // work of the job still in this unit
  always_comb begin
    idle = !loaded && reserved == '0 && !held_valid && queue_used == '0 && header_valid_q == '0 &&
        record_valid_q == '0;
    holds = '0;
    if (!idle) holds[active_slot] = 1'b1;
  end

endmodule
