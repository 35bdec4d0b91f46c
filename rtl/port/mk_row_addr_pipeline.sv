module mk_row_addr_pipeline
  import mk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input slot_t issue_slot,
    input acc_word_t issue_bag,
    input logic issue_first,
    input logic issue_marker,
    input logic issue_bank,
    input address_t issue_gradient,
    input logic issue_stream_end,
    output logic credit,
    input index_record_t bank_data[2],
    mk_job_if.unit jobs,
    output logic request_valid,
    input logic request_ready,
    output row_request_t request,
    output address_t request_gradient,
    output address_t request_momentum,
    output logic request_stream_end,
    output logic busy
);

  localparam int unsigned REQUEST_ENTRIES = 8;
  localparam int unsigned REQUEST_INDEX_WIDTH = $clog2(REQUEST_ENTRIES);
  localparam int unsigned CREDIT_WIDTH = $clog2(REQUEST_ENTRIES + 1);
  localparam int unsigned HALF_WIDTH = ROW_COUNT_WIDTH / 2;
  localparam int unsigned PRODUCT_WIDTH = HALF_WIDTH + PITCH_WIDTH;

  typedef struct packed {
    slot_t slot;
    acc_word_t bag;
    logic first_row;
    logic last_row;
    logic marker;
    logic zero;
    logic [31:0] weight;
    address_t gradient;
    logic stream_end;
  } row_control_t;

  // fetch stage, the record arrives from the index buffer
  logic fetch_valid;
  slot_t fetch_slot;
  acc_word_t fetch_bag;
  logic fetch_first;
  logic fetch_marker;
  logic fetch_bank;
  address_t fetch_gradient;
  logic fetch_stream_end;

  always_ff @(posedge clk) begin
    if (!rst_n) fetch_valid <= 1'b0;
    else fetch_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    fetch_slot <= issue_slot;
    fetch_bag <= issue_bag;
    fetch_first <= issue_first;
    fetch_marker <= issue_marker;
    fetch_bank <= issue_bank;
    fetch_gradient <= issue_gradient;
    fetch_stream_end <= issue_stream_end;
  end

  index_record_t record;
  row_control_t fetched;
  logic [ROW_COUNT_WIDTH-1:0] row_index;
  logic [PITCH_WIDTH-1:0] pitch;

  // a marker row has no record, so the bank output is ignored
  logic fetch_adagrad;

  assign record = fetch_marker ? '0 : bank_data[fetch_bank];
  assign row_index = record.row;
  assign pitch = jobs.job[fetch_slot].table_desc.pitch;
  assign fetch_adagrad = jobs.job[fetch_slot].adagrad;

  always_comb begin
    fetched.slot = fetch_slot;
    fetched.bag = fetch_bag;
    fetched.first_row = fetch_first;
    fetched.last_row = fetch_marker || record.last;
    fetched.marker = fetch_marker || record.terminate;
    fetched.zero = (record.out_of_range || record.drop) && !record.terminate;
    fetched.weight = record.weight;
    fetched.gradient = fetch_adagrad ? record.gradient : fetch_gradient;
    fetched.stream_end = fetch_stream_end;
  end

  // row multiply, two partial products, their sum, then the base
  localparam int unsigned STAGES = 3;
  localparam int unsigned SUM_STAGE = 1;

  logic [STAGES-1:0] stage_valid;
  row_control_t stage[STAGES];
  logic [PRODUCT_WIDTH-1:0] product_low;
  logic [HALF_WIDTH-1:0] product_high;
  logic [ROW_COUNT_WIDTH-1:0] product;
  address_t stage_address;
  address_t momentum_offset[SUM_STAGE+1];
  address_t stage_momentum;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[STAGES-2:0], fetch_valid};
  end

  always_ff @(posedge clk) begin
    stage[0] <= fetched;
    for (int i = 1; i < STAGES; i++) stage[i] <= stage[i-1];

    product_low <= PRODUCT_WIDTH'(row_index[HALF_WIDTH-1:0]) * PRODUCT_WIDTH'(pitch);
    product_high <= row_index[ROW_COUNT_WIDTH-1:HALF_WIDTH] * HALF_WIDTH'(pitch);
    product <= {
      product_high + HALF_WIDTH'(product_low[PRODUCT_WIDTH-1:HALF_WIDTH]),
      product_low[HALF_WIDTH-1:0]
    };
    stage_address <= jobs.job[stage[SUM_STAGE].slot].table_desc.base + address_t'(product);
    // the momentum word of the row, base + 4 x row, beside the row address
    momentum_offset[0] <= {row_index[ADDR_WIDTH-3:0], 2'b00};
    for (int i = 1; i <= SUM_STAGE; i++) momentum_offset[i] <= momentum_offset[i-1];
    stage_momentum <= jobs.job[stage[SUM_STAGE].slot].table_desc.momentum_base +
        momentum_offset[SUM_STAGE];
  end

  // request queue, sized so that every issued row has a place until the window takes it
  logic last_valid;
  row_control_t last_control;
  address_t last_address;
  dim_t last_dim;
  row_format_e last_format;
  logic last_cacheable;
  row_bytes_t last_bytes;
  row_request_t request_in;
  row_request_t request_queue[REQUEST_ENTRIES];
  address_t gradient_queue[REQUEST_ENTRIES];
  address_t momentum_queue[REQUEST_ENTRIES];
  logic [REQUEST_ENTRIES-1:0] stream_end_queue;
  logic [REQUEST_INDEX_WIDTH-1:0] queue_write;
  logic [REQUEST_INDEX_WIDTH-1:0] queue_read;
  logic [CREDIT_WIDTH-1:0] queue_count;
  logic [CREDIT_WIDTH-1:0] credits_used;
  logic pop;

  assign last_valid = stage_valid[STAGES-1];
  assign last_control = stage[STAGES-1];
  assign last_address = stage_address;
  assign last_dim = jobs.job[last_control.slot].table_desc.dim;
  assign last_format = jobs.job[last_control.slot].table_desc.format;
  assign last_cacheable = jobs.job[last_control.slot].table_desc.cacheable;
  assign last_bytes = row_bytes(last_dim, last_format);

  // rows still in the pipe when their job is aborted are not read
  always_comb begin
    request_in.slot = last_control.slot;
    request_in.bag = last_control.bag;
    request_in.first_row = last_control.first_row;
    request_in.last_row = last_control.last_row;
    request_in.address = last_control.marker ? '0 : last_address;
    request_in.bytes = last_bytes;
    request_in.format = last_format;
    request_in.weight = last_control.weight;
    request_in.zero = !last_control.marker &&
        (last_control.zero || jobs.aborted[last_control.slot]);
    request_in.marker = last_control.marker;
    request_in.cacheable = last_cacheable;
    request_in.leader_valid = 1'b0;
    request_in.leader = '0;
    request_in.scatter = '0;
  end

  assign pop = request_valid && request_ready;
  assign request_valid = queue_count != '0;
  assign request = request_queue[queue_read];
  assign request_gradient = gradient_queue[queue_read];
  assign request_momentum = momentum_queue[queue_read];
  assign request_stream_end = stream_end_queue[queue_read];
  assign credit = credits_used != CREDIT_WIDTH'(REQUEST_ENTRIES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write  <= '0;
      queue_read   <= '0;
      queue_count  <= '0;
      credits_used <= '0;
    end else begin
      queue_write  <= queue_write + REQUEST_INDEX_WIDTH'(last_valid);
      queue_read   <= queue_read + REQUEST_INDEX_WIDTH'(pop);
      queue_count  <= queue_count + CREDIT_WIDTH'(last_valid) - CREDIT_WIDTH'(pop);
      credits_used <= credits_used + CREDIT_WIDTH'(issue_valid) - CREDIT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (last_valid) begin
      request_queue[queue_write] <= request_in;
      gradient_queue[queue_write] <= last_control.gradient;
      momentum_queue[queue_write] <= stage_momentum;
      stream_end_queue[queue_write] <= last_control.stream_end;
    end
  end

  assign busy = credits_used != '0;

endmodule
